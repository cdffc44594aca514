jh_sob_pkg.sv
jh_sob_recip_rom.sv
jh_sob_wide_mul.sv
jh_sob_window.sv
jh_sob_seg.sv
jh_sob_rotate.sv
jh_sob_dft.sv
jh_sob_peak.sv
jh_sob_metric.sv
jh_sob_decide.sv
jh_sob_engine.sv
jh_sob.sv
jh_sob_checker.sv
jh_hold_pipe.sv
jh_hold.sv
jh_hold_checker.sv
