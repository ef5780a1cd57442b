[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -USYNTHESIS fau_home_pkg.sv fau_home_table_txn_collect.sv fau_home_table_txn_cmd.sv fau_home_table_txn.sv fau_home_table_txn_mutant.sv fau_home_table_txn_equiv.sv --top fau_home_table_txn_equiv
prep -top fau_home_table_txn_equiv

[files]
fau_home_pkg.sv
fau_home_table_txn_collect.sv
fau_home_table_txn_cmd.sv
fau_home_table_txn.sv
fau_home_table_txn_mutant.sv
fau_home_table_txn_equiv.sv
