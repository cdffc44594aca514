$(eval $(call sim_test,tbg,tb_tbg,dv/unit/tbg/tb.f,,$(PYTHON) dv/unit/tbg/gen.py))
