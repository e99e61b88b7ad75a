// Access checks for dsc_ram_1p.
`include "dsc_widths.vh"

module dsc_ram_1p_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input logic                     clk,
    input logic                     enable,
    input logic                     write_enable,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] address
);

  default clocking @(posedge clk);
  endclocking

  // The wrapper has no reset, so once its enable is driven from reset state
  // it must stay known. Before the first reset edge they may be unknown.
  logic driven = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown(enable)) begin
      driven <= 1'b1;
    end
  end

  assert_known_enable :
  assert property (driven |-> !$isunknown(enable))
  else $error("ram enable unknown");

  assert_known_access :
  assert property (enable |-> !$isunknown({write_enable, address}))
  else $error("ram access with unknown address or direction");

  assert_address_range :
  assert property (enable |-> address < DEPTH)
  else $error("ram address %0d past depth %0d", address, DEPTH);

endmodule
