rtl/jh_pkg.sv
rtl/lib/jh_rst_sync.sv
rtl/lib/jh_rst_sync_request.sv
rtl/lib/jh_ram_sp.sv
rtl/lib/jh_ram_1r1w.sv
rtl/lib/jh_tag_shift.sv
-F rtl/front/front.f
-F rtl/chan/chan.f
-F rtl/select/select.f
-F rtl/sob/sob.f
-F rtl/acq/acq.f
-F rtl/loops/loops.f
-F rtl/demap/demap.f
-F rtl/out/out.f
-F rtl/plan/plan.f
-F rtl/report/report.f
-F rtl/tbg/tbg.f
-F rtl/host/host.f
rtl/jh_top.sv
