[options]
mode prove

[engines]
abc pdr

[script]
# the tag rams are read, but no state flop of the property depends on them
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_ram_1r1w.sv fau_store_tags.sv fau_store_gone_tags.sv --top fau_store_gone_tags
prep -top fau_store_gone_tags
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_ram_1r1w.sv
../../rtl/fau_store_tags.sv
fau_store_gone_tags.sv
