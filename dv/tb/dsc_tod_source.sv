`timescale 1ns / 1ps

module dsc_tod_source (
    input  logic        clk,
    output logic [63:0] tod
);

  bit [63:0] value;
  int unsigned ticks_per_cycle;

  initial begin
    value = 0;
    ticks_per_cycle = 0;
  end

  task automatic set(input bit [63:0] new_value);
    value = new_value;
  endtask

  always @(posedge clk) begin
    tod <= value;
    value = value + 64'(ticks_per_cycle);
  end

endmodule
