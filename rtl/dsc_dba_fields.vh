// Field positions of the DBA state words, the Alloc-ID table entry and the list item

`include "dsc_dba_widths.vh"

// Each DBA module includes the whole set and uses only the fields it needs.
/* verilator lint_off UNUSEDPARAM */

// ALLOC-ID TABLE ENTRY
localparam integer ENTRY_ALLOC_ID_LSB = 0;
localparam integer ENTRY_ONU_LSB = 14;
localparam integer ENTRY_CLASS_LSB = 22;
localparam integer ENTRY_PROFILE_LSB = 24;
localparam integer ENTRY_ENABLE_BIT = 26;
localparam integer ENTRY_ASSURED_LSB = 27;
localparam integer ENTRY_MAXIMUM_LSB = 43;
localparam integer ENTRY_WEIGHT_LSB = 59;

// DEMAND WORD
// FRESH marks a status report since the last preparation walk, so the
// returned words of the last build are not added to its demand.
localparam integer DEMAND_W = `DSC_DBA_DEMAND_W;
localparam integer DEMAND_FRESH_BIT = 24;
localparam integer DEMAND_WORD_W = `DSC_DBA_DEMAND_WORD_W;

// STATE WORD
// LISTED, TAKEN, SHARED and REST hold words of the entry's list item in the
// current build: all its words, its words taken from demand, and the parts
// of the first and of the second class walk. The assured or poll part is
// what is left, and only a poll part can take fewer words from demand than
// it lists. ITEM is the list RAM address of the item and POLLED marks an
// item that a poll appended; both mean something only while LISTED is not
// 0. The preparation walk clears them and writes the wavelength and the
// moving mark of the entry's ONU for the build.
localparam integer STATE_DEFICIT_LSB = 0;
localparam integer STATE_LISTED_LSB = 16;
localparam integer STATE_TAKEN_LSB = 32;
localparam integer STATE_SHARED_LSB = 48;
localparam integer STATE_REST_LSB = 64;
localparam integer STATE_SINCE_LSB = 80;
localparam integer STATE_WAVELENGTH_LSB = 96;
localparam integer STATE_MOVING_BIT = 98;
localparam integer STATE_ITEM_LSB = 99;
localparam integer STATE_POLLED_BIT = 108;
localparam integer STATE_WORD_W = `DSC_DBA_STATE_W;

// TAKEN WORD
// A copy of TAKEN with the entry's wavelength, written by the walks and read
// with each unplaced result.
localparam integer TAKEN_WAVELENGTH_LSB = 16;
localparam integer TAKEN_WORD_W = 18;

// WALK KINDS
localparam [1:0] WALK_ASSURED = 2'd0;
localparam [1:0] WALK_POLL = 2'd1;
localparam [1:0] WALK_SHARE = 2'd2;  // first class walk, r weights of deficit
localparam [1:0] WALK_REST = 2'd3;  // second class walk, what is left

// LIST ITEM
localparam integer ITEM_REQUEST_BIT = 0;
localparam integer ITEM_WORDS_LSB = 1;
localparam integer ITEM_PROFILE_LSB = 17;
localparam integer ITEM_ONU_LSB = 19;
localparam integer ITEM_ALLOC_ID_LSB = 27;
localparam integer ITEM_INDEX_LSB = 41;
localparam integer ITEM_WAVELENGTH_LSB = 50;
localparam integer ITEM_END_BIT = 52;
localparam integer ITEM_W = `DSC_DBA_ITEM_W;
/* verilator lint_on UNUSEDPARAM */
