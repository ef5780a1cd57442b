rtl/fau_pkg.sv
rtl/fau_ram_1p.sv
rtl/fau_fifo.sv
rtl/fau_sync_pick.sv
rtl/fau_sync_evq.sv
rtl/fau_sync_barrier.sv
rtl/fau_sync_sweep.sv
rtl/fau_sync.sv
rtl/chk/fau_sync_chk.sv
rtl/chk/fau_sync_cov.sv
dv/unit/sync/tb_fau_sync.sv
