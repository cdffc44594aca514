$(eval $(call sim_test,out,tb_out,dv/unit/out/tb.f,,))
$(eval $(call sim_test,out_small,tb_out_small,dv/unit/out/tb_small.f,+small,))
