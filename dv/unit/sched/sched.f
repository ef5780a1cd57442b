rtl/fau_pkg.sv
rtl/fau_fifo.sv
rtl/fau_rr_arb.sv
rtl/fau_sched_cam.sv
rtl/fau_sched_snoop.sv
rtl/fau_sched_table.sv
rtl/fau_sched_issue.sv
rtl/fau_sched.sv
rtl/chk/fau_sched_chk.sv
rtl/chk/fau_sched_cov.sv
dv/unit/sched/fau_sched_tb.sv
