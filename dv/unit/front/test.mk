$(eval $(call sim_test,front,tb_front,dv/unit/front/tb.f,,$(PYTHON) dv/unit/front/gen.py))
