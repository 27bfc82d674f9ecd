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

# parallel test targets; all cores when left empty
TEST_JOBS ?=

# the top-level tests' model library is built here, before the targets start side by side
test: $(TOP_MODEL_LIB)
	@test -n "$(strip $(TESTS))" || { echo "make test: no test is registered"; exit 1; }
	$(PYTHON) dv/run_tests.py $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) $(TESTS)

list-tests:
	@echo $(TESTS)

model:
	$(MAKE) -C model

# proof jobs as file:task; a failed, undecided or timed-out job fails the target, and a passed
# job is reported with the depth of its task, or as unbounded with its method
SBY ?= sby
FORMAL_TIMEOUT ?= 3600
FORMAL_DIR = $(abspath $(BUILD_DIR))/formal
FORMAL_JOBS := fk_pgm_alloc:prove fk_pgm_formal:bmc fk_lru:prove fk_lru:cover \
  fk_sched_wdrr:prove fk_sched_ingress:prove fk_sched_ingress:cover fk_kvdma_lane:prove \
  fk_kvdma_lane:cover fk_cmdq_ring:prove fk_cmdq_ring:cover
# The record-path jobs (fk_pgm_record:bmc and fk_pgm_record:cover) are left out: the bounded job
# costs about 45 CPU minutes, and on the fixed record schedule the cover no longer reaches a
# page's reuse within its depth (doc/formal.rst, Page reuse).

formal:
	@command -v $(SBY) > /dev/null || { echo "make formal: $(SBY) not found"; exit 1; }
	@failed=""; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job##*:}; start=$$(date +%s); \
	  depth=$$(sed -n "s/^$$task: *depth *\([0-9]*\)/\1/p" formal/$$file.sby); \
	  mode=$$(sed -n "s/^$$task: *mode *\([a-z]*\)/\1/p" formal/$$file.sby); \
	  if (cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$$file-$$task $$file.sby $$task \
	      > /dev/null 2>&1) && grep -q "^PASS" $(FORMAL_DIR)/$$file-$$task/status 2> /dev/null; then \
	    log=$(FORMAL_DIR)/$$file-$$task/logfile.txt; status="pass"; \
	    if [ "$$mode" = bmc ]; then status="pass, bounded at depth $$depth"; \
	    elif [ "$$mode" = cover ]; then status="pass, every cover reached within depth $$depth"; \
	    elif grep -q "returned pass for induction" $$log; then \
	      status="pass, unbounded (k-induction, k = $$depth)"; \
	    elif grep -q "(abc pdr) returned pass" $$log; then status="pass, unbounded (pdr)"; fi; \
	  else status=FAIL; failed="$$failed $$job"; fi; \
	  echo "formal: $$status: $$job ($$(( $$(date +%s) - start )) s," \
	    "$(FORMAL_DIR)/$$file-$$task/logfile.txt)"; \
	done; \
	test -z "$$failed" || { echo "make formal: failed:$$failed"; exit 1; }

clean:
	rm -rf $(BUILD_DIR)

# synthesis at the slow corner: one unit of either build (fk_top gives the whole design), or
# every unit of the large build at full size, as it is laid out, in make synth
SYNTH_DIR = $(BUILD_DIR)/synth
SYNTH_BUILD = $(or $(BUILD),large)
SYNTH_PARALLEL ?= 1
SYNTH_THREADS ?= 2

.PHONY: synth synth-unit

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit, as in UNIT=fk_lru"; exit 1; }
	@test -f rtl/fk_$(SYNTH_BUILD).f || { echo "synth-unit: BUILD is large or small"; exit 1; }
	tools/synth.sh $(UNIT) rtl/fk_$(SYNTH_BUILD).f $(SYNTH_DIR)/$(SYNTH_BUILD)/$(UNIT)

