read_slang -DFAU_REDUCED syn/fau_macros_bb.sv -f rtl/fau_home.f --top fau_home_top
script syn/elab_home.ys check:
