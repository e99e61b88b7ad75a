module harness #(
    parameter integer FH_ALLOCS = 4,
    parameter integer MAX_SPLITS = 4,
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire outcome_valid,
    input wire [8:0] outcome_index,
    input wire [6:0] outcome_slot,
    input wire [31:0] outcome_frame,
    input wire outcome_received,
    input wire [15:0] outcome_used,
    input wire [31:0] current_frame,
    input wire [FH_ALLOCS-1:0] generation_flush,
    input wire list_open,
    input wire [SLOT_W-1:0] list_slot,
    input wire allocate_valid,
    input wire [SLOT_W-1:0] allocate_slot,
    input wire [31:0] allocate_frame,
    input wire closing_valid,
    input wire [SLOT_W-1:0] closing_slot,
    input wire first_valid,
    input wire [SLOT_W-1:0] first_slot,
    input wire [FH_ALLOCS-1:0] first_select,
    input wire [17:0] first_bytes,
    input wire first_stale,
    input wire copy_valid,
    input wire [SLOT_W-1:0] copy_slot,
    input wire [4:0] copy_index,
    input wire [3:0] copy_tag,
    input wire [17:0] copy_bytes,
    input wire add_valid,
    input wire [SLOT_W-1:0] add_slot,
    input wire add_live,
    input wire [FH_ALLOCS-1:0] add_mask,
    input wire [FH_ALLOCS*18-1:0] add_bytes,
    input wire [FH_ALLOCS-1:0] add_stale,
    input wire check_valid,
    input wire [SLOT_W-1:0] check_slot,
    input wire close_valid,
    input wire [SLOT_W-1:0] close_slot,
    input wire close_quiet
);
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer SLOT_W = $clog2(OUTCOME_FRAMES + 1);
  localparam integer PLACES = SLOTS * FH_ALLOCS;

  wire [PLACES*MAX_SPLITS-1:0] received_gold, received_gate, sent;
  wire [PLACES-1:0] open, row_select;

  // the builds register the slot of an add as a select per entry
  wire [PLACES-1:0] add_select;
  genvar gp;

  generate
    for (gp = 0; gp < PLACES; gp = gp + 1) begin : add_place
      assign add_select[gp] = add_slot == gp / FH_ALLOCS;
    end
  endgenerate
  wire [SLOTS-1:0] slot_busy;
  wire x2_valid, x2_hit, x2_tag_ok, x3_valid;
  wire [SLOT_W-1:0] x2_slot;
  wire [4:0] x2_index;
  wire [SLOTS-1:0] x2_sent;
  wire [1:0] x3_class;

  joined core (
      .clk(clk), .rst_n(rst_n), .outcome_valid(outcome_valid), .outcome_index(outcome_index),
      .outcome_slot(outcome_slot), .outcome_frame(outcome_frame),
      .outcome_received(outcome_received), .outcome_used(outcome_used),
      .current_frame(current_frame), .generation_flush(generation_flush),
      .list_open(list_open), .list_slot(list_slot), .allocate_valid(allocate_valid),
      .allocate_slot(allocate_slot), .allocate_frame(allocate_frame),
      .closing_valid(closing_valid), .closing_slot(closing_slot), .first_valid(first_valid),
      .first_slot(first_slot), .first_select(first_select), .first_bytes(first_bytes),
      .first_stale(first_stale), .copy_valid(copy_valid), .copy_slot(copy_slot),
      .copy_index(copy_index), .copy_tag(copy_tag), .copy_bytes(copy_bytes),
      .add_valid(add_valid), .add_select(add_select), .add_live(add_live), .add_mask(add_mask),
      .add_bytes(add_bytes), .add_stale(add_stale), .check_valid(check_valid),
      .check_slot(check_slot), .close_valid(close_valid), .close_slot(close_slot),
      .close_quiet(close_quiet),
      .\received_flat_gold (received_gold), .\received_flat_gate (received_gate),
      .\sent_flat_gold (sent), .\open_flat_gold (open),
      .\outcome_slot_busy_gold (slot_busy), .\x2_valid_reg_gold (x2_valid),
      .\x2_hit_reg_gold (x2_hit), .\x2_tag_ok_reg_gold (x2_tag_ok), .\x2_slot_reg_gold (x2_slot),
      .\x2_index_reg_gold (x2_index), .\x2_sent_reg_gold (x2_sent), .\x3_valid_reg_gold (x3_valid),
      .\x3_class_reg_gold (x3_class), .\x3_row_select_reg_gold (row_select)
  );

  // CONTROL GUARANTEES
  // A slot is allocated only with no outcome for it in the match pipeline,
  // and an entry is copied to only after its first record in the slot.
  reg [PLACES-1:0] unrecorded = {PLACES{1'b0}};  // allocated, first record not yet seen

  integer place, copy_place, check_place;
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

  always @* begin
    if (rst_n && allocate_valid) begin
      assume (allocate_slot < SLOTS && !slot_busy[allocate_slot]);
    end
    for (copy_place = 0; copy_place < PLACES; copy_place = copy_place + 1) begin
      if (rst_n && copy_valid && copy_slot == copy_place / FH_ALLOCS && copy_index == copy_place % FH_ALLOCS &&
          !(first_valid && first_slot == copy_place / FH_ALLOCS && first_select[copy_place%FH_ALLOCS])) begin
        assume (!unrecorded[copy_place] && !(allocate_valid && allocate_slot == copy_place / FH_ALLOCS));
      end
    end
  end

  // RECEIVED COPIES
  // The copies part only between an allocation and the first record, while
  // nothing is sent or open and no outcome can commit to the entry.
  always @* begin
    for (check_place = 0; check_place < PLACES; check_place = check_place + 1) begin
      if (received_gold[check_place*MAX_SPLITS+:MAX_SPLITS] != received_gate[check_place*MAX_SPLITS+:MAX_SPLITS]) begin
        assert (received_gold[check_place*MAX_SPLITS+:MAX_SPLITS] == {MAX_SPLITS{1'b0}});
        assert (received_gate[check_place*MAX_SPLITS+:MAX_SPLITS] == {MAX_SPLITS{1'b1}});
        assert (sent[check_place*MAX_SPLITS+:MAX_SPLITS] == {MAX_SPLITS{1'b0}});
        assert (!open[check_place] && unrecorded[check_place]);
        assert (!(x2_valid && x2_hit && x2_tag_ok && x2_slot == check_place / FH_ALLOCS &&
                  x2_index == check_place % FH_ALLOCS && x2_sent[check_place/FH_ALLOCS]));
        assert (!(x3_valid && x3_class == 2'd0 && row_select[check_place]));
      end
    end
  end
endmodule
