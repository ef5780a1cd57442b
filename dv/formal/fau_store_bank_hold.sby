[options]
mode prove

[engines]
abc pdr

[script]
# the data banks and the operation unit are cut, so row data and CAS and WAITNE outcomes are free
read_slang -USYNTHESIS -DFAU_REDUCED --blackboxed-module fau_ram_1p --blackboxed-module fau_alu_exec fau_pkg.sv fau_ram_1p.sv fau_alu_adder.sv fau_alu_exec.sv fau_alu.sv fau_store_banks.sv fau_store_bank_hold.sv --top fau_store_bank_hold
cutpoint -blackbox
prep -top fau_store_bank_hold

[files]
../../rtl/fau_pkg.sv
../../rtl/fau_ram_1p.sv
../../rtl/fau_alu_adder.sv
../../rtl/fau_alu_exec.sv
../../rtl/fau_alu.sv
../../rtl/fau_store_banks.sv
fau_store_bank_hold.sv
