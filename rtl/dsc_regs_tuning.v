// ONU tuning table and the blackouts that each switch hands to the build.

`include "dsc_widths.vh"

module dsc_regs_tuning #(
    parameter integer ONUS = 128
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
    write_words,
    apply_next,
    apply_moves,
    clear_moves,
    commit_switch,
    shadow_frame_length,
    active_frame_length,
    shadow_onu_wavelength,
    active_onu_wavelength,
    onu_eqd_next,
    onu_eqd_now,
    shadow_onu_tune_words,
    cfg_onu_moving,
    cfg_onu_tune_need
);

  `include "dsc_defs.vh"

  // APB BUS
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;

  // ADDRESS MAP
  localparam [6:0] TUNE_REGION = 7'h08;  // 0x1000

  // SWITCH COPIES
  localparam integer ONU_GROUP = 8;  // ONUs per copy of the switch enable
  localparam integer COPIES = (ONUS + ONU_GROUP - 1) / ONU_GROUP;

  input wire clk;
  input wire rst_n;

  // APB side
  input wire [ADDR_W-1:2] address;  // word address at the port
  input wire [ADDR_W-1:2] read_address;  // registered word address of a read
  input wire [ADDR_W-1:2] write_address;  // registered word address of a write
  output wire hit;
  output reg [DATA_W-1:0] read_data;
  input wire write_enable;
  input wire [1:0] write_strobe;  // strobes of the low half
  input wire [WORD_W-1:0] write_words;  // low half of the write word

  // Switch steps
  input wire apply_next;  // high in the cycle before the switch cycle
  input wire apply_moves;  // the switch serves a build, so changes are moves and rises
  input wire clear_moves;  // a grant with no switch
  input wire commit_switch;  // the switch copies the shadow copy

  // Both copies, and the delays before and after the switch
  input wire [WORD_W-1:0] shadow_frame_length;
  input wire [WORD_W-1:0] active_frame_length;
  input wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  input wire [ONUS*WAVELENGTH_W-1:0] active_onu_wavelength;
  input wire [ONUS*WORD_W-1:0] onu_eqd_next;
  input wire [ONUS*WORD_W-1:0] onu_eqd_now;

  // Shadow copy for the commit checks
  output wire [ONUS*WORD_W-1:0] shadow_onu_tune_words;

  // Blackouts of the build that the switch starts
  output wire [ONUS-1:0] cfg_onu_moving;
  output wire [ONUS*WORD_W-1:0] cfg_onu_tune_need;

  reg [ONUS*WORD_W-1:0] shadow_tune_words_reg;
  reg [ONUS-1:0] moving_reg;
  reg [ONUS*WORD_W-1:0] tune_need_reg;

  integer i;
  genvar g;

  // READ VIEW
  wire [6:0] onu_index = address[8:2];
  wire [6:0] read_onu_index = read_address[8:2];
  reg onu_selected;

  assign hit = (address[15:9] == TUNE_REGION) && ({25'd0, onu_index} < ONUS);

  always @* begin
    read_data = 32'd0;
    for (i = 0; i < ONUS; i = i + 1) begin
      onu_selected = {25'd0, read_onu_index} == i;
      read_data = read_data | ({DATA_W{onu_selected}} & {
        16'd0, shadow_tune_words_reg[i*WORD_W+:WORD_W]
      });
    end
  end

  // SHADOW TABLE
  wire [6:0] write_onu_index = write_address[8:2];
  wire write_hit = (write_address[15:9] == TUNE_REGION) && ({25'd0, write_onu_index} < ONUS);
  wire [ONUS-1:0] select = {{(ONUS - 1) {1'b0}}, write_enable & write_hit} << write_onu_index;

  generate
    for (g = 0; g < ONUS; g = g + 1) begin : tune_entry
      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_tune_words_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (select[g]) begin
          if (write_strobe[1]) begin
            shadow_tune_words_reg[g*WORD_W+8+:8] <= write_words[15:8];
          end
          if (write_strobe[0]) begin
            shadow_tune_words_reg[g*WORD_W+:8] <= write_words[7:0];
          end
        end
      end
    end
  endgenerate

  // BLACKOUTS AND TUNING NEED
  // Taken at the switch from the copy and port that the build uses and the delay
  // presented before it, in two steps ahead of the switch: the move, its
  // TUNE_WORDS and FL(Y), then T + E_Y - E_{Y-1} in one three-input add. The
  // need is clamped to FL(Y) as it is loaded. The need is the only active form
  // of TUNE_WORDS, so the table has no active copy of its own.
  localparam integer SUM_W = WORD_W + 2;

  // FL(Y) is copied per group of ONUs, because one register would drive the
  // clamp compare and select of every ONU (384 loads a bit).
  (* keep *) reg [COPIES-1:0] source_reg;  // from the shadow copy
  (* keep *) reg [COPIES*WORD_W-1:0] frame_length_next_reg;
  reg [ONUS-1:0] moving_next_reg;
  reg [ONUS*WORD_W-1:0] tune_next_reg;
  reg [ONUS*SUM_W-1:0] sum_reg;

  wire [WORD_W-1:0] frame_length_next = commit_switch ? shadow_frame_length : active_frame_length;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_reg <= {COPIES{1'b0}};
      frame_length_next_reg <= {(COPIES * WORD_W) {1'b0}};
    end else begin
      source_reg <= {COPIES{commit_switch}};
      frame_length_next_reg <= {COPIES{frame_length_next}};
    end
  end

  generate
    for (g = 0; g < ONUS; g = g + 1) begin : onu_rise
      wire wavelength_changed = shadow_onu_wavelength[g*WAVELENGTH_W+:WAVELENGTH_W] !=
          active_onu_wavelength[g*WAVELENGTH_W+:WAVELENGTH_W];
      wire moving = source_reg[g/ONU_GROUP] & wavelength_changed;

      always @(posedge clk) begin
        if (!rst_n) begin
          moving_next_reg[g] <= 1'b0;
          tune_next_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          sum_reg[g*SUM_W+:SUM_W] <= {SUM_W{1'b0}};
        end else begin
          moving_next_reg[g] <= moving;
          tune_next_reg[g*WORD_W+:WORD_W] <= moving ? shadow_tune_words_reg[g*WORD_W+:WORD_W] :
              {WORD_W{1'b0}};
          sum_reg[g*SUM_W+:SUM_W] <= {2'b00, tune_next_reg[g*WORD_W+:WORD_W]} +
              {2'b00, onu_eqd_next[g*WORD_W+:WORD_W]} - {2'b00, onu_eqd_now[g*WORD_W+:WORD_W]};
        end
      end
    end
  endgenerate

  // The blackouts load with the active copy, through copies of the switch flop.
  // A switch that serves no build and a grant with nothing switched both clear
  // them, and both reach only the valid flags: the grant decision is late in
  // its cycle and would otherwise load every flop of the table.
  (* keep *)reg [COPIES-1:0] apply_reg;
  (* keep *)reg [COPIES-1:0] moves_valid_reg;

  generate
    for (g = 0; g < COPIES; g = g + 1) begin : switch_copy
      always @(posedge clk) begin
        if (!rst_n) begin
          apply_reg[g] <= 1'b0;
          moves_valid_reg[g] <= 1'b0;
        end else begin
          apply_reg[g] <= apply_next;
          if (apply_reg[g]) begin
            moves_valid_reg[g] <= apply_moves;
          end else if (clear_moves) begin
            moves_valid_reg[g] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  generate
    for (g = 0; g < ONUS; g = g + 1) begin : onu_need
      wire [SUM_W-1:0] sum = sum_reg[g*SUM_W+:SUM_W];
      wire [WORD_W-1:0] frame_length = frame_length_next_reg[(g/ONU_GROUP)*WORD_W+:WORD_W];
      wire rise = ~sum[SUM_W-1] & (sum != {SUM_W{1'b0}});
      wire clamped = sum[SUM_W-2:0] > {1'b0, frame_length};

      always @(posedge clk) begin
        if (!rst_n) begin
          moving_reg[g] <= 1'b0;
          tune_need_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
        end else if (apply_reg[g/ONU_GROUP]) begin
          // A move with no positive sum is still blacked out, with a need of 0
          moving_reg[g] <= moving_next_reg[g] | rise;
          if (!rise) begin
            tune_need_reg[g*WORD_W+:WORD_W] <= {WORD_W{1'b0}};
          end else if (clamped) begin
            tune_need_reg[g*WORD_W+:WORD_W] <= frame_length;
          end else begin
            tune_need_reg[g*WORD_W+:WORD_W] <= sum[WORD_W-1:0];
          end
        end
      end

      assign cfg_onu_moving[g] = moving_reg[g] & moves_valid_reg[g/ONU_GROUP];
      assign cfg_onu_tune_need[g*WORD_W+:WORD_W] = tune_need_reg[g*WORD_W+:WORD_W] &
          {WORD_W{moves_valid_reg[g/ONU_GROUP]}};
    end
  endgenerate

  // OUTPUTS
  assign shadow_onu_tune_words = shadow_tune_words_reg;

  // The register unit selects this view only on a hit, so the region bits are not read
  wire unused_read_region = &{1'b0, read_address[ADDR_W-1:9]};

endmodule
