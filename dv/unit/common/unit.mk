COMMON_FILES := rtl/dsc.f dv/models/models.f dv/checkers/common.f

UNIT_TESTS += common_fifo_depth2 common_fifo_depth5 common_fifo_depth16

common_fifo_depth2_TOP := tb_dsc_fifo
common_fifo_depth2_FILES := $(COMMON_FILES) +incdir+dv/unit/common dv/unit/common/tb_dsc_fifo.sv
common_fifo_depth2_SEEDS := 1 2
common_fifo_depth2_PARAMS := WIDTH=8 DEPTH=2

common_fifo_depth5_TOP := tb_dsc_fifo
common_fifo_depth5_FILES := $(COMMON_FILES) +incdir+dv/unit/common dv/unit/common/tb_dsc_fifo.sv
common_fifo_depth5_SEEDS := 1 2
common_fifo_depth5_PARAMS := WIDTH=16 DEPTH=5

common_fifo_depth16_TOP := tb_dsc_fifo
common_fifo_depth16_FILES := $(COMMON_FILES) +incdir+dv/unit/common dv/unit/common/tb_dsc_fifo.sv
common_fifo_depth16_SEEDS := 1 2
common_fifo_depth16_PARAMS := WIDTH=40 DEPTH=16

UNIT_TESTS += common_reg_slice

common_reg_slice_TOP := tb_dsc_reg_slice
common_reg_slice_FILES := $(COMMON_FILES) +incdir+dv/unit/common dv/unit/common/tb_dsc_reg_slice.sv
common_reg_slice_SEEDS := 1 2 3

UNIT_TESTS += common_mult

common_mult_TOP := tb_dsc_mult
common_mult_FILES := $(COMMON_FILES) dv/unit/common/tb_dsc_mult_lane.sv dv/unit/common/tb_dsc_mult.sv
common_mult_SEEDS := 1 2

UNIT_TESTS += common_divider

common_divider_TOP := tb_dsc_divider
common_divider_FILES := $(COMMON_FILES) dv/unit/common/tb_dsc_divider_lane.sv dv/unit/common/tb_dsc_divider.sv
common_divider_SEEDS := 1 2

UNIT_TESTS += common_ram

common_ram_TOP := tb_dsc_ram
common_ram_FILES := $(COMMON_FILES) dv/unit/common/tb_dsc_ram_1p_lane.sv \
  dv/unit/common/tb_dsc_ram_1r1w_lane.sv dv/unit/common/tb_dsc_ram.sv
common_ram_SEEDS := 1 2