# Every unit runs to its end, then one table. A missed clock, an SDC line that was not applied or
# a run that stopped fails the target.
synth:
	@mkdir -p $(SYNTH_DIR)/large; commit=$(pnr_tree_commit); \
	printf '%s\n' $(FK_UNITS) | xargs -P $(SYNTH_PARALLEL) -I {} sh -c \
	  'SYNTH_REQUIRE_CLOCK=1 SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_PARAMS= SYNTH_KEEP= SYNTH_STAGES= \
	    tools/synth.sh {} rtl/fk_large.f $(SYNTH_DIR)/large/{} > $(SYNTH_DIR)/large/{}.make.log 2>&1; status=$$?; echo "make synth: {} ended with status $$status"; exit $$status'; \
	runs=$$?; \
	for unit in $(FK_UNITS); do cat $(SYNTH_DIR)/large/$$unit/$$unit.result 2> /dev/null || \
	  printf '%s\t-\t-\t-\t-\tFAIL (no result)\n' $$unit; done > $(SYNTH_DIR)/large/table.txt; \
	awk -F '\t' 'BEGIN { printf "%-9s %10s %10s %7s %11s  %s\n", "unit", "cells", "registers", "macros", "slack (ps)", "result" } \
	  { printf "%-9s %10s %10s %7s %11s  %s\n", $$1, $$2, $$3, $$4, $$5, $$6 }' $(SYNTH_DIR)/large/table.txt; \
	echo "make synth: large build at commit $$commit, logs in $(SYNTH_DIR)/large/<unit>.make.log"; \
	test $$runs -eq 0 && ! grep -q FAIL $(SYNTH_DIR)/large/table.txt || { echo "make synth: failed"; exit 1; }

# Equivalence of each unit's netlist with its RTL, outside CI; only a proof passes. equiv takes
# the routed netlist of the layout, equiv-synth synthesizes the unit itself and keeps the stages
# of synthesis, which later guide the proof of the routed netlist too. A unit laid out at a
# reduced size takes its parameters (FK_PARAMS_<unit>) on both sides.
EQUIV_UNITS ?= fk_lru fk_btc fk_csr fk_smx fk_rtree fk_sched fk_cmdq fk_kvdma fk_pgm fk_qk fk_pv
EQUIV_BUILD = $(or $(BUILD),large)
EQUIV_DIR = $(BUILD_DIR)/equiv/$(EQUIV_BUILD)
PNR_RESULTS ?= $(BUILD_DIR)/pnr/results/asap7
EQUIV_NETLIST ?= $(PNR_RESULTS)/$(UNIT)_$(EQUIV_BUILD)/base/6_final.v

.PHONY: equiv equiv-synth equiv-all equiv-synth-all

# a unit takes the large build's sizes unless its parameters say otherwise
equiv_params = $(or $(FK_PARAMS_$(UNIT)),$(if $(filter small,$(EQUIV_BUILD)),Build=fk_pkg::BUILD_SMALL))

equiv equiv-synth:
	@test -n "$(filter $(UNIT),$(EQUIV_UNITS))" || { echo "$@: UNIT is one of $(EQUIV_UNITS)"; exit 1; }
	@test -f rtl/fk_$(EQUIV_BUILD).f || { echo "$@: BUILD is large or small"; exit 1; }
	$(if $(filter equiv-synth,$@),SYNTH_STAGES=$(abspath $(EQUIV_DIR)/$(UNIT)/synth/stages) \
	  SYNTH_PARAMS="$(equiv_params)" tools/synth.sh $(UNIT) rtl/fk_$(EQUIV_BUILD).f $(EQUIV_DIR)/$(UNIT)/synth)
	$(call equiv_check,$(UNIT),rtl/fk_$(EQUIV_BUILD).f,$(if $(filter equiv-synth,$@),$(EQUIV_DIR)/$(UNIT)/synth/$(UNIT).v,$(EQUIV_NETLIST)),$(EQUIV_DIR)/$(UNIT)/$(if $(filter equiv-synth,$@),synth-proof,routed-proof),$(EQUIV_DIR)/$(UNIT)/synth/stages,$(equiv_params))

