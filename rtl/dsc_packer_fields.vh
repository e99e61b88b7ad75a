// Field positions of the packer's stack item

`include "dsc_packer_widths.vh"

// Each packer module includes the whole set and uses only the fields it needs.
/* verilator lint_off UNUSEDPARAM */

// FIELD WIDTHS
localparam integer ITEM_BYTES_W = `DSC_PACKER_ITEM_BYTES_W;  // at most 4 * cap
localparam integer FIXED_START_W = `DSC_PACKER_FIXED_START_W;  // start + F
localparam integer BYTES_FIXED_W = `DSC_PACKER_BYTES_FIXED_W;  // bytes + 4 * (start + F)

// STACK ITEM
localparam integer ITEM_QUIET = 0;
localparam integer ITEM_FIRST = 1;
localparam integer ITEM_COLLISION = 2;
localparam integer ITEM_INDEX_LSB = 3;
localparam integer ITEM_SLOT_LSB = ITEM_INDEX_LSB + `DSC_FH_INDEX_W;
localparam integer ITEM_ONU_LSB = ITEM_SLOT_LSB + `DSC_SLOT_W;
localparam integer ITEM_PROFILE_LSB = ITEM_ONU_LSB + `DSC_ONU_W;
localparam integer ITEM_START_LSB = ITEM_PROFILE_LSB + `DSC_PROFILE_W;
localparam integer ITEM_WORDS_LSB = ITEM_START_LSB + `DSC_WORD_W;
localparam integer ITEM_BYTES_LSB = ITEM_WORDS_LSB + `DSC_WORD_W;
localparam integer ITEM_WAVELENGTH_LSB = ITEM_BYTES_LSB + ITEM_BYTES_W;
localparam integer ITEM_BYTES_FIXED_LSB = ITEM_WAVELENGTH_LSB + `DSC_WAVELENGTH_W;
localparam integer STACK_W = `DSC_PACKER_STACK_W;

// The fill reads no field above the bytes.
localparam integer ITEM_FILL_W = `DSC_PACKER_FILL_ITEM_W;
/* verilator lint_on UNUSEDPARAM */
