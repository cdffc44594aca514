rtl/jh_pkg.sv
rtl/lib/jh_tag_shift.sv
-F rtl/demap/demap.f
dv/unit/demap/tb_demap.sv
