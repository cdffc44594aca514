jh_select_pkg.sv
jh_select_table_pkg.sv
jh_select_frame_buffer.sv
jh_select_nco.sv
jh_select_halfband.sv
jh_select_rrc.sv
jh_select_tracker.sv
jh_select_pipe.sv
jh_select.sv
jh_select_checker.sv
jh_select_pipe_checker.sv
jh_select_nco_checker.sv
