PREDICTOR_FILES := dv/unit/predictor/predictor.f dv/models/models.f \
  dv/checkers/dsc_predictor_checker.sv dv/checkers/dsc_predictor_bind.sv \
  dv/checkers/dsc_fifo_checker.sv dv/checkers/dsc_fifo_bind.sv \
  dv/checkers/dsc_ram_1p_checker.sv dv/checkers/dsc_ram_1p_bind.sv \
  dv/checkers/dsc_ram_1r1w_checker.sv dv/checkers/dsc_ram_1r1w_bind.sv \
  dv/unit/predictor/tb_dsc_predictor.sv

UNIT_TESTS += predictor_default predictor_small predictor_shallow

predictor_default_TOP := tb_dsc_predictor
predictor_default_FILES := $(PREDICTOR_FILES)
predictor_default_SEEDS := 1 2

predictor_small_TOP := tb_dsc_predictor
predictor_small_FILES := $(PREDICTOR_FILES)
predictor_small_SEEDS := 1 2
predictor_small_PARAMS := FH_ALLOCS=1 MAX_SPLITS=1 LOOKAHEAD=2

# A shallow bank fills often, with in-flight reports meeting full banks.
predictor_shallow_TOP := tb_dsc_predictor
predictor_shallow_FILES := $(PREDICTOR_FILES)
predictor_shallow_SEEDS := 1 2 3
predictor_shallow_PARAMS := FH_ALLOCS=6 MAX_SPLITS=4 LOOKAHEAD=3 REPORT_DEPTH=16
