dv/tb/jh_tb_pkg.sv
dv/tb/jh_tb_expect_pkg.sv
dv/tb/jh_tb_axil_checker.sv
dv/tb/jh_tb_axis_checker.sv
dv/tb/jh_tb_cover.sv
dv/tb/jh_tb.sv
