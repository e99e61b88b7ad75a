// Widths of the ledger's own words, read ahead of each ledger module so that port lists can name them

`ifndef DSC_LEDGER_WIDTHS_VH
`define DSC_LEDGER_WIDTHS_VH

// ACCOUNTS
`define DSC_LEDGER_FRAME_BYTES_W 18

// BUILD CONTEXTS
`define DSC_LEDGER_STATE_W 3

`endif
