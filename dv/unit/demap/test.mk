$(eval $(call sim_test,demap,tb_demap,dv/unit/demap/tb.f,,$(PYTHON) dv/unit/demap/gen.py))
