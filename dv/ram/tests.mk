# RAM wrappers on fifteen shapes, behavioural and mapped to the macro models, against a
# reference memory in the testbench.

TESTS += test-ram

test-ram:
	$(call sim_test,dv/ram/ram_behavioural.f,,tb,1,)
	$(call sim_test,dv/ram/ram_behavioural.f,,tb,2,)
	$(call sim_test,dv/ram/ram_macros.f,,tb,1,)
	$(call sim_test,dv/ram/ram_macros.f,,tb,2,)
