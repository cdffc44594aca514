rtl/jh_pkg.sv
rtl/lib/jh_ram_1r1w.sv
rtl/sob/jh_hold_pipe.sv
rtl/sob/jh_hold.sv
rtl/sob/jh_hold_checker.sv
dv/unit/hold/tb_hold.sv
