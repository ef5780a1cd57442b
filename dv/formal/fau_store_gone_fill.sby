[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_store_fill.sv fau_store_gone_fill.sv --top fau_store_gone_fill
prep -top fau_store_gone_fill
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_store_fill.sv
fau_store_gone_fill.sv