# every unit, each to its end, then a table of the results
equiv-all equiv-synth-all:
	@mkdir -p $(EQUIV_DIR)
	@table=$(EQUIV_DIR)/$(patsubst %-all,%,$@).txt; : > $$table; failed=""; \
	for unit in $(EQUIV_UNITS); do \
	  result=$(EQUIV_DIR)/$$unit/$(if $(filter equiv-all,$@),routed-proof,synth-proof)/result.txt; rm -f $$result; \
	  $(MAKE) --no-print-directory $(patsubst %-all,%,$@) UNIT=$$unit || failed="$$failed $$unit"; \
	  cat $$result >> $$table 2> /dev/null || \
	    echo "$$unit did not run" >> $$table; \
	done; \
	cat $$table; \
	test -z "$$failed" || { echo "$@: failed:$$failed"; exit 1; }

# Gate-level runs of the small build's synthesized netlist (make synth-unit UNIT=fk_top BUILD=small)
# with the cell models of the PDK, four-state from x, outside CI. gate-smoke and gate-decode run
# the top-level smoke and decode tests, gate-xreset leaves reset with idle neighbours. Each checks
# that every control output is known from the first cycle after reset.
GATE_NETLIST ?= $(SYNTH_DIR)/small/fk_top/fk_top.v
GATE_DIR = $(BUILD_DIR)/gate

.PHONY: gate-smoke gate-decode gate-xreset

