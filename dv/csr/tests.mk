TESTS += test-csr

test-csr:
	$(call sim_test,dv/csr/tb_csr_large.f,,tb,11,)
	$(call sim_test,dv/csr/tb_csr_small.f,,tb,12,)
