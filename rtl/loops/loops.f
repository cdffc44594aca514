jh_loops_pkg.sv
jh_loops_coef_table.sv
jh_loops_sin_table.sv
jh_loops_sched.sv
jh_loops_report.sv
jh_loops_interp.sv
jh_loops_detect.sv
jh_loops_update.sv
jh_loops_engine.sv
jh_loops_mf_load.sv
jh_loops_mf_buffer.sv
jh_loops_mf.sv
jh_loops.sv
jh_loops_checker.sv
jh_loops_mf_checker.sv
