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

.PHONY: all lint test list-tests elab model clean check-tools $(TESTS)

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
