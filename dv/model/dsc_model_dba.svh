// ONE LIST GRANT
// Limited by what the capacity of the entry's wavelength can pay for,
// overhead included when the ONU changes on that wavelength, and by the
// entry's maximum less what it already has in the list.
function longint dsc_model::list_grant(
    dsc_config config_used, int index, longint wanted, bit status_request, bit from_deficit,
    ref longint capacity[MAX_WAVELENGTHS], ref int listed[], ref int last_onu[MAX_WAVELENGTHS],
    ref list_item_t items[$]);
  list_item_t item;
  longint overhead;
  longint words;
  int w;
  if (wanted <= 0) return 0;
  w = config_used.wavelength(config_used.al_onu[index]);
  overhead = (last_onu[w] == config_used.al_onu[index]) ? 0 :
      config_used.profile_overhead[config_used.al_profile[index]];
  words = min2(wanted, capacity[w] - overhead);
  words = min2(words, longint'(config_used.al_maximum[index]) - listed[index]);
  if (words <= 0) return 0;

  capacity[w] -= words + overhead;
  listed[index] += int'(words);
  last_onu[w] = config_used.al_onu[index];
  item.index = index;
  item.onu = config_used.al_onu[index];
  item.profile = config_used.al_profile[index];
  item.wavelength = w;
  item.words = int'(words);
  item.status_request = status_request;
  item.from_demand = int'(min2(words, demand[index]));
  item.from_deficit = from_deficit ? int'(words) : 0;
  demand[index] -= item.from_demand;
  items.push_back(item);
  return words;
endfunction

// BEST-EFFORT LIST
// Entries of an ONU blacked out at this build take part in no walk.
function void dsc_model::build_list(dsc_config config_used, longint capacity[MAX_WAVELENGTHS],
                                    ref list_item_t items[$]);
  int listed[];
  int last_onu[MAX_WAVELENGTHS];
  longint weight_sum[4][MAX_WAVELENGTHS];
  longint share[MAX_WAVELENGTHS];
  longint granted;
  int entries;
  int index;
  int w;
  bit walks[];
  items.delete();
  listed = new[allocs];
  walks = new[allocs];
  foreach (last_onu[k]) last_onu[k] = -1;
  foreach (weight_sum[c, k]) weight_sum[c][k] = 0;
  entries = allocs - fh_allocs;
  if (entries <= 0) return;
  for (int a = fh_allocs; a < allocs; a++)
    walks[a] = config_used.best_effort(a) && !blacked_out[config_used.al_onu[a]];

  // Assured
  for (int a = fh_allocs; a < allocs; a++) begin
    if (!walks[a] || demand[a] <= 0) continue;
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
    w = config_used.wavelength(config_used.al_onu[a]);
    if (demand[a] > 0) weight_sum[config_used.al_class[a]][w] += config_used.al_weight[a];
  end

  // Polls
  if (config_used.poll_interval != 0)
    for (int a = fh_allocs; a < allocs; a++)
    if (walks[a] && since_placed[a] >= config_used.poll_interval && listed[a] == 0)
      void'(list_grant(
          config_used, a, config_used.poll_words, 1'b1, 1'b0, capacity, listed, last_onu, items
      ));

  // Classes, with r taken per wavelength at the start of each class
  for (int c = 0; c < 4; c++) begin
    for (w = 0; w < MAX_WAVELENGTHS; w++)
      share[w] = (weight_sum[c][w] == 0 || capacity[w] <= 0) ? 0 :
          ceil_div(capacity[w], weight_sum[c][w]);
    for (int k = 0; k < entries; k++) begin
      index = fh_allocs + (start_index - fh_allocs + k) % entries;
      if (!walks[index] || config_used.al_class[index] != c || demand[index] <= 0) continue;
      w = config_used.wavelength(config_used.al_onu[index]);
      if (share[w] == 0) continue;
      deficit[index] = min2(deficit[index] + share[w] * config_used.al_weight[index],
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
      if (!walks[index] || config_used.al_class[index] != c || demand[index] <= 0) continue;
      w = config_used.wavelength(config_used.al_onu[index]);
      if (share[w] == 0) continue;
      void'(list_grant(
          config_used, index, demand[index], 1'b0, 1'b0, capacity, listed, last_onu, items
      ));
    end
  end

  start_index = fh_allocs + (start_index - fh_allocs + 1) % entries;
endfunction

// FILL OF ONE WAVELENGTH
// The record count and the cap are shared by the groups, which are filled
// in list order.
function void dsc_model::fill_gaps(dsc_config config_used, int wavelength, ref int records,
                                   ref bit halted, ref gap_t gaps[$], ref list_item_t items[$],
                                   ref span_t fragments[$], ref int placed_words[],
                                   ref int fragment_count[]);
  span_t fragment;
  int gap_index;
  int position;
  int left_onu;
  int remaining;
  int overhead;
  int words;
  int stop_word;
  int returned;
  bit joined;
  fragments.delete();
  gap_index = 0;
  if (gaps.size() > 0) begin
    position = gaps[0].start;
    left_onu = gaps[0].left_onu;
  end

  foreach (items[k]) begin
    if (items[k].wavelength != wavelength) continue;
    remaining = items[k].words;
    while (remaining > 0 && !halted && gap_index < gaps.size()) begin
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
      fragment.wavelength = wavelength;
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
endfunction

// GRANTED HISTORY
function void dsc_model::keep_history(bit [31:0] frame, ref int placed_words[]);
  dsc_history granted_history;
  granted_history = new;
  granted_history.frame = frame;
  granted_history.words = placed_words;
  history.push_back(granted_history);
  while (history.size() > outcome_frames + 1) void'(history.pop_front());
  for (int a = fh_allocs; a < allocs; a++)
  if (placed_words[a] > 0) since_placed[a] = 0;
  else if (since_placed[a] < 32'h7FFF_FFFF) since_placed[a]++;
endfunction
