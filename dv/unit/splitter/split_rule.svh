// SPLIT RULE
typedef struct {
  bit          end_beat;
  int unsigned index;
  int unsigned slot;
  bit          last_slot;
  int unsigned start;
  int unsigned words;
  int unsigned cap;
  longint      bytes;
  int unsigned onu;
  int unsigned profile;
} split_item_t;

// Words and bytes of a slot with the demand b, the fixed words f and the cap
function automatic void split_slot(input longint b, input longint f, input longint cap,
                                   output longint words, output longint bytes);
  if (f >= cap) begin
    words = cap;
    bytes = 0;
  end else begin
    bytes = (b < 4 * (cap - f)) ? b : 4 * (cap - f);
    words = (bytes + 3) / 4 + f;
  end
endfunction

// Appends the items of one entry and returns the excess of its last slot.
function automatic longint split_entry(input int unsigned index, input int unsigned phase,
                                       input int unsigned spacing, input int unsigned splits,
                                       input longint fixed, input longint overhead,
                                       input int unsigned onu, input int unsigned profile,
                                       input longint frame_length, input longint demand[$],
                                       ref split_item_t items[$]);
  longint excess = 0;
  for (int j = 0; j < splits; j++) begin
    split_item_t it;
    longint cap;
    longint words;
    longint bytes;
    longint b = demand[j] + excess;
    it.end_beat = 1'b0;
    it.index = index;
    it.slot = j;
    it.last_slot = (j == splits - 1);
    it.start = phase + j * spacing;
    cap = it.last_slot ? frame_length - it.start : longint'(spacing) - overhead;
    split_slot(b, fixed, cap, words, bytes);
    it.cap = cap;
    it.words = words;
    it.bytes = bytes;
    it.onu = onu;
    it.profile = profile;
    excess = b - bytes;
    items.push_back(it);
  end
  return excess;
endfunction

// An item goes behind every item with the same start, so a list built in
// index order keeps its ties in index order.
function automatic void insert_by_start(ref split_item_t list[$], input split_item_t item);
  int position = list.size();
  while (position > 0 && list[position-1].start > item.start) position--;
  list.insert(position, item);
endfunction
