dv/tb/vh_tb_if.sv
dv/tb/vh_tb_pkg.sv
dv/tb/vh_ref_mon.sv
dv/cov/vh_cov_points.sv
dv/tb/tb_top.sv
dv/cov/vh_cov_write.cpp
