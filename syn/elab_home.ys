read_slang syn/fau_macros_bb.sv -f rtl/fau_home.f --top fau_home_top

check:
hierarchy -check -top fau_home_top
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
