rtl/jh_pkg.sv
rtl/lib/jh_ram_1r1w.sv
-F rtl/loops/loops_deps.f
-F rtl/loops/loops.f
dv/unit/loops/tb_loops.sv
