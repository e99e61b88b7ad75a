// Widths of the DBA's own words, read ahead of each DBA module so that port lists can name them

`ifndef DSC_DBA_WIDTHS_VH
`define DSC_DBA_WIDTHS_VH

// RAM WORDS
`define DSC_DBA_DEMAND_W 24
`define DSC_DBA_DEMAND_WORD_W 25
`define DSC_DBA_STATE_W 109
`define DSC_DBA_ITEM_W 53

// WALK CONTROL
`define DSC_DBA_CAPACITY_W 17
`define DSC_DBA_SHARE_W 16
`define DSC_DBA_WALK_KIND_W 2
`define DSC_DBA_SLOT_W 3

`endif
