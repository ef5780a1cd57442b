+incdir+dv/tb
dv/tb/tb.vlt
dv/tb/fau_tb_if.sv
dv/tb/fau_tb_pkg.sv
dv/tb/fau_tb_edge_monitor.sv
dv/tb/fau_tb.sv
