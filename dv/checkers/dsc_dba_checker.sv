// Handshake, port-sharing and pipeline checks for dsc_dba.
`include "dsc_widths.vh"

module dsc_dba_checker #(
    parameter int ONUS           = 128,
    parameter int ALLOCS         = 512,
    parameter int FH_ALLOCS      = 32,
    parameter int SLOTS          = 5,
    parameter int LIST_DEPTH     = 16,
    parameter int LIST_DATA_W    = 53,
    parameter int STATE_W        = 4,
    parameter int LIST_COUNT_W   = 5,
    parameter int CAPACITY_W     = 17,
    parameter int HISTORY_SLOT_W = 3,
    parameter int WAVELENGTHS    = 4,
    parameter int COUNT_W        = 10,
    parameter int REGION_W       = 9
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    input logic                              build_start,
    input logic                              dba_start,
    input logic                              status_valid,
    input logic                              placed_valid,
    input logic                              unplaced_valid,
    input logic [          `DSC_INDEX_W-1:0] unplaced_index,
    input logic [           `DSC_WORD_W-1:0] unplaced_words,
    input logic                              m_be_valid,
    input logic                              m_be_ready,
    input logic                              m_be_end,
    input logic [          `DSC_INDEX_W-1:0] m_be_index,
    input logic [           `DSC_WORD_W-1:0] m_be_words,
    input logic [           LIST_DATA_W-1:0] m_be_data,
    input logic [                       1:0] m_be_wavelength,
    input logic [            `DSC_ONU_W-1:0] m_be_onu,
    input logic [                ONUS*2-1:0] cfg_onu_wavelength,
    input logic [                  ONUS-1:0] cfg_onu_moving,
    input logic [          `DSC_FRAME_W-1:0] build_frame_held,
    input logic [               STATE_W-1:0] state,
    // Submodule handshakes
    input logic                              prep_busy,
    input logic                              prep_running,
    input logic                              clear_start,
    input logic                              prep_start,
    input logic                              walk_start,
    input logic                              walk_issuing,
    input logic                              divide_start,
    input logic                              divide_busy,
    input logic                              end_push,
    input logic                              stored_push,
    // Port users
    input logic                              prep_read,
    input logic                              prep_write,
    input logic                              walk_read,
    input logic                              walk_write,
    input logic                              status_alloc_read,
    input logic                              status_demand_write,
    input logic                              placed_history_read,
    input logic                              placed_history_write,
    input logic                              placed_unplaced_read,
    input logic                              placed_unplaced_write,
    // Walk pipeline
    input logic                              issue,
    input logic [          `DSC_INDEX_W-1:0] issue_index,
    input logic                              state_write,
    input logic [          `DSC_INDEX_W-1:0] state_write_index,
    input logic                              list_ready,
    input logic [          LIST_COUNT_W-1:0] list_count,
    input logic [WAVELENGTHS*CAPACITY_W-1:0] capacity,
    input logic                              list_begin,
    input logic                              product_valid,
    input logic                              share_at_product,
    // Preparation
    input logic                              prep_deficit_write,
    input logic [           `DSC_WORD_W-1:0] prep_deficit,
    input logic [           `DSC_WORD_W-1:0] prep_deficit_return,
    // Status history ring
    input logic [        HISTORY_SLOT_W-1:0] newest_slot,
    // Grants and items of the walks
    input logic                              grant_valid,
    input logic [                       1:0] grant_kind,
    input logic [          `DSC_INDEX_W-1:0] grant_index,
    input logic [           `DSC_WORD_W-1:0] grant_words,
    input logic                              append,
    input logic [                       1:0] append_wavelength,
    input logic [              REGION_W-1:0] append_address,
    input logic                              item_write,
    input logic [                      15:0] item_address,
    input logic [           LIST_DATA_W-2:0] item_fields,
    // List regions
    input logic [   WAVELENGTHS*COUNT_W-1:0] entry_counts,
    input logic [  WAVELENGTHS*REGION_W-1:0] region_base,
    input logic                              readout_busy,
    // Returns in the preparation walk
    input logic                              prep_returns,
    input logic [           `DSC_WORD_W-1:0] prep_unplaced,
    input logic [           `DSC_WORD_W-1:0] prep_listed,
    input logic [           `DSC_WORD_W-1:0] prep_taken,
    input logic [           `DSC_WORD_W-1:0] prep_shared,
    input logic [           `DSC_WORD_W-1:0] prep_rest,
    input logic [           `DSC_WORD_W-1:0] prep_demand_return,
    input logic [           `DSC_WORD_W-1:0] prep_share_return,
    // Load report
    input logic                              taken_valid,
    input logic                              returned_valid,
    input logic [        WAVELENGTHS*32-1:0] load_unserved
);

  localparam logic [3:0] ST_IDLE = 4'd1;
  localparam logic [3:0] ST_ASSURED = 4'd5;
  localparam logic [3:0] ST_END = 4'd12;
  localparam logic [1:0] WALK_POLL = 2'd1;
  localparam logic [1:0] WALK_SHARE = 2'd2;
  localparam logic [1:0] WALK_REST = 2'd3;
  localparam int WORDS_LSB = 1;
  localparam int INDEX_LSB = 41;

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  // LIST HANDSHAKE
  assert_list_held :
  assert property (m_be_valid && !m_be_ready |=> m_be_valid && $stable(m_be_data))
  else $error("dba list beat withdrawn or changed before it was taken");

  assert_list_words :
  assert property (m_be_valid && !m_be_end |-> m_be_words != 16'd0)
  else $error("dba list item with no words");

  assert_list_index :
  assert property (m_be_valid && !m_be_end |-> m_be_index >= FH_ALLOCS && m_be_index < ALLOCS)
  else $error("dba list index %0d outside the best-effort entries", m_be_index);

  assert_quiet_before_init :
  assert property (!init_done |-> !m_be_valid && !issue)
  else $error("dba list or walk before the initialization walk ended");

  // One list per dba_start, ended by exactly one end beat
  logic list_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_open <= 1'b0;
    end else if (dba_start) begin
      list_open <= 1'b1;
    end else if (m_be_valid && m_be_ready && m_be_end) begin
      list_open <= 1'b0;
    end
  end

  assert_start_once :
  assert property (dba_start |-> !list_open)
  else $error("dba_start while a list is still open");

  assert_beat_in_list :
  assert property (m_be_valid |-> list_open)
  else $error("dba list beat with no list open");

  // Status reports arrive between builds only
  assert_status_between_builds :
  assert property (status_valid |-> state == ST_IDLE)
  else $error("status report while the dba is not idle (state %0d)", state);

  // SUBMODULE HANDSHAKES
  assert_prep_start_idle :
  assert property ((clear_start || prep_start) |-> !prep_running)
  else $error("dba clear or preparation started while one runs");

  assert_walk_start_idle :
  assert property (walk_start |-> !$past(walk_issuing))
  else $error("dba walk started while another still issues");

  assert_divide_start_idle :
  assert property (divide_start |-> !divide_busy)
  else $error("dba divider started while busy");

  assert_end_alone :
  assert property (end_push |-> !stored_push && list_ready)
  else $error("dba end beat pushed beside an item or into a full list");

  // PORT SHARING
  assert_demand_state_read :
  assert property ($onehot0({prep_read, walk_read}))
  else $error("dba demand and state RAMs read by two users");

  assert_history_read :
  assert property ($onehot0({prep_read, status_alloc_read, placed_history_read}))
  else $error("dba history RAM read by two users");

  assert_unplaced_read :
  assert property ($onehot0({prep_read, placed_unplaced_read}))
  else $error("dba unplaced RAM read by two users");

  // The preparation walk reads the table beside the DBA state.
  assert_table_read :
  assert property ($onehot0({prep_read, walk_read, status_alloc_read}))
  else $error("Alloc-ID table read by two dba users");

  assert_demand_write :
  assert property ($onehot0({prep_write, walk_write, status_demand_write}))
  else $error("dba demand RAM written by two users");

  assert_history_write :
  assert property ($onehot0({prep_write, placed_history_write}))
  else $error("dba history RAM written by two users");

  assert_unplaced_write :
  assert property ($onehot0({prep_write, placed_unplaced_write}))
  else $error("dba unplaced RAM written by two users");

  assert_results_outside_prep :
  assert property ((placed_valid || unplaced_valid) |-> !prep_busy)
  else $error("placement result during a clear or preparation walk");

  // WALK PIPELINE
  // An entry read by a walk is written back nine cycles later, and nothing
  // else may write it in between, the read cycle included.
  localparam int HOLD = 9;
  logic [HOLD-1:1] held_valid;
  logic [8:0] held_index[1:HOLD-1];
  logic held_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= {held_valid[HOLD-2:1], issue};
    end
    held_index[1] <= issue_index;
    for (int k = 2; k < HOLD; k++) held_index[k] <= held_index[k-1];
  end

  always_comb begin
    held_hit = issue && issue_index == state_write_index;
    for (int k = 1; k < HOLD; k++) begin
      if (held_valid[k] && held_index[k] == state_write_index) held_hit = 1'b1;
    end
  end

  assert_no_write_in_flight :
  assert property (state_write |-> !held_hit)
  else $error("dba state entry %0d written while a walk holds it", state_write_index);

  assert_push_room :
  assert property (stored_push |-> list_ready)
  else $error("dba list item pushed into a full FIFO");

  assert_list_count :
  assert property (list_count <= LIST_DEPTH)
  else $error("dba list FIFO count %0d", list_count);

  for (genvar lane = 0; lane < WAVELENGTHS; lane++) begin : capacity_lanes
    assert_capacity_falls :
    assert property (!list_begin |=> capacity[lane*CAPACITY_W+:CAPACITY_W] <= $past(
        capacity[lane*CAPACITY_W+:CAPACITY_W]
    ))
    else $error("dba capacity of wavelength %0d rose within a list", lane);
  end

  // WAVELENGTHS
  // Groups follow from wavelength build_frame mod WAVELENGTHS, each item on
  // the wavelength of its ONU, and no item for a moving ONU.
  logic [1:0] group_rank_reg;
  logic [1:0] item_rank;
  assign item_rank = 2'((32'(m_be_wavelength) + WAVELENGTHS - build_frame_held % WAVELENGTHS) %
                        WAVELENGTHS);

  always_ff @(posedge clk) begin
    if (!rst_n || dba_start) begin
      group_rank_reg <= 2'd0;
    end else if (m_be_valid && m_be_ready && !m_be_end) begin
      group_rank_reg <= item_rank;
    end
  end

  assert_group_order :
  assert property (m_be_valid && !m_be_end |-> item_rank >= group_rank_reg)
  else $error("dba list item of wavelength %0d after a later group", m_be_wavelength);

  assert_item_wavelength :
  assert property (m_be_valid && !m_be_end |->
      32'(m_be_wavelength) < WAVELENGTHS && m_be_onu < ONUS &&
      cfg_onu_wavelength[m_be_onu*2+:2] == m_be_wavelength)
  else $error("dba list item of ONU %0d on wavelength %0d", m_be_onu, m_be_wavelength);

  assert_no_moving_grant :
  assert property (m_be_valid && !m_be_end |-> !cfg_onu_moving[m_be_onu])
  else $error("dba list item for moving ONU %0d", m_be_onu);

  // Region w starts after the walking entries of the wavelengths below it
  // and holds one item per walking entry of w. The bases have settled when
  // the walks load them.
  function automatic int count_of(int lane);
    return 32'(entry_counts[lane*COUNT_W+:COUNT_W]);
  endfunction

  function automatic int base_of(int lane);
    int base = 0;
    for (int below = 0; below < lane; below++) base += count_of(below);
    return base;
  endfunction

  for (genvar lane = 0; lane < WAVELENGTHS; lane++) begin : region_lanes
    assert_base_settled :
    assert property (list_begin |-> 32'(region_base[lane*REGION_W+:REGION_W]) == base_of(lane))
    else $error("dba region base of wavelength %0d not settled at the list start", lane);
  end

  assert_region_room :
  assert property (append |->
      32'(append_address) >= 32'(region_base[append_wavelength*REGION_W+:REGION_W]) &&
      32'(append_address) < 32'(region_base[append_wavelength*REGION_W+:REGION_W]) +
      count_of(32'(append_wavelength)))
  else $error("dba list region of wavelength %0d full at %0d", append_wavelength, append_address);

  assert_readout_after_walks :
  assert property (readout_busy |-> !issue && !item_write && !grant_valid)
  else $error("dba list read out while the walks still list");

  // ONE ITEM PER ENTRY
  // The checker keeps the parts of each entry's item from the grants it
  // sees: the assured or poll part, and the parts of the two class walks.
  // Each entry appends at most one item per build, later grants write it
  // again in place, and the item always holds the sum of its parts.
  logic [ALLOCS-1:0] appended;
  logic [ALLOCS-1:0] streamed;
  logic [ALLOCS-1:0] polled;
  int first_part[ALLOCS];
  int share_part[ALLOCS];
  int rest_part[ALLOCS];
  int unplaced_sum[ALLOCS];
  int item_place[ALLOCS];

  function automatic int item_words(int index);
    return first_part[index] + share_part[index] + rest_part[index];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || list_begin) begin
      appended <= '0;
    end else if (append) begin
      appended[grant_index] <= 1'b1;
      item_place[grant_index] <= 32'(append_address);
    end
    if (!rst_n || dba_start) begin
      streamed <= '0;
    end else if (m_be_valid && m_be_ready && !m_be_end) begin
      streamed[m_be_index] <= 1'b1;
    end
    if (rst_n && grant_valid) begin
      if (append) begin
        first_part[grant_index] <= (grant_kind < WALK_SHARE) ? 32'(grant_words) : 0;
        share_part[grant_index] <= (grant_kind == WALK_SHARE) ? 32'(grant_words) : 0;
        rest_part[grant_index] <= (grant_kind == WALK_REST) ? 32'(grant_words) : 0;
        polled[grant_index] <= grant_kind == WALK_POLL;
        unplaced_sum[grant_index] <= 0;
      end else if (grant_kind == WALK_SHARE) begin
        share_part[grant_index] <= 32'(grant_words);
      end else if (grant_kind == WALK_REST) begin
        rest_part[grant_index] <= 32'(grant_words);
      end else begin
        first_part[grant_index] <= 32'(grant_words);
      end
    end
    if (rst_n && unplaced_valid && unplaced_index < ALLOCS) begin
      unplaced_sum[unplaced_index] <= unplaced_sum[unplaced_index] + 32'(unplaced_words);
    end
  end

  assert_one_item :
  assert property (append |-> !appended[grant_index])
  else $error("dba entry %0d appends a second item in one build", grant_index);

  assert_grant_has_item :
  assert property (grant_valid && !append |-> appended[grant_index])
  else $error("dba entry %0d adds to an item it has not appended", grant_index);

  // A later grant of a walk is the only one of its part.
  assert_part_once :
  assert property (grant_valid && !append |->
      (grant_kind == WALK_SHARE) ? share_part[grant_index] == 0 :
      (grant_kind == WALK_REST) ? rest_part[grant_index] == 0 : 1'b0)
  else $error("dba entry %0d granted twice for one part (walk kind %0d)", grant_index, grant_kind);

  assert_item_in_place :
  assert property (grant_valid && !append |=> item_write &&
      32'(item_address) == item_place[32'(item_fields[INDEX_LSB+:9])])
  else $error("dba later grant not written at its item's address");

  assert_item_sum :
  assert property (item_write |->
      32'(item_fields[WORDS_LSB+:16]) == item_words(32'(item_fields[INDEX_LSB+:9])))
  else $error("dba item of entry %0d holds %0d words, its parts %0d",
              item_fields[INDEX_LSB+:9], item_fields[WORDS_LSB+:16],
              item_words(32'(item_fields[INDEX_LSB+:9])));

  assert_stream_once :
  assert property (m_be_valid && !m_be_end |-> !streamed[m_be_index])
  else $error("dba list holds entry %0d twice", m_be_index);

  assert_stream_sum :
  assert property (m_be_valid && !m_be_end |->
      32'(m_be_words) == item_words(32'(m_be_index)) &&
      m_be_data[0] == polled[m_be_index])
  else $error("dba list item of entry %0d: %0d words and request %0b, its parts %0d and %0b",
              m_be_index, m_be_words, m_be_data[0], item_words(32'(m_be_index)),
              polled[m_be_index]);

  // Unplaced words come from the words of the item.
  assert_unplaced_within :
  assert property (unplaced_valid && unplaced_index < ALLOCS |->
      unplaced_sum[unplaced_index] + 32'(unplaced_words) <= item_words(32'(unplaced_index)))
  else $error("dba entry %0d gets back more words than its item holds", unplaced_index);

  // RETURNS
  // Unplaced words go back part by part from the latest: the second class
  // walk's part, the first class walk's, then the assured or poll part. Each
  // part takes back at most its own words, to demand at most what it took
  // from demand, and the first class walk's part to the deficit as well.
  int rest_back;
  int share_back;
  int first_back;
  int first_words;
  int first_taken;
  int demand_back;

  always_comb begin
    rest_back = (prep_unplaced < prep_rest) ? 32'(prep_unplaced) : 32'(prep_rest);
    share_back = (32'(prep_unplaced) - rest_back < 32'(prep_shared)) ?
        32'(prep_unplaced) - rest_back : 32'(prep_shared);
    first_back = 32'(prep_unplaced) - rest_back - share_back;
    first_words = 32'(prep_listed) - 32'(prep_shared) - 32'(prep_rest);
    first_taken = 32'(prep_taken) - 32'(prep_shared) - 32'(prep_rest);
    demand_back = rest_back + share_back + ((first_back < first_taken) ? first_back : first_taken);
  end

  assert_parts_taken :
  assert property (prep_returns |-> first_taken >= 0 && first_taken <= first_words)
  else $error("dba parts took %0d words from demand, the first part holds %0d", first_taken,
              first_words);

  assert_return_within_parts :
  assert property (prep_returns |-> first_back <= first_words)
  else $error("dba return of %0d words exceeds the item's parts", prep_unplaced);

  assert_demand_return :
  assert property (prep_returns |-> 32'(prep_demand_return) == demand_back)
  else $error("dba demand return %0d, parts give %0d", prep_demand_return, demand_back);

  assert_deficit_return :
  assert property (prep_returns |=> 32'(prep_share_return) == $past(share_back))
  else $error("dba deficit return %0d, the first class walk's part gives %0d",
              prep_share_return, $past(share_back));

  // The demand left moves only with a grant, a return or the start of a list.
  assert_load_held :
  assert property (!$past(
      taken_valid
  ) && !$past(
      returned_valid
  ) && !$past(
      list_begin
  ) |-> $stable(
      load_unserved
  ))
  else $error("dba demand left changed with no grant, return or list start");

  assert_product_aligned :
  assert property (product_valid == share_at_product)
  else $error("deficit share product not aligned with its entry");

  // PREPARATION
  assert_deficit_return_fits :
  assert property (prep_deficit_write |-> ({1'b0, prep_deficit} + {1'b0, prep_deficit_return}) <= 17'h0FFFF)
  else $error("returned deficit carries out of 16 bits");

  // HISTORY RING
  assert_slot_range :
  assert property (newest_slot < SLOTS)
  else $error("granted history slot %0d", newest_slot);

  // COVER POINTS
  cover_start_during_prep :
  cover property (dba_start && prep_busy);
  cover_build_during_clear :
  cover property (build_start && state == 4'd2);
  cover_walk_blocked :
  cover property (state >= ST_ASSURED && !issue && walk_issuing);
  cover_results_in_walks :
  cover property (placed_valid && state >= ST_ASSURED && state <= ST_END);
  cover_idle_status :
  cover property (status_valid && state == ST_IDLE);
  cover_region_write :
  cover property (append && append_wavelength != 2'd0);
  cover_item_again :
  cover property (grant_valid && !append && grant_kind == WALK_REST);
  cover_poll_with_share :
  cover property (grant_valid && !append && grant_kind == WALK_SHARE && polled[grant_index]);
  cover_return_two_parts :
  cover property (prep_returns && rest_back > 0 && share_back > 0);
  cover_return_first_part :
  cover property (prep_returns && first_back > 0 && (share_back > 0 || rest_back > 0));
  cover_group_change :
  cover property (m_be_valid && m_be_ready && !m_be_end && item_rank > group_rank_reg);

endmodule
