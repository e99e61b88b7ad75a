// Ledger timeout events: one OUT_TIMEOUT pulse for every entry closed with tags outstanding.

`include "dsc_widths.vh"

module dsc_ledger_timeouts #(
    parameter integer FH_ALLOCS = 32,
    parameter integer OUTCOME_FRAMES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                 close_valid,
    input wire                 close_quiet,  // an eviction or a stop, which counts no timeout
    input wire [FH_ALLOCS-1:0] timeout_mask, // entries of the closed slot with tags outstanding

    output wire event_timeout
);

  // SIZES
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer TIMEOUT_COUNT_W = $clog2(SLOTS * FH_ALLOCS + 1) + 1;
  localparam integer POP_W = $clog2(FH_ALLOCS + 1);

  // TIMEOUT COUNT
  // Every entry closed with tags outstanding counts once, one pulse a cycle.
  function [POP_W-1:0] ones;
    input [FH_ALLOCS-1:0] bits;
    integer b;
    begin
      ones = {POP_W{1'b0}};
      for (b = 0; b < FH_ALLOCS; b = b + 1) begin
        ones = ones + {{(POP_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  reg  [      FH_ALLOCS-1:0] timeout_bits_reg;
  reg  [          POP_W-1:0] timeout_ones_reg;
  reg  [TIMEOUT_COUNT_W-1:0] timeout_count_reg;
  reg                        timeout_pulse_reg;

  wire                       timeout_any = (timeout_count_reg != {TIMEOUT_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_bits_reg  <= {FH_ALLOCS{1'b0}};
      timeout_ones_reg  <= {POP_W{1'b0}};
      timeout_count_reg <= {TIMEOUT_COUNT_W{1'b0}};
      timeout_pulse_reg <= 1'b0;
    end else begin
      timeout_bits_reg <= (close_valid && !close_quiet) ? timeout_mask : {FH_ALLOCS{1'b0}};
      timeout_ones_reg <= ones(timeout_bits_reg);
      timeout_count_reg <= timeout_count_reg + {{(TIMEOUT_COUNT_W - POP_W) {1'b0}}, timeout_ones_reg} -
          {{(TIMEOUT_COUNT_W - 1) {1'b0}}, timeout_any};
      timeout_pulse_reg <= timeout_any;
    end
  end

  assign event_timeout = timeout_pulse_reg;

endmodule
