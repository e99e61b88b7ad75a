# Simulator and synthesis front end. The Makefile reaches them only through
# the names below.

TOOLS_REQUIRED := poppy gatesyn

SIM_THREADS ?= 1
# With two build threads every run of a cached model spent about as much CPU
# time in its second thread as in the simulation, and a run on a busy machine
# marked the fast form of a model slow for all later runs (a .slow file
# beside the model in the cache). One build thread did neither.
SIM_BUILD_THREADS ?= 1
ELAB_THREADS ?= 2
# Poppy keeps each compiled model in SIM_CACHE, keyed by its sources, tops,
# parameters and options, so the runs of one configuration compile it once.
# Poppy's self-check of its compiled model (--check on, its default) took
# about 25 s of every top-level run, two thirds of a short one, with the same
# output, so the runs leave it off (SIM_CHECK=on brings it back), except those
# that start from a random two-state value, whose trial Poppy checks against a
# four-state run. The unit tests and the small builds' tests also run under
# Verilator in make coverage, the default build's only by hand (make vtest).
SIM_CACHE ?= $(BUILD_DIR)/poppy-cache
SIM_CHECK ?= off

# $(call sim_command,tops,file arguments,seed,parameters,defines,random-state module,plusargs)
# The random-state module starts in two states from values drawn from the
# seed; the simulator checks that run against a four-state one.
sim_command = poppy sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) \
  $(if $(SIM_CACHE),--cache $(SIM_CACHE)) --check $(if $(6),on,$(SIM_CHECK)) \
  $(foreach t,$(1),--top $(t)) --seed $(3) $(foreach p,$(4),-G $(p)) $(foreach d,$(5),+define+$(d)) \
  $(if $(6),--two-state=random:$(3) --two-state-module $(6)) $(2) $(foreach a,$(7),+$(a))

# $(call elab_command,top,file arguments,black boxes)
# The chip rules refuse undriven and multiply driven nets and loops, and
# --no-latches adds latches. Macros stay black boxes.
elab_command = gatesyn lint --top $(1) --rules chip --no-latches --threads $(ELAB_THREADS) \
  $(foreach m,$(3),--blackbox $(m)) $(2)

tool_versions = poppy --version; gatesyn --version
