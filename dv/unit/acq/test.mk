$(eval $(call sim_test,acq,tb_acq,dv/unit/acq/tb.f,+verilator+error+limit+1000,$(PYTHON) dv/unit/acq/gen.py))
