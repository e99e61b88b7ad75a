`timescale 1ns / 1ps

module dsc_axis_source (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tlast
);

  typedef struct {
    bit [63:0] data;
    bit        last;
  } beat_t;

  beat_t pending[$];
  int unsigned gap_percent = 0;  // chance of an idle cycle before a beat
  int unsigned beats_sent;
  bit          paused;

  // Run-time knobs start from known values whatever the simulator's start state
  initial begin
    beats_sent = 0;
    paused = 0;
  end

  function automatic void push(bit [63:0] data, bit last);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    pending.push_back(beat);
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !tvalid;
  endfunction

  function automatic int depth();
    return pending.size();
  endfunction

  // DRIVER
  // A beat is offered after a random gap and then held until it moves.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      tvalid <= 1'b0;
      tdata  <= '0;
      tlast  <= 1'b0;
    end else begin
      bit moved;
      moved = tvalid && tready;
      if (moved) beats_sent++;
      if (!tvalid || moved) begin
        if (pending.size() != 0 && !paused && ($urandom_range(99) >= gap_percent)) begin
          beat_t beat;
          beat = pending.pop_front();
          tvalid <= 1'b1;
          tdata  <= beat.data;
          tlast  <= beat.last;
        end else begin
          tvalid <= 1'b0;
          tdata  <= '0;
          tlast  <= 1'b0;
        end
      end
    end
  end

endmodule
