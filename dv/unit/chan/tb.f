rtl/jh_pkg.sv
-F rtl/chan/chan.f
dv/unit/chan/tb_chan.sv
