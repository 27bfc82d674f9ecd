# Unit testbench of fk_kvdma: random latency, interleaved read data, backpressure, error
# responses, a reset in mid-traffic and the full-rate measurement, on both builds; then read
# data interleaved beat by beat across every due burst, readers that keep one bank busy,
# batched tasks of four members, header beats on a busy write port, header beats and entry
# writes in the reserved cycles of the lookup slots under FILL traffic, entries held past their
# entry cycles beside FILL bursts that always wait, failed bursts that end together on every
# lane, and a random initial state.

TESTS += test-kvdma test-kvdma-perf

test-kvdma:
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,31,)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,32,)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,35,+rotate)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,36,+rotate)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,37,+hammer)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,38,+hammer)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,39,+batch)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,40,+batch)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,43,+hdrbusy)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,45,+hdrbusy)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,46,+resv)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,47,+resv)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,48,+entryhold)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,49,+entryhold)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,50,+errlanes)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,51,+errlanes)
	$(call sim_test_random_state,dv/kvdma/kvdma_large.f,,tb,33,fk_kvdma,)
	$(call sim_test_random_state,dv/kvdma/kvdma_small.f,,tb,34,fk_kvdma,)

# fraction of read beats that carry K/V at full rate, 50,000 cycles a case, both builds
test-kvdma-perf:
	set -o pipefail; $(call sim_test,dv/kvdma/kvdma_large.f,,tb,41,+perf) | grep -E "^full rate|PASS|FAIL|rror"
	set -o pipefail; $(call sim_test,dv/kvdma/kvdma_small.f,,tb,42,+perf) | grep -E "^full rate|PASS|FAIL|rror"
