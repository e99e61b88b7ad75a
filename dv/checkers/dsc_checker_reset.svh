  default clocking @(posedge clk);
  endclocking

  // A reset of one cycle is already released when the assertions look at the
  // edge that sampled it low, so a flag set by that edge disables them too.
  logic reset_edge = 1'b0;

  always @(posedge clk) begin
    reset_edge <= !rst_n;
  end
