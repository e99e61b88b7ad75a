// Alloc-ID table: shadow and active RAMs, dirty-entry copy at the switch, reset walk.

`include "dsc_widths.vh"

module dsc_regs_alloc #(
    parameter integer ALLOCS = 512,
    parameter integer YIELD_WAIT = 48  // cycles an APB read waits before it pauses the copy
) (
    clk,
    rst_n,
    init_done,
    apb_request,
    apb_write,
    apb_index,
    apb_word,
    apb_write_data,
    apb_byte_mask,
    apb_done,
    apb_read_data,
    copy_start,
    copy_done,
    alloc_rd_enable,
    alloc_rd_index,
    alloc_rd_data
);

  `include "dsc_defs.vh"

  localparam integer ADDR_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1;
  localparam integer DATA_W = `DSC_APB_DATA_W;
  localparam integer WAIT_W = 6;

  // The copy walk skips a group of clean entries in one cycle
  localparam integer GROUP = ((ALLOCS % 32) == 0) ? 32 : 1;
  localparam integer GROUPS = ALLOCS / GROUP;
  localparam integer GROUP_BITS = (GROUP > 1) ? $clog2(GROUP) : 0;
  localparam integer LAST_INDEX_VALUE = ALLOCS - 1;
  localparam integer LAST_GROUP_VALUE = ALLOCS - GROUP;
  localparam [ADDR_W-1:0] LAST_INDEX = LAST_INDEX_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] LAST_GROUP = LAST_GROUP_VALUE[ADDR_W-1:0];
  localparam integer GROUP_MASK_VALUE = GROUP - 1;
  localparam [ADDR_W-1:0] GROUP_MASK = GROUP_MASK_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] GROUP_STEP = GROUP[ADDR_W-1:0];
  localparam [ADDR_W-1:0] INDEX_STEP = 1;

  // ENTRY LAYOUT
  localparam integer E_ALLOC_ID_LSB = 0;
  localparam integer E_ONU_LSB = 14;
  localparam integer E_CLASS_LSB = 22;
  localparam integer E_PROFILE_LSB = 24;
  localparam integer E_ENABLE = 26;
  localparam integer E_ASSURED_LSB = 27;
  localparam integer E_MAXIMUM_LSB = 43;
  localparam integer E_WEIGHT_LSB = 59;
  localparam integer E_USED_W = 67;

  // APB STATES
  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_READ = 2'd1;
  localparam [1:0] A_DATA = 2'd2;

  input wire clk;
  input wire rst_n;
  output wire init_done;

  // APB side, held until apb_done
  input wire apb_request;
  input wire apb_write;
  input wire [INDEX_W-1:0] apb_index;
  input wire [1:0] apb_word;
  input wire [DATA_W-1:0] apb_write_data;
  input wire [DATA_W-1:0] apb_byte_mask;
  output reg apb_done;
  output reg [DATA_W-1:0] apb_read_data;

  // Switch copy
  input wire copy_start;
  output reg copy_done;

  // Active read port
  input wire alloc_rd_enable;
  input wire [INDEX_W-1:0] alloc_rd_index;
  output wire [ALLOC_ENTRY_W-1:0] alloc_rd_data;

  // RESET WALK
  reg init_busy_reg;
  reg [ADDR_W-1:0] init_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg  <= 1'b1;
      init_index_reg <= {ADDR_W{1'b0}};
    end else if (init_busy_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if ({{(32 - ADDR_W) {1'b0}}, init_index_reg} == ALLOCS - 1) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_done = ~init_busy_reg;

  // DIRTY ENTRIES
  reg [ALLOCS-1:0] dirty_reg;
  reg any_dirty_reg;

  // COPY WALK
  reg walk_active_reg;
  reg walk_draining_reg;
  reg [ADDR_W-1:0] walk_index_reg;
  reg walk_read1_reg;
  reg walk_read2_reg;
  reg [ADDR_W-1:0] walk_index1_reg;
  reg [ADDR_W-1:0] walk_index2_reg;

  // APB ACCESS
  reg [1:0] apb_state_reg;
  reg [WAIT_W-1:0] apb_wait_reg;

  wire [ADDR_W-1:0] apb_address = apb_index[ADDR_W-1:0];
  wire walk_wants_port = walk_active_reg & dirty_reg[walk_index_reg];
  wire apb_yield = {26'd0, apb_wait_reg} >= YIELD_WAIT;
  wire apb_read_issue = (apb_state_reg == A_IDLE) & apb_request & ~apb_done & ~init_busy_reg &
      (~walk_wants_port | apb_yield);
  wire walk_read_issue = walk_wants_port & ~apb_read_issue;
  wire walk_advance = walk_active_reg & ~(walk_wants_port & apb_read_issue);

  reg group_dirty;
  integer group;

  always @* begin
    group_dirty = 1'b0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      if ((walk_index_reg >> GROUP_BITS) == group[ADDR_W-1:0]) begin
        group_dirty = |dirty_reg[group*GROUP+:GROUP];
      end
    end
  end

  wire walk_skip = ((walk_index_reg & GROUP_MASK) == {ADDR_W{1'b0}}) & ~group_dirty;
  wire walk_last = walk_skip ? (walk_index_reg == LAST_GROUP) : (walk_index_reg == LAST_INDEX);
  wire apb_write_issue = (apb_state_reg == A_DATA) & apb_write;

  // SHADOW RAM PORT
  // Gated by the reset so the enables are known from the first clock
  wire shadow_enable = rst_n & (init_busy_reg | apb_read_issue | apb_write_issue | walk_read_issue);
  wire shadow_write_enable = init_busy_reg | apb_write_issue;
  wire [ADDR_W-1:0] shadow_address = init_busy_reg ? init_index_reg :
      (apb_read_issue | apb_write_issue) ? apb_address : walk_index_reg;
  wire [ALLOC_ENTRY_W-1:0] shadow_read_data;
  reg [ALLOC_ENTRY_W-1:0] merged_entry;

  dsc_ram_1p #(
      .WIDTH(ALLOC_ENTRY_W),
      .DEPTH(ALLOCS)
  ) u_shadow (
      .clk(clk),
      .enable(shadow_enable),
      .write_enable(shadow_write_enable),
      .address(shadow_address),
      .write_data(init_busy_reg ? {ALLOC_ENTRY_W{1'b0}} : merged_entry),
      .read_data(shadow_read_data)
  );

  // ACTIVE RAM PORT
  // The copy writes and the reader never meet: the reader is idle during a switch.
  wire active_enable = rst_n & (init_busy_reg | walk_read2_reg | alloc_rd_enable);
  wire active_write_enable = init_busy_reg | walk_read2_reg;
  wire [ADDR_W-1:0] active_address = init_busy_reg ? init_index_reg :
      walk_read2_reg ? walk_index2_reg : alloc_rd_index[ADDR_W-1:0];

  dsc_ram_1p #(
      .WIDTH(ALLOC_ENTRY_W),
      .DEPTH(ALLOCS)
  ) u_active (
      .clk(clk),
      .enable(active_enable),
      .write_enable(active_write_enable),
      .address(active_address),
      .write_data(init_busy_reg ? {ALLOC_ENTRY_W{1'b0}} : shadow_read_data),
      .read_data(alloc_rd_data)
  );

  // WORD VIEW AND MERGE
  reg [DATA_W-1:0] entry_word;
  reg [DATA_W-1:0] merged_word;

  always @* begin
    case (apb_word)
      2'd0:
      entry_word = {
        shadow_read_data[E_ENABLE],
        3'd0,
        shadow_read_data[E_PROFILE_LSB+:PROFILE_W],
        shadow_read_data[E_CLASS_LSB+:CLASS_W],
        shadow_read_data[E_ONU_LSB+:ONU_W],
        2'd0,
        shadow_read_data[E_ALLOC_ID_LSB+:ALLOC_ID_W]
      };
      2'd1:
      entry_word = {
        shadow_read_data[E_MAXIMUM_LSB+:WORD_W], shadow_read_data[E_ASSURED_LSB+:WORD_W]
      };
      default: entry_word = {24'd0, shadow_read_data[E_WEIGHT_LSB+:WEIGHT_W]};
    endcase

    merged_word  = (entry_word & ~apb_byte_mask) | (apb_write_data & apb_byte_mask);
    merged_entry = {{(ALLOC_ENTRY_W - E_USED_W) {1'b0}}, shadow_read_data[E_USED_W-1:0]};
    case (apb_word)
      2'd0: begin
        merged_entry[E_ALLOC_ID_LSB+:ALLOC_ID_W] = merged_word[ALLOC_ID_W-1:0];
        merged_entry[E_ONU_LSB+:ONU_W] = merged_word[23:16];
        merged_entry[E_CLASS_LSB+:CLASS_W] = merged_word[25:24];
        merged_entry[E_PROFILE_LSB+:PROFILE_W] = merged_word[27:26];
        merged_entry[E_ENABLE] = merged_word[31];
      end
      2'd1: begin
        merged_entry[E_ASSURED_LSB+:WORD_W] = merged_word[WORD_W-1:0];
        merged_entry[E_MAXIMUM_LSB+:WORD_W] = merged_word[DATA_W-1:WORD_W];
      end
      default: merged_entry[E_WEIGHT_LSB+:WEIGHT_W] = merged_word[WEIGHT_W-1:0];
    endcase
  end

  // APB SEQUENCE
  // A read or read-modify-write takes the port for one cycle each way. Writes are
  // refused while a commit is pending, so a write never meets the copy, and the
  // APB completes each write before the next access reads, so nothing is in flight.
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state_reg <= A_IDLE;
      apb_wait_reg <= 6'd0;
      apb_done <= 1'b0;
      apb_read_data <= 32'd0;
    end else begin
      apb_done <= 1'b0;
      case (apb_state_reg)
        A_IDLE: begin
          if (apb_read_issue) begin
            apb_state_reg <= A_READ;
            apb_wait_reg  <= 6'd0;
          end else if (apb_request & ~apb_done & ~apb_yield) begin
            apb_wait_reg <= apb_wait_reg + 1'b1;
          end
        end
        A_READ: begin
          apb_state_reg <= A_DATA;
        end
        default: begin
          apb_state_reg <= A_IDLE;
          apb_done <= 1'b1;
          apb_read_data <= entry_word;
        end
      endcase
    end
  end

  // COPY SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_active_reg <= 1'b0;
      walk_draining_reg <= 1'b0;
      walk_index_reg <= {ADDR_W{1'b0}};
      walk_read1_reg <= 1'b0;
      walk_read2_reg <= 1'b0;
      walk_index1_reg <= {ADDR_W{1'b0}};
      walk_index2_reg <= {ADDR_W{1'b0}};
      copy_done <= 1'b0;
    end else begin
      copy_done <= 1'b0;
      walk_read1_reg <= walk_read_issue;
      walk_read2_reg <= walk_read1_reg;
      walk_index1_reg <= walk_index_reg;
      walk_index2_reg <= walk_index1_reg;

      if (copy_start) begin
        walk_active_reg <= any_dirty_reg;
        walk_draining_reg <= 1'b1;
        walk_index_reg <= {ADDR_W{1'b0}};
      end else if (walk_advance) begin
        walk_index_reg <= walk_index_reg + (walk_skip ? GROUP_STEP : INDEX_STEP);
        if (walk_last) begin
          walk_active_reg <= 1'b0;
        end
      end else if (walk_draining_reg & ~walk_active_reg & ~walk_read1_reg & ~walk_read2_reg &
                   ~walk_read_issue) begin
        walk_draining_reg <= 1'b0;
        copy_done <= 1'b1;
      end
    end
  end

  // DIRTY BITS
  always @(posedge clk) begin
    if (!rst_n) begin
      dirty_reg <= {ALLOCS{1'b0}};
      any_dirty_reg <= 1'b0;
    end else begin
      if (apb_write_issue) begin
        dirty_reg[apb_address] <= 1'b1;
        any_dirty_reg <= 1'b1;
      end
      if (walk_read_issue) begin
        dirty_reg[walk_index_reg] <= 1'b0;
      end
      if (copy_done) begin
        any_dirty_reg <= 1'b0;
      end
    end
  end

endmodule
