TESTS += test-pgm-props test-pgm-props-step-writes

# block-table reads fail only one at a time here; the next target holds read errors on an entry
# until a write or a lookup's post replaces it
test-pgm-props:
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,1,-G HeldReadErrors=0)
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,2,-G HeldReadErrors=0)
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,3,-G HeldReadErrors=0)

test-pgm-props-step-writes:
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,1,)
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,2,)
