`timescale 1ns / 1ps

module dsc_du_source (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [63:0] tdata,
    output logic        tlast
);

  import dsc_tb_pkg::*;

  int unsigned reports;

  initial reports = 0;

  dsc_axis_source stream (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tlast (tlast)
  );

  function automatic bit [63:0] report_beat1(bit [7:0] onu, bit [13:0] alloc_id,
                                             bit [15:0] bytes);
    bit [63:0] beat;
    beat = '0;
    beat[63:60] = TYPE_ADVANCE;
    beat[55:48] = onu;
    beat[45:32] = alloc_id;
    beat[15:0] = bytes;
    return beat;
  endfunction

  task automatic send_report(input bit [7:0] onu, input bit [13:0] alloc_id,
                             input bit [63:0] arrival, input bit [15:0] bytes);
    stream.push(arrival, 0);
    stream.push(report_beat1(onu, alloc_id, bytes), 1);
    reports++;
  endtask

  // Any run of beats, for malformed messages
  task automatic send_beats(input bit [63:0] beats[$], input bit lasts[$]);
    foreach (beats[b]) stream.push(beats[b], lasts[b]);
  endtask

  function automatic bit idle();
    return stream.idle();
  endfunction

endmodule
