// Directed and random test of dsc_regs against a model of the register map.
module tb_dsc_regs;

  parameter integer ONUS = 128;
  parameter integer ALLOCS = 512;
  parameter integer FH_ALLOCS = 32;
  parameter integer MAX_SPLITS = 16;
  parameter integer LOOKAHEAD = 8;
  parameter integer MAX_RECORDS = 1024;
  parameter integer REPORT_DEPTH = 1024;
  parameter integer OUTCOME_FRAMES = 4;
  parameter integer WAVELENGTHS = 4;

  `include "dsc_defs.vh"

  localparam integer CYCLE_LIMIT = 2_000_000;
  localparam integer WAIT_LIMIT = 64;
  localparam integer INIT_BOUND = 2048;
  localparam integer SWITCH_BOUND = ALLOCS + 64;
  localparam integer READOUT_LATENCY_MAX = 50;

  // ADDRESS MAP
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_PARAM0 = 16'h0004;
  localparam logic [15:0] A_PARAM1 = 16'h0008;
  localparam logic [15:0] A_PARAM2 = 16'h000C;
  localparam logic [15:0] A_CTRL = 16'h0010;
  localparam logic [15:0] A_STATUS = 16'h0014;
  localparam logic [15:0] A_COMMIT = 16'h0018;
  localparam logic [15:0] A_COMMIT_STATUS = 16'h001C;
  localparam logic [15:0] A_CURRENT_FRAME = 16'h0020;
  localparam logic [15:0] A_TOD_OFFSET = 16'h0024;
  localparam logic [15:0] A_TOD_THRESHOLD = 16'h0028;
  localparam logic [15:0] A_BUILD_CYCLES = 16'h002C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] A_PARAM3 = 16'h0038;
  localparam logic [15:0] A_FRAME_LENGTH = 16'h0040;
  localparam logic [15:0] A_RATIO_NUM = 16'h0044;
  localparam logic [15:0] A_RATIO_DEN = 16'h0048;
  localparam logic [15:0] A_ANCHOR_LO = 16'h004C;
  localparam logic [15:0] A_ANCHOR_HI = 16'h0050;
  localparam logic [15:0] A_ANCHOR_FRAME = 16'h0054;
  localparam logic [15:0] A_MIN_GRANT = 16'h0058;
  localparam logic [15:0] A_POLL = 16'h005C;
  localparam logic [15:0] A_WAIT_BIN = 16'h0060;
  localparam logic [15:0] A_ERRORS = 16'h0100;
  localparam logic [15:0] A_FRONTHAUL = 16'h0400;
  localparam logic [15:0] A_ONU = 16'h0800;
  localparam logic [15:0] A_PROFILE = 16'h0A00;
  localparam logic [15:0] A_QUIET = 16'h0A40;
  localparam logic [15:0] A_LEDGER = 16'h0C00;
  localparam logic [15:0] A_HISTOGRAM = 16'h0E00;
  localparam logic [15:0] A_TUNE = 16'h1000;
  localparam logic [15:0] A_LOAD = 16'h1200;
  localparam logic [15:0] A_LOAD_FRAME = 16'h1240;
  localparam logic [15:0] A_ALLOC = 16'h2000;
  localparam logic [15:0] A_STATISTICS = 16'h8000;

  // COMMIT_STATUS reason bits (bit 8 upwards)
  localparam integer R_PASSED = 0;
  localparam integer R_RATIO = 1;
  localparam integer R_FRAME = 2;
  localparam integer R_FRONTHAUL = 3;
  localparam integer R_ONU = 4;
  localparam integer R_QUIET = 5;
  localparam integer R_SCALAR = 6;
  localparam integer R_TUNING = 7;

  typedef enum int {
    K_UNMAPPED,
    K_CONST,
    K_INPUT,
    K_CTRL,
    K_COMMIT,
    K_COMMIT_STATUS,
    K_TOD_THRESHOLD,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_SHADOW,
    K_ALLOC,
    K_STATS,
    K_LEDGER
  } kind_e;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic init_done;
  logic init_done_regs;
  logic others_done = 1'b0;
  logic running = 1'b0;
  logic build_busy = 1'b0;
  logic [31:0] current_frame = '0;
  logic [31:0] tod_offset = '0;
  logic [15:0] build_cycles_last = '0;
  logic [15:0] build_cycles_max = '0;
  logic [EVENT_COUNT-1:0] event_pulse = '0;
  logic [EVENT_COUNT-1:0] event_regs;
  logic switch_request = 1'b0;
  logic [31:0] switch_frame = '0;
  logic switch_grant;
  logic readout_request;
  logic [15:0] readout_address;
  logic stats_readout_ack = 1'b0;
  logic [31:0] stats_readout_data = '0;
  logic ledger_readout_ack = 1'b0;
  logic [31:0] ledger_readout_data = '0;
  logic alloc_rd_enable = 1'b0;
  logic [INDEX_W-1:0] alloc_rd_index = '0;
  logic [ALLOC_ENTRY_W-1:0] alloc_rd_data;
  logic ctrl_enable;
  logic ctrl_clear_counters;
  logic [WORD_W-1:0] cfg_frame_length;
  logic [RATIO_W-1:0] cfg_ratio_num;
  logic [RATIO_W-1:0] cfg_ratio_den;
  logic [TIME_W-1:0] cfg_anchor_tick;
  logic [FRAME_W-1:0] cfg_anchor_frame;
  logic [WORD_W-1:0] cfg_min_grant;
  logic [WORD_W-1:0] cfg_poll_words;
  logic [WORD_W-1:0] cfg_poll_interval;
  logic [WORD_W-1:0] cfg_wait_bin;
  logic [31:0] cfg_tod_threshold;
  logic [EPOCH_W-1:0] cfg_epoch;
  logic [FH_ALLOCS-1:0] cfg_fh_enable;
  logic [FH_ALLOCS*ALLOC_ID_W-1:0] cfg_fh_alloc_id;
  logic [FH_ALLOCS*ONU_W-1:0] cfg_fh_onu;
  logic [FH_ALLOCS*WORD_W-1:0] cfg_fh_phase;
  logic [FH_ALLOCS*WORD_W-1:0] cfg_fh_spacing;
  logic [FH_ALLOCS*SPLITS_W-1:0] cfg_fh_splits;
  logic [FH_ALLOCS*PROFILE_W-1:0] cfg_fh_profile;
  logic [FH_ALLOCS*WORD_W-1:0] cfg_fh_fixed_words;
  logic [FH_ALLOCS*REGRANT_W-1:0] cfg_fh_regrant_bound;
  logic [FH_ALLOCS*GENERATION_W-1:0] cfg_fh_generation;
  logic [FH_ALLOCS-1:0] cfg_fh_flush;
  logic [ONUS-1:0] cfg_onu_active;
  logic [ONUS*WORD_W-1:0] cfg_onu_eqd;
  logic [PROFILES*OVERHEAD_W-1:0] cfg_profile_overhead;
  logic [QUIET_WINDOWS-1:0] cfg_quiet_enable;
  logic [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_start;
  logic [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_length;
  logic [QUIET_WINDOWS*ALLOC_ID_W-1:0] cfg_quiet_alloc_id;
  logic [QUIET_WINDOWS*WAVELENGTH_W-1:0] cfg_quiet_wavelength;
  logic [ONUS*WAVELENGTH_W-1:0] cfg_onu_wavelength;
  logic [ONUS-1:0] cfg_onu_moving;
  logic [ONUS*WORD_W-1:0] cfg_onu_tune_need;
  logic [FH_ALLOCS*WAVELENGTH_W-1:0] cfg_fh_wavelength;

  assign init_done = init_done_regs & others_done;

  always #5 clk = ~clk;

  dsc_regs #(
      .ONUS(ONUS),
      .ALLOCS(ALLOCS),
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .LOOKAHEAD(LOOKAHEAD),
      .MAX_RECORDS(MAX_RECORDS),
      .REPORT_DEPTH(REPORT_DEPTH),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS(WAVELENGTHS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .init_done(init_done),
      .init_done_regs(init_done_regs),
      .running(running),
      .build_busy(build_busy),
      .current_frame(current_frame),
      .tod_offset(tod_offset),
      .build_cycles_last(build_cycles_last),
      .build_cycles_max(build_cycles_max),
      .event_pulse(event_pulse),
      .event_regs(event_regs),
      .switch_request(switch_request),
      .switch_frame(switch_frame),
      .switch_grant(switch_grant),
      .readout_request(readout_request),
      .readout_address(readout_address),
      .stats_readout_ack(stats_readout_ack),
      .stats_readout_data(stats_readout_data),
      .ledger_readout_ack(ledger_readout_ack),
      .ledger_readout_data(ledger_readout_data),
      .alloc_rd_enable(alloc_rd_enable),
      .alloc_rd_index(alloc_rd_index),
      .alloc_rd_data(alloc_rd_data),
      .ctrl_enable(ctrl_enable),
      .ctrl_clear_counters(ctrl_clear_counters),
      .cfg_frame_length(cfg_frame_length),
      .cfg_ratio_num(cfg_ratio_num),
      .cfg_ratio_den(cfg_ratio_den),
      .cfg_anchor_tick(cfg_anchor_tick),
      .cfg_anchor_frame(cfg_anchor_frame),
      .cfg_min_grant(cfg_min_grant),
      .cfg_poll_words(cfg_poll_words),
      .cfg_poll_interval(cfg_poll_interval),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_tod_threshold(cfg_tod_threshold),
      .cfg_epoch(cfg_epoch),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_profile(cfg_fh_profile),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_fh_flush(cfg_fh_flush),
      .cfg_onu_active(cfg_onu_active),
      .cfg_onu_eqd(cfg_onu_eqd),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_wavelength(cfg_onu_wavelength),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need),
      .cfg_fh_wavelength(cfg_fh_wavelength)
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // MODEL STATE
  logic [31:0] shadow_model[logic [15:0]];
  logic [31:0] active_model[logic [15:0]];
  logic [GENERATION_W-1:0] generation_model[FH_ALLOCS];
  logic [FH_ALLOCS-1:0] flush_expected;
  logic ctrl_enable_model;
  logic [31:0] tod_threshold_model;
  logic [12:0] irq_status_model;
  logic [12:0] irq_enable_model;
  logic [12:0] irq_read_snapshot;
  logic [31:0] commit_frame_model;
  logic pending_model;
  logic immediate_model;  // accepted while not running
  logic stopped_model;  // pending and seen not running
  logic refused_model;
  logic [7:0] reasons_model;
  logic [7:0] shadow_reasons_model;  // kept up to date by the APB server
  logic [15:0] epoch_model;
  logic [ONUS-1:0] moving_model;
  logic [WORD_W-1:0] tune_need_model[ONUS];
  int moving_cycles = 0;  // cycles with a move shown, for the timing test
  logic [31:0] latest_build_model;
  logic latest_build_valid_model;
  int refused_events_expected;
  int refused_events_seen;
  int switches_seen = 0;
  int readout_salt;
  bit monitor_live = 1'b0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic reset_model();
    shadow_model.delete();
    active_model.delete();
    for (int i = 0; i < FH_ALLOCS; i++) generation_model[i] = '0;
    flush_expected = '0;
    ctrl_enable_model = 1'b0;
    tod_threshold_model = '0;
    irq_status_model = '0;
    irq_enable_model = '0;
    irq_read_snapshot = '0;
    commit_frame_model = '0;
    pending_model = 1'b0;
    immediate_model = 1'b0;
    stopped_model = 1'b0;
    refused_model = 1'b0;
    reasons_model = '0;
    // NUM, DEN, FL, MIN_GRANT and WAIT_BIN are 0 after reset
    shadow_reasons_model = (8'd1 << R_RATIO) | (8'd1 << R_FRAME) | (8'd1 << R_SCALAR);
    epoch_model = '0;
    moving_model = '0;
    for (int o = 0; o < ONUS; o++) tune_need_model[o] = '0;
    latest_build_model = '0;
    latest_build_valid_model = 1'b0;
    refused_events_expected = 0;
    refused_events_seen = 0;
  endtask

  function automatic logic [31:0] shadow_word(input logic [15:0] address);
    return shadow_model.exists(address) ? shadow_model[address] : 32'd0;
  endfunction

  function automatic logic [31:0] active_word(input logic [15:0] address);
    return active_model.exists(address) ? active_model[address] : 32'd0;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] mask = strobe_mask(strobe);
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic bit frame_at_or_after(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] distance = a - b;
    return distance < 32'h8000_0000;
  endfunction

  function automatic logic [15:0] fh_address(input int i, input int word);
    return A_FRONTHAUL + 16'(16 * i + 4 * word);
  endfunction

  function automatic logic [15:0] onu_address(input int o);
    return A_ONU + 16'(4 * o);
  endfunction

  function automatic logic [15:0] tune_address(input int o);
    return A_TUNE + 16'(4 * o);
  endfunction

  function automatic logic [15:0] quiet_address(input int q, input int word);
    return A_QUIET + 16'(8 * q + 4 * word);
  endfunction

  function automatic logic [15:0] alloc_address(input int a, input int word);
    return A_ALLOC + 16'(16 * a + 4 * word);
  endfunction

  // ADDRESS MAP MODEL
  function automatic kind_e address_kind(input logic [15:0] byte_address);
    logic [15:0] a = {byte_address[15:2], 2'b00};
    int offset;
    case (a)
      A_ID, A_PARAM0, A_PARAM1, A_PARAM2, A_PARAM3: return K_CONST;
      A_LOAD_FRAME: return K_STATS;
      A_STATUS, A_CURRENT_FRAME, A_TOD_OFFSET, A_BUILD_CYCLES: return K_INPUT;
      A_CTRL: return K_CTRL;
      A_COMMIT: return K_COMMIT;
      A_COMMIT_STATUS: return K_COMMIT_STATUS;
      A_TOD_THRESHOLD: return K_TOD_THRESHOLD;
      A_IRQ_STATUS: return K_IRQ_STATUS;
      A_IRQ_ENABLE: return K_IRQ_ENABLE;
      default: ;
    endcase
    if (a >= A_FRAME_LENGTH && a <= A_WAIT_BIN) return K_SHADOW;
    if (a >= A_ERRORS && a < A_ERRORS + 4 * EVENT_COUNT) return K_STATS;
    if (a >= A_FRONTHAUL && a < A_FRONTHAUL + 16 * FH_ALLOCS) return K_SHADOW;
    if (a >= A_ONU && a < A_ONU + 4 * ONUS) return K_SHADOW;
    if (a >= A_PROFILE && a < A_PROFILE + 4 * PROFILES) return K_SHADOW;
    if (a >= A_QUIET && a < A_QUIET + 8 * QUIET_WINDOWS) return K_SHADOW;
    if (a >= A_LEDGER && a < A_LEDGER + 16 * FH_ALLOCS) return K_LEDGER;
    if (a >= A_HISTOGRAM && a < A_HISTOGRAM + 4 * HIST_BINS) return K_STATS;
    if (a >= A_TUNE && a < A_TUNE + 4 * ONUS) return K_SHADOW;
    if (a >= A_LOAD && a < A_LOAD + 16 * WAVELENGTHS) return K_STATS;
    if (a >= A_ALLOC && 32'(a) < 32'(A_ALLOC) + 16 * ALLOCS) begin
      offset = (a - A_ALLOC) % 16;
      return (offset == 12) ? K_UNMAPPED : K_ALLOC;
    end
    if (a >= A_STATISTICS && 32'(a) < 32'(A_STATISTICS) + 32 * ALLOCS) begin
      offset = (a - A_STATISTICS) % 32;
      return (offset >= 24) ? K_UNMAPPED : K_STATS;
    end
    return K_UNMAPPED;
  endfunction

  // Listed fields of each shadowed word
  function automatic logic [31:0] field_mask(input logic [15:0] a);
    if (a >= A_FRAME_LENGTH && a <= A_WAIT_BIN) begin
      case (a)
        A_FRAME_LENGTH, A_MIN_GRANT, A_WAIT_BIN: return 32'h0000_FFFF;
        A_RATIO_NUM, A_RATIO_DEN: return 32'h00FF_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
    end
    if (a >= A_FRONTHAUL && a < A_FRONTHAUL + 16 * FH_ALLOCS) begin
      case (a[3:2])
        2'd0: return 32'h80FF_3FFF;
        2'd1: return 32'hFFFF_FFFF;
        2'd2: return 32'hFFFF_031F;
        default: return 32'h00FF_FFFF;
      endcase
    end
    if (a >= A_ONU && a < A_ONU + 4 * ONUS) return 32'h8003_FFFF;
    if (a >= A_TUNE && a < A_TUNE + 4 * ONUS) return 32'h0000_FFFF;
    if (a >= A_PROFILE && a < A_PROFILE + 4 * PROFILES) return 32'h00FF_FFFF;
    if (a >= A_QUIET && a < A_QUIET + 8 * QUIET_WINDOWS)
      return a[2] ? 32'h8003_3FFF : 32'hFFFF_FFFF;
    if (a >= A_ALLOC && 32'(a) < 32'(A_ALLOC) + 16 * ALLOCS) begin
      case (a[3:2])
        2'd0: return 32'h8FFF_3FFF;
        2'd1: return 32'hFFFF_FFFF;
        default: return 32'h0000_00FF;
      endcase
    end
    return 32'd0;
  endfunction

  function automatic logic [31:0] readout_value(input logic [15:0] a);
    return {a, a ^ readout_salt[15:0]} ^ 32'h1357_0000;
  endfunction

  function automatic logic [31:0] expected_read(input logic [15:0] a);
    case (address_kind(
        a
    ))
      K_CONST: begin
        case (a)
          A_ID: return 32'h4453_4331;
          A_PARAM0: return {16'(ALLOCS), 16'(ONUS)};
          A_PARAM1: return {8'(OUTCOME_FRAMES), 8'(LOOKAHEAD), 8'(MAX_SPLITS), 8'(FH_ALLOCS)};
          A_PARAM3: return 32'(WAVELENGTHS);
          default: return {16'(REPORT_DEPTH), 16'(MAX_RECORDS)};
        endcase
      end
      K_INPUT: begin
        case (a)
          A_STATUS: return {29'd0, build_busy, running, init_done};
          A_CURRENT_FRAME: return current_frame;
          A_TOD_OFFSET: return tod_offset;
          default: return {build_cycles_max, build_cycles_last};
        endcase
      end
      K_CTRL: return {31'd0, ctrl_enable_model};
      K_COMMIT: return commit_frame_model;
      K_COMMIT_STATUS: return {epoch_model, reasons_model, 6'd0, refused_model, pending_model};
      K_TOD_THRESHOLD: return tod_threshold_model;
      K_IRQ_STATUS: return {19'd0, irq_read_snapshot};
      K_IRQ_ENABLE: return {19'd0, irq_enable_model};
      K_SHADOW, K_ALLOC: return shadow_word(a);
      K_STATS, K_LEDGER: return readout_value(a);
      default: return 32'd0;
    endcase
  endfunction

  // COMMIT CHECK MODEL
  function automatic int overhead_of(input int profile);
    logic [31:0] w = shadow_word(A_PROFILE + 16'(4 * profile));
    return int'(w[7:0]) + int'(w[15:8]) + int'(w[23:16]);
  endfunction

  // Every refusal reason but PASSED, from the shadow copy
  function automatic logic [7:0] shadow_reasons();
    logic [7:0] r = '0;
    logic [31:0] word;
    int fl;
    int tune_limit;
    int enabled_quiet[$];
    word = shadow_word(A_FRAME_LENGTH);
    fl = word[15:0];
    r[R_RATIO] = (shadow_word(A_RATIO_NUM) == 0) || (shadow_word(A_RATIO_DEN) == 0);
    r[R_FRAME] = fl == 0;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      logic [31:0] w0 = shadow_word(fh_address(i, 0));
      logic [31:0] w1 = shadow_word(fh_address(i, 1));
      logic [31:0] w2 = shadow_word(fh_address(i, 2));
      longint splits = w2[4:0];
      longint phase = w1[15:0];
      longint spacing = w1[31:16];
      longint overhead = overhead_of(int'(w2[9:8]));
      if (w0[31]) begin
        if (splits == 0 || splits > MAX_SPLITS) r[R_FRONTHAUL] = 1'b1;
        if (int'(w0[23:16]) >= ONUS) r[R_FRONTHAUL] = 1'b1;
        if (phase < overhead) r[R_FRONTHAUL] = 1'b1;
        if (splits > 0 && phase + (splits - 1) * spacing >= fl) r[R_FRONTHAUL] = 1'b1;
        if (splits > 1 && spacing <= overhead) r[R_FRONTHAUL] = 1'b1;
        for (int j = 0; j < i; j++) begin
          logic [31:0] v0 = shadow_word(fh_address(j, 0));
          if (v0[31] && v0[13:0] == w0[13:0]) r[R_FRONTHAUL] = 1'b1;
        end
      end
    end
    word = active_word(A_FRAME_LENGTH);
    tune_limit = (int'(word[15:0]) < fl) ? int'(word[15:0]) : fl;
    for (int o = 0; o < ONUS; o++) begin
      logic [31:0] w = shadow_word(onu_address(o));
      logic [31:0] v = active_word(onu_address(o));
      logic [31:0] t = shadow_word(tune_address(o));
      int rise = int'(w[15:0]) - int'(v[15:0]);
      if (w[31] && int'(w[15:0]) > fl) r[R_ONU] = 1'b1;
      if (int'(w[17:16]) >= WAVELENGTHS) r[R_ONU] = 1'b1;
      if (running && w[17:16] != v[17:16] && int'(t[15:0]) + (rise > 0 ? rise : 0) > tune_limit)
        r[R_TUNING] = 1'b1;
    end
    for (int q = 0; q < QUIET_WINDOWS; q++) begin
      word = shadow_word(quiet_address(q, 1));
      if (word[31]) begin
        if (int'(word[17:16]) >= WAVELENGTHS) r[R_QUIET] = 1'b1;
        enabled_quiet.push_back(q);
      end
    end
    // Order and overlap count only among the windows of one wavelength
    foreach (enabled_quiet[n]) begin
      logic [31:0] w = shadow_word(quiet_address(enabled_quiet[n], 0));
      logic [31:0] x = shadow_word(quiet_address(enabled_quiet[n], 1));
      int start = w[15:0];
      int length = w[31:16];
      int previous = -1;
      if (length == 0 || start + length > fl) r[R_QUIET] = 1'b1;
      for (int m = 0; m < n; m++) begin
        logic [31:0] y = shadow_word(quiet_address(enabled_quiet[m], 1));
        if (y[17:16] == x[17:16]) previous = enabled_quiet[m];
      end
      if (previous >= 0) begin
        logic [31:0] p = shadow_word(quiet_address(previous, 0));
        if (start <= int'(p[15:0])) r[R_QUIET] = 1'b1;
      end
      foreach (enabled_quiet[m]) begin
        logic [31:0] v = shadow_word(quiet_address(enabled_quiet[m], 0));
        logic [31:0] y = shadow_word(quiet_address(enabled_quiet[m], 1));
        if (m != n && y[17:16] == x[17:16] && int'(v[15:0]) < start + length &&
            start < int'(v[15:0]) + int'(v[31:16]))
          r[R_QUIET] = 1'b1;
      end
    end
    word = shadow_word(A_MIN_GRANT);
    r[R_SCALAR] = word[15:0] == 0;
    word = shadow_word(A_WAIT_BIN);
    if (word[15:0] == 0) r[R_SCALAR] = 1'b1;
    return r;
  endfunction

  function automatic logic [7:0] expected_reasons(input logic [31:0] c);
    logic [7:0] r = shadow_reasons_model;
    r[R_PASSED] = running && latest_build_valid_model &&
        !(frame_at_or_after(c, latest_build_model) && c != latest_build_model);
    return r;
  endfunction

  // SWITCH MODEL
  // A switch that serves a build moves every ONU whose wavelength it changes
  task automatic model_moves(input bit serves_build);
    for (int o = 0; o < ONUS; o++) begin
      logic [31:0] old_word = active_word(onu_address(o));
      logic [31:0] new_word = shadow_word(onu_address(o));
      logic [31:0] tune = shadow_word(tune_address(o));
      int need = int'(tune[15:0]) + int'(new_word[15:0]) - int'(old_word[15:0]);
      moving_model[o] = serves_build && old_word[17:16] != new_word[17:16];
      tune_need_model[o] = (moving_model[o] && need > 0) ? WORD_W'(need) : '0;
    end
  endtask

  task automatic model_switch();
    logic [FH_ALLOCS-1:0] bump = '0;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      logic [31:0] old0 = active_word(fh_address(i, 0));
      logic [31:0] new0 = shadow_word(fh_address(i, 0));
      logic [31:0] old_onu;
      logic [31:0] new_onu;
      int onu = new0[23:16];
      bump[i] = (old0[31] != new0[31]) || (old0[13:0] != new0[13:0]) ||
          (old0[23:16] != new0[23:16]);
      if (onu < ONUS) begin
        old_onu = active_word(onu_address(onu));
        new_onu = shadow_word(onu_address(onu));
        if (old_onu[31] != new_onu[31]) bump[i] = 1'b1;
      end
      if (bump[i]) generation_model[i] = generation_model[i] + 1'b1;
    end
    flush_expected = bump;
    active_model = shadow_model;
    // TUNING compares against the active copy, which has just changed
    shadow_reasons_model = shadow_reasons();
    epoch_model = epoch_model + 1'b1;
    pending_model = 1'b0;
    immediate_model = 1'b0;
    stopped_model = 1'b0;
  endtask

  function automatic void check_config();
    logic [31:0] w0, w1, w2, w3;
    w0 = active_word(A_FRAME_LENGTH);
    if (cfg_frame_length !== w0[15:0]) fail("cfg_frame_length");
    w0 = active_word(A_RATIO_NUM);
    w1 = active_word(A_RATIO_DEN);
    if (cfg_ratio_num !== w0[23:0] || cfg_ratio_den !== w1[23:0]) fail("cfg_ratio");
    if (cfg_anchor_tick !== {active_word(A_ANCHOR_HI), active_word(A_ANCHOR_LO)})
      fail("cfg_anchor_tick");
    if (cfg_anchor_frame !== active_word(A_ANCHOR_FRAME)) fail("cfg_anchor_frame");
    w0 = active_word(A_MIN_GRANT);
    w1 = active_word(A_WAIT_BIN);
    if (cfg_min_grant !== w0[15:0] || cfg_wait_bin !== w1[15:0])
      fail("cfg_min_grant, cfg_wait_bin");
    if ({cfg_poll_interval, cfg_poll_words} !== active_word(A_POLL)) fail("cfg_poll");
    if (cfg_epoch !== epoch_model)
      fail($sformatf("cfg_epoch %0d, model %0d", cfg_epoch, epoch_model));
    if (cfg_tod_threshold !== tod_threshold_model) fail("cfg_tod_threshold");
    if (ctrl_enable !== ctrl_enable_model) fail("ctrl_enable");
    for (int i = 0; i < FH_ALLOCS; i++) begin
      w0 = active_word(fh_address(i, 0));
      w1 = active_word(fh_address(i, 1));
      w2 = active_word(fh_address(i, 2));
      w3 = active_word(fh_address(i, 3));
      if (cfg_fh_enable[i] !== w0[31] || cfg_fh_alloc_id[i*ALLOC_ID_W+:ALLOC_ID_W] !== w0[13:0] ||
          cfg_fh_onu[i*ONU_W+:ONU_W] !== w0[23:16] || cfg_fh_phase[i*WORD_W+:WORD_W] !== w1[15:0] ||
          cfg_fh_spacing[i*WORD_W+:WORD_W] !== w1[31:16] ||
          cfg_fh_splits[i*SPLITS_W+:SPLITS_W] !== w2[4:0] ||
          cfg_fh_profile[i*PROFILE_W+:PROFILE_W] !== w2[9:8] ||
          cfg_fh_fixed_words[i*WORD_W+:WORD_W] !== w2[31:16] ||
          cfg_fh_regrant_bound[i*REGRANT_W+:REGRANT_W] !== w3[23:0])
        fail($sformatf("cfg fronthaul entry %0d", i));
      if (cfg_fh_generation[i*GENERATION_W+:GENERATION_W] !== generation_model[i])
        fail($sformatf(
             "cfg_fh_generation %0d: %0d, model %0d",
             i,
             cfg_fh_generation[i*GENERATION_W+:GENERATION_W],
             generation_model[i]
             ));
    end
    for (int o = 0; o < ONUS; o++) begin
      w0 = active_word(onu_address(o));
      if (cfg_onu_active[o] !== w0[31] || cfg_onu_eqd[o*WORD_W+:WORD_W] !== w0[15:0] ||
          cfg_onu_wavelength[o*WAVELENGTH_W+:WAVELENGTH_W] !== w0[17:16])
        fail($sformatf("cfg ONU %0d", o));
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int onu;
      w0  = active_word(fh_address(i, 0));
      onu = w0[23:16];
      w1  = (onu < ONUS) ? active_word(onu_address(onu)) : 32'd0;
      if (cfg_fh_wavelength[i*WAVELENGTH_W+:WAVELENGTH_W] !== w1[17:16])
        fail($sformatf(
             "cfg_fh_wavelength %0d: %0d, expected %0d",
             i,
             cfg_fh_wavelength[i*WAVELENGTH_W+:WAVELENGTH_W],
             w1[17:16]
             ));
    end
    for (int p = 0; p < PROFILES; p++) begin
      w0 = active_word(A_PROFILE + 16'(4 * p));
      if (cfg_profile_overhead[p*OVERHEAD_W+:OVERHEAD_W] !==
          OVERHEAD_W'(int'(w0[7:0]) + int'(w0[15:8]) + int'(w0[23:16])))
        fail($sformatf("cfg_profile_overhead %0d", p));
    end
    for (int q = 0; q < QUIET_WINDOWS; q++) begin
      w0 = active_word(A_QUIET + 16'(8 * q));
      w1 = active_word(A_QUIET + 16'(8 * q + 4));
      if (cfg_quiet_enable[q] !== w1[31] ||
          cfg_quiet_alloc_id[q*ALLOC_ID_W+:ALLOC_ID_W] !== w1[13:0] ||
          cfg_quiet_start[q*WORD_W+:WORD_W] !== w0[15:0] ||
          cfg_quiet_length[q*WORD_W+:WORD_W] !== w0[31:16] ||
          cfg_quiet_wavelength[q*WAVELENGTH_W+:WAVELENGTH_W] !== w1[17:16])
        fail($sformatf("cfg quiet window %0d", q));
    end
  endfunction

  function automatic logic [ALLOC_ENTRY_W-1:0] expected_alloc_entry(input int a);
    logic [31:0] w0 = active_word(alloc_address(a, 0));
    logic [31:0] w1 = active_word(alloc_address(a, 1));
    logic [31:0] w2 = active_word(alloc_address(a, 2));
    return {5'd0, w2[7:0], w1[31:16], w1[15:0], w0[31], w0[27:26], w0[25:24], w0[23:16], w0[13:0]};
  endfunction

  // IRQ MAPPING
  function automatic logic [12:0] irq_bits_of_events(input logic [EVENT_COUNT-1:0] e);
    logic [12:0] bits = '0;
    bits[0] = e[EV_ADV_MALFORMED] | e[EV_ADV_UNKNOWN] | e[EV_ADV_ONU_MISMATCH] |
        e[EV_ADV_ONU_INACTIVE] | e[EV_ADV_OUT_OF_WINDOW] | e[EV_ADV_BANK_FULL];
    bits[1] = e[EV_ADV_LATE];
    bits[2] = e[EV_STS_MALFORMED] | e[EV_STS_UNKNOWN] | e[EV_STS_STALE] | e[EV_OUT_DUPLICATE] |
        e[EV_OUT_STALE] | e[EV_OUT_UNKNOWN] | e[EV_OUT_TIMEOUT];
    bits[3] = e[EV_COLLISION];
    bits[4] = e[EV_DEADLINE_MISS];
    bits[5] = e[EV_RECORD_CAP];
    bits[6] = e[EV_COMMIT_REFUSED];
    bits[7] = e[EV_RESYNC];
    bits[8] = e[EV_TOD_ALARM];
    bits[10] = e[EV_STROBE_EARLY];
    bits[11] = e[EV_IDLE_DROP];
    bits[12] = e[EV_BLACKOUT_DROP];
    return bits;
  endfunction

  // MONITOR
  // Runs on every rising edge with the values of the cycle that ends there.
  logic [EPOCH_W-1:0] last_epoch = '0;
  logic clear_expected = 1'b0;
  int cycles_in_reset = 0;
  int switch_latency_max = 0;
  int request_cycles = 0;
  int commit_wait_cycles = 0;
  int held_grants = 0;
  bit config_check_requested = 1'b0;

  // The monitor compares the active copy at its next edge
  task automatic check_config_now();
    config_check_requested = 1'b1;
    @(negedge clk);
  endtask

  always @(posedge clk) begin
    logic completion;
    logic [12:0] clear_now;
    logic [12:0] set_now;
    logic [31:0] mask;
    if (!rst_n) begin
      cycles_in_reset++;
      if (cycles_in_reset > 1 && pready !== 1'b0) fail("PREADY high in reset");
      last_epoch <= '0;
      clear_expected <= 1'b0;
      request_cycles = 0;
    end else begin
      cycles_in_reset = 0;
      completion = psel && penable && pready;
      mask = strobe_mask(pstrb);

      if (monitor_live && pending_model && !running) stopped_model = 1'b1;

      // Switches, seen by their epoch step
      if (monitor_live && cfg_epoch !== last_epoch) begin
        switches_seen++;
        if (!pending_model) begin
          fail("switch with no commit pending");
        end else if (!immediate_model && !stopped_model && !(switch_grant && frame_at_or_after(
                switch_frame, commit_frame_model
            ))) begin
          fail($sformatf("switch at frame %0d, C %0d", switch_frame, commit_frame_model));
        end
        model_moves(switch_grant && !immediate_model && !stopped_model);
        model_switch();
        if (cfg_fh_flush !== flush_expected)
          fail($sformatf("cfg_fh_flush %h, expected %h", cfg_fh_flush, flush_expected));
        config_check_requested = 1'b1;
        irq_status_model[9] = 1'b1;  // set by the switch edge, before this edge's clears
      end else if (monitor_live) begin
        if (cfg_fh_flush !== '0) fail("cfg_fh_flush outside a switch");
        if (switch_grant && pending_model && (immediate_model || frame_at_or_after(
                switch_frame, commit_frame_model
            )))
          fail(
              $sformatf(
              "grant of frame %0d without the due switch to C %0d", switch_frame, commit_frame_model
              ));
      end
      // A grant with no switch ends the moves of the build before
      if (monitor_live && switch_grant && cfg_epoch === last_epoch) model_moves(1'b0);
      if (monitor_live) begin
        if (cfg_onu_moving !== moving_model)
          fail($sformatf("cfg_onu_moving %h, expected %h", cfg_onu_moving, moving_model));
        for (int o = 0; o < ONUS; o++) begin
          if (cfg_onu_tune_need[o*WORD_W+:WORD_W] !== tune_need_model[o])
            fail($sformatf(
                 "cfg_onu_tune_need %0d: %0d, expected %0d",
                 o,
                 cfg_onu_tune_need[o*WORD_W+:WORD_W],
                 tune_need_model[o]
                 ));
        end
        if (cfg_onu_moving != '0) moving_cycles++;
      end
      last_epoch <= cfg_epoch;
      if (config_check_requested) begin
        check_config();
        config_check_requested = 1'b0;
      end

      // Switch handshake
      if (switch_request) request_cycles++;
      if (switch_grant) begin
        if (!switch_request) fail("switch_grant without request");
        if (request_cycles > switch_latency_max) switch_latency_max = request_cycles;
        request_cycles = 0;
        latest_build_model = switch_frame;
        latest_build_valid_model = 1'b1;
      end else if (!running) begin
        latest_build_valid_model = 1'b0;
      end
      if (psel && penable && !pready && pwrite && paddr[15:2] == A_COMMIT[15:2]) begin
        commit_wait_cycles++;
        if (switch_request) held_grants++;
        if (switch_grant) fail("switch_grant inside COMMIT wait states");
      end

      // Own events
      if (event_regs[EV_COMMIT_REFUSED]) refused_events_seen++;
      if ((event_regs & ~(EVENT_COUNT'(1) << EV_COMMIT_REFUSED)) !== '0)
        fail("event_regs drives other bits");

      // Interrupt status
      if (monitor_live) begin
        if (irq !== |(irq_status_model & irq_enable_model))
          fail($sformatf("irq %b, status %h enable %h", irq, irq_status_model, irq_enable_model));
        // A register read samples in its first access cycle, its only wait state
        if (psel && penable && !pready && !pwrite) irq_read_snapshot = irq_status_model;
        clear_now = '0;
        if (completion && pwrite && !pslverr && paddr[15:2] == A_IRQ_STATUS[15:2])
          clear_now = pwdata[12:0] & mask[12:0];
        if (completion && pwrite && !pslverr && paddr[15:2] == A_IRQ_ENABLE[15:2])
          irq_enable_model = (irq_enable_model & ~mask[12:0]) | (pwdata[12:0] & mask[12:0]);
        set_now = irq_bits_of_events(event_pulse);
        if (event_regs[EV_COMMIT_REFUSED]) set_now[6] = 1'b1;
        irq_status_model = (irq_status_model & ~clear_now) | set_now;
      end

      // Counter clear pulse
      if (ctrl_clear_counters !== clear_expected)
        fail($sformatf("ctrl_clear_counters %b, expected %b", ctrl_clear_counters, clear_expected));
      clear_expected <= completion && pwrite && !pslverr && paddr[15:2] == A_CTRL[15:2] &&
          pwdata[1] && pstrb[0];
    end
  end

  // READOUT RESPONDER
  int readout_countdown = -1;
  logic [15:0] readout_pending = '0;
  int readout_latency_min = 0;
  int readout_latency_max = 20;
  int readouts = 0;

  always @(negedge clk) begin
    stats_readout_ack   = 1'b0;
    ledger_readout_ack  = 1'b0;
    stats_readout_data  = $urandom;
    ledger_readout_data = $urandom;
    if (!rst_n) begin
      readout_countdown = -1;
    end else begin
      if (readout_request) begin
        if (readout_countdown >= 0) fail("readout request while one is open");
        readout_pending   = readout_address;
        readout_countdown = $urandom_range(readout_latency_min, readout_latency_max);
        readouts++;
      end else if (readout_countdown >= 0 && readout_address !== readout_pending) begin
        fail("readout address not held");
      end
      if (readout_countdown == 0) begin
        if (address_kind(readout_pending) == K_LEDGER) begin
          ledger_readout_ack  = 1'b1;
          ledger_readout_data = readout_value(readout_pending);
        end else begin
          stats_readout_ack  = 1'b1;
          stats_readout_data = readout_value(readout_pending);
        end
        readout_countdown = -1;
      end else if (readout_countdown > 0) begin
        readout_countdown--;
      end
    end
  end

  // APB MASTER
  // Tasks start at a falling edge and return at one, so transfers can run back to back.
  int access_count = 0;
  int wait_max_alloc = 0;
  int wait_max_commit = 0;
  int wait_max_readout = 0;

  // Setup phase, then the first access-phase cycle
  task automatic apb_begin(input bit write, input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'd0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
  endtask

  // Returns at the falling edge of the cycle with PREADY high
  task automatic apb_wait(output int waits);
    waits = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      waits++;
      if (waits > INIT_BOUND + 400) $fatal(1, "APB access to %h never completed", paddr);
    end
  endtask

  task automatic apb_end(output logic [31:0] read_data, output logic error);
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwdata = $urandom;
    paddr = 16'($urandom);
    @(negedge clk);
    access_count++;
  endtask

  task automatic apb_finish(output logic [31:0] read_data, output logic error, output int waits);
    apb_wait(waits);
    apb_end(read_data, error);
  endtask

  task automatic serve_checked(input bit write, input logic [15:0] address, input logic [31:0] data,
                               input logic [3:0] strobe);
    logic [15:0] word_address = {address[15:2], 2'b00};
    kind_e kind = address_kind(address);
    logic [31:0] read_data;
    logic error;
    int waits;
    bit expect_error;
    bit register_access;
    int expected_waits;
    logic [31:0] expected;
    logic [7:0] reasons;
    logic [31:0] commit_value;
    // The expectation is formed after the setup edge, where the unit decides the access
    apb_begin(write, address, data, strobe);
    expect_error = (kind == K_UNMAPPED) ||
        (write && (kind inside {K_CONST, K_INPUT, K_COMMIT_STATUS, K_STATS, K_LEDGER})) ||
        (write && (kind inside {K_SHADOW, K_ALLOC, K_COMMIT}) && pending_model);
    // Registers and flop tables: writes and refused writes take no wait state,
    // reads and unmapped reads exactly one
    register_access = kind inside {K_CONST, K_INPUT, K_CTRL, K_COMMIT_STATUS, K_TOD_THRESHOLD,
                                   K_IRQ_STATUS, K_IRQ_ENABLE, K_SHADOW, K_UNMAPPED} ||
        (kind == K_COMMIT && !write);
    expected_waits = -1;
    if (write && (expect_error || register_access)) expected_waits = 0;
    if (!write && register_access) expected_waits = 1;
    commit_value = merge(commit_frame_model, data, strobe);
    reasons = expected_reasons(commit_value);
    // Inputs are held through a read. The model follows the unit one edge late,
    // so its state is read once it has taken the edge that sampled the read.
    expected = expected_read(word_address);
    apb_wait(waits);
    if (kind != K_INPUT) expected = expected_read(word_address);
    apb_end(read_data, error);

    if (error !== expect_error)
      fail($sformatf(
           "%s %h: PSLVERR %b, expected %b", write ? "write" : "read", address, error, expect_error
           ));
    if (!write && !error) begin
      if (kind == K_IRQ_STATUS) expected = {19'd0, irq_read_snapshot};
      if (read_data !== expected)
        fail($sformatf("read %h: %h, expected %h", address, read_data, expected));
    end
    if (expected_waits >= 0 && waits != expected_waits)
      fail($sformatf(
           "%s %h took %0d wait states, expected %0d",
           write ? "write" : "read",
           address,
           waits,
           expected_waits
           ));
    if (waits > WAIT_LIMIT) fail($sformatf("access to %h took %0d wait states", address, waits));
    if (error) return;

    case (kind)
      K_ALLOC: if (waits > wait_max_alloc) wait_max_alloc = waits;
      K_STATS, K_LEDGER: if (waits > wait_max_readout) wait_max_readout = waits;
      K_COMMIT: if (write && waits > wait_max_commit) wait_max_commit = waits;
      default: ;
    endcase

    if (write) begin
      case (kind)
        K_CTRL: ctrl_enable_model = data[0] & strobe[0] | ctrl_enable_model & !strobe[0];
        K_TOD_THRESHOLD: tod_threshold_model = merge(tod_threshold_model, data, strobe);
        K_SHADOW, K_ALLOC: begin
          shadow_model[word_address] = merge(shadow_word(word_address), data, strobe) &
              field_mask(word_address);
          shadow_reasons_model = shadow_reasons();
        end
        K_COMMIT: begin
          if (waits == 0) fail("COMMIT completed without wait states for its check");
          commit_frame_model = commit_value;
          refused_model = reasons != 0;
          reasons_model = reasons;
          if (reasons != 0) begin
            refused_events_expected++;
          end else begin
            pending_model   = 1'b1;
            immediate_model = !running;
          end
          if (refused_events_seen != refused_events_expected)
            fail($sformatf(
                 "%0d COMMIT_REFUSED events, expected %0d",
                 refused_events_seen,
                 refused_events_expected
                 ));
        end
        default: ;
      endcase
    end
  endtask

  // APB SERVER
  // Every access runs in this one process, with its expectation and model update.
  // The tasks that tests call only queue a request, so a simulator that inlines
  // tasks at each call compiles the checks once.
  typedef struct {
    bit write;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    bit checked;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int apb_requests_made = 0;
  int apb_requests_done = 0;
  logic [31:0] apb_read_data;
  logic apb_error;
  int apb_waits;

  initial begin : apb_server
    apb_request_t request;
    forever begin
      wait (apb_requests_made > apb_requests_done);
      request = apb_requests.pop_front();
      if (request.checked) begin
        serve_checked(request.write, request.address, request.data, request.strobe);
      end else begin
        apb_begin(request.write, request.address, request.data, request.strobe);
        apb_finish(apb_read_data, apb_error, apb_waits);
      end
      apb_requests_done++;
    end
  end

  task automatic apb_request(input bit write, input logic [15:0] address, input logic [31:0] data,
                             input logic [3:0] strobe, input bit checked);
    apb_request_t request;
    int ticket;
    request.write = write;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    request.checked = checked;
    apb_requests.push_back(request);
    ticket = ++apb_requests_made;
    wait (apb_requests_done >= ticket);
  endtask

  // A checked access: PSLVERR, read data, wait states and the model
  task automatic apb_check(input bit write, input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    apb_request(write, address, data, strobe, 1'b1);
  endtask

  // A raw access, checked by its caller
  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error, output int waits);
    apb_request(write, address, data, strobe, 1'b0);
    read_data = apb_read_data;
    error = apb_error;
    waits = apb_waits;
  endtask

  task automatic write_word(input logic [15:0] address, input logic [31:0] data);
    apb_check(1'b1, address, data, 4'hF);
  endtask

  task automatic read_word(input logic [15:0] address);
    apb_check(1'b0, address, 32'd0, 4'h0);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // TIME BASE AND PORT DRIVERS
  task automatic set_running(input bit value);
    running = value;
    @(negedge clk);
  endtask

  // A build start: the monitor judges whether the grant had to switch
  task automatic build(input logic [31:0] frame);
    int latency = 0;
    switch_frame   = frame;
    switch_request = 1'b1;
    do begin
      @(negedge clk);
      latency++;
      if (latency > SWITCH_BOUND + WAIT_LIMIT + 40)
        $fatal(1, "no switch_grant for frame %0d", frame);
    end while (switch_grant !== 1'b1);
    // Held through the grant cycle and dropped at its end, as a registered source does
    @(posedge clk);
    #1;
    switch_request = 1'b0;
    @(negedge clk);
  endtask

  task automatic pulse_events(input logic [EVENT_COUNT-1:0] events);
    event_pulse = events;
    @(negedge clk);
    event_pulse = '0;
  endtask

  task automatic wait_commit_done();
    int polls = 0;
    while (pending_model) begin
      read_word(A_COMMIT_STATUS);
      if (++polls > 400) $fatal(1, "commit never switched");
    end
    check_config_now();
  endtask

  // Reads every active entry through the DBA port, one per cycle
  task automatic check_active_alloc_table();
    for (int n = 0; n <= ALLOCS; n++) begin
      alloc_rd_enable = n < ALLOCS;
      alloc_rd_index  = INDEX_W'(n);
      @(negedge clk);
      if (n >= 1 && alloc_rd_data !== expected_alloc_entry(n - 1))
        fail($sformatf(
             "active Alloc-ID entry %0d: %h, expected %h",
             n - 1,
             alloc_rd_data,
             expected_alloc_entry(
                 n - 1
             )
             ));
    end
    alloc_rd_enable = 1'b0;
  endtask

  int init_cycles_max = 0;

  task automatic reset_dut(input int length, input bit access_after);
    logic [31:0] read_data;
    logic error;
    int waits;
    int others_delay = $urandom_range(0, 300);
    rst_n = 1'b0;
    others_done = 1'b0;
    switch_request = 1'b0;
    event_pulse = '0;
    alloc_rd_enable = 1'b0;
    repeat (length) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    fork
      begin
        repeat (others_delay) @(negedge clk);
        others_done = 1'b1;
      end
      begin
        int cycles = 0;
        while (init_done_regs !== 1'b1) begin
          @(negedge clk);
          if (++cycles > INIT_BOUND) $fatal(1, "initialization walk longer than %0d", INIT_BOUND);
        end
        if (cycles > init_cycles_max) init_cycles_max = cycles;
      end
      if (access_after) begin
        // Setup phase in the first cycle after reset
        apb_access(1'b0, A_ID, 32'd0, 4'd0, read_data, error, waits);
        if (read_data !== 32'h4453_4331 || error)
          fail($sformatf("first access after reset read %h", read_data));
        if (init_done !== 1'b1) fail("first access ended before init_done");
      end
    join
    @(negedge clk);
  endtask

  // CONFIGURATION BUILDERS
  int frame_length;

  task automatic write_valid_config(input int enabled_percent = 70);
    int used_ids[int];
    int overheads[PROFILES];
    int positions[4] = '{0, 0, 0, 0};
    int tune_limit;
    logic [31:0] word;
    frame_length = $urandom_range(2000, 65535);
    write_word(A_FRAME_LENGTH, {16'($urandom), 16'(frame_length)});
    write_word(A_RATIO_NUM, $urandom_range(1, 32'hFF_FFFF) | 32'hAB00_0000);
    write_word(A_RATIO_DEN, $urandom_range(1, 32'hFF_FFFF));
    write_word(A_ANCHOR_LO, $urandom);
    write_word(A_ANCHOR_HI, $urandom);
    write_word(A_ANCHOR_FRAME, $urandom);
    write_word(A_MIN_GRANT, $urandom_range(1, 64));
    write_word(A_POLL, $urandom);
    write_word(A_WAIT_BIN, $urandom_range(1, 4000));
    for (int p = 0; p < PROFILES; p++) begin
      logic [7:0] guard = 8'($urandom_range(0, 20));
      logic [7:0] preamble = 8'($urandom_range(0, 40));
      logic [7:0] delimiter = 8'($urandom_range(0, 10));
      overheads[p] = guard + preamble + delimiter;
      write_word(A_PROFILE + 16'(4 * p), {8'($urandom), delimiter, preamble, guard});
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int profile = $urandom_range(0, PROFILES - 1);
      int overhead = overheads[profile];
      int splits = $urandom_range(1, MAX_SPLITS);
      int spacing = 0;
      int phase;
      int id;
      bit enable = $urandom_range(0, 99) < enabled_percent;
      do id = $urandom_range(0, 16383); while (used_ids.exists(id));
      used_ids[id] = 1;
      if (splits > 1)
        spacing = $urandom_range(overhead + 1, (frame_length - overhead - 1) / (splits - 1));
      phase = $urandom_range(overhead, frame_length - 1 - (splits - 1) * spacing);
      write_word(fh_address(i, 0), {
                 enable, 7'($urandom), 8'($urandom_range(0, ONUS - 1)), 2'($urandom), 14'(id)});
      write_word(fh_address(i, 1), {16'(spacing), 16'(phase)});
      write_word(fh_address(i, 2), {
                 16'($urandom), 6'($urandom), 2'(profile), 3'($urandom), 5'(splits)});
      write_word(fh_address(i, 3), $urandom);
    end
    // A moved ONU gets a tuning time that fits the smaller FL with its EQD rise
    word = active_word(A_FRAME_LENGTH);
    tune_limit = (int'(word[15:0]) < frame_length) ? int'(word[15:0]) : frame_length;
    for (int o = 0; o < ONUS; o++) begin
      bit active = $urandom_range(0, 99) < 70;
      int eqd = active ? $urandom_range(0, frame_length) : $urandom_range(0, 65535);
      int wavelength = $urandom_range(0, WAVELENGTHS - 1);
      int tune = $urandom_range(0, 65535);
      logic [31:0] old = active_word(onu_address(o));
      int rise = eqd - int'(old[15:0]);
      if (rise < 0) rise = 0;
      if (wavelength != int'(old[17:16])) begin
        if (rise > tune_limit) wavelength = old[17:16];
        else tune = $urandom_range(0, tune_limit - rise);
      end
      write_word(onu_address(o), {active, 13'($urandom), 2'(wavelength), 16'(eqd)});
      write_word(tune_address(o), {16'($urandom), 16'(tune)});
    end
    // Windows of one wavelength in order, and free to overlap another's
    for (int q = 0; q < QUIET_WINDOWS; q++) begin
      bit enable = $urandom_range(0, 99) < 60;
      int wavelength = $urandom_range(0, WAVELENGTHS - 1);
      int start = positions[wavelength] + $urandom_range(0, frame_length / 8);
      int length = $urandom_range(1, frame_length / 8);
      if (enable) positions[wavelength] = start + length;
      write_word(quiet_address(q, 0), {16'(length), 16'(start)});
      write_word(quiet_address(q, 1), {
                 enable, 13'($urandom), 2'(wavelength), 2'($urandom), 14'($urandom)});
    end
    if (expected_reasons(latest_build_model + 1) != 0)
      fail("test setup: a valid configuration is refused by the model");
  endtask

  task automatic write_alloc_entries(input int count);
    for (int n = 0; n < count; n++) begin
      apb_check(1'b1, alloc_address($urandom_range(0, ALLOCS - 1), $urandom_range(0, 2)), $urandom,
                4'($urandom));
    end
  endtask

  task automatic write_all_alloc_entries();
    for (int a = 0; a < ALLOCS; a++) begin
      for (int word = 0; word < 3; word++) write_word(alloc_address(a, word), $urandom);
    end
  endtask

  task automatic commit_and_expect(input logic [31:0] c, input logic [7:0] reasons);
    logic [7:0] predicted = expected_reasons(c);
    if (predicted !== reasons)
      fail($sformatf("test setup: model predicts reasons %b, test expects %b", predicted, reasons));
    write_word(A_COMMIT, c);
    read_word(A_COMMIT_STATUS);
    read_word(A_COMMIT);
  endtask

  task automatic commit(input logic [31:0] c);
    write_word(A_COMMIT, c);
    read_word(A_COMMIT_STATUS);
  endtask

  // TESTS
  task automatic test_reset_values();
    check_config_now();
    for (int a = 0; a < 16'h0070; a += 4) read_word(16'(a));
    for (int a = 0; a < 16 * FH_ALLOCS; a += 4) read_word(A_FRONTHAUL + 16'(a));
    for (int o = 0; o < ONUS; o++) read_word(onu_address(o));
    for (int p = 0; p < PROFILES; p++) read_word(A_PROFILE + 16'(4 * p));
    for (int q = 0; q < 2 * QUIET_WINDOWS; q++) read_word(A_QUIET + 16'(4 * q));
    for (int o = 0; o < ONUS; o++) read_word(tune_address(o));
    for (int a = 0; a < 16 * WAVELENGTHS; a += 4) read_word(A_LOAD + 16'(a));
    read_word(A_LOAD_FRAME);
    for (int a = 0; a < ALLOCS; a++) begin
      for (int word = 0; word < 3; word++) read_word(alloc_address(a, word));
    end
    check_active_alloc_table();
  endtask

  task automatic test_read_write_strobes();
    logic [15:0] writable[$];
    writable.push_back(A_CTRL);
    writable.push_back(A_TOD_THRESHOLD);
    writable.push_back(A_IRQ_ENABLE);
    for (int a = A_FRAME_LENGTH; a <= A_WAIT_BIN; a += 4) writable.push_back(16'(a));
    for (int a = 0; a < 16 * FH_ALLOCS; a += 4) writable.push_back(A_FRONTHAUL + 16'(a));
    for (int o = 0; o < ONUS; o++) writable.push_back(onu_address(o));
    for (int o = 0; o < ONUS; o++) writable.push_back(tune_address(o));
    for (int p = 0; p < PROFILES; p++) writable.push_back(A_PROFILE + 16'(4 * p));
    for (int q = 0; q < 2 * QUIET_WINDOWS; q++) writable.push_back(A_QUIET + 16'(4 * q));
    for (int round = 0; round < 3; round++) begin
      writable.shuffle();
      foreach (writable[n]) begin
        apb_check(1'b1, writable[n], $urandom, 4'($urandom));
        if ($urandom_range(0, 3) == 0) read_word(writable[n]);
      end
      foreach (writable[n]) read_word(writable[n]);
      check_config_now();
    end
    // Alloc-ID words: read-modify-write with partial strobes
    for (int n = 0; n < 4 * ALLOCS; n++) begin
      logic [15:0] address = alloc_address($urandom_range(0, ALLOCS - 1), $urandom_range(0, 2));
      apb_check(1'b1, address, $urandom, 4'($urandom));
      if ($urandom_range(0, 1)) read_word(address);
    end
    for (int a = 0; a < ALLOCS; a++) begin
      for (int word = 0; word < 3; word++) read_word(alloc_address(a, word));
    end
    // CTRL enable and the counter clear pulse
    apb_check(1'b1, A_CTRL, 32'h3, 4'h1);
    apb_check(1'b1, A_CTRL, 32'h2, 4'h1);
    apb_check(1'b1, A_CTRL, 32'h3, 4'h2);
    apb_check(1'b1, A_CTRL, 32'h0, 4'hF);
    read_word(A_CTRL);
    check_config_now();
  endtask

  task automatic test_unmapped_and_read_only();
    logic [15:0] probes[$];
    logic [15:0] read_only[$];
    probes = '{
        16'h003C,
        16'h0064,
        16'h00FC,
        16'h0100 + 16'(4 * EVENT_COUNT),
        16'h01FC,
        16'h0200,
        16'h03FC,
        16'h0400 + 16'(16 * FH_ALLOCS),
        16'h07FC,
        16'h0800 + 16'(4 * ONUS),
        16'h09FC,
        16'h0A10,
        16'h0A3C,
        16'h0A60,
        16'h0BFC,
        16'h0C00 + 16'(16 * FH_ALLOCS),
        16'h0DFC,
        16'h0E40,
        16'h0FFC,
        16'h1000 + 16'(4 * ONUS),
        16'h11FC,
        16'h1200 + 16'(16 * WAVELENGTHS),
        16'h123C + 16'(16 * (WAVELENGTHS - 4)),
        16'h1244,
        16'h1400,
        16'h1FFC,
        16'h200C,
        alloc_address(ALLOCS - 1, 3),
        16'h4000,
        16'h7FFC,
        16'h8018,
        16'h801C,
        16'h8000 + 16'(32 * ALLOCS - 4),
        16'hC000,
        16'hFFFC
    };
    read_only = '{
        A_ID,
        A_PARAM0,
        A_PARAM1,
        A_PARAM2,
        A_PARAM3,
        A_LOAD,
        A_LOAD + 16'(16 * WAVELENGTHS - 4),
        A_LOAD_FRAME,
        A_ERRORS + 16'h5C,
        A_STATUS,
        A_COMMIT_STATUS,
        A_CURRENT_FRAME,
        A_TOD_OFFSET,
        A_BUILD_CYCLES,
        A_ERRORS,
        A_ERRORS + 16'h58,
        A_LEDGER,
        A_LEDGER + 16'(16 * FH_ALLOCS - 4),
        A_HISTOGRAM,
        A_HISTOGRAM + 16'h3C,
        A_STATISTICS,
        A_STATISTICS + 16'h14,
        A_STATISTICS + 16'(32 * ALLOCS - 12)
    };
    foreach (probes[n]) begin
      read_word(probes[n]);
      apb_check(1'b1, probes[n], $urandom, 4'hF);
      // Address bits 1:0 are ignored
      apb_check(1'b0, probes[n] | 16'($urandom_range(1, 3)), 32'd0, 4'd0);
    end
    foreach (read_only[n]) begin
      apb_check(1'b1, read_only[n], $urandom, 4'($urandom));
      read_word(read_only[n]);
    end
    for (int n = 0; n < 400; n++) begin
      logic [15:0] address = 16'($urandom);
      apb_check(1'b0, address, 32'd0, 4'd0);
      if (!(address_kind(address) inside {K_CTRL, K_COMMIT, K_IRQ_STATUS}))
        apb_check(1'b1, address, $urandom, 4'($urandom));
    end
  endtask

  task automatic test_readout();
    for (int k = 0; k < EVENT_COUNT; k++) read_word(A_ERRORS + 16'(4 * k));
    for (int b = 0; b < HIST_BINS; b++) read_word(A_HISTOGRAM + 16'(4 * b));
    for (int i = 0; i < 4 * FH_ALLOCS; i++) read_word(A_LEDGER + 16'(4 * i));
    for (int a = 0; a <= 16 * WAVELENGTHS; a += 4)
      read_word(a == 16 * WAVELENGTHS ? A_LOAD_FRAME : A_LOAD + 16'(a));
    // Answers in the request cycle and at the longest delay
    for (int n = 0; n < 200; n++) begin
      readout_latency_min = (n % 3 == 0) ? READOUT_LATENCY_MAX : 0;
      readout_latency_max = (n % 3 == 1) ? 0 : READOUT_LATENCY_MAX;
      read_word(A_STATISTICS + 16'(32 * $urandom_range(0, ALLOCS - 1) + 4 * $urandom_range(0, 7)));
    end
    readout_latency_min = 0;
    readout_latency_max = 20;
  endtask

  task automatic test_inputs();
    for (int n = 0; n < 20; n++) begin
      build_busy = 1'($urandom);
      current_frame = $urandom;
      tod_offset = $urandom;
      build_cycles_last = 16'($urandom);
      build_cycles_max = 16'($urandom);
      read_word(A_STATUS);
      read_word(A_CURRENT_FRAME);
      read_word(A_TOD_OFFSET);
      read_word(A_BUILD_CYCLES);
    end
    build_busy = 1'b0;
  endtask

  task automatic test_irq();
    apb_check(1'b1, A_IRQ_ENABLE, 32'h1FFF, 4'hF);
    apb_check(1'b1, A_IRQ_STATUS, 32'h1FFF, 4'hF);
    read_word(A_IRQ_STATUS);
    // Each event alone on a clear status, so every mapping is seen by itself
    for (int k = 0; k < EVENT_COUNT; k++) begin
      pulse_events(EVENT_COUNT'(1) << k);
      read_word(A_IRQ_STATUS);
      apb_check(1'b1, A_IRQ_STATUS, 32'h1FFF, 4'($urandom));
      read_word(A_IRQ_STATUS);
      apb_check(1'b1, A_IRQ_STATUS, 32'h1FFF, 4'hF);
    end
    // A clear and a new event of the same bit on the completing edge
    for (int n = 0; n < 24; n++) begin
      int k = $urandom_range(0, EVENT_COUNT - 1);
      pulse_events(EVENT_COUNT'(1) << k);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = A_IRQ_STATUS;
      pwdata = 32'h1FFF;
      pstrb  = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      if (pready !== 1'b1) fail("IRQ_STATUS write with wait states");
      if (n % 2) event_pulse = EVENT_COUNT'(1) << k;
      @(negedge clk);
      event_pulse = '0;
      psel = 1'b0;
      penable = 1'b0;
      read_word(A_IRQ_STATUS);
    end
    for (int n = 0; n < 60; n++) begin
      apb_check(1'b1, A_IRQ_ENABLE, $urandom, 4'($urandom));
      pulse_events(EVENT_COUNT'($urandom) & EVENT_COUNT'($urandom));
      apb_check(1'b1, A_IRQ_STATUS, $urandom, 4'($urandom));
      read_word(A_IRQ_STATUS);
    end
  endtask

  task automatic test_immediate_commit();
    int start;
    write_valid_config();
    write_alloc_entries(40);
    commit_and_expect($urandom, 8'd0);
    wait_commit_done();
    check_active_alloc_table();
    read_word(A_IRQ_STATUS);
    // Every entry written: the copy bound
    write_all_alloc_entries();
    commit_and_expect($urandom, 8'd0);
    start = cycle;
    while (pending_model) @(negedge clk);
    if (cycle - start > SWITCH_BOUND)
      fail($sformatf("immediate switch took %0d cycles", cycle - start));
    check_config_now();
    check_active_alloc_table();
  endtask

  // Restores the shadow words saved before a damaging step
  task automatic restore_shadow(input logic [31:0] saved[logic [15:0]]);
    logic [15:0] addresses[$];
    foreach (shadow_model[address]) addresses.push_back(address);
    foreach (saved[address]) addresses.push_back(address);
    foreach (addresses[n]) begin
      logic [31:0] value = saved.exists(addresses[n]) ? saved[addresses[n]] : 32'd0;
      if (shadow_word(addresses[n]) !== value) write_word(addresses[n], value);
    end
  endtask

  task automatic break_and_check(input int reason, input int variant);
    logic [31:0] saved[logic [15:0]];
    int i = $urandom_range(0, FH_ALLOCS - 1);
    logic [7:0] predicted;
    bit accepted_edge = 1'b0;
    saved = shadow_model;
    case (reason)
      R_RATIO: begin
        if (variant % 2) write_word(A_RATIO_NUM, 32'hFF00_0000);
        else write_word(A_RATIO_DEN, 32'd0);
      end
      R_FRAME: write_word(A_FRAME_LENGTH, 32'hFFFF_0000);
      R_SCALAR: begin
        if (variant % 2) write_word(A_MIN_GRANT, 32'hFFFF_0000);
        else write_word(A_WAIT_BIN, 32'hFFFF_0000);
      end
      R_ONU: begin
        write_word(onu_address($urandom_range(0, ONUS - 1)), {
                   1'b1, 15'd0, 16'(frame_length + 1 + $urandom_range(0, 10))});
      end
      R_QUIET: begin
        write_word(A_QUIET + 4, 32'h8000_0000);
        write_word(A_QUIET + 12, 32'h8000_0001);
        write_word(A_QUIET + 20, 32'h0);
        write_word(A_QUIET + 28, 32'h0);
        case (variant % 5)
          0: begin  // out of order
            write_word(A_QUIET, {16'd10, 16'd200});
            write_word(A_QUIET + 8, {16'd10, 16'd100});
          end
          1: begin  // overlap by one word
            write_word(A_QUIET, {16'd100, 16'd100});
            write_word(A_QUIET + 8, {16'd10, 16'd199});
          end
          2: begin  // empty
            write_word(A_QUIET, {16'd0, 16'd100});
            write_word(A_QUIET + 8, {16'd10, 16'd300});
          end
          3: begin  // past FL
            write_word(A_QUIET, {16'd10, 16'd100});
            write_word(A_QUIET + 8, {16'd2, 16'(frame_length - 1)});
          end
          default: begin  // abutting and ending at FL: accepted
            write_word(A_QUIET, {16'd100, 16'd100});
            write_word(A_QUIET + 8, {16'(frame_length - 200), 16'd200});
            accepted_edge = 1'b1;
          end
        endcase
      end
      default: begin
        logic [31:0] w0 = shadow_word(fh_address(i, 0));
        logic [31:0] w1 = shadow_word(fh_address(i, 1));
        logic [31:0] w2 = shadow_word(fh_address(i, 2));
        int overhead = overhead_of(w2[9:8]);
        int splits;
        int spacing;
        w0[31] = 1'b1;
        w0[23:16] = 8'($urandom_range(0, ONUS - 1));
        w2[4:0] = 5'd1;
        w1[15:0] = 16'(overhead + 1);
        case (variant % 8)
          0: w2[4:0] = 5'd0;
          1: w2[4:0] = 5'($urandom_range(MAX_SPLITS + 1, 31));
          2: w0[23:16] = 8'($urandom_range(ONUS, 255));
          3: begin  // phase one below the overhead
            if (overhead == 0) begin
              write_word(A_PROFILE + 16'(4 * w2[9:8]), 32'h0000_0001);
              overhead = 1;
            end
            w1[15:0] = 16'(overhead - 1);
          end
          4: begin  // last slot starts exactly at FL
            splits = $urandom_range(1, MAX_SPLITS);
            spacing = splits > 1 ? (frame_length - overhead - 1) / (splits - 1) : 0;
            w2[4:0] = 5'(splits);
            w1 = {16'(spacing), 16'(frame_length - (splits - 1) * spacing)};
          end
          5: begin  // spacing equal to the overhead, with two slots or more
            if (MAX_SPLITS > 1) begin
              w2[4:0]   = (variant % 16 < 8) ? 5'd2 : 5'($urandom_range(2, MAX_SPLITS));
              w1[31:16] = 16'(overhead);
            end else begin
              w2[4:0] = 5'd0;
            end
          end
          6: begin  // same ALLOC_ID as a lower enabled entry
            if (i == 0) begin
              w2[4:0] = 5'd0;
            end else begin
              logic [31:0] v0 = shadow_word(fh_address(i - 1, 0));
              logic [31:0] v1 = shadow_word(fh_address(i - 1, 1));
              logic [31:0] v2 = shadow_word(fh_address(i - 1, 2));
              v0[31]   = 1'b1;
              v2[4:0]  = 5'd1;
              v1[15:0] = 16'(overhead_of(v2[9:8]));
              write_word(fh_address(i - 1, 0), v0);
              write_word(fh_address(i - 1, 1), v1);
              write_word(fh_address(i - 1, 2), v2);
              w0[13:0] = v0[13:0];
            end
          end
          default: begin  // accepted edge: phase at the overhead, last slot at FL - 1
            splits = $urandom_range(1, MAX_SPLITS);
            spacing = splits > 1 ? (frame_length - overhead - 1) / (splits - 1) : 0;
            w2[4:0] = 5'(splits);
            w1 = {16'(spacing), 16'(frame_length - 1 - (splits - 1) * spacing)};
            if (splits == 1) w1[15:0] = 16'(overhead);
            accepted_edge = 1'b1;
          end
        endcase
        write_word(fh_address(i, 0), w0);
        write_word(fh_address(i, 1), w1);
        write_word(fh_address(i, 2), w2);
      end
    endcase
    predicted = expected_reasons(commit_frame_model + 1);
    if (accepted_edge ? predicted != 0 : !predicted[reason])
      fail($sformatf("test setup: reason %0d variant %0d predicts %b", reason, variant, predicted));
    commit_and_expect(commit_frame_model + 1, predicted);
    if (pending_model) wait_commit_done();
    restore_shadow(saved);
  endtask

  task automatic test_refusals();
    logic [31:0] word;
    set_running(1'b0);
    write_valid_config();
    commit_and_expect(32'd7, 8'd0);
    wait_commit_done();
    for (int variant = 0; variant < 2; variant++) break_and_check(R_RATIO, variant);
    break_and_check(R_FRAME, 0);
    for (int variant = 0; variant < 2; variant++) break_and_check(R_SCALAR, variant);
    for (int variant = 0; variant < 3; variant++) break_and_check(R_ONU, variant);
    for (int variant = 0; variant < 5; variant++) break_and_check(R_QUIET, variant);
    for (int variant = 0; variant < 24; variant++) break_and_check(R_FRONTHAUL, variant);

    // An active ONU at exactly FL and an inactive ONU past FL are accepted, both
    // left on their wavelengths
    word = active_word(onu_address(0));
    write_word(onu_address(0), {1'b1, 13'd0, word[17:16], 16'(frame_length)});
    if (ONUS > 1) begin
      word = active_word(onu_address(1));
      write_word(onu_address(1), {1'b0, 13'd0, word[17:16], 16'hFFFF});
    end
    commit_and_expect(32'd9, 8'd0);
    wait_commit_done();

    // Random damage, judged by the model
    for (int n = 0; n < 30; n++) begin
      write_valid_config($urandom_range(0, 100));
      repeat ($urandom_range(
          0, 3
      )) begin
        logic [15:0] address;
        case ($urandom_range(
            0, 3
        ))
          0: address = A_FRONTHAUL + 16'(4 * $urandom_range(0, 4 * FH_ALLOCS - 1));
          1: address = onu_address($urandom_range(0, ONUS - 1));
          2: address = A_QUIET + 16'(4 * $urandom_range(0, 2 * QUIET_WINDOWS - 1));
          default: address = A_FRAME_LENGTH + 16'(4 * $urandom_range(0, 8));
        endcase
        apb_check(1'b1, address, $urandom, 4'($urandom));
      end
      commit($urandom);
      if (pending_model) wait_commit_done();
    end
  endtask

  task automatic test_pending_refusals();
    logic [15:0] targets[$];
    targets = '{
        A_FRAME_LENGTH,
        A_WAIT_BIN,
        A_FRONTHAUL,
        A_FRONTHAUL + 16'(16 * FH_ALLOCS - 4),
        onu_address(ONUS - 1),
        tune_address(0),
        tune_address(ONUS - 1),
        A_PROFILE + 12,
        A_QUIET + 4,
        alloc_address(0, 1),
        alloc_address(ALLOCS - 1, 2),
        A_COMMIT
    };
    if (!pending_model) fail("pending refusal test without a pending commit");
    foreach (targets[n]) begin
      apb_check(1'b1, targets[n], $urandom, 4'($urandom));
      read_word(targets[n]);
    end
    // Unshadowed registers still take writes
    apb_check(1'b1, A_TOD_THRESHOLD, $urandom, 4'hF);
    apb_check(1'b1, A_IRQ_ENABLE, $urandom, 4'hF);
    apb_check(1'b1, A_IRQ_STATUS, 32'h1FFF, 4'hF);
    read_word(A_COMMIT_STATUS);
    check_config_now();
  endtask

  task automatic test_commit_timing();
    logic [31:0] base;
    set_running(1'b0);
    write_valid_config();
    commit_and_expect(0, 8'd0);
    wait_commit_done();
    set_running(1'b1);

    // Switch at the first build at or after C, also across the frame number wrap
    for (int round = 0; round < 6; round++) begin
      int ahead = $urandom_range(1, 4);
      base = (round % 2) ? 32'hFFFF_FFFF - 32'($urandom_range(0, 3)) : $urandom;
      build(base);
      write_valid_config();
      write_alloc_entries($urandom_range(0, 30));
      commit_and_expect(base + ahead, 8'd0);
      for (int k = 1; k <= ahead + 1; k++) build(base + k);
      if (pending_model) fail("commit still pending after its frame");
      check_active_alloc_table();
    end

    // A resync jumps past C: the first later build switches
    base = $urandom;
    build(base);
    write_valid_config();
    commit_and_expect(base + 5, 8'd0);
    build(base + 1);
    build(base + 2);
    build(base + 9);
    if (pending_model) fail("commit not switched after a jump past C");

    // A jump back before C, then forward onto C
    base = $urandom;
    build(base);
    write_valid_config();
    commit_and_expect(base + 3, 8'd0);
    build(base - 40);
    build(base - 39);
    build(base + 3);
    if (pending_model) fail("commit not switched at C after a backward jump");

    // PASSED: C not after the latest started build, with wrap-safe comparison
    base = $urandom;
    build(base);
    write_valid_config();
    commit_and_expect(base, 8'd1 << R_PASSED);
    commit_and_expect(base - 1, 8'd1 << R_PASSED);
    commit_and_expect(base + 32'h8000_0000, 8'd1 << R_PASSED);
    commit_and_expect(base + 32'h7FFF_FFFF, 8'd0);
    build(base + 1);
    if (!pending_model) fail("far commit switched early");
    test_pending_refusals();
    build(base + 32'h7FFF_FFFF);

    // A new run forgets the latest build until one starts
    set_running(1'b0);
    idle(2);
    set_running(1'b1);
    commit_and_expect(base, 8'd0);
    build(base - 10);
    build(base);
    if (pending_model) fail("commit of a new run not switched");

    // A pending commit is switched when the block stops running
    build(base + 1);
    commit_and_expect(base + 100, 8'd0);
    build(base + 2);
    set_running(1'b0);
    wait_commit_done();

    // While not running, C is ignored and the switch is immediate
    write_valid_config();
    commit_and_expect(base - 100, 8'd0);
    wait_commit_done();
  endtask

  task automatic test_generations();
    set_running(1'b0);
    write_valid_config(100);
    commit_and_expect($urandom, 8'd0);
    wait_commit_done();
    for (int step = 0; step < 48; step++) begin
      int i = $urandom_range(0, FH_ALLOCS - 1);
      logic [31:0] w0 = shadow_word(fh_address(i, 0));
      int o = w0[23:16];
      int other = (o + 1) % ONUS;
      case (step % 6)
        0: w0[31] = ~w0[31];
        1: w0[13:0] = w0[13:0] ^ 14'h2000;
        2: w0[23:16] = 8'(other);
        3: write_word(onu_address(o), shadow_word(onu_address(o)) ^ 32'h8000_0000);
        4: write_word(onu_address(other), shadow_word(onu_address(other)) ^ 32'h8000_0000);
        default: write_word(fh_address(i, 1), shadow_word(fh_address(i, 1)) ^ 32'h0001_0000);
      endcase
      if (step % 6 < 3) write_word(fh_address(i, 0), w0);
      // Keep the configuration acceptable
      if (expected_reasons(latest_build_model + 1) != 0) begin
        w0 = shadow_word(fh_address(i, 0));
        w0[31] = 1'b0;
        write_word(fh_address(i, 0), w0);
        for (int r = 0; r < ONUS; r++) begin
          logic [31:0] w = shadow_word(onu_address(r));
          if (w[31] && int'(w[15:0]) > frame_length) write_word(onu_address(r), w & 32'h0003_FFFF);
        end
      end
      if (step % 2) begin
        commit_and_expect($urandom, 8'd0);
        wait_commit_done();
      end else begin
        set_running(1'b1);
        build(32'd1000 + step);
        commit_and_expect(32'd1002 + step, 8'd0);
        build(32'd1001 + step);
        build(32'd1002 + step);
        set_running(1'b0);
      end
    end
  endtask

  task automatic test_grant_withheld();
    logic [31:0] base = $urandom;
    int held_before;
    set_running(1'b1);
    build(base);
    write_valid_config();
    write_all_alloc_entries();
    // The request of frame C arrives inside the COMMIT wait states
    held_before = held_grants;
    fork
      write_word(A_COMMIT, base + 1);
      begin
        idle(3);
        if (!(psel && penable && !pready)) fail("COMMIT not in its wait states");
        build(base + 1);
      end
    join
    if (held_grants == held_before) fail("no request seen inside the COMMIT wait states");
    if (pending_model) fail("commit for the held build did not switch");
    check_active_alloc_table();
    // A refused COMMIT and Alloc-ID reads while the copy runs
    write_all_alloc_entries();
    commit_and_expect(base + 3, 8'd0);
    fork
      build(base + 3);
      begin
        idle(5);
        apb_check(1'b1, A_COMMIT, base + 10, 4'hF);
        for (int n = 0; n < 30; n++) read_word(alloc_address($urandom_range(0, ALLOCS - 1), 0));
      end
    join
    check_active_alloc_table();
    set_running(1'b0);
  endtask

  // The setup phase of a COMMIT write is swept over the cycles around the
  // switch decision of a build request for frame C. A build that starts before
  // the access refuses it as PASSED, and one held by the access switches to it.
  task automatic test_commit_at_decision();
    int accepted = 0;
    int refused = 0;
    wait_commit_done();
    set_running(1'b1);
    write_valid_config();
    for (int offset = 0; offset < 8; offset++) begin
      logic [31:0] base = $urandom;
      build(base);
      fork
        build(base + 1);
        begin
          idle(offset);
          write_word(A_COMMIT, base + 1);
        end
      join
      if (pending_model)
        fail($sformatf("commit at offset %0d still pending after build C", offset));
      if (refused_model) refused++;
      else accepted++;
    end
    if (accepted == 0 || refused == 0)
      fail($sformatf("decision sweep: %0d accepted, %0d refused", accepted, refused));
    set_running(1'b0);
  endtask

  task automatic test_reads_during_copy();
    logic [31:0] base = $urandom;
    set_running(1'b1);
    build(base);
    write_all_alloc_entries();
    commit_and_expect(base + 1, 8'd0);
    fork
      build(base + 1);
      for (int n = 0; n < 80; n++)
      read_word(alloc_address($urandom_range(0, ALLOCS - 1), $urandom_range(0, 2)));
    join
    check_active_alloc_table();
    set_running(1'b0);
  endtask

  task automatic test_random();
    logic [31:0] frame = $urandom;
    for (int n = 0; n < 800; n++) begin
      int choice = $urandom_range(0, 99);
      if (choice < 30) begin
        apb_check(1'b0, 16'($urandom_range(0, 16'hC100)), 32'd0, 4'd0);
      end else if (choice < 55) begin
        logic [15:0] address;
        case ($urandom_range(
            0, 4
        ))
          0: address = A_FRONTHAUL + 16'(4 * $urandom_range(0, 4 * FH_ALLOCS - 1));
          1:
          address = $urandom_range(0, 1) ? onu_address($urandom_range(0, ONUS - 1)) :
              tune_address($urandom_range(0, ONUS - 1));
          2: address = A_ALLOC + 16'(4 * $urandom_range(0, 4 * ALLOCS - 1));
          3: address = A_FRAME_LENGTH + 16'(4 * $urandom_range(0, 8));
          default: address = 16'($urandom);
        endcase
        if (!(address_kind(address) inside {K_COMMIT, K_CTRL}))
          apb_check(1'b1, address, $urandom, 4'($urandom));
      end else if (choice < 65) begin
        pulse_events(EVENT_COUNT'($urandom) & EVENT_COUNT'($urandom) & EVENT_COUNT'($urandom));
      end else if (choice < 75) begin
        if (!pending_model) begin
          if (expected_reasons(frame + 2) != 0 && $urandom_range(0, 3) != 0) write_valid_config();
          apb_check(1'b1, A_COMMIT, frame + 32'($urandom_range(0, 3)), 4'($urandom));
        end
      end else if (choice < 90) begin
        if (running) begin
          frame = frame + (($urandom_range(0, 9) == 0) ? 32'($urandom_range(2, 20)) : 32'd1);
          build(frame);
        end else begin
          set_running(1'b1);
        end
      end else if (choice < 93) begin
        set_running(1'b0);
      end else begin
        apb_check(1'b1, A_IRQ_STATUS, $urandom, 4'($urandom));
      end
    end
    set_running(1'b0);
    wait_commit_done();
    check_active_alloc_table();
  endtask

  task automatic test_reset_values_quick();
    for (int a = 0; a < 16'h0070; a += 4) read_word(16'(a));
    for (int n = 0; n < 20; n++) read_word(A_ALLOC + 16'(4 * $urandom_range(0, 4 * ALLOCS - 1)));
    check_config_now();
  endtask

  task automatic test_reset_in_access();
    logic [31:0] read_data;
    logic error;
    int waits;
    // An Alloc-ID read cut by reset ends after the walk with the reset value
    write_alloc_entries(20);
    fork
      begin
        apb_access(1'b0, alloc_address(ALLOCS - 1, 0), 32'd0, 4'd0, read_data, error, waits);
        if (read_data !== 32'd0 || error) fail("Alloc-ID read across reset");
      end
      begin
        idle(1);
        reset_dut($urandom_range(1, 4), 1'b0);
      end
    join
    test_reset_values_quick();

    // A COMMIT cut by reset is checked again against the reset configuration
    write_valid_config();
    fork
      begin
        apb_access(1'b1, A_COMMIT, 32'd5, 4'hF, read_data, error, waits);
        if (error) fail("COMMIT across reset refused with PSLVERR");
      end
      begin
        idle(4);
        reset_dut(2, 1'b0);
      end
    join
    commit_frame_model = 32'd5;
    refused_model = 1'b1;
    reasons_model = (8'd1 << R_RATIO) | (8'd1 << R_FRAME) | (8'd1 << R_SCALAR);
    refused_events_expected++;
    read_word(A_COMMIT_STATUS);
    read_word(A_COMMIT);

    // Reset under traffic, then an access in the first cycle after it
    for (int n = 0; n < 4; n++) begin
      fork
        for (int m = 0; m < 10; m++) pulse_events(EVENT_COUNT'($urandom));
        begin
          idle($urandom_range(0, 8));
          reset_dut($urandom_range(1, 5), 1'b1);
        end
      join
      test_reset_values_quick();
    end
  endtask

  // WAVELENGTHS AND TUNING
  // Commits one shadow change and checks the reasons against the expected ones
  task automatic expect_after(input string what, input logic [7:0] reasons);
    logic [7:0] predicted = expected_reasons(commit_frame_model + 1);
    if (predicted !== reasons)
      fail($sformatf("test setup, %s: model predicts %b, test expects %b", what, predicted, reasons
           ));
    commit_and_expect(commit_frame_model + 1, reasons);
    if (pending_model && running) build(commit_frame_model);
    if (pending_model) wait_commit_done();
  endtask

  task automatic clear_quiet_windows();
    for (int q = 0; q < QUIET_WINDOWS; q++) write_word(quiet_address(q, 1), 32'd0);
  endtask

  task automatic write_quiet(input int q, input int start, input int length, input int wavelength,
                             input bit enable = 1'b1);
    write_word(quiet_address(q, 0), {16'(length), 16'(start)});
    write_word(quiet_address(q, 1), {enable, 13'd0, 2'(wavelength), 2'd0, 14'(q)});
  endtask

  // Disables what a shorter FL would refuse, leaving every wavelength alone
  task automatic fit_frame_length(input int fl);
    for (int i = 0; i < FH_ALLOCS; i++) begin
      logic [31:0] word = shadow_word(fh_address(i, 0));
      if (word[31]) write_word(fh_address(i, 0), word & 32'h7FFF_FFFF);
    end
    for (int o = 0; o < ONUS; o++) begin
      logic [31:0] word = shadow_word(onu_address(o));
      if (word[31] && int'(word[15:0]) > fl) write_word(onu_address(o), word & 32'h7FFF_FFFF);
    end
  endtask

  task automatic test_wavelength_checks();
    int other = (WAVELENGTHS > 1) ? 1 : 0;
    set_running(1'b0);
    write_valid_config();
    commit_and_expect(commit_frame_model + 1, 8'd0);
    wait_commit_done();

    // ONU wavelength range, whatever the ACTIVE bit
    if (WAVELENGTHS < 4) begin
      for (int w = WAVELENGTHS; w < 4; w++) begin
        int o = $urandom_range(0, ONUS - 1);
        logic [31:0] saved = shadow_word(onu_address(o));
        logic [31:0] word = saved;
        logic [31:0] old = active_word(onu_address(o));
        word[17:16] = 2'(w);
        word[31] = w[0];
        word[15:0] = old[15:0];
        write_word(onu_address(o), word);
        write_word(tune_address(o), 32'd0);
        expect_after("ONU wavelength out of range", 8'd1 << R_ONU);
        write_word(onu_address(o), saved);
      end
    end
    begin
      int o = $urandom_range(0, ONUS - 1);
      logic [31:0] word = shadow_word(onu_address(o));
      logic [31:0] old = active_word(onu_address(o));
      word[17:16] = 2'(WAVELENGTHS - 1);
      word[15:0]  = old[15:0];
      if (!word[31] || int'(word[15:0]) <= frame_length) begin
        write_word(onu_address(o), word);
        write_word(tune_address(o), 32'd0);
        expect_after("ONU on the last wavelength", 8'd0);
      end
    end

    // Quiet windows: order and overlap within one wavelength only
    clear_quiet_windows();
    write_quiet(0, 200, 10, 0);
    write_quiet(1, 100, 10, 0);
    expect_after("same wavelength out of order", 8'd1 << R_QUIET);
    write_quiet(1, 205, 10, 0);
    expect_after("same wavelength overlap", 8'd1 << R_QUIET);
    write_quiet(1, 210, 10, 0);
    expect_after("same wavelength abutting", 8'd0);
    if (WAVELENGTHS > 1) begin
      write_quiet(1, 100, 200, other);
      expect_after("another wavelength out of order and overlapping", 8'd0);
      // The window between two of wavelength 0 does not hide their overlap
      write_quiet(2, 205, 10, 0);
      expect_after("overlap across a window of another wavelength", 8'd1 << R_QUIET);
      write_quiet(2, 150, 10, 0);
      expect_after("order across a window of another wavelength", 8'd1 << R_QUIET);
      write_quiet(1, 100, 200, other, 1'b0);
      write_quiet(2, 210, frame_length - 210, 0);
      write_quiet(3, 0, frame_length, other);
      expect_after("windows ending at FL on two wavelengths", 8'd0);
    end
    if (WAVELENGTHS < 4) begin
      clear_quiet_windows();
      write_quiet(0, 100, 10, WAVELENGTHS);
      expect_after("quiet window wavelength out of range", 8'd1 << R_QUIET);
      write_quiet(0, 100, 10, 3, 1'b0);
      expect_after("disabled window with its wavelength out of range", 8'd0);
    end
    clear_quiet_windows();
    expect_after("no quiet window", 8'd0);

    // Tuning time of a moving ONU, at the limit and one above, checked only
    // while running
    if (WAVELENGTHS > 1) begin
      set_running(1'b1);
      build(commit_frame_model);
      for (int variant = 0; variant < 8; variant++) begin
        int o = $urandom_range(0, ONUS - 1);
        logic [31:0] old = active_word(onu_address(o));
        logic [31:0] fl_word = active_word(A_FRAME_LENGTH);
        int active_fl = fl_word[15:0];
        int shadow_fl = active_fl;
        int limit;
        int eqd = old[15:0];
        int rise;
        logic [31:0] word;
        case (variant % 4)
          0: ;  // EQD unchanged
          1: eqd = old[15:0] + $urandom_range(1, 300);  // a rise is charged
          2: eqd = (old[15:0] > 0) ? $urandom_range(0, old[15:0] - 1) : 0;  // a fall is not
          default: begin  // the smaller FL limits, the new one or the old one
            shadow_fl = (variant < 4) ? active_fl - $urandom_range(1, 500) :
                active_fl + $urandom_range(1, 500);
            if (shadow_fl > 65535) shadow_fl = 65535;
          end
        endcase
        write_word(A_FRAME_LENGTH, 32'(shadow_fl));
        if (shadow_fl < active_fl) fit_frame_length(shadow_fl);
        if (eqd > 65535) eqd = 65535;
        limit = (active_fl < shadow_fl) ? active_fl : shadow_fl;
        rise  = eqd - int'(old[15:0]);
        if (rise < 0) rise = 0;
        word = {
          1'($urandom),
          13'd0,
          2'((int'(old[17:16]) + $urandom_range(1, WAVELENGTHS - 1)) % WAVELENGTHS),
          16'(eqd)
        };
        if (word[31] && eqd > shadow_fl) word[31] = 1'b0;
        write_word(onu_address(o), word);
        write_word(tune_address(o), {16'($urandom), 16'(limit - rise + 1)});
        expect_after($sformatf("tuning one above the limit, variant %0d", variant),
                     8'd1 << R_TUNING);
        write_word(tune_address(o), {16'($urandom), 16'(limit - rise)});
        expect_after($sformatf("tuning at the limit, variant %0d", variant), 8'd0);
        // Back to the active FL, which the rest of the configuration fits
        write_word(A_FRAME_LENGTH, 32'(active_fl));
      end
      // No move, no tuning check
      begin
        int o = $urandom_range(0, ONUS - 1);
        logic [31:0] word = shadow_word(onu_address(o));
        word[31]   = 1'b0;
        word[15:0] = 16'hFFFF;
        write_word(onu_address(o), word);
        write_word(tune_address(o), 32'h0000_FFFF);
        expect_after("large tuning time without a move", 8'd0);
      end
      set_running(1'b0);

      // While stopped a switch moves no ONU, so any tuning time is taken
      begin
        int o = $urandom_range(0, ONUS - 1);
        logic [31:0] word = shadow_word(onu_address(o));
        word[31] = 1'b0;
        word[17:16] = 2'((int'(word[17:16]) + 1) % WAVELENGTHS);
        write_word(onu_address(o), word);
        write_word(tune_address(o), 32'h0000_FFFF);
        expect_after("tuning time above FL while stopped", 8'd0);
      end
    end
  endtask

  // cfg_onu_moving and cfg_onu_tune_need are compared every cycle by the monitor
  task automatic move_some_onus();
    logic [31:0] fl_word = active_word(A_FRAME_LENGTH);
    int limit = fl_word[15:0];
    for (int n = 0; n < 1 + ONUS / 4; n++) begin
      int o = $urandom_range(0, ONUS - 1);
      logic [31:0] old = active_word(onu_address(o));
      int eqd = $urandom_range(0, (limit < 2 * int'(old[15:0])) ? limit : 2 * int'(old[15:0]));
      int rise = eqd - int'(old[15:0]);
      if (rise < 0) rise = 0;
      if (rise > limit) continue;
      write_word(onu_address(o), {
                 1'b1,
                 13'd0,
                 2'((int'(old[17:16]) + $urandom_range(1, WAVELENGTHS - 1)) % WAVELENGTHS),
                 16'(eqd)
                 });
      write_word(tune_address(o), {16'd0, 16'($urandom_range(0, limit - rise))});
    end
  endtask

  task automatic test_moves();
    logic [31:0] base = $urandom;
    int cycles_before;
    if (WAVELENGTHS == 1) return;
    set_running(1'b0);
    write_valid_config();
    commit_and_expect(commit_frame_model + 1, 8'd0);
    wait_commit_done();

    // Grants before C keep no moves, the build of C shows them, the next clears them
    set_running(1'b1);
    build(base);
    move_some_onus();
    commit_and_expect(base + 2, 8'd0);
    cycles_before = moving_cycles;
    build(base + 1);
    if (moving_cycles != cycles_before) fail("moves shown before the build of C");
    build(base + 2);
    if (pending_model) fail("commit not switched at C");
    if (moving_model == '0) fail("test setup: no ONU moved");
    idle(20);
    if (cfg_onu_moving == '0) fail("moves not held through the build");
    build(base + 3);
    if (cfg_onu_moving != '0) fail("moves not cleared by the next grant");

    // A move switched while not running is no move, and clears the last one
    move_some_onus();
    commit_and_expect(base + 4, 8'd0);
    build(base + 4);
    if (cfg_onu_moving == '0) fail("no move shown at the build of C");
    set_running(1'b0);
    move_some_onus();
    commit_and_expect(base + 5, 8'd0);
    wait_commit_done();
    if (cfg_onu_moving != '0) fail("a switch while not running left moves set");

    // Back-to-back moves: the build of C + 1 switches a second commit
    set_running(1'b1);
    build(base + 10);
    move_some_onus();
    commit_and_expect(base + 11, 8'd0);
    build(base + 11);
    move_some_onus();
    commit_and_expect(base + 12, 8'd0);
    build(base + 12);
    build(base + 13);
    set_running(1'b0);
  endtask

  // SEQUENCE
  initial begin
    readout_salt = $urandom;
    reset_model();
    repeat (4) @(negedge clk);
    reset_dut(3, 1'b1);
    monitor_live = 1'b1;

    $display("reset values");
    test_reset_values();
    $display("read, write and strobes");
    test_read_write_strobes();
    $display("unmapped and read-only addresses");
    test_unmapped_and_read_only();
    $display("counter readout");
    test_readout();
    $display("status inputs");
    test_inputs();
    $display("interrupts");
    test_irq();
    $display("immediate commit");
    test_immediate_commit();
    $display("refusals");
    test_refusals();
    $display("commit timing");
    test_commit_timing();
    $display("generations");
    test_generations();
    $display("grant withheld during COMMIT wait states");
    test_grant_withheld();
    $display("COMMIT setup at the switch decision");
    test_commit_at_decision();
    $display("reads during the copy");
    test_reads_during_copy();
    $display("wavelength and tuning checks");
    test_wavelength_checks();
    $display("moves at switch_grant");
    test_moves();
    $display("random");
    test_random();
    $display("reset in mid-access");
    test_reset_in_access();

    idle(10);
    if (refused_events_seen != refused_events_expected)
      fail($sformatf(
           "%0d COMMIT_REFUSED events, expected %0d", refused_events_seen, refused_events_expected
           ));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d accesses, %0d switches, %0d readouts, %0d cycles with moves", access_count,
             switches_seen, readouts, moving_cycles);
    $display("longest switch handshake %0d cycles, initialization walk %0d cycles",
             switch_latency_max, init_cycles_max);
    $display("most wait states: Alloc-ID %0d, COMMIT %0d, readout %0d", wait_max_alloc,
             wait_max_commit, wait_max_readout);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

endmodule
