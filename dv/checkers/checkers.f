jh_control_checker.sv
jh_drain_checker.sv
jh_control_bind.sv
