// CONSTRUCTION AND RESET
function dsc_model::new(int onus, int allocs, int fh_allocs, int max_splits, int lookahead,
                        int max_records, int report_depth, int outcome_frames,
                        int wavelengths = 1);
  this.onus = onus;
  this.allocs = allocs;
  this.fh_allocs = fh_allocs;
  this.max_splits = max_splits;
  this.lookahead = lookahead;
  this.max_records = max_records;
  this.report_depth = report_depth;
  this.outcome_frames = outcome_frames;
  this.wavelengths = wavelengths;
  reset();
endfunction

function void dsc_model::reset();
  shadow = new(onus, allocs, fh_allocs, max_splits, wavelengths);
  active = new(onus, allocs, fh_allocs, max_splits, wavelengths);
  generation = new[fh_allocs];
  epoch = '0;
  commit_pending = 1'b0;
  commit_frame = '0;
  commit_result = '0;

  enable = 1'b0;
  running = 1'b0;
  current_frame = '0;
  tod_threshold = '0;
  tod_offset = '0;
  irq_status = '0;
  irq_enable = '0;
  foreach (counters[k]) counters[k] = '0;

  build_waiting = 1'b0;
  start_after_strobe = 1'b0;
  next_before_choice = 1'b0;
  build_skipped = 1'b0;
  build_held = 1'b0;
  waiting_frame = '0;
  tod_sample = '0;
  started_frame = '0;
  build_since_running = 1'b0;
  unsent = null;
  dropped_build = null;
  dropped_past_resync = 1'b0;
  list_after_build = 1'b0;
  schedule_copy = null;
  last_list.delete();
  last_list_config = active;
  last_list_port = 1'b0;

  banks.delete();
  bank_bytes = new[fh_allocs];
  carry = new[fh_allocs];
  backlog = new[fh_allocs];
  late_backlog = new[fh_allocs];
  late_generation = new[fh_allocs];
  settled_late = new[fh_allocs];
  exposures.delete();
  waiting_exposures.delete();
  last_exposure = null;
  reported = new[fh_allocs];
  delivered = new[fh_allocs];
  flushed = new[fh_allocs];
  stop_running_open = 1'b0;
  stop_ledger_open = 1'b0;
  stop_reports = 0;
  stop_flushed_before = new[fh_allocs];
  stop_outstanding_before = new[fh_allocs];
  stop_flushed_reports_before = '0;

  granted_words = new[allocs];
  used_words = new[allocs];
  unused_words = new[allocs];
  foreach (wait_histogram[b]) wait_histogram[b] = '0;
  latch_value = '0;
  latch_address = -1;

  demand = new[allocs];
  deficit = new[allocs];
  since_placed = new[allocs];
  history.delete();
  start_index = fh_allocs;

  end_distance = new[onus];
  latest_build = null;
  moving = new[onus];
  blacked_out = new[onus];
  protect_reset();
  foreach (load_pinned[w]) begin
    load_pinned[w] = '0;
    load_best_effort[w] = '0;
    load_idle[w] = '0;
    load_unserved[w] = '0;
  end
  load_frame = '0;
  load_built.delete();

  collision_cuts = 0;
  collision_drops = 0;
  frame_end_caps = 0;
  regrant_limits = 0;
  moves = 0;
  blackout_drops = 0;
  rise_blackouts = 0;
  switches = 0;
  wrong_port_drops = 0;
endfunction

