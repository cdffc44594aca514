$(eval $(call sim_test,select_chain,tb_select,dv/unit/select/tb.f,,$(PYTHON) dv/unit/select/gen.py chain))
$(eval $(call sim_test,select_reset,tb_select,dv/unit/select/tb.f,,$(PYTHON) dv/unit/select/gen.py reset))
