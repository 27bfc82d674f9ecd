# Unit testbench of the attention array (fk_qk, fk_smx, fk_pv) on both builds: directed
# accuracy cases, then random batched traffic with att_out backpressure and header-only
# results; one seed resets in mid-traffic, one runs at full rate, two start from a random
# register state, and one also drives Q beats at full rate.

ARRAY_MODEL := dv/array/array_model.c

TESTS += test-array

test-array:
	$(foreach build,large small,\
	  $(call sim_test,dv/array/array_$(build).f,$(ARRAY_MODEL),tb,1,) && \
	  $(call sim_test,dv/array/array_$(build).f,$(ARRAY_MODEL),tb,2,+reset_at=3000 +backpressure=60) && \
	  $(call sim_test,dv/array/array_$(build).f,$(ARRAY_MODEL),tb,3,+backpressure=0 +slot_delay=0) &&) true
	$(call sim_test_random_state,dv/array/array_small.f,$(ARRAY_MODEL),tb,4,fk_pv,)
	$(call sim_test_random_state,dv/array/array_large.f,$(ARRAY_MODEL),tb,5,fk_qk,)
	$(call sim_test,dv/array/array_large.f,$(ARRAY_MODEL),tb,6,+backpressure=0 +slot_delay=0 +q_full_rate)
