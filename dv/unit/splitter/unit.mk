SPLITTER_FILES := $(COMMON_FILES) dv/checkers/dsc_splitter_checker.sv dv/checkers/dsc_splitter_bind.sv \
  +incdir+dv/unit/splitter dv/unit/splitter/tb_dsc_splitter.sv

UNIT_TESTS += splitter_default splitter_small splitter_small4 splitter_odd

splitter_default_TOP := tb_dsc_splitter
splitter_default_FILES := $(SPLITTER_FILES)
splitter_default_SEEDS := 1 2 3

splitter_small_TOP := tb_dsc_splitter
splitter_small_FILES := $(SPLITTER_FILES)
splitter_small_SEEDS := 1 2
splitter_small_PARAMS := FH_ALLOCS=1 MAX_SPLITS=1 WAVELENGTHS=1

splitter_small4_TOP := tb_dsc_splitter
splitter_small4_FILES := $(SPLITTER_FILES)
splitter_small4_SEEDS := 1 2
splitter_small4_PARAMS := FH_ALLOCS=1 MAX_SPLITS=1 WAVELENGTHS=4

splitter_odd_TOP := tb_dsc_splitter
splitter_odd_FILES := $(SPLITTER_FILES)
splitter_odd_SEEDS := 1 2
splitter_odd_PARAMS := FH_ALLOCS=5 MAX_SPLITS=3 WAVELENGTHS=2
