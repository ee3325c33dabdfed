dv/tb/vh_tb_if.sv
dv/tb/vh_tb_pkg.sv
dv/tb/vh_ref_mon.sv
dv/tb/tb_top.sv
