TIMEBASE_FILES := rtl/dsc.f \
  dv/unit/timebase/timebase.f \
  dv/checkers/dsc_divider_checker.sv dv/checkers/dsc_divider_bind.sv \
  dv/checkers/dsc_timebase_checker.sv dv/checkers/dsc_timebase_bind.sv

UNIT_TESTS += timebase_convert timebase_convert_small timebase_sequencer timebase_sequencer_small

timebase_convert_TOP := tb_timebase_convert
timebase_convert_FILES := $(TIMEBASE_FILES) dv/unit/timebase/tb_timebase_convert.sv
timebase_convert_SEEDS := 1 2 3

timebase_convert_small_TOP := tb_timebase_convert
timebase_convert_small_FILES := $(TIMEBASE_FILES) dv/unit/timebase/tb_timebase_convert.sv
timebase_convert_small_SEEDS := 4 5
timebase_convert_small_PARAMS := ONUS=8 LOOKAHEAD=2

timebase_sequencer_TOP := tb_timebase_sequencer
timebase_sequencer_FILES := $(TIMEBASE_FILES) dv/unit/timebase/tb_timebase_sequencer.sv
timebase_sequencer_SEEDS := 1 2 3

timebase_sequencer_small_TOP := tb_timebase_sequencer
timebase_sequencer_small_FILES := $(TIMEBASE_FILES) dv/unit/timebase/tb_timebase_sequencer.sv
timebase_sequencer_small_SEEDS := 4
timebase_sequencer_small_PARAMS := ONUS=8 LOOKAHEAD=2
