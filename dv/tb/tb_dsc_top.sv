`timescale 1ns / 1ps

module tb_dsc_top #(
    parameter integer ONUS = 128,
    parameter integer ALLOCS = 512,
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer LOOKAHEAD = 8,
    parameter integer MAX_RECORDS = 1024,
    parameter integer REPORT_DEPTH = 1024,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS = 4
);

  import dsc_tb_pkg::*;

  localparam string BUILD_NAME = (FH_ALLOCS != 1 || ONUS != 8) ? "default" :
      (WAVELENGTHS == 1) ? "small" : "small4";

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #0.9375 clk = ~clk;
  end

  initial rst_n = 1'b0;

  // DUT PORTS
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic [ 2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        adv_tvalid;
  logic        adv_tready;
  logic [63:0] adv_tdata;
  logic        adv_tlast;
  logic        sts_tvalid;
  logic        sts_tready;
  logic [63:0] sts_tdata;
  logic        sts_tlast;
  logic        rec_tvalid;
  logic        rec_tready;
  logic [63:0] rec_tdata;
  logic        rec_tlast;
  logic        rec_tdest;
  logic [ 1:0] port_fault;
  logic        frame_start;
  logic [31:0] frame_number;
  logic [15:0] record_deadline;
  logic [63:0] tod;
  logic        irq;

  // A netlist is built for one build and takes no parameters.
  dsc_top
`ifndef DSC_NETLIST
  #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .LOOKAHEAD     (LOOKAHEAD),
      .MAX_RECORDS   (MAX_RECORDS),
      .REPORT_DEPTH  (REPORT_DEPTH),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS   (WAVELENGTHS)
  )
