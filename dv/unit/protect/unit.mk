# Switch control: fault counts, automatic and forced switches, the decision at each build
PROTECT_FILES := rtl/dsc.f dv/models/models.f dv/checkers/common.f \
  dv/checkers/dsc_regs_protect_checker.sv dv/checkers/dsc_regs_protect_bind.sv

UNIT_TESTS += protect protect_apply_all protect_align

protect_TOP := tb_dsc_regs_protect
protect_FILES := $(PROTECT_FILES) dv/unit/protect/tb_dsc_regs_protect.sv
protect_SEEDS := 1 2 3

# The register unit raises apply_switch at every build's switch edge
protect_apply_all_TOP := tb_dsc_regs_protect
protect_apply_all_FILES := $(PROTECT_FILES) dv/unit/protect/tb_dsc_regs_protect.sv
protect_apply_all_SEEDS := 4 5
protect_apply_all_PARAMS := APPLY_ALWAYS=1

# Fault sampling with the time base and the synchronizer, wired as in dsc_top
protect_align_TOP := tb_dsc_protect_align
protect_align_FILES := $(PROTECT_FILES) dv/unit/protect/tb_dsc_protect_align.sv
protect_align_SEEDS := 1
