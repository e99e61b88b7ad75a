module harness (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [511:0] cfg_fh_fixed_words,
    input wire [39:0] cfg_profile_overhead,
    input wire [3:0] cfg_quiet_enable,
    input wire [63:0] cfg_quiet_start,
    input wire [63:0] cfg_quiet_length,
    input wire [7:0] cfg_quiet_wavelength,
    input wire [127:0] cfg_onu_moving,
    input wire pin_hold,
    input wire [2047:0] blackout_end,
    input wire s_pin_valid,
    input wire s_pin_end,
    input wire [4:0] s_pin_index,
    input wire [3:0] s_pin_slot,
    input wire [15:0] s_pin_start,
    input wire [15:0] s_pin_words,
    input wire [15:0] s_pin_cap,
    input wire [31:0] s_pin_bytes,
    input wire [7:0] s_pin_onu,
    input wire [1:0] s_pin_profile,
    input wire [1:0] s_pin_wavelength,
    input wire [93:0] stack_read_data
);
  wire p2_covers_gold, p2_covers_gate, p3_covers_gold, p3_covers_gate, head_covers_gold, head_covers_gate;
  wire [15:0] p2_cap, p3_cap, head_cap;
  wire [16:0] p2_room;
  wire [17:0] p2_bytes, p3_bytes, head_bytes;
  wire [19:0] p2_round, p3_round, head_round;
  wire [18:0] p3_over, head_over;
  wire head_resplit, head_loaded, head_valid;
  wire [32:0] head_total, incoming_total;
  wire [33:0] head_over_sum, head_round_sum, incoming_over_sum, incoming_round_sum;

  joined core (
      .clk(clk), .rst_n(rst_n), .start(start), .spill_start({4{start}}),
      .cfg_fh_fixed_words(cfg_fh_fixed_words), .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable), .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length), .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_moving(cfg_onu_moving), .pin_hold(pin_hold), .blackout_end(blackout_end),
      .s_pin_valid(s_pin_valid), .s_pin_end(s_pin_end),
      .s_pin_index(s_pin_index), .s_pin_slot(s_pin_slot), .s_pin_start(s_pin_start),
      .s_pin_words(s_pin_words), .s_pin_cap(s_pin_cap), .s_pin_bytes(s_pin_bytes),
      .s_pin_onu(s_pin_onu), .s_pin_profile(s_pin_profile), .s_pin_wavelength(s_pin_wavelength),
      .stack_read_data(stack_read_data),
      .\head.p2_covers_reg_gold (p2_covers_gold), .\head.p2_covers_reg_gate (p2_covers_gate),
      .\head.p3_covers_reg_gold (p3_covers_gold), .\head.p3_covers_reg_gate (p3_covers_gate),
      .\head_covers_reg_gold (head_covers_gold), .\head_covers_reg_gate (head_covers_gate),
      .\head.p2_cap_reg_gold (p2_cap), .\head.p2_room_reg_gold (p2_room),
      .\head.p2_bytes_reg_gold (p2_bytes), .\head.p2_round_reg_gold (p2_round),
      .\head.p3_cap_reg_gold (p3_cap), .\head.p3_bytes_reg_gold (p3_bytes),
      .\head.p3_round_reg_gold (p3_round), .\head.p3_over_reg_gold (p3_over),
      .\head_cap_reg_gold (head_cap), .\head_bytes_reg_gold (head_bytes),
      .\head_round_reg_gold (head_round), .\head_over_reg_gold (head_over),
      .\head_resplit_reg_gold (head_resplit), .\head_valid_reg_gold (head_valid), .\spill.head_loaded_reg_gold (head_loaded),
      .\spill.head_total_reg_gold (head_total), .\spill.head_over_sum_reg_gold (head_over_sum),
      .\spill.head_round_sum_reg_gold (head_round_sum),
      .\spill.incoming_total_reg_gold (incoming_total),
      .\spill.incoming_over_sum_reg_gold (incoming_over_sum),
      .\spill.incoming_round_sum_reg_gold (incoming_round_sum)
  );

  // COVERS COPIES
  wire p2_differ = p2_covers_gold != p2_covers_gate;
  wire p3_differ = p3_covers_gold != p3_covers_gate;
  wire head_differ = head_covers_gold != head_covers_gate;

  // A head not yet split again still holds the sums of its own item.
  wire head_whole = head_differ & ~head_resplit;

  reg p3_differ_last = 1'b0;
  reg head_whole_last = 1'b0;
  reg [15:0] p3_cap_last = 16'd0;
  reg [15:0] head_cap_last = 16'd0;

  always @(posedge clk) begin
    p3_differ_last  <= p3_differ;
    head_whole_last <= head_whole;
    p3_cap_last     <= p3_cap;
    head_cap_last   <= head_cap;
  end

  // STAGE INVARIANTS
  // The copies part only where the fixed words equal the cap, so each stage
  // holds room 0 and sums taken with F = cap. The spill sums are checked
  // against the head or item they were taken from a cycle earlier.
  always @* begin
    if (p2_differ) begin
      assert (p2_covers_gold && p2_room == 17'd0);
      assert (p2_round == {2'b00, p2_bytes} + {2'b00, p2_cap, 2'b11});
    end
    if (p3_differ) begin
      assert (p3_covers_gold);
      assert (p3_round == {2'b00, p3_bytes} + {2'b00, p3_cap, 2'b11});
      assert (p3_over == {1'b0, p3_bytes});
    end
    if (head_differ) begin
      assert (head_covers_gold);
    end
    if (head_whole) begin
      assert (head_round == {2'b00, head_bytes} + {2'b00, head_cap, 2'b11});
      assert (head_over == {1'b0, head_bytes});
    end
    if (head_whole && head_valid) begin
      assert (head_loaded ? p3_differ_last && p3_cap_last == head_cap :
                            head_whole_last && head_cap_last == head_cap);
    end
    if (p3_differ_last) begin
      assert (incoming_round_sum == {1'b0, incoming_total} + {16'd0, p3_cap_last, 2'b11});
      assert (incoming_over_sum == {1'b0, incoming_total});
    end
    if (head_whole_last) begin
      assert (head_round_sum == {1'b0, head_total} + {16'd0, head_cap_last, 2'b11});
      assert (head_over_sum == {1'b0, head_total});
    end
  end
endmodule
