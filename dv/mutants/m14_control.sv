module m14_control #(
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire allocate_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] allocate_slot,
    input wire close_valid,
    input wire [$clog2(OUTCOME_FRAMES+1)-1:0] close_slot,
    input wire [OUTCOME_FRAMES:0] slot_valid,
    input wire [OUTCOME_FRAMES:0] outcome_slot_busy
);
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
endmodule

bind dsc_ledger m14_control #(.OUTCOME_FRAMES(OUTCOME_FRAMES)) control_check (.*);
