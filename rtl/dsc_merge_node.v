// Two-input merge of sorted key streams into a small output FIFO.

`include "dsc_widths.vh"

module dsc_merge_node #(
    parameter integer DATA_W  = 26,
    parameter integer KEY_LSB = 9,
    parameter integer KEY_W   = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_left_valid,
    output wire              s_left_ready,
    input  wire [DATA_W-1:0] s_left_data,
    input  wire              s_right_valid,
    output wire              s_right_ready,
    input  wire [DATA_W-1:0] s_right_data,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data
);

  localparam integer END_BIT = DATA_W - 1;
  localparam integer FIFO_DEPTH = 2;
  localparam integer FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  wire                    fifo_ready;
  wire [FIFO_COUNT_W-1:0] fifo_count;

  wire                    left_end = s_left_data[END_BIT];
  wire                    right_end = s_right_data[END_BIT];
  wire [       KEY_W-1:0] left_key = s_left_data[KEY_LSB+:KEY_W];
  wire [       KEY_W-1:0] right_key = s_right_data[KEY_LSB+:KEY_W];
  wire                    both = s_left_valid & s_right_valid;

  // SELECTION
  // The left input holds the lower entry indices, so it wins a tie.
  wire                    left_first = left_key <= right_key;
  wire                    take_left = both & ~left_end & (right_end | left_first);
  wire                    take_right = both & ~right_end & (left_end | ~left_first);
  wire                    take_end = both & left_end & right_end;
  wire                    push = fifo_ready & (take_left | take_right | take_end);
  wire [      DATA_W-1:0] push_data = take_right ? s_right_data : s_left_data;

  assign s_left_ready  = fifo_ready & (take_left | take_end);
  assign s_right_ready = fifo_ready & (take_right | take_end);

  // OUTPUT FIFO
  dsc_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) output_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data (push_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (fifo_count)
  );

  wire unused_count = ^fifo_count;

endmodule
