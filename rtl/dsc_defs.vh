// Shared field positions, widths and event numbers, included inside module bodies

`include "dsc_widths.vh"

// Every module includes the whole set and uses only the fields it needs, so
// unused ones are not reported here.
/* verilator lint_off UNUSEDPARAM */

// WIDTHS
localparam integer FRAME_W = `DSC_FRAME_W;
localparam integer WORD_W = `DSC_WORD_W;
localparam integer TIME_W = `DSC_TIME_W;
localparam integer ONU_W = `DSC_ONU_W;
localparam integer ALLOC_ID_W = `DSC_ALLOC_ID_W;
localparam integer PROFILE_W = `DSC_PROFILE_W;
localparam integer OVERHEAD_W = `DSC_OVERHEAD_W;
localparam integer FH_INDEX_W = `DSC_FH_INDEX_W;
localparam integer SLOT_W = `DSC_SLOT_W;
localparam integer SPLITS_W = `DSC_SPLITS_W;
localparam integer INDEX_W = `DSC_INDEX_W;
localparam integer TAG_SUB_W = `DSC_TAG_SUB_W;
localparam integer TAG_W = `DSC_TAG_W;
localparam integer REPORT_BYTES_W = `DSC_REPORT_BYTES_W;
localparam integer BYTES_W = `DSC_BYTES_W;
localparam integer GENERATION_W = `DSC_GENERATION_W;
localparam integer RATIO_W = `DSC_RATIO_W;
localparam integer OCCUPANCY_W = `DSC_OCCUPANCY_W;
localparam integer EPOCH_W = `DSC_EPOCH_W;
localparam integer DEADLINE_W = `DSC_DEADLINE_W;
localparam integer REGRANT_W = `DSC_REGRANT_W;
localparam integer WEIGHT_W = `DSC_WEIGHT_W;
localparam integer CLASS_W = `DSC_CLASS_W;
localparam integer RECORD_W = `DSC_RECORD_W;
localparam integer ALLOC_ENTRY_W = `DSC_ALLOC_ENTRY_W;
localparam integer HIST_BINS = `DSC_HIST_BINS;
localparam integer QUIET_WINDOWS = `DSC_QUIET_WINDOWS;
localparam integer PROFILES = `DSC_PROFILES;
localparam integer WAVELENGTH_W = `DSC_WAVELENGTH_W;
localparam integer LOAD_W = `DSC_LOAD_W;
localparam integer LIST_SOURCE_W = `DSC_LIST_SOURCE_W;
localparam integer FREE_WORDS_W = `DSC_FREE_WORDS_W;
localparam integer PORT_W = `DSC_PORT_W;
localparam integer FAULT_COUNT_W = `DSC_FAULT_COUNT_W;
localparam integer HOLD_OFF_W = `DSC_HOLD_OFF_W;
localparam integer SYNC_DEPTH = `DSC_SYNC_DEPTH;

// MESSAGE TYPES
localparam [3:0] TYPE_ADVANCE = 4'd1;
localparam [3:0] TYPE_STATUS = 4'd2;
localparam [3:0] TYPE_OUTCOME = 4'd3;

// STATUS AND OUTCOME BEAT 0
localparam integer STS_PORT_BIT = 48;

// RECORD FLAGS
localparam integer FLAG_PINNED = 0;
localparam integer FLAG_FIRST = 1;
localparam integer FLAG_STATUS_REQUEST = 2;
localparam integer FLAG_QUIET = 3;
localparam integer FLAG_REPEAT = 4;
localparam integer FLAG_COLLISION = 5;
localparam integer FLAG_EMPTY = 6;
localparam integer FLAG_MISS = 7;

// RECORD LAYOUT (bit 127:64 is beat 0, 63:0 is beat 1)
localparam integer REC_FRAME_LSB = 96;
localparam integer REC_START_LSB = 80;
localparam integer REC_SIZE_LSB = 64;
localparam integer REC_FLAGS_LSB = 56;
localparam integer REC_ONU_LSB = 48;
localparam integer REC_PROFILE_LSB = 46;
localparam integer REC_ALLOC_ID_LSB = 32;
localparam integer REC_WAVELENGTH_LSB = 16;
localparam integer REC_TAG_LSB = 0;

// STROBE KINDS
localparam [1:0] STROBE_START = 2'd0;
localparam [1:0] STROBE_NORMAL = 2'd1;
localparam [1:0] STROBE_RESYNC = 2'd2;

// CONVERSION CLASSES
localparam [1:0] CONV_IN_WINDOW = 2'd0;
localparam [1:0] CONV_LATE = 2'd1;
localparam [1:0] CONV_OUT_OF_WINDOW = 2'd2;

// ERROR COUNTER EVENTS (bit k is counter k)
localparam integer EVENT_COUNT = `DSC_EVENT_COUNT;
localparam integer EV_ADV_MALFORMED = 0;
localparam integer EV_ADV_UNKNOWN = 1;
localparam integer EV_ADV_ONU_MISMATCH = 2;
localparam integer EV_ADV_ONU_INACTIVE = 3;
localparam integer EV_ADV_OUT_OF_WINDOW = 4;
localparam integer EV_ADV_LATE = 5;
localparam integer EV_ADV_BANK_FULL = 6;
localparam integer EV_STS_MALFORMED = 7;
localparam integer EV_STS_UNKNOWN = 8;
localparam integer EV_STS_STALE = 9;
localparam integer EV_OUT_DUPLICATE = 10;
localparam integer EV_OUT_STALE = 11;
localparam integer EV_OUT_UNKNOWN = 12;
localparam integer EV_OUT_TIMEOUT = 13;
localparam integer EV_COLLISION = 14;
localparam integer EV_DEADLINE_MISS = 15;
localparam integer EV_RECORD_CAP = 16;
localparam integer EV_COMMIT_REFUSED = 17;
localparam integer EV_RESYNC = 18;
localparam integer EV_TOD_ALARM = 19;
localparam integer EV_IDLE_DROP = 20;
localparam integer EV_STROBE_EARLY = 21;
localparam integer EV_FLUSHED_REPORTS = 22;
localparam integer EV_BLACKOUT_DROP = 23;
localparam integer EV_STS_WRONG_PORT = 24;
localparam integer EV_SWITCH = 25;
/* verilator lint_on UNUSEDPARAM */
