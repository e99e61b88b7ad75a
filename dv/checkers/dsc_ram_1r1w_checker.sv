// Access checks for dsc_ram_1r1w.
module dsc_ram_1r1w_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input logic                     clk,
    input logic                     read_enable,
    input logic [$clog2(DEPTH)-1:0] read_address,
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] write_address
);

  default clocking @(posedge clk);
  endclocking

  // The wrapper has no reset, so the enables must be known from the first
  // clock on.
  assert_known_enable :
  assert property (!$isunknown({read_enable, write_enable}))
  else $error("ram enable unknown");

  assert_known_read :
  assert property (read_enable |-> !$isunknown(read_address) && read_address < DEPTH)
  else $error("ram read address %0h unknown or past depth %0d", read_address, DEPTH);

  assert_known_write :
  assert property (write_enable |-> !$isunknown(write_address) && write_address < DEPTH)
  else $error("ram write address %0h unknown or past depth %0d", write_address, DEPTH);

endmodule
