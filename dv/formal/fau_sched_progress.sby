[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFAU_REDUCED fau_pkg.sv fau_rr_arb.sv fau_sched_issue.sv fau_sched_progress.sv --top fau_sched_progress
prep -top fau_sched_progress

[files]
rtl/fau_pkg.sv
rtl/fau_rr_arb.sv
rtl/fau_sched_issue.sv
dv/formal/fau_sched_progress.sv
