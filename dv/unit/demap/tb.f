rtl/jh_pkg.sv
-F rtl/demap/demap.f
dv/unit/demap/tb_demap.sv
