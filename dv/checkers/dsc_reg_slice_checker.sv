// Handshake checks for dsc_reg_slice.
`include "dsc_widths.vh"

module dsc_reg_slice_checker #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // HANDSHAKES
  assert_input_held :
  assert property (s_valid && !s_ready |=> s_valid && $stable(s_data))
  else $error("slice input withdrawn before it was taken");

  assert_output_held :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data))
  else $error("slice output changed before it was taken");

  assert_known_control :
  assert property (!$isunknown({s_valid, m_ready, s_ready, m_valid}))
  else $error("slice handshake unknown");

  // OCCUPANCY
  // The slice holds at most two words, so it may never lose one.
  logic [1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 2'd0;
    end else begin
      held <= held + 2'(s_valid && s_ready) - 2'(m_valid && m_ready);
    end
  end

  assert_held_range :
  assert property (held <= 2)
  else $error("slice holds %0d words", held);

  assert_valid_when_held :
  assert property (m_valid == (held != 0))
  else $error("slice valid %0b with %0d words held", m_valid, held);

  // Ready rises one clock after reset ends.
  assert_ready_when_room :
  assert property ($past(rst_n) |-> s_ready == (held != 2))
  else $error("slice ready %0b with %0d words held", s_ready, held);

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
  else $error("slice valid with no word held");

  assert_word_in_order :
  assert property (m_valid |-> m_data === expected_head)
  else $error("slice output %0h, expected %0h", m_data, expected_head);

endmodule
