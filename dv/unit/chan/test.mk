$(eval $(call sim_test,chan,tb_chan,dv/unit/chan/tb.f,,$(PYTHON) dv/unit/chan/gen.py))
