// Access checks for dsc_ram_1r1w.
`include "dsc_widths.vh"

module dsc_ram_1r1w_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input logic                     clk,
    input logic                     read_enable,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] read_address,
    input logic                     write_enable,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] write_address
);

  default clocking @(posedge clk);
  endclocking

  // The wrapper has no reset, so once its enables are driven from reset state
  // they must stay known. Before the first reset edge they may be unknown.
  logic driven = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown({read_enable, write_enable})) begin
      driven <= 1'b1;
    end
  end

  assert_known_enable :
  assert property (driven |-> !$isunknown({read_enable, write_enable}))
  else $error("ram enable unknown");

  assert_known_read :
  assert property (read_enable |-> !$isunknown(read_address) && read_address < DEPTH)
  else $error("ram read address %0h unknown or past depth %0d", read_address, DEPTH);

  assert_known_write :
  assert property (write_enable |-> !$isunknown(write_address) && write_address < DEPTH)
  else $error("ram write address %0h unknown or past depth %0d", write_address, DEPTH);

endmodule
