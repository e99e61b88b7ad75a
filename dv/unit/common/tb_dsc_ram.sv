// RAM wrappers in flops and in tiled macros, random accesses against arrays.
module tb_dsc_ram;

  localparam LANES = 14;
  localparam CYCLES = 20000;
  localparam CYCLE_LIMIT = 100000;

  logic clk = 1'b0;
  logic run = 1'b0;
  int errors[LANES];
  int checked[LANES];

  always #5 clk = ~clk;

  // ONE-PORT
  tb_dsc_ram_1p_lane #(
      .WIDTH(32),
      .DEPTH(64)
  ) flops_64x32 (
      .clk(clk),
      .run(run),
      .errors(errors[0]),
      .checked(checked[0])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(8),
      .DEPTH(100)
  ) flops_100x8 (
      .clk(clk),
      .run(run),
      .errors(errors[1]),
      .checked(checked[1])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(48),
      .DEPTH(1024)
  ) macros_1024x48 (
      .clk(clk),
      .run(run),
      .errors(errors[2]),
      .checked(checked[2])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(72),
      .DEPTH(512)
  ) macros_512x72 (
      .clk(clk),
      .run(run),
      .errors(errors[3]),
      .checked(checked[3])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(128),
      .DEPTH(1024)
  ) macros_1024x128 (
      .clk(clk),
      .run(run),
      .errors(errors[4]),
      .checked(checked[4])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(8),
      .DEPTH(2048)
  ) macros_2048x8 (
      .clk(clk),
      .run(run),
      .errors(errors[5]),
      .checked(checked[5])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(256),
      .DEPTH(2048)
  ) macros_2048x256 (
      .clk(clk),
      .run(run),
      .errors(errors[6]),
      .checked(checked[6])
  );
  tb_dsc_ram_1p_lane #(
      .WIDTH(100),
      .DEPTH(300)
  ) macros_300x100 (
      .clk(clk),
      .run(run),
      .errors(errors[7]),
      .checked(checked[7])
  );

  // ONE READ AND ONE WRITE PORT
  tb_dsc_ram_1r1w_lane #(
      .WIDTH(16),
      .DEPTH(32)
  ) flops_32x16 (
      .clk(clk),
      .run(run),
      .errors(errors[8]),
      .checked(checked[8])
  );
  tb_dsc_ram_1r1w_lane #(
      .WIDTH(8),
      .DEPTH(100)
  ) flops_1r1w_100x8 (
      .clk(clk),
      .run(run),
      .errors(errors[9]),
      .checked(checked[9])
  );
  tb_dsc_ram_1r1w_lane #(
      .WIDTH(24),
      .DEPTH(512)
  ) macros_512x24 (
      .clk(clk),
      .run(run),
      .errors(errors[10]),
      .checked(checked[10])
  );
  tb_dsc_ram_1r1w_lane #(
      .WIDTH(80),
      .DEPTH(512)
  ) macros_512x80 (
      .clk(clk),
      .run(run),
      .errors(errors[11]),
      .checked(checked[11])
  );
  tb_dsc_ram_1r1w_lane #(
      .WIDTH(128),
      .DEPTH(1024)
  ) macros_1r1w_1024x128 (
      .clk(clk),
      .run(run),
      .errors(errors[12]),
      .checked(checked[12])
  );
  tb_dsc_ram_1r1w_lane #(
      .WIDTH(50),
      .DEPTH(200)
  ) macros_200x50 (
      .clk(clk),
      .run(run),
      .errors(errors[13]),
      .checked(checked[13])
  );

  int total_errors;
  int total_checked;

  initial begin
    repeat (3) @(negedge clk);
    run = 1'b1;
    repeat (CYCLES) @(negedge clk);
    run = 1'b0;
    repeat (5) @(negedge clk);

    total_errors  = 0;
    total_checked = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_checked += checked[lane];
      if (checked[lane] < 5000) begin
        total_errors++;
        $error("lane %0d checked only %0d reads", lane, checked[lane]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("%0d read cycles checked", total_checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

endmodule
