// Random traffic test of dsc_reg_slice against a queue model.
module tb_dsc_reg_slice;

  parameter WIDTH = 24;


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

  `include "stream_stimulus.svh"

  initial begin
    repeat (3) @(negedge clk);
    leave_reset();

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

    check_throughput();
    resets_in_traffic(20);

    run(3000, 90, 30);
    run(3000, 30, 90);
    run(3000, 100, 75);
    run(20, 0, 100);

    finish_test();
  end

endmodule
