rtl/jh_pkg.sv
rtl/lib/jh_ram_1r1w.sv
rtl/sob/jh_sob_pkg.sv
rtl/sob/jh_sob_recip_rom.sv
rtl/sob/jh_sob_wide_mul.sv
rtl/sob/jh_sob_window.sv
rtl/sob/jh_sob_seg.sv
rtl/sob/jh_sob_rotate.sv
rtl/sob/jh_sob_dft.sv
rtl/sob/jh_sob_peak.sv
rtl/sob/jh_sob_metric.sv
rtl/sob/jh_sob_decide.sv
rtl/sob/jh_sob_engine.sv
rtl/sob/jh_sob.sv
rtl/sob/jh_sob_checker.sv
dv/unit/sob/tb_sob.sv
