export PLATFORM = asap7

# DESIGN
# DSC_BUILD picks one of rtl/build_<name>.f, whose -G lines become the top
# parameters. DSC_TOP can name one unit instead of the top, which then keeps
# its own parameter defaults, those of the default build.
DSC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DSC_BUILD ?= small4
DSC_TOP ?= dsc_top
DSC_BUILD_WORDS := $(if $(filter dsc_top,$(DSC_TOP)),$(shell cat $(DSC_ROOT)/rtl/build_$(DSC_BUILD).f))
DSC_SOURCES := $(filter %.v,$(shell cat $(DSC_ROOT)/rtl/dsc.f))

export DESIGN_NAME = $(DSC_TOP)
export DESIGN_NICKNAME = $(DSC_TOP)_$(DSC_BUILD)
export VERILOG_FILES = $(addprefix $(DSC_ROOT)/,$(DSC_SOURCES))
export VERILOG_INCLUDE_DIRS = $(DSC_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(DSC_BUILD_WORDS))))
export SDC_FILE = $(DSC_ROOT)/syn/dsc_top.sdc

# RAM MACROS
# The RAM wrappers map arrays over 4,096 bits to these; smaller ones stay
# flip-flops.
DSC_MACROS = fakeram_512x8 fakeram7_256x32 fakeram7_128x64 fakeram_256x64 \
  fakeram_256x128 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(DSC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DSC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export SYNTH_MEMORY_MAX_BITS = 4096

# The macros have abstract views only.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macro files time in ns and the cells in ps, so the cells come first.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The register files are entered on M4 from their pin edge, so the halo
# leaves room for those wires to turn up to M5 beside the macro.
export MACRO_PLACE_HALO = 4 4

# TIMING REPAIR
# Detailed routing comes after the last repair, and its wires cost the ledger
# up to 1 ps of hold at the fast corner and about 50 ps of setup at the slow
# one, on paths where hold buffers had taken the setup slack. Repair keeps
# 60 ps of setup and 20 ps of hold in hand for them.
export SETUP_SLACK_MARGIN = 60
export HOLD_SLACK_MARGIN = 20

# ROUTING
# M5 is kept off the macro pin columns before global routing.
export PRE_GLOBAL_ROUTE_TCL = $(DSC_ROOT)/syn/macro_pins.tcl

# SIGN-OFF
# Slack per corner, routing and port figures for the layout check
export POST_FINAL_REPORT_TCL = $(DSC_ROOT)/syn/signoff.tcl
