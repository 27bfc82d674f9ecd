# Commands of the simulator, synthesis and equivalence tools, included by the Makefile.

SIM ?= poppy
SIM_RUN = $(SIM) sim
SYNTH ?= gatesyn
EQUIV ?= eqcheck
ROUTER ?= laypnr

# With SIM_STATUS_DIR set, every run leaves a one-line status file there (FILELIST-SEED.status),
# which tools/sim_outcome.py reads to tell a build that was refused from a run that failed.
SIM_STATUS_DIR ?=
sim_status = $(if $(SIM_STATUS_DIR),--status $(SIM_STATUS_DIR)/$(notdir $(basename $(1)))-$(2).status)

# $(call sim_test,FILELIST,C_SOURCES,TOP,SEED,EXTRA)
sim_test = $(SIM_RUN) -f $(1) $(2) --top $(3) --seed $(4) $(call sim_status,$(1),$(4)) $(5)

# $(call sim_test_random_state,FILELIST,C_SOURCES,TOP,SEED,DUT_MODULE,EXTRA)
sim_test_random_state = $(SIM_RUN) -f $(1) $(2) --top $(3) --seed $(4) --two-state=random:$(4) --two-state-module $(5) $(call sim_status,$(1),$(4)) $(6)

# port stubs of the platform's RAM macros, which stay black boxes
MACRO_STUBS := $(sort $(wildcard rtl/macros/*.v))
MACRO_BOXES = $(foreach stub,$(MACRO_STUBS),--ours $(stub) --blackbox $(basename $(notdir $(stub))))

# $(call elab_check,FILELIST,TOP)
elab_check = $(SYNTH) lint --top $(2) --rules chip --no-latches $(MACRO_BOXES) -f $(1)

SIM_VERSION_CMD = $(SIM) --version
SYNTH_VERSION_CMD = $(SYNTH) --version

check-tools:
	@for tool in $(SIM) $(SYNTH); do command -v $$tool >/dev/null || { echo "check-tools: $$tool is not installed"; exit 1; }; done

# $(call pnr_flow,CONFIG,WORK_HOME,TARGETS,NETLIST_DIR): the stock OpenROAD flow run by the router
# on a netlist of synthesis. The flow's own synthesis step is marked as done (-o), so each call
# goes on from the netlist and SDC that the caller has copied into the results folder.
PNR_THREADS ?= 4
pnr_results = $(abspath $(2))/results/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(shell command -v $(ROUTER)) NUM_CORES=$(PNR_THREADS) \
  -o $(call pnr_results,$(4),$(2))/1_2_yosys.v -o $(call pnr_results,$(4),$(2))/1_2_yosys.sdc $(3)

ROUTER_VERSION_CMD = $(ROUTER) --version
