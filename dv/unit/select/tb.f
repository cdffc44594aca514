rtl/jh_pkg.sv
rtl/lib/jh_ram_1r1w.sv
-F rtl/select/select.f
dv/unit/select/tb_select.sv
