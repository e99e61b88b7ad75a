# Place and route, equivalence and gate-level simulation. The Makefile
# reaches them only through the names below.

LAYOUT_FLOW_HOME ?= /opt/orfs/flow
LAYOUT_CORES ?= 3
EQUIV_WALL ?= 3600
EQUIV_THREADS ?= 2
GLS_TIMEOUT ?= 3600

TOOLS_RELEASE := laypnr eqcheck poppy gatesyn

# $(call layout_command,output folder,netlist,constraints,flow config,design nickname,flow variables)
# The flow's platform and report folders follow from the nickname:
# reports/asap7/NICKNAME/base and logs/asap7/NICKNAME/base.
layout_command = FLOW_HOME=$(LAYOUT_FLOW_HOME) tools/layout.sh $(1) $(2) $(3) $(4) $(5) \
  NUM_CORES=$(LAYOUT_CORES) $(6)

# $(call equiv_command,folder,top,netlist,stages folder,macros,file arguments)
# The reference reads the same Liberty files as synthesis, slow corner.
equiv_command = tools/equiv.sh $(1) $(2) $(3) $(4) $(EQUIV_WALL) $(EQUIV_THREADS) \
  $(SYNTH_CELL_LIBS) $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(5))) -- $(6)

# $(call gls_command,tops,file arguments,seed,defines,plusargs)
# The netlist runs in four states from unknown, with the platform's cell
# models and without their timing.
GLS_CELL_MODELS = $(sort $(wildcard $(LAYOUT_FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(LAYOUT_FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gls_command = poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) \
  $(foreach t,$(1),--top $(t)) --seed $(3) -nospecify $(foreach d,$(4),+define+$(d)) \
  $(foreach model,$(GLS_CELL_MODELS),-v $(model)) $(2) $(foreach a,$(5),+$(a))

layout_versions = laypnr -version; eqcheck --version
