# Top-level tests of fk_top, one make target per test and build (test-top-NAME-BUILD). Every run
# starts the engine from a random two-state initial state, with assertions on and a fixed seed.

TOP_TESTS_LARGE := smoke ring decode accuracy drafts prefix l1 quota perf fairness reset axierr
TOP_TESTS_SMALL := smoke ring decode drafts prefix perf fairness reset

# corner cases, random traffic on fixed seeds, and the small build's share of the large build's tests
CORNER_TESTS_LARGE := random1 random2 random3 exhaust domains lruorder pins quotawm lookupzero tdlookup wrfence cqfull midreset axilanes ringfault shared1024 cmdargs
CORNER_TESTS_SMALL := accuracy l1 quota axierr random1 random2 random3 exhaust domains lruorder pins quotawm lookupzero tdlookup wrfence cqfull midreset axilanes ringfault cmdargs exhaustfull
TOP_TESTS_LARGE += $(CORNER_TESTS_LARGE)
TOP_TESTS_SMALL += $(CORNER_TESTS_SMALL)
TOP_SEED_random1 := 161
TOP_SEED_random2 := 162
TOP_SEED_random3 := 163
TOP_SEED_exhaust := 164
TOP_SEED_domains := 165
TOP_SEED_lruorder := 166
TOP_SEED_pins := 167
TOP_SEED_quotawm := 168
TOP_SEED_lookupzero := 169
TOP_SEED_tdlookup := 170
TOP_SEED_wrfence := 171
TOP_SEED_cqfull := 172
TOP_SEED_midreset := 173
TOP_SEED_axilanes := 174
TOP_SEED_ringfault := 175
TOP_SEED_shared1024 := 176
TOP_SEED_cmdargs := 177
TOP_SEED_exhaustfull := 178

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

# decode path, batching and the radix tree
DECODE_TESTS := perfmix beats64 latency scorerange pktorder batch batchfair nodestep treeiso lrurace checklat batchperf freeerr
DECODE_TESTS += treeisofast prefixerr
TOP_TESTS_LARGE += $(DECODE_TESTS)
TOP_TESTS_SMALL += $(DECODE_TESTS)
TOP_SEED_perfmix := 141
TOP_SEED_beats64 := 142
TOP_SEED_latency := 143
TOP_SEED_scorerange := 144
TOP_SEED_pktorder := 145
TOP_SEED_batch := 146
TOP_SEED_batchfair := 147
TOP_SEED_nodestep := 148
TOP_SEED_treeiso := 149
TOP_SEED_lrurace := 150
TOP_SEED_checklat := 151
TOP_SEED_batchperf := 152
TOP_SEED_freeerr := 153
TOP_SEED_treeisofast := 154
TOP_SEED_prefixerr := 155

# lookups whose verify data comes periods late behind decode bursts
TOP_TESTS_LARGE += verifylate
TOP_TESTS_SMALL += verifylate
TOP_SEED_verifylate := 156

# DECODE packets beside a copying APPEND and a rolled-back COMMIT
TOP_TESTS_LARGE += race
TOP_TESTS_SMALL += race
TOP_SEED_race := 116

# speculative rollbacks, memory limits of the lookup latency, resets with a first-cycle access
EDGE_TESTS := specnull commithold verifyedge hdredge rstfirst tokedge tokissue
TOP_TESTS_LARGE += $(EDGE_TESTS)
TOP_TESTS_SMALL += $(EDGE_TESTS)
TOP_SEED_specnull := 181
TOP_SEED_commithold := 182
TOP_SEED_verifyedge := 183
TOP_SEED_hdredge := 184
TOP_SEED_rstfirst := 185
TOP_SEED_tokedge := 186
TOP_SEED_tokissue := 187

# isolation faults: failed PREFIX completion and nodes, teardown, charges, head-of-line, command ids
FAULT_TESTS := failcycle reinsert tdabort stopcharge hol seqpair cplids
# the cases do not depend on the build, so they run on the small one
TOP_TESTS_SMALL += $(FAULT_TESTS)
TOP_SEED_failcycle := 192
TOP_SEED_reinsert := 193
TOP_SEED_tdabort := 194
TOP_SEED_stopcharge := 195
TOP_SEED_hol := 196
TOP_SEED_seqpair := 197
TOP_SEED_cplids := 198

