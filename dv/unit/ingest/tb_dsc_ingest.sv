// Unit test of dsc_ingest against a message-level model, with a stub time base.
module tb_dsc_ingest;

  parameter int ONUS = 128;
  parameter int FH_ALLOCS = 32;
  parameter int CONV_LATENCY = 9;
  parameter int OUTCOME_FRAMES = 4;
  parameter int MESSAGES = 6000;

  localparam int CYCLE_LIMIT = 400000;
  localparam int DRAIN_LIMIT = CONV_LATENCY + 12;
  localparam int EVENTS = 26;
  localparam int PORT_RECORDS = OUTCOME_FRAMES + 1;

  localparam int EV_ADV_MALFORMED = 0;
  localparam int EV_ADV_UNKNOWN = 1;
  localparam int EV_ADV_ONU_MISMATCH = 2;
  localparam int EV_ADV_ONU_INACTIVE = 3;
  localparam int EV_ADV_OUT_OF_WINDOW = 4;
  localparam int EV_ADV_LATE = 5;
  localparam int EV_STS_MALFORMED = 7;
  localparam int EV_IDLE_DROP = 20;
  localparam int EV_STS_WRONG_PORT = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                    adv_tvalid = 1'b0;
  logic                    adv_tready;
  logic [            63:0] adv_tdata = '0;
  logic                    adv_tlast = 1'b0;
  logic                    sts_tvalid = 1'b0;
  logic                    sts_tready;
  logic [            63:0] sts_tdata = '0;
  logic                    sts_tlast = 1'b0;
  logic                    init_done = 1'b0;
  logic                    running = 1'b0;
  logic                    adv_hold = 1'b0;
  logic                    sts_hold = 1'b0;
  logic                    ingest_drained;
  logic                    strobe_event = 1'b0;
  logic [            31:0] strobe_frame = '0;
  logic                    active_port = 1'b0;
  logic [   FH_ALLOCS-1:0] cfg_fh_enable = '0;
  logic [FH_ALLOCS*14-1:0] cfg_fh_alloc_id = '0;
  logic [ FH_ALLOCS*8-1:0] cfg_fh_onu = '0;
  logic [ FH_ALLOCS*4-1:0] cfg_fh_generation = '0;
  logic [        ONUS-1:0] cfg_onu_active = '0;
  logic                    conv_in_valid;
  logic [            63:0] conv_in_arrival;
  logic [             7:0] conv_in_onu;
  logic [            31:0] conv_in_meta;
  logic                    conv_out_valid;
  logic [             1:0] conv_out_class;
  logic [            31:0] conv_out_frame;
  logic [            15:0] conv_out_word;
  logic [            31:0] conv_out_meta;
  logic                    store_write_valid;
  logic [            31:0] store_write_frame;
  logic [             4:0] store_write_index;
  logic [            15:0] store_write_word;
  logic [            15:0] store_write_bytes;
  logic                    store_write_late;
  logic [             3:0] store_write_generation;
  logic                    status_valid;
  logic [             8:0] status_index;
  logic [            31:0] status_frame;
  logic [            23:0] status_occupancy;
  logic                    outcome_valid;
  logic [             8:0] outcome_index;
  logic [             6:0] outcome_slot;
  logic [            31:0] outcome_frame;
  logic                    outcome_received;
  logic [            15:0] outcome_granted;
  logic [            15:0] outcome_used;
  logic [      EVENTS-1:0] event_ingest;

  dsc_ingest #(
      .ONUS(ONUS),
      .ALLOCS(512),
      .FH_ALLOCS(FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_adv_tvalid(adv_tvalid),
      .s_axis_adv_tready(adv_tready),
      .s_axis_adv_tdata(adv_tdata),
      .s_axis_adv_tlast(adv_tlast),
      .s_axis_sts_tvalid(sts_tvalid),
      .s_axis_sts_tready(sts_tready),
      .s_axis_sts_tdata(sts_tdata),
      .s_axis_sts_tlast(sts_tlast),
      .init_done(init_done),
      .running(running),
      .adv_hold(adv_hold),
      .sts_hold(sts_hold),
      .ingest_drained(ingest_drained),
      .strobe_event(strobe_event),
      .strobe_copies(strobe_event),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_onu_active(cfg_onu_active),
      .conv_in_valid(conv_in_valid),
      .conv_in_arrival(conv_in_arrival),
      .conv_in_onu(conv_in_onu),
      .conv_in_meta(conv_in_meta),
      .conv_out_valid(conv_out_valid),
      .conv_out_class(conv_out_class),
      .conv_out_frame(conv_out_frame),
      .conv_out_word(conv_out_word),
      .conv_out_meta(conv_out_meta),
      .store_write_valid(store_write_valid),
      .store_write_frame(store_write_frame),
      .store_write_index(store_write_index),
      .store_write_word(store_write_word),
      .store_write_bytes(store_write_bytes),
      .store_write_late(store_write_late),
      .store_write_generation(store_write_generation),
      .status_valid(status_valid),
      .status_index(status_index),
      .status_frame(status_frame),
      .status_occupancy(status_occupancy),
      .outcome_valid(outcome_valid),
      .outcome_index(outcome_index),
      .outcome_slot(outcome_slot),
      .outcome_frame(outcome_frame),
      .outcome_received(outcome_received),
      .outcome_granted(outcome_granted),
      .outcome_used(outcome_used),
      .event_ingest(event_ingest)
  );

  // STUB TIME BASE
  // The class, frame and word come from the arrival itself: bits 63:62 pick
  // the class (0 in window, 1 late, else out of window), bits 47:16 the frame
  // and bits 15:0 the word.
  typedef struct packed {
    logic        valid;
    logic [1:0]  klass;
    logic [31:0] frame;
    logic [15:0] word;
    logic [31:0] meta;
  } conv_t;

  conv_t conv_pipe[CONV_LATENCY];

  function automatic conv_t stub_convert(logic [63:0] arrival, logic [31:0] meta);
    conv_t result;
    result.valid = 1'b1;
    result.klass = (arrival[63:62] == 2'd0) ? 2'd0 : (arrival[63:62] == 2'd1) ? 2'd1 : 2'd2;
    result.frame = arrival[47:16];
    result.word  = (result.klass == 2'd1) ? 16'd0 : arrival[15:0];
    result.meta  = meta;
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CONV_LATENCY; i++) conv_pipe[i] <= '0;
    end else begin
      conv_pipe[0] <= conv_in_valid ? stub_convert(conv_in_arrival, conv_in_meta) : '0;
      for (int i = 1; i < CONV_LATENCY; i++) conv_pipe[i] <= conv_pipe[i-1];
    end
  end

  assign conv_out_valid = conv_pipe[CONV_LATENCY-1].valid;
  assign conv_out_class = conv_pipe[CONV_LATENCY-1].klass;
  assign conv_out_frame = conv_pipe[CONV_LATENCY-1].frame;
  assign conv_out_word  = conv_pipe[CONV_LATENCY-1].word;
  assign conv_out_meta  = conv_pipe[CONV_LATENCY-1].meta;

  // MODEL
  typedef enum int {
    OUT_MALFORMED,
    OUT_UNKNOWN,
    OUT_MISMATCH,
    OUT_INACTIVE,
    OUT_CONVERT
  } adv_outcome_e;

  typedef struct {
    adv_outcome_e outcome;
    logic [63:0]  arrival;
    logic [7:0]   onu;
    logic [4:0]   index;
    logic [15:0]  bytes;
    logic [3:0]   generation;
  } adv_expect_t;

  typedef struct {
    logic        late;
    logic        window_out;
    logic [31:0] frame;
    logic [4:0]  index;
    logic [15:0] word;
    logic [15:0] bytes;
    logic [3:0]  generation;
  } store_expect_t;

  typedef enum int {
    STS_STATUS,
    STS_OUTCOME,
    STS_MALFORMED_MESSAGE,
    STS_WRONG_PORT_MESSAGE
  } sts_kind_e;

  typedef struct {
    sts_kind_e   kind;
    logic [15:0] tag;
    logic [31:0] frame;
    logic [23:0] occupancy;
    logic        received;
    logic [15:0] granted;
    logic [15:0] used;
  } sts_expect_t;

  adv_expect_t adv_queue[$];
  store_expect_t store_queue[$];
  sts_expect_t sts_queue[$];

  int errors = 0;
  int idle_expected = 0;
  int idle_observed = 0;
  int count_expected[EVENTS];
  int count_observed[EVENTS];
  int stored = 0;
  int converted = 0;
  int statuses = 0;
  int outcomes = 0;
  int wrong_ports = 0;
  int port_checked = 0;

  // PORT RECORDS
  // The frame and port of the last OUTCOME_FRAMES + 1 accepted strobes,
  // newest first, forgotten while the block is not running. A message is
  // checked against the strobes whose strobe_event came no later than its
  // last beat, since strobe_event follows the strobe by one cycle.
  typedef struct {
    logic [31:0] frame;
    logic        port;
  } port_record_t;

  port_record_t port_records[$];

  task automatic record_strobe(logic [31:0] frame, logic port);
    port_record_t entry;
    entry.frame = frame;
    entry.port  = port;
    port_records.push_front(entry);
    if (port_records.size() > PORT_RECORDS) void'(port_records.pop_back());
  endtask

  // 1: recorded with the other port, 0: recorded with this port or not recorded
  function automatic bit port_wrong(logic [31:0] frame, logic port);
    foreach (port_records[k]) begin
      if (port_records[k].frame == frame) return port_records[k].port != port;
    end
    return 1'b0;
  endfunction

  function automatic bit port_recorded(logic [31:0] frame);
    foreach (port_records[k]) begin
      if (port_records[k].frame == frame) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic adv_expect_t check_advance(logic [63:0] beats[$]);
    adv_expect_t result;
    logic [63:0] header;
    logic [7:0] onu;
    logic [13:0] alloc_id;
    logic [15:0] bytes;
    int hit;
    result.outcome = OUT_MALFORMED;
    result.arrival = beats[0];
    if (beats.size() != 2) return result;
    header   = beats[1];
    onu      = header[55:48];
    alloc_id = header[45:32];
    bytes    = header[15:0];
    if (header[63:60] != 4'd1) return result;
    if (header[59:56] != 0 || header[47:46] != 0 || header[31:16] != 0) return result;
    if (bytes == 0 || onu >= ONUS) return result;
    hit = -1;
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (cfg_fh_enable[i] && cfg_fh_alloc_id[i*14+:14] == alloc_id) hit = i;
    end
    result.onu   = onu;
    result.bytes = bytes;
    if (hit < 0) begin
      result.outcome = OUT_UNKNOWN;
      return result;
    end
    if (cfg_fh_onu[hit*8+:8] != onu) begin
      result.outcome = OUT_MISMATCH;
      return result;
    end
    if (!cfg_onu_active[onu]) begin
      result.outcome = OUT_INACTIVE;
      return result;
    end
    result.outcome    = OUT_CONVERT;
    result.index      = hit[4:0];
    result.generation = cfg_fh_generation[hit*4+:4];
    return result;
  endfunction

  function automatic sts_expect_t check_status(logic [63:0] beats[$]);
    sts_expect_t result;
    logic [63:0] header;
    logic [63:0] body;
    result.kind = STS_MALFORMED_MESSAGE;
    if (beats.size() != 2) return result;
    header = beats[0];
    body   = beats[1];
    if (header[59:49] != 0) return result;
    result.tag   = header[47:32];
    result.frame = header[31:0];
    if (header[63:60] == 4'd2) begin
      if (body[63:24] != 0) return result;
      result.kind      = STS_STATUS;
      result.occupancy = body[23:0];
    end else if (header[63:60] == 4'd3) begin
      if (body[63:33] != 0) return result;
      result.received = body[32];
      result.granted  = body[31:16];
      result.used     = body[15:0];
      if (result.used > result.granted) return result;
      if (!result.received && result.used != 0) return result;
      result.kind = STS_OUTCOME;
    end
    if (result.kind != STS_MALFORMED_MESSAGE) begin
      if (port_recorded(result.frame)) port_checked++;
      if (port_wrong(result.frame, header[48])) result.kind = STS_WRONG_PORT_MESSAGE;
    end
    return result;
  endfunction

  // MONITOR
  logic [63:0] adv_beats[$];
  logic [63:0] sts_beats[$];

  always @(posedge clk) begin
    automatic adv_expect_t adv_head;
    automatic store_expect_t store_head;
    automatic sts_expect_t sts_head;
    automatic int observed_outcomes;
    if (!rst_n) begin
      adv_beats.delete();
      sts_beats.delete();
      adv_queue.delete();
      store_queue.delete();
      sts_queue.delete();
      port_records.delete();
      idle_expected = idle_observed;
      if (adv_tready !== 1'b0 || sts_tready !== 1'b0) fail("TREADY high in reset");
    end else begin
      // Ready follows reset, initialization and the holds with no register
      if (adv_tready !== (init_done & ~adv_hold)) fail("advance TREADY wrong");
      if (sts_tready !== (init_done & ~sts_hold)) fail("status TREADY wrong");
      if ($isunknown(event_ingest)) fail("unknown event vector");

      for (int k = 0; k < EVENTS; k++) begin
        if (event_ingest[k]) count_observed[k]++;
      end
      if (event_ingest[EV_IDLE_DROP]) idle_observed++;

      // Validation outcomes leave in acceptance order
      observed_outcomes = event_ingest[EV_ADV_MALFORMED] + event_ingest[EV_ADV_UNKNOWN] +
          event_ingest[EV_ADV_ONU_MISMATCH] + event_ingest[EV_ADV_ONU_INACTIVE] + conv_in_valid;
      if (observed_outcomes > 1) fail("two validation outcomes in one cycle");
      if (observed_outcomes == 1) begin
        if (adv_queue.size() == 0) begin
          fail("advance outcome with no report pending");
        end else begin
          adv_head = adv_queue.pop_front();
          case (adv_head.outcome)
            OUT_MALFORMED: if (!event_ingest[EV_ADV_MALFORMED]) fail("expected ADV_MALFORMED");
            OUT_UNKNOWN: if (!event_ingest[EV_ADV_UNKNOWN]) fail("expected ADV_UNKNOWN");
            OUT_MISMATCH: if (!event_ingest[EV_ADV_ONU_MISMATCH]) fail("expected ADV_ONU_MISMATCH");
            OUT_INACTIVE: if (!event_ingest[EV_ADV_ONU_INACTIVE]) fail("expected ADV_ONU_INACTIVE");
            default: begin
              if (!conv_in_valid) begin
                fail("expected a conversion");
              end else begin
                if (conv_in_arrival !== adv_head.arrival || conv_in_onu !== adv_head.onu ||
                    conv_in_meta[15:0] !== adv_head.bytes || conv_in_meta[20:16] !== adv_head.index ||
                    conv_in_meta[24:21] !== adv_head.generation)
                  fail($sformatf(
                       "conversion input %h onu %0d meta %h, expected %h onu %0d index %0d",
                       conv_in_arrival,
                       conv_in_onu,
                       conv_in_meta,
                       adv_head.arrival,
                       adv_head.onu,
                       adv_head.index
                       ));
                converted++;
                begin
                  automatic conv_t c = stub_convert(adv_head.arrival, 32'd0);
                  store_head.late       = (c.klass == 2'd1);
                  store_head.window_out = (c.klass == 2'd2);
                  store_head.frame      = c.frame;
                  store_head.word       = c.word;
                  store_head.index      = adv_head.index;
                  store_head.bytes      = adv_head.bytes;
                  store_head.generation = adv_head.generation;
                  store_queue.push_back(store_head);
                end
              end
            end
          endcase
        end
      end

      // Window outcomes
      if (store_write_valid && event_ingest[EV_ADV_OUT_OF_WINDOW])
        fail("store write and drop together");
      if (store_write_valid || event_ingest[EV_ADV_OUT_OF_WINDOW]) begin
        if (store_queue.size() == 0) begin
          fail("store outcome with no conversion pending");
        end else begin
          store_head = store_queue.pop_front();
          if (store_head.window_out) begin
            if (!event_ingest[EV_ADV_OUT_OF_WINDOW]) fail("expected ADV_OUT_OF_WINDOW");
          end else if (!store_write_valid) begin
            fail("expected a store write");
          end else begin
            stored++;
            if (store_write_frame !== store_head.frame || store_write_word !== store_head.word ||
                store_write_index !== store_head.index || store_write_bytes !== store_head.bytes ||
                store_write_late !== store_head.late ||
                store_write_generation !== store_head.generation)
              fail($sformatf(
                   "store write frame %0d word %0d index %0d bytes %0d late %0b gen %0d",
                   store_write_frame,
                   store_write_word,
                   store_write_index,
                   store_write_bytes,
                   store_write_late,
                   store_write_generation
                   ));
            if (event_ingest[EV_ADV_LATE] !== store_head.late) fail("ADV_LATE mismatch");
          end
        end
      end else if (event_ingest[EV_ADV_LATE]) begin
        fail("ADV_LATE without a store write");
      end

      // Status stream outcomes
      if (status_valid + outcome_valid + event_ingest[EV_STS_MALFORMED] +
          event_ingest[EV_STS_WRONG_PORT] > 1)
        fail("two status outcomes in one cycle");
      if (status_valid || outcome_valid || event_ingest[EV_STS_MALFORMED] ||
          event_ingest[EV_STS_WRONG_PORT]) begin
        if (sts_queue.size() == 0) begin
          fail("status outcome with no message pending");
        end else begin
          sts_head = sts_queue.pop_front();
          case (sts_head.kind)
            STS_STATUS: begin
              statuses++;
              if (!status_valid || status_index !== sts_head.tag[15:7] ||
                  status_frame !== sts_head.frame || status_occupancy !== sts_head.occupancy)
                fail("status report mismatch");
            end
            STS_OUTCOME: begin
              outcomes++;
              if (!outcome_valid || outcome_index !== sts_head.tag[15:7] ||
                  outcome_slot !== sts_head.tag[6:0] || outcome_frame !== sts_head.frame ||
                  outcome_received !== sts_head.received || outcome_granted !== sts_head.granted ||
                  outcome_used !== sts_head.used)
                fail("outcome mismatch");
            end
            STS_WRONG_PORT_MESSAGE: begin
              wrong_ports++;
              if (!event_ingest[EV_STS_WRONG_PORT])
                fail($sformatf("expected STS_WRONG_PORT for frame %0d", sts_head.frame));
            end
            default: if (!event_ingest[EV_STS_MALFORMED]) fail("expected STS_MALFORMED");
          endcase
        end
      end

      // Drained: no accepted report may be on its way
      if (ingest_drained === 1'b1 && (adv_queue.size() != 0 || store_queue.size() != 0))
        fail($sformatf("drained with %0d reports pending", adv_queue.size() + store_queue.size()));
      if ($isunknown(ingest_drained)) fail("drained unknown");

      // Port records, ahead of the message whose last beat meets strobe_event
      if (strobe_event) record_strobe(strobe_frame, active_port);
      else if (!running) port_records.delete();

      // Acceptance
      if (adv_tvalid && adv_tready) begin
        adv_beats.push_back(adv_tdata);
        if (adv_tlast) begin
          if (!running) begin
            idle_expected++;
          end else begin
            adv_head = check_advance(adv_beats);
            adv_queue.push_back(adv_head);
            case (adv_head.outcome)
              OUT_MALFORMED: count_expected[EV_ADV_MALFORMED]++;
              OUT_UNKNOWN: count_expected[EV_ADV_UNKNOWN]++;
              OUT_MISMATCH: count_expected[EV_ADV_ONU_MISMATCH]++;
              OUT_INACTIVE: count_expected[EV_ADV_ONU_INACTIVE]++;
              default: ;
            endcase
          end
          adv_beats.delete();
        end
      end
      if (sts_tvalid && sts_tready) begin
        sts_beats.push_back(sts_tdata);
        if (sts_tlast) begin
          if (!running) begin
            idle_expected++;
          end else begin
            sts_head = check_status(sts_beats);
            sts_queue.push_back(sts_head);
            if (sts_head.kind == STS_MALFORMED_MESSAGE) count_expected[EV_STS_MALFORMED]++;
            if (sts_head.kind == STS_WRONG_PORT_MESSAGE) count_expected[EV_STS_WRONG_PORT]++;
          end
          sts_beats.delete();
        end
      end
    end
  end

  // CONFIGURATION
  task automatic randomize_config();
    logic [13:0] used_ids[$];
    logic [13:0] id;
    for (int o = 0; o < ONUS; o++) cfg_onu_active[o] = ($urandom_range(0, 9) != 0);
    for (int i = 0; i < FH_ALLOCS; i++) begin
      cfg_fh_enable[i] = ($urandom_range(0, 3) != 0);
      do begin
        id = 14'($urandom_range(0, 600));
      end while (cfg_fh_enable[i] && (id inside {used_ids}));
      if (cfg_fh_enable[i]) used_ids.push_back(id);
      cfg_fh_alloc_id[i*14+:14] = id;
      cfg_fh_onu[i*8+:8] = 8'($urandom_range(0, ONUS - 1));
      cfg_fh_generation[i*4+:4] = 4'($urandom);
    end
  endtask

  // STIMULUS
  int adv_sent = 0;
  int sts_sent = 0;
  bit quiet = 1'b0;
  bit stop = 1'b0;
  int adv_gap = 2;
  int sts_gap = 2;

  function automatic logic [63:0] arrival_value();
    logic [63:0] value = {$urandom, $urandom};
    case ($urandom_range(
        0, 9
    ))
      0: value[63:62] = 2'd1;
      1: value[63:62] = 2'd2 + 2'($urandom_range(0, 1));
      default: value[63:62] = 2'd0;
    endcase
    return value;
  endfunction

  task automatic make_advance(output logic [63:0] beats[$]);
    logic [63:0] header;
    int kind;
    int entry;
    beats.delete();
    header = '0;
    header[63:60] = 4'd1;
    header[15:0] = 16'($urandom_range(1, 65535));
    entry = $urandom_range(0, FH_ALLOCS - 1);
    header[45:32] = cfg_fh_alloc_id[entry*14+:14];
    header[55:48] = cfg_fh_onu[entry*8+:8];
    kind = $urandom_range(0, 19);
    case (kind)
      0: header[45:32] = 14'($urandom_range(601, 16383));
      1: header[55:48] = 8'($urandom_range(0, ONUS - 1));
      2: header[63:60] = 4'($urandom_range(2, 15));
      3: begin
        case ($urandom_range(
            0, 2
        ))
          0: header[56+$urandom_range(0, 3)] = 1'b1;
          1: header[46+$urandom_range(0, 1)] = 1'b1;
          default: header[16+$urandom_range(0, 15)] = 1'b1;
        endcase
      end
      4: header[15:0] = 16'd0;
      5:
      if (ONUS < 256)
        header[55:48] = ($urandom_range(0, 1) == 0) ? 8'(ONUS) : 8'($urandom_range(ONUS, 255));
      6: header[15:0] = ($urandom_range(0, 1) == 0) ? 16'd1 : 16'hFFFF;
      default: ;
    endcase
    case ($urandom_range(
        0, 24
    ))
      0: beats.push_back(header);
      1: begin
        beats.push_back(arrival_value());
        beats.push_back(arrival_value());
        beats.push_back(header);
      end
      2: begin
        repeat ($urandom_range(3, 6)) beats.push_back(arrival_value());
        beats.push_back(header);
      end
      default: begin
        beats.push_back(arrival_value());
        beats.push_back(header);
      end
    endcase
  endtask

  // Frames of recent strobes, which status messages name half of the time
  logic [31:0] recent_frames[$];

  task automatic make_status(output logic [63:0] beats[$]);
    logic [63:0] header;
    logic [63:0] body;
    beats.delete();
    header = {$urandom, $urandom};
    header[59:49] = '0;
    if (recent_frames.size() != 0 && $urandom_range(0, 1) == 0)
      header[31:0] = recent_frames[$urandom_range(0, recent_frames.size()-1)];
    header[63:60] = ($urandom_range(0, 1) == 0) ? 4'd2 : 4'd3;
    body = '0;
    if (header[63:60] == 4'd2) begin
      body[23:0] = 24'($urandom);
    end else begin
      body[31:16] = ($urandom_range(0, 7) == 0) ? 16'd0 : 16'($urandom);
      body[32] = ($urandom_range(0, 3) != 0);
      case ($urandom_range(
          0, 3
      ))
        0: body[15:0] = body[31:16];
        1: body[15:0] = 16'd0;
        default: body[15:0] = 16'($urandom_range(0, body[31:16]));
      endcase
      if (!body[32]) body[15:0] = 16'd0;
    end
    case ($urandom_range(
        0, 19
    ))
      0:
      header[63:60] = ($urandom_range(0, 1) == 0) ? 4'($urandom_range(0, 1)) :
          4'($urandom_range(4, 15));
      1: header[49+$urandom_range(0, 10)] = 1'b1;
      2: body[33+$urandom_range(0, 30)] = 1'b1;
      3: if (header[63:60] == 4'd2) body[24+$urandom_range(0, 8)] = 1'b1;
      4:
      if (header[63:60] == 4'd3) begin
        body[31:16] = 16'($urandom_range(0, 65534));
        body[15:0]  = body[31:16] + 16'($urandom_range(1, 65535 - body[31:16]));
      end
      5:
      if (header[63:60] == 4'd3) begin
        body[32] = 1'b0;
        body[15:0] = 16'($urandom_range(1, 65535));
        body[31:16] = 16'hFFFF;
      end
      default: ;
    endcase
    case ($urandom_range(
        0, 24
    ))
      0: beats.push_back(header);
      1: begin
        beats.push_back(header);
        beats.push_back(body);
        beats.push_back(body);
      end
      default: begin
        beats.push_back(header);
        beats.push_back(body);
      end
    endcase
  endtask

  task automatic send_advance();
    logic [63:0] beats[$];
    make_advance(beats);
    for (int i = 0; i < beats.size(); i++) begin
      while ($urandom_range(0, 99) < adv_gap) @(negedge clk);
      adv_tvalid = 1'b1;
      adv_tdata  = beats[i];
      adv_tlast  = (i == beats.size() - 1);
      @(posedge clk);
      while (!(adv_tready === 1'b1 && rst_n)) @(posedge clk);
      @(negedge clk);
      adv_tvalid = 1'b0;
      adv_tdata  = {$urandom, $urandom};
    end
    adv_sent++;
  endtask

  task automatic send_status();
    logic [63:0] beats[$];
    make_status(beats);
    for (int i = 0; i < beats.size(); i++) begin
      while ($urandom_range(0, 99) < sts_gap) @(negedge clk);
      sts_tvalid = 1'b1;
      sts_tdata  = beats[i];
      sts_tlast  = (i == beats.size() - 1);
      @(posedge clk);
      while (!(sts_tready === 1'b1 && rst_n)) @(posedge clk);
      @(negedge clk);
      sts_tvalid = 1'b0;
      sts_tdata  = {$urandom, $urandom};
    end
    sts_sent++;
  endtask

  // STROBES
  // A strobe takes the next frame number, now and then a resync or a
  // repeated one, and the port toggles at a few of them.
  logic [31:0] next_strobe_frame = 32'd1000;

  task automatic pulse_strobe(logic [31:0] frame, logic port);
    strobe_event = 1'b1;
    strobe_frame = frame;
    active_port  = port;
    recent_frames.push_front(frame);
    if (recent_frames.size() > PORT_RECORDS + 3) void'(recent_frames.pop_back());
    @(negedge clk);
    strobe_event = 1'b0;
    active_port  = 1'($urandom);
  endtask

  logic strobe_frame_port = 1'b0;

  task automatic random_strobe();
    logic [31:0] frame;
    logic port;
    case ($urandom_range(
        0, 9
    ))
      0: frame = next_strobe_frame + 32'($urandom_range(1, 20));
      1: frame = next_strobe_frame - 32'($urandom_range(1, 3));
      default: frame = next_strobe_frame;
    endcase
    next_strobe_frame = frame + 32'd1;
    port = ($urandom_range(0, 3) == 0) ? ~strobe_frame_port : strobe_frame_port;
    strobe_frame_port = port;
    pulse_strobe(frame, port);
  endtask

  // Strobes at no particular cycle, to meet message ends and first beats
  task automatic drive_free_strobes();
    forever begin
      repeat ($urandom_range(1, 60)) @(negedge clk);
      if (quiet || !running) continue;
      random_strobe();
    end
  endtask

  // Holds come and go as at strobes, each hold opened by a strobe. The table
  // changes only while the advance stream is held and the pipeline is
  // drained, as at a switch.
  task automatic drive_frame_state();
    int hold_length;
    forever begin
      repeat ($urandom_range(20, 300)) @(negedge clk);
      if (quiet) continue;
      if (running) random_strobe();
      adv_hold = 1'b1;
      sts_hold = 1'b1;
      hold_length = $urandom_range(1, 40);
      repeat (hold_length) @(negedge clk);
      if (ingest_drained && $urandom_range(0, 2) == 0) randomize_config();
      if (running ? ($urandom_range(0, 19) == 0) : ($urandom_range(0, 1) == 0)) running = ~running;
      @(negedge clk);
      adv_hold = 1'b0;
      repeat ($urandom_range(0, 20)) @(negedge clk);
      sts_hold = 1'b0;
    end
  endtask

  task automatic wait_quiet();
    int waited = 0;
    quiet = 1'b1;
    @(negedge clk);
    adv_hold = 1'b0;
    sts_hold = 1'b0;
    while (!ingest_drained || adv_queue.size() != 0 || store_queue.size() != 0 ||
           sts_queue.size() != 0 || idle_observed != idle_expected) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT + 64) begin
        fail($sformatf(
             "not drained after %0d cycles: %0d %0d %0d idle %0d/%0d",
             waited,
             adv_queue.size(),
             store_queue.size(),
             sts_queue.size(),
             idle_observed,
             idle_expected
             ));
        break;
      end
    end
    quiet = 1'b0;
  endtask

  task automatic check_counts(string where);
    for (int k = 0; k < EVENTS; k++) begin
      if (k == EV_IDLE_DROP || k == EV_ADV_OUT_OF_WINDOW || k == EV_ADV_LATE) continue;
      if (count_observed[k] != count_expected[k])
        fail($sformatf(
             "%s: event %0d counted %0d, expected %0d",
             where,
             k,
             count_observed[k],
             count_expected[k]
             ));
    end
    if (idle_observed != idle_expected)
      fail($sformatf("%s: IDLE_DROP counted %0d, expected %0d", where, idle_observed, idle_expected
           ));
  endtask

  // The walk flags drop one clock into the reset, as flops do.
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    init_done = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    for (int k = 0; k < EVENTS; k++) count_expected[k] = count_observed[k];
  endtask

  // PORT CHECK CASES
  // One message at full rate: beat 0 in the first cycle and the last beat
  // in the next. A strobe, if any, has its strobe_event in the cycle at
  // strobe_offset from the last beat's (+1 puts the last beat in the strobe's
  // own cycle, before strobe_event).
  task automatic send_port_message(logic [31:0] frame, logic port, bit outcome, int strobe_offset,
                                   logic [31:0] strobe_at_frame, logic strobe_port);
    logic [63:0] header;
    logic [63:0] body;
    header = '0;
    header[63:60] = outcome ? 4'd3 : 4'd2;
    header[48] = port;
    header[47:32] = 16'($urandom);
    header[31:0] = frame;
    body = outcome ? {31'd0, 1'b1, 16'd8, 16'd5} : {40'd0, 24'($urandom)};
    for (int k = -1; k <= 2; k++) begin
      sts_tvalid = (k == 0 || k == 1);
      sts_tdata = (k == 0) ? header : body;
      sts_tlast = (k == 1);
      strobe_event = (k == 1 + strobe_offset);
      if (strobe_event) begin
        strobe_frame = strobe_at_frame;
        active_port  = strobe_port;
      end
      @(negedge clk);
    end
    strobe_event = 1'b0;
    sts_tvalid = 1'b0;
    sts_tlast = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  task automatic expect_port(string name, logic [31:0] frame, logic port, bit wrong,
                             bit outcome = 1'b0, int strobe_offset = 9,
                             logic [31:0] strobe_at_frame = '0, logic strobe_port = 1'b0);
    int drops_before = count_observed[EV_STS_WRONG_PORT];
    int passed_before = statuses + outcomes;
    send_port_message(frame, port, outcome, strobe_offset, strobe_at_frame, strobe_port);
    if (count_observed[EV_STS_WRONG_PORT] - drops_before != int'(wrong) ||
        statuses + outcomes - passed_before != int'(!wrong))
      fail($sformatf(
           "%s: frame %0d port %0d %s", name, frame, port, wrong ? "not dropped" : "not passed"));
  endtask

  task automatic port_cases();
    quiet = 1'b1;
    running = 1'b1;
    adv_hold = 1'b0;
    sts_hold = 1'b0;
    repeat (4) @(negedge clk);

    // Frames 10 onwards, the last two on port 1; frame 10 is the oldest record
    for (int k = 0; k < PORT_RECORDS; k++) pulse_strobe(32'd10 + k, k >= PORT_RECORDS - 2);
    expect_port("right port", 32'd9 + PORT_RECORDS, 1'b1, 1'b0);
    expect_port("wrong port", 32'd9 + PORT_RECORDS, 1'b0, 1'b1);
    expect_port("wrong port, outcome", 32'd9 + PORT_RECORDS, 1'b0, 1'b1, 1'b1);
    expect_port("right port, outcome", 32'd10, 1'b0, 1'b0, 1'b1);
    expect_port("oldest recorded frame", 32'd10, 1'b1, 1'b1);
    pulse_strobe(32'd10 + PORT_RECORDS, 1'b0);
    expect_port("frame out of the records", 32'd10, 1'b1, 1'b0);
    expect_port("frame never recorded", 32'd999, 1'b1, 1'b0);

    // A repeated number: the newest record of the frame decides
    pulse_strobe(32'd9 + PORT_RECORDS, 1'b0);
    expect_port("newest record, right port", 32'd9 + PORT_RECORDS, 1'b0, 1'b0);
    expect_port("newest record, wrong port", 32'd9 + PORT_RECORDS, 1'b1, 1'b1);

    // A stop forgets every record, and so does a reset
    running = 1'b0;
    repeat (3) @(negedge clk);
    running = 1'b1;
    expect_port("after a stop", 32'd9 + PORT_RECORDS, 1'b1, 1'b0);
    pulse_strobe(32'd50, 1'b1);
    expect_port("recorded after the stop", 32'd50, 1'b0, 1'b1);
    reset_dut(2);
    init_done = 1'b1;
    repeat (2) @(negedge clk);
    expect_port("after a reset", 32'd50, 1'b0, 1'b0);

    // Last beat in the strobe's own cycle: checked without that strobe
    expect_port("last beat in the strobe's cycle", 32'd20, 1'b0, 1'b0, 1'b0, 1, 32'd20, 1'b1);
    expect_port("the strobe after it", 32'd20, 1'b0, 1'b1);

    // Last beat with strobe_event, first beat with it, and before the message
    expect_port("last beat with strobe_event", 32'd21, 1'b0, 1'b1, 1'b1, 0, 32'd21, 1'b1);
    expect_port("first beat with strobe_event", 32'd22, 1'b0, 1'b1, 1'b0, -1, 32'd22, 1'b1);
    expect_port("strobe before the message", 32'd23, 1'b1, 1'b0, 1'b0, -2, 32'd23, 1'b1);

    // A strobe with the last beat that pushes the frame's only record out
    running = 1'b0;
    @(negedge clk);
    running = 1'b1;
    pulse_strobe(32'd60, 1'b1);
    for (int k = 1; k < PORT_RECORDS; k++) pulse_strobe(32'd60 + k, 1'b0);
    expect_port("oldest record, still held", 32'd60, 1'b0, 1'b1);
    expect_port("oldest record leaving with the last beat", 32'd60, 1'b0, 1'b0, 1'b0, 0, 32'd70,
                1'b0);
    quiet = 1'b0;
  endtask

  // WATCHDOG
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // TEST SEQUENCE
  initial begin
    randomize_config();
    for (int k = 0; k < EVENTS; k++) begin
      count_expected[k] = 0;
      count_observed[k] = 0;
    end

    // Reset, then beats offered from the first cycle while the walk runs
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      send_advance();
      send_status();
      begin
        repeat ($urandom_range(3, 30)) @(negedge clk);
        init_done = 1'b1;
      end
    join
    wait_quiet();
    check_counts("first messages");

    // Port records, directed
    port_cases();
    wait_quiet();
    check_counts("port cases");

    // Idle drops, both streams at once
    running = 1'b0;
    adv_gap = 0;
    sts_gap = 0;
    fork
      repeat (200) send_advance();
      repeat (200) send_status();
    join
    wait_quiet();
    check_counts("idle");

    // Random traffic with holds, table changes and running toggles
    running = 1'b1;
    adv_gap = 30;
    sts_gap = 40;
    fork
      begin : frame_state
        drive_frame_state();
      end
      begin : free_strobes
        drive_free_strobes();
      end
      begin
        fork
          repeat (MESSAGES) send_advance();
          repeat (MESSAGES / 2) send_status();
        join
        disable frame_state;
        disable free_strobes;
      end
    join
    wait_quiet();
    check_counts("random traffic");

    // Full rate, then reset in mid-traffic with beats offered in the first
    // cycle after it
    adv_gap = 0;
    sts_gap = 0;
    for (int round = 0; round < 3; round++) begin
      stop = 1'b0;
      fork
        while (!stop) send_advance();
        while (!stop) send_status();
        begin
          repeat ($urandom_range(100, 400)) @(negedge clk);
          reset_dut($urandom_range(1, 5));
          repeat ($urandom_range(0, 10)) @(negedge clk);
          init_done = 1'b1;
          repeat ($urandom_range(50, 200)) @(negedge clk);
          stop = 1'b1;
        end
      join
      wait_quiet();
      check_counts($sformatf("reset round %0d", round));
    end

    $display("advance %0d, converted %0d, stored %0d, status %0d, outcomes %0d, idle %0d",
             adv_sent, converted, stored, statuses, outcomes, idle_observed);
    $display("messages naming a recorded frame %0d, dropped for the wrong port %0d", port_checked,
             wrong_ports);
    if (wrong_ports < 20 || port_checked < 100) fail("too few port checks in the random traffic");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
