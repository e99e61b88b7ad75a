INGEST_FILES := dv/unit/ingest/ingest.f dv/checkers/dsc_ingest_checker.sv \
  dv/checkers/dsc_ingest_bind.sv dv/unit/ingest/tb_dsc_ingest.sv

UNIT_TESTS += ingest_default ingest_small

ingest_default_TOP := tb_dsc_ingest
ingest_default_FILES := $(INGEST_FILES)
ingest_default_SEEDS := 1 2 3
ingest_default_PARAMS := ONUS=128 FH_ALLOCS=32 CONV_LATENCY=9

ingest_small_TOP := tb_dsc_ingest
ingest_small_FILES := $(INGEST_FILES)
ingest_small_SEEDS := 1 2
ingest_small_PARAMS := ONUS=8 FH_ALLOCS=1 CONV_LATENCY=23 OUTCOME_FRAMES=2