// COUNTERS AND STATUS BITS
function void dsc_model::count(int k);
  if (counters[k] != 32'hFFFF_FFFF) counters[k]++;
  case (k)
    ADV_MALFORMED, ADV_UNKNOWN, ADV_ONU_MISMATCH, ADV_ONU_INACTIVE, ADV_OUT_OF_WINDOW,
    ADV_BANK_FULL:
    raise(IRQ_ADV_DROP);
    ADV_LATE: raise(IRQ_ADV_LATE);
    STS_MALFORMED, STS_UNKNOWN, STS_STALE, OUT_DUPLICATE, OUT_STALE, OUT_UNKNOWN, OUT_TIMEOUT,
    STS_WRONG_PORT:
    raise(IRQ_STS_DROP);
    COLLISION: raise(IRQ_COLLISION);
    DEADLINE_MISS: raise(IRQ_DEADLINE_MISS);
    RECORD_CAP: raise(IRQ_RECORD_CAP);
    COMMIT_REFUSED: raise(IRQ_COMMIT_REFUSED);
    RESYNC: raise(IRQ_RESYNC);
    TOD_ALARM: raise(IRQ_TOD_ALARM);
    IDLE_DROP: raise(IRQ_IDLE_DROP);
    STROBE_EARLY: raise(IRQ_STROBE_EARLY);
    BLACKOUT_DROP: raise(IRQ_BLACKOUT_DROP);
    SWITCH: raise(IRQ_SWITCH);
    default: ;
  endcase
endfunction

function void dsc_model::raise(int bit_index);
  irq_status[bit_index] = 1'b1;
endfunction

function bit [31:0] dsc_model::counter(int k);
  run_waiting_build();
  if (k < 0 || k >= COUNTERS) return '0;
  return counters[k];
endfunction

function bit dsc_model::irq();
  run_waiting_build();
  return |(irq_status & irq_enable);
endfunction

// COMMIT
function void dsc_model::start_commit();
  bit [31:0] reasons;
  shadow.decode();
  reasons = shadow.check(active, running);
  if (running) begin
    run_waiting_build();
    if (build_since_running && !frame_gt(commit_frame, started_frame))
      reasons[REASON_PASSED] = 1'b1;
  end

  if (reasons != 0) begin
    commit_result = reasons;
    commit_result[COMMIT_REFUSED_BIT] = 1'b1;
    count(COMMIT_REFUSED);
    return;
  end

  commit_result = '0;
  if (running) commit_pending = 1'b1;
  else switch_config();
endfunction

function void dsc_model::switch_config();
  switch_in(1'b1, active.port);
endfunction

// A commit switch, a port switch or both at once. Generations compare the
// served bits of the old copy on the old port with those of the new copy on
// the new port.
function void dsc_model::switch_in(bit commit, bit next_port);
  dsc_config next;
  bit changed;
  int onu;
  if (commit) begin
    shadow.decode();
    next = shadow.copy();
  end else begin
    next = active.copy();
  end
  next.port = next_port;
  for (int i = 0; i < fh_allocs; i++) begin
    onu = next.fh_onu[i];
    changed = (active.fh_enable[i] != next.fh_enable[i]) ||
              (active.fh_alloc_id[i] != next.fh_alloc_id[i]) ||
              (active.fh_onu[i] != next.fh_onu[i]) || (active.active(onu) != next.active(onu));
    if (changed) begin
      generation[i] = generation[i] + 4'd1;
      flush_bytes(i, carry[i]);
      carry[i] = 0;
      flush_bytes(i, backlog[i]);
      backlog[i] = 0;
    end
  end
  active = next;
  active_port = next_port;
  epoch = epoch + 16'd1;
  if (commit) begin
    commit_pending = 1'b0;
    raise(IRQ_COMMIT_DONE);
  end
endfunction

// APB
function bit dsc_model::apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
  run_waiting_build();
  return write_word({addr[15:2], 2'b00}, data, strb);
endfunction

// A write that the build after the latest strobe waited for, so the build
// runs after it, at the next call
function bit dsc_model::apb_write_before_build(bit [15:0] addr, bit [31:0] data,
                                               bit [3:0] strb);
  bit error;
  build_held = 1'b1;
  error = write_word({addr[15:2], 2'b00}, data, strb);
  build_held = 1'b0;
  return error;
endfunction

function bit dsc_model::apb_read(bit [15:0] addr, output bit [31:0] data,
                                 output bit [31:0] care_mask);
  bit error;
  data = read_word({addr[15:2], 2'b00}, care_mask, error);
  if (error) begin
    data = '0;
    care_mask = '0;
  end
  return error;
endfunction

function bit dsc_model::write_word(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
  bit [31:0] lanes;
  bit [31:0] field;
  int offset;
  int index;
  lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};

  // Control and status
  case (addr)
    16'h0010: begin
      if (strb[0] && data[1]) begin
        foreach (counters[k]) counters[k] = '0;
        foreach (wait_histogram[b]) wait_histogram[b] = '0;
      end
      if (strb[0] && data[0] && !enable) begin
        enable = 1'b1;
        schedule_copy = null;
      end else if (strb[0] && !data[0] && enable) begin
        enable = 1'b0;
        stop_running();
        if (commit_pending) switch_config();
      end
      return 1'b0;
    end
    16'h0018: begin
      if (commit_pending) return 1'b1;
      commit_frame = (commit_frame & ~lanes) | (data & lanes);
      start_commit();
      return 1'b0;
    end
    16'h0028: begin
      tod_threshold = (tod_threshold & ~lanes) | (data & lanes);
      return 1'b0;
    end
    16'h0030: begin
      irq_status = irq_status & ~(data & lanes & IRQ_MASK);
      return 1'b0;
    end
    16'h0034: begin
      field = lanes & IRQ_MASK;
      irq_enable = (irq_enable & ~field) | (data & field);
      return 1'b0;
    end
    16'h0070: begin
      field = lanes & 32'h0000_FF01;
      auto_enable = (data[0] & field[0]) | (auto_enable & ~field[0]);
      hold_off = (data[15:8] & field[15:8]) | (hold_off & ~field[15:8]);
      return 1'b0;
    end
    16'h0074: begin
      force_frame_reg = (force_frame_reg & ~lanes) | (data & lanes);
      return 1'b0;
    end
    16'h0078: begin
      if (strb[0]) force_port_reg = data[0];
      issue_force();
      return 1'b0;
    end
    16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0014, 16'h001C, 16'h0020, 16'h0024, 16'h002C,
        16'h0038, 16'h007C, 16'h0080:
    return 1'b1;
    default: ;
  endcase

  // Scalars
  if (addr >= 16'h0040 && addr <= 16'h0060) begin
    bit [31:0] scalar_mask[9] = '{
        32'h0000_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF
    };
    if (commit_pending) return 1'b1;
    index = (addr - 16'h0040) / 4;
    field = lanes & scalar_mask[index];
    shadow.scalar_word[index] = (shadow.scalar_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // Fronthaul table
  if (addr >= 16'h0400 && addr < 16'h0400 + 16 * fh_allocs) begin
    bit [31:0] fronthaul_mask[4] = '{32'h80FF_3FFF, 32'hFFFF_FFFF, 32'hFFFF_031F, 32'h00FF_FFFF};
    if (commit_pending) return 1'b1;
    index = (addr - 16'h0400) / 4;
    field = lanes & fronthaul_mask[index%4];
    shadow.fronthaul_word[index] = (shadow.fronthaul_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // ONU table
  if (addr >= 16'h0800 && addr < 16'h0800 + 4 * onus) begin
    if (commit_pending) return 1'b1;
    index = (addr - 16'h0800) / 4;
    field = lanes & 32'hE003_FFFF;
    shadow.onu_word[index] = (shadow.onu_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // ONU port 1 table
  if (addr >= 16'h1400 && addr < 16'h1400 + 4 * onus) begin
    if (commit_pending) return 1'b1;
    index = (addr - 16'h1400) / 4;
    field = lanes & 32'h0000_FFFF;
    shadow.port1_word[index] = (shadow.port1_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // ONU tuning table
  if (addr >= 16'h1000 && addr < 16'h1000 + 4 * onus) begin
    if (commit_pending) return 1'b1;
    index = (addr - 16'h1000) / 4;
    field = lanes & 32'h0000_FFFF;
    shadow.tuning_word[index] = (shadow.tuning_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // Burst profiles
  if (addr >= 16'h0A00 && addr < 16'h0A00 + 4 * PROFILES) begin
    if (commit_pending) return 1'b1;
    index = (addr - 16'h0A00) / 4;
    field = lanes & 32'h00FF_FFFF;
    shadow.profile_word[index] = (shadow.profile_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // Quiet windows
  if (addr >= 16'h0A40 && addr < 16'h0A40 + 8 * QUIET_WINDOWS) begin
    if (commit_pending) return 1'b1;
    index = (addr - 16'h0A40) / 4;
    field = lanes & ((index % 2 == 0) ? 32'hFFFF_FFFF : 32'h8003_3FFF);
    shadow.quiet_word[index] = (shadow.quiet_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // Alloc-ID table
  if (addr >= 16'h2000 && 32'(addr) < 32'h2000 + 16 * allocs) begin
    bit [31:0] alloc_mask[3] = '{32'h8FFF_3FFF, 32'hFFFF_FFFF, 32'h0000_00FF};
    offset = (addr - 16'h2000) % 16;
    if (offset == 12) return 1'b1;
    if (commit_pending) return 1'b1;
    index = 3 * ((addr - 16'h2000) / 16) + offset / 4;
    field = lanes & alloc_mask[offset/4];
    shadow.alloc_word[index] = (shadow.alloc_word[index] & ~field) | (data & field);
    return 1'b0;
  end

  // Read-only and unmapped space
  return 1'b1;
endfunction

function bit [31:0] dsc_model::read_word(bit [15:0] addr, output bit [31:0] care_mask,
                                         output bit error);
  int offset;
  int index;
  bit [47:0] value;
  bit [31:0] word;
  bit [31:0] unused_reported;
  bit [31:0] unused_delivered;
  bit [31:0] unused_flushed;
  bit [31:0] unused_outstanding;
  care_mask = '1;
  error = 1'b0;

  // Registers that follow the latest strobe see its build started
  run_waiting_build();

  case (addr)
    16'h0000: return ID_VALUE;
    16'h0004: return {16'(allocs), 16'(onus)};
    16'h0008: return {8'(outcome_frames), 8'(lookahead), 8'(max_splits), 8'(fh_allocs)};
    16'h000C: return {16'(report_depth), 16'(max_records)};
    16'h0010: return {31'b0, enable};
    16'h0014: begin
      care_mask = stop_running_open ? 32'h0000_0001 : 32'h0000_0003;
      return {30'b0, running, 1'b1};
    end
    16'h0018: return commit_frame;
    16'h001C: begin
      word = commit_result;
      word[31:16] = epoch;
      word[COMMIT_PENDING] = commit_pending;
      return word;
    end
    16'h0020: return current_frame;
    16'h0024: return tod_offset;
    16'h0028: return tod_threshold;
    16'h002C: begin
      care_mask = '0;
      return '0;
    end
    16'h0030: return irq_status;
    16'h0034: return irq_enable;
    16'h0038: return {24'b0, 8'(wavelengths)};
    16'h0070: return {16'b0, hold_off, 7'b0, auto_enable};
    16'h0074: return force_frame_reg;
    16'h0078: return {31'b0, force_port_reg};
    16'h007C: return protect_status(care_mask);
    16'h0080: return switch_frame;
    default:  ;
  endcase

  if (addr >= 16'h0040 && addr <= 16'h0060) return shadow.scalar_word[(addr-16'h0040)/4];

  if (addr >= 16'h0100 && addr < 16'h0100 + 4 * COUNTERS) begin
    if (stop_running_open && (addr - 16'h0100) / 4 == FLUSHED_REPORTS) care_mask = '0;
    return counters[(addr-16'h0100)/4];
  end

  if (addr >= 16'h0400 && addr < 16'h0400 + 16 * fh_allocs)
    return shadow.fronthaul_word[(addr-16'h0400)/4];

  if (addr >= 16'h0800 && addr < 16'h0800 + 4 * onus) return shadow.onu_word[(addr-16'h0800)/4];

  if (addr >= 16'h0A00 && addr < 16'h0A00 + 4 * PROFILES)
    return shadow.profile_word[(addr-16'h0A00)/4];

  if (addr >= 16'h0A40 && addr < 16'h0A40 + 8 * QUIET_WINDOWS)
    return shadow.quiet_word[(addr-16'h0A40)/4];

  if (addr >= 16'h0C00 && addr < 16'h0C00 + 16 * fh_allocs) begin
    index = (addr - 16'h0C00) / 16;
    ledger(index, unused_reported, unused_delivered, unused_flushed, unused_outstanding);
    if (stop_ledger_open && (addr - 16'h0C00) % 16 >= 8) care_mask = '0;
    case ((addr - 16'h0C00) % 16)
      0: return unused_reported;
      4: return unused_delivered;
      8: return unused_flushed;
      default: return unused_outstanding;
    endcase
  end

  if (addr >= 16'h0E00 && addr < 16'h0E00 + 4 * WAIT_BINS) return wait_histogram[(addr-16'h0E00)/4];

  if (addr >= 16'h1000 && addr < 16'h1000 + 4 * onus) return shadow.tuning_word[(addr-16'h1000)/4];

  if (addr >= 16'h1400 && addr < 16'h1400 + 4 * onus) return shadow.port1_word[(addr-16'h1400)/4];

  if (addr >= 16'h1200 && addr < 16'h1200 + 16 * wavelengths)
    return load_word((addr - 16'h1200) / 16, (addr - 16'h1200) % 16);

  if (addr == 16'h1240) return load_frame;

  if (addr >= 16'h2000 && 32'(addr) < 32'h2000 + 16 * allocs) begin
    offset = (addr - 16'h2000) % 16;
    if (offset == 12) begin
      error = 1'b1;
      return '0;
    end
    return shadow.alloc_word[3*((addr-16'h2000)/16)+offset/4];
  end

  if (addr >= 16'h8000 && 32'(addr) < 32'h8000 + 32 * allocs) begin
    index  = (addr - 16'h8000) / 32;
    offset = (addr - 16'h8000) % 32;
    case (offset / 8)
      0: value = granted_words[index];
      1: value = used_words[index];
      2: value = unused_words[index];
      default: begin
        error = 1'b1;
        return '0;
      end
    endcase
    if (offset % 8 == 0) begin
      latch_value   = value[47:32];
      latch_address = int'(addr) + 4;
      return value[31:0];
    end
    if (latch_address == int'(addr)) return {16'b0, latch_value};
    care_mask = '0;
    return {16'b0, value[47:32]};
  end

  error = 1'b1;
  return '0;
endfunction

// STOP WINDOWS
function void dsc_model::running_bound_passed();
  stop_running_open = 1'b0;
endfunction

function void dsc_model::ledger_bound_passed();
  stop_running_open = 1'b0;
  stop_ledger_open = 1'b0;
endfunction

function bit dsc_model::stop_range(bit [15:0] addr, output bit [31:0] low, output bit [31:0] high);
  int index;
  bit [31:0] unused_reported;
  bit [31:0] unused_delivered;
  bit [31:0] now_flushed;
  bit [31:0] now_outstanding;
  low = '0;
  high = '0;
  addr = {addr[15:2], 2'b00};
  if (stop_running_open && addr == 16'h0100 + 16'(4 * FLUSHED_REPORTS)) begin
    low = stop_flushed_reports_before;
    high = counters[FLUSHED_REPORTS];
    return 1'b1;
  end
  if (!stop_ledger_open || addr < 16'h0C00 || addr >= 16'h0C00 + 16 * fh_allocs ||
      (addr - 16'h0C00) % 16 < 8)
    return 1'b0;
  index = (addr - 16'h0C00) / 16;
  ledger(index, unused_reported, unused_delivered, now_flushed, now_outstanding);
  if ((addr - 16'h0C00) % 16 == 8) begin
    low = stop_flushed_before[index];
    high = now_flushed;
  end else begin
    low = now_outstanding;
    high = stop_outstanding_before[index];
  end
  return 1'b1;
endfunction

// LOAD REPORT
function automatic bit [31:0] load_report_word(load_report_t report, bit [15:0] addr,
                                               int wavelengths);
  int wavelength;
  if (addr == 16'h1240) return report.frame;
  wavelength = (addr - 16'h1200) / 16;
  if (wavelength >= wavelengths) return '0;
  case ((addr - 16'h1200) % 16)
    0: return report.pinned[wavelength];
    4: return report.best_effort[wavelength];
    8: return report.idle[wavelength];
    default: return report.unserved[wavelength];
  endcase
endfunction

function void dsc_model::load_builds_ended();
  run_waiting_build();
  foreach (load_built[k]) take_load(load_built[k]);
  load_built.delete();
endfunction

function bit dsc_model::load_read_open(bit [15:0] addr, bit [31:0] seen);
  bit [31:0] care_mask;
  bit error;
  int match;
  if (read_word({addr[15:2], 2'b00}, care_mask, error) == seen) return 1'b1;
  match = -1;
  foreach (load_built[k])
    if (load_report_word(load_built[k], {addr[15:2], 2'b00}, wavelengths) == seen) begin
      match = k;
      break;
    end
  if (match < 0) return 1'b0;
  for (int k = 0; k <= match; k++) take_load(load_built.pop_front());
  return 1'b1;
endfunction

function bit [31:0] dsc_model::load_word(int wavelength, int offset);
  run_waiting_build();
  if (wavelength < 0 || wavelength >= wavelengths) return '0;
  case (offset)
    0: return load_pinned[wavelength];
    4: return load_best_effort[wavelength];
    8: return load_idle[wavelength];
    default: return load_unserved[wavelength];
  endcase
endfunction
