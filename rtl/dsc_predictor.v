// Grant predictor: banked report store, slot binning, carries and slot demand to the splitter.

`include "dsc_widths.vh"

module dsc_predictor #(
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer LOOKAHEAD = 8,
    parameter integer REPORT_DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,

    output wire init_done_predictor,

    // Frame sequence
    input  wire                          strobe_event,
    input  wire [`DSC_STROBE_KIND_W-1:0] strobe_kind,
    input  wire [      `DSC_FRAME_W-1:0] strobe_frame,
    output wire                          store_ready,
    input  wire                          flush_request,
    output wire                          flush_done,

    // Report writes from the ingest
    input wire                           store_write_valid,
    input wire [       `DSC_FRAME_W-1:0] store_write_frame,
    input wire [    `DSC_FH_INDEX_W-1:0] store_write_index,
    input wire [        `DSC_WORD_W-1:0] store_write_word,
    input wire [`DSC_REPORT_BYTES_W-1:0] store_write_bytes,
    input wire                           store_write_late,
    input wire [  `DSC_GENERATION_W-1:0] store_write_generation,

    // Build
    input wire                    build_start,
    input wire [`DSC_FRAME_W-1:0] build_frame,

    // Active configuration
    input wire [                `DSC_WORD_W-1:0] cfg_wait_bin,
    input wire [                  FH_ALLOCS-1:0] cfg_fh_enable,
    input wire [      FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_phase,
    input wire [      FH_ALLOCS*`DSC_WORD_W-1:0] cfg_fh_spacing,
    input wire [    FH_ALLOCS*`DSC_SPLITS_W-1:0] cfg_fh_splits,
    input wire [FH_ALLOCS*`DSC_GENERATION_W-1:0] cfg_fh_generation,
    input wire [                  FH_ALLOCS-1:0] cfg_fh_flush,
    input wire                                   switch_grant,
    input wire [               `DSC_EPOCH_W-1:0] cfg_epoch,

    // Regrant from the ledger
    input wire [FH_ALLOCS*`DSC_BYTES_W-1:0] regrant_bytes,

    // Carry additions from the splitter and the packer
    input wire                       splitter_carry_valid,
    input wire [`DSC_FH_INDEX_W-1:0] splitter_carry_index,
    input wire [   `DSC_BYTES_W-1:0] splitter_carry_bytes,
    input wire                       packer_carry_valid,
    input wire [`DSC_FH_INDEX_W-1:0] packer_carry_index,
    input wire [   `DSC_BYTES_W-1:0] packer_carry_bytes,

    // Slot demand to the splitter
    output wire                       m_slot_valid,
    input  wire                       m_slot_ready,
    output wire                       m_slot_end,
    output wire [`DSC_FH_INDEX_W-1:0] m_slot_index,
    output wire [    `DSC_SLOT_W-1:0] m_slot_number,
    output wire [   `DSC_BYTES_W-1:0] m_slot_bytes,

    // Ledger byte events
    output wire                           ledger_report_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] ledger_report_index,
    output wire [`DSC_REPORT_BYTES_W-1:0] ledger_report_bytes,
    output wire                           ledger_flush_valid,
    output wire [    `DSC_FH_INDEX_W-1:0] ledger_flush_index,
    output wire [       `DSC_BYTES_W-1:0] ledger_flush_bytes,

    // Wait histogram
    output wire                              wait_valid,
    output wire [$clog2(`DSC_HIST_BINS)-1:0] wait_bin,
    output wire [   `DSC_REPORT_BYTES_W-1:0] wait_bytes,

    output wire [`DSC_EVENT_COUNT-1:0] event_predictor
);

  `include "dsc_defs.vh"

  wire                      store_flush_busy;
  wire                      drain_enable;
  wire                      drain_busy;
  wire                      drain_valid;
  wire [    FH_INDEX_W-1:0] drain_index;
  wire [        WORD_W-1:0] drain_word;
  wire [REPORT_BYTES_W-1:0] drain_bytes;
  wire [  GENERATION_W-1:0] drain_generation;
  wire                      store_flush_valid;
  wire [    FH_INDEX_W-1:0] store_flush_index;
  wire [REPORT_BYTES_W-1:0] store_flush_bytes;
  wire                      bank_full;

  wire                      drain_flush_valid;
  wire [    FH_INDEX_W-1:0] drain_flush_index;
  wire [REPORT_BYTES_W-1:0] drain_flush_bytes;
  wire                      carry_add_valid;
  wire [    FH_INDEX_W-1:0] carry_add_index;
  wire [REPORT_BYTES_W-1:0] carry_add_bytes;
  wire                      carry_take_valid;
  wire [    FH_INDEX_W-1:0] carry_take_index;
  wire [       BYTES_W-1:0] carry_take_bytes;
  wire                      walk_allowed;

  wire                      carry_flush_busy;
  wire                      carry_flush_valid;
  wire                      carry_flush_accept;
  wire [    FH_INDEX_W-1:0] carry_flush_index;
  wire [       BYTES_W-1:0] carry_flush_bytes;

  // REPORT STORE
  dsc_predictor_store #(
      .LOOKAHEAD(LOOKAHEAD),
      .REPORT_DEPTH(REPORT_DEPTH)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .strobe_event(strobe_event),
      .strobe_kind(strobe_kind),
      .strobe_frame(strobe_frame),
      .store_ready(store_ready),
      .flush_request(flush_request),
      .flush_busy(store_flush_busy),
      .store_write_valid(store_write_valid),
      .store_write_frame(store_write_frame),
      .store_write_index(store_write_index),
      .store_write_word(store_write_word),
      .store_write_bytes(store_write_bytes),
      .store_write_late(store_write_late),
      .store_write_generation(store_write_generation),
      .build_start(build_start),
      .build_frame(build_frame),
      .drain_enable(drain_enable),
      .drain_busy(drain_busy),
      .drain_valid(drain_valid),
      .drain_index(drain_index),
      .drain_word(drain_word),
      .drain_bytes(drain_bytes),
      .drain_generation(drain_generation),
      .flush_valid(store_flush_valid),
      .flush_index(store_flush_index),
      .flush_bytes(store_flush_bytes),
      .report_valid(ledger_report_valid),
      .report_index(ledger_report_index),
      .report_bytes(ledger_report_bytes),
      .bank_full(bank_full)
  );

  // BINNING, SLOT DEMAND AND WALK
  dsc_predictor_slots #(
      .FH_ALLOCS (FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done_predictor),
      .cfg_epoch(cfg_epoch),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_generation(cfg_fh_generation),
      .build_start(build_start),
      .drain_enable(drain_enable),
      .drain_busy(drain_busy),
      .walk_allowed(walk_allowed),
      .drain_valid(drain_valid),
      .drain_index(drain_index),
      .drain_word(drain_word),
      .drain_bytes(drain_bytes),
      .drain_generation(drain_generation),
      .drain_flush_valid(drain_flush_valid),
      .drain_flush_index(drain_flush_index),
      .drain_flush_bytes(drain_flush_bytes),
      .carry_add_valid(carry_add_valid),
      .carry_add_index(carry_add_index),
      .carry_add_bytes(carry_add_bytes),
      .carry_take_valid(carry_take_valid),
      .carry_take_index(carry_take_index),
      .carry_take_bytes(carry_take_bytes),
      .regrant_bytes(regrant_bytes),
      .wait_valid(wait_valid),
      .wait_bin(wait_bin),
      .wait_bytes(wait_bytes),
      .m_slot_valid(m_slot_valid),
      .m_slot_ready(m_slot_ready),
      .m_slot_end(m_slot_end),
      .m_slot_index(m_slot_index),
      .m_slot_number(m_slot_number),
      .m_slot_bytes(m_slot_bytes)
  );

  // CARRIES
  dsc_predictor_carry #(
      .FH_ALLOCS(FH_ALLOCS)
  ) u_carry (
      .clk(clk),
      .rst_n(rst_n),
      .build_start(build_start),
      .switch_grant(switch_grant),
      .cfg_fh_flush(cfg_fh_flush),
      .flush_request(flush_request),
      .flush_busy(carry_flush_busy),
      .drain_add_valid(carry_add_valid),
      .drain_add_index(carry_add_index),
      .drain_add_bytes(carry_add_bytes),
      .splitter_carry_valid(splitter_carry_valid),
      .splitter_carry_index(splitter_carry_index),
      .splitter_carry_bytes(splitter_carry_bytes),
      .packer_carry_valid(packer_carry_valid),
      .packer_carry_index(packer_carry_index),
      .packer_carry_bytes(packer_carry_bytes),
      .take_valid(carry_take_valid),
      .take_index(carry_take_index),
      .take_bytes(carry_take_bytes),
      .walk_allowed(walk_allowed),
      .flush_valid(carry_flush_valid),
      .flush_accept(carry_flush_accept),
      .flush_index(carry_flush_index),
      .flush_bytes(carry_flush_bytes)
  );

  // FLUSH LANE
  // Store and drain flushes never share a cycle, because each comes from its
  // own bank read slot. A carry flush takes a cycle that neither uses.
  wire report_flush = store_flush_valid | drain_flush_valid;

  assign carry_flush_accept = carry_flush_valid & ~report_flush;

  reg                  flush_valid_reg;
  reg                  flush_report_reg;
  reg [FH_INDEX_W-1:0] flush_index_reg;
  reg [   BYTES_W-1:0] flush_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_valid_reg  <= 1'b0;
      flush_report_reg <= 1'b0;
    end else begin
      flush_valid_reg  <= report_flush | carry_flush_valid;
      flush_report_reg <= report_flush;
    end
  end

  always @(posedge clk) begin
    if (store_flush_valid) begin
      flush_index_reg <= store_flush_index;
      flush_bytes_reg <= {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, store_flush_bytes};
    end else if (drain_flush_valid) begin
      flush_index_reg <= drain_flush_index;
      flush_bytes_reg <= {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, drain_flush_bytes};
    end else begin
      flush_index_reg <= carry_flush_index;
      flush_bytes_reg <= carry_flush_bytes;
    end
  end

  assign ledger_flush_valid = flush_valid_reg;
  assign ledger_flush_index = flush_index_reg;
  assign ledger_flush_bytes = flush_bytes_reg;

  // DISABLE WALK
  reg  flush_active_reg;
  reg  flush_done_reg;

  wire flush_quiet = ~store_flush_busy & ~carry_flush_busy & ~flush_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_active_reg <= 1'b0;
      flush_done_reg   <= 1'b0;
    end else begin
      flush_done_reg <= flush_active_reg & ~flush_request & flush_quiet;
      if (flush_request) begin
        flush_active_reg <= 1'b1;
      end else if (flush_quiet) begin
        flush_active_reg <= 1'b0;
      end
    end
  end

  assign flush_done = flush_done_reg;

  // EVENTS
  reg [EVENT_COUNT-1:0] events;

  always @* begin
    events                     = {EVENT_COUNT{1'b0}};
    events[EV_ADV_BANK_FULL]   = bank_full;
    events[EV_FLUSHED_REPORTS] = flush_valid_reg & flush_report_reg;
  end

  assign event_predictor = events;

endmodule
