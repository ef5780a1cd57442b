[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -USYNTHESIS fau_home_pkg.sv fau_fifo.sv fau_rr_arb.sv fau_home_data_fill.sv fau_home_data_fill_mutant.sv fau_home_data_fill_equiv.sv --top fau_home_data_fill_equiv
prep -top fau_home_data_fill_equiv
memory_map

[files]
fau_home_pkg.sv
fau_fifo.sv
fau_rr_arb.sv
fau_home_data_fill.sv
fau_home_data_fill_mutant.sv
fau_home_data_fill_equiv.sv
