# Top-level tests of fk_top, one make target per test and build (test-top-NAME-BUILD). Every run
# starts the engine from a random two-state initial state, with assertions on and a fixed seed.

TOP_TESTS_LARGE := smoke ring decode accuracy drafts prefix l1 quota perf fairness reset axierr
TOP_TESTS_SMALL := smoke ring decode drafts prefix perf fairness reset

TOP_SEED_smoke := 101
TOP_SEED_ring := 102
TOP_SEED_decode := 103
TOP_SEED_accuracy := 104
TOP_SEED_drafts := 105
TOP_SEED_prefix := 106
TOP_SEED_l1 := 107
TOP_SEED_quota := 108
TOP_SEED_perf := 109
TOP_SEED_fairness := 110
TOP_SEED_reset := 111
TOP_SEED_axierr := 112

# design-review cases and teardown
TOP_TESTS_LARGE += r2 r5 teardown
TOP_SEED_r2 := 113
TOP_SEED_r5 := 114
TOP_SEED_teardown := 115

# corner cases, random traffic on fixed seeds, and the small build's share of the large build's tests
TOP_TESTS_SMALL += accuracy l1 quota axierr
TOP_TESTS_LARGE += random1 random2 random3
TOP_TESTS_SMALL += random1 random2 random3
TOP_SEED_random1 := 131
TOP_SEED_random2 := 132
TOP_SEED_random3 := 133
TOP_TESTS_LARGE += exhaust isolation lruorder pins quotawm
TOP_TESTS_SMALL += exhaust isolation lruorder pins quotawm
TOP_SEED_exhaust := 134
TOP_SEED_isolation := 135
TOP_SEED_lruorder := 136
TOP_SEED_pins := 137
TOP_SEED_quotawm := 138
TOP_TESTS_LARGE += lookupzero
TOP_TESTS_SMALL += lookupzero
TOP_SEED_lookupzero := 139
TOP_TESTS_LARGE += tdlookup
TOP_TESTS_SMALL += tdlookup
TOP_SEED_tdlookup := 140
TOP_TESTS_LARGE += wrfence cqfull
TOP_TESTS_SMALL += wrfence cqfull
TOP_SEED_wrfence := 141
TOP_SEED_cqfull := 142
TOP_TESTS_LARGE += midreset axilanes
TOP_TESTS_SMALL += midreset axilanes
TOP_SEED_midreset := 143
TOP_SEED_axilanes := 144
TOP_TESTS_LARGE += ringfault shared1024
TOP_TESTS_SMALL += ringfault
TOP_SEED_ringfault := 145
TOP_SEED_shared1024 := 146
TOP_TESTS_LARGE += cmdargs
TOP_TESTS_SMALL += cmdargs
TOP_SEED_cmdargs := 147
TOP_TESTS_SMALL += exhaustfull
TOP_SEED_exhaustfull := 148

# $(call top_test,NAME,BUILD,SEED)
define top_test
TESTS += test-top-$(1)-$(2)
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2):
	$$(call sim_test_random_state,dv/top/tb_$(2).f,dv/model/fk_model.c,tb,$(3),fk_top,+test=$(1))
endef

$(foreach name,$(TOP_TESTS_LARGE),$(eval $(call top_test,$(name),large,$(TOP_SEED_$(name)))))
$(foreach name,$(TOP_TESTS_SMALL),$(eval $(call top_test,$(name),small,2$(TOP_SEED_$(name)))))
