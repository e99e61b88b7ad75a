module dsc_formal_reg_slice #(
    parameter int WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tag,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;

  dsc_reg_slice #(
      .WIDTH(WIDTH)
  ) slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  dsc_formal_token #(
      .WIDTH   (WIDTH),
      .CAPACITY(2)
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

endmodule
