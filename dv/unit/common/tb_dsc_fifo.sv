// Random traffic test of dsc_fifo against a queue model.
module tb_dsc_fifo;

  parameter WIDTH = 16;
  parameter DEPTH = 5;

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_valid = 1'b0;
  logic                   s_ready;
  logic [      WIDTH-1:0] s_data = '0;
  logic                   m_valid;
  logic                   m_ready = 1'b0;
  logic [      WIDTH-1:0] m_data;
  logic [COUNT_WIDTH-1:0] count;

  always #5 clk = ~clk;

  dsc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // MODEL AND MONITOR
  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int flushed = 0;
  int cycles_since_reset = 0;
  int cycles_in_reset = 0;
  bit offer_pending = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      flushed += expected.size();
      expected.delete();
      cycles_since_reset <= 0;
      cycles_in_reset <= cycles_in_reset + 1;
      offer_pending <= 1'b0;
      // The ready flop drops one clock into the synchronous reset.
      if (s_ready !== 1'b0 && cycles_in_reset > 0) begin
        errors++;
        $error("ready while in reset");
      end
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;
      cycles_in_reset <= 0;
      if (count !== expected.size()) begin
        errors++;
        $error("count %0d, model holds %0d", count, expected.size());
      end
      if (m_valid !== (expected.size() != 0)) begin
        errors++;
        $error("valid %0b, model holds %0d", m_valid, expected.size());
      end
      if (cycles_since_reset > 0 && s_ready !== (expected.size() < DEPTH)) begin
        errors++;
        $error("ready %0b, model holds %0d", s_ready, expected.size());
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $error("word taken from an empty FIFO");
        end else if (m_data !== expected[0]) begin
          errors++;
          $error("read %h, expected %h", m_data, expected[0]);
          void'(expected.pop_front());
        end else begin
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
    run(DEPTH + 20, 100, 0);
    if (count !== DEPTH || s_ready !== 1'b0) begin
      errors++;
      $error("FIFO not full after filling: count %0d", count);
    end
    run(DEPTH + 20, 0, 100);
    if (count !== 0 || m_valid !== 1'b0) begin
      errors++;
      $error("FIFO not empty after draining: count %0d", count);
    end

    check_throughput();
    resets_in_traffic(20);

    run(3000, 90, 30);
    run(3000, 30, 90);
    run(DEPTH + 20, 0, 100);

    finish_test();
  end

endmodule
