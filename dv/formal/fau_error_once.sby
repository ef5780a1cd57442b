[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_ram_1r1w.sv fau_fifo.sv fau_rr_arb.sv fau_ingress.sv fau_egress.sv fau_error_once.sv --top fau_error_once
prep -top fau_error_once
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_ram_1r1w.sv
../../rtl/fau_fifo.sv
../../rtl/fau_rr_arb.sv
../../rtl/fau_ingress.sv
../../rtl/fau_egress.sv
fau_error_once.sv
