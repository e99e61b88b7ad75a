// Fault sampling of the switch control behind the real time base and synchronizer.
module tb_dsc_protect_align;

  localparam int SYNC_DEPTH = 3;
  localparam int SPACING = 64;
  localparam int OFFSETS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // TIME BASE
  // No build is ever granted, so the time base only accepts strobes.
  logic        frame_start = 1'b0;
  logic [31:0] frame_number = '0;
  logic        ctrl_enable = 1'b0;
  logic [ 1:0] port_fault = 2'b00;
  wire  [ 4:0] running;
  wire         strobe_event;
  wire  [31:0] strobe_frame;

  dsc_timebase #(
      .ONUS(8),
      .LOOKAHEAD(2),
      .MIN_STROBE_SPACING(SPACING)
  ) u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(frame_start),
      .frame_number(frame_number),
      .record_deadline(16'd0),
      .tod(64'd0),
      .init_done(1'b1),
      .ctrl_enable(ctrl_enable),
      .cfg_frame_length(16'd100),
      .cfg_ratio_num(24'd1),
      .cfg_ratio_den(24'd1),
      .cfg_anchor_tick(64'd0),
      .cfg_anchor_frame(32'd0),
      .cfg_onu_eqd('0),
      .cfg_tod_threshold(32'd0),
      .running(running),
      .current_frame(),
      .adv_hold(),
      .sts_hold(),
      .ingest_drained(1'b1),
      .store_ready(1'b1),
      .ledger_settled(1'b1),
      .reports_idle(1'b1),
      .switch_request(),
      .switch_frame(),
      .switch_grant(1'b0),
      .strobe_event(strobe_event),
      .strobe_kind(),
      .strobe_frame(strobe_frame),
      .strobe_deadline(),
      .build_start(),
      .build_frame(),
      .build_done(1'b0),
      .build_busy(),
      .build_cycles_last(),
      .build_cycles_max(),
      .flush_request(),
      .flush_done(1'b0),
      .tod_offset(),
      .conv_in_valid(1'b0),
      .conv_in_arrival(64'd0),
      .conv_in_onu(8'd0),
      .conv_in_meta(32'd0),
      .conv_out_valid(),
      .conv_out_class(),
      .conv_out_frame(),
      .conv_out_word(),
      .conv_out_meta(),
      .event_timebase()
  );

  // SYNCHRONIZER AND SWITCH CONTROL, AS IN DSC_TOP
  wire [1:0] port_fault_sync;

  dsc_sync #(
      .WIDTH(2)
  ) u_fault_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(port_fault),
      .q(port_fault_sync)
  );

  dsc_regs_protect u_protect (
      .clk(clk),
      .rst_n(rst_n),
      .running(running[0]),
      .strobe_event(strobe_event),
      .fault_sync(port_fault_sync),
      .auto_enable(1'b0),
      .hold_off(8'd0),
      .force_write(1'b0),
      .force_port(1'b0),
      .force_frame(32'd0),
      .build_seen(1'b0),
      .latest_build_frame(32'd0),
      .build_request(1'b0),
      .current_frame(32'd0),
      .decide(1'b0),
      .decide_frame(32'd0),
      .switch_port(),
      .apply_switch(1'b0),
      .active_port(),
      .build_port(),
      .force_refused(),
      .switch_event(),
      .force_pending(),
      .force_pending_port(),
      .force_refused_status(),
      .last_cause(),
      .switch_frame(),
      .fault_level()
  );

  int errors = 0;

  task automatic fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endtask

  // TRIALS
  // Cycle c is the clock period that ends at the edge where the counter
  // becomes c, so a level for cycle c is driven at the falling edge before
  // it. A clearing strobe with both levels low comes first, then the strobe
  // of cycle t. Port 0 is high in cycle t - k alone. Port 1 rises in cycle
  // t - k and stays high past the strobe, or is high up to cycle t - k.
  task automatic trial(int k, bit falling);
    int clear_at;
    int t;
    bit expect0;
    bit expect1;
    @(negedge clk);
    clear_at = cycle + SPACING;
    t = clear_at + 2 * SPACING;
    while (cycle + 1 <= t + 20) begin
      int c = cycle + 1;
      frame_start = (c == clear_at) || (c == t);
      if (frame_start) frame_number = frame_number + 32'd1;
      port_fault[0] = (c == t - k);
      if (falling) port_fault[1] = (c > clear_at + 10) && (c <= t - k);
      else port_fault[1] = (c >= t - k) && (c <= t + 10);
      @(negedge clk);
    end
    frame_start = 1'b0;
    port_fault = 2'b00;

    expect0 = (k == SYNC_DEPTH);
    expect1 = falling ? (k <= SYNC_DEPTH) : (k >= SYNC_DEPTH);
    if (u_protect.fault_count_reg[8:0] !== 9'(expect0))
      fail($sformatf(
           "port 0 high in cycle t - %0d alone: count %0d, expected %0d",
           k,
           u_protect.fault_count_reg[8:0],
           expect0
           ));
    if (u_protect.fault_count_reg[17:9] !== 9'(expect1))
      fail($sformatf(
           "port 1 %s at cycle t - %0d: count %0d, expected %0d",
           falling ? "high up to" : "rising",
           k,
           u_protect.fault_count_reg[17:9],
           expect1
           ));
  endtask

  int strobes = 0;
  always @(posedge clk) if (strobe_event) strobes++;

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ctrl_enable = 1'b1;
    repeat (SPACING) @(negedge clk);
    for (int k = 1; k <= OFFSETS; k++) begin
      trial(k, 1'b0);
      trial(k, 1'b1);
    end
    if (strobes != 4 * OFFSETS)
      fail($sformatf("%0d strobes accepted, expected %0d", strobes, 4 * OFFSETS));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
