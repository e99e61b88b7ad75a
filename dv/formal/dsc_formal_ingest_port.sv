module dsc_formal_ingest_port #(
    parameter int OUTCOME_FRAMES = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic        init_done,
    input logic        running,
    input logic        sts_hold,
    input logic        strobe_event,
    input logic [31:0] strobe_frame,
    input logic        active_port
);

  localparam int RECORDS = OUTCOME_FRAMES + 1;
  localparam int AGE_W = $clog2(RECORDS + 1);

  logic        s_axis_tready;
  logic        status_valid;
  logic [ 8:0] status_index;
  logic [31:0] status_frame;
  logic [23:0] status_occupancy;
  logic        outcome_valid;
  logic [ 8:0] outcome_index;
  logic [ 6:0] outcome_slot;
  logic [31:0] outcome_frame;
  logic        outcome_received;
  logic [15:0] outcome_granted;
  logic [15:0] outcome_used;
  logic        idle_drop;
  logic        malformed_drop;
  logic        wrong_port_drop;

  dsc_ingest_sts #(
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) sts (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .init_done(init_done),
      .running(running),
      .sts_hold(sts_hold),
      .strobe_event(strobe_event),
      .strobe_copies(strobe_event),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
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
      .idle_drop(idle_drop),
      .malformed_drop(malformed_drop),
      .wrong_port_drop(wrong_port_drop)
  );

  // WATCHED FRAME
  // A frame chosen by the solver, held in a register that loads itself. The
  // harness follows the newest strobe of that frame: its port and the number
  // of strobes since, which keeps it in the records while below RECORDS.
  logic [31:0] watch_frame_reg;

  always @(posedge clk) begin
    watch_frame_reg <= watch_frame_reg;
  end

  logic             seen_reg;
  logic             seen_port_reg;
  logic [AGE_W-1:0] age_reg;

  // The records with this cycle's strobe, which a message ending now meets
  logic             seen_now;
  logic             seen_port_now;
  logic [AGE_W-1:0] age_now;

  always @* begin
    seen_now = seen_reg;
    seen_port_now = seen_port_reg;
    age_now = age_reg;
    if (strobe_event) begin
      if (strobe_frame == watch_frame_reg) begin
        seen_now = 1'b1;
        seen_port_now = active_port;
        age_now = '0;
      end else if (seen_reg) begin
        age_now = age_reg + 1'b1;
        if (age_now == AGE_W'(RECORDS)) seen_now = 1'b0;
      end
    end else if (!running) begin
      seen_now = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
      seen_port_reg <= 1'b0;
      age_reg <= '0;
    end else begin
      seen_reg <= seen_now;
      seen_port_reg <= seen_port_now;
      age_reg <= age_now;
    end
  end

  // MESSAGES
  wire         accept = s_axis_tvalid & s_axis_tready;

  logic [ 1:0] beats_reg;  // 2 for two or more
  logic        header_seen_reg;
  logic [31:0] header_frame_reg;
  logic        header_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= 2'd0;
      header_seen_reg <= 1'b0;
    end else if (accept) begin
      if (s_axis_tlast) beats_reg <= 2'd0;
      else if (beats_reg != 2'd2) beats_reg <= beats_reg + 2'd1;
      if (beats_reg == 2'd0) header_seen_reg <= 1'b1;
    end
    if (accept && beats_reg == 2'd0) begin
      header_frame_reg <= s_axis_tdata[31:0];
      header_port_reg  <= s_axis_tdata[48];
    end
  end

  // A two-beat message naming the watched frame with the other port
  logic wrong_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wrong_reg <= 1'b0;
    end else begin
      wrong_reg <= accept && s_axis_tlast && beats_reg == 2'd1 &&
          header_frame_reg == watch_frame_reg && seen_now && seen_port_now != header_port_reg;
    end
  end

  // PROPERTY
  // The harness starts from any state, so nothing is checked before the first
  // reset.
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      if (wrong_reg) begin
        assert (!status_valid);
        assert (!outcome_valid);
        assert (wrong_port_drop || idle_drop || malformed_drop);
      end
    end
  end

  // INGEST INTERNALS
  // The port records and the header's matches, and the only references into
  // the unit. The invariants below tie them to the harness so that
  // k-induction closes.
  wire [RECORDS-1:0] record_valid = sts.u_port.valid_reg;
  wire [RECORDS*32-1:0] record_frame = sts.u_port.frame_reg;
  wire [RECORDS-1:0] record_port = sts.u_port.port_reg;
  wire [RECORDS-1:0] record_match = sts.u_port.match_reg;
  wire [63:0] unit_header = sts.header_reg;
  wire [1:0] unit_beats = sts.beats_reg;

  // INVARIANTS
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      assert (unit_beats == beats_reg);
      assert (beats_reg == 2'd0 || header_seen_reg);
      if (header_seen_reg) begin
        assert (unit_header[31:0] == header_frame_reg);
        assert (unit_header[48] == header_port_reg);
        for (int k = 0; k < RECORDS; k++) begin
          assert (record_match[k] == (record_frame[k*32+:32] == header_frame_reg));
        end
      end
      assert (!seen_reg || age_reg < AGE_W'(RECORDS));
      for (int k = 0; k < RECORDS; k++) begin
        if (seen_reg && age_reg == AGE_W'(k)) begin
          assert (record_valid[k]);
          assert (record_frame[k*32+:32] == watch_frame_reg);
          assert (record_port[k] == seen_port_reg);
        end
        if (!seen_reg || AGE_W'(k) < age_reg) begin
          assert (!(record_valid[k] && record_frame[k*32+:32] == watch_frame_reg));
        end
        if (k > 0 && record_valid[k]) assert (record_valid[k-1]);
      end
    end
  end

  // REACH
  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      cover (wrong_reg && wrong_port_drop);
      cover (wrong_reg && wrong_port_drop && age_reg == AGE_W'(RECORDS - 1));
    end
  end

endmodule
