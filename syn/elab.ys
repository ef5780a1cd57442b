read_slang syn/fau_macros_bb.sv -f rtl/fau.f --top fau_top

check:
hierarchy -check -top fau_top
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
