# Register unit: register map, commit checks and switch, Alloc-ID copy, readout
REGS_FILES := rtl/dsc.f dv/models/models.f dv/checkers/common.f \
  dv/checkers/dsc_regs_checker.sv dv/checkers/dsc_regs_bind.sv dv/unit/regs/tb_dsc_regs.sv

UNIT_TESTS += regs regs_small regs_small4 regs_two regs_header

regs_TOP := tb_dsc_regs
regs_FILES := $(REGS_FILES)
regs_SEEDS := 1 2 3

regs_small_TOP := tb_dsc_regs
regs_small_FILES := $(REGS_FILES)
regs_small_SEEDS := 4 5
regs_small_PARAMS := ONUS=8 FH_ALLOCS=1 MAX_SPLITS=1 LOOKAHEAD=2 WAVELENGTHS=1

regs_small4_TOP := tb_dsc_regs
regs_small4_FILES := $(REGS_FILES)
regs_small4_SEEDS := 6
regs_small4_PARAMS := ONUS=8 FH_ALLOCS=1 MAX_SPLITS=1 LOOKAHEAD=2 WAVELENGTHS=4

# Two wavelengths, so that field values 2 and 3 are out of range
regs_two_TOP := tb_dsc_regs
regs_two_FILES := $(REGS_FILES)
regs_two_SEEDS := 7
regs_two_PARAMS := WAVELENGTHS=2

# The C register header compiles cleanly and holds a few known addresses. This
# test runs the C compiler instead of the simulator, in both flavours.
REGS_HEADER_CC ?= cc -std=c99 -Wall -Werror -fsyntax-only
regs_header_TOP := header_check
regs_header_SEEDS := 1

define regs_header_check
@mkdir -p $(@D); \
if $(REGS_HEADER_CC) -Isw dv/unit/regs/header_check.c > $(@D)/run.log 2>&1; then \
  status=PASS; else status="FAIL (compile)"; fi; \
echo "$$status regs_header seed=$(patsubst seed%,%,$*) $(@D)/run.log" | tee $@
endef

$(BUILD_DIR)/sim/regs_header/%/result: FORCE
	$(regs_header_check)

$(BUILD_DIR)/vsim/regs_header/%/result: FORCE
	$(regs_header_check)

# No simulation, so no coverage data
NO_COVERAGE_TESTS += regs_header

$(BUILD_DIR)/vcov/regs_header/%/result: FORCE
	$(regs_header_check)

# The register testbenches run for minutes under Verilator without
# optimization, so their models are optimized (VSIM_OPT_* in the Makefile).
# Most of their run time is the register model's associative arrays in the
# initial blocks, so these are optimized as well, unlike the top-level tests.
$(foreach t,regs regs_small regs_small4 regs_two,$(eval $(t)_BUILD_FLAGS = $$(VSIM_OPT_BUILD_FLAGS))$(eval $(t)_MAKE_FLAGS = $$(VSIM_OPT_ALL_MAKE_FLAGS)))
