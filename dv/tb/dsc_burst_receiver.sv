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
    input  logic        rec_tdest,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tlast
);

  import dsc_tb_pkg::*;

  // One receiver per port and wavelength, port 1's after port 0's
  dsc_channel_receiver channels[2*WAVELENGTHS];
  bit [63:0]   beat0;
  bit          have_beat0;
  tb_record_t  list[$];
  bit          list_port;

  bit          send_outcomes = 1;
  bit          send_status = 1;
  int unsigned status_percent = 25;    // chance of a status report in a plain best-effort grant
  int unsigned outcome_delay_max = 2; // strobes before a frame's outcomes are sent
  int unsigned wrong_port_percent = 0; // chance of a wrong-port copy of each message
  int unsigned outcomes_sent;

  // FIBER CUTS
  // A cut port's receivers hear no burst: every burst of a list sent on it is
  // reported missing, with no status report.
  bit          cut[2];
  int unsigned cut_bursts;      // bursts reported missing for a cut
  int unsigned unheard_bursts;  // and for ONUs out of sync

  initial begin
    outcomes_sent = 0;
    have_beat0 = 0;
    cut_bursts = 0;
    unheard_bursts = 0;
    foreach (cut[p]) cut[p] = 0;
    foreach (channels[c]) channels[c] = new(c % WAVELENGTHS, c >= WAVELENGTHS);
  end

  function automatic dsc_channel_receiver channel(bit port, int wavelength);
    return channels[(port ? WAVELENGTHS : 0) + wavelength];
  endfunction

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
    bit heard;
    delay = 1 + $urandom_range(outcome_delay_max > 0 ? outcome_delay_max - 1 : 0);
    if (list.size() != 0) onus.start_frame(rec_frame(list[0]), list_port);
    heard = !cut[list_port] && (list.size() == 0 || onus.hears(list_port));
    foreach (channels[c]) channels[c].wrong_port_percent = wrong_port_percent;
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
      if (!heard) begin
        burst.received = 0;
        burst.used = 0;
        if (cut[list_port]) cut_bursts++;
        else unheard_bursts++;
      end else if (flags[FLAG_PINNED] && entry < FH_ALLOCS) begin
        onus.transmit(record);
        onus.serve_pinned(entry, rec_frame(record), rec_start(record), rec_size(record),
                          burst.received, burst.used, int'(rec_onu(record)));
      end else begin
        onus.transmit(record);
        burst.received = 1;
        burst.used = (entry < ALLOCS) ? onus.serve_best_effort(entry, rec_size(record)) : 0;
        if (send_status && entry < ALLOCS &&
            (flags[FLAG_STATUS_REQUEST] || $urandom_range(99) < status_percent)) begin
          burst.status = 1;
          burst.occupancy = 24'(onus.backlog[entry]);
        end
      end
      if (rec_wavelength(record) < WAVELENGTHS)
        channel(list_port, rec_wavelength(record)).take(burst, delay, send_outcomes);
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
                              input bit [15:0] granted, input bit [15:0] used,
                              input bit port = 0);
    stream.push(message_header(TYPE_OUTCOME, tag, frame, port), 0);
    stream.push(outcome_beat(received, granted, used), 1);
  endtask

  task automatic send_status_report(input bit [15:0] tag, input bit [31:0] frame,
                                    input bit [23:0] occupancy, input bit port = 0);
    bit [63:0] status;
    status = '0;
    status[23:0] = occupancy;
    stream.push(message_header(TYPE_STATUS, tag, frame, port), 0);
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
      if (frame_start) begin
        release_due();
        onus.strobe_seen();
      end
      if (rec_tvalid && rec_tready) begin
        if (list.size() == 0 && !have_beat0) list_port = rec_tdest;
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
