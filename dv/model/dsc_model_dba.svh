// ONE LIST GRANT
// The first grant of an entry appends its item and pays the overhead when its
// ONU differs from the last item appended on the wavelength. A later grant
// adds a part to that item at no overhead and leaves the last ONU alone.
function longint dsc_model::list_grant(
    dsc_config config_used, int index, longint wanted, bit status_request, int part,
    ref longint capacity[MAX_WAVELENGTHS], ref int listed[], ref int last_onu[MAX_WAVELENGTHS],
    ref int item_of[], ref list_item_t items[$]);
  list_item_t item;
  longint overhead;
  longint words;
  int taken;
  int w;
  bit appends;
  if (wanted <= 0) return 0;
  w = config_used.wavelength(config_used.al_onu[index]);
  appends = (item_of[index] < 0);
  overhead = (!appends || last_onu[w] == config_used.al_onu[index]) ? 0 :
      config_used.profile_overhead[config_used.al_profile[index]];
  words = min2(wanted, capacity[w] - overhead);
  words = min2(words, longint'(config_used.al_maximum[index]) - listed[index]);
  if (words <= 0) return 0;

  capacity[w] -= words + overhead;
  listed[index] += int'(words);
  taken = int'(min2(words, demand[index]));
  demand[index] -= taken;

  if (appends) begin
    item = '{default: 0};
    item.index = index;
    item.onu = config_used.al_onu[index];
    item.profile = config_used.al_profile[index];
    item.wavelength = w;
    item.status_request = status_request;
    item_of[index] = items.size();
    items.push_back(item);
    last_onu[w] = config_used.al_onu[index];
  end
  items[item_of[index]].words += int'(words);
  items[item_of[index]].part_words[part] += int'(words);
  items[item_of[index]].part_from_demand[part] += taken;
  return words;
endfunction

// BEST-EFFORT LIST
// Entries of an ONU blacked out at this build take part in no walk.
function void dsc_model::build_list(dsc_config config_used, longint capacity[MAX_WAVELENGTHS],
                                    ref list_item_t items[$]);
  int listed[];
  int item_of[];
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
  item_of = new[allocs];
  walks = new[allocs];
  foreach (item_of[a]) item_of[a] = -1;
  foreach (last_onu[k]) last_onu[k] = -1;
  foreach (weight_sum[c, k]) weight_sum[c][k] = 0;
  entries = allocs - fh_allocs;
  if (entries <= 0) return;
  for (int a = fh_allocs; a < allocs; a++)
    walks[a] = config_used.best_effort(a) && !blacked_out[config_used.al_onu[a]];

  // Assured
  for (int a = fh_allocs; a < allocs; a++) begin
    if (!walks[a] || demand[a] <= 0) continue;
    void'(list_grant(config_used, a, min2(demand[a], config_used.al_assured[a]), 1'b0,
                     PART_FIRST, capacity, listed, last_onu, item_of, items));
    w = config_used.wavelength(config_used.al_onu[a]);
    if (demand[a] > 0) weight_sum[config_used.al_class[a]][w] += config_used.al_weight[a];
  end

  // Polls
  if (config_used.poll_interval != 0)
    for (int a = fh_allocs; a < allocs; a++)
    if (walks[a] && since_placed[a] >= config_used.poll_interval && listed[a] == 0)
      void'(list_grant(config_used, a, config_used.poll_words, 1'b1, PART_FIRST, capacity, listed,
                       last_onu, item_of, items));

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
      granted = list_grant(config_used, index, min2(deficit[index], demand[index]), 1'b0,
                           PART_SHARE, capacity, listed, last_onu, item_of, items);
      deficit[index] -= granted;
    end
    for (int k = 0; k < entries; k++) begin
      index = fh_allocs + (start_index - fh_allocs + k) % entries;
      if (!walks[index] || config_used.al_class[index] != c || demand[index] <= 0) continue;
      w = config_used.wavelength(config_used.al_onu[index]);
      if (share[w] == 0) continue;
      void'(list_grant(config_used, index, demand[index], 1'b0, PART_REST, capacity, listed,
                       last_onu, item_of, items));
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

    return_unplaced(config_used, items[k], remaining);
  end
endfunction

// RETURN OF UNPLACED WORDS
// The unplaced words are the last words of the item, so they come back from
// the latest part first.
function void dsc_model::return_unplaced(dsc_config config_used, list_item_t item,
                                         int remaining);
  int back;
  for (int part = PARTS - 1; part >= 0; part--) begin
    back = (remaining < item.part_words[part]) ? remaining : item.part_words[part];
    remaining -= back;
    demand[item.index] += (back < item.part_from_demand[part]) ? back :
        item.part_from_demand[part];
    if (part == PART_SHARE) deficit[item.index] += back;
  end
  deficit[item.index] = min2(deficit[item.index], config_used.al_maximum[item.index]);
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
