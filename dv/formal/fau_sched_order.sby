[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFAU_REDUCED fau_pkg.sv fau_fifo.sv fau_rr_arb.sv fau_sched_cam.sv fau_sched_snoop.sv fau_sched_table.sv fau_sched_issue.sv fau_sched.sv fau_sched_fv_pkg.sv fau_sched_env.sv fau_sched_order.sv --top fau_sched_order
prep -top fau_sched_order
memory_map

[files]
rtl/fau_pkg.sv
rtl/fau_fifo.sv
rtl/fau_rr_arb.sv
rtl/fau_sched_cam.sv
rtl/fau_sched_snoop.sv
rtl/fau_sched_table.sv
rtl/fau_sched_issue.sv
rtl/fau_sched.sv
dv/formal/fau_sched_fv_pkg.sv
dv/formal/fau_sched_env.sv
dv/formal/fau_sched_order.sv
