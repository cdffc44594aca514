rtl/jh_pkg.sv
rtl/lib/jh_rst_sync.sv
rtl/lib/jh_rst_sync_request.sv
rtl/lib/jh_ram_sp.sv
rtl/lib/jh_ram_1r1w.sv
-F rtl/out/out.f
dv/unit/out/tb_out_small.sv
dv/unit/out/tb_out.sv
