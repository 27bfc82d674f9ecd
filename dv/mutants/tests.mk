# Planted one-line faults of the mutant table (deliberate test bugs, each in a copy of the tree
# under build/mutants/). Every row runs one seed of one build, and only a survivor of that runs
# the unit's whole test target. The whole table is a CI step of its own, outside make test.

.PHONY: mutants test-mutants mutant-sim

# parallel rows; all cores when left empty
MUTANT_JOBS ?=

mutants: test-mutants

test-mutants:
	$(PYTHON) dv/mutants/run.py --escalate $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) --results $(BUILD_DIR)/mutants/ci_results.txt

# one run of a unit testbench inside a mutant's copy, called by run.py with the MUTANT_ settings
mutant-sim:
	@test -n "$(MUTANT_FILELIST)" && test -n "$(MUTANT_SEED)" || { echo "mutant-sim: MUTANT_FILELIST and MUTANT_SEED are needed"; exit 1; }
	$(call sim_test,$(MUTANT_FILELIST),$(MUTANT_C),tb,$(MUTANT_SEED),$(MUTANT_ARGS))

# waived rows proved equivalent to the RTL, each on its own unit at the small build
EQUIV_MUTANTS := m19 m26
EQUIV_TIMEOUT ?= 1800

.PHONY: mutants-equiv

mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --timeout $(EQUIV_TIMEOUT) --work $(BUILD_DIR)/mutants-equiv $(EQUIV_MUTANTS)
