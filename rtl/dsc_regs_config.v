// Shadow and active copies of the scalar registers and the flop tables.

`include "dsc_widths.vh"

module dsc_regs_config #(
    parameter integer ONUS = 128,
    parameter integer FH_ALLOCS = 32
) (
    clk,
    rst_n,
    address,
    write_address,
    hit,
    read_data,
    write_enable,
    write_data,
    prepare,
    apply,
    shadow_frame_length,
    shadow_ratio_num,
    shadow_ratio_den,
    shadow_min_grant,
    shadow_wait_bin,
    shadow_fh_enable,
    shadow_fh_alloc_id,
    shadow_fh_onu,
    shadow_fh_phase,
    shadow_fh_spacing,
    shadow_fh_splits,
    shadow_fh_profile,
    shadow_onu_active,
    shadow_onu_eqd,
    shadow_onu_wavelength,
    shadow_profile_overhead,
    shadow_quiet_enable,
    shadow_quiet_start,
    shadow_quiet_length,
    shadow_quiet_wavelength,
    cfg_frame_length,
    cfg_ratio_num,
    cfg_ratio_den,
    cfg_anchor_tick,
    cfg_anchor_frame,
    cfg_min_grant,
    cfg_poll_words,
    cfg_poll_interval,
    cfg_wait_bin,
    cfg_fh_enable,
    cfg_fh_eligible,
    cfg_fh_alloc_id,
    cfg_fh_onu,
    cfg_fh_phase,
    cfg_fh_spacing,
    cfg_fh_splits,
    cfg_fh_profile,
    cfg_fh_fixed_words,
    cfg_fh_regrant_bound,
    cfg_fh_generation,
    cfg_fh_flush,
    cfg_onu_active,
    cfg_onu_eqd,
    cfg_profile_overhead,
    cfg_quiet_enable,
    cfg_quiet_start,
    cfg_quiet_length,
    cfg_quiet_alloc_id,
    cfg_quiet_wavelength,
    cfg_onu_wavelength,
    cfg_fh_wavelength
);

  `include "dsc_defs.vh"

  // APB BUS
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;

  // ADDRESS MAP
  localparam [ADDR_W-1:0] ADDR_FRAME_LENGTH = 16'h0040;
  localparam [ADDR_W-1:0] ADDR_RATIO_NUM = 16'h0044;
  localparam [ADDR_W-1:0] ADDR_RATIO_DEN = 16'h0048;
  localparam [ADDR_W-1:0] ADDR_ANCHOR_TICK_LO = 16'h004C;
  localparam [ADDR_W-1:0] ADDR_ANCHOR_TICK_HI = 16'h0050;
  localparam [ADDR_W-1:0] ADDR_ANCHOR_FRAME = 16'h0054;
  localparam [ADDR_W-1:0] ADDR_MIN_GRANT = 16'h0058;
  localparam [ADDR_W-1:0] ADDR_POLL = 16'h005C;
  localparam [ADDR_W-1:0] ADDR_WAIT_BIN = 16'h0060;
  localparam [5:0] FH_REGION = 6'h01;  // 0x0400
  localparam [6:0] ONU_REGION = 7'h04;  // 0x0800
  localparam [11:0] PROFILE_REGION = 12'h0A0;  // 0x0A00
  localparam [10:0] QUIET_REGION = 11'h052;  // 0x0A40
  localparam integer GUARD_W = 8;
  localparam integer ONU_IDS = 1 << ONU_W;

  input wire clk;
  input wire rst_n;

  // APB side
  input wire [ADDR_W-1:2] address;  // word address
  input wire [ADDR_W-1:2] write_address;  // registered word address of a write
  output reg hit;
  output reg [DATA_W-1:0] read_data;
  input wire write_enable;
  input wire [DATA_W-1:0] write_data;

  // Switch steps
  input wire prepare;
  input wire apply;

  // Shadow copy for the commit checks
  output wire [WORD_W-1:0] shadow_frame_length;
  output wire [RATIO_W-1:0] shadow_ratio_num;
  output wire [RATIO_W-1:0] shadow_ratio_den;
  output wire [WORD_W-1:0] shadow_min_grant;
  output wire [WORD_W-1:0] shadow_wait_bin;
  output wire [FH_ALLOCS-1:0] shadow_fh_enable;
  output wire [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id;
  output wire [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu;
  output wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase;
  output wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing;
  output wire [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits;
  output wire [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile;
  output wire [ONUS-1:0] shadow_onu_active;
  output wire [ONUS*WORD_W-1:0] shadow_onu_eqd;
  output wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  output wire [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead;
  output wire [QUIET_WINDOWS-1:0] shadow_quiet_enable;
  output wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start;
  output wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length;
  output wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength;

  // Active copy
  output wire [WORD_W-1:0] cfg_frame_length;
  output wire [RATIO_W-1:0] cfg_ratio_num;
  output wire [RATIO_W-1:0] cfg_ratio_den;
  output wire [TIME_W-1:0] cfg_anchor_tick;
  output wire [FRAME_W-1:0] cfg_anchor_frame;
  output wire [WORD_W-1:0] cfg_min_grant;
  output wire [WORD_W-1:0] cfg_poll_words;
  output wire [WORD_W-1:0] cfg_poll_interval;
  output wire [WORD_W-1:0] cfg_wait_bin;
  output wire [FH_ALLOCS-1:0] cfg_fh_enable;
  output wire [FH_ALLOCS-1:0] cfg_fh_eligible;  // enabled, with an active ONU
  output wire [FH_ALLOCS*ALLOC_ID_W-1:0] cfg_fh_alloc_id;
  output wire [FH_ALLOCS*ONU_W-1:0] cfg_fh_onu;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_phase;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_spacing;
  output wire [FH_ALLOCS*SPLITS_W-1:0] cfg_fh_splits;
  output wire [FH_ALLOCS*PROFILE_W-1:0] cfg_fh_profile;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_fixed_words;
  output wire [FH_ALLOCS*REGRANT_W-1:0] cfg_fh_regrant_bound;
  output wire [FH_ALLOCS*GENERATION_W-1:0] cfg_fh_generation;
  output wire [FH_ALLOCS-1:0] cfg_fh_flush;
  output wire [ONUS-1:0] cfg_onu_active;
  output wire [ONUS*WORD_W-1:0] cfg_onu_eqd;
  output wire [PROFILES*OVERHEAD_W-1:0] cfg_profile_overhead;
  output wire [QUIET_WINDOWS-1:0] cfg_quiet_enable;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_start;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_length;
  output wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] cfg_quiet_alloc_id;
  output wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] cfg_quiet_wavelength;
  output wire [ONUS*WAVELENGTH_W-1:0] cfg_onu_wavelength;
  output wire [FH_ALLOCS*WAVELENGTH_W-1:0] cfg_fh_wavelength;

  // SHADOW COPY
  reg [WORD_W-1:0] shadow_frame_length_reg;
  reg [RATIO_W-1:0] shadow_ratio_num_reg;
  reg [RATIO_W-1:0] shadow_ratio_den_reg;
  reg [TIME_W-1:0] shadow_anchor_tick_reg;
  reg [FRAME_W-1:0] shadow_anchor_frame_reg;
  reg [WORD_W-1:0] shadow_min_grant_reg;
  reg [WORD_W-1:0] shadow_poll_words_reg;
  reg [WORD_W-1:0] shadow_poll_interval_reg;
  reg [WORD_W-1:0] shadow_wait_bin_reg;
  reg [FH_ALLOCS-1:0] shadow_fh_enable_reg;
  reg [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id_reg;
  reg [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu_reg;
  reg [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase_reg;
  reg [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing_reg;
  reg [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits_reg;
  reg [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile_reg;
  reg [FH_ALLOCS*WORD_W-1:0] shadow_fh_fixed_words_reg;
  reg [FH_ALLOCS*REGRANT_W-1:0] shadow_fh_regrant_bound_reg;
  reg [ONUS-1:0] shadow_onu_active_reg;
  reg [ONUS*WORD_W-1:0] shadow_onu_eqd_reg;
  reg [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength_reg;
  reg [PROFILES*GUARD_W-1:0] shadow_profile_guard_reg;
  reg [PROFILES*GUARD_W-1:0] shadow_profile_preamble_reg;
  reg [PROFILES*GUARD_W-1:0] shadow_profile_delimiter_reg;
  reg [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead_reg;
  reg [QUIET_WINDOWS-1:0] shadow_quiet_enable_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length_reg;
  reg [QUIET_WINDOWS*ALLOC_ID_W-1:0] shadow_quiet_alloc_id_reg;
  reg [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength_reg;

  // ACTIVE COPY
  reg [WORD_W-1:0] active_frame_length_reg;
  reg [RATIO_W-1:0] active_ratio_num_reg;
  reg [RATIO_W-1:0] active_ratio_den_reg;
  reg [TIME_W-1:0] active_anchor_tick_reg;
  reg [FRAME_W-1:0] active_anchor_frame_reg;
  reg [WORD_W-1:0] active_min_grant_reg;
  reg [WORD_W-1:0] active_poll_words_reg;
  reg [WORD_W-1:0] active_poll_interval_reg;
  reg [WORD_W-1:0] active_wait_bin_reg;
  reg [FH_ALLOCS-1:0] active_fh_enable_reg;
  reg [FH_ALLOCS-1:0] shadow_fh_eligible_reg;
  reg [FH_ALLOCS-1:0] active_fh_eligible_reg;
  reg [FH_ALLOCS*ALLOC_ID_W-1:0] active_fh_alloc_id_reg;
  reg [FH_ALLOCS*ONU_W-1:0] active_fh_onu_reg;
  reg [FH_ALLOCS*WORD_W-1:0] active_fh_phase_reg;
  reg [FH_ALLOCS*WORD_W-1:0] active_fh_spacing_reg;
  reg [FH_ALLOCS*SPLITS_W-1:0] active_fh_splits_reg;
  reg [FH_ALLOCS*PROFILE_W-1:0] active_fh_profile_reg;
  reg [FH_ALLOCS*WORD_W-1:0] active_fh_fixed_words_reg;
  reg [FH_ALLOCS*REGRANT_W-1:0] active_fh_regrant_bound_reg;
  reg [FH_ALLOCS*GENERATION_W-1:0] active_fh_generation_reg;
  reg [FH_ALLOCS-1:0] active_fh_flush_reg;
  reg [ONUS-1:0] active_onu_active_reg;
  reg [ONUS*WORD_W-1:0] active_onu_eqd_reg;
  reg [ONUS*WAVELENGTH_W-1:0] active_onu_wavelength_reg;
  reg [FH_ALLOCS*WAVELENGTH_W-1:0] shadow_fh_wavelength_reg;  // wavelength of the entry's ONU
  reg [FH_ALLOCS*WAVELENGTH_W-1:0] active_fh_wavelength_reg;
  reg [PROFILES*OVERHEAD_W-1:0] active_profile_overhead_reg;
  reg [QUIET_WINDOWS-1:0] active_quiet_enable_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] active_quiet_start_reg;
  reg [QUIET_WINDOWS*WORD_W-1:0] active_quiet_length_reg;
  reg [QUIET_WINDOWS*ALLOC_ID_W-1:0] active_quiet_alloc_id_reg;
  reg [QUIET_WINDOWS*WAVELENGTH_W-1:0] active_quiet_wavelength_reg;

  // GENERATION BUMP
  reg [ONUS-1:0] onu_changed_reg;
  reg [FH_ALLOCS-1:0] fh_changed_reg;
  reg [FH_ALLOCS-1:0] bump_reg;
  reg prepare_second_reg;

  // ADDRESS DECODE
  wire [ADDR_W-3:0] word_address = address[ADDR_W-1:2];
  wire [5:0] fh_index = address[9:4];
  wire [1:0] fh_word = address[3:2];
  wire [6:0] onu_index = address[8:2];
  wire [1:0] profile_index = address[3:2];
  wire [1:0] quiet_index = address[4:3];
  wire quiet_word = address[2];

  wire fh_hit = (address[15:10] == FH_REGION) && ({26'd0, fh_index} < FH_ALLOCS);
  wire onu_hit = (address[15:9] == ONU_REGION) && ({25'd0, onu_index} < ONUS);
  wire profile_hit = address[15:4] == PROFILE_REGION;
  wire quiet_hit = address[15:5] == QUIET_REGION;

  integer i;

  reg scalar_hit;
  reg [DATA_W-1:0] scalar_data;
  reg [DATA_W-1:0] fh_data;
  reg [DATA_W-1:0] onu_data;
  reg [DATA_W-1:0] profile_data;
  reg [DATA_W-1:0] quiet_data;

  // READ VIEW
  always @* begin
    scalar_hit  = 1'b1;
    scalar_data = 32'd0;
    case (word_address)
      ADDR_FRAME_LENGTH[ADDR_W-1:2]: scalar_data = {16'd0, shadow_frame_length_reg};
      ADDR_RATIO_NUM[ADDR_W-1:2]: scalar_data = {8'd0, shadow_ratio_num_reg};
      ADDR_RATIO_DEN[ADDR_W-1:2]: scalar_data = {8'd0, shadow_ratio_den_reg};
      ADDR_ANCHOR_TICK_LO[ADDR_W-1:2]: scalar_data = shadow_anchor_tick_reg[DATA_W-1:0];
      ADDR_ANCHOR_TICK_HI[ADDR_W-1:2]: scalar_data = shadow_anchor_tick_reg[TIME_W-1:DATA_W];
      ADDR_ANCHOR_FRAME[ADDR_W-1:2]: scalar_data = shadow_anchor_frame_reg;
      ADDR_MIN_GRANT[ADDR_W-1:2]: scalar_data = {16'd0, shadow_min_grant_reg};
      ADDR_POLL[ADDR_W-1:2]: scalar_data = {shadow_poll_interval_reg, shadow_poll_words_reg};
      ADDR_WAIT_BIN[ADDR_W-1:2]: scalar_data = {16'd0, shadow_wait_bin_reg};
      default: scalar_hit = 1'b0;
    endcase
  end

  // Entry selects are AND-OR trees, so no index reaches past a table
  reg [DATA_W-1:0] fh_words[0:3];
  reg fh_selected;
  reg onu_selected;

  always @* begin
    fh_words[0] = 32'd0;
    fh_words[1] = 32'd0;
    fh_words[2] = 32'd0;
    fh_words[3] = 32'd0;
    for (i = 0; i < FH_ALLOCS; i = i + 1) begin
      fh_selected = {26'd0, fh_index} == i;
      fh_words[0] = fh_words[0] | ({DATA_W{fh_selected}} & {
        shadow_fh_enable_reg[i],
        7'd0,
        shadow_fh_onu_reg[i*ONU_W+:ONU_W],
        2'd0,
        shadow_fh_alloc_id_reg[i*ALLOC_ID_W+:ALLOC_ID_W]
      });
      fh_words[1] = fh_words[1] | ({DATA_W{fh_selected}} & {
        shadow_fh_spacing_reg[i*WORD_W+:WORD_W], shadow_fh_phase_reg[i*WORD_W+:WORD_W]
      });
      fh_words[2] = fh_words[2] | ({DATA_W{fh_selected}} & {
        shadow_fh_fixed_words_reg[i*WORD_W+:WORD_W],
        6'd0,
        shadow_fh_profile_reg[i*PROFILE_W+:PROFILE_W],
        3'd0,
        shadow_fh_splits_reg[i*SPLITS_W+:SPLITS_W]
      });
      fh_words[3] = fh_words[3] | ({DATA_W{fh_selected}} & {
        8'd0, shadow_fh_regrant_bound_reg[i*REGRANT_W+:REGRANT_W]
      });
    end
    fh_data = fh_words[fh_word];
  end

  always @* begin
    onu_data = 32'd0;
    for (i = 0; i < ONUS; i = i + 1) begin
      onu_selected = {25'd0, onu_index} == i;
      onu_data = onu_data | ({DATA_W{onu_selected}} & {
        shadow_onu_active_reg[i],
        13'd0,
        shadow_onu_wavelength_reg[i*WAVELENGTH_W+:WAVELENGTH_W],
        shadow_onu_eqd_reg[i*WORD_W+:WORD_W]
      });
    end
    profile_data = {
      8'd0,
      shadow_profile_delimiter_reg[profile_index*GUARD_W+:GUARD_W],
      shadow_profile_preamble_reg[profile_index*GUARD_W+:GUARD_W],
      shadow_profile_guard_reg[profile_index*GUARD_W+:GUARD_W]
    };
    if (quiet_word) begin
      quiet_data = {
        shadow_quiet_enable_reg[quiet_index],
        13'd0,
        shadow_quiet_wavelength_reg[quiet_index*WAVELENGTH_W+:WAVELENGTH_W],
        2'd0,
        shadow_quiet_alloc_id_reg[quiet_index*ALLOC_ID_W+:ALLOC_ID_W]
      };
    end else begin
      quiet_data = {
        shadow_quiet_length_reg[quiet_index*WORD_W+:WORD_W],
        shadow_quiet_start_reg[quiet_index*WORD_W+:WORD_W]
      };
    end
  end

  always @* begin
    hit = 1'b1;
    read_data = 32'd0;
    if (scalar_hit) begin
      read_data = scalar_data;
    end else if (fh_hit) begin
      read_data = fh_data;
    end else if (onu_hit) begin
      read_data = onu_data;
    end else if (profile_hit) begin
      read_data = profile_data;
    end else if (quiet_hit) begin
      read_data = quiet_data;
    end else begin
      hit = 1'b0;
    end
  end

  // WRITE SELECTS
  wire [ADDR_W-3:0] write_word_address = write_address[ADDR_W-1:2];
  wire [5:0] write_fh_index = write_address[9:4];
  wire [1:0] write_fh_word = write_address[3:2];
  wire [6:0] write_onu_index = write_address[8:2];
  wire [1:0] write_profile_index = write_address[3:2];
  wire [1:0] write_quiet_index = write_address[4:3];
  wire write_quiet_word = write_address[2];

  wire write_fh_hit = (write_address[15:10] == FH_REGION) && ({26'd0, write_fh_index} < FH_ALLOCS);
  wire write_onu_hit = (write_address[15:9] == ONU_REGION) && ({25'd0, write_onu_index} < ONUS);
  wire write_profile_hit = write_address[15:4] == PROFILE_REGION;
  wire write_quiet_hit = write_address[15:5] == QUIET_REGION;

  wire scalar_write = write_enable;
  wire [FH_ALLOCS-1:0] fh_select = {{(FH_ALLOCS - 1) {1'b0}}, write_enable & write_fh_hit} <<
      write_fh_index;
  wire [ONUS-1:0] onu_select = {{(ONUS - 1) {1'b0}}, write_enable & write_onu_hit} <<
      write_onu_index;
  wire [PROFILES-1:0] profile_select = {{(PROFILES - 1) {1'b0}}, write_enable & write_profile_hit} <<
      write_profile_index;
  wire [QUIET_WINDOWS-1:0] quiet_select = {{(QUIET_WINDOWS - 1) {1'b0}}, write_enable & write_quiet_hit} <<
      write_quiet_index;

  // SHADOW SCALARS
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_frame_length_reg  <= {WORD_W{1'b0}};
      shadow_ratio_num_reg     <= {RATIO_W{1'b0}};
      shadow_ratio_den_reg     <= {RATIO_W{1'b0}};
      shadow_anchor_tick_reg   <= {TIME_W{1'b0}};
      shadow_anchor_frame_reg  <= {FRAME_W{1'b0}};
      shadow_min_grant_reg     <= {WORD_W{1'b0}};
      shadow_poll_words_reg    <= {WORD_W{1'b0}};
      shadow_poll_interval_reg <= {WORD_W{1'b0}};
      shadow_wait_bin_reg      <= {WORD_W{1'b0}};
    end else if (scalar_write) begin
      case (write_word_address)
        ADDR_FRAME_LENGTH[ADDR_W-1:2]: shadow_frame_length_reg <= write_data[WORD_W-1:0];
        ADDR_RATIO_NUM[ADDR_W-1:2]: shadow_ratio_num_reg <= write_data[RATIO_W-1:0];
        ADDR_RATIO_DEN[ADDR_W-1:2]: shadow_ratio_den_reg <= write_data[RATIO_W-1:0];
        ADDR_ANCHOR_TICK_LO[ADDR_W-1:2]: shadow_anchor_tick_reg[DATA_W-1:0] <= write_data;
        ADDR_ANCHOR_TICK_HI[ADDR_W-1:2]: shadow_anchor_tick_reg[TIME_W-1:DATA_W] <= write_data;
        ADDR_ANCHOR_FRAME[ADDR_W-1:2]: shadow_anchor_frame_reg <= write_data;
        ADDR_MIN_GRANT[ADDR_W-1:2]: shadow_min_grant_reg <= write_data[WORD_W-1:0];
        ADDR_POLL[ADDR_W-1:2]: begin
          shadow_poll_words_reg    <= write_data[WORD_W-1:0];
          shadow_poll_interval_reg <= write_data[DATA_W-1:WORD_W];
        end
        ADDR_WAIT_BIN[ADDR_W-1:2]: shadow_wait_bin_reg <= write_data[WORD_W-1:0];
        default: ;
      endcase
    end
  end

  // SHADOW TABLES
  genvar g;
  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_fh_enable_reg[g] <= 1'b0;
          shadow_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <= {ALLOC_ID_W{1'b0}};
          shadow_fh_onu_reg[g*ONU_W+:ONU_W] <= {ONU_W{1'b0}};
          shadow_fh_phase_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_fh_spacing_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_fh_splits_reg[g*SPLITS_W+:SPLITS_W] <= {SPLITS_W{1'b0}};
          shadow_fh_profile_reg[g*PROFILE_W+:PROFILE_W] <= {PROFILE_W{1'b0}};
          shadow_fh_fixed_words_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_fh_regrant_bound_reg[g*REGRANT_W+:REGRANT_W] <= {REGRANT_W{1'b0}};
        end else if (fh_select[g]) begin
          case (write_fh_word)
            2'd0: begin
              shadow_fh_enable_reg[g] <= write_data[31];
              shadow_fh_onu_reg[g*ONU_W+:ONU_W] <= write_data[23:16];
              shadow_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <= write_data[ALLOC_ID_W-1:0];
            end
            2'd1: begin
              shadow_fh_spacing_reg[g*WORD_W+:WORD_W] <= write_data[DATA_W-1:WORD_W];
              shadow_fh_phase_reg[g*WORD_W+:WORD_W]   <= write_data[WORD_W-1:0];
            end
            2'd2: begin
              shadow_fh_fixed_words_reg[g*WORD_W+:WORD_W] <= write_data[DATA_W-1:WORD_W];
              shadow_fh_profile_reg[g*PROFILE_W+:PROFILE_W] <= write_data[9:8];
              shadow_fh_splits_reg[g*SPLITS_W+:SPLITS_W] <= write_data[SPLITS_W-1:0];
            end
            default:
            shadow_fh_regrant_bound_reg[g*REGRANT_W+:REGRANT_W] <= write_data[REGRANT_W-1:0];
          endcase
        end
      end
    end

    for (g = 0; g < ONUS; g = g + 1) begin : onu_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_onu_active_reg[g] <= 1'b0;
          shadow_onu_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
          shadow_onu_eqd_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (onu_select[g]) begin
          shadow_onu_active_reg[g] <= write_data[31];
          shadow_onu_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= write_data[17:16];
          shadow_onu_eqd_reg[g*WORD_W+:WORD_W] <= write_data[WORD_W-1:0];
        end
      end
    end

    for (g = 0; g < PROFILES; g = g + 1) begin : profile_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_profile_guard_reg[g*GUARD_W+:GUARD_W] <= {GUARD_W{1'b0}};
          shadow_profile_preamble_reg[g*GUARD_W+:GUARD_W] <= {GUARD_W{1'b0}};
          shadow_profile_delimiter_reg[g*GUARD_W+:GUARD_W] <= {GUARD_W{1'b0}};
          shadow_profile_overhead_reg[g*OVERHEAD_W+:OVERHEAD_W] <= {OVERHEAD_W{1'b0}};
        end else begin
          if (profile_select[g]) begin
            shadow_profile_guard_reg[g*GUARD_W+:GUARD_W] <= write_data[GUARD_W-1:0];
            shadow_profile_preamble_reg[g*GUARD_W+:GUARD_W] <= write_data[15:8];
            shadow_profile_delimiter_reg[g*GUARD_W+:GUARD_W] <= write_data[23:16];
          end
          // Follows the fields one cycle later; the commit checks start later than that
          shadow_profile_overhead_reg[g*OVERHEAD_W+:OVERHEAD_W] <=
              {2'd0, shadow_profile_guard_reg[g*GUARD_W+:GUARD_W]} +
              {2'd0, shadow_profile_preamble_reg[g*GUARD_W+:GUARD_W]} +
              {2'd0, shadow_profile_delimiter_reg[g*GUARD_W+:GUARD_W]};
        end
      end
    end

    for (g = 0; g < QUIET_WINDOWS; g = g + 1) begin : quiet_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_quiet_enable_reg[g] <= 1'b0;
          shadow_quiet_start_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_quiet_length_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_quiet_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <= {ALLOC_ID_W{1'b0}};
          shadow_quiet_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
        end else if (quiet_select[g]) begin
          if (write_quiet_word) begin
            shadow_quiet_enable_reg[g] <= write_data[31];
            shadow_quiet_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= write_data[17:16];
            shadow_quiet_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <= write_data[ALLOC_ID_W-1:0];
          end else begin
            shadow_quiet_length_reg[g*WORD_W+:WORD_W] <= write_data[DATA_W-1:WORD_W];
            shadow_quiet_start_reg[g*WORD_W+:WORD_W]  <= write_data[WORD_W-1:0];
          end
        end
      end
    end
  endgenerate

  // ELIGIBLE ENTRIES
  // Registered from the shadow copy, which is frozen for at least two cycles
  // before any switch, so the switch takes a settled value.
  // The entry's wavelength is taken the same way, so no ONU select sits on the
  // splitter's path. An ONU number past the table gives wavelength 0.
  wire [ONU_IDS-1:0] shadow_onu_active_wide = {{(ONU_IDS - ONUS) {1'b0}}, shadow_onu_active_reg};
  wire [ONU_IDS*WAVELENGTH_W-1:0] shadow_onu_wavelength_wide = {
    {((ONU_IDS - ONUS) * WAVELENGTH_W) {1'b0}}, shadow_onu_wavelength_reg
  };

  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_eligible
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_fh_eligible_reg[g] <= 1'b0;
          shadow_fh_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
        end else begin
          shadow_fh_eligible_reg[g] <= shadow_fh_enable_reg[g] &
              shadow_onu_active_wide[shadow_fh_onu_reg[g*ONU_W+:ONU_W]];
          shadow_fh_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <=
              shadow_onu_wavelength_wide[shadow_fh_onu_reg[g*ONU_W+:ONU_W]*WAVELENGTH_W+:WAVELENGTH_W];
        end
      end
    end
  endgenerate

  // GENERATION BUMP
  // Two steps ahead of the switch: field changes and the ONU ACTIVE changes first, then
  // each entry picks the change of its new ONU. The shadow copy is frozen while a
  // commit is pending and the active copy changes only at the switch.
  wire [  ONU_IDS-1:0] onu_changed_wide = {{(ONU_IDS - ONUS) {1'b0}}, onu_changed_reg};
  wire [FH_ALLOCS-1:0] fh_field_changed;
  wire [FH_ALLOCS-1:0] fh_onu_changed;

  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_change
      assign fh_field_changed[g] = (shadow_fh_enable_reg[g] != active_fh_enable_reg[g]) ||
          (shadow_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] !=
           active_fh_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W]) ||
          (shadow_fh_onu_reg[g*ONU_W+:ONU_W] != active_fh_onu_reg[g*ONU_W+:ONU_W]);
      assign fh_onu_changed[g] = onu_changed_wide[shadow_fh_onu_reg[g*ONU_W+:ONU_W]];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      onu_changed_reg <= {ONUS{1'b0}};
      fh_changed_reg <= {FH_ALLOCS{1'b0}};
      bump_reg <= {FH_ALLOCS{1'b0}};
      prepare_second_reg <= 1'b0;
    end else begin
      prepare_second_reg <= prepare;
      if (prepare) begin
        onu_changed_reg <= shadow_onu_active_reg ^ active_onu_active_reg;
        fh_changed_reg  <= fh_field_changed;
      end
      if (prepare_second_reg) begin
        bump_reg <= fh_changed_reg | fh_onu_changed;
      end
    end
  end

  // SWITCH
  always @(posedge clk) begin
    if (!rst_n) begin
      active_frame_length_reg <= {WORD_W{1'b0}};
      active_ratio_num_reg <= {RATIO_W{1'b0}};
      active_ratio_den_reg <= {RATIO_W{1'b0}};
      active_anchor_tick_reg <= {TIME_W{1'b0}};
      active_anchor_frame_reg <= {FRAME_W{1'b0}};
      active_min_grant_reg <= {WORD_W{1'b0}};
      active_poll_words_reg <= {WORD_W{1'b0}};
      active_poll_interval_reg <= {WORD_W{1'b0}};
      active_wait_bin_reg <= {WORD_W{1'b0}};
      active_fh_enable_reg <= {FH_ALLOCS{1'b0}};
      active_fh_eligible_reg <= {FH_ALLOCS{1'b0}};
      active_fh_alloc_id_reg <= {(FH_ALLOCS * ALLOC_ID_W) {1'b0}};
      active_fh_onu_reg <= {(FH_ALLOCS * ONU_W) {1'b0}};
      active_fh_phase_reg <= {(FH_ALLOCS * WORD_W) {1'b0}};
      active_fh_spacing_reg <= {(FH_ALLOCS * WORD_W) {1'b0}};
      active_fh_splits_reg <= {(FH_ALLOCS * SPLITS_W) {1'b0}};
      active_fh_profile_reg <= {(FH_ALLOCS * PROFILE_W) {1'b0}};
      active_fh_fixed_words_reg <= {(FH_ALLOCS * WORD_W) {1'b0}};
      active_fh_regrant_bound_reg <= {(FH_ALLOCS * REGRANT_W) {1'b0}};
      active_onu_active_reg <= {ONUS{1'b0}};
      active_onu_eqd_reg <= {(ONUS * WORD_W) {1'b0}};
      active_onu_wavelength_reg <= {(ONUS * WAVELENGTH_W) {1'b0}};
      active_fh_wavelength_reg <= {(FH_ALLOCS * WAVELENGTH_W) {1'b0}};
      active_profile_overhead_reg <= {(PROFILES * OVERHEAD_W) {1'b0}};
      active_quiet_enable_reg <= {QUIET_WINDOWS{1'b0}};
      active_quiet_start_reg <= {(QUIET_WINDOWS * WORD_W) {1'b0}};
      active_quiet_length_reg <= {(QUIET_WINDOWS * WORD_W) {1'b0}};
      active_quiet_alloc_id_reg <= {(QUIET_WINDOWS * ALLOC_ID_W) {1'b0}};
      active_quiet_wavelength_reg <= {(QUIET_WINDOWS * WAVELENGTH_W) {1'b0}};
    end else if (apply) begin
      active_frame_length_reg <= shadow_frame_length_reg;
      active_ratio_num_reg <= shadow_ratio_num_reg;
      active_ratio_den_reg <= shadow_ratio_den_reg;
      active_anchor_tick_reg <= shadow_anchor_tick_reg;
      active_anchor_frame_reg <= shadow_anchor_frame_reg;
      active_min_grant_reg <= shadow_min_grant_reg;
      active_poll_words_reg <= shadow_poll_words_reg;
      active_poll_interval_reg <= shadow_poll_interval_reg;
      active_wait_bin_reg <= shadow_wait_bin_reg;
      active_fh_enable_reg <= shadow_fh_enable_reg;
      active_fh_eligible_reg <= shadow_fh_eligible_reg;
      active_fh_alloc_id_reg <= shadow_fh_alloc_id_reg;
      active_fh_onu_reg <= shadow_fh_onu_reg;
      active_fh_phase_reg <= shadow_fh_phase_reg;
      active_fh_spacing_reg <= shadow_fh_spacing_reg;
      active_fh_splits_reg <= shadow_fh_splits_reg;
      active_fh_profile_reg <= shadow_fh_profile_reg;
      active_fh_fixed_words_reg <= shadow_fh_fixed_words_reg;
      active_fh_regrant_bound_reg <= shadow_fh_regrant_bound_reg;
      active_onu_active_reg <= shadow_onu_active_reg;
      active_onu_eqd_reg <= shadow_onu_eqd_reg;
      active_onu_wavelength_reg <= shadow_onu_wavelength_reg;
      active_fh_wavelength_reg <= shadow_fh_wavelength_reg;
      active_profile_overhead_reg <= shadow_profile_overhead_reg;
      active_quiet_enable_reg <= shadow_quiet_enable_reg;
      active_quiet_start_reg <= shadow_quiet_start_reg;
      active_quiet_length_reg <= shadow_quiet_length_reg;
      active_quiet_alloc_id_reg <= shadow_quiet_alloc_id_reg;
      active_quiet_wavelength_reg <= shadow_quiet_wavelength_reg;
    end
  end

  // GENERATIONS AND FLUSH PULSE
  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_generation
      always @(posedge clk) begin
        if (!rst_n) begin
          active_fh_generation_reg[g*GENERATION_W+:GENERATION_W] <= {GENERATION_W{1'b0}};
          active_fh_flush_reg[g] <= 1'b0;
        end else begin
          active_fh_flush_reg[g] <= apply & bump_reg[g];
          if (apply & bump_reg[g]) begin
            active_fh_generation_reg[g*GENERATION_W+:GENERATION_W] <=
                active_fh_generation_reg[g*GENERATION_W+:GENERATION_W] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign shadow_frame_length = shadow_frame_length_reg;
  assign shadow_ratio_num = shadow_ratio_num_reg;
  assign shadow_ratio_den = shadow_ratio_den_reg;
  assign shadow_min_grant = shadow_min_grant_reg;
  assign shadow_wait_bin = shadow_wait_bin_reg;
  assign shadow_fh_enable = shadow_fh_enable_reg;
  assign shadow_fh_alloc_id = shadow_fh_alloc_id_reg;
  assign shadow_fh_onu = shadow_fh_onu_reg;
  assign shadow_fh_phase = shadow_fh_phase_reg;
  assign shadow_fh_spacing = shadow_fh_spacing_reg;
  assign shadow_fh_splits = shadow_fh_splits_reg;
  assign shadow_fh_profile = shadow_fh_profile_reg;
  assign shadow_onu_active = shadow_onu_active_reg;
  assign shadow_onu_eqd = shadow_onu_eqd_reg;
  assign shadow_onu_wavelength = shadow_onu_wavelength_reg;
  assign shadow_profile_overhead = shadow_profile_overhead_reg;
  assign shadow_quiet_enable = shadow_quiet_enable_reg;
  assign shadow_quiet_start = shadow_quiet_start_reg;
  assign shadow_quiet_length = shadow_quiet_length_reg;
  assign shadow_quiet_wavelength = shadow_quiet_wavelength_reg;

  assign cfg_frame_length = active_frame_length_reg;
  assign cfg_ratio_num = active_ratio_num_reg;
  assign cfg_ratio_den = active_ratio_den_reg;
  assign cfg_anchor_tick = active_anchor_tick_reg;
  assign cfg_anchor_frame = active_anchor_frame_reg;
  assign cfg_min_grant = active_min_grant_reg;
  assign cfg_poll_words = active_poll_words_reg;
  assign cfg_poll_interval = active_poll_interval_reg;
  assign cfg_wait_bin = active_wait_bin_reg;
  assign cfg_fh_enable = active_fh_enable_reg;
  assign cfg_fh_eligible = active_fh_eligible_reg;
  assign cfg_fh_alloc_id = active_fh_alloc_id_reg;
  assign cfg_fh_onu = active_fh_onu_reg;
  assign cfg_fh_phase = active_fh_phase_reg;
  assign cfg_fh_spacing = active_fh_spacing_reg;
  assign cfg_fh_splits = active_fh_splits_reg;
  assign cfg_fh_profile = active_fh_profile_reg;
  assign cfg_fh_fixed_words = active_fh_fixed_words_reg;
  assign cfg_fh_regrant_bound = active_fh_regrant_bound_reg;
  assign cfg_fh_generation = active_fh_generation_reg;
  assign cfg_fh_flush = active_fh_flush_reg;
  assign cfg_onu_active = active_onu_active_reg;
  assign cfg_onu_eqd = active_onu_eqd_reg;
  assign cfg_profile_overhead = active_profile_overhead_reg;
  assign cfg_quiet_enable = active_quiet_enable_reg;
  assign cfg_quiet_start = active_quiet_start_reg;
  assign cfg_quiet_length = active_quiet_length_reg;
  assign cfg_quiet_alloc_id = active_quiet_alloc_id_reg;
  assign cfg_quiet_wavelength = active_quiet_wavelength_reg;
  assign cfg_onu_wavelength = active_onu_wavelength_reg;
  assign cfg_fh_wavelength = active_fh_wavelength_reg;

endmodule
