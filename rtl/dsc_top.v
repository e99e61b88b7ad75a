// Upstream bandwidth scheduler top level: ten units on one clock

`include "dsc_widths.vh"

module dsc_top #(
    parameter integer ONUS = 128,
    parameter integer ALLOCS = 512,
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer LOOKAHEAD = 8,
    parameter integer MAX_RECORDS = 1024,
    parameter integer REPORT_DEPTH = 1024,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS = 4
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`DSC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`DSC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`DSC_APB_STRB_W-1:0] s_apb_pstrb,
    input  wire [`DSC_APB_PROT_W-1:0] s_apb_pprot,
    output wire [`DSC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // Advance reports
    input  wire                   s_axis_adv_tvalid,
    output wire                   s_axis_adv_tready,
    input  wire [`DSC_AXIS_W-1:0] s_axis_adv_tdata,
    input  wire                   s_axis_adv_tlast,

    // Status reports and outcomes
    input  wire                   s_axis_sts_tvalid,
    output wire                   s_axis_sts_tready,
    input  wire [`DSC_AXIS_W-1:0] s_axis_sts_tdata,
    input  wire                   s_axis_sts_tlast,

    // Records
    output wire                   m_axis_rec_tvalid,
    input  wire                   m_axis_rec_tready,
    output wire [`DSC_AXIS_W-1:0] m_axis_rec_tdata,
    output wire                   m_axis_rec_tlast,
    output wire                   m_axis_rec_tdest,

    // Framer and timing
    input wire                       frame_start,
    input wire [   `DSC_FRAME_W-1:0] frame_number,
    input wire [`DSC_DEADLINE_W-1:0] record_deadline,
    input wire [    `DSC_TIME_W-1:0] tod,

    // Port faults, asynchronous
    input wire [1:0] port_fault,

    output wire irq
);

  `include "dsc_defs.vh"

  // ACTIVE CONFIGURATION
  wire                                  ctrl_enable;
  wire                                  ctrl_clear_counters;
  wire [                    WORD_W-1:0] cfg_frame_length;
  wire [                   RATIO_W-1:0] cfg_ratio_num;
  wire [                   RATIO_W-1:0] cfg_ratio_den;
  wire [                    TIME_W-1:0] cfg_anchor_tick;
  wire [                   FRAME_W-1:0] cfg_anchor_frame;
  wire [                    WORD_W-1:0] cfg_min_grant;
  wire [                    WORD_W-1:0] cfg_poll_words;
  wire [                    WORD_W-1:0] cfg_poll_interval;
  wire [                    WORD_W-1:0] cfg_wait_bin;
  wire [                          31:0] cfg_tod_threshold;
  wire [                   EPOCH_W-1:0] cfg_epoch;
  wire [                 FH_ALLOCS-1:0] cfg_fh_enable;
  wire [                 FH_ALLOCS-1:0] cfg_fh_eligible;
  wire [      FH_ALLOCS*ALLOC_ID_W-1:0] cfg_fh_alloc_id;
  wire [           FH_ALLOCS*ONU_W-1:0] cfg_fh_onu;
  wire [          FH_ALLOCS*WORD_W-1:0] cfg_fh_phase;
  wire [          FH_ALLOCS*WORD_W-1:0] cfg_fh_spacing;
  wire [        FH_ALLOCS*SPLITS_W-1:0] cfg_fh_splits;
  wire [       FH_ALLOCS*PROFILE_W-1:0] cfg_fh_profile;
  wire [          FH_ALLOCS*WORD_W-1:0] cfg_fh_fixed_words;
  wire [       FH_ALLOCS*REGRANT_W-1:0] cfg_fh_regrant_bound;
  wire [    FH_ALLOCS*GENERATION_W-1:0] cfg_fh_generation;
  wire [                 FH_ALLOCS-1:0] cfg_fh_flush;
  wire [                      ONUS-1:0] cfg_onu_active;
  wire [               ONUS*WORD_W-1:0] cfg_onu_eqd;
  wire [       PROFILES*OVERHEAD_W-1:0] cfg_profile_overhead;
  wire [             QUIET_WINDOWS-1:0] cfg_quiet_enable;
  wire [      QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_start;
  wire [      QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_length;
  wire [  QUIET_WINDOWS*ALLOC_ID_W-1:0] cfg_quiet_alloc_id;
  wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] cfg_quiet_wavelength;
  wire [         ONUS*WAVELENGTH_W-1:0] cfg_onu_wavelength;
  wire [                      ONUS-1:0] cfg_onu_moving;
  wire [               ONUS*WORD_W-1:0] cfg_onu_tune_need;
  wire [    FH_ALLOCS*WAVELENGTH_W-1:0] cfg_fh_wavelength;

  // Alloc-ID table read port (active copy)
  wire                                  alloc_rd_enable;
  wire [                   INDEX_W-1:0] alloc_rd_index;
  wire [             ALLOC_ENTRY_W-1:0] alloc_rd_data;

  // Commit switch at build start
  wire                                  switch_request;
  wire [                   FRAME_W-1:0] switch_frame;
  wire                                  switch_grant;

  // Counter readout
  wire                                  readout_request;
  wire [                          15:0] readout_address;
  wire                                  stats_readout_ack;
  wire [                          31:0] stats_readout_data;
  wire                                  ledger_readout_ack;
  wire [                          31:0] ledger_readout_data;

  // Events to counters and interrupt status
  wire [               EVENT_COUNT-1:0] event_regs;
  wire [               EVENT_COUNT-1:0] event_timebase;
  wire [               EVENT_COUNT-1:0] event_ingest;
  wire [               EVENT_COUNT-1:0] event_predictor;
  wire [               EVENT_COUNT-1:0] event_packer;
  wire [               EVENT_COUNT-1:0] event_emitter;
  wire [               EVENT_COUNT-1:0] event_ledger;
  wire [               EVENT_COUNT-1:0] event_dba;
  wire [               EVENT_COUNT-1:0] event_pulse;

  // Initialization walks
  wire                                  init_done_regs;
  wire                                  init_done_predictor;
  wire                                  init_done_packer;
  wire                                  init_done_emitter;
  wire                                  init_done_ledger;
  wire                                  init_done_dba;
  wire                                  init_done_stats;
  wire                                  init_done;

  // Frame sequencing
  // running: regs, ingest, DBA, emitter, then the ledger's copies. build_start:
  // predictor, DBA, emitter, then the ledger's and the packer's copies.
  localparam integer LEDGER_RUN_COPIES = (FH_ALLOCS < 4) ? FH_ALLOCS : 4;
  localparam integer LEDGER_CONTEXTS = 6;
  localparam integer LEDGER_START_COPIES = LEDGER_CONTEXTS + 1;
  localparam integer PACKER_SPILL_COPIES = (FH_ALLOCS < 4) ? 1 : 4;
  localparam integer PACKER_START_COPIES = WAVELENGTHS + PACKER_SPILL_COPIES + 5;
  localparam integer RUN_COPIES = 4 + LEDGER_RUN_COPIES;
  localparam integer INGEST_STROBE_COPIES = OUTCOME_FRAMES + 1;  // one per port record
  localparam integer LEDGER_START_LSB = 3;
  localparam integer PACKER_START_LSB = LEDGER_START_LSB + LEDGER_START_COPIES;
  localparam integer START_COPIES = PACKER_START_LSB + PACKER_START_COPIES;

  wire [              RUN_COPIES-1:0] running;
  wire [                 FRAME_W-1:0] current_frame;
  wire                                adv_hold;
  wire                                sts_hold;
  wire                                ingest_drained;
  wire                                store_ready;
  wire                                strobe_event;
  wire [    INGEST_STROBE_COPIES-1:0] ingest_strobe;
  wire [                         1:0] strobe_kind;
  wire [                 FRAME_W-1:0] strobe_frame;
  wire [              DEADLINE_W-1:0] strobe_deadline;
  wire [            START_COPIES-1:0] build_start;
  wire [                 FRAME_W-1:0] build_frame;
  wire                                build_done;
  wire [             WAVELENGTHS-1:0] stats_build_done;
  wire                                build_busy;
  wire [                        31:0] tod_offset;
  wire [                        15:0] build_cycles_last;
  wire [                        15:0] build_cycles_max;
  wire                                flush_request;
  wire                                flush_done;

  // Protection switching
  wire [                         1:0] port_fault_sync;
  wire                                active_port;

  // Exact time conversion
  wire                                conv_in_valid;
  wire [                  TIME_W-1:0] conv_in_arrival;
  wire [                   ONU_W-1:0] conv_in_onu;
  wire [                        31:0] conv_in_meta;
  wire                                conv_out_valid;
  wire [                         1:0] conv_out_class;
  wire [                 FRAME_W-1:0] conv_out_frame;
  wire [                  WORD_W-1:0] conv_out_word;
  wire [                        31:0] conv_out_meta;

  // Report store writes
  wire                                store_write_valid;
  wire [                 FRAME_W-1:0] store_write_frame;
  wire [              FH_INDEX_W-1:0] store_write_index;
  wire [                  WORD_W-1:0] store_write_word;
  wire [          REPORT_BYTES_W-1:0] store_write_bytes;
  wire                                store_write_late;
  wire [            GENERATION_W-1:0] store_write_generation;

  // Status reports to the DBA
  wire                                status_valid;
  wire [                 INDEX_W-1:0] status_index;
  wire [                 FRAME_W-1:0] status_frame;
  wire [             OCCUPANCY_W-1:0] status_occupancy;

  // Outcomes to the ledger and statistics
  wire                                outcome_valid;
  wire [                 INDEX_W-1:0] outcome_index;
  wire [               TAG_SUB_W-1:0] outcome_slot;
  wire [                 FRAME_W-1:0] outcome_frame;
  wire                                outcome_received;
  wire [                  WORD_W-1:0] outcome_granted;
  wire [                  WORD_W-1:0] outcome_used;

  // Ledger byte events from the predictor
  wire                                ledger_report_valid;
  wire [              FH_INDEX_W-1:0] ledger_report_index;
  wire [          REPORT_BYTES_W-1:0] ledger_report_bytes;
  wire                                ledger_flush_valid;
  wire [              FH_INDEX_W-1:0] ledger_flush_index;
  wire [                 BYTES_W-1:0] ledger_flush_bytes;
  wire [       FH_ALLOCS*BYTES_W-1:0] regrant_bytes;

  // Wait histogram events
  wire                                wait_valid;
  wire [       $clog2(HIST_BINS)-1:0] wait_bin;
  wire [          REPORT_BYTES_W-1:0] wait_bytes;

  // Slot demand to the splitter
  wire                                slot_valid;
  wire                                slot_ready;
  wire                                slot_end;
  wire [              FH_INDEX_W-1:0] slot_index;
  wire [                  SLOT_W-1:0] slot_number;
  wire [                 BYTES_W-1:0] slot_bytes;

  // Carry additions for the next build
  wire                                splitter_carry_valid;
  wire [              FH_INDEX_W-1:0] splitter_carry_index;
  wire [                 BYTES_W-1:0] splitter_carry_bytes;
  wire                                packer_carry_valid;
  wire [              FH_INDEX_W-1:0] packer_carry_index;
  wire [                 BYTES_W-1:0] packer_carry_bytes;

  // Pinned items in start-word order
  wire                                pin_valid;
  wire                                pin_ready;
  wire                                pin_end;
  wire [              FH_INDEX_W-1:0] pin_index;
  wire [                  SLOT_W-1:0] pin_slot;
  wire [                  WORD_W-1:0] pin_start;
  wire [                  WORD_W-1:0] pin_words;
  wire [                  WORD_W-1:0] pin_cap;
  wire [                 BYTES_W-1:0] pin_bytes;
  wire [                   ONU_W-1:0] pin_onu;
  wire [               PROFILE_W-1:0] pin_profile;
  wire [            WAVELENGTH_W-1:0] pin_wavelength;

  // Best-effort list between DBA and packer
  wire                                dba_start;
  wire [WAVELENGTHS*FREE_WORDS_W-1:0] dba_capacity;
  wire                                be_valid;
  wire                                be_ready;
  wire                                be_end;
  wire [                 INDEX_W-1:0] be_index;
  wire [              ALLOC_ID_W-1:0] be_alloc_id;
  wire [                   ONU_W-1:0] be_onu;
  wire [               PROFILE_W-1:0] be_profile;
  wire [                  WORD_W-1:0] be_words;
  wire                                be_status_request;
  wire [            WAVELENGTH_W-1:0] be_wavelength;
  wire                                unplaced_valid;
  wire [                 INDEX_W-1:0] unplaced_index;
  wire [                  WORD_W-1:0] unplaced_words;
  wire                                placed_valid;
  wire [                 INDEX_W-1:0] placed_index;
  wire [                  WORD_W-1:0] placed_words;

  // Scheduled fronthaul bytes per slot
  wire                                scheduled_valid;
  wire [              FH_INDEX_W-1:0] scheduled_index;
  wire [                  SLOT_W-1:0] scheduled_slot;
  wire [                 BYTES_W-1:0] scheduled_bytes;

  // Records into the emitter's build buffer
  wire                                record_write_valid;
  wire [                RECORD_W-1:0] record_write_data;
  wire                                record_write_pinned;

  // Lists sent, to the ledger and statistics
  wire                                sent_valid;
  wire [                 FRAME_W-1:0] sent_frame;
  wire [                   TAG_W-1:0] sent_tag;
  wire [                  WORD_W-1:0] sent_words;
  wire [                         7:0] sent_flags;
  wire                                list_done;
  wire [                 FRAME_W-1:0] list_frame;
  wire [                         1:0] list_source;
  wire                                build_discard;
  wire                                discard_passed;
  wire                                sent_ready;
  wire                                reports_idle;
  wire                                ledger_settled;
  wire                                sent_taken;

  // List chosen for each strobe, to the packer and the ledger
  wire                                list_choice_valid;
  wire [                 FRAME_W-1:0] list_choice_frame;
  wire [           LIST_SOURCE_W-1:0] list_choice_source;

  // Load of each wavelength
  wire [      WAVELENGTHS*LOAD_W-1:0] load_pinned;
  wire [      WAVELENGTHS*LOAD_W-1:0] load_be;
  wire [      WAVELENGTHS*LOAD_W-1:0] load_idle;
  wire [      WAVELENGTHS*LOAD_W-1:0] load_unserved;

  assign init_done = init_done_regs & init_done_predictor & init_done_packer & init_done_emitter &
      init_done_ledger & init_done_dba & init_done_stats;

  assign event_pulse = event_regs | event_timebase | event_ingest | event_predictor |
      event_packer | event_emitter | event_ledger | event_dba;

  // The statistics count each report once, when the ledger takes it
  assign sent_taken = sent_valid & sent_ready;

  // FAULT SYNCHRONIZER
  dsc_sync #(
      .WIDTH(2)
  ) u_fault_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (port_fault),
      .q    (port_fault_sync)
  );

  // REGISTERS
  dsc_regs #(
      .ONUS(ONUS),
      .ALLOCS(ALLOCS),
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .LOOKAHEAD(LOOKAHEAD),
      .MAX_RECORDS(MAX_RECORDS),
      .REPORT_DEPTH(REPORT_DEPTH),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS(WAVELENGTHS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .init_done(init_done),
      .init_done_regs(init_done_regs),
      .running(running[0]),
      .build_busy(build_busy),
      .current_frame(current_frame),
      .tod_offset(tod_offset),
      .build_cycles_last(build_cycles_last),
      .build_cycles_max(build_cycles_max),
      .event_pulse(event_pulse),
      .event_regs(event_regs),
      .switch_request(switch_request),
      .switch_frame(switch_frame),
      .switch_grant(switch_grant),
      .port_fault_sync(port_fault_sync),
      .strobe_event(strobe_event),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
      .readout_request(readout_request),
      .readout_address(readout_address),
      .stats_readout_ack(stats_readout_ack),
      .stats_readout_data(stats_readout_data),
      .ledger_readout_ack(ledger_readout_ack),
      .ledger_readout_data(ledger_readout_data),
      .alloc_rd_enable(alloc_rd_enable),
      .alloc_rd_index(alloc_rd_index),
      .alloc_rd_data(alloc_rd_data),
      .ctrl_enable(ctrl_enable),
      .ctrl_clear_counters(ctrl_clear_counters),
      .cfg_frame_length(cfg_frame_length),
      .cfg_ratio_num(cfg_ratio_num),
      .cfg_ratio_den(cfg_ratio_den),
      .cfg_anchor_tick(cfg_anchor_tick),
      .cfg_anchor_frame(cfg_anchor_frame),
      .cfg_min_grant(cfg_min_grant),
      .cfg_poll_words(cfg_poll_words),
      .cfg_poll_interval(cfg_poll_interval),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_tod_threshold(cfg_tod_threshold),
      .cfg_epoch(cfg_epoch),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_eligible(cfg_fh_eligible),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_profile(cfg_fh_profile),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_fh_flush(cfg_fh_flush),
      .cfg_onu_active(cfg_onu_active),
      .cfg_onu_eqd(cfg_onu_eqd),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_wavelength(cfg_onu_wavelength),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need),
      .cfg_fh_wavelength(cfg_fh_wavelength)
  );

  // TIME BASE AND FRAME SEQUENCER
  dsc_timebase #(
      .ONUS(ONUS),
      .LOOKAHEAD(LOOKAHEAD),
      .RUN_COPIES(RUN_COPIES),
      .START_COPIES(START_COPIES),
      .EVENT_COPIES(INGEST_STROBE_COPIES)
  ) u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(frame_start),
      .frame_number(frame_number),
      .record_deadline(record_deadline),
      .tod(tod),
      .init_done(init_done),
      .ctrl_enable(ctrl_enable),
      .cfg_frame_length(cfg_frame_length),
      .cfg_ratio_num(cfg_ratio_num),
      .cfg_ratio_den(cfg_ratio_den),
      .cfg_anchor_tick(cfg_anchor_tick),
      .cfg_anchor_frame(cfg_anchor_frame),
      .cfg_onu_eqd(cfg_onu_eqd),
      .cfg_tod_threshold(cfg_tod_threshold),
      .running(running),
      .current_frame(current_frame),
      .adv_hold(adv_hold),
      .sts_hold(sts_hold),
      .ingest_drained(ingest_drained),
      .store_ready(store_ready),
      .ledger_settled(ledger_settled),
      .reports_idle(reports_idle),
      .switch_request(switch_request),
      .switch_frame(switch_frame),
      .switch_grant(switch_grant),
      .strobe_event(strobe_event),
      .ingest_strobe(ingest_strobe),
      .strobe_kind(strobe_kind),
      .strobe_frame(strobe_frame),
      .strobe_deadline(strobe_deadline),
      .build_start(build_start),
      .build_frame(build_frame),
      .build_done(build_done),
      .build_busy(build_busy),
      .build_cycles_last(build_cycles_last),
      .build_cycles_max(build_cycles_max),
      .flush_request(flush_request),
      .flush_done(flush_done),
      .tod_offset(tod_offset),
      .conv_in_valid(conv_in_valid),
      .conv_in_arrival(conv_in_arrival),
      .conv_in_onu(conv_in_onu),
      .conv_in_meta(conv_in_meta),
      .conv_out_valid(conv_out_valid),
      .conv_out_class(conv_out_class),
      .conv_out_frame(conv_out_frame),
      .conv_out_word(conv_out_word),
      .conv_out_meta(conv_out_meta),
      .event_timebase(event_timebase)
  );

  // REPORT INGEST
  dsc_ingest #(
      .ONUS(ONUS),
      .ALLOCS(ALLOCS),
      .FH_ALLOCS(FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .STROBE_COPIES(INGEST_STROBE_COPIES)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_adv_tvalid(s_axis_adv_tvalid),
      .s_axis_adv_tready(s_axis_adv_tready),
      .s_axis_adv_tdata(s_axis_adv_tdata),
      .s_axis_adv_tlast(s_axis_adv_tlast),
      .s_axis_sts_tvalid(s_axis_sts_tvalid),
      .s_axis_sts_tready(s_axis_sts_tready),
      .s_axis_sts_tdata(s_axis_sts_tdata),
      .s_axis_sts_tlast(s_axis_sts_tlast),
      .init_done(init_done),
      .running(running[1]),
      .adv_hold(adv_hold),
      .sts_hold(sts_hold),
      .ingest_drained(ingest_drained),
      .strobe_event(strobe_event),
      .strobe_copies(ingest_strobe),
      .strobe_frame(strobe_frame),
      .active_port(active_port),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_onu_active(cfg_onu_active),
      .conv_in_valid(conv_in_valid),
      .conv_in_arrival(conv_in_arrival),
      .conv_in_onu(conv_in_onu),
      .conv_in_meta(conv_in_meta),
      .conv_out_valid(conv_out_valid),
      .conv_out_class(conv_out_class),
      .conv_out_frame(conv_out_frame),
      .conv_out_word(conv_out_word),
      .conv_out_meta(conv_out_meta),
      .store_write_valid(store_write_valid),
      .store_write_frame(store_write_frame),
      .store_write_index(store_write_index),
      .store_write_word(store_write_word),
      .store_write_bytes(store_write_bytes),
      .store_write_late(store_write_late),
      .store_write_generation(store_write_generation),
      .status_valid(status_valid),
      .status_index(status_index),
      .status_frame(status_frame),
      .status_occupancy(status_occupancy),
      .outcome_valid(outcome_valid),
      .outcome_index(outcome_index),
      .outcome_slot(outcome_slot),
      .outcome_frame(outcome_frame),
      .outcome_received(outcome_received),
      .outcome_granted(outcome_granted),
      .outcome_used(outcome_used),
      .event_ingest(event_ingest)
  );

  // GRANT PREDICTOR
  dsc_predictor #(
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .LOOKAHEAD(LOOKAHEAD),
      .REPORT_DEPTH(REPORT_DEPTH)
  ) u_predictor (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_predictor(init_done_predictor),
      .strobe_event(strobe_event),
      .strobe_kind(strobe_kind),
      .strobe_frame(strobe_frame),
      .store_ready(store_ready),
      .flush_request(flush_request),
      .flush_done(flush_done),
      .store_write_valid(store_write_valid),
      .store_write_frame(store_write_frame),
      .store_write_index(store_write_index),
      .store_write_word(store_write_word),
      .store_write_bytes(store_write_bytes),
      .store_write_late(store_write_late),
      .store_write_generation(store_write_generation),
      .build_start(build_start[0]),
      .build_frame(build_frame),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_fh_enable(cfg_fh_eligible),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_fh_flush(cfg_fh_flush),
      .switch_grant(switch_grant),
      .cfg_epoch(cfg_epoch),
      .regrant_bytes(regrant_bytes),
      .splitter_carry_valid(splitter_carry_valid),
      .splitter_carry_index(splitter_carry_index),
      .splitter_carry_bytes(splitter_carry_bytes),
      .packer_carry_valid(packer_carry_valid),
      .packer_carry_index(packer_carry_index),
      .packer_carry_bytes(packer_carry_bytes),
      .m_slot_valid(slot_valid),
      .m_slot_ready(slot_ready),
      .m_slot_end(slot_end),
      .m_slot_index(slot_index),
      .m_slot_number(slot_number),
      .m_slot_bytes(slot_bytes),
      .ledger_report_valid(ledger_report_valid),
      .ledger_report_index(ledger_report_index),
      .ledger_report_bytes(ledger_report_bytes),
      .ledger_flush_valid(ledger_flush_valid),
      .ledger_flush_index(ledger_flush_index),
      .ledger_flush_bytes(ledger_flush_bytes),
      .wait_valid(wait_valid),
      .wait_bin(wait_bin),
      .wait_bytes(wait_bytes),
      .event_predictor(event_predictor)
  );

  // MICRO-TDM SPLITTER
  dsc_splitter #(
      .FH_ALLOCS  (FH_ALLOCS),
      .MAX_SPLITS (MAX_SPLITS),
      .WAVELENGTHS(WAVELENGTHS)
  ) u_splitter (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_frame_length(cfg_frame_length),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_profile(cfg_fh_profile),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_fh_wavelength(cfg_fh_wavelength),
      .s_slot_valid(slot_valid),
      .s_slot_ready(slot_ready),
      .s_slot_end(slot_end),
      .s_slot_index(slot_index),
      .s_slot_number(slot_number),
      .s_slot_bytes(slot_bytes),
      .carry_valid(splitter_carry_valid),
      .carry_index(splitter_carry_index),
      .carry_bytes(splitter_carry_bytes),
      .m_pin_valid(pin_valid),
      .m_pin_ready(pin_ready),
      .m_pin_end(pin_end),
      .m_pin_index(pin_index),
      .m_pin_slot(pin_slot),
      .m_pin_start(pin_start),
      .m_pin_words(pin_words),
      .m_pin_cap(pin_cap),
      .m_pin_bytes(pin_bytes),
      .m_pin_onu(pin_onu),
      .m_pin_profile(pin_profile),
      .m_pin_wavelength(pin_wavelength)
  );

  // TIMELINE PACKER
  dsc_packer #(
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .MAX_RECORDS(MAX_RECORDS),
      .ONUS(ONUS),
      .WAVELENGTHS(WAVELENGTHS),
      .SPILL_COPIES(PACKER_SPILL_COPIES)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_packer(init_done_packer),
      .build_start(build_start[PACKER_START_LSB+:PACKER_START_COPIES]),
      .build_frame(build_frame),
      .build_done(build_done),
      .stats_build_done(stats_build_done),
      .cfg_frame_length(cfg_frame_length),
      .cfg_min_grant(cfg_min_grant),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need),
      .s_pin_valid(pin_valid),
      .s_pin_ready(pin_ready),
      .s_pin_end(pin_end),
      .s_pin_index(pin_index),
      .s_pin_slot(pin_slot),
      .s_pin_start(pin_start),
      .s_pin_words(pin_words),
      .s_pin_cap(pin_cap),
      .s_pin_bytes(pin_bytes),
      .s_pin_onu(pin_onu),
      .s_pin_profile(pin_profile),
      .s_pin_wavelength(pin_wavelength),
      .carry_valid(packer_carry_valid),
      .carry_index(packer_carry_index),
      .carry_bytes(packer_carry_bytes),
      .dba_start(dba_start),
      .dba_capacity(dba_capacity),
      .s_be_valid(be_valid),
      .s_be_ready(be_ready),
      .s_be_end(be_end),
      .s_be_index(be_index),
      .s_be_alloc_id(be_alloc_id),
      .s_be_onu(be_onu),
      .s_be_profile(be_profile),
      .s_be_words(be_words),
      .s_be_status_request(be_status_request),
      .s_be_wavelength(be_wavelength),
      .unplaced_valid(unplaced_valid),
      .unplaced_index(unplaced_index),
      .unplaced_words(unplaced_words),
      .placed_valid(placed_valid),
      .placed_index(placed_index),
      .placed_words(placed_words),
      .scheduled_valid(scheduled_valid),
      .scheduled_index(scheduled_index),
      .scheduled_slot(scheduled_slot),
      .scheduled_bytes(scheduled_bytes),
      .record_write_valid(record_write_valid),
      .record_write_data(record_write_data),
      .record_write_pinned(record_write_pinned),
      .list_choice_valid(list_choice_valid),
      .list_choice_frame(list_choice_frame),
      .list_choice_source(list_choice_source),
      .load_pinned(load_pinned),
      .load_be(load_be),
      .load_idle(load_idle),
      .event_packer(event_packer)
  );

  // BEST-EFFORT DBA
  dsc_dba #(
      .ONUS(ONUS),
      .ALLOCS(ALLOCS),
      .FH_ALLOCS(FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS(WAVELENGTHS)
  ) u_dba (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_dba(init_done_dba),
      .running(running[2]),
      .build_start(build_start[1]),
      .build_frame(build_frame),
      .cfg_onu_active(cfg_onu_active),
      .cfg_onu_wavelength(cfg_onu_wavelength),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_poll_words(cfg_poll_words),
      .cfg_poll_interval(cfg_poll_interval),
      .cfg_profile_overhead(cfg_profile_overhead),
      .alloc_rd_enable(alloc_rd_enable),
      .alloc_rd_index(alloc_rd_index),
      .alloc_rd_data(alloc_rd_data),
      .status_valid(status_valid),
      .status_index(status_index),
      .status_frame(status_frame),
      .status_occupancy(status_occupancy),
      .dba_start(dba_start),
      .dba_capacity(dba_capacity),
      .m_be_valid(be_valid),
      .m_be_ready(be_ready),
      .m_be_end(be_end),
      .m_be_index(be_index),
      .m_be_alloc_id(be_alloc_id),
      .m_be_onu(be_onu),
      .m_be_profile(be_profile),
      .m_be_words(be_words),
      .m_be_status_request(be_status_request),
      .m_be_wavelength(be_wavelength),
      .unplaced_valid(unplaced_valid),
      .unplaced_index(unplaced_index),
      .unplaced_words(unplaced_words),
      .placed_valid(placed_valid),
      .placed_index(placed_index),
      .placed_words(placed_words),
      .load_unserved(load_unserved),
      .event_dba(event_dba)
  );

  // RECORD EMITTER
  dsc_emitter #(
      .MAX_RECORDS (MAX_RECORDS),
      .COPY_RECORDS(FH_ALLOCS * MAX_SPLITS + QUIET_WINDOWS)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_emitter(init_done_emitter),
      .running(running[3]),
      .cfg_epoch(cfg_epoch),
      .active_port(active_port),
      .strobe_event(strobe_event),
      .strobe_kind(strobe_kind),
      .strobe_frame(strobe_frame),
      .strobe_deadline(strobe_deadline),
      .build_start(build_start[2]),
      .build_frame(build_frame),
      .build_done(build_done),
      .record_write_valid(record_write_valid),
      .record_write_data(record_write_data),
      .record_write_pinned(record_write_pinned),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata(m_axis_rec_tdata),
      .m_axis_rec_tlast(m_axis_rec_tlast),
      .m_axis_rec_tdest(m_axis_rec_tdest),
      .sent_valid(sent_valid),
      .sent_frame(sent_frame),
      .sent_tag(sent_tag),
      .sent_words(sent_words),
      .sent_flags(sent_flags),
      .list_done(list_done),
      .list_frame(list_frame),
      .list_source(list_source),
      .build_discard(build_discard),
      .discard_passed(discard_passed),
      .sent_ready(sent_ready),
      .reports_idle(reports_idle),
      .list_choice_valid(list_choice_valid),
      .list_choice_frame(list_choice_frame),
      .list_choice_source(list_choice_source),
      .event_emitter(event_emitter)
  );

  // REGRANT LEDGER
  dsc_ledger #(
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .CONTEXTS(LEDGER_CONTEXTS),
      .RUN_COPIES(LEDGER_RUN_COPIES)
  ) u_ledger (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_ledger(init_done_ledger),
      .running(running[4+:LEDGER_RUN_COPIES]),
      .build_start(build_start[LEDGER_START_LSB+:LEDGER_START_COPIES]),
      .build_frame(build_frame),
      .build_done(build_done),
      .strobe_event(strobe_event),
      .strobe_frame(strobe_frame),
      .switch_grant(switch_grant),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_flush(cfg_fh_flush),
      .ledger_report_valid(ledger_report_valid),
      .ledger_report_index(ledger_report_index),
      .ledger_report_bytes(ledger_report_bytes),
      .ledger_flush_valid(ledger_flush_valid),
      .ledger_flush_index(ledger_flush_index),
      .ledger_flush_bytes(ledger_flush_bytes),
      .splitter_carry_valid(splitter_carry_valid),
      .splitter_carry_index(splitter_carry_index),
      .splitter_carry_bytes(splitter_carry_bytes),
      .packer_carry_valid(packer_carry_valid),
      .packer_carry_index(packer_carry_index),
      .packer_carry_bytes(packer_carry_bytes),
      .scheduled_valid(scheduled_valid),
      .scheduled_index(scheduled_index),
      .scheduled_slot(scheduled_slot),
      .scheduled_bytes(scheduled_bytes),
      .sent_valid(sent_valid),
      .sent_frame(sent_frame),
      .sent_tag(sent_tag),
      .sent_flags(sent_flags),
      .list_done(list_done),
      .list_frame(list_frame),
      .list_source(list_source),
      .build_discard(build_discard),
      .discard_passed(discard_passed),
      .sent_ready(sent_ready),
      .list_choice_valid(list_choice_valid),
      .list_choice_frame(list_choice_frame),
      .list_choice_source(list_choice_source),
      .ledger_settled(ledger_settled),
      .outcome_valid(outcome_valid),
      .outcome_index(outcome_index),
      .outcome_slot(outcome_slot),
      .outcome_frame(outcome_frame),
      .outcome_received(outcome_received),
      .outcome_used(outcome_used),
      .regrant_bytes(regrant_bytes),
      .readout_request(readout_request),
      .readout_address(readout_address),
      .readout_ack(ledger_readout_ack),
      .readout_data(ledger_readout_data),
      .event_ledger(event_ledger)
  );

  // STATISTICS
  dsc_stats #(
      .ALLOCS(ALLOCS),
      .WAVELENGTHS(WAVELENGTHS)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .init_done_stats(init_done_stats),
      .ctrl_clear_counters(ctrl_clear_counters),
      .event_pulse(event_pulse),
      .sent_valid(sent_taken),
      .sent_tag(sent_tag),
      .sent_words(sent_words),
      .sent_flags(sent_flags),
      .outcome_valid(outcome_valid),
      .outcome_index(outcome_index),
      .outcome_granted(outcome_granted),
      .outcome_used(outcome_used),
      .wait_valid(wait_valid),
      .wait_bin(wait_bin),
      .wait_bytes(wait_bytes),
      .build_done(stats_build_done),
      .build_frame(build_frame),
      .load_pinned(load_pinned),
      .load_be(load_be),
      .load_idle(load_idle),
      .load_unserved(load_unserved),
      .readout_request(readout_request),
      .readout_address(readout_address),
      .readout_ack(stats_readout_ack),
      .readout_data(stats_readout_data)
  );

endmodule
