module dsc_formal_ledger #(
    parameter int FH_ALLOCS = 2,
    parameter int MAX_SPLITS = 2,
    parameter int OUTCOME_FRAMES = 1,
    parameter int CONTEXTS = 4,
    parameter int QUEUE_DEPTH = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    running,
    input logic                    build_start,
    input logic [            31:0] build_frame,
    input logic                    build_done,
    input logic                    strobe_event,
    input logic [            31:0] strobe_frame,
    input logic                    switch_grant,
    input logic [FH_ALLOCS*24-1:0] cfg_fh_regrant_bound,
    input logic [   FH_ALLOCS-1:0] cfg_fh_flush,
    input logic                    ledger_report_valid,
    input logic [             4:0] ledger_report_index,
    input logic [            15:0] ledger_report_bytes,
    input logic                    ledger_flush_valid,
    input logic [             4:0] ledger_flush_index,
    input logic [            31:0] ledger_flush_bytes,
    input logic                    scheduled_valid,
    input logic [             4:0] scheduled_index,
    input logic [             3:0] scheduled_slot,
    input logic [            31:0] scheduled_bytes,
    input logic                    sent_valid,
    input logic [            31:0] sent_frame,
    input logic [            15:0] sent_tag,
    input logic [             7:0] sent_flags,
    input logic                    list_done,
    input logic [            31:0] list_frame,
    input logic [             1:0] list_source,
    input logic                    build_discard,
    input logic                    discard_passed,
    input logic                    list_choice_valid,
    input logic [            31:0] list_choice_frame,
    input logic [             1:0] list_choice_source,
    input logic                    outcome_valid,
    input logic [             8:0] outcome_index,
    input logic [             6:0] outcome_slot,
    input logic [            31:0] outcome_frame,
    input logic                    outcome_received,
    input logic [            15:0] outcome_used
);

  localparam int SLOTS = OUTCOME_FRAMES + 1;
  localparam int MATCH_LATENCY = 4;  // outcome_valid to its drop events

  logic [FH_ALLOCS*32-1:0] regrant_bytes;
  logic                    readout_ack;
  logic [            31:0] readout_data;
  logic [            22:0] event_ledger;
  logic                    init_done_ledger;
  logic                    sent_ready;

  localparam int RUN_COPIES = (FH_ALLOCS < 4) ? FH_ALLOCS : 4;

  dsc_ledger #(
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .CONTEXTS      (CONTEXTS),
      .QUEUE_DEPTH   (QUEUE_DEPTH),
      .RUN_COPIES    (RUN_COPIES)
  ) ledger (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done_ledger    (init_done_ledger),
      .running             ({RUN_COPIES{running}}),
      .build_start         ({(CONTEXTS + 1) {build_start}}),
      .build_frame         (build_frame),
      .build_done          (build_done),
      .strobe_event        (strobe_event),
      .strobe_frame        (strobe_frame),
      .switch_grant        (switch_grant),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_flush        (cfg_fh_flush),
      .ledger_report_valid (ledger_report_valid),
      .ledger_report_index (ledger_report_index),
      .ledger_report_bytes (ledger_report_bytes),
      .ledger_flush_valid  (ledger_flush_valid),
      .ledger_flush_index  (ledger_flush_index),
      .ledger_flush_bytes  (ledger_flush_bytes),
      .splitter_carry_valid(1'b0),
      .splitter_carry_index(5'd0),
      .splitter_carry_bytes(32'd0),
      .packer_carry_valid  (1'b0),
      .packer_carry_index  (5'd0),
      .packer_carry_bytes  (32'd0),
      .scheduled_valid     (scheduled_valid),
      .scheduled_index     (scheduled_index),
      .scheduled_slot      (scheduled_slot),
      .scheduled_bytes     (scheduled_bytes),
      .sent_valid          (sent_valid),
      .sent_frame          (sent_frame),
      .sent_tag            (sent_tag),
      .sent_flags          (sent_flags),
      .list_done           (list_done),
      .list_frame          (list_frame),
      .list_source         (list_source),
      .build_discard       (build_discard),
      .discard_passed      (discard_passed),
      .sent_ready          (sent_ready),
      .list_choice_valid   (list_choice_valid),
      .list_choice_frame   (list_choice_frame),
      .list_choice_source  (list_choice_source),
      .outcome_valid       (outcome_valid),
      .outcome_index       (outcome_index),
      .outcome_slot        (outcome_slot),
      .outcome_frame       (outcome_frame),
      .outcome_received    (outcome_received),
      .outcome_used        (outcome_used),
      .regrant_bytes       (regrant_bytes),
      .readout_request     (1'b0),
      .readout_address     (16'd0),
      .readout_ack         (readout_ack),
      .readout_data        (readout_data),
      .event_ledger        (event_ledger)
  );

  // LEDGER INTERNALS
  // The accounts and the ledger's own byte places. Every reference into the
  // ledger is made here.
  wire [FH_ALLOCS*32-1:0] reported = ledger.reported_flat;
  wire [FH_ALLOCS*32-1:0] delivered = ledger.delivered_flat;
  wire [FH_ALLOCS*32-1:0] flushed_bank = ledger.flushed_bank_flat;
  wire [FH_ALLOCS*32-1:0] flushed_own = ledger.flushed_own_flat;
  wire [FH_ALLOCS*32-1:0] backlog = ledger.backlog_flat;
  wire [CONTEXTS*FH_ALLOCS*18-1:0] scheduled_totals = ledger.scheduled_totals;
  wire [SLOTS*FH_ALLOCS*18-1:0] exposure_remaining = ledger.exposure_remaining;
  wire delivered_valid = ledger.delivered_valid;
  wire [4:0] delivered_index = ledger.delivered_index;
  wire [17:0] delivered_bytes = ledger.delivered_bytes;
  wire closed_valid = ledger.closed_valid;
  wire [4:0] closed_index = ledger.closed_index;
  wire [17:0] closed_bytes = ledger.closed_bytes;
  wire [FH_ALLOCS*2*18-1:0] moving = ledger.moving_flat;
  wire [FH_ALLOCS*2*18-1:0] closing = ledger.closing_flat;
  wire context_free = ledger.u_builds.free_found;
  wire [CONTEXTS*2-1:0] context_state = ledger.context_state;
  wire [CONTEXTS-1:0] building_select = ledger.u_builds.building_select_reg;
  wire building_valid = ledger.u_builds.building_valid_reg;
  wire looked_found = ledger.u_control.looked_reg && ledger.u_control.found_reg;
  wire [$clog2(CONTEXTS)-1:0] looked_target = ledger.u_control.target_reg;
  wire [$clog2(CONTEXTS)-1:0] building_context = ledger.u_builds.building_context_reg;
  wire [FH_ALLOCS*18-1:0] leaving_backlog = ledger.exposure_backlog | ledger.control_backlog;
  wire [FH_ALLOCS*18-1:0] leaving_flush = ledger.exposure_flush | ledger.control_flush;
  wire [FH_ALLOCS-1:0] report_select = ledger.report_select_reg;
  wire [15:0] report_held = ledger.report_bytes_reg;
  wire [FH_ALLOCS-1:0] bank_flush_select = ledger.bank_flush_select_reg;
  wire [31:0] bank_flush_held = ledger.bank_flush_bytes_reg;
  wire [FH_ALLOCS-1:0] scheduled_select = ledger.scheduled_select_reg;
  wire [17:0] scheduled_held = ledger.scheduled_bytes_reg;

  // START
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire active = reset_seen_reg && rst_n;

  // CONTRACT HISTORY
  logic       building_reg;
  logic       sent_last_reg;
  logic       outcome_last_reg;
  logic [3:0] since_outcome_reg;
  logic [FH_ALLOCS*18-1:0] build_bytes_reg;
  logic       strobe_seen_reg;
  logic       strobe_old_reg;  // the strobe came two cycles ago or earlier
  logic [31:0] strobe_frame_reg;
  logic       list_ended_reg;
  logic       choice_seen_reg;
  logic       choice_old_reg;  // the choice came two cycles ago or earlier
  logic [1:0] choice_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      building_reg      <= 1'b0;
      sent_last_reg     <= 1'b0;
      outcome_last_reg  <= 1'b0;
      since_outcome_reg <= 4'd15;
      build_bytes_reg   <= '0;
      strobe_seen_reg   <= 1'b0;
      strobe_old_reg    <= 1'b0;
      list_ended_reg    <= 1'b0;
      choice_seen_reg   <= 1'b0;
      choice_old_reg    <= 1'b0;
    end else begin
      if (strobe_event) begin
        strobe_seen_reg  <= 1'b1;
        strobe_frame_reg <= strobe_frame;
      end
      strobe_old_reg <= strobe_seen_reg;
      if (list_choice_valid) begin
        choice_seen_reg   <= 1'b1;
        choice_source_reg <= list_choice_source;
      end
      choice_old_reg <= choice_seen_reg;
      if (list_done) list_ended_reg <= 1'b1;
      if (build_start) building_reg <= 1'b1;
      else if (build_done) building_reg <= 1'b0;
      sent_last_reg    <= sent_valid;
      outcome_last_reg <= outcome_valid;
      if (outcome_valid) since_outcome_reg <= 4'd1;
      else if (since_outcome_reg != 4'd15) since_outcome_reg <= since_outcome_reg + 4'd1;
      for (int i = 0; i < FH_ALLOCS; i++) begin
        if (build_start) build_bytes_reg[i*18+:18] <= '0;
        else if (scheduled_valid && scheduled_index == i)
          build_bytes_reg[i*18+:18] <= build_bytes_reg[i*18+:18] + scheduled_bytes[17:0];
      end
    end
  end

  logic [1:0] start_stage_reg;
  logic start_seen_reg;  // the regrant is written two cycles after build_start

  // the bound of the cycle before, which the cycle after build_start must keep
  logic [FH_ALLOCS*24-1:0] bound_last_reg;

  always @(posedge clk) bound_last_reg <= cfg_fh_regrant_bound;

  // INPUT CONTRACT
  always @* begin
    if (reset_seen_reg) begin
      // builds run one at a time, and scheduled bytes come inside a build
      assume (!(build_start && (building_reg || build_done)));
      assume (!build_done || building_reg);
      assume (!build_start || context_free);
      assume (!(build_start && |cfg_fh_flush));
      assume (!start_stage_reg[0] || cfg_fh_regrant_bound == bound_last_reg);
      assume (!scheduled_valid || (building_reg && !build_start && !build_done));
      assume (scheduled_index < FH_ALLOCS && scheduled_bytes < 32'h4_0000);
      for (int i = 0; i < FH_ALLOCS; i++) begin
        if (scheduled_valid && scheduled_index == i)
          assume ({1'b0, build_bytes_reg[i*18+:18]} + {1'b0, scheduled_bytes[17:0]} < 19'h4_0000);
      end

      // report store events name fronthaul entries
      assume (ledger_report_index < FH_ALLOCS && ledger_flush_index < FH_ALLOCS);

      // strobes come at least the minimum strobe spacing apart, so at most
      // one falls inside the depth of the proof. Its list is chosen two
      // cycles after it or later and follows the choice by two cycles or
      // more, with the strobe's frame and the choice's source. A strobe
      // chosen for no list (source 3) gets no list.
      assume (!(strobe_event && strobe_seen_reg));
      if (list_choice_valid)
        assume (strobe_old_reg && !choice_seen_reg && list_choice_frame == strobe_frame_reg);
      if (sent_valid || list_done)
        assume (choice_old_reg && choice_source_reg != 2'd3 && !list_ended_reg &&
                sent_frame == strobe_frame_reg &&
                list_frame == strobe_frame_reg && list_source == choice_source_reg &&
                sent_flags[4] == (choice_source_reg == 2'd1) &&
                (!sent_flags[0] || choice_source_reg != 2'd2));

      // two-beat messages and records
      assume (!(outcome_valid && outcome_last_reg));
      assume (!(sent_valid && sent_last_reg));
      assume (!list_done || sent_valid);
      assume (!(build_discard && list_done));

      // the emitter shows its reports only while the ledger has room for them
      assume (!(sent_valid || list_done || build_discard) || sent_ready);

      // small sizes: frame numbers below 8 and byte counts below 4,096 words
      assume (build_frame < 8 && strobe_frame < 8 && sent_frame < 8 && list_frame < 8);
      assume (outcome_frame < 8 && ledger_flush_bytes < 32'h1_0000);

      // outcomes stay clear of builds and flushes
      assume (!outcome_valid || (!building_reg && !build_start));
      assume (!build_start || since_outcome_reg >= 6);
      assume (!(|cfg_fh_flush) || since_outcome_reg >= 5);
    end
  end

  // PULSES
  // Banks, carries and spills belong to other units. The bytes they hand to
  // or take from the ledger are counted from the pulses, one cycle late as
  // in the ledger.
  logic        report_seen_reg;
  logic [ 4:0] report_entry_reg;
  logic [31:0] report_amount_reg;
  logic        flush_seen_reg;
  logic [ 4:0] flush_entry_reg;
  logic [31:0] flush_amount_reg;
  logic        schedule_seen_reg;
  logic [ 4:0] schedule_entry_reg;
  logic [31:0] schedule_amount_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_seen_reg   <= 1'b0;
      flush_seen_reg    <= 1'b0;
      schedule_seen_reg <= 1'b0;
      start_stage_reg   <= 2'b00;
      start_seen_reg    <= 1'b0;
    end else begin
      report_seen_reg     <= ledger_report_valid;
      report_entry_reg    <= ledger_report_index;
      report_amount_reg   <= {16'd0, ledger_report_bytes};
      flush_seen_reg      <= ledger_flush_valid;
      flush_entry_reg     <= ledger_flush_index;
      flush_amount_reg    <= ledger_flush_bytes;
      schedule_seen_reg   <= scheduled_valid;
      schedule_entry_reg  <= scheduled_index;
      schedule_amount_reg <= scheduled_bytes;
      start_stage_reg     <= {start_stage_reg[0], build_start};
      start_seen_reg      <= start_stage_reg[1];
    end
  end

  // CONSERVATION
  // REPORTED = DELIVERED + FLUSHED + OUTSTANDING is checked as the sum of
  // four equations, which the solvers take far more easily than the sum.
  // REPORTED and the bank flushes equal the pulses counted here. The bytes
  // scheduled so far are in the build contexts and exposures, or have left
  // them. The bytes that left are in the accounts, on their way to them,
  // or were regranted. Subtracting the last two from the first two gives
  // the conservation equation with OUTSTANDING as the checker forms it.
  logic [FH_ALLOCS*32-1:0] reported_total_reg;
  logic [FH_ALLOCS*32-1:0] bank_total_reg;
  logic [FH_ALLOCS*32-1:0] scheduled_total_reg;
  logic [FH_ALLOCS*32-1:0] regrant_total_reg;
  logic [FH_ALLOCS*32-1:0] left_total_reg;  // bytes out of contexts and exposures before this cycle
  logic [FH_ALLOCS*32-1:0] pulses;
  logic [FH_ALLOCS*32-1:0] left;
  logic [FH_ALLOCS*32-1:0] places;
  logic [FH_ALLOCS*32-1:0] accounts;

  always @* begin
    for (int i = 0; i < FH_ALLOCS; i++) begin
      pulses[i*32+:32] = ((delivered_valid && delivered_index == i) ? {14'd0, delivered_bytes} : 32'd0) +
          ((closed_valid && closed_index == i) ? {14'd0, closed_bytes} : 32'd0);
      left[i*32+:32] = left_total_reg[i*32+:32] + pulses[i*32+:32];
      places[i*32+:32] = 32'd0;
      for (int c = 0; c < CONTEXTS; c++)
        places[i*32+:32] += {14'd0, scheduled_totals[(c*FH_ALLOCS+i)*18+:18]};
      for (int k = 0; k < SLOTS; k++)
        places[i*32+:32] += {14'd0, exposure_remaining[(k*FH_ALLOCS+i)*18+:18]};
      accounts[i*32+:32] = delivered[i*32+:32] + flushed_own[i*32+:32] + backlog[i*32+:32] +
          regrant_total_reg[i*32+:32] + (start_seen_reg ? regrant_bytes[i*32+:32] : 32'd0) +
          pulses[i*32+:32];
      for (int k = 0; k < 2; k++) begin
        accounts[i*32+:32] += {14'd0, moving[(2*i+k)*18+:18]} + {14'd0, closing[(2*i+k)*18+:18]};
      end
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < FH_ALLOCS; i++) begin
      if (!rst_n) begin
        reported_total_reg[i*32+:32]  <= '0;
        bank_total_reg[i*32+:32]      <= '0;
        scheduled_total_reg[i*32+:32] <= '0;
        regrant_total_reg[i*32+:32]   <= '0;
        left_total_reg[i*32+:32]      <= '0;
      end else begin
        if (report_seen_reg && report_entry_reg == i)
          reported_total_reg[i*32+:32] <= reported_total_reg[i*32+:32] + report_amount_reg;
        if (flush_seen_reg && flush_entry_reg == i)
          bank_total_reg[i*32+:32] <= bank_total_reg[i*32+:32] + flush_amount_reg;
        if (schedule_seen_reg && schedule_entry_reg == i)
          scheduled_total_reg[i*32+:32] <= scheduled_total_reg[i*32+:32] + schedule_amount_reg;
        if (start_seen_reg)
          regrant_total_reg[i*32+:32] <= regrant_total_reg[i*32+:32] + regrant_bytes[i*32+:32];
        left_total_reg[i*32+:32] <= left[i*32+:32] + {14'd0, leaving_backlog[i*18+:18]} +
            {14'd0, leaving_flush[i*18+:18]};
      end
    end
  end

`ifndef NO_CONSERVATION
  always @(posedge clk) begin
    if (active) begin
      for (int i = 0; i < FH_ALLOCS; i++) begin
        assert (reported[i*32+:32] == reported_total_reg[i*32+:32]);
        assert (flushed_bank[i*32+:32] == bank_total_reg[i*32+:32]);
        assert (scheduled_total_reg[i*32+:32] == places[i*32+:32] + left[i*32+:32]);
        assert (left[i*32+:32] == accounts[i*32+:32]);
      end
    end
  end
`endif

  // ONE CREDIT PER OUTCOME
  // A chosen tag (frame, entry, slot) is watched. The outcome pipeline is in
  // order with a fixed latency: its drop events come MATCH_LATENCY cycles
  // after the outcome and its credit reaches DELIVERED a cycle later. Once an
  // outcome for the tag has been matched (no drop event), a later one that
  // arrives before the tag is sent again must credit nothing.
  logic [31:0] watch_frame_reg;
  logic [ 4:0] watch_index_reg;
  logic [ 3:0] watch_slot_reg;

  always @(posedge clk) begin
    watch_frame_reg <= watch_frame_reg;
    watch_index_reg <= watch_index_reg;
    watch_slot_reg  <= watch_slot_reg;
  end

  wire watch_outcome = outcome_valid && outcome_frame == watch_frame_reg &&
      outcome_index == {4'd0, watch_index_reg} && outcome_slot == {3'd0, watch_slot_reg};
  wire watch_sent = sent_valid && sent_frame == watch_frame_reg &&
      sent_tag[15:7] == {4'd0, watch_index_reg} && sent_tag[6:0] == {3'd0, watch_slot_reg};
  wire dropped = |(event_ledger & 23'h001C00);  // OUT_DUPLICATE, OUT_STALE, OUT_UNKNOWN

  // Each sending of the tag starts a new exposure. An outcome carries the
  // count of sendings seen at its arrival, and only an outcome of the same
  // count as a matched one is a repeat.
  logic [MATCH_LATENCY-1:0] watch_pipe_reg;
  logic [              7:0] sendings_reg;
  logic [              7:0] sending_pipe_reg [MATCH_LATENCY];
  logic                     matched_reg;
  logic [              7:0] matched_sending_reg;
  logic                     repeat_reg;
  logic [             31:0] delivered_before_reg;

  wire       judged = watch_pipe_reg[MATCH_LATENCY-1];
  wire [7:0] judged_sending = sending_pipe_reg[MATCH_LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_pipe_reg <= '0;
      sendings_reg   <= '0;
      matched_reg    <= 1'b0;
      repeat_reg     <= 1'b0;
    end else begin
      watch_pipe_reg <= {watch_pipe_reg[MATCH_LATENCY-2:0], watch_outcome};
      if (watch_sent) sendings_reg <= sendings_reg + 8'd1;
      repeat_reg <= judged && matched_reg && matched_sending_reg == judged_sending;
      if (judged && !dropped) begin
        matched_reg         <= 1'b1;
        matched_sending_reg <= judged_sending;
      end
    end
    sending_pipe_reg[0] <= sendings_reg + 8'(watch_sent);
    for (int k = 1; k < MATCH_LATENCY; k++) sending_pipe_reg[k] <= sending_pipe_reg[k-1];
    delivered_before_reg <= delivered[watch_index_reg*32+:32];
  end

  always @* begin
    if (reset_seen_reg) assume (watch_index_reg < FH_ALLOCS);
  end

  // REACH
  // The longest step of conservation: a list sent, an outcome credited and
  // the rest of its bytes regranted to the next build.
  logic sent_seen_reg;
  logic credited_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_seen_reg <= 1'b0;
      credited_reg  <= 1'b0;
    end else begin
      if (sent_valid) sent_seen_reg <= 1'b1;
      if (delivered_valid && delivered_bytes != 0) credited_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (active) begin
      cover (judged && !dropped);
      cover (repeat_reg);
      cover (delivered_valid);
      cover (sent_seen_reg && credited_reg && start_seen_reg && regrant_bytes[31:0] != 0);
    end
  end

  // INVARIANTS
  // The harness's own copies of the pulses agree with the ledger's input
  // registers, a free build context holds nothing and the one being filled
  // no more than the build's scheduled bytes. Each holds at every reachable
  // cycle and spares the solver the steps behind it.
`ifndef NO_CONSERVATION
  always @(posedge clk) begin
    if (active) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        for (int i = 0; i < FH_ALLOCS; i++) begin
          if (context_state[c*2+:2] == 2'd0)
            assert (scheduled_totals[(c*FH_ALLOCS+i)*18+:18] == 18'd0);
          if (building_select[c])
            assert (scheduled_totals[(c*FH_ALLOCS+i)*18+:18] <= build_bytes_reg[i*18+:18]);
        end
        assert (building_select[c] == (context_state[c*2+:2] == 2'd1));
        assert (building_select[c] == (building_valid && building_context == c));
      end
      assert (building_valid == building_reg);
      if (looked_found) assert (context_state[looked_target*2+:2] >= 2'd2);
      assert (report_seen_reg == |report_select);
      if (report_seen_reg)
        assert (report_entry_reg < FH_ALLOCS && report_select[report_entry_reg] &&
                report_amount_reg == {16'd0, report_held});
      assert (flush_seen_reg == |bank_flush_select);
      if (flush_seen_reg)
        assert (flush_entry_reg < FH_ALLOCS && bank_flush_select[flush_entry_reg] &&
                flush_amount_reg == bank_flush_held);
      assert (schedule_seen_reg == |scheduled_select);
      if (schedule_seen_reg)
        assert (schedule_entry_reg < FH_ALLOCS && scheduled_select[schedule_entry_reg] &&
                schedule_amount_reg == {14'd0, scheduled_held});
    end
  end
`endif

`ifndef NO_CREDIT
  always @(posedge clk) begin
    if (active && repeat_reg) assert (delivered[watch_index_reg*32+:32] == delivered_before_reg);
  end
`endif

endmodule
