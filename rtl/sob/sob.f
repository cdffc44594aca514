jh_hold_pipe.sv
jh_hold.sv
jh_hold_checker.sv
