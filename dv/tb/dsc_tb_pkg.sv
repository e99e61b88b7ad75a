`timescale 1ns / 1ps

package dsc_tb_pkg;

  // FIGURES
  localparam int BUILD_BOUND = 16384;
  localparam int HOLD_BOUND = 1024;
  localparam int MIN_STROBE_SPACING = 2048;
  localparam int FIRST_BEAT_BOUND = 16;
  localparam int INIT_BOUND = 2048;
  localparam int COMMIT_CHECK_BOUND = 64;
  localparam int TABLE_WAIT_BOUND = 64;
  localparam int RECORD_DEADLINE_TARGET = 6000;
  localparam int SYNC_DEPTH = 3;

  // REGISTER MAP
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_PARAM0 = 16'h0004;
  localparam bit [15:0] REG_PARAM1 = 16'h0008;
  localparam bit [15:0] REG_PARAM2 = 16'h000C;
  localparam bit [15:0] REG_CTRL = 16'h0010;
  localparam bit [15:0] REG_STATUS = 16'h0014;
  localparam bit [15:0] REG_COMMIT = 16'h0018;
  localparam bit [15:0] REG_COMMIT_STATUS = 16'h001C;
  localparam bit [15:0] REG_CURRENT_FRAME = 16'h0020;
  localparam bit [15:0] REG_TOD_OFFSET = 16'h0024;
  localparam bit [15:0] REG_TOD_THRESHOLD = 16'h0028;
  localparam bit [15:0] REG_BUILD_CYCLES = 16'h002C;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0030;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0034;
  localparam bit [15:0] REG_PARAM3 = 16'h0038;
  localparam bit [15:0] REG_PROTECT_CTRL = 16'h0070;
  localparam bit [15:0] REG_FORCE_FRAME = 16'h0074;
  localparam bit [15:0] REG_FORCE = 16'h0078;
  localparam bit [15:0] REG_PROTECT_STATUS = 16'h007C;
  localparam bit [15:0] REG_SWITCH_FRAME = 16'h0080;
  localparam bit [15:0] REG_FRAME_LENGTH = 16'h0040;
  localparam bit [15:0] REG_RATIO_NUM = 16'h0044;
  localparam bit [15:0] REG_RATIO_DEN = 16'h0048;
  localparam bit [15:0] REG_ANCHOR_TICK_LO = 16'h004C;
  localparam bit [15:0] REG_ANCHOR_TICK_HI = 16'h0050;
  localparam bit [15:0] REG_ANCHOR_FRAME = 16'h0054;
  localparam bit [15:0] REG_MIN_GRANT = 16'h0058;
  localparam bit [15:0] REG_POLL = 16'h005C;
  localparam bit [15:0] REG_WAIT_BIN = 16'h0060;
  localparam bit [15:0] REG_COUNTER_BASE = 16'h0100;
  localparam bit [15:0] TABLE_FRONTHAUL = 16'h0400;
  localparam bit [15:0] TABLE_ONU = 16'h0800;
  localparam bit [15:0] TABLE_PROFILE = 16'h0A00;
  localparam bit [15:0] TABLE_QUIET = 16'h0A40;
  localparam bit [15:0] TABLE_LEDGER = 16'h0C00;
  localparam bit [15:0] TABLE_HISTOGRAM = 16'h0E00;
  localparam bit [15:0] TABLE_TUNING = 16'h1000;
  localparam bit [15:0] TABLE_LOAD = 16'h1200;
  localparam bit [15:0] TABLE_PORT1 = 16'h1400;
  localparam bit [15:0] REG_LOAD_FRAME = 16'h1240;
  localparam bit [15:0] TABLE_ALLOC = 16'h2000;
  localparam bit [15:0] TABLE_STATISTICS = 16'h8000;

  localparam bit [31:0] ID_VALUE = 32'h44534331;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_CLEAR_COUNTERS = 1;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_RUNNING = 1;
  localparam int STATUS_BUILD_BUSY = 2;
  localparam int COMMIT_PENDING = 0;
  localparam int COMMIT_REFUSED = 1;
  localparam int COMMIT_REASON_PASSED = 8;
  localparam int COMMIT_REASON_ONU = 12;
  localparam int COMMIT_REASON_QUIET = 13;
  localparam int COMMIT_REASON_TUNING = 15;

  // PROTECT_STATUS FIELDS
  localparam int PROTECT_ACTIVE_PORT = 0;
  localparam int PROTECT_FORCE_PENDING = 1;
  localparam int PROTECT_FORCE_PORT = 2;
  localparam int PROTECT_FORCE_REFUSED = 3;
  localparam int PROTECT_FAULT = 4;       // two bits, port 0 first
  localparam int PROTECT_LAST_CAUSE = 8;  // two bits
  localparam int CAUSE_AUTOMATIC = 1;
  localparam int CAUSE_FORCED = 2;
  localparam int CAUSE_BOTH = 3;
  localparam int STS_PORT_BIT = 48;

  // LOAD REPORT WORDS
  localparam int LOAD_PINNED = 0;
  localparam int LOAD_BEST_EFFORT = 1;
  localparam int LOAD_IDLE = 2;
  localparam int LOAD_UNSERVED = 3;

  // ERROR COUNTERS
  localparam int CNT_ADV_MALFORMED = 0;
  localparam int CNT_ADV_UNKNOWN = 1;
  localparam int CNT_ADV_ONU_MISMATCH = 2;
  localparam int CNT_ADV_ONU_INACTIVE = 3;
  localparam int CNT_ADV_OUT_OF_WINDOW = 4;
  localparam int CNT_ADV_LATE = 5;
  localparam int CNT_ADV_BANK_FULL = 6;
  localparam int CNT_STS_MALFORMED = 7;
  localparam int CNT_STS_UNKNOWN = 8;
  localparam int CNT_STS_STALE = 9;
  localparam int CNT_OUT_DUPLICATE = 10;
  localparam int CNT_OUT_STALE = 11;
  localparam int CNT_OUT_UNKNOWN = 12;
  localparam int CNT_OUT_TIMEOUT = 13;
  localparam int CNT_COLLISION = 14;
  localparam int CNT_DEADLINE_MISS = 15;
  localparam int CNT_RECORD_CAP = 16;
  localparam int CNT_COMMIT_REFUSED = 17;
  localparam int CNT_RESYNC = 18;
  localparam int CNT_TOD_ALARM = 19;
  localparam int CNT_IDLE_DROP = 20;
  localparam int CNT_STROBE_EARLY = 21;
  localparam int CNT_FLUSHED_REPORTS = 22;
  localparam int CNT_BLACKOUT_DROP = 23;
  localparam int CNT_STS_WRONG_PORT = 24;
  localparam int CNT_SWITCH = 25;
  localparam int COUNTERS = 26;

  // Counters that only the regrant ledger moves
  localparam bit [COUNTERS-1:0] LEDGER_COUNTERS = (1 << CNT_OUT_DUPLICATE) |
      (1 << CNT_OUT_STALE) | (1 << CNT_OUT_UNKNOWN) | (1 << CNT_OUT_TIMEOUT);

  // IRQ_STATUS bits
  localparam int IRQ_ADV_DROP = 0;
  localparam int IRQ_ADV_LATE = 1;
  localparam int IRQ_STS_DROP = 2;
  localparam int IRQ_DEADLINE_MISS = 4;
  localparam int IRQ_COMMIT_DONE = 9;
  localparam int IRQ_STROBE_EARLY = 10;
  localparam int IRQ_BLACKOUT_DROP = 12;
  localparam int IRQ_SWITCH = 13;

  // RECORD FLAGS
  localparam int FLAG_PINNED = 0;
  localparam int FLAG_FIRST = 1;
  localparam int FLAG_STATUS_REQUEST = 2;
  localparam int FLAG_QUIET = 3;
  localparam int FLAG_REPEAT = 4;
  localparam int FLAG_COLLISION = 5;
  localparam int FLAG_EMPTY = 6;
  localparam int FLAG_MISS = 7;

  localparam bit [3:0] TYPE_ADVANCE = 4'd1;
  localparam bit [3:0] TYPE_STATUS = 4'd2;
  localparam bit [3:0] TYPE_OUTCOME = 4'd3;

  // Framer ready patterns. The type sits in the package because a test that
  // names an item of an enum declared in the framer instance crashes the
  // front end of the coverage simulator.
  typedef enum {
    READY_RANDOM,
    READY_ALTERNATE,
    READY_STALL,
    READY_COUNT
  } ready_mode_e;

  typedef bit [127:0] tb_record_t;

  // A list as it left the record port
  typedef struct {
    tb_record_t records[$];
    bit         port;
    longint     first_beat_cycle;
    longint     end_cycle;
  } tb_list_t;

  function automatic string counter_name(int k);
    string names[COUNTERS] = '{
        "ADV_MALFORMED", "ADV_UNKNOWN", "ADV_ONU_MISMATCH", "ADV_ONU_INACTIVE",
        "ADV_OUT_OF_WINDOW", "ADV_LATE", "ADV_BANK_FULL", "STS_MALFORMED",
        "STS_UNKNOWN", "STS_STALE", "OUT_DUPLICATE", "OUT_STALE", "OUT_UNKNOWN",
        "OUT_TIMEOUT", "COLLISION", "DEADLINE_MISS", "RECORD_CAP",
        "COMMIT_REFUSED", "RESYNC", "TOD_ALARM", "IDLE_DROP", "STROBE_EARLY",
        "FLUSHED_REPORTS", "BLACKOUT_DROP", "STS_WRONG_PORT", "SWITCH"};
    if (k < 0 || k >= COUNTERS) return "?";
    return names[k];
  endfunction

  // RECORD FIELDS
  function automatic bit [31:0] rec_frame(tb_record_t r);
    return r[127:96];
  endfunction
  function automatic bit [15:0] rec_start(tb_record_t r);
    return r[95:80];
  endfunction
  function automatic bit [15:0] rec_size(tb_record_t r);
    return r[79:64];
  endfunction
  function automatic bit [7:0] rec_flags(tb_record_t r);
    return r[63:56];
  endfunction
  function automatic bit [7:0] rec_onu(tb_record_t r);
    return r[55:48];
  endfunction
  function automatic bit [1:0] rec_profile(tb_record_t r);
    return r[47:46];
  endfunction
  function automatic bit [13:0] rec_alloc_id(tb_record_t r);
    return r[45:32];
  endfunction
  function automatic int rec_wavelength(tb_record_t r);
    return int'(r[17:16]);
  endfunction
  function automatic bit [15:0] rec_tag(tb_record_t r);
    return r[15:0];
  endfunction
  function automatic int rec_entry(tb_record_t r);
    return int'(r[15:7]);
  endfunction
  function automatic int rec_slot(tb_record_t r);
    return int'(r[6:0]);
  endfunction

  function automatic string record_text(tb_record_t r);
    return $sformatf("frame %0d start %0d size %0d flags %08b onu %0d prof %0d alloc %0d tag %0d/%0d wl %0d",
                     rec_frame(r), rec_start(r), rec_size(r), rec_flags(r), rec_onu(r),
                     rec_profile(r), rec_alloc_id(r), rec_entry(r), rec_slot(r),
                     rec_wavelength(r));
  endfunction

  // LISTS
  function automatic tb_record_t empty_record(bit [31:0] frame);
    tb_record_t record;
    record = '0;
    record[127:96] = frame;
    record[56+FLAG_EMPTY] = 1'b1;
    return record;
  endfunction

  // The first record of a list that is not a built record of `frame`, with
  // another FRAME or with REPEAT, MISS or EMPTY, or -1
  function automatic int stray_record(tb_list_t list, bit [31:0] frame);
    foreach (list.records[r])
      if (rec_frame(list.records[r]) != frame || rec_flags(list.records[r])[FLAG_REPEAT] ||
          rec_flags(list.records[r])[FLAG_MISS] || rec_flags(list.records[r])[FLAG_EMPTY])
        return r;
    return -1;
  endfunction

  function automatic string list_summary(tb_list_t list);
    if (list.records.size() == 0) return "no record";
    return $sformatf("%0d records, first %s", list.records.size(), record_text(list.records[0]));
  endfunction

  // FRAME ARITHMETIC
  function automatic int frame_diff(bit [31:0] a, bit [31:0] b);
    bit [31:0] d;
    d = a - b;
    return $signed(d);
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  // Floor division on 128-bit signed values, for the exact time arithmetic
  function automatic logic signed [127:0] floor_div_wide(logic signed [127:0] a,
                                                         logic signed [127:0] b);
    logic signed [127:0] q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic logic signed [127:0] ceil_div_wide(logic signed [127:0] a,
                                                        logic signed [127:0] b);
    return -floor_div_wide(-a, b);
  endfunction

  // EXACT TIME
  typedef struct {
    bit [15:0] fl;
    bit [23:0] num;
    bit [23:0] den;
    bit [63:0] a0;
    bit [31:0] f0;
  } time_cfg_t;

  // Start of frame n as an integer tick and a remainder in units of 1/NUM
  function automatic void frame_start_time(time_cfg_t t, bit [31:0] n, output bit [63:0] rint,
                                           output bit [23:0] rrem);
    bit [31:0] d;
    bit [127:0] p;
    d = n - t.f0;
    p = 128'(d) * 128'(t.fl) * 128'(t.den);
    rint = t.a0 + 64'(p / 128'(t.num));
    rrem = 24'(p % 128'(t.num));
  endfunction

  // Conversion of an arrival while frame n is current; k is the frame offset
  function automatic bit convert_arrival(time_cfg_t t, bit [31:0] n, bit [63:0] arrival,
                                         int unsigned eqd, output longint k, output int word);
    bit [63:0] rint;
    bit [23:0] rrem;
    bit [63:0] diff;
    logic signed [127:0] x, w, v;
    frame_start_time(t, n, rint, rrem);
    diff = arrival - rint;
    if ($signed(diff) < -64'sd2147483648 || $signed(diff) >= 64'sd2147483648) return 0;
    x = 128'($signed(diff)) * 128'(t.num) - 128'(rrem);
    w = ceil_div_wide(x, 128'(t.den));
    v = w + 128'(eqd);
    k = longint'(floor_div_wide(v, 128'(t.fl)));
    word = int'(v - 128'(k) * 128'(t.fl));
    return 1;
  endfunction

  // An arrival tick that the conversion puts at word `word` of frame f for an
  // ONU with equalization delay eqd. `pick` in [0, 1) chooses inside the
  // interval of ticks that map to that word. Returns 0 if no tick does.
  function automatic bit arrival_for(time_cfg_t t, bit [31:0] f, int word, int unsigned eqd,
                                     real pick, output bit [63:0] arrival);
    logic signed [127:0] a, lo, hi, span, offset;
    a = 128'(frame_diff(f, t.f0)) * 128'(t.fl) + 128'(word) - 128'(eqd);
    hi = floor_div_wide(a * 128'(t.den), 128'(t.num));
    lo = floor_div_wide((a - 1) * 128'(t.den), 128'(t.num)) + 1;
    if (lo > hi) return 0;
    span = hi - lo + 1;
    offset = 128'(longint'(pick * real'(span)));
    if (offset >= span) offset = span - 1;
    arrival = t.a0 + 64'(lo + offset);
    return 1;
  endfunction

  // CONFIGURATION AS THE TESTS WRITE IT
  localparam int MAX_FH = 32;
  localparam int MAX_ONUS = 256;

  typedef struct {
    time_cfg_t   timing;
    bit [15:0]   min_grant;
    bit [15:0]   poll_words;
    bit [15:0]   poll_interval;
    bit [15:0]   wait_bin;
    bit          fh_enable[MAX_FH];
    bit [13:0]   fh_alloc_id[MAX_FH];
    bit [7:0]    fh_onu[MAX_FH];
    bit [15:0]   fh_phase[MAX_FH];
    bit [15:0]   fh_spacing[MAX_FH];
    bit [4:0]    fh_splits[MAX_FH];
    bit [1:0]    fh_profile[MAX_FH];
    bit [15:0]   fh_fixed[MAX_FH];
    bit [23:0]   fh_regrant[MAX_FH];
    bit [15:0]   onu_eqd[MAX_ONUS];       // EQD0
    bit [15:0]   onu_eqd1[MAX_ONUS];
    bit          onu_active[MAX_ONUS];
    bit          onu_ranged0[MAX_ONUS];
    bit          onu_ranged1[MAX_ONUS];
    bit [1:0]    onu_wavelength[MAX_ONUS];
    bit [15:0]   onu_tune[MAX_ONUS];
    bit [7:0]    guard[4];
    bit [7:0]    preamble[4];
    bit [7:0]    delimiter[4];
    bit          quiet_enable[4];
    bit [15:0]   quiet_start[4];
    bit [15:0]   quiet_length[4];
    bit [13:0]   quiet_alloc_id[4];
    bit [1:0]    quiet_wavelength[4];
  } tb_config_t;

  function automatic int profile_overhead(tb_config_t c, int p);
    return int'(c.guard[p]) + int'(c.preamble[p]) + int'(c.delimiter[p]);
  endfunction

  function automatic int onu_delay(tb_config_t c, int onu, bit port);
    return port ? int'(c.onu_eqd1[onu]) : int'(c.onu_eqd[onu]);
  endfunction

  function automatic bit onu_ranged(tb_config_t c, int onu, bit port);
    return port ? c.onu_ranged1[onu] : c.onu_ranged0[onu];
  endfunction

  function automatic bit onu_served(tb_config_t c, int onu, bit port);
    return c.onu_active[onu] && onu_ranged(c, onu, port);
  endfunction

  // Register words of the configuration, as (address, data) pairs
  function automatic void config_words(tb_config_t c, int onus, int fh_allocs,
                                       ref bit [15:0] addrs[$], ref bit [31:0] words[$]);
    addrs.delete();
    words.delete();
    addrs.push_back(REG_FRAME_LENGTH);
    words.push_back(32'(c.timing.fl));
    addrs.push_back(REG_RATIO_NUM);
    words.push_back(32'(c.timing.num));
    addrs.push_back(REG_RATIO_DEN);
    words.push_back(32'(c.timing.den));
    addrs.push_back(REG_ANCHOR_TICK_LO);
    words.push_back(c.timing.a0[31:0]);
    addrs.push_back(REG_ANCHOR_TICK_HI);
    words.push_back(c.timing.a0[63:32]);
    addrs.push_back(REG_ANCHOR_FRAME);
    words.push_back(c.timing.f0);
    addrs.push_back(REG_MIN_GRANT);
    words.push_back(32'(c.min_grant));
    addrs.push_back(REG_POLL);
    words.push_back({c.poll_interval, c.poll_words});
    addrs.push_back(REG_WAIT_BIN);
    words.push_back(32'(c.wait_bin));
    for (int i = 0; i < fh_allocs; i++) begin
      addrs.push_back(TABLE_FRONTHAUL + 16'(16 * i));
      words.push_back({c.fh_enable[i], 7'd0, c.fh_onu[i], 2'd0, c.fh_alloc_id[i]});
      addrs.push_back(TABLE_FRONTHAUL + 16'(16 * i + 4));
      words.push_back({c.fh_spacing[i], c.fh_phase[i]});
      addrs.push_back(TABLE_FRONTHAUL + 16'(16 * i + 8));
      words.push_back({c.fh_fixed[i], 6'd0, c.fh_profile[i], 3'd0, c.fh_splits[i]});
      addrs.push_back(TABLE_FRONTHAUL + 16'(16 * i + 12));
      words.push_back(32'(c.fh_regrant[i]));
    end
    for (int o = 0; o < onus; o++) begin
      addrs.push_back(TABLE_ONU + 16'(4 * o));
      words.push_back({c.onu_active[o], c.onu_ranged1[o], c.onu_ranged0[o], 11'd0,
                       c.onu_wavelength[o], c.onu_eqd[o]});
    end
    for (int o = 0; o < onus; o++) begin
      addrs.push_back(TABLE_PORT1 + 16'(4 * o));
      words.push_back({16'd0, c.onu_eqd1[o]});
    end
    for (int o = 0; o < onus; o++) begin
      addrs.push_back(TABLE_TUNING + 16'(4 * o));
      words.push_back({16'd0, c.onu_tune[o]});
    end
    for (int p = 0; p < 4; p++) begin
      addrs.push_back(TABLE_PROFILE + 16'(4 * p));
      words.push_back({8'd0, c.delimiter[p], c.preamble[p], c.guard[p]});
    end
    for (int q = 0; q < 4; q++) begin
      addrs.push_back(TABLE_QUIET + 16'(8 * q));
      words.push_back({c.quiet_length[q], c.quiet_start[q]});
      addrs.push_back(TABLE_QUIET + 16'(8 * q + 4));
      words.push_back({c.quiet_enable[q], 13'd0, c.quiet_wavelength[q], 2'd0, c.quiet_alloc_id[q]});
    end
  endfunction

  // BURSTS AT THE RECEIVERS
  typedef struct {
    tb_record_t record;
    bit         received;
    int         used;
    bit         status;      // the ONU sends a status report in the burst
    bit [23:0]  occupancy;
  } burst_t;

  typedef struct {
    bit [63:0] beats[2];
    int        strobes_left;
  } message_t;

  function automatic bit [63:0] message_header(bit [3:0] message_type, bit [15:0] tag,
                                               bit [31:0] frame, bit port = 0);
    bit [63:0] beat;
    beat = '0;
    beat[63:60] = message_type;
    beat[STS_PORT_BIT] = port;
    beat[47:32] = tag;
    beat[31:0] = frame;
    return beat;
  endfunction

  // The burst receiver of one port and wavelength. It turns the bursts of its
  // own map into outcomes and status reports, stamped with its port, and
  // holds them for a number of strobes. A wrong-port copy of a message is
  // the same message stamped with the other port.
  class dsc_channel_receiver;
    int          wavelength;
    bit          port;
    message_t    waiting[$];
    int unsigned bursts;
    int unsigned errors;
    int unsigned wrong_port_percent;
    int unsigned wrong_port_copies;

    function new(int wavelength, bit port = 0);
      this.wavelength = wavelength;
      this.port = port;
      bursts = 0;
      errors = 0;
      wrong_port_percent = 0;
      wrong_port_copies = 0;
    endfunction

    function void hold(message_t message);
      waiting.push_back(message);
      if (wrong_port_percent != 0 && $urandom_range(99) < wrong_port_percent) begin
        message.beats[0][STS_PORT_BIT] = !port;
        waiting.push_back(message);
        wrong_port_copies++;
      end
    endfunction

    function void take(burst_t burst, int delay, bit send_outcomes);
      message_t message;
      tb_record_t record;
      record = burst.record;
      bursts++;
      if (rec_wavelength(record) != wavelength) begin
        errors++;
        $error("receiver %0d/%0d: burst of wavelength %0d: %s", port, wavelength,
               rec_wavelength(record), record_text(record));
      end
      message.strobes_left = delay;
      if (burst.status) begin
        message.beats[0] = message_header(TYPE_STATUS, rec_tag(record), rec_frame(record), port);
        message.beats[1] = {40'd0, burst.occupancy};
        hold(message);
      end
      if (send_outcomes) begin
        message.beats[0] = message_header(TYPE_OUTCOME, rec_tag(record), rec_frame(record), port);
        message.beats[1] = {31'd0, burst.received, rec_size(record), 16'(burst.used)};
        hold(message);
      end
    endfunction

    // Messages due at this strobe move to `due`
    function void release_due(ref message_t due[$]);
      message_t kept[$];
      foreach (waiting[m]) begin
        if (waiting[m].strobes_left <= 1) due.push_back(waiting[m]);
        else begin
          message_t message;
          message = waiting[m];
          message.strobes_left--;
          kept.push_back(message);
        end
      end
      waiting = kept;
    endfunction

    function void clear();
      waiting.delete();
    endfunction
  endclass

  // APB STROBES
  function automatic bit [31:0] apply_strobes(bit [31:0] old_value, bit [31:0] data,
                                              bit [3:0] strb);
    bit [31:0] result;
    result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

endpackage
