module dsc_formal_token #(
    parameter int WIDTH = 4,
    parameter int CAPACITY = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tag,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int COUNT_W = $clog2(CAPACITY + 2);

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;

  // ENTRIES HELD
  logic [COUNT_W-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= '0;
    end else begin
      held_reg <= held_reg + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // TRACKED ENTRY
  // One entry, chosen by the free input tag, is followed from its push to
  // its pop. place_reg counts the entries ahead of it.
  logic               tracked_reg;
  logic [WIDTH-1:0]   tracked_data_reg;
  logic [COUNT_W-1:0] place_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
    end else if (tracked_reg) begin
      if (pop) begin
        if (place_reg == '0) tracked_reg <= 1'b0;
        place_reg <= place_reg - 1'b1;
      end
    end else if (push && tag) begin
      tracked_reg      <= 1'b1;
      tracked_data_reg <= s_data;
      place_reg        <= held_reg - COUNT_W'(pop);
    end
  end

  // PROPERTIES
  // The harness starts from any state, so nothing is checked before the first
  // reset.
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) begin
      assert (held_reg <= CAPACITY);
      assert (m_valid == (held_reg != '0));
      assert (!tracked_reg || place_reg < held_reg);
      if (tracked_reg && pop && place_reg == '0) assert (m_data == tracked_data_reg);
    end
  end

endmodule
