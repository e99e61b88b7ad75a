# Record emitter: lists, deadline, repeat and discards against a list model
EMITTER_FILES := $(COMMON_FILES) \
  dv/checkers/dsc_emitter_checker.sv dv/checkers/dsc_emitter_bind.sv \
  dv/unit/emitter/tb_dsc_emitter.sv

UNIT_TESTS += emitter emitter_small

emitter_TOP := tb_dsc_emitter
emitter_FILES := $(EMITTER_FILES)
emitter_SEEDS := 1 2 3

# Small buffers and copy, to reach the record and copy limits often
emitter_small_TOP := tb_dsc_emitter
emitter_small_FILES := $(EMITTER_FILES)
emitter_small_SEEDS := 4 5
emitter_small_PARAMS := MAX_RECORDS=64 COPY_RECORDS=16 RANDOM_FRAMES=200
