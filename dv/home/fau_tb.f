+incdir+dv/tb
+incdir+dv/home/plug
dv/tb/tb.vlt
dv/tb/fau_tb_if.sv
dv/tb/fau_tb_pkg.sv
dv/tb/fau_tb_edge_monitor.sv
dv/home/fau_home_mem_model.sv
dv/home/fau_home_tb_race.sv
dv/home/plug/fau_home_plug_if.sv
dv/home/plug/fau_home_plug_pkg.sv
dv/home/plug/fau_home_plug_mux.sv
dv/home/plug/fau_home_plug_fabric.sv
dv/home/plug/fau_home_plug_perf.sv
dv/home/plug/fau_home_fau_tb.sv
