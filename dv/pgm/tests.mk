TESTS += test-pgm

test-pgm:
	$(call sim_test,dv/pgm/tb_pgm_large.f,,tb,1,)
	$(call sim_test,dv/pgm/tb_pgm_large.f,,tb,2,)
	$(call sim_test,dv/pgm/tb_pgm_small.f,,tb,3,)
	$(call sim_test,dv/pgm/tb_pgm_small.f,,tb,4,)
	$(call sim_test_random_state,dv/pgm/tb_pgm_small.f,,tb,5,fk_pgm,)
	$(call sim_test_random_state,dv/pgm/tb_pgm_large.f,,tb,6,fk_lru,)
	$(call sim_test,dv/pgm/tb_pgm_alloc.f,,tb_pgm_alloc,7,)
	$(call sim_test,dv/pgm/tb_pgm_alloc.f,,tb_pgm_alloc,8,)
	$(call sim_test,dv/pgm/tb_pgm_pipe_charge.f,,tb_pgm_pipe_charge,9,)
	$(call sim_test,dv/pgm/tb_pgm_pipe_parts.f,,tb_pgm_pipe_parts,10,)
