# OpenROAD flow settings for the ASAP7 layout of fk_top.
# Used as DESIGN_CONFIG of the flow's Makefile; FK_BUILD selects the build (large by default).

FK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
FK_BUILD ?= large

export PLATFORM = asap7
export DESIGN_NAME = fk_top
export DESIGN_NICKNAME = fk_top_$(FK_BUILD)

# sources, and the netlist that make synth (or make synth-unit UNIT=fk_top) writes
export VERILOG_FILES = $(addprefix $(FK_ROOT)/,$(filter %.sv,$(shell cat $(FK_ROOT)/rtl/fk_$(FK_BUILD).f)))
export VERILOG_INCLUDE_DIRS = $(FK_ROOT)/rtl
export VERILOG_DEFINES = -D SYNTHESIS
export SYNTH_NETLIST_FILES = $(FK_ROOT)/build/synth/$(FK_BUILD)/fk_top/fk_top.v
export SDC_FILE = $(FK_ROOT)/syn/fk.sdc

# RAM macros behind fk_ram_1rw and fk_ram_1r1w
FK_MACROS = $(basename $(notdir $(wildcard $(FK_ROOT)/rtl/macros/*.v)))
export ADDITIONAL_LEFS = $(foreach macro,$(FK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# slow corner for setup, fast corner for hold; the macros have one Liberty view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan starting point, to be set from the first placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
