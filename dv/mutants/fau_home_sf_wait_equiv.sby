[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -USYNTHESIS fau_home_pkg.sv fau_rr_arb.sv fau_home_sf_wait.sv fau_home_sf_wait_mutant.sv fau_home_sf_wait_equiv.sv --top fau_home_sf_wait_equiv
prep -top fau_home_sf_wait_equiv

[files]
fau_home_pkg.sv
fau_rr_arb.sv
fau_home_sf_wait.sv
fau_home_sf_wait_mutant.sv
fau_home_sf_wait_equiv.sv
