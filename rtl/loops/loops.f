jh_loops_coef_table.sv
jh_loops_sin_table.sv
jh_loops_sched.sv
jh_loops_engine.sv
jh_loops.sv
