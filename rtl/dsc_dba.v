// Best-effort DBA: status demand, assured, poll and class walks, and the list to the packer.

`include "dsc_widths.vh"
`include "dsc_dba_widths.vh"

module dsc_dba #(
    parameter integer ONUS           = 128,
    parameter integer ALLOCS         = 512,
    parameter integer FH_ALLOCS      = 32,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer LIST_DEPTH     = 16,
    parameter integer WAVELENGTHS    = 4
) (
    input wire clk,
    input wire rst_n,

    output wire init_done_dba,

    // Build
    input wire                    running,
    input wire                    build_start,
    input wire [`DSC_FRAME_W-1:0] build_frame,

    // Configuration
    input wire [ONUS-1:0] cfg_onu_active,
    input wire [ONUS*`DSC_WAVELENGTH_W-1:0] cfg_onu_wavelength,
    input wire [ONUS-1:0] cfg_onu_moving,
    input wire [`DSC_WORD_W-1:0] cfg_poll_words,
    input wire [`DSC_WORD_W-1:0] cfg_poll_interval,
    input wire [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,

    // Alloc-ID table
    output wire                          alloc_rd_enable,
    output wire [      `DSC_INDEX_W-1:0] alloc_rd_index,
    input  wire [`DSC_ALLOC_ENTRY_W-1:0] alloc_rd_data,

    // Status reports
    input wire                        status_valid,
    input wire [    `DSC_INDEX_W-1:0] status_index,
    input wire [    `DSC_FRAME_W-1:0] status_frame,
    input wire [`DSC_OCCUPANCY_W-1:0] status_occupancy,

    // Best-effort list
    input  wire                                     dba_start,
    input  wire [WAVELENGTHS*`DSC_FREE_WORDS_W-1:0] dba_capacity,
    output wire                                     m_be_valid,
    input  wire                                     m_be_ready,
    output wire                                     m_be_end,
    output wire [                 `DSC_INDEX_W-1:0] m_be_index,
    output wire [              `DSC_ALLOC_ID_W-1:0] m_be_alloc_id,
    output wire [                   `DSC_ONU_W-1:0] m_be_onu,
    output wire [               `DSC_PROFILE_W-1:0] m_be_profile,
    output wire [                  `DSC_WORD_W-1:0] m_be_words,
    output wire                                     m_be_status_request,
    output wire [            `DSC_WAVELENGTH_W-1:0] m_be_wavelength,

    // Placement results
    input wire                    unplaced_valid,
    input wire [`DSC_INDEX_W-1:0] unplaced_index,
    input wire [ `DSC_WORD_W-1:0] unplaced_words,
    input wire                    placed_valid,
    input wire [`DSC_INDEX_W-1:0] placed_index,
    input wire [ `DSC_WORD_W-1:0] placed_words,

    // Demand left on each wavelength
    output wire [WAVELENGTHS*`DSC_LOAD_W-1:0] load_unserved,

    output wire [`DSC_EVENT_COUNT-1:0] event_dba
);

  `include "dsc_defs.vh"
  `include "dsc_dba_fields.vh"

  // SIZES
  localparam integer ENTRIES = ALLOCS - FH_ALLOCS;
  localparam integer WEIGHT_SUM_W = $clog2(ENTRIES * 255 + 1);
  localparam integer SLOTS = OUTCOME_FRAMES + 1;
  localparam integer HISTORY_W = WORD_W * SLOTS;
  localparam integer ADDRESS_W = $clog2(ALLOCS);
  localparam integer CAPACITY_W = `DSC_DBA_CAPACITY_W;
  localparam integer SLOT_INDEX_W = `DSC_DBA_SLOT_W;
  localparam integer COUNT_W = $clog2(ALLOCS + 1);
  localparam integer TAKEN_W = TAKEN_WORD_W;
  localparam integer REGION_W = $clog2(ENTRIES + 1);
  localparam integer LIST_ADDRESS_W = $clog2(ENTRIES);

  // SUBMODULE WIRES
  wire prep_busy;
  wire prep_alloc_enable;
  wire [WAVELENGTHS*COUNT_W-1:0] entry_counts;
  wire [WAVELENGTHS*LOAD_W-1:0] demand_sums;
  wire prep_read_enable;
  wire [INDEX_W-1:0] prep_read_index;
  wire prep_write_enable;
  wire [INDEX_W-1:0] prep_write_index;
  wire [DEMAND_WORD_W-1:0] prep_demand_data;
  wire [STATE_WORD_W-1:0] prep_state_data;
  wire [HISTORY_W-1:0] prep_history_data;
  wire [WORD_W-1:0] prep_unplaced_data;

  wire walk_issuing;
  wire walk_empty;
  wire [WAVELENGTHS*CAPACITY_W-1:0] capacity_left;
  wire [4*WAVELENGTHS*WEIGHT_SUM_W-1:0] weight_sums;
  wire [WAVELENGTHS*REGION_W-1:0] region_base;
  wire [WAVELENGTHS*REGION_W-1:0] region_end;
  wire item_write;
  wire [LIST_ADDRESS_W-1:0] item_address;
  wire [ITEM_W-2:0] item_fields;
  wire list_ready;
  wire readout_busy;
  wire taken_write_enable;
  wire [INDEX_W-1:0] taken_write_index;
  wire [TAKEN_W-1:0] taken_write_data;
  wire [TAKEN_W-1:0] taken_read_data;
  wire [WAVELENGTHS*WORD_W-1:0] taken_words;
  wire [WAVELENGTHS*WORD_W-1:0] returned_words;
  wire walk_alloc_enable;
  wire [INDEX_W-1:0] walk_alloc_index;
  wire walk_demand_read_enable;
  wire [INDEX_W-1:0] walk_demand_read_index;
  wire walk_demand_write_enable;
  wire [INDEX_W-1:0] walk_demand_write_index;
  wire [DEMAND_WORD_W-1:0] walk_demand_write_data;
  wire walk_state_read_enable;
  wire [INDEX_W-1:0] walk_state_read_index;
  wire walk_state_write_enable;
  wire [INDEX_W-1:0] walk_state_write_index;
  wire [STATE_WORD_W-1:0] walk_state_write_data;

  wire [SLOT_INDEX_W-1:0] history_slot;
  wire history_any;
  wire status_busy;
  wire placed_busy;
  wire status_alloc_enable;
  wire [INDEX_W-1:0] status_alloc_index;
  wire status_history_enable;
  wire [INDEX_W-1:0] status_history_index;
  wire status_demand_enable;
  wire [INDEX_W-1:0] status_demand_index;
  wire [DEMAND_WORD_W-1:0] status_demand_data;

  wire placed_history_read_enable;
  wire [INDEX_W-1:0] placed_history_read_index;
  wire placed_history_write_enable;
  wire [INDEX_W-1:0] placed_history_write_index;
  wire [HISTORY_W-1:0] placed_history_write_data;
  wire placed_unplaced_read_enable;
  wire [INDEX_W-1:0] placed_unplaced_read_index;
  wire placed_unplaced_write_enable;
  wire [INDEX_W-1:0] placed_unplaced_write_index;
  wire [WORD_W-1:0] placed_unplaced_write_data;

  wire [DEMAND_WORD_W-1:0] demand_read_data;
  wire [STATE_WORD_W-1:0] state_read_data;
  wire [HISTORY_W-1:0] history_read_data;
  wire [WORD_W-1:0] unplaced_read_data;


  // CONTROL
  wire clear_go;
  wire prep_go;
  wire clear_start;
  wire prep_start;
  wire [SLOT_INDEX_W-1:0] previous_slot;
  wire previous_valid;
  wire list_begin;
  wire [WAVELENGTHS*`DSC_DBA_CAPACITY_W-1:0] list_capacity;
  wire [WAVELENGTHS-1:0] list_used;
  wire walk_start;
  wire [`DSC_DBA_WALK_KIND_W-1:0] walk_kind;
  wire [CLASS_W-1:0] walk_class;
  wire [WAVELENGTHS*`DSC_DBA_SHARE_W-1:0] walk_share;
  wire [WAVELENGTHS-1:0] walk_share_valid;
  wire [INDEX_W-1:0] walk_first;
  wire readout_start;
  wire end_push;
  wire [FRAME_W-1:0] frame;

  dsc_dba_control #(
      .ALLOCS      (ALLOCS),
      .FH_ALLOCS   (FH_ALLOCS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W),
      .WAVELENGTHS (WAVELENGTHS)
  ) control (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done_dba),
      .running          (running),
      .build_start      (build_start),
      .build_frame      (build_frame),
      .dba_start        (dba_start),
      .dba_capacity     (dba_capacity),
      .cfg_poll_interval(cfg_poll_interval),
      .prep_busy        (prep_busy),
      .status_busy      (status_busy),
      .placed_busy      (placed_busy),
      .walk_issuing     (walk_issuing),
      .walk_empty       (walk_empty),
      .list_ready       (list_ready),
      .readout_busy     (readout_busy),
      .capacity_left    (capacity_left),
      .weight_sums      (weight_sums),
      .entry_counts     (entry_counts),
      .history_slot     (history_slot),
      .history_any      (history_any),
      .clear_go         (clear_go),
      .prep_go          (prep_go),
      .clear_start      (clear_start),
      .prep_start       (prep_start),
      .previous_slot    (previous_slot),
      .previous_valid   (previous_valid),
      .list_begin       (list_begin),
      .list_capacity    (list_capacity),
      .list_used        (list_used),
      .walk_start       (walk_start),
      .walk_kind        (walk_kind),
      .walk_class       (walk_class),
      .walk_share       (walk_share),
      .walk_share_valid (walk_share_valid),
      .walk_first       (walk_first),
      .readout_start    (readout_start),
      .end_push         (end_push),
      .frame            (frame)
  );

  // PREPARATION AND CLEAR WALKS
  dsc_dba_prep #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS   (WAVELENGTHS)
  ) prep (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_onu_active     (cfg_onu_active),
      .cfg_onu_wavelength (cfg_onu_wavelength),
      .cfg_onu_moving     (cfg_onu_moving),
      .clear_start        (clear_start),
      .prep_start         (prep_start),
      .prep_slot          (history_slot),
      .prep_previous_slot (previous_slot),
      .prep_previous_valid(previous_valid),
      .busy               (prep_busy),
      .read_enable        (prep_read_enable),
      .read_index         (prep_read_index),
      .demand_read_data   (demand_read_data),
      .state_read_data    (state_read_data),
      .history_read_data  (history_read_data),
      .unplaced_read_data (unplaced_read_data),
      .write_enable       (prep_write_enable),
      .write_index        (prep_write_index),
      .demand_write_data  (prep_demand_data),
      .state_write_data   (prep_state_data),
      .history_write_data (prep_history_data),
      .unplaced_write_data(prep_unplaced_data),
      .alloc_rd_enable    (prep_alloc_enable),
      .alloc_rd_data      (alloc_rd_data),
      .entry_counts       (entry_counts),
      .demand_sums        (demand_sums)
  );

  // WALKS
  dsc_dba_walk #(
      .ONUS        (ONUS),
      .ALLOCS      (ALLOCS),
      .FH_ALLOCS   (FH_ALLOCS),
      .WEIGHT_SUM_W(WEIGHT_SUM_W),
      .WAVELENGTHS (WAVELENGTHS)
  ) walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .list_begin          (list_begin),
      .list_capacity       (list_capacity),
      .walk_start          (walk_start),
      .walk_kind           (walk_kind),
      .walk_class          (walk_class),
      .walk_share          (walk_share),
      .walk_share_valid    (walk_share_valid),
      .list_used           (list_used),
      .walk_first          (walk_first),
      .walk_issuing        (walk_issuing),
      .walk_empty          (walk_empty),
      .capacity_left       (capacity_left),
      .weight_sums         (weight_sums),
      .cfg_onu_active      (cfg_onu_active),
      .cfg_poll_words      (cfg_poll_words),
      .cfg_poll_interval   (cfg_poll_interval),
      .cfg_profile_overhead(cfg_profile_overhead),
      .alloc_rd_enable     (walk_alloc_enable),
      .alloc_rd_index      (walk_alloc_index),
      .alloc_rd_data       (alloc_rd_data),
      .demand_read_enable  (walk_demand_read_enable),
      .demand_read_index   (walk_demand_read_index),
      .demand_read_data    (demand_read_data),
      .demand_write_enable (walk_demand_write_enable),
      .demand_write_index  (walk_demand_write_index),
      .demand_write_data   (walk_demand_write_data),
      .state_read_enable   (walk_state_read_enable),
      .state_read_index    (walk_state_read_index),
      .state_read_data     (state_read_data),
      .state_write_enable  (walk_state_write_enable),
      .state_write_index   (walk_state_write_index),
      .state_write_data    (walk_state_write_data),
      .taken_write_enable  (taken_write_enable),
      .taken_write_index   (taken_write_index),
      .taken_write_data    (taken_write_data),
      .taken_words         (taken_words),
      .region_base         (region_base),
      .region_end          (region_end),
      .item_write          (item_write),
      .item_address        (item_address),
      .item_fields         (item_fields)
  );

  // LIST OUTPUT
  // Groups follow from wavelength build_frame mod WAVELENGTHS.
  dsc_dba_list #(
      .ALLOCS     (ALLOCS),
      .FH_ALLOCS  (FH_ALLOCS),
      .LIST_DEPTH (LIST_DEPTH),
      .WAVELENGTHS(WAVELENGTHS)
  ) list (
      .clk                (clk),
      .rst_n              (rst_n),
      .list_begin         (list_begin),
      .group_first        (frame[WAVELENGTH_W-1:0]),
      .entry_counts       (entry_counts),
      .region_base        (region_base),
      .region_end         (region_end),
      .item_write         (item_write),
      .item_address       (item_address),
      .item_fields        (item_fields),
      .readout_start      (readout_start),
      .readout_busy       (readout_busy),
      .end_push           (end_push),
      .list_ready         (list_ready),
      .m_be_valid         (m_be_valid),
      .m_be_ready         (m_be_ready),
      .m_be_end           (m_be_end),
      .m_be_index         (m_be_index),
      .m_be_alloc_id      (m_be_alloc_id),
      .m_be_onu           (m_be_onu),
      .m_be_profile       (m_be_profile),
      .m_be_words         (m_be_words),
      .m_be_status_request(m_be_status_request),
      .m_be_wavelength    (m_be_wavelength)
  );

  // STATUS REPORTS
  dsc_dba_status #(
      .ONUS          (ONUS),
      .ALLOCS        (ALLOCS),
      .FH_ALLOCS     (FH_ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES)
  ) status (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_onu_active     (cfg_onu_active),
      .history_clear      (clear_go),
      .history_begin      (prep_go),
      .history_frame      (frame),
      .history_slot       (history_slot),
      .history_any        (history_any),
      .busy               (status_busy),
      .status_valid       (status_valid),
      .status_index       (status_index),
      .status_frame       (status_frame),
      .status_occupancy   (status_occupancy),
      .alloc_rd_enable    (status_alloc_enable),
      .alloc_rd_index     (status_alloc_index),
      .alloc_rd_data      (alloc_rd_data),
      .history_read_enable(status_history_enable),
      .history_read_index (status_history_index),
      .history_read_data  (history_read_data),
      .demand_write_enable(status_demand_enable),
      .demand_write_index (status_demand_index),
      .demand_write_data  (status_demand_data),
      .event_dba          (event_dba)
  );

  // PLACEMENT RESULTS
  dsc_dba_placed #(
      .ALLOCS        (ALLOCS),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS   (WAVELENGTHS)
  ) placed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .slot                 (history_slot),
      .busy                 (placed_busy),
      .placed_valid         (placed_valid),
      .placed_index         (placed_index),
      .placed_words         (placed_words),
      .unplaced_valid       (unplaced_valid),
      .unplaced_index       (unplaced_index),
      .unplaced_words       (unplaced_words),
      .history_read_enable  (placed_history_read_enable),
      .history_read_index   (placed_history_read_index),
      .history_read_data    (history_read_data),
      .history_write_enable (placed_history_write_enable),
      .history_write_index  (placed_history_write_index),
      .history_write_data   (placed_history_write_data),
      .unplaced_read_enable (placed_unplaced_read_enable),
      .unplaced_read_index  (placed_unplaced_read_index),
      .unplaced_read_data   (unplaced_read_data),
      .unplaced_write_enable(placed_unplaced_write_enable),
      .unplaced_write_index (placed_unplaced_write_index),
      .unplaced_write_data  (placed_unplaced_write_data),
      .taken_read_data      (taken_read_data),
      .returned_words       (returned_words)
  );

  // LOAD REPORT
  dsc_dba_load #(
      .WAVELENGTHS(WAVELENGTHS)
  ) load (
      .clk           (clk),
      .rst_n         (rst_n),
      .list_begin    (list_begin),
      .demand_sums   (demand_sums),
      .taken_words   (taken_words),
      .returned_words(returned_words),
      .load_unserved (load_unserved)
  );

  // RAM PORTS
  // The users of each port are active in separate phases: the clear and
  // preparation walks before the list, the walks during it, placement results
  // during and after the fill, status reports between builds.
  wire demand_read_enable = rst_n & (prep_read_enable | walk_demand_read_enable);
  wire [INDEX_W-1:0] demand_read_index = prep_read_enable ? prep_read_index :
      walk_demand_read_index;
  wire demand_write_enable = rst_n & (prep_write_enable | walk_demand_write_enable |
      status_demand_enable);
  wire [INDEX_W-1:0] demand_write_index = prep_write_enable ? prep_write_index :
      walk_demand_write_enable ? walk_demand_write_index : status_demand_index;
  wire [DEMAND_WORD_W-1:0] demand_write_data = prep_write_enable ? prep_demand_data :
      walk_demand_write_enable ? walk_demand_write_data : status_demand_data;

  wire state_read_enable = rst_n & (prep_read_enable | walk_state_read_enable);
  wire [INDEX_W-1:0] state_read_index = prep_read_enable ? prep_read_index : walk_state_read_index;
  wire state_write_enable = rst_n & (prep_write_enable | walk_state_write_enable);
  wire [INDEX_W-1:0] state_write_index = prep_write_enable ? prep_write_index :
      walk_state_write_index;
  wire [STATE_WORD_W-1:0] state_write_data = prep_write_enable ? prep_state_data :
      walk_state_write_data;

  wire history_read_enable = rst_n & (prep_read_enable | status_history_enable |
      placed_history_read_enable);
  wire [INDEX_W-1:0] history_read_index = prep_read_enable ? prep_read_index :
      status_history_enable ? status_history_index : placed_history_read_index;
  wire history_write_enable = rst_n & (prep_write_enable | placed_history_write_enable);
  wire [INDEX_W-1:0] history_write_index = prep_write_enable ? prep_write_index :
      placed_history_write_index;
  wire [HISTORY_W-1:0] history_write_data = prep_write_enable ? prep_history_data :
      placed_history_write_data;

  wire unplaced_read_enable = rst_n & (prep_read_enable | placed_unplaced_read_enable);
  wire [INDEX_W-1:0] unplaced_read_index = prep_read_enable ? prep_read_index :
      placed_unplaced_read_index;
  wire unplaced_write_enable = rst_n & (prep_write_enable | placed_unplaced_write_enable);
  wire [INDEX_W-1:0] unplaced_write_index = prep_write_enable ? prep_write_index :
      placed_unplaced_write_index;
  wire [WORD_W-1:0] unplaced_write_data = prep_write_enable ? prep_unplaced_data :
      placed_unplaced_write_data;

  dsc_ram_1r1w #(
      .WIDTH(DEMAND_WORD_W),
      .DEPTH(ALLOCS)
  ) demand_ram (
      .clk          (clk),
      .read_enable  (demand_read_enable),
      .read_address (demand_read_index[ADDRESS_W-1:0]),
      .read_data    (demand_read_data),
      .write_enable (demand_write_enable),
      .write_address(demand_write_index[ADDRESS_W-1:0]),
      .write_data   (demand_write_data)
  );

  dsc_ram_1r1w #(
      .WIDTH(STATE_WORD_W),
      .DEPTH(ALLOCS)
  ) state_ram (
      .clk          (clk),
      .read_enable  (state_read_enable),
      .read_address (state_read_index[ADDRESS_W-1:0]),
      .read_data    (state_read_data),
      .write_enable (state_write_enable),
      .write_address(state_write_index[ADDRESS_W-1:0]),
      .write_data   (state_write_data)
  );

  dsc_ram_1r1w #(
      .WIDTH(HISTORY_W),
      .DEPTH(ALLOCS)
  ) history_ram (
      .clk          (clk),
      .read_enable  (history_read_enable),
      .read_address (history_read_index[ADDRESS_W-1:0]),
      .read_data    (history_read_data),
      .write_enable (history_write_enable),
      .write_address(history_write_index[ADDRESS_W-1:0]),
      .write_data   (history_write_data)
  );

  // Written by the walks only; read by the unplaced results, which come only
  // for entries granted in the same build.
  dsc_ram_1r1w #(
      .WIDTH(TAKEN_W),
      .DEPTH(ALLOCS)
  ) taken_ram (
      .clk          (clk),
      .read_enable  (rst_n & placed_unplaced_read_enable),
      .read_address (placed_unplaced_read_index[ADDRESS_W-1:0]),
      .read_data    (taken_read_data),
      .write_enable (rst_n & taken_write_enable),
      .write_address(taken_write_index[ADDRESS_W-1:0]),
      .write_data   (taken_write_data)
  );

  dsc_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(ALLOCS)
  ) unplaced_ram (
      .clk          (clk),
      .read_enable  (unplaced_read_enable),
      .read_address (unplaced_read_index[ADDRESS_W-1:0]),
      .read_data    (unplaced_read_data),
      .write_enable (unplaced_write_enable),
      .write_address(unplaced_write_index[ADDRESS_W-1:0]),
      .write_data   (unplaced_write_data)
  );

  // ALLOC-ID TABLE PORT
  assign alloc_rd_enable = rst_n & (prep_alloc_enable | walk_alloc_enable | status_alloc_enable);
  assign alloc_rd_index = prep_alloc_enable ? prep_read_index :
      walk_alloc_enable ? walk_alloc_index : status_alloc_index;

  wire unused = &{1'b0, frame[FRAME_W-1:WAVELENGTH_W]};

  generate
    if (ADDRESS_W < INDEX_W) begin : narrow
      wire unused_high = &{
        1'b0,
        demand_read_index[INDEX_W-1:ADDRESS_W],
        demand_write_index[INDEX_W-1:ADDRESS_W],
        state_read_index[INDEX_W-1:ADDRESS_W],
        state_write_index[INDEX_W-1:ADDRESS_W],
        history_read_index[INDEX_W-1:ADDRESS_W],
        history_write_index[INDEX_W-1:ADDRESS_W],
        unplaced_read_index[INDEX_W-1:ADDRESS_W],
        unplaced_write_index[INDEX_W-1:ADDRESS_W],
        taken_write_index[INDEX_W-1:ADDRESS_W],
        placed_unplaced_read_index[INDEX_W-1:ADDRESS_W]
      };
    end
  endgenerate

endmodule
