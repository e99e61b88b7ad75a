# Simulator and synthesis front end. The Makefile reaches them only through
# the names below.

TOOLS_REQUIRED := poppy gatesyn

SIM_THREADS ?= 1
SIM_BUILD_THREADS ?= 2
ELAB_THREADS ?= 2

# $(call sim_command,tops,file arguments,seed,parameters,defines,random-state module,plusargs)
# The random-state module starts in two states from values drawn from the
# seed; the simulator checks that run against a four-state one.
sim_command = poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) \
  $(foreach t,$(1),--top $(t)) --seed $(3) $(foreach p,$(4),-G $(p)) $(foreach d,$(5),+define+$(d)) \
  $(if $(6),--two-state=random:$(3) --two-state-module $(6)) $(2) $(foreach a,$(7),+$(a))

# $(call elab_command,top,file arguments,black boxes)
# The chip rules refuse undriven and multiply driven nets and loops, and
# --no-latches adds latches. Macros stay black boxes.
elab_command = gatesyn lint --top $(1) --rules chip --no-latches --threads $(ELAB_THREADS) \
  $(foreach m,$(3),--blackbox $(m)) $(2)

tool_versions = poppy --version; gatesyn --version
