rtl/jh_pkg.sv
rtl/lib/jh_ram_1r1w.sv
rtl/select/jh_select_pkg.sv
rtl/select/jh_select_table_pkg.sv
rtl/select/jh_select_nco.sv
rtl/select/jh_select_rrc.sv
-F rtl/loops/loops.f
dv/unit/loops/tb_loops.sv
