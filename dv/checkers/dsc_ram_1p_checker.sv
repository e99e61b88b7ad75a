// Access checks for dsc_ram_1p.
module dsc_ram_1p_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input logic                     clk,
    input logic                     enable,
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] address
);

  default clocking @(posedge clk);
  endclocking

  // The wrapper has no reset, so the enable must be known from the first
  // clock on.
  assert_known_enable :
  assert property (!$isunknown(enable))
  else $error("ram enable unknown");

  assert_known_access :
  assert property (enable |-> !$isunknown({write_enable, address}))
  else $error("ram access with unknown address or direction");

  assert_address_range :
  assert property (enable |-> address < DEPTH)
  else $error("ram address %0d past depth %0d", address, DEPTH);

endmodule
