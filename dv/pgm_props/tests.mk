TESTS += test-pgm-props test-pgm-props-step-writes

# block-table writes of lookup steps never fail here; the next target lets them fail
test-pgm-props:
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,1,-G StepWriteErrors=0)
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,2,-G StepWriteErrors=0)
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,3,-G StepWriteErrors=0)

test-pgm-props-step-writes:
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,1,)
	$(call sim_test,dv/pgm_props/tb_pgm_props.f,,tb,2,)
