jh_host_cfg_copy.sv
jh_host.sv
jh_host_checker.sv
