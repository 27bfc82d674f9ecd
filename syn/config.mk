# Flow settings for the ASAP7 layout of one unit, the DESIGN_CONFIG of the flow's Makefile.
# FK_UNIT names the unit (fk_lru unless given) and FK_BUILD the build (large unless given).

FK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
FK_UNIT ?= fk_lru
FK_BUILD ?= large
include $(FK_ROOT)/syn/units.mk
FK_PARAMS = $(FK_PARAMS_$(FK_UNIT))

export PLATFORM = asap7
export DESIGN_NAME = $(FK_UNIT)
export DESIGN_NICKNAME = $(FK_UNIT)_$(FK_BUILD)

# the netlist of synthesis, with FK_PARAMS applied (make pnr-unit writes it)
export VERILOG_FILES = $(addprefix $(FK_ROOT)/,$(filter %.sv,$(shell cat $(FK_ROOT)/rtl/fk_$(FK_BUILD).f)))
export VERILOG_INCLUDE_DIRS = $(FK_ROOT)/rtl
export SYNTH_NETLIST_FILES = $(FK_ROOT)/build/pnr/synth/$(DESIGN_NICKNAME)/$(FK_UNIT).v
export SDC_FILE = $(FK_ROOT)/syn/fk.sdc

# RAM macros behind fk_ram_1rw and fk_ram_1r1w
FK_MACROS = $(basename $(notdir $(wildcard $(FK_ROOT)/rtl/macros/*.v)))
export ADDITIONAL_LEFS = $(foreach macro,$(FK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
ifneq ($(FK_MACRO_PLACEMENT_$(FK_UNIT)),)
export MACRO_PLACEMENT_TCL = $(FK_ROOT)/syn/$(FK_MACRO_PLACEMENT_$(FK_UNIT))
endif
export GDS_ALLOW_EMPTY = fake.*

# The M4 pins of fakeregfile_128x64 lie 24 nm from its M4 rails, and a via on a track inside a
# pin breaks the spacing rules against them, so the macros are moved onto the track pattern
# before the grid is built.
export POST_MACRO_PLACE_TCL = $(FK_ROOT)/syn/macro_tracks.tcl

# slow corner for setup, fast corner for hold; the macros have one Liberty view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = $(or $(FK_UTILIZATION_$(FK_UNIT)),$(FK_UTILIZATION_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(FK_PLACE_DENSITY_$(FK_UNIT)),0.60)

# hold repair margin
ifneq ($(FK_HOLD_MARGIN_$(FK_UNIT)),)
export HOLD_SLACK_MARGIN = $(FK_HOLD_MARGIN_$(FK_UNIT))
endif

# the reset is timed from the clock tree on, once it has been buffered
export PRE_CTS_TCL = $(FK_ROOT)/syn/time_reset.tcl

# slack by corner, read by make pnr-report
export POST_FINAL_REPORT_TCL = $(FK_ROOT)/syn/corner_report.tcl
