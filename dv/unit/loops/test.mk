$(eval $(call sim_test,loops,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +reset_round +short,$(PYTHON) dv/unit/loops/gen.py --case mixed))
$(eval $(call sim_test,loops_quality,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +quality,$(PYTHON) dv/unit/loops/gen.py --case mixed))
$(eval $(call sim_test,loops_offset,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +offset_limit,$(PYTHON) dv/unit/loops/gen.py --case offset))
$(eval $(call sim_test,loops_peak,tb_loops,dv/unit/loops/tb.f,+verilator+error+limit+1000 +common_start,$(PYTHON) dv/unit/loops/gen.py --case peak))
