jh_host.sv
jh_host_checker.sv
