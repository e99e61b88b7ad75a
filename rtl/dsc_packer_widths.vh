// Widths of the packer's stack item, read ahead of each packer module so that port lists can name them

`ifndef DSC_PACKER_WIDTHS_VH
`define DSC_PACKER_WIDTHS_VH

`include "dsc_widths.vh"

// ITEM FIELDS
`define DSC_PACKER_ITEM_BYTES_W (`DSC_WORD_W + 2)
`define DSC_PACKER_FIXED_START_W (`DSC_WORD_W + 1)
`define DSC_PACKER_BYTES_FIXED_W (`DSC_WORD_W + 4)

// WHOLE ITEM
`define DSC_PACKER_FILL_ITEM_W (3 + `DSC_FH_INDEX_W + `DSC_SLOT_W + `DSC_ONU_W + `DSC_PROFILE_W + 2 * `DSC_WORD_W + `DSC_PACKER_ITEM_BYTES_W + `DSC_WAVELENGTH_W)
`define DSC_PACKER_STACK_W (`DSC_PACKER_FILL_ITEM_W + `DSC_PACKER_BYTES_FIXED_W)

`endif
