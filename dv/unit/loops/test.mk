$(eval $(call sim_test,loops,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000,$(PYTHON) dv/unit/loops/gen.py))
$(eval $(call sim_test,loops_quality,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +quality,$(PYTHON) dv/unit/loops/gen.py))
