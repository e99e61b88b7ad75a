// Full-queue and random traffic test of dsc_ledger_queue against a queue model.
module tb_dsc_ledger_queue;

  parameter int WIDTH = 16;
  parameter int DEPTH = 16;
  parameter int RESERVE = 2;
  parameter int RANDOM_CYCLES = 20000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             s_valid = 1'b0;
  logic [WIDTH-1:0] s_data = '0;
  logic             s_room;
  logic             m_valid;
  logic             m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;
  logic             overflow;

  always #5 clk = ~clk;

  dsc_ledger_queue #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .RESERVE(RESERVE)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_data  (s_data),
      .s_room  (s_room),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_data  (m_data),
      .overflow(overflow)
  );

  // MODEL AND MONITOR
  // The queue holds DEPTH entries behind its head register. An event is lost
  // only when it finds all of them taken and none moving to the head.
  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int losses = 0;
  int full_pushes = 0;
  int expect_loss = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  always @(posedge clk) begin
    bit full;
    bit pop;
    if (!rst_n) begin
      expected.delete();
    end else begin
      full = (expected.size() == DEPTH + 1);
      pop  = m_valid && m_ready;
      if (m_valid !== (expected.size() != 0)) begin
        fail($sformatf("valid %0b, model holds %0d", m_valid, expected.size()));
      end
      if (s_room !== (expected.size() <= DEPTH - RESERVE)) begin
        fail($sformatf("room %0b, model holds %0d", s_room, expected.size()));
      end
      if (pop) begin
        if (expected.size() == 0) begin
          fail("event taken from an empty queue");
        end else begin
          if (m_data !== expected[0]) fail($sformatf("read %h, expected %h", m_data, expected[0]));
          void'(expected.pop_front());
          pops++;
        end
      end
      if (s_valid) begin
        if (full && !pop) begin
          losses++;
          if (overflow !== 1'b1) fail("event lost without overflow");
          if (expect_loss == 0) fail("event lost in a test that expected none");
        end else begin
          if (overflow !== 1'b0) fail($sformatf("overflow with %0d held", expected.size()));
          if (full) full_pushes++;
          expected.push_back(s_data);
          pushes++;
        end
      end else if (overflow !== 1'b0) begin
        fail("overflow without a push");
      end
    end
  end

  // STIMULUS
  // Drivers change right after a clock edge.
  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic push(bit valid);
    s_valid = valid;
    s_data  = valid ? WIDTH'($urandom) : s_data;
  endtask

  // Waiting sources fill the queue up to the reserve with the head stalled,
  // the events that cannot wait take the reserve, and one more event comes in
  // the cycle the head pops.
  task automatic test_full_with_pop();
    int taken;
    m_ready = 1'b0;
    taken = 0;
    while (s_room) begin
      push(1);
      tick();
      taken++;
    end
    if (taken != DEPTH - RESERVE + 1) begin
      fail($sformatf("%0d waiting events taken before the room closed, expected %0d", taken,
                     DEPTH - RESERVE + 1));
    end
    repeat (RESERVE) begin
      push(1);
      tick();
    end
    push(0);
    tick();
    if (expected.size() != DEPTH + 1) fail($sformatf("queue holds %0d, not full", expected.size()));

    // a push into the full queue as its head pops
    push(1);
    m_ready = 1'b1;
    tick();
    push(0);
    m_ready = 1'b0;
    tick();
    if (full_pushes != 1) fail("no event taken by the full queue as its head popped");

    // twice in a row, and then a drain
    repeat (2) begin
      push(1);
      m_ready = 1'b1;
      tick();
    end
    push(0);
    while (m_valid) tick();
    m_ready = 1'b0;
    if (full_pushes != 3) fail($sformatf("%0d pushes into a full queue, expected 3", full_pushes));
    $display("full queue: %0d events taken while full and popping, errors %0d", full_pushes,
             errors);
  endtask

  // A push into the full queue without a pop is the one loss, and is flagged
  task automatic test_loss_flagged();
    m_ready = 1'b0;
    while (expected.size() < DEPTH + 1) begin
      push(1);
      tick();
    end
    expect_loss = 1;
    push(1);
    tick();
    push(0);
    expect_loss = 0;
    tick();
    if (losses != 1) fail($sformatf("%0d losses, expected 1", losses));
    m_ready = 1'b1;
    while (m_valid) tick();
    m_ready = 1'b0;
  endtask

  // Waiting sources push only with room, the others at random, at most
  // RESERVE of them while the room is closed, and the head stalls in bursts.
  task automatic test_random();
    int reserve_used;
    int stall;
    reserve_used = 0;
    stall = 0;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if (stall > 0) begin
        m_ready = 1'b0;
        stall--;
      end else begin
        m_ready = ($urandom_range(99) < 40);
        if ($urandom_range(99) == 0) stall = $urandom_range(40, 5);
      end
      if (s_room) reserve_used = 0;
      if (s_room && $urandom_range(99) < 60) begin
        push(1);
      end else if (reserve_used < RESERVE && $urandom_range(99) < 5) begin
        push(1);
        if (!s_room) reserve_used++;
      end else begin
        push(0);
      end
      tick();
    end
    push(0);
    m_ready = 1'b1;
    while (m_valid) tick();
    m_ready = 1'b0;
    $display("random: %0d pushes, %0d pops, %0d taken while full, errors %0d", pushes, pops,
             full_pushes, errors);
  endtask

  initial begin
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick();
    test_full_with_pop();
    test_loss_flagged();
    test_random();
    if (losses != 1) fail($sformatf("%0d events lost, expected the one flagged", losses));
    if (expected.size() != 0) fail($sformatf("%0d events left in the model", expected.size()));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
