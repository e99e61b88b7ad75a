// Shared widths, read ahead of each module so that port lists can name them

`ifndef DSC_WIDTHS_VH
`define DSC_WIDTHS_VH

// PORT BUSES
`define DSC_APB_ADDR_W 16
`define DSC_APB_DATA_W 32
`define DSC_APB_STRB_W 4
`define DSC_APB_PROT_W 3
`define DSC_AXIS_W 64

// FIELDS
`define DSC_FRAME_W 32
`define DSC_WORD_W 16
`define DSC_TIME_W 64
`define DSC_ONU_W 8
`define DSC_ALLOC_ID_W 14
`define DSC_PROFILE_W 2
`define DSC_OVERHEAD_W 10
`define DSC_FH_INDEX_W 5
`define DSC_SLOT_W 4
`define DSC_SPLITS_W 5
`define DSC_INDEX_W 9
`define DSC_TAG_SUB_W 7
`define DSC_TAG_W 16
`define DSC_REPORT_BYTES_W 16
`define DSC_BYTES_W 32
`define DSC_GENERATION_W 4
`define DSC_RATIO_W 24
`define DSC_OCCUPANCY_W 24
`define DSC_EPOCH_W 16
`define DSC_DEADLINE_W 16
`define DSC_REGRANT_W 24
`define DSC_WEIGHT_W 8
`define DSC_CLASS_W 2
`define DSC_COUNTER_W 32
`define DSC_RECORD_W 128
`define DSC_ALLOC_ENTRY_W 72
`define DSC_STROBE_KIND_W 2
`define DSC_CONV_CLASS_W 2
`define DSC_CONV_META_W 32
`define DSC_TOD_OFFSET_W 32
`define DSC_CYCLES_W 16
`define DSC_FLAGS_W 8
`define DSC_LIST_SOURCE_W 2
`define DSC_FREE_WORDS_W 32
`define DSC_WAVELENGTH_W 2
`define DSC_LOAD_W 32
`define DSC_PORT_W 1
`define DSC_FAULT_COUNT_W 9
`define DSC_HOLD_OFF_W 8
`define DSC_SYNC_DEPTH 3

// TABLE SIZES
`define DSC_HIST_BINS 16
`define DSC_QUIET_WINDOWS 4
`define DSC_PROFILES 4
`define DSC_EVENT_COUNT 26

`endif
