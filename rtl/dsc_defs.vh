// Shared field positions, widths and event numbers, included inside module bodies

// Every module includes the whole set and uses only the fields it needs, so
// unused ones are not reported here.
/* verilator lint_off UNUSEDPARAM */

// WIDTHS
localparam integer FRAME_W = 32;
localparam integer WORD_W = 16;
localparam integer TIME_W = 64;
localparam integer ONU_W = 8;
localparam integer ALLOC_ID_W = 14;
localparam integer PROFILE_W = 2;
localparam integer OVERHEAD_W = 10;
localparam integer FH_INDEX_W = 5;
localparam integer SLOT_W = 4;
localparam integer SPLITS_W = 5;
localparam integer INDEX_W = 9;
localparam integer TAG_SUB_W = 7;
localparam integer TAG_W = 16;
localparam integer REPORT_BYTES_W = 16;
localparam integer BYTES_W = 32;
localparam integer GENERATION_W = 4;
localparam integer RATIO_W = 24;
localparam integer OCCUPANCY_W = 24;
localparam integer EPOCH_W = 16;
localparam integer DEADLINE_W = 16;
localparam integer REGRANT_W = 24;
localparam integer WEIGHT_W = 8;
localparam integer CLASS_W = 2;
localparam integer RECORD_W = 128;
localparam integer ALLOC_ENTRY_W = 72;
localparam integer HIST_BINS = 16;
localparam integer QUIET_WINDOWS = 4;
localparam integer PROFILES = 4;

// MESSAGE TYPES
localparam [3:0] TYPE_ADVANCE = 4'd1;
localparam [3:0] TYPE_STATUS = 4'd2;
localparam [3:0] TYPE_OUTCOME = 4'd3;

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
localparam integer EVENT_COUNT = 23;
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
/* verilator lint_on UNUSEDPARAM */
