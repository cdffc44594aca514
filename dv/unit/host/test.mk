$(eval $(call sim_test,host,tb_host,dv/unit/host/tb.f,,$(PYTHON) dv/unit/host/gen.py))
