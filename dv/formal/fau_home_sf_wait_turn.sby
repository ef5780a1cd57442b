[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_home_pkg.sv fau_rr_arb.sv fau_home_sf_wait.sv fau_home_sf_wait_turn.sv --top fau_home_sf_wait_turn
prep -top fau_home_sf_wait_turn

[files]
../../rtl/fau_home_pkg.sv
../../rtl/fau_rr_arb.sv
../../rtl/fau_home_sf_wait.sv
fau_home_sf_wait_turn.sv
