$(eval $(call sim_test,plan_report_lockstep,tb_plan_report,dv/unit/plan_report/tb.f,,$(PYTHON) dv/unit/plan_report/gen.py lockstep))
$(eval $(call sim_test,plan_report_drain,tb_plan_report,dv/unit/plan_report/tb.f,,$(PYTHON) dv/unit/plan_report/gen.py drain))
$(eval $(call sim_test,plan_report_reset,tb_plan_report,dv/unit/plan_report/tb.f,,$(PYTHON) dv/unit/plan_report/gen.py reset))
$(eval $(call sim_test,plan_report_wrap,tb_plan_report_wrap,dv/unit/plan_report/tb.f,,$(PYTHON) dv/unit/plan_report/gen.py wrap))
