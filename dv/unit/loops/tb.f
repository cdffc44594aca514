rtl/jh_pkg.sv
rtl/lib/jh_ram_1r1w.sv
rtl/lib/jh_tag_shift.sv
-F rtl/loops/loops_deps.f
-F rtl/loops/loops.f
dv/unit/loops/tb_loops.sv
