# Fomalhaut-KVC build and test entry points.

SHELL := /bin/bash
BUILD_DIR ?= build
BUILDS := large small
TOPS := fk_top

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

include tools/flow.mk

TESTS :=
-include $(sort $(wildcard dv/*/tests.mk))

.PHONY: all lint test list-tests elab model formal clean check-tools $(TESTS)

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME -f rtl/fk_$*.f --top-module fk_top rtl/fk_lint_waivers.vlt
	$(SLANG) -f rtl/fk_$*.f --top fk_top --error-limit 50

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call elab_check,rtl/fk_$*.f,fk_top)

test:
	@test -n "$(strip $(TESTS))" || { echo "make test: no test is registered"; exit 1; }
	$(PYTHON) dv/run_tests.py $(TESTS)

list-tests:
	@echo $(TESTS)

model:
	$(MAKE) -C model

# proof jobs as file:task; a failed, undecided or timed-out job fails the target
SBY ?= sby
FORMAL_TIMEOUT ?= 3600
FORMAL_DIR = $(abspath $(BUILD_DIR))/formal
FORMAL_JOBS := fk_pgm_alloc:bmc fk_pgm_formal:bmc

formal:
	@command -v $(SBY) > /dev/null || { echo "make formal: $(SBY) not found"; exit 1; }
	@failed=""; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job##*:}; start=$$(date +%s); \
	  if (cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$$file-$$task $$file.sby $$task \
	      > /dev/null 2>&1); then status=pass; else status=FAIL; failed="$$failed $$job"; fi; \
	  echo "formal: $$status $$job ($$(( $$(date +%s) - start )) s," \
	    "$(FORMAL_DIR)/$$file-$$task/logfile.txt)"; \
	done; \
	test -z "$$failed" || { echo "make formal: failed:$$failed"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)

# synthesis at the slow corner: one unit of either build, or the whole large build
SYNTH_DIR = $(BUILD_DIR)/synth
SYNTH_BUILD = $(or $(BUILD),large)

.PHONY: synth synth-unit

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit, as in UNIT=fk_lru"; exit 1; }
	@test -f rtl/fk_$(SYNTH_BUILD).f || { echo "synth-unit: BUILD is large or small"; exit 1; }
	tools/synth.sh $(UNIT) rtl/fk_$(SYNTH_BUILD).f $(SYNTH_DIR)/$(SYNTH_BUILD)/$(UNIT)

synth:
	tools/synth.sh fk_top rtl/fk_large.f $(SYNTH_DIR)/large/fk_top
