`timescale 1ns / 1ps

module dsc_burst_receiver #(
    parameter int ONUS = 128,
    parameter int ALLOCS = 512,
    parameter int FH_ALLOCS = 32,
    parameter int WAVELENGTHS = 4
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

  dsc_channel_receiver channels[WAVELENGTHS];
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
    foreach (channels[w]) channels[w] = new(w);
  end

  dsc_onu_model #(
      .ONUS     (ONUS),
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
    return message_header(message_type, tag, frame);
  endfunction

  function automatic bit [63:0] outcome_beat(bit received, bit [15:0] granted, bit [15:0] used);
    bit [63:0] beat;
    beat = '0;
    beat[32] = received;
    beat[31:16] = granted;
    beat[15:0] = used;
    return beat;
  endfunction

  // BURSTS OF ONE LIST
  // The ONUs send the bursts of each wavelength's map, and that wavelength's
  // receiver reports them.
  function automatic void receive_list();
    int delay;
    delay = 1 + $urandom_range(outcome_delay_max > 0 ? outcome_delay_max - 1 : 0);
    if (list.size() != 0) onus.start_frame(rec_frame(list[0]));
    foreach (list[r]) begin
      tb_record_t record;
      bit [7:0] flags;
      int entry;
      burst_t burst;
      record = list[r];
      flags = rec_flags(record);
      entry = rec_entry(record);
      if (rec_size(record) == 0 || flags[FLAG_QUIET] || flags[FLAG_EMPTY]) continue;
      burst.record = record;
      burst.status = 0;
      burst.occupancy = 0;
      onus.transmit(record);
      if (flags[FLAG_PINNED] && entry < FH_ALLOCS) begin
        onus.serve_pinned(entry, rec_frame(record), rec_start(record), rec_size(record),
                          burst.received, burst.used);
      end else begin
        burst.received = 1;
        burst.used = (entry < ALLOCS) ? onus.serve_best_effort(entry, rec_size(record)) : 0;
        if (send_status && entry < ALLOCS &&
            (flags[FLAG_STATUS_REQUEST] || $urandom_range(99) < status_percent)) begin
          burst.status = 1;
          burst.occupancy = 24'(onus.backlog[entry]);
        end
      end
      if (rec_wavelength(record) < WAVELENGTHS)
        channels[rec_wavelength(record)].take(burst, delay, send_outcomes);
      else $error("receiver: record on wavelength %0d: %s", rec_wavelength(record),
                  record_text(record));
    end
    list.delete();
  endfunction

  // Messages of one release go out in random order, merged from every
  // wavelength's receiver into the one status stream
  function automatic void release_due();
    message_t due[$];
    foreach (channels[w]) channels[w].release_due(due);
    due.shuffle();
    foreach (due[m]) begin
      stream.push(due[m].beats[0], 0);
      stream.push(due[m].beats[1], 1);
      outcomes_sent++;
    end
  endfunction

  function automatic int unsigned errors();
    int unsigned total;
    total = onus.errors;
    foreach (channels[w]) total += channels[w].errors;
    return total;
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
    foreach (channels[w]) if (channels[w].waiting.size() != 0) return 0;
    return stream.idle();
  endfunction

  // MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (channels[w]) channels[w].clear();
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
