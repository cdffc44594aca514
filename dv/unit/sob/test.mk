$(eval $(call sim_test,sob,tb_sob,dv/unit/sob/tb.f,,$(PYTHON) dv/unit/sob/gen.py))
