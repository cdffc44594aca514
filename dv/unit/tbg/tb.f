rtl/jh_pkg.sv
rtl/lib/jh_tag_shift.sv
rtl/lib/jh_rst_sync.sv
-F rtl/tbg/tbg.f
dv/unit/tbg/tb_tbg.sv
