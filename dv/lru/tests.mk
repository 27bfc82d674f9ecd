# The LRU proof's harness in the simulator with random requests, at the proof's 4 pages and at
# 16, with its properties as concurrent assertions. The link RAMs start with random words, as
# the proof's do. test-lru-unwritten starts them unknown instead.

TESTS += test-lru test-lru-unwritten

test-lru:
	$(call sim_test_random_state,dv/lru/tb_lru.f,,tb,51,fk_ram_1r1w,)
	$(call sim_test_random_state,dv/lru/tb_lru_16.f,,tb,52,fk_ram_1r1w,)

test-lru-unwritten:
	$(call sim_test,dv/lru/tb_lru.f,,tb,53,)
