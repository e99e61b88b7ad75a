// Random traffic test of dsc_reg_slice against a queue model.
module tb_dsc_reg_slice;

  parameter WIDTH = 24;

  localparam CYCLE_LIMIT = 100000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             s_valid = 1'b0;
  logic             s_ready;
  logic [WIDTH-1:0] s_data = '0;
  logic             m_valid;
  logic             m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;

  always #5 clk = ~clk;

  dsc_reg_slice #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // MODEL AND MONITOR
  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int flushed = 0;
  int cycles_in_reset = 0;
  bit offer_pending = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      flushed += expected.size();
      expected.delete();
      cycles_in_reset <= cycles_in_reset + 1;
      offer_pending   <= 1'b0;
      // Ready and valid drop one clock into the synchronous reset.
      if ((s_ready !== 1'b0 || m_valid !== 1'b0) && cycles_in_reset > 0) begin
        errors++;
        $error("handshake active while in reset");
      end
    end else begin
      cycles_in_reset <= 0;
      if (expected.size() > 2) begin
        errors++;
        $error("slice took %0d words", expected.size());
      end
      if (m_valid !== (expected.size() != 0)) begin
        errors++;
        $error("valid %0b, model holds %0d", m_valid, expected.size());
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $error("word taken from an empty slice");
        end else begin
          if (m_data !== expected[0]) begin
            errors++;
            $error("read %h, expected %h", m_data, expected[0]);
          end
          void'(expected.pop_front());
        end
        pops++;
      end
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
        pushes++;
      end
      offer_pending <= s_valid && !s_ready;
    end
  end

  // DRIVER
  int source_chance = 50;
  int sink_chance = 50;
  bit force_offer = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom});
  endfunction

  always @(negedge clk) begin
    if (force_offer) begin
      s_valid <= 1'b1;
      s_data  <= random_word();
    end else if (!offer_pending || !rst_n) begin
      s_valid <= ($urandom_range(99) < source_chance);
      s_data  <= random_word();
    end
    m_ready <= ($urandom_range(99) < sink_chance);
  end

  // SEQUENCES
  task automatic run(input int cycles, input int source, input int sink);
    source_chance = source;
    sink_chance   = sink;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset for a few cycles under traffic and offer a word in the first
  // cycle after it.
  task automatic reset_under_traffic(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    force_offer = 1'b1;
    @(negedge clk);
    force_offer = 1'b0;
  endtask

  int throughput_start;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    force_offer = 1'b1;
    @(negedge clk);
    force_offer = 1'b0;

    run(3000, 50, 50);

    // Full and empty
    run(10, 100, 0);
    if (s_ready !== 1'b0 || m_valid !== 1'b1) begin
      errors++;
      $error("slice not full after filling");
    end
    run(10, 0, 100);
    if (m_valid !== 1'b0 || s_ready !== 1'b1) begin
      errors++;
      $error("slice not empty after draining");
    end

    // Throughput
    throughput_start = pops;
    run(1000, 100, 100);
    if (pops - throughput_start < 997) begin
      errors++;
      $error("%0d words in 1000 cycles at full rate", pops - throughput_start);
    end

    // Reset in mid-traffic
    repeat (20) begin
      run($urandom_range(5, 200), $urandom_range(20, 100), $urandom_range(20, 100));
      reset_under_traffic($urandom_range(1, 3));
    end

    run(3000, 90, 30);
    run(3000, 30, 90);
    run(3000, 100, 75);
    run(20, 0, 100);

    if (pushes < 4000 || pushes != pops + flushed) begin
      errors++;
      $error("%0d words in, %0d out and %0d flushed after draining", pushes, pops, flushed);
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d words passed", pops);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
  end

endmodule
