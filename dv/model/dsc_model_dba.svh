// ONE LIST GRANT
// Limited by what the capacity can pay for, overhead included when the ONU
// changes, and by the entry's maximum less what it already has in the list.
function longint dsc_model::list_grant(
    dsc_config config_used, int index, longint wanted, bit status_request, bit from_deficit,
    ref longint capacity, ref int listed[], ref int last_onu, ref list_item_t items[$]);
  list_item_t item;
  longint overhead;
  longint words;
  if (wanted <= 0) return 0;
  overhead = (last_onu == config_used.al_onu[index]) ? 0 :
      config_used.profile_overhead[config_used.al_profile[index]];
  words = min2(wanted, capacity - overhead);
  words = min2(words, longint'(config_used.al_maximum[index]) - listed[index]);
  if (words <= 0) return 0;

  capacity -= words + overhead;
  listed[index] += int'(words);
  last_onu = config_used.al_onu[index];
  item.index = index;
  item.onu = config_used.al_onu[index];
  item.profile = config_used.al_profile[index];
  item.words = int'(words);
  item.status_request = status_request;
  item.from_demand = int'(min2(words, demand[index]));
  item.from_deficit = from_deficit ? int'(words) : 0;
  demand[index] -= item.from_demand;
  items.push_back(item);
  return words;
endfunction

// BEST-EFFORT LIST
function void dsc_model::build_list(dsc_config config_used, longint capacity,
                                    ref list_item_t items[$]);
  int listed[];
  int last_onu;
  longint weight_sum[4];
  longint share;
  longint granted;
  int entries;
  int index;
  items.delete();
  listed   = new[allocs];
  last_onu = -1;
  foreach (weight_sum[c]) weight_sum[c] = 0;
  entries = allocs - fh_allocs;
  if (entries <= 0) return;

  // Assured
  for (int a = fh_allocs; a < allocs; a++) begin
    if (!config_used.best_effort(a) || demand[a] <= 0) continue;
    void'(list_grant(
        config_used,
        a,
        min2(
            demand[a], config_used.al_assured[a]
        ),
        1'b0,
        1'b0,
        capacity,
        listed,
        last_onu,
        items
    ));
    if (demand[a] > 0) weight_sum[config_used.al_class[a]] += config_used.al_weight[a];
  end

  // Polls
  if (config_used.poll_interval != 0)
    for (int a = fh_allocs; a < allocs; a++)
    if (config_used.best_effort(
            a
        ) && since_placed[a] >= config_used.poll_interval && listed[a] == 0)
      void'(list_grant(
          config_used, a, config_used.poll_words, 1'b1, 1'b0, capacity, listed, last_onu, items
      ));

  // Classes
  for (int c = 0; c < 4; c++) begin
    if (weight_sum[c] == 0 || capacity <= 0) continue;
    share = ceil_div(capacity, weight_sum[c]);
    for (int k = 0; k < entries; k++) begin
      index = fh_allocs + (start_index - fh_allocs + k) % entries;
      if (!config_used.best_effort(index) || config_used.al_class[index] != c || demand[index] <= 0)
        continue;
      deficit[index] = min2(deficit[index] + share * config_used.al_weight[index],
                            config_used.al_maximum[index]);
      granted = list_grant(
          config_used,
          index,
          min2(
              deficit[index], demand[index]
          ),
          1'b0,
          1'b1,
          capacity,
          listed,
          last_onu,
          items
      );
      deficit[index] -= granted;
    end
    for (int k = 0; k < entries; k++) begin
      index = fh_allocs + (start_index - fh_allocs + k) % entries;
      if (!config_used.best_effort(index) || config_used.al_class[index] != c || demand[index] <= 0)
        continue;
      void'(list_grant(
          config_used, index, demand[index], 1'b0, 1'b0, capacity, listed, last_onu, items
      ));
    end
  end

  start_index = fh_allocs + (start_index - fh_allocs + 1) % entries;
endfunction

// FILL
function void dsc_model::fill_gaps(dsc_config config_used, bit [31:0] frame, int pinned_records,
                                   ref gap_t gaps[$], ref list_item_t items[$],
                                   ref span_t fragments[$]);
  span_t fragment;
  dsc_history granted_history;
  int placed_words[];
  int fragment_count[];
  int gap_index;
  int position;
  int left_onu;
  int records;
  int remaining;
  int overhead;
  int words;
  int stop_word;
  int returned;
  bit joined;
  bit halted;
  fragments.delete();
  placed_words = new[allocs];
  fragment_count = new[allocs];
  records = pinned_records;
  halted = 1'b0;
  gap_index = 0;
  if (gaps.size() > 0) begin
    position = gaps[0].start;
    left_onu = gaps[0].left_onu;
  end

  foreach (items[k]) begin
    remaining = items[k].words;
    while (remaining > 0 && !halted) begin
      if (gap_index >= gaps.size()) begin
        halted = 1'b1;
        break;
      end
      stop_word = gaps[gap_index].stop;
      joined = (left_onu == items[k].onu);
      overhead = joined ? 0 : config_used.profile_overhead[items[k].profile];

      if (stop_word - position < overhead + config_used.min_grant) begin
        gap_index++;
        if (gap_index < gaps.size()) begin
          position = gaps[gap_index].start;
          left_onu = gaps[gap_index].left_onu;
        end
        continue;
      end

      if (records >= max_records) begin
        count(RECORD_CAP);
        halted = 1'b1;
        break;
      end

      words = (remaining < stop_word - position - overhead) ? remaining :
          stop_word - position - overhead;
      fragment = '{default: 0};
      fragment.index = items[k].index;
      fragment.slot = (fragment_count[items[k].index] > TAG_SLOT_MAX) ? TAG_SLOT_MAX :
          fragment_count[items[k].index];
      fragment.start = position + overhead;
      fragment.span_start = position;
      fragment.words = words;
      fragment.onu = items[k].onu;
      fragment.profile = items[k].profile;
      fragment.alloc_id = config_used.al_alloc_id[items[k].index];
      fragment.first = !joined;
      fragment.status_request = items[k].status_request;
      fragments.push_back(fragment);
      records++;
      fragment_count[items[k].index]++;
      placed_words[items[k].index] += words;
      remaining -= words;
      position = position + overhead + words;
      left_onu = items[k].onu;

      if (position == stop_word) begin
        gap_index++;
        if (gap_index < gaps.size()) begin
          position = gaps[gap_index].start;
          left_onu = gaps[gap_index].left_onu;
        end
      end
    end

    // Unplaced words go back where they were taken from
    returned = (remaining < items[k].from_demand) ? remaining : items[k].from_demand;
    demand[items[k].index] += returned;
    returned = (remaining < items[k].from_deficit) ? remaining : items[k].from_deficit;
    deficit[items[k].index] =
        min2(deficit[items[k].index] + returned, config_used.al_maximum[items[k].index]);
  end

  // Granted history
  granted_history = new;
  granted_history.frame = frame;
  granted_history.words = placed_words;
  history.push_back(granted_history);
  while (history.size() > outcome_frames + 1) void'(history.pop_front());
  for (int a = fh_allocs; a < allocs; a++)
  if (placed_words[a] > 0) since_placed[a] = 0;
  else if (since_placed[a] < 32'h7FFF_FFFF) since_placed[a]++;
endfunction
