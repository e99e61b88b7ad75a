// LEDGER MODEL
// Byte places of every fronthaul entry as the specification's Ledger section
// states them, updated per event in the order the testbench drives them.

localparam int MODEL_BUILDS = 16;
localparam int MODEL_FRAMES = 16;

// Loop bounds are variables, so that no simulator unrolls the model's loops.
int entry_count = FH_ALLOCS;
int split_count = MAX_SPLITS;
int build_count = MODEL_BUILDS;
int frame_count = MODEL_FRAMES;

localparam int B_FREE = 0;
localparam int B_BUILDING = 1;
localparam int B_ENDED = 2;
localparam int B_DEFERRED = 3;

// accounts
longint m_reported[FH_ALLOCS];
longint m_delivered[FH_ALLOCS];
longint m_flushed[FH_ALLOCS];
longint m_backlog[FH_ALLOCS];
longint m_pool[FH_ALLOCS];  // banks, carries and spills
int m_generation[FH_ALLOCS];
longint m_bound[FH_ALLOCS];
longint m_regrant[FH_ALLOCS];

// builds
int b_state[MODEL_BUILDS];
logic [31:0] b_frame[MODEL_BUILDS];
longint b_scheduled[MODEL_BUILDS][FH_ALLOCS];
longint b_tag_bytes[MODEL_BUILDS][FH_ALLOCS][MAX_SPLITS];
int b_generation[MODEL_BUILDS][FH_ALLOCS];
bit b_linked[MODEL_BUILDS][FH_ALLOCS];
bit b_timed_out[MODEL_BUILDS][FH_ALLOCS];
logic [31:0] b_link_frame[MODEL_BUILDS];
longint b_sequence[MODEL_BUILDS];  // order of the build starts
longint b_owner[MODEL_BUILDS];  // strobe whose list a deferred build waits for
longint m_sequence;
int m_building;

// exposures per sent frame
bit x_valid[MODEL_FRAMES];
logic [31:0] x_frame[MODEL_FRAMES];
bit x_has[MODEL_FRAMES][FH_ALLOCS];
bit x_open[MODEL_FRAMES][FH_ALLOCS];
longint x_remaining[MODEL_FRAMES][FH_ALLOCS];
int x_generation[MODEL_FRAMES][FH_ALLOCS];
bit x_sent[MODEL_FRAMES][FH_ALLOCS][MAX_SPLITS];
bit x_received[MODEL_FRAMES][FH_ALLOCS][MAX_SPLITS];
longint x_bytes[MODEL_FRAMES][FH_ALLOCS][MAX_SPLITS];

// copy of the last list sent from a build
bit last_valid;
bit last_tag[FH_ALLOCS][MAX_SPLITS];
longint last_bytes[FH_ALLOCS][MAX_SPLITS];

// list being sent
bit l_active;
logic [31:0] l_frame;
bit l_repeat;
bit l_pinned;
bit l_closing;
int l_build;  // build the list takes, bound at its first pinned record
int l_k;  // its exposure frame
longint l_strobe;  // strobe that the last list with a pinned record answers
bit l_seen[FH_ALLOCS];
bit l_tag[FH_ALLOCS][MAX_SPLITS];

// Strobes are numbered since the reset. Each gets one choice, in strobe
// order, and the choice of a strobe that gets no list is SRC_NONE.
logic [31:0] m_current;
longint m_strobes;
bit m_pending;  // the list chosen for the latest strobe has not ended
logic [31:0] m_previous;  // frame of the strobe before the latest
bit m_pending_previous;  // and its chosen list has not ended
bit m_running;

typedef struct {
  longint      number;
  logic [31:0] frame;
} strobe_t;
strobe_t m_unchosen[$];

// build of the frame of each of the last two strobes, taken by repeated lists
int bind_build[2];
longint bind_strobe[2];

