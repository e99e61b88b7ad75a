module dsc_formal_fifo #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tag,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               s_ready;
  logic               m_valid;
  logic [WIDTH-1:0]   m_data;
  logic [COUNT_W-1:0] count;

  dsc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  dsc_formal_token #(
      .WIDTH   (WIDTH),
      .CAPACITY(DEPTH)
  ) token (
      .clk    (clk),
      .rst_n  (rst_n),
      .tag    (tag),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // COUNT PORT
  logic reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (reset_seen_reg && rst_n) assert (32'(count) == 32'(token.held_reg));
  end

endmodule