# isolation of one tenant from another's outcomes: page supply, command allocation, FILL refusals, FREE length,
# host reads and completion ids; they run on the small build, because only the number of command ids depends
# on the build and the unit test of fk_cmdq faults two rings at both sizes
ISO_TESTS := missreserve appendevict fillrefuse freeremove hostorder ringfaults
TOP_TESTS_SMALL += $(ISO_TESTS)
TOP_SEED_missreserve := 201
TOP_SEED_appendevict := 202
TOP_SEED_fillrefuse := 203
TOP_SEED_hostorder := 204
TOP_SEED_ringfaults := 205
TOP_SEED_freeremove := 206

# isolation from other tenants' tree contents: random traffic, a failed PREFIX's release, releases of unfilled nodes
ISO2_TESTS := treeisorand releaseiso unpiniso
TOP_TESTS_SMALL += $(ISO2_TESTS)
TOP_SEED_treeisorand := 207
TOP_SEED_releaseiso := 208
TOP_SEED_unpiniso := 209

# the fairness test with weights 8, 3, 4, 2, 6, 7, 5, 1 and jobs of 32 blocks (FAIR_TOKENS=N for
# another length), on the seeds of the fairness test
FAIR_TOKENS ?=
define top_fairorder
TESTS += test-top-fairorder-$(1)
.PHONY: test-top-fairorder-$(1)
test-top-fairorder-$(1): $$(TOP_MODEL_LIB)
	$$(call sim_test_random_state,dv/top/tb_$(1).f,$$(call sim_c_library,$$(TOP_MODEL_LIB)),tb,$(2),fk_top,+test=fairness +fair_order $$(if $$(FAIR_TOKENS),+fair_tokens=$$(FAIR_TOKENS)))
endef

# faults at the ports: result echo, job slots held to the result, error counters, FILL length refusals,
# credit at the edges of a teardown and at the last free job slots
PORT_TESTS := echo slothold filllen creditlag errcount creditedge refusedslots
TOP_TESTS_LARGE += $(PORT_TESTS)
TOP_TESTS_SMALL += $(PORT_TESTS)
TOP_SEED_echo := 211
TOP_SEED_slothold := 212
TOP_SEED_errcount := 213
TOP_SEED_filllen := 214
TOP_SEED_creditlag := 215
TOP_SEED_creditedge := 221
TOP_SEED_refusedslots := 222

# a header of a tenant at each cycle around the APPLY that lowers its job limit
TOP_TESTS_LARGE += applylimit
TOP_TESTS_SMALL += applylimit
TOP_SEED_applylimit := 220

# outputs at the bottom of BF16's range, and fair shares with the weights in other tenant orders
TOP_TESTS_LARGE += subnormal fairmixed fairdesc fairinter
TOP_TESTS_SMALL += subnormal fairmixed
TOP_SEED_subnormal := 216
TOP_SEED_fairmixed := 217
TOP_SEED_fairdesc := 218
TOP_SEED_fairinter := 219

# every port cycle of lookup steps against their slots, and VERIFY_WAIT written at a period boundary
TOP_TESTS_LARGE += slotcycles periodchange
TOP_TESTS_SMALL += slotcycles periodchange
TOP_SEED_slotcycles := 223
TOP_SEED_periodchange := 224

# filled bits in the last node-command cycles of an odd period, beside the inserts of slot 0
TOP_TESTS_LARGE += nodeodd
TOP_TESTS_SMALL += nodeodd
TOP_SEED_nodeodd := 225

# The C model is compiled once into a library that every top-level run loads, at the level of
# optimization that a run gave its own compile before. It is renamed into place, so that targets
# started together never load a half-written file.
TOP_MODEL_LIB := $(BUILD_DIR)/top/libfk_model.so

$(TOP_MODEL_LIB): dv/model/fk_model.c dv/model/fk_model.h
	@mkdir -p $(dir $@)
	$(MODEL_CC) -O1 -fPIC -shared -o $@.$$$$.tmp dv/model/fk_model.c -lm && mv -f $@.$$$$.tmp $@

# $(call top_test,NAME,BUILD,SEED)
define top_test
TESTS += test-top-$(1)-$(2)
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2): $$(TOP_MODEL_LIB)
	$$(call sim_test_random_state,dv/top/tb_$(2).f,$$(call sim_c_library,$$(TOP_MODEL_LIB)),tb,$(3),fk_top,+test=$(1))
endef

$(foreach name,$(TOP_TESTS_LARGE),$(eval $(call top_test,$(name),large,$(TOP_SEED_$(name)))))
$(foreach name,$(TOP_TESTS_SMALL),$(eval $(call top_test,$(name),small,2$(TOP_SEED_$(name)))))
$(eval $(call top_fairorder,large,$(TOP_SEED_fairness)))
$(eval $(call top_fairorder,small,2$(TOP_SEED_fairness)))

