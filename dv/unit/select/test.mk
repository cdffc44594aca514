$(eval $(call sim_test,select_chain,tb_select,dv/unit/select/tb.f,,$(PYTHON) dv/unit/select/gen.py chain))
$(eval $(call sim_test,select_reset,tb_select,dv/unit/select/tb.f,,$(PYTHON) dv/unit/select/gen.py reset))
$(eval $(call sim_test,select_full,tb_select,dv/unit/select/tb.f,,$(PYTHON) dv/unit/select/gen.py full))
$(eval $(call sim_test,select_history,tb_select,dv/unit/select/tb.f,,$(PYTHON) dv/unit/select/gen.py history))
