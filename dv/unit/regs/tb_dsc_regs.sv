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
  localparam logic [15:0] A_PROTECT_CTRL = 16'h0070;
  localparam logic [15:0] A_FORCE_FRAME = 16'h0074;
  localparam logic [15:0] A_FORCE = 16'h0078;
  localparam logic [15:0] A_PROTECT_STATUS = 16'h007C;
  localparam logic [15:0] A_SWITCH_FRAME = 16'h0080;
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
  localparam logic [15:0] A_PORT1 = 16'h1400;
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
    K_PROTECT_CTRL,
    K_FORCE_FRAME,
    K_FORCE,
    K_PROTECT_STATUS,
    K_SWITCH_FRAME,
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
  logic [1:0] port_fault_sync = 2'b00;
  logic strobe_event = 1'b0;
  logic [31:0] strobe_frame = '0;
  logic active_port;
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
  logic [FH_ALLOCS-1:0] cfg_fh_eligible;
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
      .port_fault_sync(port_fault_sync),
      .strobe_event(strobe_event),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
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
      .cfg_fh_eligible(cfg_fh_eligible),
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
  logic [13:0] irq_status_model;
  logic [13:0] irq_enable_model;
  logic [13:0] irq_read_snapshot;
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
  int port_switches_seen = 0;

  // Protection switching. The port of the latest build started moves at its
  // decision, and the presented port with the configuration at the switch.
  logic port_model;
  logic present_port_model;
  logic auto_enable_model;
  logic [7:0] hold_off_model;
  logic [31:0] force_frame_reg_model;  // FORCE_FRAME
  logic force_reg_port_model;  // FORCE.PORT read back
  logic force_pending_model;
  logic force_port_model;  // port of the last accepted command
  logic [31:0] force_s_model;  // S of the pending command
  logic force_refused_model;
  logic [1:0] last_cause_model;
  logic [31:0] switch_frame_model;
  int fault_count_model[2];
  logic auto_request_model;
  logic [31:0] strobe_frame_model;  // current frame, from the latest strobe
  bit strobe_seen_model;
  int late_decisions = 0;  // builds started after the strobe of their frame
  int switch_events_seen = 0;
  int forced_refusals = 0;
  logic [31:0] protect_read_snapshot;
  logic [31:0] switch_frame_read_snapshot;

  // The switch that the latest decided build asked for
  bit switch_in_progress;
  bit switch_commit;
  bit switch_port_change;
  logic [1:0] switch_cause;
  logic [31:0] switch_build_frame;
  bit grant_expected_plain;  // a decided build with nothing to switch
  int decisions = 0;
  int port_only_switches = 0;
  int combined_switches = 0;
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
    port_model = 1'b0;
    present_port_model = 1'b0;
    auto_enable_model = 1'b0;
    hold_off_model = '0;
    force_frame_reg_model = '0;
    force_reg_port_model = 1'b0;
    force_pending_model = 1'b0;
    force_port_model = 1'b0;
    force_s_model = '0;
    force_refused_model = 1'b0;
    last_cause_model = '0;
    switch_frame_model = '0;
    fault_count_model = '{0, 0};
    auto_request_model = 1'b0;
    strobe_frame_model = '0;
    strobe_seen_model = 1'b0;
    protect_read_snapshot = '0;
    switch_frame_read_snapshot = '0;
    switch_in_progress = 1'b0;
    switch_commit = 1'b0;
    switch_port_change = 1'b0;
    switch_cause = '0;
    switch_build_frame = '0;
    grant_expected_plain = 1'b0;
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

  function automatic logic [15:0] port1_address(input int o);
    return A_PORT1 + 16'(4 * o);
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
      A_PROTECT_CTRL: return K_PROTECT_CTRL;
      A_FORCE_FRAME: return K_FORCE_FRAME;
      A_FORCE: return K_FORCE;
      A_PROTECT_STATUS: return K_PROTECT_STATUS;
      A_SWITCH_FRAME: return K_SWITCH_FRAME;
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
    if (a >= A_PORT1 && a < A_PORT1 + 4 * ONUS) return K_SHADOW;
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
    if (a >= A_ONU && a < A_ONU + 4 * ONUS) return 32'hE003_FFFF;
    if (a >= A_TUNE && a < A_TUNE + 4 * ONUS) return 32'h0000_FFFF;
    if (a >= A_PORT1 && a < A_PORT1 + 4 * ONUS) return 32'h0000_FFFF;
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
      K_IRQ_STATUS: return {18'd0, irq_read_snapshot};
      K_IRQ_ENABLE: return {18'd0, irq_enable_model};
      K_PROTECT_CTRL: return {16'd0, hold_off_model, 7'd0, auto_enable_model};
      K_FORCE_FRAME: return force_frame_reg_model;
      K_FORCE: return {31'd0, force_reg_port_model};
      K_PROTECT_STATUS: return protect_read_snapshot;
      K_SWITCH_FRAME: return switch_frame_read_snapshot;
      K_SHADOW, K_ALLOC: return shadow_word(a);
      K_STATS, K_LEDGER: return readout_value(a);
      default: return 32'd0;
    endcase
  endfunction

  // PORTS OF AN ONU
  function automatic bit served_in(input logic [31:0] onu_word, input bit port);
    return onu_word[31] && (port ? onu_word[30] : onu_word[29]);
  endfunction

  function automatic int eqd_in(input logic [31:0] onu_word, input logic [31:0] port1_word,
                                input bit port);
    return port ? int'(port1_word[15:0]) : int'(onu_word[15:0]);
  endfunction

  // The largest shadow delay over the shadow ranged ports less the smallest
  // active delay over the active ranged ports, 0 if negative or a side has none
  function automatic int tuning_rise(input int o);
    logic [31:0] w = shadow_word(onu_address(o));
    logic [31:0] w1 = shadow_word(port1_address(o));
    logic [31:0] v = active_word(onu_address(o));
    logic [31:0] v1 = active_word(port1_address(o));
    int high = -1;
    int low = -1;
    if (w[29]) high = w[15:0];
    if (w[30] && int'(w1[15:0]) > high) high = w1[15:0];
    if (v[29]) low = v[15:0];
    if (v[30] && (low < 0 || int'(v1[15:0]) < low)) low = v1[15:0];
    if (high < 0 || low < 0 || high <= low) return 0;
    return high - low;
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
      logic [31:0] w1 = shadow_word(port1_address(o));
      logic [31:0] v = active_word(onu_address(o));
      logic [31:0] t = shadow_word(tune_address(o));
      if (w[31] && (int'(w[15:0]) > fl || int'(w1[15:0]) > fl)) r[R_ONU] = 1'b1;
      if (int'(w[17:16]) >= WAVELENGTHS) r[R_ONU] = 1'b1;
      if (running && w[17:16] != v[17:16] && int'(t[15:0]) + tuning_rise(o) > tune_limit)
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
  // Blackouts of a switch, from the active copy and the presented port before it
  // to the copy and port after it. Only a switch at a build start has any.
  task automatic model_moves(input bit serves_build, input bit commit, input bit new_port);
    logic [31:0] fl_word = commit ? shadow_word(A_FRAME_LENGTH) : active_word(A_FRAME_LENGTH);
    int fl = fl_word[15:0];
    for (int o = 0; o < ONUS; o++) begin
      logic [31:0] old_word = active_word(onu_address(o));
      logic [31:0] old_port1 = active_word(port1_address(o));
      logic [31:0] new_word = commit ? shadow_word(onu_address(o)) : old_word;
      logic [31:0] new_port1 = commit ? shadow_word(port1_address(o)) : old_port1;
      logic [31:0] tune = shadow_word(tune_address(o));
      int old_eqd = eqd_in(old_word, old_port1, present_port_model);
      int new_eqd = eqd_in(new_word, new_port1, new_port);
      bit moves = serves_build && commit && old_word[17:16] != new_word[17:16];
      int need = (moves ? int'(tune[15:0]) : 0) + new_eqd - old_eqd;
      moving_model[o] = serves_build && (moves || new_eqd > old_eqd);
      if (!serves_build || need < 0) need = 0;
      if (need > fl) need = fl;
      tune_need_model[o] = WORD_W'(need);
    end
  endtask

  task automatic model_switch(input bit commit, input bit new_port);
    logic [FH_ALLOCS-1:0] bump = '0;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      logic [31:0] old0 = active_word(fh_address(i, 0));
      logic [31:0] new0 = commit ? shadow_word(fh_address(i, 0)) : old0;
      int onu = new0[23:16];
      bump[i] = (old0[31] != new0[31]) || (old0[13:0] != new0[13:0]) ||
          (old0[23:16] != new0[23:16]);
      if (onu < ONUS) begin
        logic [31:0] old_onu = active_word(onu_address(onu));
        logic [31:0] new_onu = commit ? shadow_word(onu_address(onu)) : old_onu;
        if (served_in(old_onu, present_port_model) != served_in(new_onu, new_port)) bump[i] = 1'b1;
      end
      if (bump[i]) generation_model[i] = generation_model[i] + 1'b1;
    end
    flush_expected = bump;
    if (commit) begin
      active_model = shadow_model;
      pending_model = 1'b0;
      immediate_model = 1'b0;
      stopped_model = 1'b0;
    end
    present_port_model = new_port;
    // TUNING compares against the active copy, which may have just changed
    shadow_reasons_model = shadow_reasons();
    epoch_model = epoch_model + 1'b1;
  endtask

  function automatic logic [31:0] protect_status_model();
    return {
      22'd0,
      last_cause_model,
      2'd0,
      port_fault_sync,
      force_refused_model,
      force_port_model,
      force_pending_model,
      port_model
    };
  endfunction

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
      w1 = active_word(port1_address(o));
      if (cfg_onu_active[o] !== served_in(
              w0, present_port_model
          ) || cfg_onu_eqd[o*WORD_W+:WORD_W] !== WORD_W'(eqd_in(
              w0, w1, present_port_model
          )) || cfg_onu_wavelength[o*WAVELENGTH_W+:WAVELENGTH_W] !== w0[17:16])
        fail($sformatf("cfg ONU %0d on port %0d", o, present_port_model));
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      int onu;
      w0  = active_word(fh_address(i, 0));
      onu = w0[23:16];
      w1  = (onu < ONUS) ? active_word(onu_address(onu)) : 32'd0;
      if (cfg_fh_eligible[i] !== (w0[31] && served_in(w1, present_port_model)))
        fail($sformatf("cfg_fh_eligible %0d", i));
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
  function automatic logic [13:0] irq_bits_of_events(input logic [EVENT_COUNT-1:0] e);
    logic [13:0] bits = '0;
    bits[0] = e[EV_ADV_MALFORMED] | e[EV_ADV_UNKNOWN] | e[EV_ADV_ONU_MISMATCH] |
        e[EV_ADV_ONU_INACTIVE] | e[EV_ADV_OUT_OF_WINDOW] | e[EV_ADV_BANK_FULL];
    bits[1] = e[EV_ADV_LATE];
    bits[2] = e[EV_STS_MALFORMED] | e[EV_STS_UNKNOWN] | e[EV_STS_STALE] | e[EV_OUT_DUPLICATE] |
        e[EV_OUT_STALE] | e[EV_OUT_UNKNOWN] | e[EV_OUT_TIMEOUT] | e[EV_STS_WRONG_PORT];
    bits[3] = e[EV_COLLISION];
    bits[4] = e[EV_DEADLINE_MISS];
    bits[5] = e[EV_RECORD_CAP];
    bits[6] = e[EV_COMMIT_REFUSED];
    bits[7] = e[EV_RESYNC];
    bits[8] = e[EV_TOD_ALARM];
    bits[10] = e[EV_STROBE_EARLY];
    bits[11] = e[EV_IDLE_DROP];
    bits[12] = e[EV_BLACKOUT_DROP];
    bits[13] = e[EV_SWITCH];
    return bits;
  endfunction

  // MONITOR
  // Runs on every rising edge with the values of the cycle that ends there. A
  // build's decision is seen on the register unit's own decide pulse, because
  // the build counts as started there, some cycles before its grant.
  logic [EPOCH_W-1:0] last_epoch = '0;
  logic clear_expected = 1'b0;
  int cycles_in_reset = 0;
  int switch_latency_max = 0;
  int request_cycles = 0;
  int commit_wait_cycles = 0;
  int held_grants = 0;
  bit config_check_requested = 1'b0;
  int fault_change_cycle = 0;
  logic strobe_port_seen;

  // The monitor compares the active copy at its next edge
  task automatic check_config_now();
    config_check_requested = 1'b1;
    @(negedge clk);
  endtask

  // A switch seen by its epoch step, in the cycle of its grant unless it is a
  // commit switched in with no build to serve
  task automatic monitor_switch();
    bit serves;
    bit commit;
    bit new_port;
    switches_seen++;
    if (switch_in_progress) begin
      serves   = 1'b1;
      commit   = switch_commit;
      new_port = present_port_model ^ switch_port_change;
      if (switch_grant !== 1'b1) fail("switch of a build without its grant");
      if (new_port !== port_model) fail("switch to a port other than the build's");
    end else begin
      serves   = 1'b0;
      commit   = 1'b1;
      new_port = present_port_model;
      if (!pending_model || !(immediate_model || stopped_model || !running))
        fail("switch with no commit due and no build");
    end
    if (event_regs[EV_SWITCH] !== (serves && switch_port_change))
      fail($sformatf(
           "SWITCH event %b at a switch, expected %b",
           event_regs[EV_SWITCH],
           serves && switch_port_change
           ));
    model_moves(serves, commit, new_port);
    model_switch(commit, new_port);
    if (cfg_fh_flush !== flush_expected)
      fail($sformatf("cfg_fh_flush %h, expected %h", cfg_fh_flush, flush_expected));
    if (commit) irq_status_model[9] = 1'b1;  // set by the switch edge, before this edge's clears
    if (serves && switch_port_change) begin
      port_switches_seen++;
      if (commit) combined_switches++;
      else port_only_switches++;
      last_cause_model   = switch_cause;
      switch_frame_model = switch_build_frame;
    end
    switch_in_progress = 1'b0;
    config_check_requested = 1'b1;
  endtask

  // The port decision of a build start, from the rules of the switch control.
  // A build of the current frame takes neither request.
  task automatic monitor_decision();
    logic [31:0] frame = dut.decide_frame;
    bit late = strobe_seen_model && frame == strobe_frame_model;
    bit forced_due = !late && force_pending_model && frame_at_or_after(frame, force_s_model);
    bit forced_switch = forced_due && force_port_model != port_model;
    bit auto_taken = !late && auto_request_model;
    decisions++;
    if (late) late_decisions++;
    if (switch_in_progress || grant_expected_plain) fail("build decided while another starts");
    if (frame !== switch_frame) fail("decided frame differs from the request");
    latest_build_model = frame;
    latest_build_valid_model = 1'b1;
    switch_commit = pending_model &&
        (immediate_model || frame_at_or_after(frame, commit_frame_model));
    switch_port_change = forced_switch || auto_taken;
    switch_cause = {forced_switch, auto_taken};
    switch_build_frame = frame;
    if (forced_due) force_pending_model = 1'b0;
    if (auto_taken) auto_request_model = 1'b0;
    if (switch_port_change) port_model = !port_model;
    switch_in_progress   = switch_commit || switch_port_change;
    grant_expected_plain = !switch_in_progress;
  endtask

  // An accepted strobe counts the faults and replaces the automatic request.
  // The levels are held still around every strobe, so the sampling delay of
  // the switch control does not matter here.
  task automatic monitor_strobe();
    if (cycle - fault_change_cycle < 8) fail("fault level changed too close to a strobe");
    for (int p = 0; p < 2; p++) begin
      if (port_fault_sync[p]) begin
        if (fault_count_model[p] < 511) fault_count_model[p]++;
      end else begin
        fault_count_model[p] = 0;
      end
    end
    auto_request_model = auto_enable_model && fault_count_model[port_model] >= hold_off_model + 1 &&
        !port_fault_sync[!port_model];
    strobe_frame_model = strobe_frame;
    strobe_seen_model = 1'b1;
  endtask

  always @(posedge clk) begin
    logic completion;
    logic [13:0] clear_now;
    logic [13:0] set_now;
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

      // State during this cycle: switches and grants
      if (monitor_live && cfg_epoch !== last_epoch) begin
        monitor_switch();
      end else if (monitor_live) begin
        if (cfg_fh_flush !== '0) fail("cfg_fh_flush outside a switch");
        if (switch_grant) begin
          if (switch_in_progress) fail("grant before the switch of its build");
          else if (!grant_expected_plain) fail("grant with no decision");
          // A grant with no switch ends the blackouts of the build before
          model_moves(1'b0, 1'b0, present_port_model);
        end
      end
      if (switch_grant) grant_expected_plain = 1'b0;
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
        if (active_port !== port_model)
          fail($sformatf("active_port %b, expected %b", active_port, port_model));
      end
      last_epoch <= cfg_epoch;
      if (config_check_requested) begin
        check_config();
        config_check_requested = 1'b0;
      end

      // Status read in this cycle's setup phase
      if (psel && !penable) begin
        protect_read_snapshot = protect_status_model();
        switch_frame_read_snapshot = switch_frame_model;
      end

      // The port that the ingest and the emitter take for this strobe
      if (strobe_event) strobe_port_seen = active_port;

      // Changes at this edge: build decisions, then strobes
      if (monitor_live && dut.decide === 1'b1) monitor_decision();
      if (monitor_live && strobe_event) begin
        monitor_strobe();
      end else if (monitor_live && !running) begin
        fault_count_model  = '{0, 0};
        auto_request_model = 1'b0;
      end

      // Switch handshake
      if (switch_request) request_cycles++;
      if (switch_grant) begin
        if (!switch_request) fail("switch_grant without request");
        if (request_cycles > switch_latency_max) switch_latency_max = request_cycles;
        request_cycles = 0;
      end else if (!running) begin
        latest_build_valid_model = 1'b0;
      end
      if (psel && penable && !pready && pwrite && paddr[15:2] == A_COMMIT[15:2]) begin
        commit_wait_cycles++;
        if (switch_request) held_grants++;
        if (dut.decide === 1'b1) fail("build decided inside COMMIT wait states");
      end

      // Own events
      if (event_regs[EV_COMMIT_REFUSED]) refused_events_seen++;
      if (event_regs[EV_SWITCH]) switch_events_seen++;
      if ((event_regs & ~((EVENT_COUNT'(1) << EV_COMMIT_REFUSED) |
                          (EVENT_COUNT'(1) << EV_SWITCH))) !== '0)
        fail("event_regs drives other bits");

      // Interrupt status
      if (monitor_live) begin
        if (irq !== |(irq_status_model & irq_enable_model))
          fail($sformatf("irq %b, status %h enable %h", irq, irq_status_model, irq_enable_model));
        // A register read samples in its first access cycle, its only wait state
        if (psel && penable && !pready && !pwrite) irq_read_snapshot = irq_status_model;
        clear_now = '0;
        if (completion && pwrite && !pslverr && paddr[15:2] == A_IRQ_STATUS[15:2])
          clear_now = pwdata[13:0] & mask[13:0];
        if (completion && pwrite && !pslverr && paddr[15:2] == A_IRQ_ENABLE[15:2])
          irq_enable_model = (irq_enable_model & ~mask[13:0]) | (pwdata[13:0] & mask[13:0]);
        set_now = irq_bits_of_events(event_pulse);
        if (event_regs[EV_COMMIT_REFUSED]) set_now[6] = 1'b1;
        if (event_regs[EV_SWITCH]) set_now[13] = 1'b1;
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
        (write && (kind inside {K_CONST, K_INPUT, K_COMMIT_STATUS, K_STATS, K_LEDGER,
                                K_PROTECT_STATUS, K_SWITCH_FRAME})) ||
        (write && (kind inside {K_SHADOW, K_ALLOC, K_COMMIT}) && pending_model);
    // Registers and flop tables: writes and refused writes take no wait state,
    // reads and unmapped reads exactly one
    register_access = kind inside {K_CONST, K_INPUT, K_CTRL, K_COMMIT_STATUS, K_TOD_THRESHOLD,
                                   K_IRQ_STATUS, K_IRQ_ENABLE, K_SHADOW, K_UNMAPPED,
                                   K_PROTECT_CTRL, K_FORCE_FRAME, K_FORCE, K_PROTECT_STATUS,
                                   K_SWITCH_FRAME} || (kind == K_COMMIT && !write);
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
      if (kind == K_IRQ_STATUS) expected = {18'd0, irq_read_snapshot};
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
        K_PROTECT_CTRL: begin
          if (strobe[0]) auto_enable_model = data[0];
          if (strobe[1]) hold_off_model = data[15:8];
        end
        K_FORCE_FRAME: force_frame_reg_model = merge(force_frame_reg_model, data, strobe);
        K_FORCE: model_force(strobe[0] ? data[0] : force_reg_port_model);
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

  // A FORCE write issues a command, refused as late by the PASSED rule of a commit
  task automatic model_force(input bit port);
    logic [31:0] s = force_frame_reg_model;
    bit late = running && latest_build_valid_model && !(frame_at_or_after(
        s, latest_build_model
    ) && s != latest_build_model);
    force_reg_port_model = port;
    if (late) begin
      force_refused_model = 1'b1;
      refused_events_expected++;
      forced_refusals++;
    end else begin
      force_pending_model = 1'b1;
      force_port_model = port;
      force_s_model = s;
      force_refused_model = 1'b0;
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
  int build_latency;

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
    build_latency = latency;
    // Held through the grant cycle and dropped at its end, as a registered source does
    @(posedge clk);
    #1;
    switch_request = 1'b0;
    @(negedge clk);
  endtask

  // An accepted strobe, with the fault levels held still on both sides. The
  // time base moves its current frame in the cycle of strobe_event.
  task automatic strobe(input logic [31:0] frame);
    while (cycle - fault_change_cycle < 8) @(negedge clk);
    strobe_event  = 1'b1;
    strobe_frame  = frame;
    current_frame = frame;
    @(negedge clk);
    strobe_event = 1'b0;
    strobe_frame = $urandom;
    idle(8);
  endtask

  task automatic set_faults(input logic [1:0] levels);
    if (levels !== port_fault_sync) begin
      port_fault_sync = levels;
      fault_change_cycle = cycle;
    end
    idle(1);
  endtask

  // The strobe of a frame and the build of the next, as the time base runs them
  task automatic frame_step(input logic [31:0] frame);
    strobe(frame);
    build(frame + 1);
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
    current_frame = '0;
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
    // A moved ONU gets a tuning time that fits the smaller FL with the rise of
    // its delay over the ranged ports
    word = active_word(A_FRAME_LENGTH);
    tune_limit = (int'(word[15:0]) < frame_length) ? int'(word[15:0]) : frame_length;
    for (int o = 0; o < ONUS; o++) begin
      bit active = $urandom_range(0, 99) < 70;
      logic [1:0] ranged = 2'($urandom);
      int eqd0 = active ? $urandom_range(0, frame_length) : $urandom_range(0, 65535);
      int eqd1 = active ? $urandom_range(0, frame_length) : $urandom_range(0, 65535);
      int wavelength = $urandom_range(0, WAVELENGTHS - 1);
      int tune = $urandom_range(0, 65535);
      logic [31:0] old = active_word(onu_address(o));
      int rise;
      write_word(port1_address(o), {16'($urandom), 16'(eqd1)});
      write_word(onu_address(o), {active, ranged, 11'($urandom), 2'(wavelength), 16'(eqd0)});
      rise = tuning_rise(o);
      if (wavelength != int'(old[17:16])) begin
        if (rise > tune_limit) begin
          write_word(onu_address(o), {active, ranged, 11'($urandom), old[17:16], 16'(eqd0)});
        end else begin
          tune = $urandom_range(0, tune_limit - rise);
        end
      end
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
  // Deactivates every ONU with a delay past FL on either port
  task automatic fit_onus(input int fl);
    for (int o = 0; o < ONUS; o++) begin
      logic [31:0] word = shadow_word(onu_address(o));
      logic [31:0] port1 = shadow_word(port1_address(o));
      if (word[31] && (int'(word[15:0]) > fl || int'(port1[15:0]) > fl))
        write_word(onu_address(o), word & 32'h7FFF_FFFF);
    end
  endtask

  task automatic test_reset_values();
    check_config_now();
    for (int a = 0; a < 16'h0088; a += 4) read_word(16'(a));
    for (int a = 0; a < 16 * FH_ALLOCS; a += 4) read_word(A_FRONTHAUL + 16'(a));
    for (int o = 0; o < ONUS; o++) read_word(onu_address(o));
    for (int p = 0; p < PROFILES; p++) read_word(A_PROFILE + 16'(4 * p));
    for (int q = 0; q < 2 * QUIET_WINDOWS; q++) read_word(A_QUIET + 16'(4 * q));
    for (int o = 0; o < ONUS; o++) read_word(tune_address(o));
    for (int o = 0; o < ONUS; o++) read_word(port1_address(o));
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
    for (int o = 0; o < ONUS; o++) writable.push_back(port1_address(o));
    writable.push_back(A_PROTECT_CTRL);
    writable.push_back(A_FORCE_FRAME);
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
        16'h006C,
        16'h0084,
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
        16'h1400 + 16'(4 * ONUS),
        16'h17FC,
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
        A_PROTECT_STATUS,
        A_SWITCH_FRAME,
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
      if (!(address_kind(address) inside {K_CTRL, K_COMMIT, K_IRQ_STATUS, K_FORCE}))
        apb_check(1'b1, address, $urandom, 4'($urandom));
    end
    apb_check(1'b1, A_PROTECT_CTRL, 32'd0, 4'hF);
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
    apb_check(1'b1, A_IRQ_ENABLE, 32'h3FFF, 4'hF);
    apb_check(1'b1, A_IRQ_STATUS, 32'h3FFF, 4'hF);
    read_word(A_IRQ_STATUS);
    // Each event alone on a clear status, so every mapping is seen by itself
    for (int k = 0; k < EVENT_COUNT; k++) begin
      pulse_events(EVENT_COUNT'(1) << k);
      read_word(A_IRQ_STATUS);
      apb_check(1'b1, A_IRQ_STATUS, 32'h3FFF, 4'($urandom));
      read_word(A_IRQ_STATUS);
      apb_check(1'b1, A_IRQ_STATUS, 32'h3FFF, 4'hF);
    end
    // A clear and a new event of the same bit on the completing edge
    for (int n = 0; n < 24; n++) begin
      int k = $urandom_range(0, EVENT_COUNT - 1);
      pulse_events(EVENT_COUNT'(1) << k);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = A_IRQ_STATUS;
      pwdata = 32'h3FFF;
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
        int o = $urandom_range(0, ONUS - 1);
        logic [31:0] w = shadow_word(onu_address(o));
        case (variant % 3)
          0:
          write_word(onu_address(o), {1'b1, 15'd0, 16'(frame_length + 1 + $urandom_range(0, 10))});
          1: begin  // EQD1 past FL, whatever the RANGED bits
            write_word(onu_address(o), {1'b1, 2'($urandom), w[28:0]} & 32'hE003_FFFF);
            write_word(port1_address(o), 32'(frame_length + 1 + $urandom_range(0, 10)));
          end
          default: begin  // both past FL
            write_word(onu_address(o), {1'b1, 2'($urandom), 11'd0, w[17:16], 16'hFFFF});
            write_word(port1_address(o), 32'h0000_FFFF);
          end
        endcase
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

    // An active ONU at exactly FL on both ports and an inactive ONU past FL on
    // both are accepted, both left on their wavelengths
    word = active_word(onu_address(0));
    write_word(onu_address(0), {1'b1, 2'b11, 11'd0, word[17:16], 16'(frame_length)});
    write_word(port1_address(0), 32'(frame_length));
    if (ONUS > 1) begin
      word = active_word(onu_address(1));
      write_word(onu_address(1), {1'b0, 2'b11, 11'd0, word[17:16], 16'hFFFF});
      write_word(port1_address(1), 32'h0000_FFFF);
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
          1:
          address = $urandom_range(0, 1) ? onu_address($urandom_range(0, ONUS - 1)) :
              port1_address($urandom_range(0, ONUS - 1));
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
        port1_address(0),
        port1_address(ONUS - 1),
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
    apb_check(1'b1, A_IRQ_STATUS, 32'h3FFF, 4'hF);
    // So do the protection registers, and a forced command for the active port,
    // which the next build takes and drops
    apb_check(1'b1, A_PROTECT_CTRL, $urandom & 32'hFFFF_FFFE, 4'hF);
    read_word(A_PROTECT_CTRL);
    apb_check(1'b1, A_FORCE_FRAME, latest_build_model + 1, 4'hF);
    apb_check(1'b1, A_FORCE, {31'($urandom), port_model}, 4'hF);
    read_word(A_PROTECT_STATUS);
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
        fit_onus(frame_length);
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
    int switches_before = port_switches_seen;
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
          1: begin
            case ($urandom_range(
                0, 2
            ))
              0: address = onu_address($urandom_range(0, ONUS - 1));
              1: address = port1_address($urandom_range(0, ONUS - 1));
              default: address = tune_address($urandom_range(0, ONUS - 1));
            endcase
          end
          2: address = A_ALLOC + 16'(4 * $urandom_range(0, 4 * ALLOCS - 1));
          3: address = A_FRAME_LENGTH + 16'(4 * $urandom_range(0, 8));
          default: address = 16'($urandom);
        endcase
        if (!(address_kind(address) inside {K_COMMIT, K_CTRL, K_PROTECT_CTRL}))
          apb_check(1'b1, address, $urandom, 4'($urandom));
      end else if (choice < 60) begin
        pulse_events(EVENT_COUNT'($urandom) & EVENT_COUNT'($urandom) & EVENT_COUNT'($urandom));
      end else if (choice < 75) begin
        if (!pending_model) begin
          if (expected_reasons(frame + 2) != 0 && $urandom_range(0, 3) != 0) write_valid_config();
          apb_check(1'b1, A_COMMIT, frame + 32'($urandom_range(0, 3)), 4'($urandom));
        end
      end else if (choice < 84) begin
        if (running) begin
          if ($urandom_range(0, 3) != 0) strobe(frame);
          frame = frame + (($urandom_range(0, 9) == 0) ? 32'($urandom_range(2, 20)) : 32'd1);
          build(frame);
        end else begin
          set_running(1'b1);
        end
      end else if (choice < 86) begin
        set_running(1'b0);
      end else if (choice < 89) begin
        set_faults(($urandom_range(0, 2) == 0) ? 2'($urandom) : 2'b00);
      end else if (choice < 94) begin
        // Forced commands around the current frame, some of them late
        if ($urandom_range(0, 1))
          apb_check(1'b1, A_FORCE_FRAME, frame + 32'($urandom_range(0, 5)) - 1, 4'hF);
        apb_check(1'b1, A_FORCE, $urandom, 4'($urandom));
        if ($urandom_range(0, 3) == 0)
          apb_check(1'b1, A_PROTECT_CTRL, {16'd0, 8'($urandom_range(0, 3)), 7'd0, 1'($urandom)},
                    4'($urandom));
      end else if (choice < 96) begin
        read_word(A_PROTECT_STATUS);
        read_word(A_SWITCH_FRAME);
      end else begin
        apb_check(1'b1, A_IRQ_STATUS, $urandom, 4'($urandom));
      end
    end
    set_running(1'b0);
    set_faults(2'b00);
    wait_commit_done();
    check_active_alloc_table();
    if (port_switches_seen == switches_before) fail("random run made no port switch");
  endtask

  task automatic test_reset_values_quick();
    for (int a = 0; a < 16'h0088; a += 4) read_word(16'(a));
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
    fit_onus(fl);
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
    // while running. The ONU is ranged on port 0 alone in both copies, so the
    // rise is that of EQD0 and EQD1 does not count.
    if (WAVELENGTHS > 1) begin
      set_running(1'b1);
      build(commit_frame_model);
      for (int variant = 0; variant < 8; variant++) begin
        int o = $urandom_range(0, ONUS - 1);
        logic [31:0] old = active_word(onu_address(o));
        logic [31:0] fl_word;
        int active_fl;
        int shadow_fl;
        int limit;
        int eqd;
        int rise;
        logic [31:0] word;
        write_word(onu_address(o), {1'b0, 2'b01, 11'd0, old[17:16], old[15:0]});
        write_word(tune_address(o), 32'd0);
        expect_after("ranged on port 0 alone", 8'd0);
        old = active_word(onu_address(o));
        fl_word = active_word(A_FRAME_LENGTH);
        active_fl = fl_word[15:0];
        shadow_fl = active_fl;
        eqd = old[15:0];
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
          2'b01,
          11'd0,
          2'((int'(old[17:16]) + $urandom_range(1, WAVELENGTHS - 1)) % WAVELENGTHS),
          16'(eqd)
        };
        if (word[31] && eqd > shadow_fl) word[31] = 1'b0;
        write_word(onu_address(o), word);
        write_word(port1_address(o), word[31] ? 32'($urandom_range(0, shadow_fl)) : 32'hFFFF);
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
      write_word(port1_address(o), 32'($urandom_range(0, limit)));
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

  // PROTECTION SWITCHING
  task automatic force_port(input bit port, input logic [31:0] first_frame);
    apb_check(1'b1, A_FORCE_FRAME, first_frame, 4'hF);
    apb_check(1'b1, A_FORCE, {31'd0, port}, 4'hF);
  endtask

  // A configuration committed at once, with every ONU's fields as given
  task automatic commit_now();
    set_running(1'b0);
    commit_and_expect(commit_frame_model + 1, 8'd0);
    wait_commit_done();
  endtask

  task automatic test_protect_registers();
    logic [31:0] base = $urandom;
    int seen;
    set_running(1'b0);
    for (int n = 0; n < 24; n++) begin
      apb_check(1'b1, A_PROTECT_CTRL, $urandom & 32'hFFFF_FFFE, 4'($urandom));
      read_word(A_PROTECT_CTRL);
      apb_check(1'b1, A_FORCE_FRAME, $urandom, 4'($urandom));
      read_word(A_FORCE_FRAME);
    end
    // FORCE reads back the last PORT written, and a write with lane 0 off
    // issues that port again. Commands are accepted while not running.
    for (int n = 0; n < 8; n++) begin
      apb_check(1'b1, A_FORCE, $urandom, 4'($urandom));
      read_word(A_FORCE);
      read_word(A_PROTECT_STATUS);
    end
    apb_check(1'b1, A_PROTECT_STATUS, $urandom, 4'hF);
    apb_check(1'b1, A_SWITCH_FRAME, $urandom, 4'hF);
    read_word(A_SWITCH_FRAME);
    for (int f = 0; f < 4; f++) begin
      set_faults(2'(f));
      read_word(A_PROTECT_STATUS);
    end
    set_faults(2'b00);
    apb_check(1'b1, A_PROTECT_CTRL, 32'd0, 4'hF);

    // While a commit is pending, and a late command refused like a late commit.
    // A command for the active port replaces the random ones first.
    force_port(port_model, base);
    write_valid_config();
    set_running(1'b1);
    build(base);
    seen = port_switches_seen;
    commit_and_expect(base + 4, 8'd0);
    apb_check(1'b1, A_PROTECT_CTRL, 32'h0000_0500, 4'hF);
    read_word(A_PROTECT_CTRL);
    force_port(port_model, base + 2);
    read_word(A_PROTECT_STATUS);
    if (!force_pending_model) fail("forced command for base + 2 not pending");
    force_port(!port_model, base);
    idle(2);
    read_word(A_PROTECT_STATUS);
    if (!force_refused_model || force_port_model != port_model || force_s_model != base + 2)
      fail("late forced command changed the pending one");
    read_word(A_COMMIT_STATUS);
    apb_check(1'b1, A_PROTECT_CTRL, 32'd0, 4'hF);
    // The command for the active port is taken and does nothing
    build(base + 1);
    build(base + 2);
    if (force_pending_model || port_switches_seen != seen)
      fail("forced command for the active port");
    read_word(A_PROTECT_STATUS);
    build(base + 4);
    if (pending_model) fail("commit not switched at its frame");
    set_running(1'b0);
    if (refused_events_seen != refused_events_expected)
      fail($sformatf(
           "%0d COMMIT_REFUSED events, expected %0d", refused_events_seen, refused_events_expected
           ));
  endtask

  // Served bits, delays, eligible entries and generations follow the port. The
  // monitor checks every bus at each switch.
  task automatic test_served_ports();
    logic [31:0] base = $urandom;
    int seen;
    bit first;
    write_valid_config(100);
    commit_now();
    set_running(1'b1);
    build(base);
    seen  = port_switches_seen;
    first = port_model;
    force_port(!first, base + 2);
    build(base + 1);
    if (port_switches_seen != seen) fail("forced switch before its frame");
    build(base + 2);
    if (port_switches_seen != seen + 1 || present_port_model != !first)
      fail("forced switch to the other port not taken at its frame");
    check_config_now();
    read_word(A_PROTECT_STATUS);
    read_word(A_SWITCH_FRAME);
    read_word(A_COMMIT_STATUS);
    // Back with a commit at the same build, changing served bits and delays of
    // both ports
    write_valid_config(100);
    commit_and_expect(base + 4, 8'd0);
    force_port(first, base + 4);
    build(base + 3);
    build(base + 4);
    if (pending_model || present_port_model != first || port_switches_seen != seen + 2)
      fail("commit and port switch at one build");
    check_config_now();
    read_word(A_COMMIT_STATUS);
    read_word(A_PROTECT_STATUS);
    // A commit after the switch keeps the port
    write_valid_config(100);
    commit_and_expect(base + 6, 8'd0);
    build(base + 5);
    build(base + 6);
    if (present_port_model != first) fail("commit changed the port");
    set_running(1'b0);
  endtask

  // A port switch alone: no Alloc-ID copy, no more build time than a commit
  // switch, EPOCH once, and COMMIT_DONE and PENDING left to the commit
  task automatic test_port_only_switch();
    logic [31:0] base = $urandom;
    int commit_latency;
    int port_latency;
    int plain_latency;
    write_valid_config(100);
    commit_now();
    set_running(1'b1);
    build(base);
    plain_latency = build_latency;
    write_valid_config(100);
    commit_and_expect(base + 1, 8'd0);
    build(base + 1);
    commit_latency = build_latency;

    write_valid_config(100);
    write_alloc_entries(8);
    commit_and_expect(base + 6, 8'd0);
    force_port(!port_model, base + 2);
    apb_check(1'b1, A_IRQ_STATUS, 32'h3FFF, 4'hF);
    build(base + 2);
    port_latency = build_latency;
    if (!pending_model) fail("port switch took the commit of a later frame");
    read_word(A_COMMIT_STATUS);
    read_word(A_IRQ_STATUS);
    if (irq_read_snapshot[9] || !irq_read_snapshot[13])
      fail($sformatf("IRQ_STATUS %h after a port switch alone", irq_read_snapshot));
    if (port_latency > commit_latency)
      fail($sformatf(
           "port switch took %0d cycles, a commit switch %0d", port_latency, commit_latency));
    $display("build start: %0d cycles plain, %0d with a commit switch, %0d with a port switch",
             plain_latency, commit_latency, port_latency);
    // Both at one build: one EPOCH step, both status bits
    force_port(!port_model, base + 6);
    build(base + 3);
    apb_check(1'b1, A_IRQ_STATUS, 32'h3FFF, 4'hF);
    build(base + 6);
    read_word(A_COMMIT_STATUS);
    read_word(A_IRQ_STATUS);
    if (!irq_read_snapshot[9] || !irq_read_snapshot[13])
      fail($sformatf("IRQ_STATUS %h after a commit and a port switch", irq_read_snapshot));
    check_active_alloc_table();
    set_running(1'b0);
  endtask

  // Delay rises at a port switch, the exact need and its clamp to FL
  task automatic test_rise_need();
    logic [31:0] base = $urandom;
    int fl = 3000;
    int o_clamp = 0;
    int o_rise = (ONUS > 1) ? 1 : 0;
    int o_fall = (ONUS > 2) ? 2 : 0;
    int o_move = (ONUS > 3) ? 3 : 0;
    logic [31:0] word;
    write_valid_config(0);
    write_word(A_FRAME_LENGTH, 32'(fl));
    fit_onus(fl);
    clear_quiet_windows();
    // Not served anywhere, a rise far past FL on port 1
    word = shadow_word(onu_address(o_clamp));
    write_word(onu_address(o_clamp), {1'b0, 2'b00, 11'd0, word[17:16], 16'd10});
    write_word(port1_address(o_clamp), 32'h0000_FFF0);
    // Served on both, a rise of 1,800
    word = shadow_word(onu_address(o_rise));
    write_word(onu_address(o_rise), {1'b1, 2'b11, 11'd0, word[17:16], 16'd100});
    write_word(port1_address(o_rise), 32'd1900);
    // A fall
    word = shadow_word(onu_address(o_fall));
    write_word(onu_address(o_fall), {1'b1, 2'b11, 11'd0, word[17:16], 16'd1500});
    write_word(port1_address(o_fall), 32'd200);
    commit_now();
    set_running(1'b1);
    if (port_model != 1'b0) begin
      force_port(1'b0, base - 1);
      build(base - 1);
    end
    build(base);
    force_port(1'b1, base + 1);
    build(base + 1);
    if (cfg_onu_tune_need[o_clamp*WORD_W+:WORD_W] !== 16'(fl) || !cfg_onu_moving[o_clamp])
      fail("need of a rise past FL not clamped to FL");
    if (ONUS > 2) begin
      if (cfg_onu_tune_need[o_rise*WORD_W+:WORD_W] !== 16'd1800 || !cfg_onu_moving[o_rise])
        fail("need of a rise of 1800");
      if (cfg_onu_tune_need[o_fall*WORD_W+:WORD_W] !== 16'd0 || cfg_onu_moving[o_fall])
        fail("a fall blacked out");
    end
    build(base + 2);
    if (cfg_onu_moving != '0) fail("blackouts not cleared by the next build");
    // A move with a rise at the same build as a commit: T + rise, and a move
    // that is not ranged anywhere, clamped
    if (WAVELENGTHS > 1 && ONUS > 3) begin
      word = shadow_word(onu_address(o_move));
      write_word(onu_address(o_move), {1'b0, 2'b10, 11'd0, word[17:16], 16'd40});
      write_word(port1_address(o_move), 32'd300);
      write_word(tune_address(o_move), 32'd0);
      write_word(port1_address(o_clamp), 32'd10);
      commit_and_expect(base + 4, 8'd0);
      build(base + 3);
      build(base + 4);
      // Port 1 in both copies: rise 500 - 300 = 200, T = 700. The ONU that is
      // ranged nowhere rises from 10 to 65,535 with T = 100.
      write_word(onu_address(o_move), {
                 1'b0, 2'b10, 11'd0, 2'((word[17:16] + 1) % WAVELENGTHS), 16'd40});
      write_word(port1_address(o_move), 32'd500);
      write_word(tune_address(o_move), 32'd700);
      word = shadow_word(onu_address(o_clamp));
      write_word(onu_address(o_clamp), {
                 1'b0, 2'b00, 11'd0, 2'((word[17:16] + 1) % WAVELENGTHS), 16'd10});
      write_word(port1_address(o_clamp), 32'h0000_FFFF);
      write_word(tune_address(o_clamp), 32'd100);
      commit_and_expect(base + 6, 8'd0);
      build(base + 5);
      build(base + 6);
      if (cfg_onu_tune_need[o_move*WORD_W+:WORD_W] !== 16'd900 || !cfg_onu_moving[o_move])
        fail("need of a move with a rise");
      if (cfg_onu_tune_need[o_clamp*WORD_W+:WORD_W] !== 16'(fl) || !cfg_onu_moving[o_clamp])
        fail("need of a move not ranged anywhere not clamped");
    end
    set_running(1'b0);
  endtask

  // ONU and TUNING checks with two ports
  task automatic test_port_checks();
    int o = $urandom_range(0, ONUS - 1);
    logic [31:0] word;
    logic [31:0] old;
    write_valid_config();
    commit_now();
    // EQD1 above FL refuses an active ONU, whatever RANGED1, and not an inactive one
    word = shadow_word(onu_address(o));
    write_word(onu_address(o), {1'b1, 2'b01, 11'd0, word[17:16], 16'd0});
    write_word(port1_address(o), 32'(frame_length + 1));
    expect_after("active ONU with EQD1 one past FL", 8'd1 << R_ONU);
    write_word(port1_address(o), 32'(frame_length));
    expect_after("active ONU with EQD1 at FL", 8'd0);
    write_word(onu_address(o), {1'b0, 2'b11, 11'd0, word[17:16], 16'hFFFF});
    write_word(port1_address(o), 32'hFFFF);
    expect_after("inactive ONU with both delays past FL", 8'd0);
    if (WAVELENGTHS > 1) begin
      logic [31:0] fl_word = active_word(A_FRAME_LENGTH);
      int limit = fl_word[15:0];
      set_running(1'b1);
      build(commit_frame_model);
      // Ranged on port 0 alone at 100 in both copies, EQD1 large and unused
      write_word(onu_address(o), {1'b0, 2'b01, 11'd0, word[17:16], 16'd100});
      write_word(port1_address(o), 32'hFFFF);
      write_word(tune_address(o), 32'd0);
      expect_after("ranged on port 0 alone", 8'd0);
      old = active_word(onu_address(o));
      // A move with EQD0 up by 50: accepted at the limit, EQD1 does not count
      write_word(onu_address(o), {1'b0, 2'b01, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'd150});
      write_word(tune_address(o), 32'(limit - 50));
      expect_after("move ranged on one port with a large delay on the other", 8'd0);
      // The same move ranged on port 1 too: EQD1 is now the largest delay
      old = active_word(onu_address(o));
      write_word(onu_address(o), {1'b0, 2'b11, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'd150});
      write_word(port1_address(o), 32'd160);
      write_word(tune_address(o), 32'(limit - 9));
      expect_after("move ranged on both ports, one above the limit", 8'd1 << R_TUNING);
      write_word(tune_address(o), 32'(limit - 10));
      expect_after("move ranged on both ports, at the limit", 8'd0);
      // The smallest active delay of the ranged ports: 150 on port 0 of the
      // active copy, so a shadow EQD1 of 400 rises by 250
      old = active_word(onu_address(o));
      write_word(onu_address(o), {1'b0, 2'b10, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'd0});
      write_word(port1_address(o), 32'd400);
      write_word(tune_address(o), 32'(limit - 249));
      expect_after("rise from the smaller active delay, one above", 8'd1 << R_TUNING);
      write_word(tune_address(o), 32'(limit - 250));
      expect_after("rise from the smaller active delay, at the limit", 8'd0);
      // Active copy ranged on port 1 alone at 400, so a shadow EQD1 of 700
      // rises by 300
      old = active_word(onu_address(o));
      write_word(onu_address(o), {1'b0, 2'b10, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'd0});
      write_word(port1_address(o), 32'd700);
      write_word(tune_address(o), 32'(limit - 299));
      expect_after("rise from active EQD1 alone, one above", 8'd1 << R_TUNING);
      write_word(tune_address(o), 32'(limit - 300));
      expect_after("rise from active EQD1 alone, at the limit", 8'd0);
      // Active copy ranged on both ports with EQD1 below EQD0: 600 on port 1
      // against 900 on port 0, so a shadow EQD0 of 1,000 rises by 400
      old = active_word(onu_address(o));
      write_word(onu_address(o), {1'b0, 2'b11, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'd900});
      write_word(port1_address(o), 32'd600);
      write_word(tune_address(o), 32'(limit - 200));
      expect_after("both ports ranged, EQD1 below EQD0", 8'd0);
      old = active_word(onu_address(o));
      write_word(onu_address(o), {1'b0, 2'b01, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'd1000
                 });
      write_word(tune_address(o), 32'(limit - 399));
      expect_after("rise from the smaller active EQD1, one above", 8'd1 << R_TUNING);
      write_word(tune_address(o), 32'(limit - 400));
      expect_after("rise from the smaller active EQD1, at the limit", 8'd0);
      // No ranged port in the shadow copy: no rise at all
      old = active_word(onu_address(o));
      write_word(onu_address(o), {1'b0, 2'b00, 11'd0, 2'((old[17:16] + 1) % WAVELENGTHS), 16'hFFFF
                 });
      write_word(tune_address(o), 32'(limit));
      expect_after("move ranged nowhere", 8'd0);
      set_running(1'b0);
    end
  endtask

  // The setup phase of a FORCE write is swept over the cycles around the
  // decision of a build for S. A build decided first refuses the command as
  // late, and one held by the write switches at S.
  task automatic test_force_at_decision();
    int accepted = 0;
    int refused = 0;
    write_valid_config();
    commit_now();
    set_running(1'b1);
    for (int offset = 0; offset < 8; offset++) begin
      logic [31:0] base = $urandom;
      int switches = port_switches_seen;
      int refusals = forced_refusals;
      build(base);
      apb_check(1'b1, A_FORCE_FRAME, base + 1, 4'hF);
      fork
        build(base + 1);
        begin
          idle(offset);
          apb_check(1'b1, A_FORCE, {31'd0, !port_model}, 4'hF);
        end
      join
      idle(4);
      if (forced_refusals != refusals) begin
        refused++;
        if (port_switches_seen != switches) fail("refused command switched");
      end else begin
        accepted++;
        if (port_switches_seen != switches + 1) fail("accepted command for S did not switch at S");
      end
    end
    if (accepted == 0 || refused == 0)
      fail($sformatf("FORCE sweep: %0d accepted, %0d refused", accepted, refused));
    set_running(1'b0);
  endtask

  // Automatic switches from the fault levels: hold-off, both faults, recovery,
  // a fault shorter than the hold-off, and a stop
  task automatic test_auto_switch();
    logic [31:0] frame = $urandom;
    int seen;
    bit active;
    write_valid_config();
    commit_now();
    set_running(1'b1);
    build(frame);
    apb_check(1'b1, A_PROTECT_CTRL, {16'd0, 8'd2, 7'd0, 1'b1}, 4'hF);
    // Three faulted strobes with a hold-off of 2, then the switch
    active = port_model;
    seen   = port_switches_seen;
    set_faults(2'b01 << active);
    for (int n = 0; n < 2; n++) begin
      frame_step(frame);
      frame++;
    end
    if (port_switches_seen != seen) fail("automatic switch before the hold-off");
    frame_step(frame);
    frame++;
    if (port_switches_seen != seen + 1 || port_model == active)
      fail("no automatic switch after the hold-off");
    read_word(A_PROTECT_STATUS);
    // The old port stays faulted: nothing more
    for (int n = 0; n < 4; n++) begin
      frame_step(frame);
      frame++;
    end
    // Both faulted: no switch
    set_faults(2'b11);
    for (int n = 0; n < 5; n++) begin
      frame_step(frame);
      frame++;
    end
    if (port_switches_seen != seen + 1) fail("switch with both ports faulted");
    // The old port recovers: a fault of the new port brings the block back
    set_faults(2'b01 << !active);
    for (int n = 0; n < 3; n++) begin
      frame_step(frame);
      frame++;
    end
    if (port_switches_seen != seen + 2 || port_model != active)
      fail("no switch back after the old port recovered");
    // A fault shorter than the hold-off
    set_faults(2'b00);
    frame_step(frame);
    frame++;
    set_faults(2'b01 << active);
    frame_step(frame);
    frame++;
    frame_step(frame);
    frame++;
    set_faults(2'b00);
    frame_step(frame);
    frame++;
    if (port_switches_seen != seen + 2) fail("switch after a fault shorter than the hold-off");
    // A forced command for the active port while the automatic rule switches
    set_faults(2'b01 << active);
    frame_step(frame);
    frame++;
    frame_step(frame);
    frame++;
    force_port(active, frame + 1);
    frame_step(frame);
    frame++;
    if (port_switches_seen != seen + 3 || last_cause_model != 2'd1)
      fail("automatic switch with a forced command for the active port");
    read_word(A_PROTECT_STATUS);
    // A stop clears the counts and the request
    set_faults(2'b01 << !active);
    frame_step(frame);
    frame++;
    frame_step(frame);
    frame++;
    strobe(frame);
    set_running(1'b0);
    idle(4);
    set_running(1'b1);
    build(frame + 1);
    frame++;
    if (port_switches_seen != seen + 3) fail("request taken across a stop");
    // Disabled: no switch
    apb_check(1'b1, A_PROTECT_CTRL, {16'd0, 8'd0, 7'd0, 1'b0}, 4'hF);
    for (int n = 0; n < 3; n++) begin
      frame_step(frame);
      frame++;
    end
    if (port_switches_seen != seen + 3) fail("automatic switch while disabled");
    // Forced and automatic together: cause 3
    apb_check(1'b1, A_PROTECT_CTRL, {16'd0, 8'd0, 7'd0, 1'b1}, 4'hF);
    force_port(!port_model, frame + 1);
    frame_step(frame);
    frame++;
    if (port_switches_seen != seen + 4 || last_cause_model != 2'd3)
      fail("forced and automatic switch at one build");
    read_word(A_PROTECT_STATUS);
    read_word(A_SWITCH_FRAME);
    apb_check(1'b1, A_PROTECT_CTRL, 32'd0, 4'hF);
    set_faults(2'b00);
    set_running(1'b0);
  endtask

  // A strobe next to a build start. The time base raises a request in the
  // cycle after it decides on the build, and a strobe_event one cycle after
  // its frame_start. A build whose request is seen from the cycle of a
  // frame_start has started before that strobe, so strobe_event carries the
  // new port. A strobe_event in the first cycle of the request comes from an
  // earlier frame_start and carries the old port, and its automatic request
  // goes to this build.
  task automatic strobe_next_to_build(input logic [31:0] frame, input int offset);
    fork
      begin
        if (offset < 0) idle(-offset);
        build(frame);
      end
      begin
        if (offset > 0) idle(offset);
        strobe(frame - 1);
      end
    join
  endtask

  task automatic test_strobe_at_build_start();
    write_valid_config();
    commit_now();
    set_running(1'b1);
    // Forced switches: the port of the strobe
    for (int offset = -2; offset <= 3; offset++) begin
      logic [31:0] base = $urandom;
      bit old_port;
      bit expected;
      build(base);
      old_port = port_model;
      force_port(!old_port, base + 1);
      idle(4);
      strobe_next_to_build(base + 1, offset);
      expected = (offset >= 1) ? !old_port : old_port;
      if (port_model != !old_port) fail($sformatf("forced switch not taken (offset %0d)", offset));
      if (strobe_port_seen !== expected)
        fail($sformatf(
             "strobe %0d cycles from the request took port %b, expected %b",
             offset,
             strobe_port_seen,
             expected
             ));
    end
    // Automatic requests: which build takes the strobe's request
    for (int offset = -2; offset <= 3; offset++) begin
      logic [31:0] base = $urandom;
      bit old_port;
      int seen;
      build(base);
      old_port = port_model;
      apb_check(1'b1, A_PROTECT_CTRL, {16'd0, 8'd0, 7'd0, 1'b1}, 4'hF);
      set_faults(2'b01 << old_port);
      idle(8);
      seen = port_switches_seen;
      strobe_next_to_build(base + 1, offset);
      if (offset <= 0) begin
        if (port_switches_seen != seen + 1 || strobe_port_seen !== old_port)
          fail($sformatf("request of a strobe %0d cycles from the build not taken", offset));
      end else begin
        if (port_switches_seen != seen || strobe_port_seen !== old_port)
          fail($sformatf("build took the request of a later strobe (offset %0d)", offset));
        build(base + 2);
        if (port_switches_seen != seen + 1) fail("request left by the build not taken by the next");
      end
      apb_check(1'b1, A_PROTECT_CTRL, 32'd0, 4'hF);
      set_faults(2'b00);
      strobe(base + 2);
    end
    set_running(1'b0);
  endtask

  // A build requested just before the strobe of its own frame, with its start
  // held past that strobe by a FORCE or a COMMIT write. The strobe sampled the
  // old port, so the build keeps it and the automatic request or the forced
  // command switches at the next build. A commit due at the held build is
  // still switched in there. The strobe is swept over the cycles of the hold.
  task automatic test_build_after_own_strobe();
    write_valid_config();
    commit_now();
    set_running(1'b1);
    for (int variant = 0; variant < 4; variant++) begin
      bit by_commit = variant >= 2;
      bit forced = variant % 2 == 1;
      for (int offset = 0; offset < (by_commit ? 3 : 4); offset++) begin
        logic [31:0] base = $urandom;
        logic [31:0] frame = base + 1;
        bit old_port;
        int seen;
        int late_before;

        // No command pending and no automatic request
        build(base - 1);
        force_port(port_model, base);
        build(base);
        if (force_pending_model) fail("test setup: forced command still pending");
        strobe(base);
        old_port = port_model;
        seen = port_switches_seen;

        // The switch cause. A FORCE write for the latest build is refused and
        // only holds the start.
        if (forced) begin
          apb_check(1'b1, A_FORCE_FRAME, frame, 4'hF);
          if (by_commit) apb_check(1'b1, A_FORCE, {31'd0, !old_port}, 4'hF);
        end else begin
          apb_check(1'b1, A_PROTECT_CTRL, {16'd0, 8'd0, 7'd0, 1'b1}, 4'hF);
          set_faults(2'b01 << old_port);
          if (!by_commit) apb_check(1'b1, A_FORCE_FRAME, base, 4'hF);
        end
        if (by_commit) begin
          write_valid_config(100);
          if (expected_reasons(frame) != 0) fail("test setup: commit would be refused");
        end
        idle(8);

        // Request, holding access and strobe
        late_before = late_decisions;
        fork
          build(frame);
          begin
            if (by_commit) write_word(A_COMMIT, frame);
            else apb_check(1'b1, A_FORCE, {31'd0, forced ? !old_port : old_port}, 4'hF);
          end
          begin
            idle(offset);
            strobe(frame);
          end
        join
        if (late_decisions != late_before + 1)
          fail($sformatf("build not held past its strobe (variant %0d, offset %0d)", variant, offset
               ));
        if (port_switches_seen != seen || port_model != old_port || strobe_port_seen !== old_port)
          fail($sformatf(
               "build started after its strobe switched (variant %0d, offset %0d)", variant, offset
               ));
        if (by_commit && pending_model) fail("commit due at a build after its strobe not switched");
        if (forced && (!force_pending_model || force_s_model != frame))
          fail("forced command taken by a build after its strobe");
        read_word(A_PROTECT_STATUS);
        check_config_now();

        // The next build switches
        build(frame + 1);
        if (port_switches_seen != seen + 1 || port_model == old_port)
          fail($sformatf("no switch at the build after (variant %0d, offset %0d)", variant, offset
               ));
        if (last_cause_model != (forced ? 2'd2 : 2'd1) || switch_frame_model != frame + 1)
          fail($sformatf(
               "switch cause %0d at frame %0d, expected %0d at %0d",
               last_cause_model,
               switch_frame_model - base,
               forced ? 2 : 1,
               2
               ));
        if (force_pending_model) fail("forced command left after the build after");
        read_word(A_PROTECT_STATUS);
        read_word(A_SWITCH_FRAME);
        apb_check(1'b1, A_PROTECT_CTRL, 32'd0, 4'hF);
        set_faults(2'b00);
      end
    end
    set_running(1'b0);
  endtask

  // A stop in every cycle of a port switch. The started build keeps its
  // decision, so the active port, the served bits and the delays all move
  // at its switch edge.
  task automatic test_stop_in_switch();
    write_valid_config(100);
    commit_now();
    for (int offset = 1; offset <= 10; offset++) begin
      logic [31:0] base = $urandom;
      bit old_port;
      set_running(1'b1);
      build(base);
      old_port = port_model;
      if (offset % 2 == 0) begin
        write_valid_config(100);
        commit_and_expect(base + 1, 8'd0);
      end
      force_port(!old_port, base + 1);
      idle(4);
      fork
        build(base + 1);
        begin
          idle(offset);
          running = 1'b0;
          idle(3);
        end
      join
      idle(4);
      if (active_port !== !old_port || present_port_model !== !old_port)
        fail($sformatf("stop %0d cycles into a port switch: active port %b, expected %b", offset,
                       active_port, !old_port));
      check_config_now();
      set_running(1'b0);
    end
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
    $display("protection registers");
    test_protect_registers();
    $display("served bits and delays by port");
    test_served_ports();
    $display("port switch alone");
    test_port_only_switch();
    $display("delay rises and their need");
    test_rise_need();
    $display("ONU and tuning checks with two ports");
    test_port_checks();
    $display("FORCE setup at the build decision");
    test_force_at_decision();
    $display("automatic switches");
    test_auto_switch();
    $display("strobes next to a build start");
    test_strobe_at_build_start();
    $display("builds started after their own strobe");
    test_build_after_own_strobe();
    $display("stops during a port switch");
    test_stop_in_switch();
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
    if (switch_events_seen != port_switches_seen)
      fail($sformatf("%0d SWITCH events, %0d port switches", switch_events_seen, port_switches_seen
           ));
    $display("%0d accesses, %0d switches, %0d readouts, %0d cycles with moves", access_count,
             switches_seen, readouts, moving_cycles);
    $display("%0d build decisions, %0d port switches (%0d alone, %0d with a commit)", decisions,
             port_switches_seen, port_only_switches, combined_switches);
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
