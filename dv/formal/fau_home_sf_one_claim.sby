[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# the tag and vector rams are cut, so every read returns free tags, states and holders
read_slang -DFAU_REDUCED -USYNTHESIS --blackboxed-module fau_ram_1p fau_home_pkg.sv fau_ram_1p.sv fau_rr_arb.sv fau_home_sf_bank.sv fau_home_sf_claims.sv fau_home_sf_wait.sv fau_home_sf_plru.sv fau_home_sf_sweep.sv fau_home_sf.sv fau_home_sf_env.sv fau_home_sf_one_claim.sv --top fau_home_sf_one_claim
cutpoint -blackbox
prep -top fau_home_sf_one_claim
memory_map

[files]
../../rtl/fau_home_pkg.sv
../../rtl/fau_ram_1p.sv
../../rtl/fau_rr_arb.sv
../../rtl/fau_home_sf_bank.sv
../../rtl/fau_home_sf_claims.sv
../../rtl/fau_home_sf_wait.sv
../../rtl/fau_home_sf_plru.sv
../../rtl/fau_home_sf_sweep.sv
../../rtl/fau_home_sf.sv
fau_home_sf_env.sv
fau_home_sf_one_claim.sv
