$(eval $(call sim_test,front,tb_front,dv/unit/front/tb.f,,$(PYTHON) dv/unit/front/gen.py))
$(eval $(call sim_test,front_latency0,tb_front,dv/unit/front/tb.f,+amp_latency=0,$(PYTHON) dv/unit/front/gen.py))
$(eval $(call sim_test,front_latency63,tb_front,dv/unit/front/tb.f,+amp_latency=63,$(PYTHON) dv/unit/front/gen.py))
$(eval $(call sim_test,front_limits,tb_front_limits,dv/unit/front/tb_limits.f,,))
