// Handshake, stack and record-list checks for dsc_packer.
`include "dsc_widths.vh"
`include "dsc_packer_widths.vh"

module dsc_packer_checker #(
    parameter int MAX_RECORDS = 1024,
    parameter int STACK_DEPTH = 516,
    parameter int CACHE_DEPTH = 4,
    parameter int PINNED_STATE_W = 4,
    parameter int CACHE_COUNT_W = 3,
    parameter int STACK_ADDRESS_W = 10,
    parameter int STACK_W = `DSC_PACKER_STACK_W,
    parameter int WAVELENGTHS = 4,
    parameter int ONUS = 128,
    parameter int FH_ALLOCS = 32,
    parameter int START_COPIES = WAVELENGTHS + 9
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [                 START_COPIES-1:0] build_start_copy,
    input logic                                     build_done,
    input logic [                  WAVELENGTHS-1:0] stats_build_done,
    input logic                                     dba_start,
    input logic [                 `DSC_FRAME_W-1:0] build_frame,
    input logic [                        ONUS-1:0] cfg_onu_moving,
    input logic [              ONUS*`DSC_WORD_W-1:0] blackout_end,
    input logic                                     pin_hold,
    input logic                                     blackout_drop,
    input logic [                   `DSC_ONU_W-1:0] head_onu,
    input logic [                  `DSC_WORD_W-1:0] cfg_frame_length,
    input logic [`DSC_PROFILES*`DSC_OVERHEAD_W-1:0] cfg_profile_overhead,
    input logic                                     s_pin_valid,
    input logic                                     s_pin_ready,
    input logic                                     s_pin_end,
    input logic [              `DSC_FH_INDEX_W-1:0] s_pin_index,
    input logic [                  `DSC_SLOT_W-1:0] s_pin_slot,
    input logic [                  `DSC_WORD_W-1:0] s_pin_start,
    input logic [                  `DSC_WORD_W-1:0] s_pin_words,
    input logic [                  `DSC_WORD_W-1:0] s_pin_cap,
    input logic [                 `DSC_BYTES_W-1:0] s_pin_bytes,
    input logic [               `DSC_PROFILE_W-1:0] s_pin_profile,
    input logic [            `DSC_WAVELENGTH_W-1:0] s_pin_wavelength,
    input logic                                     s_be_valid,
    input logic                                     s_be_ready,
    input logic                                     s_be_end,
    input logic [                  `DSC_WORD_W-1:0] s_be_words,
    input logic                                     record_write_valid,
    input logic [                `DSC_RECORD_W-1:0] record_write_data,
    input logic                                     record_write_pinned,
    // Placement internals
    input logic [               PINNED_STATE_W-1:0] pinned_state,
    input logic [                CACHE_COUNT_W-1:0] cache_count,
    input logic [              STACK_ADDRESS_W-1:0] base,
    input logic                                     push,
    input logic                                     pop,
    input logic                                     cut,
    input logic                                     drop,
    input logic                                     evict,
    input logic                                     refill_land,
    input logic                                     refill_arrive,
    input logic                                     spill_add_valid,
    input logic                                     split_write,
    // Spill entry copies of the head and of the item behind it
    input logic                                     head_copy_live,
    input logic [                 `DSC_BYTES_W-1:0] head_copy,
    input logic [                 `DSC_BYTES_W-1:0] head_entry,
    input logic                                     incoming_copy_live,
    input logic [                 `DSC_BYTES_W-1:0] incoming_copy,
    input logic [                 `DSC_BYTES_W-1:0] incoming_entry,
    input logic                                     waiting_refill,
    input logic                                     stack_read_enable,
    input logic [              STACK_ADDRESS_W-1:0] stack_read_address,
    input logic                                     stack_write_enable,
    input logic [              STACK_ADDRESS_W-1:0] stack_write_address,
    input logic [                      STACK_W-1:0] top_item,
    input logic [                      STACK_W-1:0] second_item,
    input logic [                  `DSC_WORD_W-1:0] top_end,
    input logic [                  `DSC_WORD_W-1:0] second_end,
    // Fill internals
    input logic                                     fill_start,
    input logic                                     mark_clear,
    input logic                                     mark_read,
    input logic                                     fill_abandon,
    input logic                                     fill_fragment,
    input logic                                     fill_joins,
    input logic                                     fill_gap_full,
    input logic                                     record_cap,
    // Ledger hand-off
    input logic                                     scheduled_valid,
    input logic [              `DSC_FH_INDEX_W-1:0] scheduled_index,
    input logic [                 `DSC_BYTES_W-1:0] scheduled_bytes,
    // List choice and tuning needs, for the blackout from the list choice
    input logic [                ONUS*`DSC_WORD_W-1:0] cfg_onu_tune_need,
    input logic                                     list_choice_valid,
    input logic [                     `DSC_FRAME_W-1:0] list_choice_frame,
    input logic [               `DSC_LIST_SOURCE_W-1:0] list_choice_source
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  logic build_start;

  assign build_start = build_start_copy[0];

  // COPIES
  assert_build_start_copies :
  assert property (build_start_copy == {START_COPIES{build_start}})
  else $error("copies of build_start disagree");

  assert_build_done_copies :
  assert property (stats_build_done == {WAVELENGTHS{build_done}})
  else $error("copies of build_done disagree");

  wire pin_take = s_pin_valid & s_pin_ready;
  wire [15:0] top_start = top_item[37:22];
  wire [9:0] top_overhead = top_item[1] ? cfg_profile_overhead[top_item[21:20]*10+:10] : 10'd0;
  wire [15:0] top_span_start = top_start - {6'd0, top_overhead};
  wire be_take = s_be_valid & s_be_ready;
  wire [9:0] pin_overhead = cfg_profile_overhead[s_pin_profile*10+:10];

  // HANDSHAKES
  assert_pin_held :
  assert property (s_pin_valid && !s_pin_ready |=> s_pin_valid &&
      $stable({s_pin_end, s_pin_index, s_pin_start, s_pin_words, s_pin_cap, s_pin_bytes}))
  else $error("pinned item withdrawn before it was taken");

  assert_be_held :
  assert property (s_be_valid && !s_be_ready |=> s_be_valid && $stable({s_be_end, s_be_words}))
  else $error("list grant withdrawn before it was taken");

  assert_known_control :
  assert property (!$isunknown({s_pin_valid, s_be_valid, build_start, s_pin_ready, s_be_ready,
                               record_write_valid, build_done, dba_start}))
  else $error("packer control unknown");

  // PINNED ITEM CONTRACT
  // The splitter's cap and the commit checks keep every span in the frame.
  logic        pin_open_reg;
  logic [17:0] pin_key_reg;
  logic [ 4:0] pin_index_reg;

  wire  [17:0] pin_key = {s_pin_wavelength, s_pin_start};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_open_reg <= 1'b0;
    end else if (pin_take) begin
      pin_open_reg  <= ~s_pin_end;
      pin_key_reg   <= pin_key;
      pin_index_reg <= s_pin_index;
    end
  end

  assert_pin_order :
  assert property (pin_take && !s_pin_end && pin_open_reg |-> pin_key > pin_key_reg ||
      (pin_key == pin_key_reg && s_pin_index > pin_index_reg))
  else $error("pinned item at %0d on wavelength %0d out of order", s_pin_start, s_pin_wavelength);

  assert_pin_in_range :
  assert property (pin_take && !s_pin_end |-> s_pin_wavelength < WAVELENGTHS)
  else $error("pinned item on wavelength %0d", s_pin_wavelength);

  // Items are held while the blackout ends are worked out.
  assert_pin_hold :
  assert property (pin_hold |-> !s_pin_ready)
  else $error("pinned item taken before the blackout ends are final");

  assert_pin_in_frame :
  assert property (pin_take && !s_pin_end |-> s_pin_start >= {6'd0, pin_overhead} &&
      {1'b0, s_pin_start} + {1'b0, s_pin_cap} <= {1'b0, cfg_frame_length} && s_pin_words <= s_pin_cap
      && s_pin_bytes <= {14'd0, s_pin_words, 2'b00})
  else $error("pinned item at %0d words %0d cap %0d bytes %0d breaks the split rule",
              s_pin_start, s_pin_words, s_pin_cap, s_pin_bytes);

  // BUILD SEQUENCE
  logic building_reg;
  logic dba_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      building_reg <= 1'b0;
      dba_seen_reg <= 1'b0;
    end else begin
      if (build_start) begin
        building_reg <= 1'b1;
        dba_seen_reg <= 1'b0;
      end else if (build_done) begin
        building_reg <= 1'b0;
      end
      if (dba_start) dba_seen_reg <= 1'b1;
    end
  end

  assert_start_when_idle :
  assert property (build_start |-> !building_reg)
  else $error("build started while the packer builds");

  assert_done_after_list :
  assert property (build_done |-> building_reg && dba_seen_reg)
  else $error("build done without a build or a list");

  assert_one_list :
  assert property (dba_start |-> building_reg && !dba_seen_reg)
  else $error("second dba_start in one build");

  // RECORD LIST
  // Within a wavelength: spans apart, overhead included, inside the frame,
  // and a grant without FIRST continues the burst of the record before it.
  // The wavelengths follow one another from build_frame mod WAVELENGTHS.
  logic        list_open_reg;
  logic [ 1:0] list_rank_reg;
  logic [15:0] list_end_reg;
  logic        list_grant_reg;
  logic [ 7:0] list_onu_reg;
  logic [10:0] list_count_reg;

  wire  [15:0] record_start = record_write_data[95:80];
  wire  [15:0] record_size = record_write_data[79:64];
  wire  [ 7:0] record_flags = record_write_data[63:56];
  wire  [ 7:0] record_onu = record_write_data[55:48];
  wire  [ 1:0] record_profile = record_write_data[47:46];
  wire  [ 9:0] record_overhead = record_flags[1] ? cfg_profile_overhead[record_profile*10+:10] : 10'd0;
  wire         record_grant = ~record_flags[3];
  wire  [ 1:0] record_wavelength = record_write_data[17:16];
  wire  [ 1:0] first_wavelength = build_frame[1:0] & 2'(WAVELENGTHS - 1);
  wire  [ 1:0] record_rank = (record_wavelength - first_wavelength) & 2'(WAVELENGTHS - 1);
  wire         record_same = list_open_reg && record_rank == list_rank_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      list_open_reg  <= 1'b0;
      list_count_reg <= '0;
    end else if (record_write_valid) begin
      list_open_reg  <= 1'b1;
      list_rank_reg  <= record_rank;
      list_end_reg   <= record_start + record_size;
      list_grant_reg <= record_grant;
      list_onu_reg   <= record_onu;
      list_count_reg <= list_count_reg + 11'd1;
    end
  end

  assert_record_apart :
  assert property (record_write_valid |-> {6'd0, record_overhead} <= record_start &&
      (!record_same || record_start - {6'd0, record_overhead} >= list_end_reg))
  else $error("record at %0d overlaps the span before it on wavelength %0d", record_start,
              record_wavelength);

  assert_group_order :
  assert property (record_write_valid |-> record_wavelength < WAVELENGTHS &&
      (!list_open_reg || record_rank >= list_rank_reg))
  else $error("record on wavelength %0d after the group of wavelength rank %0d", record_wavelength,
              list_rank_reg);

  assert_record_in_frame :
  assert property (record_write_valid |-> record_size != 0 &&
      {1'b0, record_start} + {1'b0, record_size} <= {1'b0, cfg_frame_length})
  else $error("record at %0d size %0d leaves the frame", record_start, record_size);

  assert_burst_continues :
  assert property (record_write_valid && record_grant && !record_flags[1] |->
      record_same && list_grant_reg && list_onu_reg == record_onu && list_end_reg == record_start)
  else $error("record at %0d joins no burst", record_start);

  // PINNED START
  // A pinned record starts on the word of the item that carries its tag.
  localparam int ITEMS = 1 << (`DSC_FH_INDEX_W + `DSC_SLOT_W);

  logic                   item_seen [ITEMS];
  logic [`DSC_WORD_W-1:0] item_start[ITEMS];

  wire [`DSC_FH_INDEX_W+`DSC_SLOT_W-1:0] pin_item = {s_pin_index, s_pin_slot};
  wire [`DSC_TAG_W-1:0] record_tag = record_write_data[`DSC_TAG_W-1:0];
  wire [`DSC_FH_INDEX_W+`DSC_SLOT_W-1:0] record_item = {
    record_tag[`DSC_TAG_SUB_W+:`DSC_FH_INDEX_W], record_tag[`DSC_SLOT_W-1:0]
  };
  wire record_item_named = record_tag[`DSC_TAG_W-1:`DSC_TAG_SUB_W+`DSC_FH_INDEX_W] == '0 &&
      record_tag[`DSC_TAG_SUB_W-1:`DSC_SLOT_W] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      for (int k = 0; k < ITEMS; k++) item_seen[k] <= 1'b0;
    end else if (pin_take && !s_pin_end) begin
      item_seen[pin_item]  <= 1'b1;
      item_start[pin_item] <= s_pin_start;
    end
  end

  assert_pinned_start :
  assert property (record_write_valid && record_flags[0] |-> record_item_named &&
      item_seen[record_item] && record_start == item_start[record_item])
  else $error("pinned record with tag %0h at %0d, not on its item's word", record_tag, record_start);

  assert_pinned_kind :
  assert property (record_write_valid |-> record_write_pinned == (record_flags[0] | record_flags[3]))
  else $error("pinned mark disagrees with the flags");

  // BLACKOUT
  // A pinned record of a moving ONU keeps its overhead out of the blackout,
  // and only a moving ONU's item is dropped for one.
  wire [15:0] record_blackout = (record_onu < ONUS) ? blackout_end[record_onu*16+:16] : 16'd0;
  wire [9:0] record_profile_overhead = cfg_profile_overhead[record_profile*10+:10];

  assert_blackout_kept :
  assert property (record_write_valid && record_flags[0] && record_onu < ONUS &&
      cfg_onu_moving[record_onu] |-> record_start - {6'd0, record_profile_overhead} >= record_blackout)
  else $error("pinned record of moving ONU %0d at %0d inside its blackout to %0d", record_onu,
              record_start, record_blackout);

  assert_blackout_drop_moving :
  assert property (blackout_drop |-> head_onu < ONUS && cfg_onu_moving[head_onu])
  else $error("blackout drop of ONU %0d, which does not move", head_onu);

  assert_record_count :
  assert property (record_write_valid |-> list_count_reg < MAX_RECORDS)
  else $error("more than %0d records", MAX_RECORDS);

  // STACK
  assert_stack_size :
  assert property ({7'd0, cache_count} + base <= STACK_DEPTH && cache_count <= CACHE_DEPTH)
  else $error("stack past its depth");

  wire top_wavelength_same = top_item[73:72] == second_item[73:72];

  assert_stack_ordered :
  assert property (cache_count >= 2 |-> (!top_wavelength_same || second_end <= top_span_start) &&
      top_span_start <= top_end && second_item[73:72] <= top_item[73:72])
  else $error("top of stack overlaps the item below");

  assert_ram_ports_apart :
  assert property (stack_read_enable && stack_write_enable |-> stack_read_address != stack_write_address)
  else $error("stack RAM read and write of one address");

  assert_spill_writes_apart :
  assert property (!(spill_add_valid && split_write))
  else $error("spill add and re-split write in one cycle");

  assert_head_spill_copy :
  assert property (head_copy_live |-> head_copy == head_entry)
  else $error("head spill copy %0d differs from its entry %0d", head_copy, head_entry);

  assert_incoming_spill_copy :
  assert property (incoming_copy_live |-> incoming_copy == incoming_entry)
  else $error("incoming spill copy %0d differs from its entry %0d", incoming_copy, incoming_entry);

  assert_mark_read_after_clear :
  assert property (fill_start || mark_clear |-> !mark_read)
  else $error("fragment mark read before the marks of the build were cleared");

  assert_one_stack_step :
  assert property ($onehot0({push, pop}) && (!cut || push))
  else $error("push and pop in one cycle");

  // COVERAGE
  cover_cut : cover property (cut);
  cover_drop : cover property (drop);
  cover_pop : cover property (pop);
  cover_pop_chain : cover property (pop ##1 pop ##1 pop ##1 pop ##1 pop);
  cover_evict : cover property (evict);
  cover_refill : cover property (refill_land);
  cover_wait : cover property (waiting_refill);
  cover_resplit : cover property (split_write);
  cover_abandon : cover property (fill_abandon);
  cover_join : cover property (fill_fragment && fill_joins);
  cover_gap_full : cover property (fill_gap_full);
  cover_cap : cover property (record_cap);

  int count_cut = 0;
  int count_drop = 0;
  int count_pop = 0;
  int count_evict = 0;
  int count_refill = 0;
  int count_refill_lost = 0;
  int count_wait = 0;
  int count_resplit = 0;
  int count_abandon = 0;
  int count_join = 0;
  int count_gap_full = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      count_cut <= count_cut + int'(cut);
      count_drop <= count_drop + int'(drop);
      count_pop <= count_pop + int'(pop);
      count_evict <= count_evict + int'(evict);
      count_refill <= count_refill + int'(refill_land);
      count_refill_lost <= count_refill_lost + int'(refill_arrive && !refill_land);
      count_wait <= count_wait + int'(waiting_refill);
      count_resplit <= count_resplit + int'(split_write);
      count_abandon <= count_abandon + int'(fill_abandon);
      count_join <= count_join + int'(fill_fragment && fill_joins);
      count_gap_full <= count_gap_full + int'(fill_gap_full);
    end
  end

  // LEDGER HAND-OFF
  // The ledger takes scheduled bytes only strictly inside a build, with at
  // most 2**18 - 1 bytes per entry and build, because its build contexts hold
  // 18 bits and the build_done cycle already closes the context.
  localparam int FRAME_BYTES_LIMIT = 1 << 18;

  logic [18:0] entry_build_bytes[FH_ALLOCS];

  always_ff @(posedge clk) begin
    if (!rst_n || build_start) begin
      for (int i = 0; i < FH_ALLOCS; i++) entry_build_bytes[i] <= '0;
    end else if (scheduled_valid && scheduled_index < FH_ALLOCS &&
                 scheduled_bytes < FRAME_BYTES_LIMIT) begin
      entry_build_bytes[scheduled_index] <= entry_build_bytes[scheduled_index] +
          19'(scheduled_bytes);
    end
  end

  assert_scheduled_inside_build :
  assert property (scheduled_valid |-> building_reg && !build_start && !build_done)
  else $error("scheduled bytes outside a build or in its build_done cycle");

  assert_scheduled_entry :
  assert property (scheduled_valid |-> scheduled_index < FH_ALLOCS)
  else $error("scheduled bytes for entry %0d, not a fronthaul entry", scheduled_index);

  assert_scheduled_per_build :
  assert property (scheduled_valid && scheduled_index < FH_ALLOCS |->
      scheduled_bytes < FRAME_BYTES_LIMIT &&
      32'(entry_build_bytes[scheduled_index]) + scheduled_bytes < FRAME_BYTES_LIMIT)
  else $error("entry %0d: %0d bytes scheduled in one build", scheduled_index,
              32'(entry_build_bytes[scheduled_index]) + scheduled_bytes);

  // BLACKOUT FROM THE LIST CHOICE
  // Checked when the list chosen for the frame before the build is that
  // frame's own build, the case the end distance follows from the records
  // seen here. A moving ONU's pinned record must then start its profile's
  // overhead at or after the blackout end.
  localparam int SOURCE_BUILD = 0;

  logic [`DSC_WORD_W-1:0] build_end[ONUS];  // last busy word of each ONU in this build
  logic [`DSC_WORD_W-1:0] done_end[ONUS];
  logic [`DSC_WORD_W-1:0] chosen_end[ONUS];
  logic [`DSC_WORD_W-1:0] done_length;
  logic [`DSC_WORD_W-1:0] chosen_length;
  logic [`DSC_FRAME_W-1:0] done_frame;
  logic [`DSC_FRAME_W-1:0] chosen_frame;
  logic                    done_valid;
  logic                    chosen_valid;

  function automatic logic [`DSC_WORD_W-1:0] choice_blackout(input int onu);
    logic [`DSC_WORD_W:0] need;
    need = {1'b0, cfg_onu_tune_need[onu*`DSC_WORD_W+:`DSC_WORD_W]} + {1'b0, chosen_end[onu]};
    choice_blackout = (cfg_onu_moving[onu] && need > {1'b0, chosen_length}) ?
        `DSC_WORD_W'(need - {1'b0, chosen_length}) : '0;
  endfunction

  wire blackout_known = chosen_valid && chosen_frame == build_frame - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid   <= 1'b0;
      chosen_valid <= 1'b0;
    end else begin
      if (build_start) begin
        for (int o = 0; o < ONUS; o++) build_end[o] <= '0;
      end else if (building_reg) begin
        for (int o = 0; o < ONUS; o++) begin
          logic [`DSC_WORD_W-1:0] busy;
          busy = blackout_known ? choice_blackout(o) : '0;
          if (record_write_valid && record_onu == o && record_start + record_size > busy) begin
            busy = record_start + record_size;
          end
          if (busy > build_end[o]) build_end[o] <= busy;
        end
      end
      if (build_done) begin
        done_valid  <= 1'b1;
        done_frame  <= build_frame;
        done_length <= cfg_frame_length;
        for (int o = 0; o < ONUS; o++) done_end[o] <= build_end[o];
      end
      if (list_choice_valid) begin
        chosen_valid  <= done_valid && list_choice_source == SOURCE_BUILD &&
            list_choice_frame == done_frame;
        chosen_frame  <= list_choice_frame;
        chosen_length <= done_length;
        for (int o = 0; o < ONUS; o++) chosen_end[o] <= done_end[o];
      end
    end
  end

  assert_blackout_from_choice :
  assert property (record_write_valid && record_flags[0] && record_onu < ONUS && blackout_known &&
      cfg_onu_moving[record_onu] |->
      record_start >= {6'd0, cfg_profile_overhead[record_profile*10+:10]} + choice_blackout(record_onu))
  else $error("pinned record of moving ONU %0d at %0d inside its blackout to %0d", record_onu,
              record_start, choice_blackout(record_onu));

endmodule
