TESTS += test-rtree

# fixed seeds on both builds, then each build again from a random start state of the unit
test-rtree:
	$(call sim_test,dv/rtree/tb_rtree_large.f,,tb,21,)
	$(call sim_test,dv/rtree/tb_rtree_small.f,,tb,22,)
	$(call sim_test_random_state,dv/rtree/tb_rtree_large.f,,tb,23,fk_rtree,)
	$(call sim_test_random_state,dv/rtree/tb_rtree_small.f,,tb,24,fk_rtree,)
