// Shadow copy of the scalar registers and the flop tables, with its APB read view.

`include "dsc_widths.vh"

module dsc_regs_shadow #(
    parameter integer ONUS = 128,
    parameter integer FH_ALLOCS = 32
) (
    clk,
    rst_n,
    address,
    read_address,
    write_address,
    hit,
    read_data,
    write_enable,
    write_strobe,
    write_data,
    onu_write_strobe,
    onu_write_data,
    port_write_strobe,
    port_write_data,
    shadow_frame_length,
    shadow_ratio_num,
    shadow_ratio_den,
    shadow_anchor_tick,
    shadow_anchor_frame,
    shadow_min_grant,
    shadow_poll_words,
    shadow_poll_interval,
    shadow_wait_bin,
    shadow_fh_enable,
    shadow_fh_alloc_id,
    shadow_fh_onu,
    shadow_fh_phase,
    shadow_fh_spacing,
    shadow_fh_splits,
    shadow_fh_profile,
    shadow_fh_fixed_words,
    shadow_fh_regrant_bound,
    shadow_fh_wavelength,
    shadow_onu_active,
    shadow_onu_ranged0,
    shadow_onu_ranged1,
    shadow_onu_eqd0,
    shadow_onu_eqd1,
    shadow_onu_wavelength,
    shadow_profile_overhead,
    shadow_quiet_enable,
    shadow_quiet_start,
    shadow_quiet_length,
    shadow_quiet_alloc_id,
    shadow_quiet_wavelength
);

  `include "dsc_defs.vh"

  // APB BUS
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;
  localparam integer STRB_W = `DSC_APB_STRB_W;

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
  localparam [6:0] PORT1_REGION = 7'h0A;  // 0x1400
  localparam [11:0] PROFILE_REGION = 12'h0A0;  // 0x0A00
  localparam [10:0] QUIET_REGION = 11'h052;  // 0x0A40
  localparam integer GUARD_W = 8;
  localparam integer ONU_IDS = 1 << ONU_W;
  input wire clk;
  input wire rst_n;

  // APB side
  input wire [ADDR_W-1:2] address;  // word address at the port
  input wire [ADDR_W-1:2] read_address;  // registered word address of a read
  input wire [ADDR_W-1:2] write_address;  // registered word address of a write
  output wire hit;
  output reg [DATA_W-1:0] read_data;
  input wire write_enable;
  input wire [STRB_W-1:0] write_strobe;
  input wire [DATA_W-1:0] write_data;
  input wire [STRB_W-1:0] onu_write_strobe;  // copies of write_strobe and write_data
  input wire [DATA_W-1:0] onu_write_data;  // for the ONU table
  input wire [1:0] port_write_strobe;  // copies of the low half for the port 1 table
  input wire [WORD_W-1:0] port_write_data;

  // Shadow copy
  output wire [WORD_W-1:0] shadow_frame_length;
  output wire [RATIO_W-1:0] shadow_ratio_num;
  output wire [RATIO_W-1:0] shadow_ratio_den;
  output wire [TIME_W-1:0] shadow_anchor_tick;
  output wire [FRAME_W-1:0] shadow_anchor_frame;
  output wire [WORD_W-1:0] shadow_min_grant;
  output wire [WORD_W-1:0] shadow_poll_words;
  output wire [WORD_W-1:0] shadow_poll_interval;
  output wire [WORD_W-1:0] shadow_wait_bin;
  output wire [FH_ALLOCS-1:0] shadow_fh_enable;
  output wire [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id;
  output wire [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu;
  output wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase;
  output wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing;
  output wire [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits;
  output wire [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile;
  output wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_fixed_words;
  output wire [FH_ALLOCS*REGRANT_W-1:0] shadow_fh_regrant_bound;
  output wire [FH_ALLOCS*WAVELENGTH_W-1:0] shadow_fh_wavelength;  // wavelength of the entry's ONU
  output wire [ONUS-1:0] shadow_onu_active;
  output wire [ONUS-1:0] shadow_onu_ranged0;
  output wire [ONUS-1:0] shadow_onu_ranged1;
  output wire [ONUS*WORD_W-1:0] shadow_onu_eqd0;
  output wire [ONUS*WORD_W-1:0] shadow_onu_eqd1;
  output wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  output wire [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead;
  output wire [QUIET_WINDOWS-1:0] shadow_quiet_enable;
  output wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start;
  output wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length;
  output wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] shadow_quiet_alloc_id;
  output wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength;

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
  reg [ONUS-1:0] shadow_onu_ranged0_reg;
  reg [ONUS-1:0] shadow_onu_ranged1_reg;
  reg [ONUS*WORD_W-1:0] shadow_onu_eqd0_reg;
  reg [ONUS*WORD_W-1:0] shadow_onu_eqd1_reg;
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
  reg [FH_ALLOCS*WAVELENGTH_W-1:0] shadow_fh_wavelength_reg;

  // REGION DECODE
  // One bit per region, in the order of REGION_* below
  localparam integer REGIONS = 6;
  localparam integer REGION_SCALAR = 0;
  localparam integer REGION_FH = 1;
  localparam integer REGION_ONU = 2;
  localparam integer REGION_PORT1 = 3;
  localparam integer REGION_PROFILE = 4;
  localparam integer REGION_QUIET = 5;

  function automatic [REGIONS-1:0] region_of;
    input [ADDR_W-1:2] word;
    reg [ADDR_W-1:0] byte_address;
    begin
      byte_address = {word, 2'b00};
      region_of = {REGIONS{1'b0}};
      region_of[REGION_SCALAR] = (byte_address >= ADDR_FRAME_LENGTH) &&
          (byte_address <= ADDR_WAIT_BIN);
      region_of[REGION_FH] = (byte_address[15:10] == FH_REGION) &&
          ({26'd0, byte_address[9:4]} < FH_ALLOCS);
      region_of[REGION_ONU] = (byte_address[15:9] == ONU_REGION) &&
          ({25'd0, byte_address[8:2]} < ONUS);
      region_of[REGION_PORT1] = (byte_address[15:9] == PORT1_REGION) &&
          ({25'd0, byte_address[8:2]} < ONUS);
      region_of[REGION_PROFILE] = byte_address[15:4] == PROFILE_REGION;
      region_of[REGION_QUIET] = byte_address[15:5] == QUIET_REGION;
    end
  endfunction

  assign hit = |region_of(address);

  // READ VIEW
  // Taken from the registered read address, one cycle after the hit
  wire [REGIONS-1:0] read_region = region_of(read_address);
  wire [ADDR_W-3:0] read_word = read_address[ADDR_W-1:2];
  wire [5:0] fh_index = read_address[9:4];
  wire [1:0] fh_word = read_address[3:2];
  wire [6:0] onu_index = read_address[8:2];
  wire [1:0] profile_index = read_address[3:2];
  wire [1:0] quiet_index = read_address[4:3];
  wire quiet_word = read_address[2];

  integer i;

  reg [DATA_W-1:0] scalar_data;
  reg [DATA_W-1:0] fh_data;
  reg [DATA_W-1:0] onu_data;
  reg [DATA_W-1:0] port1_data;
  reg [DATA_W-1:0] profile_data;
  reg [DATA_W-1:0] quiet_data;

  always @* begin
    case (read_word)
      ADDR_FRAME_LENGTH[ADDR_W-1:2]: scalar_data = {16'd0, shadow_frame_length_reg};
      ADDR_RATIO_NUM[ADDR_W-1:2]: scalar_data = {8'd0, shadow_ratio_num_reg};
      ADDR_RATIO_DEN[ADDR_W-1:2]: scalar_data = {8'd0, shadow_ratio_den_reg};
      ADDR_ANCHOR_TICK_LO[ADDR_W-1:2]: scalar_data = shadow_anchor_tick_reg[DATA_W-1:0];
      ADDR_ANCHOR_TICK_HI[ADDR_W-1:2]: scalar_data = shadow_anchor_tick_reg[TIME_W-1:DATA_W];
      ADDR_ANCHOR_FRAME[ADDR_W-1:2]: scalar_data = shadow_anchor_frame_reg;
      ADDR_MIN_GRANT[ADDR_W-1:2]: scalar_data = {16'd0, shadow_min_grant_reg};
      ADDR_POLL[ADDR_W-1:2]: scalar_data = {shadow_poll_interval_reg, shadow_poll_words_reg};
      ADDR_WAIT_BIN[ADDR_W-1:2]: scalar_data = {16'd0, shadow_wait_bin_reg};
      default: scalar_data = 32'd0;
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
    onu_data   = 32'd0;
    port1_data = 32'd0;
    for (i = 0; i < ONUS; i = i + 1) begin
      onu_selected = {25'd0, onu_index} == i;
      onu_data = onu_data | ({DATA_W{onu_selected}} & {
        shadow_onu_active_reg[i],
        shadow_onu_ranged1_reg[i],
        shadow_onu_ranged0_reg[i],
        11'd0,
        shadow_onu_wavelength_reg[i*WAVELENGTH_W+:WAVELENGTH_W],
        shadow_onu_eqd0_reg[i*WORD_W+:WORD_W]
      });
      port1_data = port1_data | ({DATA_W{onu_selected}} & {
        16'd0, shadow_onu_eqd1_reg[i*WORD_W+:WORD_W]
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
    read_data = ({DATA_W{read_region[REGION_SCALAR]}} & scalar_data) |
        ({DATA_W{read_region[REGION_FH]}} & fh_data) |
        ({DATA_W{read_region[REGION_ONU]}} & onu_data) |
        ({DATA_W{read_region[REGION_PORT1]}} & port1_data) |
        ({DATA_W{read_region[REGION_PROFILE]}} & profile_data) |
        ({DATA_W{read_region[REGION_QUIET]}} & quiet_data);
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
  wire write_port1_hit = (write_address[15:9] == PORT1_REGION) && ({25'd0, write_onu_index} < ONUS);
  wire write_profile_hit = write_address[15:4] == PROFILE_REGION;
  wire write_quiet_hit = write_address[15:5] == QUIET_REGION;

  wire scalar_write = write_enable;
  wire [FH_ALLOCS-1:0] fh_select = {{(FH_ALLOCS - 1) {1'b0}}, write_enable & write_fh_hit} <<
      write_fh_index;
  wire [ONUS-1:0] onu_select = {{(ONUS - 1) {1'b0}}, write_enable & write_onu_hit} <<
      write_onu_index;
  wire [ONUS-1:0] port1_select = {{(ONUS - 1) {1'b0}}, write_enable & write_port1_hit} <<
      write_onu_index;
  wire [PROFILES-1:0] profile_select = {{(PROFILES - 1) {1'b0}}, write_enable & write_profile_hit} <<
      write_profile_index;
  wire [QUIET_WINDOWS-1:0] quiet_select = {{(QUIET_WINDOWS - 1) {1'b0}}, write_enable & write_quiet_hit} <<
      write_quiet_index;

  // SHADOW SCALARS
  // Byte strobes act as write enables of the lanes they cover, here and in
  // every table below.
  integer scalar_lane;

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
      for (scalar_lane = 0; scalar_lane < STRB_W; scalar_lane = scalar_lane + 1) begin
        if (write_strobe[scalar_lane]) begin
          case (write_word_address)
            ADDR_ANCHOR_TICK_LO[ADDR_W-1:2]:
            shadow_anchor_tick_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            ADDR_ANCHOR_TICK_HI[ADDR_W-1:2]:
            shadow_anchor_tick_reg[DATA_W+scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            ADDR_ANCHOR_FRAME[ADDR_W-1:2]:
            shadow_anchor_frame_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            default: ;
          endcase
        end
      end
      for (scalar_lane = 0; scalar_lane < RATIO_W / 8; scalar_lane = scalar_lane + 1) begin
        if (write_strobe[scalar_lane]) begin
          case (write_word_address)
            ADDR_RATIO_NUM[ADDR_W-1:2]:
            shadow_ratio_num_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            ADDR_RATIO_DEN[ADDR_W-1:2]:
            shadow_ratio_den_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            default: ;
          endcase
        end
      end
      for (scalar_lane = 0; scalar_lane < WORD_W / 8; scalar_lane = scalar_lane + 1) begin
        if (write_strobe[scalar_lane]) begin
          case (write_word_address)
            ADDR_FRAME_LENGTH[ADDR_W-1:2]:
            shadow_frame_length_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            ADDR_MIN_GRANT[ADDR_W-1:2]:
            shadow_min_grant_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            ADDR_POLL[ADDR_W-1:2]:
            shadow_poll_words_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            ADDR_WAIT_BIN[ADDR_W-1:2]:
            shadow_wait_bin_reg[scalar_lane*8+:8] <= write_data[scalar_lane*8+:8];
            default: ;
          endcase
        end
        if (write_strobe[scalar_lane+2] && write_word_address == ADDR_POLL[ADDR_W-1:2]) begin
          shadow_poll_interval_reg[scalar_lane*8+:8] <= write_data[WORD_W+scalar_lane*8+:8];
        end
      end
    end
  end

  // SHADOW TABLES
  genvar g;
  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_entry
      integer lane;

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
              if (write_strobe[3]) begin
                shadow_fh_enable_reg[g] <= write_data[31];
              end
              if (write_strobe[2]) begin
                shadow_fh_onu_reg[g*ONU_W+:ONU_W] <= write_data[23:16];
              end
              if (write_strobe[1]) begin
                shadow_fh_alloc_id_reg[g*ALLOC_ID_W+8+:ALLOC_ID_W-8] <= write_data[ALLOC_ID_W-1:8];
              end
              if (write_strobe[0]) begin
                shadow_fh_alloc_id_reg[g*ALLOC_ID_W+:8] <= write_data[7:0];
              end
            end
            2'd1: begin
              for (lane = 0; lane < WORD_W / 8; lane = lane + 1) begin
                if (write_strobe[lane+2]) begin
                  shadow_fh_spacing_reg[g*WORD_W+lane*8+:8] <= write_data[WORD_W+lane*8+:8];
                end
                if (write_strobe[lane]) begin
                  shadow_fh_phase_reg[g*WORD_W+lane*8+:8] <= write_data[lane*8+:8];
                end
              end
            end
            2'd2: begin
              for (lane = 0; lane < WORD_W / 8; lane = lane + 1) begin
                if (write_strobe[lane+2]) begin
                  shadow_fh_fixed_words_reg[g*WORD_W+lane*8+:8] <= write_data[WORD_W+lane*8+:8];
                end
              end
              if (write_strobe[1]) begin
                shadow_fh_profile_reg[g*PROFILE_W+:PROFILE_W] <= write_data[9:8];
              end
              if (write_strobe[0]) begin
                shadow_fh_splits_reg[g*SPLITS_W+:SPLITS_W] <= write_data[SPLITS_W-1:0];
              end
            end
            default: begin
              for (lane = 0; lane < REGRANT_W / 8; lane = lane + 1) begin
                if (write_strobe[lane]) begin
                  shadow_fh_regrant_bound_reg[g*REGRANT_W+lane*8+:8] <= write_data[lane*8+:8];
                end
              end
            end
          endcase
        end
      end
    end

    for (g = 0; g < ONUS; g = g + 1) begin : onu_entry
      integer lane;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_onu_active_reg[g] <= 1'b0;
          shadow_onu_ranged0_reg[g] <= 1'b0;
          shadow_onu_ranged1_reg[g] <= 1'b0;
          shadow_onu_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
          shadow_onu_eqd0_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (onu_select[g]) begin
          if (onu_write_strobe[3]) begin
            shadow_onu_active_reg[g]  <= onu_write_data[31];
            shadow_onu_ranged1_reg[g] <= onu_write_data[30];
            shadow_onu_ranged0_reg[g] <= onu_write_data[29];
          end
          if (onu_write_strobe[2]) begin
            shadow_onu_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= onu_write_data[17:16];
          end
          for (lane = 0; lane < WORD_W / 8; lane = lane + 1) begin
            if (onu_write_strobe[lane]) begin
              shadow_onu_eqd0_reg[g*WORD_W+lane*8+:8] <= onu_write_data[lane*8+:8];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_onu_eqd1_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (port1_select[g]) begin
          for (lane = 0; lane < WORD_W / 8; lane = lane + 1) begin
            if (port_write_strobe[lane]) begin
              shadow_onu_eqd1_reg[g*WORD_W+lane*8+:8] <= port_write_data[lane*8+:8];
            end
          end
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
          if (profile_select[g] & write_strobe[0]) begin
            shadow_profile_guard_reg[g*GUARD_W+:GUARD_W] <= write_data[GUARD_W-1:0];
          end
          if (profile_select[g] & write_strobe[1]) begin
            shadow_profile_preamble_reg[g*GUARD_W+:GUARD_W] <= write_data[15:8];
          end
          if (profile_select[g] & write_strobe[2]) begin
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
      integer lane;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_quiet_enable_reg[g] <= 1'b0;
          shadow_quiet_start_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_quiet_length_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          shadow_quiet_alloc_id_reg[g*ALLOC_ID_W+:ALLOC_ID_W] <= {ALLOC_ID_W{1'b0}};
          shadow_quiet_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
        end else if (quiet_select[g]) begin
          if (write_quiet_word) begin
            if (write_strobe[3]) begin
              shadow_quiet_enable_reg[g] <= write_data[31];
            end
            if (write_strobe[2]) begin
              shadow_quiet_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= write_data[17:16];
            end
            if (write_strobe[1]) begin
              shadow_quiet_alloc_id_reg[g*ALLOC_ID_W+8+:ALLOC_ID_W-8] <= write_data[ALLOC_ID_W-1:8];
            end
            if (write_strobe[0]) begin
              shadow_quiet_alloc_id_reg[g*ALLOC_ID_W+:8] <= write_data[7:0];
            end
          end else begin
            for (lane = 0; lane < WORD_W / 8; lane = lane + 1) begin
              if (write_strobe[lane+2]) begin
                shadow_quiet_length_reg[g*WORD_W+lane*8+:8] <= write_data[WORD_W+lane*8+:8];
              end
              if (write_strobe[lane]) begin
                shadow_quiet_start_reg[g*WORD_W+lane*8+:8] <= write_data[lane*8+:8];
              end
            end
          end
        end
      end
    end
  endgenerate

  // ENTRY WAVELENGTHS
  // Registered from the shadow copy, which is frozen for at least two cycles
  // before any switch, so the switch takes a settled value and no ONU select
  // sits on the splitter's path. An ONU number past the table gives
  // wavelength 0.
  wire [ONU_IDS*WAVELENGTH_W-1:0] shadow_onu_wavelength_wide = {
    {((ONU_IDS - ONUS) * WAVELENGTH_W) {1'b0}}, shadow_onu_wavelength_reg
  };

  generate
    for (g = 0; g < FH_ALLOCS; g = g + 1) begin : fh_wavelength
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_fh_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <= {WAVELENGTH_W{1'b0}};
        end else begin
          shadow_fh_wavelength_reg[g*WAVELENGTH_W+:WAVELENGTH_W] <=
              shadow_onu_wavelength_wide[shadow_fh_onu_reg[g*ONU_W+:ONU_W]*WAVELENGTH_W+:WAVELENGTH_W];
        end
      end
    end
  endgenerate


  // OUTPUTS
  assign shadow_frame_length = shadow_frame_length_reg;
  assign shadow_ratio_num = shadow_ratio_num_reg;
  assign shadow_ratio_den = shadow_ratio_den_reg;
  assign shadow_anchor_tick = shadow_anchor_tick_reg;
  assign shadow_anchor_frame = shadow_anchor_frame_reg;
  assign shadow_min_grant = shadow_min_grant_reg;
  assign shadow_poll_words = shadow_poll_words_reg;
  assign shadow_poll_interval = shadow_poll_interval_reg;
  assign shadow_wait_bin = shadow_wait_bin_reg;
  assign shadow_fh_enable = shadow_fh_enable_reg;
  assign shadow_fh_alloc_id = shadow_fh_alloc_id_reg;
  assign shadow_fh_onu = shadow_fh_onu_reg;
  assign shadow_fh_phase = shadow_fh_phase_reg;
  assign shadow_fh_spacing = shadow_fh_spacing_reg;
  assign shadow_fh_splits = shadow_fh_splits_reg;
  assign shadow_fh_profile = shadow_fh_profile_reg;
  assign shadow_fh_fixed_words = shadow_fh_fixed_words_reg;
  assign shadow_fh_regrant_bound = shadow_fh_regrant_bound_reg;
  assign shadow_fh_wavelength = shadow_fh_wavelength_reg;
  assign shadow_onu_active = shadow_onu_active_reg;
  assign shadow_onu_ranged0 = shadow_onu_ranged0_reg;
  assign shadow_onu_ranged1 = shadow_onu_ranged1_reg;
  assign shadow_onu_eqd0 = shadow_onu_eqd0_reg;
  assign shadow_onu_eqd1 = shadow_onu_eqd1_reg;
  assign shadow_onu_wavelength = shadow_onu_wavelength_reg;
  assign shadow_profile_overhead = shadow_profile_overhead_reg;
  assign shadow_quiet_enable = shadow_quiet_enable_reg;
  assign shadow_quiet_start = shadow_quiet_start_reg;
  assign shadow_quiet_length = shadow_quiet_length_reg;
  assign shadow_quiet_alloc_id = shadow_quiet_alloc_id_reg;
  assign shadow_quiet_wavelength = shadow_quiet_wavelength_reg;

endmodule
