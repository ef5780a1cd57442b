[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFAU_REDUCED -USYNTHESIS fau_pkg.sv fau_store_fold_add.sv fau_store_partial.sv fau_store_gone_partial.sv --top fau_store_gone_partial
prep -top fau_store_gone_partial
memory_map

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_store_fold_add.sv
../../rtl/fau_store_partial.sv
fau_store_gone_partial.sv
