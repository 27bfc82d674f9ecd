# Unit testbench of fk_sched with fk_btc: mixed traffic with faults, teardown and a reset in
# mid-traffic on three seeds, then weighted shares of eight backlogged tenants, on both builds.

SCHED_SEEDS := 1 2 3

TESTS += test-sched

test-sched:
	$(foreach build,large small,$(foreach seed,$(SCHED_SEEDS),\
	  $(call sim_test,dv/sched/sched_$(build).f,,tb,$(seed),) &&) \
	  $(call sim_test,dv/sched/sched_$(build).f,,tb,1,+fair) &&) true
	$(call sim_test_random_state,dv/sched/sched_large.f,,tb,4,fk_sched,)
