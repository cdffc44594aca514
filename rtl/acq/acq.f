jh_acq_tau_table.sv
jh_acq_segment_table.sv
jh_acq_slope_table.sv
jh_acq_recip_table.sv
jh_acq_log_table.sv
jh_acq_timing_table.sv
jh_acq_share_table.sv
jh_acq_bias_table.sv
jh_acq_cordic.sv
jh_acq_post.sv
jh_acq.sv
jh_acq_checker.sv
