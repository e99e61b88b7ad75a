module m14_control #(
    parameter integer FH_ALLOCS = 32,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer STOP_W = 8,
    parameter integer QUEUE_DEPTH = 16,
    parameter integer CONTEXTS = 6,
    parameter integer QUEUE_WIDTH = 120 + FH_ALLOCS + 2 * $clog2(CONTEXTS)
) (
    input wire clk,
    input wire rst_n,
    input wire allocate_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] allocate_slot,
    input wire close_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] close_slot,
    input wire [OUTCOME_FRAMES:0] slot_valid,
    input wire [OUTCOME_FRAMES:0] outcome_slot_busy,
    input wire first_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] first_slot,
    input wire [FH_ALLOCS-1:0] first_select,
    input wire copy_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] copy_slot,
    input wire [4:0] copy_index,
    input wire list_open,
    input wire list_slot_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] list_slot,
    input wire [FH_ALLOCS-1:0] seen,
    input wire copy_early_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] copy_early_slot,
    input wire [4:0] copy_early_index,
    input wire [STOP_W-1:0] stop_step,
    input wire in_stop,
    input wire [11:0] phase_done,
    input wire [QUEUE_WIDTH-1:0] queue_storage[0:QUEUE_DEPTH],
    input wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_read_pointer,
    input wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_write_pointer,
    input wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input wire queue_head_valid,
    input wire [QUEUE_WIDTH-1:0] queue_head
);
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer PLACES = SLOTS * FH_ALLOCS;

  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // ALLOCATION GUARANTEE
  // A slot is allocated only while it is free, a slot closes only with no
  // outcome for it in the match pipeline, so a free slot is never busy.
  integer slot;
  always @* begin
    if (rst_n && reset_seen) begin
      assert (!(allocate_valid && slot_valid[allocate_slot]));
      assert (!(close_valid && outcome_slot_busy[close_slot]));
      for (slot = 0; slot <= OUTCOME_FRAMES; slot = slot + 1) begin
        if (!slot_valid[slot]) assert (!outcome_slot_busy[slot]);
      end
      assert (!(allocate_valid && outcome_slot_busy[allocate_slot]));
    end
  end

  // COPY GUARANTEE
  // An entry of a slot waits for its first record from the slot's
  // allocation on, and a copy to it comes only after that record.
  reg [PLACES-1:0] unrecorded;

  integer place;
  always @(posedge clk) begin
    for (place = 0; place < PLACES; place = place + 1) begin
      if (!rst_n) begin
        unrecorded[place] <= 1'b0;
      end else if (first_valid && first_slot == place / FH_ALLOCS && first_select[place%FH_ALLOCS]) begin
        unrecorded[place] <= 1'b0;
      end else if (allocate_valid && allocate_slot == place / FH_ALLOCS) begin
        unrecorded[place] <= 1'b1;
      end
    end
  end

  wire [PLACES-1:0] copy_place = {{(PLACES - 1) {1'b0}}, 1'b1} << (copy_slot * FH_ALLOCS + copy_index);
  wire [PLACES-1:0] early_place = {{(PLACES - 1) {1'b0}}, 1'b1} <<
      (copy_early_slot * FH_ALLOCS + copy_early_index);
  wire [PLACES-1:0] first_place = first_valid ? {{((SLOTS - 1) * FH_ALLOCS){1'b0}}, first_select} <<
      (first_slot * FH_ALLOCS) : {PLACES{1'b0}};
  wire [PLACES-1:0] list_places = {{((SLOTS - 1) * FH_ALLOCS){1'b0}}, seen} << (list_slot * FH_ALLOCS);

  always @* begin
    if (rst_n && reset_seen) begin
      if (copy_valid) begin
        assert (copy_slot < SLOTS && copy_index < FH_ALLOCS && slot_valid[copy_slot]);
        assert (!(|(copy_place & unrecorded & ~first_place)));
        assert (!(allocate_valid && allocate_slot == copy_slot));
      end

      // the copy pipe and the list hold only recorded entries of live slots
      if (copy_early_valid) begin
        assert (copy_early_slot < SLOTS && copy_early_index < FH_ALLOCS &&
                slot_valid[copy_early_slot]);
        assert (!(|(early_place & unrecorded)));
      end
      if (list_open && list_slot_valid && stop_step == {STOP_W{1'b0}}) begin
        assert (list_slot < SLOTS && slot_valid[list_slot]);
        assert (!(|(list_places & unrecorded)));
      end
    end
  end

  // QUEUED EVENTS AND PHASES
  // A list event carries its entry index twice, once decoded, and the
  // phases of the head agree with the list and stop state.
  localparam integer EVENT_SENT = 0;
  localparam integer EVENT_INDEX_LSB = 2;
  localparam integer EVENT_STOP = 112;
  localparam integer EVENT_ENTRY_LSB = 113;

  function consistent;
    input [QUEUE_WIDTH-1:0] event_bits;
    begin
      consistent = event_bits[EVENT_ENTRY_LSB+:FH_ALLOCS] == (event_bits[EVENT_SENT] ?
          ({{(FH_ALLOCS - 1) {1'b0}}, 1'b1} << event_bits[EVENT_INDEX_LSB+:5]) : {FH_ALLOCS{1'b0}}) &&
          (!event_bits[EVENT_SENT] || event_bits[EVENT_INDEX_LSB+:5] < FH_ALLOCS) &&
          !(event_bits[EVENT_SENT] && event_bits[EVENT_STOP]);
    end
  endfunction

  integer k;
  always @* begin
    if (rst_n && reset_seen) begin
      assert (queue_count <= QUEUE_DEPTH);
      assert (queue_read_pointer <= QUEUE_DEPTH && queue_write_pointer <= QUEUE_DEPTH);
      assert (queue_write_pointer == (queue_read_pointer + queue_count) % (QUEUE_DEPTH + 1));
      if (queue_head_valid) assert (consistent(queue_head));
      if (!queue_head_valid) assert (phase_done == 12'd0);
      if (queue_head_valid && queue_head[EVENT_SENT] && phase_done[0] && !phase_done[1]) assert (list_open);
      if (stop_step != {STOP_W{1'b0}}) assert (queue_head_valid && queue_head[EVENT_STOP] && in_stop);
      for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
        if (k < queue_count) assert (consistent(queue_storage[(queue_read_pointer+k)%(QUEUE_DEPTH+1)]));
      end
    end
  end
endmodule

bind dsc_ledger m14_control #(
    .FH_ALLOCS(FH_ALLOCS),
    .OUTCOME_FRAMES(OUTCOME_FRAMES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .CONTEXTS(CONTEXTS)
) control_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .allocate_valid   (allocate_valid),
    .allocate_slot    (allocate_slot),
    .close_valid      (close_valid),
    .close_slot       (close_slot),
    .slot_valid       (slot_valid),
    .outcome_slot_busy(outcome_slot_busy),
    .first_valid      (first_valid),
    .first_slot       (first_slot),
    .first_select     (first_select),
    .copy_valid       (copy_valid),
    .copy_slot        (copy_slot),
    .copy_index       (copy_index),
    .list_open        (u_control.list_open_reg),
    .list_slot_valid  (u_control.list_slot_valid_reg),
    .list_slot        (u_control.list_slot_reg),
    .seen             (u_control.seen_reg),
    .copy_early_valid (u_copy.copy1_valid_reg),
    .copy_early_slot  (u_copy.copy1_slot_reg),
    .copy_early_index (u_copy.copy1_index_reg),
    .stop_step        (u_control.stop_step_reg),
    .in_stop          (u_control.in_stop),
    .phase_done       (u_control.phase_done_reg),
    .queue_storage    (u_intake.u_queue.storage),
    .queue_read_pointer(u_intake.u_queue.read_pointer_reg),
    .queue_write_pointer(u_intake.u_queue.write_pointer_reg),
    .queue_count      (u_intake.u_queue.count_reg),
    .queue_head_valid (u_intake.u_queue.head_valid_reg),
    .queue_head       (u_intake.u_queue.head_reg)
);

