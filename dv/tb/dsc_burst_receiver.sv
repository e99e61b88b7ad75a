`timescale 1ns / 1ps

module dsc_burst_receiver #(
    parameter int ALLOCS = 512,
    parameter int FH_ALLOCS = 32
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        frame_start,
    input  logic        rec_tvalid,
    input  logic        rec_tready,
    input  logic [63:0] rec_tdata,
    input  logic        rec_tlast,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tlast
);

  import dsc_tb_pkg::*;

  typedef struct {
    bit [63:0] beats[2];
    int        strobes_left;
  } message_t;

  message_t    waiting[$];
  bit [63:0]   beat0;
  bit          have_beat0;
  tb_record_t  list[$];

  bit          send_outcomes = 1;
  bit          send_status = 1;
  int unsigned status_percent = 25;    // chance of a status report in a plain best-effort grant
  int unsigned outcome_delay_max = 2; // strobes before a frame's outcomes are sent
  int unsigned outcomes_sent;

  initial begin
    outcomes_sent = 0;
    have_beat0 = 0;
  end

  dsc_onu_model #(
      .ALLOCS   (ALLOCS),
      .FH_ALLOCS(FH_ALLOCS)
  ) onus ();

  dsc_axis_source stream (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tlast (tlast)
  );

  function automatic bit [63:0] header(bit [3:0] message_type, bit [15:0] tag, bit [31:0] frame);
    bit [63:0] beat;
    beat = '0;
    beat[63:60] = message_type;
    beat[47:32] = tag;
    beat[31:0] = frame;
    return beat;
  endfunction

  function automatic bit [63:0] outcome_beat(bit received, bit [15:0] granted, bit [15:0] used);
    bit [63:0] beat;
    beat = '0;
    beat[32] = received;
    beat[31:16] = granted;
    beat[15:0] = used;
    return beat;
  endfunction

  function automatic void hold_message(bit [63:0] first, bit [63:0] second, int delay);
    message_t message;
    message.beats[0] = first;
    message.beats[1] = second;
    message.strobes_left = delay;
    waiting.push_back(message);
  endfunction

  // BURSTS OF ONE LIST
  function automatic void receive_list();
    int delay;
    delay = 1 + $urandom_range(outcome_delay_max > 0 ? outcome_delay_max - 1 : 0);
    foreach (list[r]) begin
      tb_record_t record;
      bit [7:0] flags;
      int entry;
      bit received;
      int used;
      record = list[r];
      flags = rec_flags(record);
      entry = rec_entry(record);
      if (rec_size(record) == 0 || flags[FLAG_QUIET] || flags[FLAG_EMPTY]) continue;
      if (flags[FLAG_PINNED] && entry < FH_ALLOCS) begin
        onus.serve_pinned(entry, rec_frame(record), rec_start(record), rec_size(record),
                          received, used);
      end else begin
        received = 1;
        used = (entry < ALLOCS) ? onus.serve_best_effort(entry, rec_size(record)) : 0;
        if (send_status && entry < ALLOCS &&
            (flags[FLAG_STATUS_REQUEST] || $urandom_range(99) < status_percent)) begin
          bit [63:0] status;
          status = '0;
          status[23:0] = 24'(onus.backlog[entry]);
          hold_message(header(TYPE_STATUS, rec_tag(record), rec_frame(record)), status, delay);
        end
      end
      if (send_outcomes)
        hold_message(header(TYPE_OUTCOME, rec_tag(record), rec_frame(record)),
                     outcome_beat(received, rec_size(record), 16'(used)), delay);
    end
    list.delete();
  endfunction

  // Messages of one release go out in random order
  function automatic void release_due();
    message_t due[$];
    message_t kept[$];
    foreach (waiting[m]) begin
      if (waiting[m].strobes_left <= 1) due.push_back(waiting[m]);
      else begin
        message_t message;
        message = waiting[m];
        message.strobes_left--;
        kept.push_back(message);
      end
    end
    waiting = kept;
    due.shuffle();
    foreach (due[m]) begin
      stream.push(due[m].beats[0], 0);
      stream.push(due[m].beats[1], 1);
      outcomes_sent++;
    end
  endfunction

  // Raw message, for malformed and out-of-place outcomes
  task automatic send_beats(input bit [63:0] beats[$], input bit lasts[$]);
    foreach (beats[b]) stream.push(beats[b], lasts[b]);
  endtask

  task automatic send_outcome(input bit [15:0] tag, input bit [31:0] frame, input bit received,
                              input bit [15:0] granted, input bit [15:0] used);
    stream.push(header(TYPE_OUTCOME, tag, frame), 0);
    stream.push(outcome_beat(received, granted, used), 1);
  endtask

  task automatic send_status_report(input bit [15:0] tag, input bit [31:0] frame,
                                    input bit [23:0] occupancy);
    bit [63:0] status;
    status = '0;
    status[23:0] = occupancy;
    stream.push(header(TYPE_STATUS, tag, frame), 0);
    stream.push(status, 1);
  endtask

  function automatic bit idle();
    return stream.idle() && waiting.size() == 0;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      list.delete();
      have_beat0 = 0;
    end else begin
      if (frame_start) release_due();
      if (rec_tvalid && rec_tready) begin
        if (!have_beat0) begin
          beat0 = rec_tdata;
          have_beat0 = 1;
        end else begin
          list.push_back({beat0, rec_tdata});
          have_beat0 = 0;
        end
        if (rec_tlast) begin
          have_beat0 = 0;
          receive_list();
        end
      end
    end
  end

endmodule
