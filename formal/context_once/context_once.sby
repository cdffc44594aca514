[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 24
reach: mode cover
reach: depth 24
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D JH_PROVE_CONTEXT_ONCE jh_pkg.sv jh_rst_sync_request.sv jh_ram_sp.sv jh_ram_1r1w.sv jh_plan_pkg.sv jh_plan_bank.sv jh_plan_store.sv jh_plan_walk.sv jh_plan_arm.sv jh_plan_release.sv jh_plan.sv jh_report_fifo.sv jh_report_order.sv jh_report.sv jh_plan_report_formal.sv --top jh_plan_report_formal
prep -top jh_plan_report_formal
async2sync

[files]
../../rtl/jh_pkg.sv
../../rtl/lib/jh_rst_sync_request.sv
../../rtl/lib/jh_ram_sp.sv
../../rtl/lib/jh_ram_1r1w.sv
../../rtl/plan/jh_plan_pkg.sv
../../rtl/plan/jh_plan_bank.sv
../../rtl/plan/jh_plan_store.sv
../../rtl/plan/jh_plan_walk.sv
../../rtl/plan/jh_plan_arm.sv
../../rtl/plan/jh_plan_release.sv
../../rtl/plan/jh_plan.sv
../../rtl/report/jh_report_fifo.sv
../../rtl/report/jh_report_order.sv
../../rtl/report/jh_report.sv
../jh_plan_report_formal.sv
