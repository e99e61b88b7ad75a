DBA_FILES := dv/unit/dba/dba.f dv/models/models.f \
  dv/checkers/dsc_fifo_checker.sv dv/checkers/dsc_fifo_bind.sv \
  dv/checkers/dsc_divider_checker.sv dv/checkers/dsc_divider_bind.sv \
  dv/checkers/dsc_ram_1r1w_checker.sv dv/checkers/dsc_ram_1r1w_bind.sv \
  dv/checkers/dsc_dba_checker.sv dv/checkers/dsc_dba_bind.sv \
  dv/unit/dba/tb_dsc_dba.sv

UNIT_TESTS += dba_default dba_one dba_small dba_small4 dba_tiny

dba_default_TOP := tb_dsc_dba
dba_default_FILES := $(DBA_FILES)
dba_default_SEEDS := 1 2 3

# One wavelength at the default sizes: the walks and the list of release 1.0.
dba_one_TOP := tb_dsc_dba
dba_one_FILES := $(DBA_FILES)
dba_one_SEEDS := 1 2
dba_one_PARAMS := WAVELENGTHS=1

dba_small_TOP := tb_dsc_dba
dba_small_FILES := $(DBA_FILES)
dba_small_SEEDS := 1 2
dba_small_PARAMS := ONUS=8 FH_ALLOCS=1 WAVELENGTHS=1

dba_small4_TOP := tb_dsc_dba
dba_small4_FILES := $(DBA_FILES)
dba_small4_SEEDS := 1 2
dba_small4_PARAMS := ONUS=8 FH_ALLOCS=1 WAVELENGTHS=4

# Fewer entries than walk stages: the walk read interlock holds reads back
# between walks, and the rotating start wraps every few builds.
dba_tiny_TOP := tb_dsc_dba
dba_tiny_FILES := $(DBA_FILES)
dba_tiny_SEEDS := 1 2 3
dba_tiny_PARAMS := ONUS=4 ALLOCS=8 FH_ALLOCS=2 OUTCOME_FRAMES=2 WAVELENGTHS=2 RANDOM_BUILDS=120
