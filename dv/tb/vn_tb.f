+incdir+dv/tb
dv/tb/vn_tb_sys_if.sv
dv/tb/vn_tb_axil_if.sv
dv/tb/vn_tb_axi_if.sv
dv/tb/vn_tb_axis_if.sv
dv/tb/vn_tb_pkg.sv
dv/tb/vn_tb_env.sv
dv/tb/vn_tb_tests.sv
dv/tb/vn_tb_monitor.sv
dv/tb/vn_tb_source_monitor.sv
dv/tb/vn_tb_cover.sv
