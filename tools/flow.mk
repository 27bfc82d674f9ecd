# Commands of the simulator, synthesis and equivalence tools, included by the Makefile.

SIM ?= poppy
# One thread a run: the test steps run several simulations side by side, and more threads a run
# took a third more CPU time for the same wall time.
SIM_THREADS ?= 1
SIM_RUN = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS)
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

# $(call sim_c_library,LIBRARY.so): C code compiled beforehand, in the place of C_SOURCES. The
# simulator compiles a C source again in every run (cc -w -O1 -shared -fPIC) and keeps no build
# of a testbench that calls C, so a library shared by many runs saves that compile in each.
sim_c_library = -sv_lib $(basename $(1))

# port stubs of the platform's RAM macros, which stay black boxes
MACRO_STUBS := $(sort $(wildcard rtl/macros/*.v))
MACRO_BOXES = $(foreach stub,$(MACRO_STUBS),--ours $(stub) --blackbox $(basename $(notdir $(stub))))

# $(call elab_check,FILELIST,TOP)
elab_check = $(SYNTH) lint --top $(2) --rules chip --no-latches $(MACRO_BOXES) -f $(1)

# $(call equiv_check,UNIT,FILELIST,NETLIST,OUTDIR,STAGES,PARAMS): eqcheck of one unit's netlist
# against its RTL, run by equiv.sh; its exit code is eqcheck's own
EQUIV_THREADS ?= 2
EQUIV_WALL_S ?= 3600
EQUIV_MEM_GB ?= 6
EQUIV_GOLDEN_X ?= free
EQUIV_RESET ?=
equiv_check = EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_WALL_S=$(EQUIV_WALL_S) EQUIV_MEM_GB=$(EQUIV_MEM_GB) \
  EQUIV_GOLDEN_X=$(EQUIV_GOLDEN_X) EQUIV_RESET=$(EQUIV_RESET) EQUIV_PARAMS="$(6)" \
  tools/equiv.sh $(1) $(2) $(3) $(4) $(5)

# $(call gate_sim,FILELIST,NETLIST,TOP,SEED,EXTRA): a netlist with the kit's RVT cell models,
# timing checks and specify paths off, four-state from x
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_THREADS ?= 1
gate_sim = $(SIM) sim -nospecify --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) \
  $(GATE_CELL_MODELS) $(2) -f $(1) --top $(3) --seed $(4) $(5)

SIM_VERSION_CMD = $(SIM) --version
SYNTH_VERSION_CMD = $(SYNTH) --version
EQUIV_VERSION_CMD = $(EQUIV) --version

check-tools:
	@for tool in $(SIM) $(SYNTH); do command -v $$tool >/dev/null || { echo "check-tools: $$tool is not installed"; exit 1; }; done

# $(call pnr_flow,CONFIG,WORK_HOME,TARGETS,NETLIST_DIR): the stock OpenROAD flow run by the router
# on a netlist of synthesis. The flow's own synthesis step is marked as done (-o), so each call
# goes on from the netlist and SDC that the caller has copied into the results folder.
PNR_THREADS ?= 4
# The router's tree builder spends skew on timing unless -max_skew bounds it. Unbounded, fk_lru's
# tree reached its macros' clock pins 390 ps before its flip-flops, which cost that much on the
# paths from its inputs to the macros and took 2,400 hold buffers between the macros' read data
# and the flip-flops. The first two options are the flow's own defaults, which CTS_ARGS replaces.
PNR_CTS_MAX_SKEW ?= 100
pnr_cts_args = -sink_clustering_enable -repair_clock_nets -max_skew $(PNR_CTS_MAX_SKEW)
pnr_results = $(abspath $(2))/results/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(shell command -v $(ROUTER)) NUM_CORES=$(PNR_THREADS) \
  CTS_ARGS="$(pnr_cts_args)" -o $(call pnr_results,$(4),$(2))/1_2_yosys.v -o $(call pnr_results,$(4),$(2))/1_2_yosys.sdc $(3)

ROUTER_VERSION_CMD = $(ROUTER) --version
