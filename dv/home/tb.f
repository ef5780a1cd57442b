+incdir+dv/home
dv/home/fau_home_tb_if.sv
dv/home/fau_home_tb_pkg.sv
dv/home/fau_home_mem_model.sv
dv/home/fau_home_tb_race.sv
dv/tb/fau_tb_edge_monitor.sv
dv/home/fau_home_tb.sv
