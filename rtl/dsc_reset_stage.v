// One register stage of the synchronous reset, so the port drives a single flop per unit.
module dsc_reset_stage (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n_in;
  end

  assign rst_n_out = rst_n_reg;

endmodule
