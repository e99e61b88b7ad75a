`timescale 1ns / 1ps

module dsc_onu_model #(
    parameter int ONUS = 128,
    parameter int ALLOCS = 512,
    parameter int FH_ALLOCS = 32
);

  import dsc_tb_pkg::*;

  typedef struct {
    bit [31:0]   frame;     // frame and word at which the data is at the OLT
    int          word;
    int unsigned bytes;
    bit          timely;    // reported at least one lookahead ahead
    int          eqd;       // delay that put it at that word, -1 for the delay it is sent with
    bit          port;      // and its port
  } chunk_t;

  chunk_t      chunks[FH_ALLOCS][$];
  int unsigned backlog[ALLOCS];          // best-effort queue, words

  // Own accounting per fronthaul entry, bytes
  longint      reported[FH_ALLOCS];
  longint      sent[FH_ALLOCS];
  longint      lost[FH_ALLOCS];

  int unsigned dropout_percent;

  // Fronthaul wait measurement
  bit          measure_wait;
  int          wait_frame_length;
  int          wait_limit[FH_ALLOCS];
  longint      wait_bytes;
  longint      wait_late_bytes;
  longint      frame_wait_bytes[bit [31:0]];  // the same by the frame of the data
  longint      frame_late_bytes[bit [31:0]];
  int unsigned wait_misses_printed;

  // Wavelength of each ONU. Times are ONU times in words from the start of
  // the first frame of the run of consecutive lists.
  int          onu_wavelength[ONUS];
  longint      last_end[ONUS];      // end of the ONU's latest burst
  bit [31:0]   last_frame[ONUS];    // and its frame
  bit          known[ONUS];
  longint      frame_origin;
  bit [31:0]   origin_frame;
  bit          have_origin;
  int unsigned tuning_gaps;
  int unsigned errors;
  int          frame_eqd[ONUS];     // delays and tuning times of the current frame
  int          frame_tune[ONUS];
  int          frame_overhead[4];
  bit          frame_known;
  bit          frame_port;
  int          frame_length;

  // DOWNSTREAM SYNC
  // Every ONU hangs on the same splitter, so all follow one port. They lose
  // sync at a cut of that port's fiber, send nothing for resync_frames
  // strobes and then sync to the other port. Otherwise they follow the port
  // of the lists they receive while its fiber is up.
  bit          synced_port;
  int          resync_left;    // strobes until the ONUs sync again
  bit          resync_port;
  int unsigned resyncs;
  int unsigned unheard_lists;

  initial begin
    errors = 0;
    clear();
  end

  function automatic void clear();
    foreach (chunks[i]) chunks[i].delete();
    foreach (backlog[a]) backlog[a] = 0;
    foreach (reported[i]) begin
      reported[i] = 0;
      sent[i] = 0;
      lost[i] = 0;
      wait_limit[i] = 0;
    end
    dropout_percent = 0;
    measure_wait = 0;
    wait_frame_length = 0;
    wait_bytes = 0;
    wait_late_bytes = 0;
    frame_wait_bytes.delete();
    frame_late_bytes.delete();
    wait_misses_printed = 0;
    have_origin = 0;
    foreach (known[o]) known[o] = 0;
    tuning_gaps = 0;
    synced_port = 0;
    resync_left = 0;
    resync_port = 0;
    resyncs = 0;
    unheard_lists = 0;
  endfunction

  function automatic void lose_sync(bit port, int frames);
    if (synced_port != port || resync_left > 0) return;
    resync_left = frames + 1;
    resync_port = !port;
    resyncs++;
  endfunction

  function automatic void strobe_seen();
    if (resync_left == 0) return;
    resync_left--;
    if (resync_left == 0) synced_port = resync_port;
  endfunction

  // Whether the ONUs receive a map sent on `port`, whose fiber is up
  function automatic bit hears(bit port);
    if (resync_left > 0) begin
      unheard_lists++;
      return 0;
    end
    synced_port = port;
    return 1;
  endfunction

  // TRANSMISSION
  // Lists come in frame order. A frame up to eight after the last one moves
  // the origin on by the frame lengths in between, anything else starts over.
  function automatic void start_frame(bit [31:0] frame, bit port = 0);
    int distance, length;
    distance = have_origin ? frame_diff(frame, origin_frame) : 0;
    frame_port = port;
    if (have_origin && distance > 0 && distance <= 8) begin
      for (int k = 0; k < distance; k++) begin
        if (!tb_dsc_top.scoreboard.frame_length(origin_frame + 32'(k), length)) begin
          foreach (known[o]) known[o] = 0;
          length = 0;
        end
        frame_origin += length;
      end
    end else if (!have_origin || distance != 0) begin
      foreach (known[o]) known[o] = 0;
      frame_origin = 0;
    end
    origin_frame = frame;
    have_origin = 1;
    frame_known = tb_dsc_top.scoreboard.frame_facts(frame, port, frame_eqd, frame_tune,
                                                     frame_overhead);
    if (!tb_dsc_top.scoreboard.frame_length(frame, frame_length)) frame_length = 0;
  endfunction

  // The ONU sends one burst on the record's wavelength. It needs its
  // TUNE_WORDS after its last burst on another wavelength, overhead included,
  // and a burst at OLT word s leaves it at s - EQD. Only a last burst in the
  // frame before is counted, as a delay change can move older ones closer.
  function automatic void transmit(tb_record_t record);
    int onu, eqd, tune, overhead, wavelength;
    longint first_word, end_word;
    onu = rec_onu(record);
    if (onu >= ONUS || !have_origin || !frame_known) return;
    eqd = frame_eqd[onu];
    tune = frame_tune[onu];
    overhead = frame_overhead[rec_profile(record)];
    wavelength = rec_wavelength(record);
    first_word = frame_origin + rec_start(record) - (rec_flags(record)[FLAG_FIRST] ? overhead : 0) -
        eqd;
    end_word = frame_origin + rec_start(record) + rec_size(record) - eqd;
    if (known[onu] && onu_wavelength[onu] != wavelength &&
        frame_diff(rec_frame(record), last_frame[onu]) == 1) begin
      tuning_gaps++;
      if (first_word - last_end[onu] < tune) begin
        errors++;
        $error("ONU %0d: %0d words from its last burst on wavelength %0d to a burst on %0d, TUNE_WORDS %0d: %s",
               onu, first_word - last_end[onu], onu_wavelength[onu], wavelength, tune,
               record_text(record));
      end
    end
    if (known[onu] && onu_wavelength[onu] != wavelength && rec_frame(record) == last_frame[onu])
    begin
      errors++;
      $error("ONU %0d sends on wavelengths %0d and %0d in one frame: %s", onu, onu_wavelength[onu],
             wavelength, record_text(record));
    end
    if (!known[onu] || end_word > last_end[onu]) last_end[onu] = end_word;
    onu_wavelength[onu] = wavelength;
    last_frame[onu] = rec_frame(record);
    known[onu] = 1;
  endfunction

  // Data that an advance report announced, kept in arrival order
  function automatic void add_chunk(int entry, bit [31:0] frame, int word, int unsigned bytes,
                                    bit timely, int eqd = -1, bit port = 0);
    chunk_t chunk;
    int position;
    chunk.frame = frame;
    chunk.word = word;
    chunk.bytes = bytes;
    chunk.timely = timely;
    chunk.eqd = eqd;
    chunk.port = port;
    position = chunks[entry].size();
    while (position > 0 && later(chunks[entry][position-1], frame, word)) position--;
    chunks[entry].insert(position, chunk);
    reported[entry] += bytes;
  endfunction

  // Data that will never be granted, because its reports were flushed
  function automatic longint forget(int entry, bit [31:0] first_frame);
    chunk_t kept[$];
    longint dropped;
    dropped = 0;
    for (int c = 0; c < chunks[entry].size(); c++) begin
      if (frame_diff(chunks[entry][c].frame, first_frame) >= 0) dropped += chunks[entry][c].bytes;
      else kept.push_back(chunks[entry][c]);
    end
    chunks[entry] = kept;
    return dropped;
  endfunction

  function automatic bit later(chunk_t chunk, bit [31:0] frame, int word);
    int d;
    d = frame_diff(chunk.frame, frame);
    return d > 0 || (d == 0 && chunk.word > word);
  endfunction

  function automatic longint queued(int entry);
    longint total;
    total = 0;
    for (int c = 0; c < chunks[entry].size(); c++) total += chunks[entry][c].bytes;
    return total;
  endfunction

  // Where a chunk reaches the OLT when its ONU sends with delay eqd on
  // `port`. A chunk reported under the other port's delay moves by the
  // difference. A delay changed by a commit moves nothing, as in a block
  // without ports.
  function automatic chunk_t at_olt(chunk_t chunk, int eqd, bit port);
    chunk_t moved;
    moved = chunk;
    if (chunk.eqd < 0 || eqd < 0 || chunk.port == port || frame_length <= 0) return moved;
    moved.word = chunk.word + eqd - chunk.eqd;
    while (moved.word >= frame_length) begin
      moved.word -= frame_length;
      moved.frame++;
    end
    while (moved.word < 0) begin
      moved.word += frame_length;
      moved.frame--;
    end
    return moved;
  endfunction

  // PINNED GRANT
  // The ONU sends every byte that has reached it by the grant's start, up to
  // the grant's size. A dropped burst sends nothing and keeps its data.
  function automatic void serve_pinned(int entry, bit [31:0] frame, int start, int size,
                                       output bit received, output int used_words,
                                       input int onu = -1);
    longint capacity, burst;
    int eqd;
    bit port;
    received = ($urandom_range(99) >= dropout_percent);
    used_words = 0;
    if (!received) return;
    eqd = (onu >= 0 && onu < ONUS && frame_known) ? frame_eqd[onu] : -1;
    port = frame_port;
    capacity = 4 * longint'(size);
    burst = 0;
    // Chunks queue in the order of their reported words. Across a port switch
    // an older chunk can reach the OLT after a newer one, so every chunk that
    // has arrived is sent, in queue order, past any that has not.
    for (int c = 0; c < chunks[entry].size() && capacity > 0; c++) begin
      longint take;
      chunk_t arrived;
      arrived = at_olt(chunks[entry][c], eqd, port);
      if (later(arrived, frame, start)) continue;
      take = chunks[entry][c].bytes;
      if (take > capacity) take = capacity;
      if (measure_wait && chunks[entry][c].timely) record_wait(entry, arrived, frame, start, take);
      chunks[entry][c].bytes -= int'(take);
      if (chunks[entry][c].bytes == 0) begin
        chunks[entry].delete(c);
        c--;
      end
      capacity -= take;
      burst += take;
    end
    sent[entry] += burst;
    used_words = int'((burst + 3) / 4);
  endfunction

  function automatic void record_wait(int entry, chunk_t chunk, bit [31:0] frame, int start,
                                      longint bytes);
    longint wait_words;
    wait_words = longint'(frame_diff(frame, chunk.frame)) * wait_frame_length + start - chunk.word;
    wait_bytes += bytes;
    if (!frame_wait_bytes.exists(chunk.frame)) begin
      frame_wait_bytes[chunk.frame] = 0;
      frame_late_bytes[chunk.frame] = 0;
    end
    frame_wait_bytes[chunk.frame] += bytes;
    if (wait_words > wait_limit[entry]) begin
      wait_late_bytes += bytes;
      frame_late_bytes[chunk.frame] += bytes;
      if (wait_misses_printed < 20) begin
        $display("fronthaul wait miss: entry %0d, %0d bytes at frame %0d word %0d granted at frame %0d word %0d, wait %0d words, limit %0d",
                 entry, bytes, chunk.frame, chunk.word, frame, start, wait_words,
                 wait_limit[entry]);
        wait_misses_printed++;
      end
    end
  endfunction

  // BEST-EFFORT GRANT
  function automatic int serve_best_effort(int entry, int size);
    int used;
    used = (backlog[entry] < size) ? backlog[entry] : size;
    backlog[entry] -= used;
    return used;
  endfunction

  function automatic void arrive_best_effort(int entry, int unsigned words);
    backlog[entry] += words;
  endfunction

endmodule
