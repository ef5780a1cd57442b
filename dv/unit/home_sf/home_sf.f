rtl/fau_home_pkg.sv
rtl/fau_ram_1p.sv
rtl/fau_ram_1r1w.sv
rtl/fau_fifo.sv
rtl/fau_rr_arb.sv
rtl/fau_home_sf_bank.sv
rtl/fau_home_sf_claims.sv
rtl/fau_home_sf_wait.sv
rtl/fau_home_sf_plru.sv
rtl/fau_home_sf_sweep.sv
rtl/fau_home_sf.sv
rtl/chk/fau_home_sf_chk.sv
dv/unit/home_sf/fau_home_sf_tb.sv
