// Slot start table of every fronthaul entry and the multiples of WAIT_BIN, rebuilt at each switch.
module dsc_predictor_starts #(
    parameter integer FH_ALLOCS  = 32,
    parameter integer MAX_SPLITS = 16
) (
    input wire clk,
    input wire rst_n,

    // Active configuration
    input wire                    switch_grant,
    input wire [            15:0] cfg_wait_bin,
    input wire [FH_ALLOCS*16-1:0] cfg_fh_phase,
    input wire [FH_ALLOCS*16-1:0] cfg_fh_spacing,

    output wire ready,

    // Start row of one entry, two cycles after the read
    input  wire                     read_enable,
    input  wire [              4:0] read_index,
    output wire [MAX_SPLITS*16-1:0] starts_row,

    // WAIT_BIN times 1 to 15
    output wire [15*20-1:0] multiples
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer SLOT_BITS = (MAX_SPLITS > 1) ? $clog2(MAX_SPLITS) : 0;
  localparam integer ROW_STEPS = (SLOT_BITS > 0) ? SLOT_BITS : 1;
  localparam integer STEP_W = (ROW_STEPS > 1) ? $clog2(ROW_STEPS) : 1;
  localparam integer STARTS_DEPTH = (FH_ALLOCS > 2) ? FH_ALLOCS : 2;
  localparam integer STARTS_ADDRESS_W = $clog2(STARTS_DEPTH);
  localparam integer ROW_W = MAX_SPLITS * WORD_W;
  localparam integer BIN_LIMIT = HIST_BINS - 1;
  localparam integer BIN_W = 4;
  localparam integer MULTIPLE_W = WORD_W + BIN_W;

  localparam integer LAST_ENTRY_VALUE = FH_ALLOCS - 1;
  localparam integer LAST_STEP_VALUE = ROW_STEPS - 1;
  localparam [FH_INDEX_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[FH_INDEX_W-1:0];
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_VALUE[STEP_W-1:0];
  localparam [BIN_W-1:0] LAST_MULTIPLE = BIN_LIMIT[BIN_W-1:0];

  integer                        lane;
  integer                        lane_step;
  integer                        table_entry;
  integer                        multiple;

  // ROW GENERATOR
  // One entry takes ROW_STEPS cycles. Lane j starts at PHASE and adds
  // SPACING << k for every bit k set in j, so no lane needs a multiplier.
  reg                            busy_reg;
  reg                            write_reg;  // row of the previous entry complete
  reg     [      FH_INDEX_W-1:0] entry_reg;
  reg     [STARTS_ADDRESS_W-1:0] write_entry_reg;
  reg     [          STEP_W-1:0] step_reg;
  reg     [           ROW_W-1:0] lanes_reg;
  reg     [           ROW_W-1:0] lanes_next;
  reg     [          WORD_W-1:0] row_phase;
  reg     [          WORD_W-1:0] row_spacing;

  always @* begin
    row_phase   = {WORD_W{1'b0}};
    row_spacing = {WORD_W{1'b0}};
    for (table_entry = 0; table_entry < FH_ALLOCS; table_entry = table_entry + 1) begin
      if (entry_reg == table_entry[FH_INDEX_W-1:0]) begin
        row_phase   = cfg_fh_phase[table_entry*WORD_W+:WORD_W];
        row_spacing = cfg_fh_spacing[table_entry*WORD_W+:WORD_W];
      end
    end
  end

  reg [SLOT_W-1:0] lane_number;
  reg              lane_bit;
  reg [WORD_W-1:0] step_spacing;

  always @* begin
    step_spacing = row_spacing << step_reg;
    for (lane = 0; lane < MAX_SPLITS; lane = lane + 1) begin
      lane_number = lane[SLOT_W-1:0];
      lane_bit    = 1'b0;
      for (lane_step = 0; lane_step < ROW_STEPS; lane_step = lane_step + 1) begin
        if (step_reg == lane_step[STEP_W-1:0]) begin
          lane_bit = lane_number[lane_step];
        end
      end
      if (step_reg == {STEP_W{1'b0}}) begin
        lanes_next[lane*WORD_W+:WORD_W] = row_phase +
            ((SLOT_BITS > 0 && lane_number[0]) ? row_spacing : {WORD_W{1'b0}});
      end else begin
        lanes_next[lane*WORD_W+:WORD_W] = lanes_reg[lane*WORD_W+:WORD_W] +
            (lane_bit ? step_spacing : {WORD_W{1'b0}});
      end
    end
  end

  wire row_done = busy_reg & (step_reg == LAST_STEP);
  wire last_row = row_done & (entry_reg == LAST_ENTRY);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b1;
      write_reg <= 1'b0;
      entry_reg <= {FH_INDEX_W{1'b0}};
      step_reg  <= {STEP_W{1'b0}};
    end else begin
      write_reg <= row_done & ~switch_grant;
      if (switch_grant) begin
        busy_reg  <= 1'b1;
        entry_reg <= {FH_INDEX_W{1'b0}};
        step_reg  <= {STEP_W{1'b0}};
      end else if (busy_reg) begin
        if (row_done) begin
          step_reg  <= {STEP_W{1'b0}};
          entry_reg <= entry_reg + {{(FH_INDEX_W - 1) {1'b0}}, 1'b1};
          if (last_row) begin
            busy_reg <= 1'b0;
          end
        end else begin
          step_reg <= step_reg + {{(STEP_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (busy_reg) begin
      lanes_reg <= lanes_next;
    end
    if (row_done) begin
      write_entry_reg <= entry_reg[STARTS_ADDRESS_W-1:0];
    end
  end

  generate
    if (STARTS_ADDRESS_W < FH_INDEX_W) begin : short_index
      wire unused_index = ^read_index[FH_INDEX_W-1:STARTS_ADDRESS_W];  // past the table
    end
  endgenerate

  dsc_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(STARTS_DEPTH)
  ) u_table (
      .clk(clk),
      .read_enable(read_enable),
      .read_address(read_index[STARTS_ADDRESS_W-1:0]),
      .read_data(starts_row),
      .write_enable(rst_n & write_reg),
      .write_address(write_entry_reg),
      .write_data(lanes_reg)
  );

  // MULTIPLES OF WAIT_BIN
  reg  [BIN_LIMIT*MULTIPLE_W-1:0] multiples_reg;
  reg  [               BIN_W-1:0] multiple_count_reg;
  reg                             multiples_busy_reg;
  reg  [          MULTIPLE_W-1:0] multiple_sum_reg;
  wire [          MULTIPLE_W-1:0] multiple_next = multiple_sum_reg + {{BIN_W{1'b0}}, cfg_wait_bin};

  always @(posedge clk) begin
    if (!rst_n) begin
      multiples_busy_reg <= 1'b1;
      multiple_count_reg <= 4'd0;
      multiple_sum_reg   <= {MULTIPLE_W{1'b0}};
    end else if (switch_grant) begin
      multiples_busy_reg <= 1'b1;
      multiple_count_reg <= 4'd0;
      multiple_sum_reg   <= {MULTIPLE_W{1'b0}};
    end else if (multiples_busy_reg) begin
      multiple_sum_reg   <= multiple_next;
      multiple_count_reg <= multiple_count_reg + 4'd1;
      if (multiple_count_reg == LAST_MULTIPLE - 4'd1) begin
        multiples_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (multiple = 0; multiple < BIN_LIMIT; multiple = multiple + 1) begin
      if (multiples_busy_reg && !switch_grant && multiple_count_reg == multiple[BIN_W-1:0]) begin
        multiples_reg[multiple*MULTIPLE_W+:MULTIPLE_W] <= multiple_next;
      end
    end
  end

  assign multiples = multiples_reg;
  assign ready = ~busy_reg & ~write_reg & ~multiples_busy_reg & ~switch_grant;

endmodule
