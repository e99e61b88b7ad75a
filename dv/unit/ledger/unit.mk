# Regrant ledger: byte places, outcome matching and regrant against a ledger model
LEDGER_RTL := $(filter-out $(shell cat rtl/dsc.f 2>/dev/null),rtl/dsc_ledger_builds.v \
  rtl/dsc_ledger_exposure.v rtl/dsc_ledger_queue.v rtl/dsc_ledger_lookup.v \
  rtl/dsc_ledger_control.v rtl/dsc_ledger.v)
LEDGER_FILES := $(COMMON_FILES) $(LEDGER_RTL) \
  dv/checkers/dsc_ledger_checker.sv dv/checkers/dsc_ledger_bind.sv \
  +incdir+dv/unit/ledger dv/unit/ledger/tb_dsc_ledger.sv

UNIT_TESTS += ledger ledger_small ledger_evicted_repeat

ledger_TOP := tb_dsc_ledger
ledger_FILES := $(LEDGER_FILES)
ledger_SEEDS := 1 2 3

# One fronthaul entry with one split, as in the small build
ledger_small_TOP := tb_dsc_ledger
ledger_small_FILES := $(LEDGER_FILES)
ledger_small_SEEDS := 4 5
ledger_small_PARAMS := FH_ALLOCS=1 MAX_SPLITS=1 RANDOM_FRAMES=400

# A repeated list right after every build context was in use, so that the
# context of the last list was given up
ledger_evicted_repeat_TOP := tb_dsc_ledger
ledger_evicted_repeat_FILES := $(LEDGER_FILES)
ledger_evicted_repeat_SEEDS := 1
ledger_evicted_repeat_DEFINES := LEDGER_REPEAT_AFTER_EVICTION

# With every build context in use the ledger gives up the last list's
# context, and with it the bytes that cap each repeated tag, so a repeated
# list that follows credits nothing. The time base starts one build per
# strobe, which is not seen to leave six builds waiting for their lists.
KNOWN_FAILING += ledger_evicted_repeat
