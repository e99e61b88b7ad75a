// Protocol and occupancy checks for dsc_fifo.
`include "dsc_widths.vh"

module dsc_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // OCCUPANCY
  assert_count_range :
  assert property (count <= DEPTH)
  else $error("fifo count %0d above depth %0d", count, DEPTH);

  assert_no_overflow :
  assert property (count == DEPTH |-> !s_ready)
  else $error("fifo full but ready");

  assert_no_underflow :
  assert property (m_valid == (count != 0))
  else $error("fifo valid %0b with count %0d", m_valid, count);

  // HANDSHAKES
  // A producer that withdraws a word against a full FIFO loses it.
  assert_input_held :
  assert property (s_valid && !s_ready |=> s_valid && $stable(s_data))
  else $error("fifo input withdrawn before it was taken");

  assert_output_held :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("fifo output changed before it was taken");

  assert_known_control :
  assert property (!$isunknown({s_valid, m_ready}))
  else $error("fifo handshake input unknown");

  // CONTENT
  // Every word taken leaves exactly once, in order and unchanged.
  logic [WIDTH-1:0] expected       [$];
  logic [WIDTH-1:0] expected_head;
  int               expected_count;

  // The queue methods act at once, so the count and head are taken from the
  // queue after them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (m_valid && m_ready && expected.size() != 0) void'(expected.pop_front());
      if (s_valid && s_ready) expected.push_back(s_data);
    end
    expected_count <= expected.size();
    expected_head  <= (expected.size() != 0) ? expected[0] : '0;
  end

  assert_word_held :
  assert property (m_valid |-> expected_count != 0)
  else $error("fifo valid with no word held");

  assert_word_in_order :
  assert property (m_valid |-> m_data === expected_head)
  else $error("fifo output %0h, expected %0h", m_data, expected_head);

  assert_count_matches :
  assert property (count == expected_count)
  else $error("fifo count %0d with %0d words taken and not yet left", count, expected_count);

endmodule
