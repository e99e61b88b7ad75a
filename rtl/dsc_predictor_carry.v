// Per-entry carries: the one a build consumes and the one it fills for the next build.

`include "dsc_widths.vh"

module dsc_predictor_carry #(
    parameter integer FH_ALLOCS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire build_start,

    // Generation changes and the disable walk
    input  wire                 switch_grant,
    input  wire [FH_ALLOCS-1:0] cfg_fh_flush,
    input  wire                 flush_request,
    output wire                 flush_busy,

    // Additions for the next build
    input wire                           drain_add_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] drain_add_index,
    input wire [`DSC_REPORT_BYTES_W-1:0] drain_add_bytes,
    input wire                           splitter_carry_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] splitter_carry_index,
    input wire [       `DSC_BYTES_W-1:0] splitter_carry_bytes,
    input wire                           packer_carry_valid,
    input wire [    `DSC_FH_INDEX_W-1:0] packer_carry_index,
    input wire [       `DSC_BYTES_W-1:0] packer_carry_bytes,

    // Carry of this build, taken by the walk
    input  wire                       take_valid,
    input  wire [`DSC_FH_INDEX_W-1:0] take_index,
    output wire [   `DSC_BYTES_W-1:0] take_bytes,
    output wire                       walk_allowed,

    // Carries flushed
    output wire                       flush_valid,
    input  wire                       flush_accept,
    output wire [`DSC_FH_INDEX_W-1:0] flush_index,
    output wire [   `DSC_BYTES_W-1:0] flush_bytes
);

  `include "dsc_defs.vh"

  localparam integer SLOTS = 2 * FH_ALLOCS;  // both banks, bank 1 in the upper half
  localparam integer POSITION_W = FH_INDEX_W + 1;  // bank and entry index
  localparam integer LAST_ENTRY_VALUE = FH_ALLOCS - 1;
  localparam [FH_INDEX_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[FH_INDEX_W-1:0];
  localparam [FH_INDEX_W-1:0] ENTRY_ONE = 1;

  integer                     bank;
  integer                     entry;
  integer                     read_slot;
  integer                     take_bank;
  integer                     take_entry;
  integer                     walk_bank;
  integer                     walk_entry;

  reg     [SLOTS*BYTES_W-1:0] carry_reg;
  reg                         next_bank_reg;  // bank filled for the next build

  // INPUT STAGE
  // The drain ends before the walk that feeds the splitter, so the drain and
  // the splitter never add in one cycle and share lane A. The bank is taken
  // here, so an addition in flight at a build start lands in the bank it
  // belongs to.
  reg                         lane_a_valid_reg;
  reg     [   POSITION_W-1:0] lane_a_slot_reg;
  reg     [      BYTES_W-1:0] lane_a_bytes_reg;
  reg                         lane_b_valid_reg;
  reg     [   POSITION_W-1:0] lane_b_slot_reg;
  reg     [      BYTES_W-1:0] lane_b_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_a_valid_reg <= 1'b0;
      lane_b_valid_reg <= 1'b0;
    end else begin
      lane_a_valid_reg <= drain_add_valid | splitter_carry_valid;
      lane_b_valid_reg <= packer_carry_valid;
    end
  end

  always @(posedge clk) begin
    if (drain_add_valid) begin
      lane_a_slot_reg  <= {next_bank_reg, drain_add_index};
      lane_a_bytes_reg <= {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, drain_add_bytes};
    end else begin
      lane_a_slot_reg  <= {next_bank_reg, splitter_carry_index};
      lane_a_bytes_reg <= splitter_carry_bytes;
    end
    lane_b_slot_reg  <= {next_bank_reg, packer_carry_index};
    lane_b_bytes_reg <= packer_carry_bytes;
  end

  // MERGE STAGE
  // Both lanes on one entry are summed here, so every later stage holds two
  // different entries. The entry is also decoded here, so the read and write
  // selects of the carry bank come from flops.
  function [SLOTS-1:0] slot_select;
    input [POSITION_W-1:0] slot;
    integer select_bank;
    integer select_entry;
    begin
      slot_select = {SLOTS{1'b0}};
      for (select_bank = 0; select_bank < 2; select_bank = select_bank + 1) begin
        for (select_entry = 0; select_entry < FH_ALLOCS; select_entry = select_entry + 1) begin
          slot_select[select_bank*FH_ALLOCS+select_entry] =
              (slot == {select_bank[0], select_entry[FH_INDEX_W-1:0]});
        end
      end
    end
  endfunction

  wire lanes_same = lane_a_valid_reg & lane_b_valid_reg & (lane_a_slot_reg == lane_b_slot_reg);
  // The lanes are summed whether or not they meet, and the compare only
  // picks the sum, so it stays off the carry chain.
  (* keep *) wire [BYTES_W-1:0] lanes_sum = lane_a_bytes_reg + lane_b_bytes_reg;
  wire [POSITION_W-1:0] merge_a_slot = lane_a_valid_reg ? lane_a_slot_reg : lane_b_slot_reg;

  reg update_a_valid_reg;
  reg [POSITION_W-1:0] update_a_slot_reg;
  reg [SLOTS-1:0] update_a_select_reg;
  reg [BYTES_W-1:0] update_a_bytes_reg;
  reg update_b_valid_reg;
  reg [POSITION_W-1:0] update_b_slot_reg;
  reg [SLOTS-1:0] update_b_select_reg;
  reg [BYTES_W-1:0] update_b_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_a_valid_reg <= 1'b0;
      update_b_valid_reg <= 1'b0;
    end else begin
      update_a_valid_reg <= lane_a_valid_reg | lane_b_valid_reg;
      update_b_valid_reg <= lane_a_valid_reg & lane_b_valid_reg & ~lanes_same;
    end
  end

  always @(posedge clk) begin
    update_a_slot_reg   <= merge_a_slot;
    update_a_select_reg <= slot_select(merge_a_slot);
    if (lanes_same) begin
      update_a_bytes_reg <= lanes_sum;
    end else if (lane_a_valid_reg) begin
      update_a_bytes_reg <= lane_a_bytes_reg;
    end else begin
      update_a_bytes_reg <= lane_b_bytes_reg;
    end
    update_b_slot_reg   <= lane_b_slot_reg;
    update_b_select_reg <= slot_select(lane_b_slot_reg);
    update_b_bytes_reg  <= lane_b_bytes_reg;
  end

  // READ STAGE
  // The read-add-write spans two cycles, so an entry may still be in the sum
  // stage when it is read again. A write in the sum stage is forwarded here;
  // one in the add stage is marked and forwarded from the sum stage next cycle.
  reg                  add_a_valid_reg;
  reg [POSITION_W-1:0] add_a_slot_reg;
  reg [     SLOTS-1:0] add_a_select_reg;
  reg [   BYTES_W-1:0] add_a_bytes_reg;
  reg [   BYTES_W-1:0] add_a_base_reg;
  reg [           1:0] add_a_forward_reg;  // base from sum lane A, sum lane B
  reg                  add_b_valid_reg;
  reg [POSITION_W-1:0] add_b_slot_reg;
  reg [     SLOTS-1:0] add_b_select_reg;
  reg [   BYTES_W-1:0] add_b_bytes_reg;
  reg [   BYTES_W-1:0] add_b_base_reg;
  reg [           1:0] add_b_forward_reg;

  reg                  sum_a_valid_reg;
  reg [POSITION_W-1:0] sum_a_slot_reg;
  reg [     SLOTS-1:0] sum_a_select_reg;
  reg [   BYTES_W-1:0] sum_a_reg;
  reg                  sum_b_valid_reg;
  reg [POSITION_W-1:0] sum_b_slot_reg;
  reg [     SLOTS-1:0] sum_b_select_reg;
  reg [   BYTES_W-1:0] sum_b_reg;
  // Copies of the sums feed the adders, so the carry bank's write loads stay
  // off the path from one add to the next.
  (* keep *)reg [   BYTES_W-1:0] sum_a_forward_reg;
  (* keep *)reg [   BYTES_W-1:0] sum_b_forward_reg;

  reg [   BYTES_W-1:0] read_a_value;
  reg [   BYTES_W-1:0] read_b_value;

  always @* begin
    read_a_value = {BYTES_W{1'b0}};
    read_b_value = {BYTES_W{1'b0}};
    for (read_slot = 0; read_slot < SLOTS; read_slot = read_slot + 1) begin
      read_a_value = read_a_value |
          ({BYTES_W{update_a_select_reg[read_slot]}} & carry_reg[read_slot*BYTES_W+:BYTES_W]);
      read_b_value = read_b_value |
          ({BYTES_W{update_b_select_reg[read_slot]}} & carry_reg[read_slot*BYTES_W+:BYTES_W]);
    end
  end

  wire a_in_sum_a = sum_a_valid_reg & (sum_a_slot_reg == update_a_slot_reg);
  wire a_in_sum_b = sum_b_valid_reg & (sum_b_slot_reg == update_a_slot_reg);
  wire b_in_sum_a = sum_a_valid_reg & (sum_a_slot_reg == update_b_slot_reg);
  wire b_in_sum_b = sum_b_valid_reg & (sum_b_slot_reg == update_b_slot_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      add_a_valid_reg <= 1'b0;
      add_b_valid_reg <= 1'b0;
    end else begin
      add_a_valid_reg <= update_a_valid_reg;
      add_b_valid_reg <= update_b_valid_reg;
    end
  end

  always @(posedge clk) begin
    add_a_slot_reg <= update_a_slot_reg;
    add_a_select_reg <= update_a_select_reg;
    add_a_bytes_reg <= update_a_bytes_reg;
    add_a_base_reg <= a_in_sum_a ? sum_a_reg : (a_in_sum_b ? sum_b_reg : read_a_value);
    add_a_forward_reg <= {
      add_a_valid_reg & (add_a_slot_reg == update_a_slot_reg),
      add_b_valid_reg & (add_b_slot_reg == update_a_slot_reg)
    };
    add_b_slot_reg <= update_b_slot_reg;
    add_b_select_reg <= update_b_select_reg;
    add_b_bytes_reg <= update_b_bytes_reg;
    add_b_base_reg <= b_in_sum_a ? sum_a_reg : (b_in_sum_b ? sum_b_reg : read_b_value);
    add_b_forward_reg <= {
      add_a_valid_reg & (add_a_slot_reg == update_b_slot_reg),
      add_b_valid_reg & (add_b_slot_reg == update_b_slot_reg)
    };
  end

  // ADD STAGE
  // Each lane adds its bytes to both sums and to its read base at once and
  // picks the result after the adders, so the forward select stays off the
  // carry chain. The sums are kept as nets, or synthesis shares one adder
  // behind the select again.
  (* keep *) wire [BYTES_W-1:0] add_a_on_sum_a = sum_a_forward_reg + add_a_bytes_reg;
  (* keep *) wire [BYTES_W-1:0] add_a_on_sum_b = sum_b_forward_reg + add_a_bytes_reg;
  (* keep *) wire [BYTES_W-1:0] add_a_on_base = add_a_base_reg + add_a_bytes_reg;
  (* keep *) wire [BYTES_W-1:0] add_b_on_sum_a = sum_a_forward_reg + add_b_bytes_reg;
  (* keep *) wire [BYTES_W-1:0] add_b_on_sum_b = sum_b_forward_reg + add_b_bytes_reg;
  (* keep *) wire [BYTES_W-1:0] add_b_on_base = add_b_base_reg + add_b_bytes_reg;
  wire [BYTES_W-1:0] sum_a_next = add_a_forward_reg[1] ? add_a_on_sum_a :
      (add_a_forward_reg[0] ? add_a_on_sum_b : add_a_on_base);
  wire [BYTES_W-1:0] sum_b_next = add_b_forward_reg[1] ? add_b_on_sum_a :
      (add_b_forward_reg[0] ? add_b_on_sum_b : add_b_on_base);

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_a_valid_reg <= 1'b0;
      sum_b_valid_reg <= 1'b0;
    end else begin
      sum_a_valid_reg <= add_a_valid_reg;
      sum_b_valid_reg <= add_b_valid_reg;
    end
  end

  always @(posedge clk) begin
    sum_a_slot_reg    <= add_a_slot_reg;
    sum_a_select_reg  <= add_a_select_reg;
    sum_a_reg         <= sum_a_next;
    sum_a_forward_reg <= sum_a_next;
    sum_b_slot_reg    <= add_b_slot_reg;
    sum_b_select_reg  <= add_b_select_reg;
    sum_b_reg         <= sum_b_next;
    sum_b_forward_reg <= sum_b_next;
  end

  // TAKE
  wire [POSITION_W-1:0] take_slot = {~next_bank_reg, take_index};
  reg  [   BYTES_W-1:0] take_value;

  always @* begin
    take_value = {BYTES_W{1'b0}};
    for (take_bank = 0; take_bank < 2; take_bank = take_bank + 1) begin
      for (take_entry = 0; take_entry < FH_ALLOCS; take_entry = take_entry + 1) begin
        if (take_slot == {take_bank[0], take_entry[FH_INDEX_W-1:0]}) begin
          take_value = carry_reg[(take_bank*FH_ALLOCS+take_entry)*BYTES_W+:BYTES_W];
        end
      end
    end
  end

  assign take_bytes = take_value;

  // The taken entry is cleared in the next cycle, so the clear decodes from
  // flops. No addition reaches the bank being taken, and the flush walk waits
  // for the clear.
  reg                  take_clear_reg;
  reg [POSITION_W-1:0] take_clear_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      take_clear_reg <= 1'b0;
    end else begin
      take_clear_reg <= take_valid;
    end
  end

  always @(posedge clk) begin
    take_clear_slot_reg <= take_slot;
  end

  // FLUSH WALK
  // Generation changes flush the carry the coming build would take, and the
  // disable walk flushes both banks. Flagged entries are visited in order and
  // each nonzero carry waits for a free cycle on the flush lane.
  reg [     SLOTS-1:0] flagged_reg;
  reg                  walking_reg;
  reg [POSITION_W-1:0] walk_position_reg;
  reg                  offer_reg;
  reg [FH_INDEX_W-1:0] offer_index_reg;
  reg [   BYTES_W-1:0] offer_bytes_reg;

  reg [     SLOTS-1:0] flag_new;

  always @* begin
    flag_new = {SLOTS{1'b0}};
    if (flush_request) begin
      flag_new = {SLOTS{1'b1}};
    end else if (switch_grant) begin
      if (next_bank_reg) begin
        flag_new = {cfg_fh_flush, {FH_ALLOCS{1'b0}}};
      end else begin
        flag_new = {{FH_ALLOCS{1'b0}}, cfg_fh_flush};
      end
    end
  end

  reg [BYTES_W-1:0] walk_value;
  reg               walk_flagged;

  always @* begin
    walk_value   = {BYTES_W{1'b0}};
    walk_flagged = 1'b0;
    for (walk_bank = 0; walk_bank < 2; walk_bank = walk_bank + 1) begin
      for (walk_entry = 0; walk_entry < FH_ALLOCS; walk_entry = walk_entry + 1) begin
        if (walk_position_reg == {walk_bank[0], walk_entry[FH_INDEX_W-1:0]}) begin
          walk_value   = carry_reg[(walk_bank*FH_ALLOCS+walk_entry)*BYTES_W+:BYTES_W];
          walk_flagged = flagged_reg[walk_bank*FH_ALLOCS+walk_entry];
        end
      end
    end
  end

  // The walk starts once no addition is in flight, and none comes later.
  wire additions_quiet = ~lane_a_valid_reg & ~lane_b_valid_reg & ~update_a_valid_reg &
      ~update_b_valid_reg & ~add_a_valid_reg & ~add_b_valid_reg & ~sum_a_valid_reg &
      ~sum_b_valid_reg & ~drain_add_valid & ~splitter_carry_valid & ~packer_carry_valid;
  wire walk_visit = walking_reg & ~offer_reg & additions_quiet & ~take_clear_reg;
  wire walk_offer = walk_visit & walk_flagged & (walk_value != {BYTES_W{1'b0}});
  wire walk_last = walk_visit & (walk_position_reg == {1'b1, LAST_ENTRY});
  wire [POSITION_W-1:0] walk_position_next = (walk_position_reg[FH_INDEX_W-1:0] == LAST_ENTRY) ?
      {1'b1, {FH_INDEX_W{1'b0}}} : {walk_position_reg[FH_INDEX_W], walk_position_reg[FH_INDEX_W-1:0] + ENTRY_ONE};

  always @(posedge clk) begin
    if (!rst_n) begin
      flagged_reg       <= {SLOTS{1'b0}};
      walking_reg       <= 1'b0;
      walk_position_reg <= {POSITION_W{1'b0}};
      offer_reg         <= 1'b0;
    end else begin
      if (flag_new != {SLOTS{1'b0}}) begin
        flagged_reg       <= flagged_reg | flag_new;
        walking_reg       <= 1'b1;
        walk_position_reg <= {POSITION_W{1'b0}};
      end else if (walk_last) begin
        walking_reg <= 1'b0;
        flagged_reg <= {SLOTS{1'b0}};
      end else if (walk_visit) begin
        walk_position_reg <= walk_position_next;
      end
      if (walk_offer) begin
        offer_reg <= 1'b1;
      end else if (flush_accept) begin
        offer_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_offer) begin
      offer_index_reg <= walk_position_reg[FH_INDEX_W-1:0];
      offer_bytes_reg <= walk_value;
    end
  end

  assign flush_valid  = offer_reg;
  assign flush_index  = offer_index_reg;
  assign flush_bytes  = offer_bytes_reg;
  assign flush_busy   = walking_reg | offer_reg | flush_request;
  assign walk_allowed = ~walking_reg & ~offer_reg & ~switch_grant & ~flush_request;

  // CARRY REGISTERS
  // An offered carry is cleared at once and waits in the offer register, so
  // the clear does not depend on the flush lane's answer.

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg     <= {(SLOTS * BYTES_W) {1'b0}};
      next_bank_reg <= 1'b0;
    end else begin
      if (build_start) begin
        next_bank_reg <= ~next_bank_reg;
      end
      for (bank = 0; bank < 2; bank = bank + 1) begin
        for (entry = 0; entry < FH_ALLOCS; entry = entry + 1) begin
          if (sum_a_valid_reg && sum_a_select_reg[bank*FH_ALLOCS+entry]) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= sum_a_reg;
          end
          if (sum_b_valid_reg && sum_b_select_reg[bank*FH_ALLOCS+entry]) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= sum_b_reg;
          end
          if (take_clear_reg && take_clear_slot_reg == {bank[0], entry[FH_INDEX_W-1:0]}) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
          end
          if (walk_offer && walk_position_reg == {bank[0], entry[FH_INDEX_W-1:0]}) begin
            carry_reg[(bank*FH_ALLOCS+entry)*BYTES_W+:BYTES_W] <= {BYTES_W{1'b0}};
          end
        end
      end
    end
  end

endmodule
