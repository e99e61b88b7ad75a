`include "timebase_ref.svh"

localparam int EVENT_RESYNC = 18;
localparam int EVENT_TOD_ALARM = 19;
localparam int EVENT_STROBE_EARLY = 21;
localparam logic [1:0] KIND_START = 2'd0;
localparam logic [1:0] KIND_NORMAL = 2'd1;
localparam logic [1:0] KIND_RESYNC = 2'd2;
localparam int SPACING = 2048;

// CLOCK AND RESET
logic clk = 1'b0;
logic rst_n = 1'b0;
always #5 clk = ~clk;

longint unsigned cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

// DUT SIGNALS
logic               frame_start = 1'b0;
logic [       31:0] frame_number = '0;
logic [       15:0] record_deadline = '0;
logic [       63:0] tod = '0;
logic               init_done = 1'b0;
logic               ctrl_enable = 1'b0;
logic [       15:0] cfg_frame_length = '0;
logic [       23:0] cfg_ratio_num = '0;
logic [       23:0] cfg_ratio_den = '0;
logic [       63:0] cfg_anchor_tick = '0;
logic [       31:0] cfg_anchor_frame = '0;
logic [ONUS*16-1:0] cfg_onu_eqd = '0;
logic [       31:0] cfg_tod_threshold = '0;
wire  [        4:0] running_copy;
wire                running = running_copy[0];
wire  [       31:0] current_frame;
wire                adv_hold;
wire                sts_hold;
logic               ingest_drained;
logic               store_ready;
logic               ledger_settled;
logic               reports_idle;
wire                switch_request;
wire  [       31:0] switch_frame;
logic               switch_grant;
wire                strobe_event;
wire  [        1:0] strobe_kind;
wire  [       31:0] strobe_frame;
wire  [       15:0] strobe_deadline;
wire  [        4:0] build_start_copy;
wire                build_start = build_start_copy[0];
wire  [       31:0] build_frame;
logic               build_done;
wire                build_busy;
wire  [       15:0] build_cycles_last;
wire  [       15:0] build_cycles_max;
wire                flush_request;
logic               flush_done;
wire  [       31:0] tod_offset;
logic               conv_in_valid = 1'b0;
logic [       63:0] conv_in_arrival = '0;
logic [        7:0] conv_in_onu = '0;
logic [       31:0] conv_in_meta = '0;
wire                conv_out_valid;
wire  [        1:0] conv_out_class;
wire  [       31:0] conv_out_frame;
wire  [       15:0] conv_out_word;
wire  [       31:0] conv_out_meta;
wire  [       22:0] event_timebase;

dsc_timebase #(
    .ONUS(ONUS),
    .LOOKAHEAD(LOOKAHEAD)
) dut (
    .clk(clk),
    .rst_n(rst_n),
    .frame_start(frame_start),
    .frame_number(frame_number),
    .record_deadline(record_deadline),
    .tod(tod),
    .init_done(init_done),
    .ctrl_enable(ctrl_enable),
    .cfg_frame_length(cfg_frame_length),
    .cfg_ratio_num(cfg_ratio_num),
    .cfg_ratio_den(cfg_ratio_den),
    .cfg_anchor_tick(cfg_anchor_tick),
    .cfg_anchor_frame(cfg_anchor_frame),
    .cfg_onu_eqd(cfg_onu_eqd),
    .cfg_tod_threshold(cfg_tod_threshold),
    .running(running_copy),
    .current_frame(current_frame),
    .adv_hold(adv_hold),
    .sts_hold(sts_hold),
    .ingest_drained(ingest_drained),
    .store_ready(store_ready),
    .ledger_settled(ledger_settled),
    .reports_idle(reports_idle),
    .switch_request(switch_request),
    .switch_frame(switch_frame),
    .switch_grant(switch_grant),
    .strobe_event(strobe_event),
    .strobe_kind(strobe_kind),
    .strobe_frame(strobe_frame),
    .strobe_deadline(strobe_deadline),
    .build_start(build_start_copy),
    .build_frame(build_frame),
    .build_done(build_done),
    .build_busy(build_busy),
    .build_cycles_last(build_cycles_last),
    .build_cycles_max(build_cycles_max),
    .flush_request(flush_request),
    .flush_done(flush_done),
    .tod_offset(tod_offset),
    .conv_in_valid(conv_in_valid),
    .conv_in_arrival(conv_in_arrival),
    .conv_in_onu(conv_in_onu),
    .conv_in_meta(conv_in_meta),
    .conv_out_valid(conv_out_valid),
    .conv_out_class(conv_out_class),
    .conv_out_frame(conv_out_frame),
    .conv_out_word(conv_out_word),
    .conv_out_meta(conv_out_meta),
    .event_timebase(event_timebase)
);

// CONFIGURATION MODEL
// Software's next commit is applied at the edge that raises switch_grant.
typedef struct {
  logic [15:0] fl;
  logic [23:0] num;
  logic [23:0] den;
  logic [63:0] a0;
  logic [31:0] f0;
  logic [15:0] eqd[ONUS];
} config_t;

config_t active_cfg;
config_t pending_cfg;
bit pending_valid = 0;

task automatic drive_config(input config_t c);
  logic [ONUS*16-1:0] eqd;
  for (int o = 0; o < ONUS; o++) eqd[o*16+:16] = c.eqd[o];
  cfg_frame_length <= c.fl;
  cfg_ratio_num <= c.num;
  cfg_ratio_den <= c.den;
  cfg_anchor_tick <= c.a0;
  cfg_anchor_frame <= c.f0;
  cfg_onu_eqd <= eqd;
endtask

// While the block is not running a commit switches at once
task automatic set_config_now(input config_t c);
  active_cfg = c;
  pending_valid = 0;
  drive_config(c);
endtask

function automatic config_t random_config(input int flavour);
  config_t c;
  case (flavour % 4)
    0: c.fl = 16'($urandom_range(1, 65535));
    1: c.fl = 16'd38880;
    2: c.fl = 16'($urandom_range(1, 64));
    default: c.fl = 16'($urandom_range(60000, 65535));
  endcase
  case ($urandom_range(
      0, 5
  ))
    0: c.num = 24'($urandom_range(1, 16));
    1: c.num = 24'hFFFFFF - 24'($urandom_range(0, 3));
    default: c.num = 24'($urandom_range(1, 24'hFFFFFF));
  endcase
  case ($urandom_range(
      0, 5
  ))
    0: c.den = 24'($urandom_range(1, 16));
    1: c.den = 24'hFFFFFF - 24'($urandom_range(0, 3));
    default: c.den = 24'($urandom_range(1, 24'hFFFFFF));
  endcase
  c.a0 = {$urandom, $urandom};
  c.f0 = $urandom;
  for (int o = 0; o < ONUS; o++) begin
    case ($urandom_range(
        0, 3
    ))
      0: c.eqd[o] = 16'd0;
      1: c.eqd[o] = c.fl;
      default: c.eqd[o] = 16'($urandom_range(0, c.fl));
    endcase
  end
  return c;
endfunction

// The small build has fewer ONUs than the ONU indices some tests use
function automatic void fixed_delays(ref config_t c);
  c.eqd[0] = 16'd0;
  c.eqd[1] = c.fl;
  if (ONUS > 2) c.eqd[2] = 16'($urandom_range(0, c.fl));
endfunction

task automatic commit_config(input config_t c);
  pending_cfg   = c;
  pending_valid = 1;
endtask

// Each model is a counter that a reset clears, so nothing of an old build or
// request survives a reset.
int reset_epoch = 0;

// REGISTER UNIT MODEL: SWITCH GRANT
int grant_delay_min = 1;
int grant_delay_max = 4;
int grant_count = 0;

always @(posedge clk) begin
  switch_grant <= 1'b0;
  if (!rst_n) begin
    grant_count <= 0;
  end else if (switch_request && !switch_grant) begin
    if (grant_count == 0) begin
      grant_count <= $urandom_range(grant_delay_min, grant_delay_max);
    end else if (grant_count == 1) begin
      grant_count  <= 0;
      switch_grant <= 1'b1;
      if (pending_valid) begin
        active_cfg = pending_cfg;
        pending_valid = 0;
        drive_config(active_cfg);
      end
    end else begin
      grant_count <= grant_count - 1;
    end
  end
end

// PREDICTOR MODEL: STORE READY AND FLUSH
int store_delay_min = 0;
int store_delay_max = 3;
int flush_delay_max = 20;
int store_count = 0;
int flush_count = 0;

always @(posedge clk) begin
  flush_done <= 1'b0;
  if (!rst_n) begin
    store_ready <= 1'b1;
    store_count <= 0;
    flush_count <= 0;
  end else begin
    if (strobe_event) begin
      store_ready <= 1'b0;
      store_count <= $urandom_range(store_delay_min, store_delay_max) + 1;
    end else if (store_count > 1) begin
      store_count <= store_count - 1;
    end else if (store_count == 1) begin
      store_count <= 0;
      store_ready <= 1'b1;
    end

    if (flush_request) begin
      flush_count <= $urandom_range(1, flush_delay_max);
    end else if (flush_count > 1) begin
      flush_count <= flush_count - 1;
    end else if (flush_count == 1) begin
      flush_count <= 0;
      flush_done  <= 1'b1;
    end
  end
end

// PACKER MODEL: BUILD DONE
int build_length_min = 200;
int build_length_max = 600;
int build_count = 0;

always @(posedge clk) begin
  build_done <= 1'b0;
  if (!rst_n) begin
    build_count <= 0;
  end else if (build_start) begin
    build_count <= $urandom_range(build_length_min, build_length_max);
  end else if (build_count > 1) begin
    build_count <= build_count - 1;
  end else if (build_count == 1) begin
    build_count <= 0;
    build_done  <= 1'b1;
  end
end

// EMITTER AND LEDGER MODEL: BYTE MOVES OWED
// A strobe puts its own entry into the ledger's queue at once and, at times,
// leaves a discard in the emitter's report stage first, and so can a build
// end or a list end at any time. The emitter hands a report over after
// emitter_count cycles, and the ledger applies what it holds after
// ledger_count more. As in the block, reports_idle falls in the cycle after
// the event, and ledger_settled falls, for at least a cycle, in the cycle in
// which reports_idle rises again. With both limits 0 nothing is ever owed.
int emitter_owed_max = 0;
int ledger_owed_max = 0;
int owed_chance = 4;  // in 8, a strobe or a build end leaves a discard
int list_end_rate = 0;  // in 1,000 cycles, a list end
int emitter_count = 0;
int ledger_count = 0;

function automatic int max_of(input int a, input int b);
  return (a > b) ? a : b;
endfunction

function automatic int owed_cycles(input int limit);
  return (limit == 0) ? 0 : $urandom_range(1, limit);
endfunction

always @(posedge clk) begin
  automatic int emitter_next = emitter_count;
  automatic int ledger_next = ledger_count;
  automatic bit discard = (strobe_event || build_done) && $urandom_range(0, 7) < owed_chance;
  automatic bit list_end = list_end_rate > 0 && $urandom_range(0, 999) < list_end_rate;
  if (!rst_n) begin
    emitter_next = 0;
    ledger_next  = 0;
  end else begin
    if (ledger_next > 0) ledger_next--;
    if (emitter_next > 0) begin
      emitter_next--;
      if (emitter_next == 0) ledger_next += max_of(1, owed_cycles(ledger_owed_max));
    end
    if (strobe_event) ledger_next = max_of(ledger_next, owed_cycles(ledger_owed_max));
    if (discard || list_end) emitter_next = max_of(emitter_next, owed_cycles(emitter_owed_max));
  end
  emitter_count  <= emitter_next;
  ledger_count   <= ledger_next;
  reports_idle   <= (emitter_next == 0);
  ledger_settled <= (ledger_next == 0);
end

// INGEST MODEL: DRAINED
// Reports in the conversion pipeline keep the ingest busy, and a random
// extra busy time after each strobe stands for its own pipeline.
int in_flight = 0;
int drain_extra_max = 0;
int drain_extra = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    in_flight <= 0;
  end else begin
    in_flight <= in_flight + int'(conv_in_valid) - int'(conv_out_valid);
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    drain_extra <= 0;
  end else if (frame_start) begin
    drain_extra <= $urandom_range(0, drain_extra_max);
  end else if (drain_extra > 0) begin
    drain_extra <= drain_extra - 1;
  end
end

assign ingest_drained = (in_flight == 0) && !conv_in_valid && (drain_extra == 0);

// STIMULUS DRIVERS
// Tasks queue their inputs at a rising edge and these blocks drive them at the
// falling edge, so the unit samples them at the next rising edge.
typedef struct {
  logic [31:0] number;
  logic [15:0] deadline;
  logic [63:0] time_of_day;
} strobe_t;

typedef struct {
  logic [63:0] arrival;
  logic [7:0]  onu;
  logic [31:0] meta;
} report_t;

strobe_t strobe_queue[$];
report_t report_queue[$];

always @(negedge clk) begin
  if (strobe_queue.size() != 0) begin
    automatic strobe_t item = strobe_queue.pop_front();
    frame_start = 1'b1;
    frame_number = item.number;
    record_deadline = item.deadline;
    tod = item.time_of_day;
  end else begin
    frame_start = 1'b0;
    frame_number = $urandom;
    record_deadline = $urandom;
    tod = {$urandom, $urandom};
  end

  if (report_queue.size() != 0) begin
    automatic report_t item = report_queue.pop_front();
    conv_in_valid = 1'b1;
    conv_in_arrival = item.arrival;
    conv_in_onu = item.onu;
    conv_in_meta = item.meta;
  end else begin
    conv_in_valid = 1'b0;
  end
end

// One-cycle strobe, sampled at the next rising edge; returns at that edge
task automatic pulse_strobe(input logic [31:0] number, input logic [15:0] deadline,
                            input logic [63:0] time_of_day);
  strobe_t item;
  item.number = number;
  item.deadline = deadline;
  item.time_of_day = time_of_day;
  strobe_queue.push_back(item);
  @(posedge clk);
endtask

// One report, sampled at the next rising edge; returns at that edge
task automatic push_report(input logic [63:0] arrival, input logic [7:0] onu,
                           input logic [31:0] meta);
  report_t item;
  item.arrival = arrival;
  item.onu = onu;
  item.meta = meta;
  report_queue.push_back(item);
  @(posedge clk);
endtask

// COMMON TASKS
task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

task automatic apply_reset(input int length);
  reset_epoch++;
  rst_n <= 1'b0;
  strobe_queue.delete();
  report_queue.delete();
  repeat (length) @(posedge clk);
  rst_n <= 1'b1;
endtask

