$(eval $(call sim_test,hold,tb_hold,dv/unit/hold/tb.f,+cycles=60000,))
$(eval $(call sim_test,hold_longest,tb_hold,dv/unit/hold/tb.f,+cycles=60000 +mode=longest,))
