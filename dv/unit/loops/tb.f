rtl/jh_pkg.sv
-F rtl/loops/loops.f
dv/unit/loops/tb_loops.sv
