# Unit testbench of fk_kvdma: random latency, interleaved read data, backpressure, error
# responses, a reset in mid-traffic and the full-rate measurement, on both builds; then read
# data interleaved beat by beat across every due burst, and a random initial state.

TESTS += test-kvdma

test-kvdma:
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,31,)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,32,)
	$(call sim_test,dv/kvdma/kvdma_large.f,,tb,35,+rotate)
	$(call sim_test,dv/kvdma/kvdma_small.f,,tb,36,+rotate)
	$(call sim_test_random_state,dv/kvdma/kvdma_large.f,,tb,33,fk_kvdma,)
	$(call sim_test_random_state,dv/kvdma/kvdma_small.f,,tb,34,fk_kvdma,)