`endif
  dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (apb_psel),
      .s_apb_penable    (apb_penable),
      .s_apb_pwrite     (apb_pwrite),
      .s_apb_paddr      (apb_paddr),
      .s_apb_pwdata     (apb_pwdata),
      .s_apb_pstrb      (apb_pstrb),
      .s_apb_pprot      (apb_pprot),
      .s_apb_prdata     (apb_prdata),
      .s_apb_pready     (apb_pready),
      .s_apb_pslverr    (apb_pslverr),
      .s_axis_adv_tvalid(adv_tvalid),
      .s_axis_adv_tready(adv_tready),
      .s_axis_adv_tdata (adv_tdata),
      .s_axis_adv_tlast (adv_tlast),
      .s_axis_sts_tvalid(sts_tvalid),
      .s_axis_sts_tready(sts_tready),
      .s_axis_sts_tdata (sts_tdata),
      .s_axis_sts_tlast (sts_tlast),
      .m_axis_rec_tvalid(rec_tvalid),
      .m_axis_rec_tready(rec_tready),
      .m_axis_rec_tdata (rec_tdata),
      .m_axis_rec_tlast (rec_tlast),
      .m_axis_rec_tdest (rec_tdest),
      .frame_start      (frame_start),
      .frame_number     (frame_number),
      .record_deadline  (record_deadline),
      .tod              (tod),
      .port_fault       (port_fault),
      .irq              (irq)
  );

  // BUS-FUNCTIONAL MODELS
  logic apb_hold;
  logic strobe_missed;
  logic strobe_prompt;
  logic strobe_open;

  dsc_apb_master apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .hold   (apb_hold),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  dsc_du_source du (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(adv_tvalid),
      .tready(adv_tready),
      .tdata (adv_tdata),
      .tlast (adv_tlast)
  );

  dsc_burst_receiver #(
      .ONUS       (ONUS),
      .ALLOCS     (ALLOCS),
      .FH_ALLOCS  (FH_ALLOCS),
      .WAVELENGTHS(WAVELENGTHS)
  ) receiver (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .rec_tvalid (rec_tvalid),
      .rec_tready (rec_tready),
      .rec_tdata  (rec_tdata),
      .rec_tlast  (rec_tlast),
      .rec_tdest  (rec_tdest),
      .tvalid     (sts_tvalid),
      .tready     (sts_tready),
      .tdata      (sts_tdata),
      .tlast      (sts_tlast)
  );

  // Both ports' framers run from one frame sync. The framer of port 0 drives
  // the strobe and the record stream's TREADY, and each framer takes the
  // lists whose TDEST names its port.
  dsc_framer #(.PORT(0), .SINK(1)) framer (
      .wavelengths    (WAVELENGTHS),
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (frame_start),
      .frame_number   (frame_number),
      .record_deadline(record_deadline),
      .rec_tvalid     (rec_tvalid),
      .rec_tready     (rec_tready),
      .rec_tdata      (rec_tdata),
      .rec_tlast      (rec_tlast),
      .rec_tdest      (rec_tdest)
  );

  dsc_framer #(.PORT(1), .SINK(0)) framer1 (
      .wavelengths    (WAVELENGTHS),
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_start    (),
      .frame_number   (),
      .record_deadline(),
      .rec_tvalid     (rec_tvalid),
      .rec_tready     (),
      .rec_tdata      (rec_tdata),
      .rec_tlast      (rec_tlast),
      .rec_tdest      (rec_tdest)
  );

  dsc_tod_source tod_source (
      .clk(clk),
      .tod(tod)
  );

  dsc_scoreboard #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .MAX_SPLITS    (MAX_SPLITS),
      .LOOKAHEAD     (LOOKAHEAD),
      .MAX_RECORDS   (MAX_RECORDS),
      .REPORT_DEPTH  (REPORT_DEPTH),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS   (WAVELENGTHS)
  ) scoreboard (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .adv_tvalid     (adv_tvalid),
      .adv_tready     (adv_tready),
      .adv_tdata      (adv_tdata),
      .adv_tlast      (adv_tlast),
      .sts_tvalid     (sts_tvalid),
      .sts_tready     (sts_tready),
      .sts_tdata      (sts_tdata),
      .sts_tlast      (sts_tlast),
      .rec_tvalid     (rec_tvalid),
      .rec_tready     (rec_tready),
      .rec_tdata      (rec_tdata),
      .rec_tlast      (rec_tlast),
      .rec_tdest      (rec_tdest),
      .frame_start    (frame_start),
      .frame_number   (frame_number),
      .record_deadline(record_deadline),
      .tod            (tod),
      .irq            (irq),
      .port_fault     (port_fault),
      .strobe_missed  (strobe_missed),
      .strobe_prompt  (strobe_prompt),
      .strobe_open    (strobe_open)
  );

  dsc_cover #(.ONUS(ONUS), .FH_ALLOCS(FH_ALLOCS), .LOOKAHEAD(LOOKAHEAD)) cover_points (.*);

  // LISTS AND HOLDS SEEN AT THE PORTS
  dsc_list_capture sent (
      .rst_n     (rst_n),
      .rec_tvalid(rec_tvalid),
      .rec_tready(rec_tready),
      .rec_tdata (rec_tdata),
      .rec_tlast (rec_tlast),
      .rec_tdest (rec_tdest),
      .cycle     (framer.cycle)
  );

  dsc_hold_watch holds (
      .frame_start(frame_start),
      .adv_tready (adv_tready),
      .sts_tvalid (sts_tvalid),
      .sts_tready (sts_tready),
      .cycle      (framer.cycle)
  );

  // TEST SELECTION
  // Every test module is a top of its own and runs only when +test=NAME names
  // it, so that one build holds all tests. A test reads its variant from
  // +variant=N.
  string test_name = "";
  int    variant = 0;
  int    tests_selected = 0;

  function automatic bit selected(input string name);
    if (!$value$plusargs("test=%s", test_name) || test_name != name) return 0;
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    tests_selected++;
    return 1;
  endfunction

  initial begin
    #1;
    if (tests_selected != 1)
      $fatal(1, "%0d test modules answer +test=%s", tests_selected, test_name);
  end

  `include "dsc_tb_tasks.svh"

endmodule
