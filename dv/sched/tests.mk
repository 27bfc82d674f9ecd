# Unit testbench of fk_sched with fk_btc: mixed traffic with faults, teardown and a reset in
# mid-traffic on three seeds; the directed cases (batch formation, deficit carry-over, check
# order, echoed fields, FILL length refusals, job slots held until the result leaves, credit
# and acceptance while a job limit or teardown mask changes around a header); weighted shares
# of eight backlogged tenants, of the same eight weighted 8, 3, 4, 2, 6, 7, 5, 1 with jobs of
# 32 blocks, and of four of which two batch; on both builds.

SCHED_SEEDS := 1 2 3
SCHED_MODES := +fair +fair,+order +fair,+batch +directed
comma := ,

TESTS += test-sched

test-sched:
	$(foreach build,large small,$(foreach seed,$(SCHED_SEEDS),\
	  $(call sim_test,dv/sched/sched_$(build).f,,tb,$(seed),) &&) \
	  $(foreach mode,$(SCHED_MODES),\
	  $(call sim_test,dv/sched/sched_$(build).f,,tb,1,$(subst $(comma), ,$(mode))) &&)) true
	$(call sim_test_random_state,dv/sched/sched_large.f,,tb,4,fk_sched,)
