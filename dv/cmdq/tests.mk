TESTS += test-cmdq

# fixed seeds on both builds, then each build again from a random start state of the unit
test-cmdq:
	$(call sim_test,dv/cmdq/tb_cmdq_large.f,,tb,31,)
	$(call sim_test,dv/cmdq/tb_cmdq_small.f,,tb,32,)
	$(call sim_test_random_state,dv/cmdq/tb_cmdq_large.f,,tb,33,fk_cmdq,)
	$(call sim_test_random_state,dv/cmdq/tb_cmdq_small.f,,tb,34,fk_cmdq,)
