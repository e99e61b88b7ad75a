`timescale 1ns / 1ps

module dsc_framer (
    input  logic        clk,
    input  logic        rst_n,
    output logic        frame_start,
    output logic [31:0] frame_number,
    output logic [15:0] record_deadline,
    input  logic        rec_tvalid,
    output logic        rec_tready,
    input  logic        rec_tlast
);

  typedef enum {
    READY_RANDOM,
    READY_ALTERNATE,
    READY_STALL
  } ready_mode_e;

  ready_mode_e ready_mode = READY_RANDOM;
  int unsigned ready_percent = 50;
  longint      cycle;
  longint      last_strobe_cycle;
  longint      last_list_end_cycle;
  bit          list_open;  // a list has begun and not yet ended
  bit          strobe_pending;
  bit [31:0]   pending_number;
  bit [15:0]   pending_deadline;
  int unsigned strobes;
  bit          toggle;

  initial begin
    cycle = 0;
    last_strobe_cycle = -1;
    last_list_end_cycle = -1;
    list_open = 0;
    strobe_pending = 0;
    pending_number = 0;
    pending_deadline = 0;
    strobes = 0;
    toggle = 0;
    frame_start <= 1'b0;
    frame_number <= '0;
    record_deadline <= '0;
    rec_tready <= 1'b0;
  end

  // STROBE
  // The strobe is driven for exactly one cycle, and frame_number and
  // record_deadline are scrambled outside it.
  task automatic strobe(input bit [31:0] number, input bit [15:0] deadline);
    strobe_pending = 1;
    pending_number = number;
    pending_deadline = deadline;
    @(posedge clk);
    while (strobe_pending) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (strobe_pending) begin
      frame_start <= 1'b1;
      frame_number <= pending_number;
      record_deadline <= pending_deadline;
      strobe_pending = 0;
      last_strobe_cycle = cycle + 1;
      strobes++;
    end else begin
      frame_start <= 1'b0;
      frame_number <= $urandom();
      record_deadline <= 16'($urandom());
    end
  end

  // SINK
  always @(posedge clk) begin
    if (rec_tvalid && rec_tready) begin
      list_open <= !rec_tlast;
      if (rec_tlast) last_list_end_cycle = cycle;
    end else if (rec_tvalid) begin
      list_open <= 1'b1;
    end
    if (!rst_n) list_open <= 1'b0;
    case (ready_mode)
      READY_ALTERNATE: begin
        toggle = !toggle;
        rec_tready <= toggle;
      end
      READY_STALL: rec_tready <= 1'b0;
      default: rec_tready <= ($urandom_range(99) < ready_percent);
    endcase
  end

endmodule
