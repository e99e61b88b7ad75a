// STREAM STIMULUS
// Random source and sink for the FIFO and register slice testbenches. The
// including module declares the handshake signals, errors, pushes, pops,
// flushed and offer_pending, which its monitor keeps.

localparam int CYCLE_LIMIT = 100000;

int source_chance = 50;
int sink_chance = 50;
bit force_offer = 1'b0;

function automatic logic [WIDTH-1:0] random_word();
  return WIDTH'({$urandom, $urandom});
endfunction

// An offer that was not taken stays on the bus, as the handshake requires.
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

// Leave reset and offer a word in the first cycle after it
task automatic leave_reset();
  rst_n = 1'b1;
  force_offer = 1'b1;
  @(negedge clk);
  force_offer = 1'b0;
endtask

task automatic reset_under_traffic(input int length);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (length) @(negedge clk);
  leave_reset();
endtask

task automatic check_throughput();
  int start;
  start = pops;
  run(1000, 100, 100);
  if (pops - start < 997) begin
    errors++;
    $error("%0d words in 1000 cycles at full rate", pops - start);
  end
endtask

task automatic resets_in_traffic(input int count);
  repeat (count) begin
    run($urandom_range(5, 200), $urandom_range(20, 100), $urandom_range(20, 100));
    reset_under_traffic($urandom_range(1, 3));
  end
endtask

// Every word pushed has left or was flushed by a reset
task automatic finish_test();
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
endtask

// WATCHDOG
initial begin
  repeat (CYCLE_LIMIT) @(posedge clk);
  $fatal(1, "watchdog: no end after %0d cycles", CYCLE_LIMIT);
end
