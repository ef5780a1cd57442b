[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_home_pkg.sv fau_fifo.sv fau_rr_arb.sv fau_home_mem.sv fau_home_mem_env.sv fau_home_mem_write.sv --top fau_home_mem_write
prep -top fau_home_mem_write
memory_map

[files]
../../rtl/fau_home_pkg.sv
../../rtl/fau_fifo.sv
../../rtl/fau_rr_arb.sv
../../rtl/fau_home_mem.sv
fau_home_mem_env.sv
fau_home_mem_write.sv
