[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -USYNTHESIS fau_home_pkg.sv fau_home_sf_sweep.sv fau_home_sf_sweep_mutant.sv fau_home_sf_sweep_equiv.sv --top fau_home_sf_sweep_equiv
prep -top fau_home_sf_sweep_equiv

[files]
fau_home_pkg.sv
fau_home_sf_sweep.sv
fau_home_sf_sweep_mutant.sv
fau_home_sf_sweep_equiv.sv
