package dsc_model_pkg;

  typedef bit [127:0] record_t;
  typedef bit [63:0] beat_t;
  // BUILD_DROPPED is a strobe that gets no list, because a later strobe came
  // before its list began.
  typedef enum {
    BUILD_ON_TIME,
    BUILD_MISSED,
    BUILD_DROPPED
  } build_timing_e;

  // ERROR COUNTERS
  localparam int ADV_MALFORMED = 0;
  localparam int ADV_UNKNOWN = 1;
  localparam int ADV_ONU_MISMATCH = 2;
  localparam int ADV_ONU_INACTIVE = 3;
  localparam int ADV_OUT_OF_WINDOW = 4;
  localparam int ADV_LATE = 5;
  localparam int ADV_BANK_FULL = 6;
  localparam int STS_MALFORMED = 7;
  localparam int STS_UNKNOWN = 8;
  localparam int STS_STALE = 9;
  localparam int OUT_DUPLICATE = 10;
  localparam int OUT_STALE = 11;
  localparam int OUT_UNKNOWN = 12;
  localparam int OUT_TIMEOUT = 13;
  localparam int COLLISION = 14;
  localparam int DEADLINE_MISS = 15;
  localparam int RECORD_CAP = 16;
  localparam int COMMIT_REFUSED = 17;
  localparam int RESYNC = 18;
  localparam int TOD_ALARM = 19;
  localparam int IDLE_DROP = 20;
  localparam int STROBE_EARLY = 21;
  localparam int FLUSHED_REPORTS = 22;
  localparam int BLACKOUT_DROP = 23;
  localparam int STS_WRONG_PORT = 24;
  localparam int SWITCH = 25;
  localparam int COUNTERS = 26;

  // IRQ STATUS BITS
  localparam int IRQ_ADV_DROP = 0;
  localparam int IRQ_ADV_LATE = 1;
  localparam int IRQ_STS_DROP = 2;
  localparam int IRQ_COLLISION = 3;
  localparam int IRQ_DEADLINE_MISS = 4;
  localparam int IRQ_RECORD_CAP = 5;
  localparam int IRQ_COMMIT_REFUSED = 6;
  localparam int IRQ_RESYNC = 7;
  localparam int IRQ_TOD_ALARM = 8;
  localparam int IRQ_COMMIT_DONE = 9;
  localparam int IRQ_STROBE_EARLY = 10;
  localparam int IRQ_IDLE_DROP = 11;
  localparam int IRQ_BLACKOUT_DROP = 12;
  localparam int IRQ_SWITCH = 13;
  localparam bit [31:0] IRQ_MASK = 32'h0000_3FFF;

  // RECORD FLAGS
  localparam int FLAG_PINNED = 0;
  localparam int FLAG_FIRST = 1;
  localparam int FLAG_STATUS_REQUEST = 2;
  localparam int FLAG_QUIET = 3;
  localparam int FLAG_REPEAT = 4;
  localparam int FLAG_COLLISION = 5;
  localparam int FLAG_EMPTY = 6;
  localparam int FLAG_MISS = 7;

  // COMMIT STATUS BITS
  localparam int COMMIT_PENDING = 0;
  localparam int COMMIT_REFUSED_BIT = 1;
  localparam int REASON_PASSED = 8;
  localparam int REASON_RATIO = 9;
  localparam int REASON_FRAME = 10;
  localparam int REASON_FRONTHAUL = 11;
  localparam int REASON_ONU = 12;
  localparam int REASON_QUIET = 13;
  localparam int REASON_SCALAR = 14;
  localparam int REASON_TUNING = 15;

  // FIGURES
  localparam bit [31:0] ID_VALUE = 32'h4453_4331;
  localparam int PROFILES = 4;
  localparam int QUIET_WINDOWS = 4;
  localparam int WAIT_BINS = 16;
  localparam int TAG_SLOT_MAX = 127;
  localparam int MAX_WAVELENGTHS = 4;
  localparam int FAULT_COUNT_MAX = 511;

  `include "dsc_model_time.svh"
  `include "dsc_model_config.svh"
  `include "dsc_model_types.svh"
  `include "dsc_model_class.svh"
  `include "dsc_model_regs.svh"
  `include "dsc_model_protect.svh"
  `include "dsc_model_frame.svh"
  `include "dsc_model_pinned.svh"
  `include "dsc_model_dba.svh"
  `include "dsc_model_ledger.svh"
  `include "dsc_model_check.svh"

endpackage
