[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_fifo.sv fau_rr_arb.sv fau_egress.sv fau_egress_fair.sv --top fau_egress_fair
prep -top fau_egress_fair
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_fifo.sv
../../rtl/fau_rr_arb.sv
../../rtl/fau_egress.sv
fau_egress_fair.sv
