module dsc_hold_watch (
    input logic   frame_start,
    input logic   adv_tready,
    input logic   sts_tvalid,
    input logic   sts_tready,
    input longint cycle
);

  // From the cycle after each strobe: the first cycle with the advance
  // stream ready, the cycles with the status stream ready and those in which
  // a status beat waited. Each strobe keeps the figures of the interval
  // before it, and restart() starts the current interval again. As with
  // dsc_list_capture, the test that watches calls sample() at each rising
  // edge.
  int unsigned strobes = 0;
  longint      advance_release = -1;
  int unsigned status_ready = 0;
  int unsigned status_waiting = 0;
  longint      previous_advance_release = -1;
  int unsigned previous_status_ready = 0;
  int unsigned previous_status_waiting = 0;

  function automatic void sample();
    if (frame_start) begin
      strobes++;
      previous_advance_release = advance_release;
      previous_status_ready = status_ready;
      previous_status_waiting = status_waiting;
      advance_release = -1;
      status_ready = 0;
      status_waiting = 0;
    end else begin
      if (adv_tready && advance_release < 0) advance_release = cycle;
      if (sts_tready) status_ready++;
      if (sts_tvalid && !sts_tready) status_waiting++;
    end
  endfunction

  function automatic void restart();
    advance_release = -1;
    status_ready = 0;
    status_waiting = 0;
  endfunction

endmodule
