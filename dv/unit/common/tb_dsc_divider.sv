// Every divider size in use, random and edge operands with resets in between.
module tb_dsc_divider;

  localparam LANES = 4;
  localparam CYCLE_LIMIT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors[LANES];
  int checked[LANES];

  always #5 clk = ~clk;

  tb_dsc_divider_lane #(
      .NUMERATOR_WIDTH  (72),
      .DENOMINATOR_WIDTH(24)
  ) lane_72_24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[0]),
      .checked(checked[0])
  );

  tb_dsc_divider_lane #(
      .NUMERATOR_WIDTH  (88),
      .DENOMINATOR_WIDTH(24)
  ) lane_88_24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[1]),
      .checked(checked[1])
  );

  tb_dsc_divider_lane #(
      .NUMERATOR_WIDTH  (40),
      .DENOMINATOR_WIDTH(24)
  ) lane_40_24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[2]),
      .checked(checked[2])
  );

  tb_dsc_divider_lane #(
      .NUMERATOR_WIDTH  (32),
      .DENOMINATOR_WIDTH(16)
  ) lane_32_16 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[3]),
      .checked(checked[3])
  );

  int total_errors;
  int total_checked;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (6) begin
      repeat ($urandom_range(3000, 8000)) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (5000) @(negedge clk);

    total_errors  = 0;
    total_checked = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_checked += checked[lane];
      if (checked[lane] < 300) begin
        total_errors++;
        $error("lane %0d checked only %0d quotients", lane, checked[lane]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("%0d quotients checked", total_checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

endmodule
