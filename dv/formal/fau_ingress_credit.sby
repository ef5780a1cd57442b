[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_ram_1r1w.sv fau_fifo.sv fau_ingress.sv fau_ingress_credit.sv --top fau_ingress_credit
prep -top fau_ingress_credit
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_fifo.sv
../../rtl/fau_ram_1r1w.sv
../../rtl/fau_ingress.sv
fau_ingress_credit.sv
