read_slang -DFAU_REDUCED syn/fau_macros_bb.sv -f rtl/fau.f --top fau_top
script syn/elab.ys check:
