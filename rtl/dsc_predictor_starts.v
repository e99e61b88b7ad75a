// Slot start table of every fronthaul entry and the multiples of WAIT_BIN, rebuilt at each new configuration.

`include "dsc_widths.vh"

module dsc_predictor_starts #(
    parameter integer FH_ALLOCS  = 32,
    parameter integer MAX_SPLITS = 16
) (
    input wire clk,
    input wire rst_n,

    // Active configuration
    input wire [         `DSC_EPOCH_W-1:0] cfg_epoch,
    input wire [          `DSC_WORD_W-1:0] cfg_wait_bin,
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_phase,
    input wire [FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_spacing,

    output wire ready,

    // Start row of one entry, two cycles after the read
    input  wire                              read_enable,
    input  wire [       `DSC_FH_INDEX_W-1:0] read_index,
    output wire [MAX_SPLITS*`DSC_WORD_W-1:0] starts_row,

    // WAIT_BIN times 1 to 15
    output wire [(`DSC_HIST_BINS-1)*(`DSC_WORD_W+$clog2(`DSC_HIST_BINS))-1:0] multiples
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

  integer               lane;
  integer               lane_step;
  integer               table_entry;
  integer               multiple;

  // The table and the multiples are rebuilt only when the register unit has
  // switched to a new configuration, which moves the epoch on.
  reg     [EPOCH_W-1:0] built_epoch_reg;
  wire                  rebuild = (cfg_epoch != built_epoch_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      built_epoch_reg <= {EPOCH_W{1'b0}};
    end else begin
      built_epoch_reg <= cfg_epoch;
    end
  end

  // ROW GENERATOR
  // One entry takes ROW_STEPS cycles after a cycle that loads its PHASE and
  // SPACING. Lane j starts at PHASE and adds SPACING << k for every bit k set
  // in j, so no lane needs a multiplier.
  reg                        busy_reg;
  reg                        loaded_reg;  // PHASE and SPACING of the entry held
  reg                        write_reg;  // row of the previous entry complete
  reg [      FH_INDEX_W-1:0] entry_reg;
  reg [STARTS_ADDRESS_W-1:0] write_entry_reg;
  reg [          STEP_W-1:0] step_reg;
  reg [           ROW_W-1:0] lanes_reg;
  reg [           ROW_W-1:0] lanes_next;
  reg [          WORD_W-1:0] row_phase;
  reg [          WORD_W-1:0] row_spacing;
  reg [          WORD_W-1:0] row_phase_reg;
  reg [          WORD_W-1:0] row_spacing_reg;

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
    step_spacing = row_spacing_reg << step_reg;
    for (lane = 0; lane < MAX_SPLITS; lane = lane + 1) begin
      lane_number = lane[SLOT_W-1:0];
      lane_bit    = 1'b0;
      for (lane_step = 0; lane_step < ROW_STEPS; lane_step = lane_step + 1) begin
        if (step_reg == lane_step[STEP_W-1:0]) begin
          lane_bit = lane_number[lane_step];
        end
      end
      if (step_reg == {STEP_W{1'b0}}) begin
        lanes_next[lane*WORD_W+:WORD_W] = row_phase_reg +
            ((SLOT_BITS > 0 && lane_number[0]) ? row_spacing_reg : {WORD_W{1'b0}});
      end else begin
        lanes_next[lane*WORD_W+:WORD_W] = lanes_reg[lane*WORD_W+:WORD_W] +
            (lane_bit ? step_spacing : {WORD_W{1'b0}});
      end
    end
  end

  wire row_step = busy_reg & loaded_reg;
  wire row_done = row_step & (step_reg == LAST_STEP);
  wire last_row = row_done & (entry_reg == LAST_ENTRY);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b1;
      loaded_reg <= 1'b0;
      write_reg  <= 1'b0;
      entry_reg  <= {FH_INDEX_W{1'b0}};
      step_reg   <= {STEP_W{1'b0}};
    end else begin
      write_reg <= row_done & ~rebuild;
      if (rebuild) begin
        busy_reg   <= 1'b1;
        loaded_reg <= 1'b0;
        entry_reg  <= {FH_INDEX_W{1'b0}};
        step_reg   <= {STEP_W{1'b0}};
      end else if (busy_reg && !loaded_reg) begin
        loaded_reg <= 1'b1;
      end else if (busy_reg) begin
        if (row_done) begin
          loaded_reg <= 1'b0;
          step_reg   <= {STEP_W{1'b0}};
          entry_reg  <= entry_reg + {{(FH_INDEX_W - 1) {1'b0}}, 1'b1};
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
    if (busy_reg && !loaded_reg) begin
      row_phase_reg   <= row_phase;
      row_spacing_reg <= row_spacing;
    end
    if (row_step) begin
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
  // WAIT_BIN is registered on the way in, so the sums start one cycle after a
  // reset or a new configuration, once the register holds the new value.
  reg  [BIN_LIMIT*MULTIPLE_W-1:0] multiples_reg;
  reg  [               BIN_W-1:0] multiple_count_reg;
  reg                             multiples_wait_reg;
  reg                             multiples_busy_reg;
  reg  [          MULTIPLE_W-1:0] multiple_sum_reg;
  reg  [              WORD_W-1:0] wait_bin_reg;
  wire [          MULTIPLE_W-1:0] multiple_next = multiple_sum_reg + {{BIN_W{1'b0}}, wait_bin_reg};

  always @(posedge clk) begin
    wait_bin_reg <= cfg_wait_bin;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      multiples_wait_reg <= 1'b1;
      multiples_busy_reg <= 1'b0;
      multiple_count_reg <= 4'd0;
      multiple_sum_reg   <= {MULTIPLE_W{1'b0}};
    end else if (rebuild) begin
      multiples_wait_reg <= 1'b1;
      multiples_busy_reg <= 1'b0;
    end else if (multiples_wait_reg) begin
      multiples_wait_reg <= 1'b0;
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
      if (multiples_busy_reg && !rebuild && multiple_count_reg == multiple[BIN_W-1:0]) begin
        multiples_reg[multiple*MULTIPLE_W+:MULTIPLE_W] <= multiple_next;
      end
    end
  end

  assign multiples = multiples_reg;
  assign ready = ~busy_reg & ~write_reg & ~multiples_wait_reg & ~multiples_busy_reg & ~rebuild;

endmodule