// every list from its choice to its end, oldest first, with its strobe, the
// build it takes and whether a strobe since the choice closed its frame
typedef struct {
  logic [31:0] frame;
  int          source;
  longint      strobe;
  bit          repeated;
  int          build;
  bit          aged;
} chosen_t;
chosen_t m_chosen[$];

int m_duplicate;
int m_stale;
int m_unknown;
int m_timeout;

// scenario counts for the run summary
int n_repeat_links;
int n_deferred;
int n_late_bytes;
int n_closures;

function automatic longint min2(longint a, longint b);
  return (a < b) ? a : b;
endfunction

function automatic void model_reset();
  for (int i = 0; i < entry_count; i++) begin
    m_reported[i] = 0;
    m_delivered[i] = 0;
    m_flushed[i] = 0;
    m_backlog[i] = 0;
    m_pool[i] = 0;
    m_generation[i] = 0;
    m_regrant[i] = 0;
  end
  for (int b = 0; b < build_count; b++) b_state[b] = B_FREE;
  for (int k = 0; k < frame_count; k++) x_valid[k] = 1'b0;
  m_building = -1;
  m_sequence = 0;
  last_valid = 1'b0;
  l_active = 1'b0;
  l_strobe = -1;
  m_current = '0;
  m_strobes = 0;
  m_pending = 1'b0;
  m_previous = '0;
  m_pending_previous = 1'b0;
  m_running = 1'b0;
  m_unchosen.delete();
  bind_build[0] = -1;
  bind_build[1] = -1;
  bind_strobe[0] = -1;
  bind_strobe[1] = -1;
  m_chosen.delete();
  m_duplicate = 0;
  m_stale = 0;
  m_unknown = 0;
  m_timeout = 0;
endfunction

function automatic void model_clear_counts();
  n_repeat_links = 0;
  n_deferred = 0;
  n_late_bytes = 0;
  n_closures = 0;
endfunction

// Bytes of an older generation are flushed instead of reaching the backlog.
// While the block is stopped nothing reaches the backlog either.
function automatic void to_backlog(int i, longint bytes, int generation);
  if (i == trace_entry && bytes != 0)
    $display(
        "%0d model: entry %0d %0d bytes to %s",
        cycle_count,
        i,
        bytes,
        (generation != m_generation[i] || !m_running) ? "flushed" : "backlog"
    );
  if (generation != m_generation[i] || !m_running) m_flushed[i] += bytes;
  else m_backlog[i] += bytes;
endfunction

function automatic int find_frame(logic [31:0] frame);
  for (int k = 0; k < frame_count; k++) if (x_valid[k] && x_frame[k] == frame) return k;
  return -1;
endfunction

// Exposures of one frame given up without a timeout: bytes scheduled later
// for builds linked to them are flushed too.
function automatic void give_up(int k);
  for (int i = 0; i < entry_count; i++) begin
    if (x_open[k][i]) begin
      for (int b = 0; b < build_count; b++)
      if (b_state[b] != B_FREE && b_linked[b][i] && b_link_frame[b] == x_frame[k])
        b_timed_out[b][i] = 1'b1;
      m_flushed[i] += x_remaining[k][i];
      x_remaining[k][i] = 0;
      x_open[k][i] = 1'b0;
    end
  end
  x_valid[k] = 1'b0;
endfunction

