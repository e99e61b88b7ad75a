# SYNTHESIS SETTINGS
# Slow corner (WC), regular-threshold cells, RAM macros as Liberty
FLOW_HOME ?= /opt/orfs/flow
SYNTH_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM_DIR)/lib/NLDM
SYNTH_SDC ?= syn/dsc_top.sdc
SYNTH_THREADS ?= 2
SYNTH_GOAL ?= balanced
SYNTH_EFFORT ?= 3
SYNTH_AIM ?= 0.9
SYNTH_RESET := rst_n

# The standard cells go first, because the first Liberty file sets the time
# unit (ps); the macro files are in ns.
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LEFS := $(SYNTH_PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# The same cells as the platform keeps out of layout
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call synth_command,top,file arguments,output folder,macros[,stages folder[,slack check]])
synth_command = $(if $(6),SYNTH_SLACK_CHECK=$(6) )tools/synth.sh $(3) -top $(1) -sdc $(SYNTH_SDC) -threads $(SYNTH_THREADS) \
  $(if $(5),-stages $(5)) \
  -goal $(SYNTH_GOAL) -effort $(SYNTH_EFFORT) $(if $(SYNTH_AIM),-aim $(SYNTH_AIM)) -reset $(SYNTH_RESET) \
  $(foreach lib,$(SYNTH_CELL_LIBS) $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(4))),-lib $(lib)) \
  $(foreach lef,$(SYNTH_LEFS),-lef $(lef)) \
  $(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') $(2)
