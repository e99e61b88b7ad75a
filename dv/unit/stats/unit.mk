# Statistics: counters, histogram and per-Alloc-ID words with readout under load
STATS_FILES := $(COMMON_FILES) \
  dv/checkers/dsc_stats_bank_checker.sv dv/checkers/dsc_stats_bank_bind.sv \
  dv/checkers/dsc_stats_checker.sv dv/checkers/dsc_stats_bind.sv \
  dv/unit/stats/tb_dsc_stats.sv

UNIT_TESTS += stats stats_small

stats_TOP := tb_dsc_stats
stats_FILES := $(STATS_FILES)
stats_SEEDS := 1 2 3

# 64 entries, so one counter RAM is flops and the other a macro
stats_small_TOP := tb_dsc_stats
stats_small_FILES := $(STATS_FILES)
stats_small_SEEDS := 4
stats_small_PARAMS := ALLOCS=64 WAVELENGTHS=1

# The statistics testbenches run long under Verilator without optimization,
# so their models are optimized (VSIM_OPT_* in the Makefile).
$(foreach t,stats stats_small,$(eval $(t)_BUILD_FLAGS = $$(VSIM_OPT_BUILD_FLAGS))$(eval $(t)_MAKE_FLAGS = $$(VSIM_OPT_MAKE_FLAGS)))
