rtl/jh_pkg.sv
rtl/lib/jh_rst_sync_request.sv
rtl/lib/jh_ram_sp.sv
rtl/lib/jh_ram_1r1w.sv
-F rtl/plan/plan.f
-F rtl/report/report.f
dv/checkers/jh_control_checker.sv
dv/unit/plan_report/tb_plan_report.sv
dv/unit/plan_report/tb_plan_report_wrap.sv
dv/unit/plan_report/tb_plan_report_slots.sv
dv/unit/plan_report/tb_plan_report_time.sv