// At most OUTCOME_FRAMES + 1 frames hold exposures. A new frame that finds no
// room gives up every frame after the current one; with still no room its
// list is taken as sent without tags.
function automatic int new_frame(logic [31:0] frame);
  int k;
  int held;
  k = find_frame(frame);
  if (k >= 0) return k;
  held = 0;
  for (k = 0; k < frame_count; k++) held += x_valid[k];
  if (held >= OUTCOME_FRAMES + 1) begin
    for (k = 0; k < frame_count; k++)
    if (x_valid[k] && int'(x_frame[k] - m_current) > 0) give_up(k);
    held = 0;
    for (k = 0; k < frame_count; k++) held += x_valid[k];
    if (held >= OUTCOME_FRAMES + 1) return -1;
  end
  for (k = 0; k < frame_count; k++) begin
    if (!x_valid[k]) begin
      x_valid[k] = 1'b1;
      x_frame[k] = frame;
      for (int i = 0; i < entry_count; i++) begin
        x_has[k][i] = 1'b0;
        x_open[k][i] = 1'b0;
        x_remaining[k][i] = 0;
        for (int j = 0; j < split_count; j++) begin
          x_sent[k][i][j] = 1'b0;
          x_received[k][i][j] = 1'b0;
          x_bytes[k][i][j] = 0;
        end
      end
      return k;
    end
  end
  $fatal(1, "model: no room for another exposed frame");
  return -1;
endfunction

// One entry's exposure of a frame, replacing an older one of the same frame.
function automatic void expose(int k, int i, longint bytes, int generation);
  if (x_open[k][i]) m_flushed[i] += x_remaining[k][i];
  if (i == trace_entry)
    $display(
        "%0d model: entry %0d exposed %0d bytes in frame %0d", cycle_count, i, bytes, x_frame[k]
    );
  x_has[k][i] = 1'b1;
  x_open[k][i] = 1'b1;
  x_remaining[k][i] = bytes;
  x_generation[k][i] = generation;
  for (int j = 0; j < split_count; j++) begin
    x_sent[k][i][j] = 1'b0;
    x_received[k][i][j] = 1'b0;
  end
endfunction

// An exposure closed by a timeout makes later bytes of the builds linked to
// it flushed as well.
function automatic void time_out(int k, int i);
  if (i == trace_entry)
    $display(
        "%0d model: entry %0d timed out in frame %0d with %0d bytes",
        cycle_count,
        i,
        x_frame[k],
        x_remaining[k][i]
    );
  for (int b = 0; b < build_count; b++)
  if (b_state[b] != B_FREE && b_linked[b][i] && b_link_frame[b] == x_frame[k])
    b_timed_out[b][i] = 1'b1;
  m_flushed[i] += x_remaining[k][i];
  x_remaining[k][i] = 0;
  x_open[k][i] = 1'b0;
  m_timeout++;
endfunction

// A build that a chosen list from a build takes, or that a chosen repeated
// list takes
function automatic bit held_by(int b, bit repeated);
  foreach (m_chosen[n]) if (m_chosen[n].build == b && m_chosen[n].repeated == repeated) return 1'b1;
  return 1'b0;
endfunction

// Two live builds share a frame only after a resync to an earlier number.
// A list chosen from a build takes the newest ended one then, and a discard
// the oldest ended one that no chosen list takes. A strobe takes the newest
// one in progress or ended, since a deferred build was discarded before it.
function automatic int find_build(logic [31:0] frame, bit any_live, bit newer = 1'b1,
                                  bit unheld = 1'b0);
  int found;
  found = -1;
  for (int b = 0; b < build_count; b++) begin
    if (unheld && held_by(b, 1'b0)) continue;
    if (b_frame[b] == frame && (b_state[b] == B_ENDED || (any_live && b_state[b] == B_BUILDING)))
        begin
      if (found < 0 || (newer ? b_sequence[b] > b_sequence[found] :
                                b_sequence[b] < b_sequence[found]))
        found = b;
    end
  end
  return found;
endfunction

// A build that leaves the model leaves every choice, binding and list that
// took it.
function automatic void forget_build(int b);
  foreach (m_chosen[n]) if (m_chosen[n].build == b) m_chosen[n].build = -1;
  for (int n = 0; n < 2; n++) if (bind_build[n] == b) bind_build[n] = -1;
  if (l_build == b) l_build = -1;
endfunction

// A build's bytes leave it: those of entries that a repeated list linked join
// that exposure while it is open and follow its closure once it has closed,
// the rest go to the backlog.
function automatic void release_build(int b);
  int k;
  k = find_frame(b_link_frame[b]);
  for (int i = 0; i < entry_count; i++) begin
    if (b_linked[b][i] && b_scheduled[b][i] != 0) n_late_bytes++;
    if (b_linked[b][i] && k >= 0 && x_open[k][i]) x_remaining[k][i] += b_scheduled[b][i];
    else if (b_linked[b][i] && b_timed_out[b][i]) m_flushed[i] += b_scheduled[b][i];
    else to_backlog(i, b_scheduled[b][i], b_generation[b][i]);
    b_scheduled[b][i] = 0;
  end
  b_state[b] = B_FREE;
  forget_build(b);
endfunction

// The deferred builds that wait for the list of one strobe
function automatic void release_owned(longint strobe);
  for (int b = 0; b < build_count; b++) begin
    if (b_state[b] == B_DEFERRED && b_owner[b] == strobe) release_build(b);
  end
endfunction

// EVENTS
function automatic void model_report(int i, longint bytes);
  m_reported[i] += bytes;
  m_pool[i] += bytes;
endfunction

function automatic void model_bank_flush(int i, longint bytes);
  m_flushed[i] += bytes;
  m_pool[i] -= bytes;
endfunction

function automatic void model_generation_flush(bit [FH_ALLOCS-1:0] mask);
  for (int i = 0; i < entry_count; i++) begin
    if (mask[i]) begin
      m_generation[i]++;
      m_flushed[i] += m_backlog[i];
      m_backlog[i] = 0;
    end
  end
endfunction

function automatic void model_build_start(logic [31:0] frame);
  int b;
  for (int i = 0; i < entry_count; i++) begin
    m_regrant[i] = min2(m_backlog[i], m_bound[i]);
    m_backlog[i] -= m_regrant[i];
    m_pool[i] += m_regrant[i];
  end
  if (m_building >= 0) b_state[m_building] = B_ENDED;
  m_building = -1;
  for (b = 0; b < build_count; b++) if (b_state[b] == B_FREE) break;
  if (b == MODEL_BUILDS) $fatal(1, "model: no room for another build");
  b_state[b] = B_BUILDING;
  b_frame[b] = frame;
  b_sequence[b] = m_sequence++;
  b_link_frame[b] = '0;
  for (int i = 0; i < entry_count; i++) begin
    b_scheduled[b][i] = 0;
    b_generation[b][i] = m_generation[i];
    b_linked[b][i] = 1'b0;
    b_timed_out[b][i] = 1'b0;
    for (int j = 0; j < split_count; j++) b_tag_bytes[b][i][j] = 0;
  end
  m_building = b;

  // A build of the latest strobe's frame that starts after that strobe came
  // during its commit switch, so it existed at the strobe. It is that
  // strobe's build, and a repeated list of the strobe takes it, also for the
  // entries that the list has tagged already.
  if (m_running && frame == m_current) begin
    bind_build[0] = b;
    foreach (m_chosen[n]) begin
      if (m_chosen[n].strobe == m_strobes && m_chosen[n].repeated) m_chosen[n].build = b;
    end
    if (l_strobe == m_strobes && l_repeat && l_k >= 0) begin
      if (l_active) l_build = b;
      for (int i = 0; i < entry_count; i++) begin
        if (l_seen[i]) begin
          b_linked[b][i] = 1'b1;
          b_link_frame[b] = l_frame;
        end
      end
    end
  end
endfunction

function automatic void model_scheduled(int i, int j, longint bytes);
  if (m_building < 0) $fatal(1, "model: scheduled bytes outside a build");
  b_scheduled[m_building][i] += bytes;
  b_tag_bytes[m_building][i][j] = bytes;
  m_pool[i] -= bytes;
endfunction

function automatic void model_build_done();
  if (m_building >= 0) b_state[m_building] = B_ENDED;
  m_building = -1;
endfunction

// The emitter's choice for the oldest strobe without one: a list from a
// build takes the newest ended build of its frame, a repeated list the build
// bound to its strobe, and the empty record none. A strobe that gets no list
// lets the builds deferred for it go.
function automatic void model_choice(logic [31:0] frame, int source);
  chosen_t chosen;
  strobe_t strobe;
  if (m_unchosen.size() == 0) $fatal(1, "model: choice for frame %0d without a strobe", frame);
  strobe = m_unchosen.pop_front();
  if (strobe.frame != frame)
    $fatal(1, "model: choice for frame %0d, oldest strobe without one is %0d", frame, strobe.frame);
  if (source == SRC_NONE) begin
    release_owned(strobe.number);
    if (strobe.number == m_strobes - 1) m_pending_previous = 1'b0;
    return;
  end
  chosen.frame = frame;
  chosen.source = source;
  chosen.strobe = strobe.number;
  chosen.repeated = (source == SRC_REPEAT);
  chosen.aged = 1'b0;
  chosen.build = -1;
  if (chosen.repeated) begin
    for (int n = 0; n < 2; n++) if (bind_strobe[n] == strobe.number) chosen.build = bind_build[n];
  end else if (source == SRC_BUILD) begin
    chosen.build = find_build(frame, 1'b0);
  end
  m_chosen.push_back(chosen);
endfunction

// A list's first pinned record takes the build of its choice and the
// exposure frame, and each entry's first tag moves that entry's scheduled
// bytes into its exposure, replacing an older exposure of the frame.
function automatic void model_record(logic [31:0] frame, logic [15:0] tag, logic [7:0] flags);
  int i;
  int j;
  if (!l_active) begin
    l_active = 1'b1;
    l_frame = frame;
    l_repeat = flags[F_REPEAT];
    l_pinned = 1'b0;
    l_closing = 1'b0;
    l_k = -1;
    for (int a = 0; a < entry_count; a++) begin
      l_seen[a] = 1'b0;
      for (int c = 0; c < split_count; c++) l_tag[a][c] = 1'b0;
    end
  end
  i = tag[15:7];
  j = tag[6:0];
  if (!(flags[F_PINNED] && i < FH_ALLOCS && j < MAX_SPLITS)) return;

  if (!l_pinned) begin
    l_build  = -1;
    l_strobe = -1;
    if (m_chosen.size() > 0) begin
      l_build  = m_chosen[0].build;
      l_closing = m_chosen[0].aged;
      l_strobe = m_chosen[0].strobe;
    end
    l_k = new_frame(frame);
    l_pinned = 1'b1;
  end
  l_tag[i][j] = 1'b1;
  if (l_k < 0) return;

  if (!l_seen[i]) begin
    l_seen[i] = 1'b1;
    expose(l_k, i, (l_build >= 0) ? b_scheduled[l_build][i] : 0,
           (l_build >= 0) ? b_generation[l_build][i] : m_generation[i]);
    if (l_build >= 0) begin
      b_scheduled[l_build][i] = 0;
      if (l_repeat) begin
        n_repeat_links++;
        b_linked[l_build][i]  = 1'b1;
        b_link_frame[l_build] = frame;
      end
    end
  end
  x_sent[l_k][i][j] = 1'b1;
  if (l_repeat) x_bytes[l_k][i][j] = (last_valid && last_tag[i][j]) ? last_bytes[i][j] : 0;
  else x_bytes[l_k][i][j] = (l_build >= 0) ? b_tag_bytes[l_build][i][j] : 0;
endfunction

function automatic void model_list_done(logic [31:0] frame, int source);
  int b;
  longint strobe;
  if (m_chosen.size() > 0 && (m_chosen[0].source != source || m_chosen[0].frame != frame))
    $fatal(1, "model: list end of frame %0d source %0d, chosen list is of %0d source %0d", frame,
           source, m_chosen[0].frame, m_chosen[0].source);
  strobe = (m_chosen.size() > 0) ? m_chosen[0].strobe : -1;
  if (source == SRC_BUILD) begin
    b = (m_chosen.size() > 0) ? m_chosen[0].build : -1;
    if (b >= 0 && b_state[b] != B_ENDED) b = -1;
    // entries with scheduled bytes but no tag in the list
    if (b >= 0) begin
      for (int i = 0; i < entry_count; i++) begin
        to_backlog(i, b_scheduled[b][i], b_generation[b][i]);
        b_scheduled[b][i] = 0;
      end
    end
    last_valid = 1'b1;
    for (int i = 0; i < entry_count; i++) begin
      for (int j = 0; j < split_count; j++) begin
        last_tag[i][j]   = l_active && l_tag[i][j];
        last_bytes[i][j] = (b >= 0) ? b_tag_bytes[b][i][j] : 0;
      end
    end
    if (b >= 0) begin
      b_state[b] = B_FREE;
      forget_build(b);
    end
  end else if (source == SRC_REPEAT && m_chosen.size() > 0) begin
    // the deferred build that the repeated list took
    b = m_chosen[0].build;
    if (b >= 0 && b_state[b] == B_DEFERRED) release_build(b);
  end
  // the builds deferred for the list's own strobe
  if (strobe >= 0) release_owned(strobe);
  if (m_chosen.size() > 0) void'(m_chosen.pop_front());

  // a strobe during the list closed its frame, which closes once the list ends
  if (l_active && l_pinned && l_k >= 0 && l_closing) begin
    for (int i = 0; i < entry_count; i++) begin
      if (x_open[l_k][i]) begin
        time_out(l_k, i);
      end
    end
    x_valid[l_k] = 1'b0;
  end

  if (strobe == m_strobes) m_pending = 1'b0;
  if (strobe == m_strobes - 1) m_pending_previous = 1'b0;
  l_active = 1'b0;
endfunction

// A discard of a build of the current frame waits for the list chosen for
// the latest strobe, or for the chosen repeated list that takes it.
function automatic void model_discard(logic [31:0] frame);
  int b;
  b = find_build(frame, 1'b0, 1'b0, 1'b1);
  if (b < 0) return;
  if (frame == m_current && m_pending) begin
    b_state[b] = B_DEFERRED;
    b_owner[b] = m_strobes;
    foreach (m_chosen[n]) begin
      if (m_chosen[n].repeated && m_chosen[n].build == b) begin
        b_owner[b] = m_chosen[n].strobe;
        break;
      end
    end
    n_deferred++;
  end else release_build(b);
endfunction

// A discard decided before the latest strobe and taken after it is judged
// as it would have been before that strobe, by the frame and the list of the
// strobe before. Either way the latest strobe never took the build, so its
// binding and a repeated list chosen for it let the build go.
function automatic void model_discard_passed(logic [31:0] frame);
  int b;
  b = find_build(frame, 1'b0, 1'b0, 1'b1);
  if (b < 0) return;
  if (frame == m_previous && m_pending_previous) begin
    b_state[b] = B_DEFERRED;
    b_owner[b] = m_strobes - 1;
    foreach (m_chosen[n]) begin
      if (m_chosen[n].repeated && m_chosen[n].build == b && m_chosen[n].strobe != m_strobes) begin
        b_owner[b] = m_chosen[n].strobe;
        break;
      end
    end
    if (bind_strobe[0] == m_strobes && bind_build[0] == b) bind_build[0] = -1;
    foreach (m_chosen[n]) if (m_chosen[n].strobe == m_strobes && m_chosen[n].build == b) m_chosen[n].build = -1;
    if (l_strobe == m_strobes && l_build == b) l_build = -1;
    n_deferred++;
  end else release_build(b);
endfunction

function automatic void model_stop();
  for (int k = 0; k < frame_count; k++) if (x_valid[k]) give_up(k);
  for (int b = 0; b < build_count; b++) begin
    if (b_state[b] != B_FREE && b_state[b] != B_BUILDING) begin
      for (int i = 0; i < entry_count; i++) begin
        m_flushed[i] += b_scheduled[b][i];
        b_scheduled[b][i] = 0;
      end
      b_state[b] = B_FREE;
    end
  end
  for (int i = 0; i < entry_count; i++) begin
    m_flushed[i] += m_backlog[i];
    m_backlog[i] = 0;
  end
  last_valid = 1'b0;
  bind_build[0] = -1;
  bind_build[1] = -1;
  bind_strobe[0] = -1;
  bind_strobe[1] = -1;
  m_chosen.delete();
  m_unchosen.delete();
  l_build = -1;
  l_strobe = -1;
  m_pending = 1'b0;
  m_pending_previous = 1'b0;
  m_running = 1'b0;
endfunction

function automatic void model_strobe(logic [31:0] frame);
  strobe_t strobe;
  m_running = 1'b1;
  m_strobes++;
  strobe.number = m_strobes;
  strobe.frame = frame;
  m_unchosen.push_back(strobe);
  bind_build[1] = bind_build[0];
  bind_strobe[1] = bind_strobe[0];
  bind_build[0] = find_build(frame, 1'b1);
  bind_strobe[0] = m_strobes;
  m_previous = m_current;
  m_pending_previous = m_pending;
  m_current = frame;
  m_pending = 1'b1;
  // a chosen list not yet under way closes at its end
  foreach (m_chosen[n]) begin
    if (n == 0 && l_active && l_pinned) continue;
    if (int'(frame - m_chosen[n].frame) > OUTCOME_FRAMES) m_chosen[n].aged = 1'b1;
  end
  for (int k = 0; k < frame_count; k++) begin
    if (l_active && l_pinned && k == l_k) continue;
    if (x_valid[k] && int'(frame - x_frame[k]) > OUTCOME_FRAMES) begin
      for (int i = 0; i < entry_count; i++) begin
        if (x_open[k][i]) begin
          time_out(k, i);
        end
      end
      x_valid[k] = 1'b0;
    end
  end
  if (l_active && l_pinned && int'(frame - l_frame) > OUTCOME_FRAMES) l_closing = 1'b1;
endfunction

function automatic void model_outcome(logic [31:0] frame, logic [15:0] tag, bit received, int used);
  int i;
  int j;
  int k;
  longint credit;
  bit settled;
  i = tag[15:7];
  j = tag[6:0];
  if (i >= FH_ALLOCS) return;
  k = find_frame(frame);
  if (k < 0) begin
    if (int'(m_current - frame) > OUTCOME_FRAMES) m_stale++;
    else m_unknown++;
    return;
  end
  if (j >= MAX_SPLITS || !x_has[k][i] || !x_sent[k][i][j]) begin
    m_unknown++;
    return;
  end
  if (x_received[k][i][j]) begin
    m_duplicate++;
    return;
  end
  credit = received ? min2(min2(4 * longint'(used), x_bytes[k][i][j]), x_remaining[k][i]) : 0;
  m_delivered[i] += credit;
  x_remaining[k][i] -= credit;
  x_received[k][i][j] = 1'b1;
  settled = 1'b1;
  for (int t = 0; t < split_count; t++) if (x_sent[k][i][t] && !x_received[k][i][t]) settled = 1'b0;
  if (settled) begin
    n_closures++;
    to_backlog(i, x_remaining[k][i], x_generation[k][i]);
    x_remaining[k][i] = 0;
    x_open[k][i] = 1'b0;
  end
endfunction

// Every byte reported is delivered, flushed or in exactly one place.
function automatic bit model_conserves(int i);
  longint places;
  places = m_backlog[i] + m_pool[i];
  for (int b = 0; b < build_count; b++) if (b_state[b] != B_FREE) places += b_scheduled[b][i];
  for (int k = 0; k < frame_count; k++) if (x_valid[k] && x_open[k][i]) places += x_remaining[k][i];
  return m_reported[i] == m_delivered[i] + m_flushed[i] + places;
endfunction