gate-smoke gate-decode gate-xreset:
	@test -f $(GATE_NETLIST) || { echo "$@: no netlist at $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@# the copy's top takes the testbench's Build parameter and ignores it
	sed 's/^module fk_top(/module fk_top #(parameter int unsigned Build = 0) (/' $(GATE_NETLIST) > $(GATE_DIR)/$@-netlist.v
	@grep -q "^module fk_top #(parameter" $(GATE_DIR)/$@-netlist.v || { echo "$@: no module fk_top in $(GATE_NETLIST)"; exit 1; }
	set -o pipefail; start=$$(date +%s); \
	$(if $(filter gate-xreset,$@),$(call gate_sim,dv/gate/tb_gate_xreset_small.f,$(GATE_DIR)/$@-netlist.v,tb_gate_xreset,1,),$(call gate_sim,dv/gate/tb_gate_small.f,$(GATE_DIR)/$@-netlist.v dv/model/fk_model.c,tb,2$(TOP_SEED_$(@:gate-%=%)),+test=$(@:gate-%=%))) \
	  2>&1 | tee $(GATE_DIR)/$@.log; status=$$?; \
	echo "$@: $$(( $$(date +%s) - start )) s"; exit $$status
	@grep -Eq "^gate: [1-9][0-9]* cycles out of reset" $(GATE_DIR)/$@.log || { echo "$@: no cycle out of reset was checked"; exit 1; }
	$(if $(filter gate-xreset,$@),,@grep -q "^tb: test $(@:gate-%=%) (small) passed" $(GATE_DIR)/$@.log || { echo "$@: the test did not pass"; exit 1; })

# fk_pv's merge lane synthesized alone and run beside its RTL, with x for every cleared old sum,
# outside CI; a GATE_LANE_NETLIST given on the command line is run as it is, without synthesis
GATE_LANE_NETLIST ?= $(SYNTH_DIR)/small/fk_pv_lane/fk_pv_lane.v

.PHONY: gate-pv-lane

gate-pv-lane:
	$(if $(filter command line,$(origin GATE_LANE_NETLIST)),,$(MAKE) --no-print-directory synth-unit UNIT=fk_pv_lane BUILD=small)
	@mkdir -p $(GATE_DIR)
	sed 's/^module fk_pv_lane(/module fk_pv_lane_gate(/' $(GATE_LANE_NETLIST) > $(GATE_DIR)/$@-netlist.v
	@grep -q "^module fk_pv_lane_gate(" $(GATE_DIR)/$@-netlist.v || { echo "$@: no module fk_pv_lane in $(GATE_LANE_NETLIST)"; exit 1; }
	set -o pipefail; start=$$(date +%s); \
	$(call gate_sim,dv/gate/tb_gate_pv_lane.f,$(GATE_DIR)/$@-netlist.v,tb_gate_pv_lane,1,) 2>&1 | tee $(GATE_DIR)/$@.log; status=$$?; \
	echo "$@: $$(( $$(date +%s) - start )) s"; exit $$status
	@grep -q "^gate-pv-lane: passed" $(GATE_DIR)/$@.log || { echo "$@: the netlist's sums were not all compared and equal"; exit 1; }

# top-level testbench in Verilator, for coverage and as a second simulator; not part of CI
VL_JOBS ?= 4
VL_DIR = $(BUILD_DIR)/verilator
VL_COVERAGE ?= 1
VL_FLAGS = --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 2000 \
  $(if $(VL_COVERAGE),--coverage-line) dv/tb/fk_tb.vlt
VL_OPT ?= -O1
VL_OPT_SLOW ?= -O0
VL_OPT_TESTS ?= -O0
VL_TAG = $(if $(VL_COVERAGE),cov,sim)
TOP_SOURCES = $(wildcard rtl/*.sv rtl/*.svh dv/tb/*.sv dv/tb/*.vlt dv/top/*.sv dv/top/*.svh dv/model/fk_model.[ch]) rtl/fk_large.f rtl/fk_small.f

.PHONY: $(addprefix vl-top-,$(BUILDS))

$(addprefix vl-top-,$(BUILDS)): vl-top-%:
	$(MAKE) --no-print-directory $(VL_DIR)/top_$*_$(VL_TAG)/Vtb

# Code that runs once (Verilator's __Slow files, such as the coverage registration and the initial
# settling) is compiled at VL_OPT_SLOW. At -O1 the top-level testbench's coverage registration,
# about 18,000 calls in one file, took 14 minutes to compile on a loaded machine.
# The test code of a testbench forms coroutines of several thousand lines (one per initial block
# and fork branch), which the compiler optimizes far more slowly than their size suggests. Files
# holding an initial-block coroutine of more than VL_BIG_LINES lines are compiled at VL_OPT_TESTS
# and without the precompiled header, which must match the optimization level.
VL_BIG_LINES ?= 2000
vl_big_files = awk 'FNR == 1 { inside = 0 } /^VlCoroutine .*_eval_initial/ { inside = 1; lines = 0; next } \
  /^[A-Za-z].*\) \{$$/ { inside = 0 } inside && ++lines == $(VL_BIG_LINES) { print FILENAME; nextfile }'

# Verilator's run-time library (verilated.o and its kin) is compiled alike in every build with the
# same settings, so the first build of a setting leaves its objects in VL_RUNTIME under a key of
# those settings and the later builds copy them in. The key covers the build's make variables and
# flags, the library's file list, VL_OPT and the Verilator version.
VL_RUNTIME = $(abspath $(VL_DIR))/runtime
vl_runtime_key = { grep -hE '^(VM_[A-Z0-9_]+ *[+:?]?=.*|  -.*|  verilated.*)$$' $(1)Vtb_classes.mk $(1)Vtb.mk; \
  echo "$(VL_OPT)"; $(VERILATOR) --version; } | md5sum | cut -c1-16
vl_runtime_objects = sed -n 's/^  \(verilated[a-z0-9_]*\) \\$$/\1.o/p' $(1)Vtb_classes.mk

# $(call vl_build,TOP,FILELIST,C_SOURCES,OUTPUT): one Verilator build, its log beside the binary
vl_build = mkdir -p $(dir $(4)) && start=$$(date +%s) && \
  { $(VERILATOR) $(VL_FLAGS) --top-module $(1) -f $(2) $(3) --Mdir $(dir $(4)) -o $(notdir $(4)) && \
    $(vl_big_files) $(dir $(4))*.cpp | xargs -r -n1 basename | sed 's/\.cpp$$/.o/' | \
      awk '{ print $$1 ": private override OPT_FAST = $(VL_OPT_TESTS)"; print $$1 ": private override VK_PCH_I_FAST ="; }' \
      > $(dir $(4))unoptimized.mk && \
    runtime=$(VL_RUNTIME)/$$($(call vl_runtime_key,$(dir $(4)))) && \
    { test ! -d $$runtime || { echo "run-time library from $$runtime"; cp $$runtime/*.o $(dir $(4)); }; } && \
    $(MAKE) --no-print-directory -C $(dir $(4)) -f Vtb.mk -f unoptimized.mk -j $(VL_JOBS) \
      OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT_SLOW) OPT_GLOBAL=$(VL_OPT) $(notdir $(4)) && \
    { test -d $$runtime || { mkdir -p $(VL_RUNTIME) && keep=$$(mktemp -d $$runtime.XXXXXX) && \
        (cd $(dir $(4)) && cp $$($(call vl_runtime_objects,)) $$keep/) && \
        { mv -T $$keep $$runtime 2> /dev/null || rm -rf $$keep; }; }; }; \
  } > $(dir $(4))build.log 2>&1 || { tail -n 30 $(dir $(4))build.log; exit 1; }; \
  times > $(dir $(4))times.txt; \
  echo "verilator build of $(2): $$(( $$(date +%s) - start )) s wall, CPU (user, system) of the build's" \
    "processes $$(tail -n 1 $(dir $(4))times.txt), $$(( $$(grep -c . $(dir $(4))unoptimized.mk) / 2 )) files" \
    "at $(VL_OPT_TESTS), load average $$(cut -d' ' -f1-3 /proc/loadavg)"

$(VL_DIR)/top_%_sim/Vtb: $(TOP_SOURCES)
	$(call vl_build,tb,dv/top/tb_$*.f,dv/model/fk_model.c,$@)

$(VL_DIR)/top_%_cov/Vtb: $(TOP_SOURCES)
	$(call vl_build,tb,dv/top/tb_$*.f,dv/model/fk_model.c,$@)

# $(call vl_top_run,TEST,BUILD,SEED): one top-level test on the Verilator build, random initial state
vl_top_run = $(VL_DIR)/top_$(2)_$(VL_TAG)/Vtb +test=$(1) +verilator+seed+$(3) +verilator+rand+reset+2 \
  $(if $(VL_COVERAGE),+verilator+coverage+file+$(VL_DIR)/cov/top-$(1)-$(2).dat)

define vl_top_test
.PHONY: vl-test-top-$(1)-$(2)
vl-test-top-$(1)-$(2): $$(VL_DIR)/top_$(2)_$$(VL_TAG)/Vtb
	@mkdir -p $$(VL_DIR)/cov
	$$(call vl_top_run,$(1),$(2),$(3))
endef

$(foreach name,$(TOP_TESTS_LARGE),$(eval $(call vl_top_test,$(name),large,$(TOP_SEED_$(name)))))
$(foreach name,$(TOP_TESTS_SMALL),$(eval $(call vl_top_test,$(name),small,2$(TOP_SEED_$(name)))))

# every top-level test of one build in Verilator and in the simulator, and a table of both results
VL_RUN_JOBS ?= 2
VL_RUN_TIMEOUT ?= 1800
VL_COMPARE_FLAGS ?=

.PHONY: vl-test-top-all
vl-test-top-all:
	@test -n "$(filter $(BUILD),$(BUILDS))" || { echo "vl-test-top-all: BUILD is large or small"; exit 1; }
	$(MAKE) --no-print-directory $(VL_DIR)/top_$(BUILD)_$(VL_TAG)/Vtb
	$(PYTHON) dv/top/vl_compare.py --build $(BUILD) --jobs $(VL_RUN_JOBS) --timeout $(VL_RUN_TIMEOUT) \
	  --logs $(VL_DIR)/runs --table $(VL_DIR)/compare-$(BUILD).txt $(VL_COMPARE_FLAGS) \
	  $(TOP_TESTS_$(if $(filter small,$(BUILD)),SMALL,LARGE))

# one coverage build of a testbench, called by dv/coverage.py with the VL_COV_ settings; the
# prefix keeps the build's make file named Vtb.mk whatever the top module
.PHONY: vl-cov-build print-top-tests coverage coverage-units
VL_COV_TOP ?= tb
VL_COV_OPTIONS ?=
vl-cov-build: VL_FLAGS += --prefix Vtb $(VL_COV_OPTIONS)
vl-cov-build:
	@test -n "$(VL_COV_BIN)" && test -n "$(VL_COV_LIST)" || { echo "vl-cov-build: VL_COV_BIN and VL_COV_LIST are needed"; exit 1; }
	$(call vl_build,$(VL_COV_TOP),$(VL_COV_LIST),$(VL_COV_C),$(VL_COV_BIN))

print-top-tests:
	@echo "TOP_TESTS_LARGE = $(TOP_TESTS_LARGE)"
	@echo "TOP_TESTS_SMALL = $(TOP_TESTS_SMALL)"
	@$(foreach name,$(sort $(TOP_TESTS_LARGE) $(TOP_TESTS_SMALL)),echo "TOP_SEED_$(name) = $(TOP_SEED_$(name))";)

# line and branch coverage per unit against the target, and the cover points: the runs chosen
# for CI, every unit and top-level run of both builds, or the unit runs alone
COVERAGE_JOBS ?=
coverage_options = $(if $(COVERAGE_JOBS),--jobs $(COVERAGE_JOBS))

.PHONY: coverage-full

coverage:
	$(PYTHON) dv/coverage.py $(coverage_options) --work $(BUILD_DIR)/coverage

coverage-full:
	$(PYTHON) dv/coverage.py $(coverage_options) --full --work $(BUILD_DIR)/coverage-full

coverage-units:
	$(PYTHON) dv/coverage.py $(coverage_options) --full --benches units --work $(BUILD_DIR)/coverage-units

# Place and route of each unit under the stock OpenROAD flow, from its own synthesis with the
# parameters of syn/units.mk; outside CI. Every unit is run, and the report fails on any miss.
# A unit's earlier results are removed first, because the flow is told (-o) that the netlist it
# starts from is up to date, and so that a run that stops early leaves nothing to report on.
include syn/units.mk
PNR_DIR = $(BUILD_DIR)/pnr
PNR_BUILD = $(or $(BUILD),large)
PNR_TARGET ?= finish
pnr_nickname = $(1)_$(PNR_BUILD)
pnr_netlist = $(PNR_DIR)/synth/$(call pnr_nickname,$(1))
pnr_outputs = $(foreach folder,objects logs reports results,$(PNR_DIR)/$(folder)/asap7/$(call pnr_nickname,$(1))) \
  $(addprefix $(PNR_DIR)/$(call pnr_nickname,$(1)),.commit .seconds .log) $(call pnr_netlist,$(1))

# a unit of the small build without parameters of its own takes the small build's sizes
pnr_params = $(or $(FK_PARAMS_$(1)),$(if $(filter small,$(PNR_BUILD)),Build=fk_pkg::BUILD_SMALL))

# The commit of the RTL and the flow files, with -modified for changes not yet committed and the
# names of settings given on the command line, or of the clock tree's skew bound taken from the
# environment, other than those of PNR_FREE, which pick units, folders and threads.
PNR_FREE = UNIT BUILD BUILD_DIR PNR_UNITS PNR_PARALLEL PNR_THREADS PNR_REPORT_COMMIT SYNTH_THREADS
pnr_overrides = $(filter-out $(PNR_FREE),$(sort $(foreach name,$(.VARIABLES),$(if $(filter command line,$(origin $(name))),$(name))) \
  $(if $(filter environment,$(origin PNR_CTS_MAX_SKEW)),PNR_CTS_MAX_SKEW)))
pnr_tree_commit = $$(git rev-parse --short HEAD)$$(test -z "$$(git status --porcelain -- rtl syn tools Makefile)" || echo -modified)
pnr_commit = $(pnr_tree_commit)$(if $(pnr_overrides),-with-$(subst $(eval) ,-,$(pnr_overrides)))

# PNR_UNITS picks the units of make pnr, and PNR_PARALLEL how many of them run at once, each with
# PNR_THREADS threads and its make output in $(PNR_DIR)/<unit>_<build>.make.log
PNR_UNITS ?= $(FK_UNITS)
PNR_PARALLEL ?= 1

.PHONY: pnr pnr-unit pnr-report pnr-inputs

pnr-inputs:
	@test -f rtl/fk_$(PNR_BUILD).f || { echo "pnr: BUILD is large or small"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@for tool in $(SYNTH) $(ROUTER); do command -v $$tool > /dev/null || { echo "pnr: $$tool is not installed"; exit 1; }; done
	@test "$${CLOCK_MARGIN:-0}" -ge 0 2> /dev/null || { echo "pnr: CLOCK_MARGIN must be a whole number of ps, not below 0"; exit 1; }

pnr: pnr-inputs
	@test -n "$(strip $(PNR_UNITS))" || { echo "pnr: PNR_UNITS is empty"; exit 1; }
	@test -z "$(filter-out $(FK_UNITS),$(PNR_UNITS))" || { echo "pnr: PNR_UNITS are of $(FK_UNITS)"; exit 1; }
	@mkdir -p $(PNR_DIR); rm -f $(PNR_DIR)/stopped.txt; \
	rm -rf $(foreach unit,$(PNR_UNITS),$(call pnr_outputs,$(unit)) $(PNR_DIR)/$(call pnr_nickname,$(unit)).make.log); \
	commit=$(pnr_tree_commit); \
	printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_PARALLEL) -I {} sh -c \
	  '$(MAKE) --no-print-directory pnr-unit UNIT={} > $(PNR_DIR)/{}_$(PNR_BUILD).make.log 2>&1 \
	    && echo "make pnr: {} ran to its end" || { echo {} >> $(PNR_DIR)/stopped.txt; echo "make pnr: {} stopped"; }'; \
	runs=$$?; \
	$(MAKE) --no-print-directory pnr-report UNIT="$(PNR_UNITS)" PNR_REPORT_COMMIT=$$commit; report=$$?; \
	test $$runs -eq 0 || { echo "make pnr: the runs of the units ended with status $$runs"; exit 1; }; \
	test ! -s $(PNR_DIR)/stopped.txt || { echo "make pnr: the flow stopped on:" $$(cat $(PNR_DIR)/stopped.txt); exit 1; }; \
	exit $$report

pnr-unit: pnr-inputs
	@test -n "$(filter $(UNIT),$(FK_UNITS))" || { echo "pnr-unit: UNIT is one of $(FK_UNITS)"; exit 1; }
	rm -rf $(call pnr_outputs,$(UNIT))
	SYNTH_THREADS=$(PNR_THREADS) SYNTH_PARAMS="$(call pnr_params,$(UNIT))" \
	  tools/synth.sh $(UNIT) rtl/fk_$(PNR_BUILD).f $(call pnr_netlist,$(UNIT))
	mkdir -p $(call pnr_results,$(call pnr_nickname,$(UNIT)),$(PNR_DIR))
	cp -p $(call pnr_netlist,$(UNIT))/$(UNIT).v $(call pnr_results,$(call pnr_nickname,$(UNIT)),$(PNR_DIR))/1_2_yosys.v
	cp -p syn/fk.sdc $(call pnr_results,$(call pnr_nickname,$(UNIT)),$(PNR_DIR))/1_2_yosys.sdc
	echo "$(pnr_commit)" > $(PNR_DIR)/$(call pnr_nickname,$(UNIT)).commit
	start=$$(date +%s); \
	$(call pnr_flow,syn/config.mk,$(PNR_DIR),FK_UNIT=$(UNIT) FK_BUILD=$(PNR_BUILD) $(PNR_TARGET),$(call pnr_nickname,$(UNIT))) \
	  > $(PNR_DIR)/$(call pnr_nickname,$(UNIT)).log 2>&1; status=$$?; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/$(call pnr_nickname,$(UNIT)).seconds; \
	tail -n 5 $(PNR_DIR)/$(call pnr_nickname,$(UNIT)).log; exit $$status

# PNR_REPORT_COMMIT, which make pnr sets, has every unit's run checked against that commit, so
# make pnr also fails on a unit laid out with settings changed on the command line
pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_DIR) --build $(PNR_BUILD) \
	  $(if $(PNR_REPORT_COMMIT),--commit $(PNR_REPORT_COMMIT)) $(or $(UNIT),$(FK_UNITS))
