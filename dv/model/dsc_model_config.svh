// One copy of the configuration, shadow or active. The words are held as
// written over APB, and the decoded fields are refreshed by decode().
class dsc_config;

  int onus;
  int allocs;
  int fh_allocs;
  int max_splits;
  int wavelengths;
  bit port;  // the port whose served bits and delays this copy gives

  // APB WORDS
  bit [31:0] scalar_word[9];
  bit [31:0] fronthaul_word[];
  bit [31:0] onu_word[];
  bit [31:0] tuning_word[];
  bit [31:0] port1_word[];
  bit [31:0] profile_word[PROFILES];
  bit [31:0] quiet_word[2*QUIET_WINDOWS];
  bit [31:0] alloc_word[];

  // SCALARS
  int fl;
  bit [23:0] num;
  bit [23:0] den;
  bit [63:0] anchor_tick;
  bit [31:0] anchor_frame;
  int min_grant;
  int poll_words;
  int poll_interval;
  int wait_bin;

  // FRONTHAUL TABLE
  int fh_alloc_id[];
  int fh_onu[];
  bit fh_enable[];
  int fh_phase[];
  int fh_spacing[];
  int fh_splits[];
  int fh_profile[];
  int fh_fixed[];
  longint fh_regrant_bound[];

  // ONU, PROFILE AND QUIET TABLES
  int onu_eqd0[];
  int onu_eqd1[];
  bit onu_active[];
  bit onu_ranged0[];
  bit onu_ranged1[];
  int onu_wavelength[];
  int onu_tune[];
  int profile_overhead[PROFILES];
  int quiet_start[QUIET_WINDOWS];
  int quiet_length[QUIET_WINDOWS];
  int quiet_alloc_id[QUIET_WINDOWS];
  int quiet_wavelength[QUIET_WINDOWS];
  bit quiet_enable[QUIET_WINDOWS];

  // ALLOC-ID TABLE
  int al_alloc_id[];
  int al_onu[];
  int al_class[];
  int al_profile[];
  bit al_enable[];
  int al_assured[];
  int al_maximum[];
  int al_weight[];

  function new(int onus, int allocs, int fh_allocs, int max_splits, int wavelengths);
    this.onus = onus;
    this.allocs = allocs;
    this.fh_allocs = fh_allocs;
    this.max_splits = max_splits;
    this.wavelengths = wavelengths;
    fronthaul_word = new[4 * fh_allocs];
    onu_word = new[onus];
    tuning_word = new[onus];
    port1_word = new[onus];
    alloc_word = new[3 * allocs];
    fh_alloc_id = new[fh_allocs];
    fh_onu = new[fh_allocs];
    fh_enable = new[fh_allocs];
    fh_phase = new[fh_allocs];
    fh_spacing = new[fh_allocs];
    fh_splits = new[fh_allocs];
    fh_profile = new[fh_allocs];
    fh_fixed = new[fh_allocs];
    fh_regrant_bound = new[fh_allocs];
    onu_eqd0 = new[onus];
    onu_eqd1 = new[onus];
    onu_active = new[onus];
    onu_ranged0 = new[onus];
    onu_ranged1 = new[onus];
    onu_wavelength = new[onus];
    onu_tune = new[onus];
    al_alloc_id = new[allocs];
    al_onu = new[allocs];
    al_class = new[allocs];
    al_profile = new[allocs];
    al_enable = new[allocs];
    al_assured = new[allocs];
    al_maximum = new[allocs];
    al_weight = new[allocs];
    clear();
  endfunction

  function void clear();
    foreach (scalar_word[k]) scalar_word[k] = '0;
    foreach (fronthaul_word[k]) fronthaul_word[k] = '0;
    foreach (onu_word[k]) onu_word[k] = '0;
    foreach (tuning_word[k]) tuning_word[k] = '0;
    foreach (port1_word[k]) port1_word[k] = '0;
    foreach (profile_word[k]) profile_word[k] = '0;
    foreach (quiet_word[k]) quiet_word[k] = '0;
    foreach (alloc_word[k]) alloc_word[k] = '0;
    decode();
  endfunction

  function dsc_config copy();
    dsc_config other;
    other = new(onus, allocs, fh_allocs, max_splits, wavelengths);
    other.port = port;
    other.scalar_word = scalar_word;
    other.fronthaul_word = fronthaul_word;
    other.onu_word = onu_word;
    other.tuning_word = tuning_word;
    other.port1_word = port1_word;
    other.profile_word = profile_word;
    other.quiet_word = quiet_word;
    other.alloc_word = alloc_word;
    other.decode();
    return other;
  endfunction

  function void decode();
    bit [31:0] word;
    fl = scalar_word[0][15:0];
    num = scalar_word[1][23:0];
    den = scalar_word[2][23:0];
    anchor_tick = {scalar_word[4], scalar_word[3]};
    anchor_frame = scalar_word[5];
    min_grant = scalar_word[6][15:0];
    poll_words = scalar_word[7][15:0];
    poll_interval = scalar_word[7][31:16];
    wait_bin = scalar_word[8][15:0];

    for (int i = 0; i < fh_allocs; i++) begin
      word = fronthaul_word[4*i];
      fh_alloc_id[i] = word[13:0];
      fh_onu[i] = word[23:16];
      fh_enable[i] = word[31];
      word = fronthaul_word[4*i+1];
      fh_phase[i] = word[15:0];
      fh_spacing[i] = word[31:16];
      word = fronthaul_word[4*i+2];
      fh_splits[i] = word[4:0];
      fh_profile[i] = word[9:8];
      fh_fixed[i] = word[31:16];
      fh_regrant_bound[i] = fronthaul_word[4*i+3][23:0];
    end

    for (int o = 0; o < onus; o++) begin
      onu_eqd0[o] = onu_word[o][15:0];
      onu_eqd1[o] = port1_word[o][15:0];
      onu_ranged0[o] = onu_word[o][29];
      onu_ranged1[o] = onu_word[o][30];
      onu_active[o] = onu_word[o][31];
      onu_wavelength[o] = onu_word[o][17:16];
      onu_tune[o] = tuning_word[o][15:0];
    end

    for (int p = 0; p < PROFILES; p++) begin
      word = profile_word[p];
      profile_overhead[p] = int'(word[7:0]) + int'(word[15:8]) + int'(word[23:16]);
    end

    for (int q = 0; q < QUIET_WINDOWS; q++) begin
      quiet_start[q] = quiet_word[2*q][15:0];
      quiet_length[q] = quiet_word[2*q][31:16];
      quiet_alloc_id[q] = quiet_word[2*q+1][13:0];
      quiet_wavelength[q] = quiet_word[2*q+1][17:16];
      quiet_enable[q] = quiet_word[2*q+1][31];
    end

    for (int a = 0; a < allocs; a++) begin
      word = alloc_word[3*a];
      al_alloc_id[a] = word[13:0];
      al_onu[a] = word[23:16];
      al_class[a] = word[25:24];
      al_profile[a] = word[27:26];
      al_enable[a] = word[31];
      al_assured[a] = alloc_word[3*a+1][15:0];
      al_maximum[a] = alloc_word[3*a+1][31:16];
      al_weight[a] = alloc_word[3*a+2][7:0];
    end
  endfunction

  // FIELD HELPERS
  // An active ONU is one served on the copy's port: ACTIVE and that port's
  // RANGED bit both set. Its delay is that port's EQD.
  function bit ranged(int onu, bit on_port);
    if (onu < 0 || onu >= onus) return 1'b0;
    return on_port ? onu_ranged1[onu] : onu_ranged0[onu];
  endfunction

  function int delay(int onu, bit on_port);
    if (onu < 0 || onu >= onus) return 0;
    return on_port ? onu_eqd1[onu] : onu_eqd0[onu];
  endfunction

  function bit active(int onu);
    return (onu >= 0) && (onu < onus) && onu_active[onu] && ranged(onu, port);
  endfunction

  function int eqd(int onu);
    return delay(onu, port);
  endfunction

  function int wavelength(int onu);
    return (onu >= 0 && onu < onus) ? onu_wavelength[onu] : 0;
  endfunction

  function bit fh_live(int i);
    return fh_enable[i] && active(fh_onu[i]);
  endfunction

  function int fh_overhead(int i);
    return profile_overhead[fh_profile[i]];
  endfunction

  function int slot_start(int i, int j);
    return fh_phase[i] + j * fh_spacing[i];
  endfunction

  function bit best_effort(int a);
    return (a >= fh_allocs) && (a < allocs) && al_enable[a] && active(al_onu[a]);
  endfunction

  // COMMIT CHECKS
  // Returns the reason bits of COMMIT_STATUS, all but PASSED. The copy is
  // checked as the shadow against the active copy `current`.
  function bit [31:0] check(dsc_config current, bit running);
    bit [31:0] reasons;
    int last_start[MAX_WAVELENGTHS];
    int last_end[MAX_WAVELENGTHS];
    bit any_window[MAX_WAVELENGTHS];
    int rise;
    int shorter;
    int largest;
    int smallest;
    int w;
    reasons = '0;

    if (num == 0 || den == 0) reasons[REASON_RATIO] = 1'b1;
    if (fl == 0) reasons[REASON_FRAME] = 1'b1;

    for (int i = 0; i < fh_allocs; i++) begin
      if (!fh_enable[i]) continue;
      if (fh_splits[i] == 0 || fh_splits[i] > max_splits) reasons[REASON_FRONTHAUL] = 1'b1;
      if (fh_onu[i] >= onus) reasons[REASON_FRONTHAUL] = 1'b1;
      if (fh_phase[i] < fh_overhead(i)) reasons[REASON_FRONTHAUL] = 1'b1;
      if (fh_splits[i] > 0 && longint'(fh_phase[i]) + longint'(fh_splits[i] - 1) * fh_spacing[i] >= fl)
        reasons[REASON_FRONTHAUL] = 1'b1;
      if (fh_splits[i] > 1 && fh_spacing[i] <= fh_overhead(i)) reasons[REASON_FRONTHAUL] = 1'b1;
      for (int lower = 0; lower < i; lower++)
      if (fh_enable[lower] && fh_alloc_id[lower] == fh_alloc_id[i])
        reasons[REASON_FRONTHAUL] = 1'b1;
    end

    for (int o = 0; o < onus; o++) begin
      if (onu_active[o] && (onu_eqd0[o] > fl || onu_eqd1[o] > fl)) reasons[REASON_ONU] = 1'b1;
      if (onu_wavelength[o] >= wavelengths) reasons[REASON_ONU] = 1'b1;
    end

    foreach (any_window[k]) any_window[k] = 1'b0;
    for (int q = 0; q < QUIET_WINDOWS; q++) begin
      if (!quiet_enable[q]) continue;
      if (quiet_length[q] == 0) reasons[REASON_QUIET] = 1'b1;
      if (quiet_start[q] + quiet_length[q] > fl) reasons[REASON_QUIET] = 1'b1;
      if (quiet_wavelength[q] >= wavelengths) begin
        reasons[REASON_QUIET] = 1'b1;
        continue;
      end
      w = quiet_wavelength[q];
      if (any_window[w] && quiet_start[q] <= last_start[w]) reasons[REASON_QUIET] = 1'b1;
      if (any_window[w] && quiet_start[q] < last_end[w]) reasons[REASON_QUIET] = 1'b1;
      any_window[w] = 1'b1;
      last_start[w] = quiet_start[q];
      last_end[w] = quiet_start[q] + quiet_length[q];
    end

    // Tuning of every ONU whose wavelength changes, while running only. The
    // rise runs from the smallest active delay to the largest new one, over
    // the ports on which the ONU is ranged in each copy.
    shorter = (current.fl < fl) ? current.fl : fl;
    for (int o = 0; o < onus && running; o++) begin
      if (onu_wavelength[o] == current.onu_wavelength[o]) continue;
      largest  = -1;
      smallest = -1;
      for (int p = 0; p < 2; p++) begin
        if (ranged(o, p[0]) && delay(o, p[0]) > largest) largest = delay(o, p[0]);
        if (current.ranged(o, p[0]) && (smallest < 0 || current.delay(o, p[0]) < smallest))
          smallest = current.delay(o, p[0]);
      end
      rise = (largest < 0 || smallest < 0 || largest < smallest) ? 0 : largest - smallest;
      if (onu_tune[o] + rise > shorter) reasons[REASON_TUNING] = 1'b1;
    end

    if (min_grant == 0 || wait_bin == 0) reasons[REASON_SCALAR] = 1'b1;
    return reasons;
  endfunction

endclass
