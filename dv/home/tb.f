+incdir+dv/home
dv/home/fau_home_tb_if.sv
dv/home/fau_home_tb_pkg.sv
dv/home/fau_home_mem_model.sv
dv/home/fau_home_tb.sv
