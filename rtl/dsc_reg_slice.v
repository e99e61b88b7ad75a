// Full-throughput valid/ready register slice with a skid register.

`include "dsc_widths.vh"

module dsc_reg_slice #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              m_valid_reg;
  reg  [WIDTH-1:0] m_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              s_ready_reg;

  reg              m_valid_next;
  reg              skid_valid_next;

  wire             accept = s_valid & s_ready_reg;
  wire             output_free = ~m_valid_reg | m_ready;

  // HANDSHAKE
  always @* begin
    m_valid_next    = m_valid_reg;
    skid_valid_next = skid_valid_reg;

    if (output_free) begin
      m_valid_next    = skid_valid_reg | accept;
      skid_valid_next = 1'b0;
    end else if (accept) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b0;
    end else begin
      m_valid_reg    <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg    <= ~skid_valid_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (output_free) begin
      if (skid_valid_reg) begin
        m_data_reg <= skid_data_reg;
      end else if (accept) begin
        m_data_reg <= s_data;
      end
    end else if (accept) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
