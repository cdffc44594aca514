jh_host_pkg.sv
jh_host_cfg_copy.sv
jh_host_axil.sv
jh_host_regs.sv
jh_host_refresh.sv
jh_host_tbg.sv
jh_host.sv
jh_host_checker.sv
