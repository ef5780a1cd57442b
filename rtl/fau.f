rtl/fau_pkg.sv
rtl/fau_ram_1p.sv
rtl/fau_ram_1r1w.sv
rtl/fau_reset_sync.sv
rtl/fau_ready_ctrl.sv
rtl/fau_fifo.sv
rtl/fau_rr_arb.sv
rtl/fau_ingress.sv
rtl/fau_sched.sv
rtl/fau_store.sv
rtl/fau_alu.sv
rtl/fau_agent.sv
rtl/fau_sync.sv
rtl/fau_egress.sv
rtl/fau_regs.sv
rtl/fau_top.sv
