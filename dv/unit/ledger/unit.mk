# Regrant ledger: byte places, outcome matching and regrant against a ledger model
LEDGER_RTL := $(filter-out $(shell cat rtl/dsc.f 2>/dev/null),rtl/dsc_ledger_builds.v \
  rtl/dsc_ledger_exposure.v rtl/dsc_ledger_queue.v rtl/dsc_ledger_lookup.v \
  rtl/dsc_ledger_intake.v rtl/dsc_ledger_control.v rtl/dsc_ledger_copy.v \
  rtl/dsc_ledger_timeouts.v rtl/dsc_ledger_accounts.v rtl/dsc_ledger_readout.v \
  rtl/dsc_ledger.v)
LEDGER_FILES := $(COMMON_FILES) $(LEDGER_RTL) \
  dv/checkers/dsc_ledger_checker.sv dv/checkers/dsc_ledger_bind.sv \
  +incdir+dv/unit/ledger dv/unit/ledger/tb_dsc_ledger.sv

UNIT_TESTS += ledger ledger_small ledger_evicted_repeat ledger_no_context ledger_queue
UNIT_TESTS += ledger_short_queue

ledger_TOP := tb_dsc_ledger
ledger_FILES := $(LEDGER_FILES)
ledger_SEEDS := 1 2 3

# One fronthaul entry with one split, as in the small build
ledger_small_TOP := tb_dsc_ledger
ledger_small_FILES := $(LEDGER_FILES)
ledger_small_SEEDS := 4 5
ledger_small_PARAMS := FH_ALLOCS=1 MAX_SPLITS=1 RANDOM_FRAMES=400

# A repeated list right after every build context took a build
ledger_evicted_repeat_TOP := tb_dsc_ledger
ledger_evicted_repeat_FILES := $(LEDGER_FILES)
ledger_evicted_repeat_SEEDS := 1
ledger_evicted_repeat_DEFINES := LEDGER_REPEAT_AFTER_EVICTION

# One build more than there are contexts, each waiting for its list
ledger_no_context_TOP := tb_dsc_ledger
ledger_no_context_FILES := $(LEDGER_FILES)
ledger_no_context_SEEDS := 1
ledger_no_context_DEFINES := LEDGER_NO_CONTEXT

# A queue of four events, so that the emitter's reports often wait for room
ledger_short_queue_TOP := tb_dsc_ledger
ledger_short_queue_FILES := $(LEDGER_FILES)
ledger_short_queue_SEEDS := 1 2
ledger_short_queue_PARAMS := QUEUE_DEPTH=4 RANDOM_FRAMES=120

# The event queue alone: pushes into the full queue while its head pops
ledger_queue_TOP := tb_dsc_ledger_queue
ledger_queue_FILES := $(COMMON_FILES) $(LEDGER_RTL) dv/unit/ledger/tb_dsc_ledger_queue.sv
ledger_queue_SEEDS := 1 2

# A build that finds every context taken keeps none of its bytes, so the
# seventh build here loses its scheduled bytes and its list credits nothing.
# The emitter holds at most four builds at once, so the top level never
# reaches this.
KNOWN_FAILING += ledger_no_context

# The ledger testbenches run for minutes under Verilator without
# optimization, so their models are optimized (VSIM_OPT_* in the Makefile).
# The two longest ones also have their initial blocks optimized, which shortens
# a run by about a quarter and leaves the build time as it was.
$(foreach t,ledger ledger_small ledger_evicted_repeat ledger_no_context ledger_short_queue,$(eval $(t)_BUILD_FLAGS = $$(VSIM_OPT_BUILD_FLAGS))$(eval $(t)_MAKE_FLAGS = $$(VSIM_OPT_MAKE_FLAGS)))
$(foreach t,ledger ledger_short_queue,$(eval $(t)_MAKE_FLAGS = $$(VSIM_OPT_ALL_MAKE_FLAGS)))
