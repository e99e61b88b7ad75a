// Every multiplier size in use, random operands with resets in between.
module tb_dsc_mult;

  localparam LANES = 6;
  localparam CYCLE_LIMIT = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors[LANES];
  int checked[LANES];

  always #5 clk = ~clk;

  tb_dsc_mult_lane #(
      .A_WIDTH(32),
      .B_WIDTH(24)
  ) lane_32x24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[0]),
      .checked(checked[0])
  );

  tb_dsc_mult_lane #(
      .A_WIDTH(56),
      .B_WIDTH(22)
  ) lane_56x22 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[1]),
      .checked(checked[1])
  );

  tb_dsc_mult_lane #(
      .A_WIDTH(20),
      .B_WIDTH(24)
  ) lane_20x24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[2]),
      .checked(checked[2])
  );

  tb_dsc_mult_lane #(
      .A_WIDTH(40),
      .B_WIDTH(24)
  ) lane_40x24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[3]),
      .checked(checked[3])
  );

  tb_dsc_mult_lane #(
      .A_WIDTH(72),
      .B_WIDTH(24)
  ) lane_72x24 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[4]),
      .checked(checked[4])
  );

  tb_dsc_mult_lane #(
      .A_WIDTH(8),
      .B_WIDTH(8)
  ) lane_8x8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .errors (errors[5]),
      .checked(checked[5])
  );

  int total_errors;
  int total_checked;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) begin
      repeat ($urandom_range(1000, 3000)) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (2000) @(negedge clk);

    total_errors  = 0;
    total_checked = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_checked += checked[lane];
      if (checked[lane] < 5000) begin
        total_errors++;
        $error("lane %0d checked only %0d products", lane, checked[lane]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("%0d products checked", total_checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

endmodule
