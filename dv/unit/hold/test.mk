$(eval $(call sim_test,hold,tb_hold,dv/unit/hold/tb.f,+cycles=60000,))
