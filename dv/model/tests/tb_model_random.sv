module tb_model_random #(
    parameter int FRAMES = 200,
    parameter int REPORTS_PER_FRAME = 600,
    parameter int WAVELENGTHS = 1,
    parameter bit PROTECT = 0
);
  import dsc_model_pkg::*;

  localparam int ONUS = 128;
  localparam int ALLOCS = 512;
  localparam int FH_ALLOCS = 32;
  localparam int MAX_SPLITS = 16;
  localparam int LOOKAHEAD = 8;
  localparam int FL = 38880;
  localparam int NUM = 125;
  localparam int DEN = 96;

  dsc_model model;
  int errors;
  int lists;
  int records_seen;
  int pinned_seen;
  int fill_seen;
  int repeats_seen;
  record_t history[$][$];
  bit history_port[$];
  int phase[FH_ALLOCS];
  int spacing[FH_ALLOCS];
  int splits[FH_ALLOCS];
  int onu_of[FH_ALLOCS];
  int eqd[ONUS];
  int eqd1[ONUS];
  int overhead[4];
  int wavelength[ONUS];
  int moves;
  int lists_on_port[2];
  int wrong_port_sent;

  function automatic void write(bit [15:0] addr, bit [31:0] data);
    if (model.apb_write(addr, data, 4'hF)) begin
      errors++;
      $error("write %h refused", addr);
    end
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // CONFIGURATION
  function automatic void configure_fronthaul(int i);
    int profile;
    int fixed;
    profile = i % 4;
    splits[i] = pick(1, MAX_SPLITS);
    phase[i] = overhead[profile] + 40 * i + pick(0, 40);
    spacing[i] = (splits[i] > 1) ?
        pick(FL / (2 * splits[i]), (FL - 1 - phase[i]) / (splits[i] - 1)) : 0;
    fixed = pick(0, 3);
    write(16'h0400 + 16'(16 * i), 32'h8000_0000 | (onu_of[i] << 16) | (1000 + i));
    write(16'h0404 + 16'(16 * i), (spacing[i] << 16) | phase[i]);
    write(16'h0408 + 16'(16 * i), (fixed << 16) | (profile << 8) | splits[i]);
    write(16'h040C + 16'(16 * i), 32'd6000);
  endfunction

  function automatic void configure();
    write(16'h0040, FL);
    write(16'h0044, NUM);
    write(16'h0048, DEN);
    write(16'h004C, 32'h0000_1000);
    write(16'h0050, 32'h0);
    write(16'h0054, 32'd0);
    write(16'h0058, 32'd8);
    write(16'h005C, 32'h0004_0010);
    write(16'h0060, 32'd256);
    write(16'h0028, 32'd100);
    for (int p = 0; p < 4; p++) begin
      overhead[p] = 10 + 5 * p;
      write(16'h0A00 + 16'(4 * p), (32'(2 + p) << 16) | (32'(4 + 4 * p) << 8) | 32'd4);
    end
    for (int o = 0; o < ONUS; o++) begin
      eqd[o] = pick(0, FL / 8);
      eqd1[o] = pick(0, FL / 8);
      wavelength[o] = o % WAVELENGTHS;
      write_onu(o);
    end
    for (int i = 0; i < FH_ALLOCS; i++) begin
      onu_of[i] = (i * 3) % ONUS;
      configure_fronthaul(i);
    end
    write(16'h0A40, (32'd200 << 16) | 32'd20000);
    write(16'h0A44, 32'h8000_0000 | (32'(WAVELENGTHS - 1) << 16) | 32'd77);
    for (int a = FH_ALLOCS; a < ALLOCS; a++) begin
      write(16'h2000 + 16'(16 * a),
            32'h8000_0000 | (32'(a % 4) << 26) | (32'(a % 4) << 24) | (32'(a % ONUS) << 16) | a);
      write(16'h2004 + 16'(16 * a), (32'(pick(50, 2000)) << 16) | 32'(pick(0, 20)));
      write(16'h2008 + 16'(16 * a), 32'(pick(1, 8)));
    end
  endfunction

  // Both ports ranged when switching, except every eighth ONU, which is
  // ranged on port 0 only and drops out on port 1
  function automatic void write_onu(int o);
    bit [31:0] ranged;
    ranged = (PROTECT && o % 8 != 5) ? 32'h6000_0000 : 32'h2000_0000;
    write(16'h0800 + 16'(4 * o), 32'h8000_0000 | ranged | (wavelength[o] << 16) | eqd[o]);
    if (PROTECT) write(16'h1400 + 16'(4 * o), eqd1[o]);
  endfunction

  // TRAFFIC
  function automatic void send_reports(bit [31:0] frame);
    beat_t beats[$];
    longint frame_ticks;
    longint arrival;
    int i;
    frame_ticks = longint'(FL) * DEN / NUM;
    for (int r = 0; r < REPORTS_PER_FRAME; r++) begin
      i = pick(0, FH_ALLOCS - 1);
      arrival = 64'h1000 + longint'(frame) * FL * DEN / NUM +
          longint'(pick(1, LOOKAHEAD + 1)) * frame_ticks + pick(0, int'(frame_ticks));
      if (pick(0, 99) < 3) arrival = arrival - 3 * frame_ticks;
      beats.delete();
      beats.push_back(arrival);
      beats.push_back({4'd1, 4'd0, 8'(onu_of[i]), 2'b00, 14'(1000 + i), 16'd0, 16'(pick(1, 400))});
      if (pick(0, 199) == 0) beats[1][60] = 1'b0;
      model.adv_message(beats);
    end
  endfunction

  function automatic void send_feedback(record_t list[$], bit port);
    beat_t beats[$];
    bit [7:0] flags;
    int size;
    int used;
    bit received;
    foreach (list[k]) begin
      flags = list[k][63:56];
      size  = list[k][79:64];
      if (flags[FLAG_QUIET] || flags[FLAG_EMPTY] || size == 0) continue;
      received = (pick(0, 9) != 0);
      used = received ? pick(0, size) : 0;
      beats.delete();
      beats.push_back({4'd3, 11'd0, port, list[k][15:0], list[k][127:96]});
      beats.push_back({31'd0, received, 16'(size), 16'(used)});
      if (PROTECT && pick(0, 99) == 0) begin
        beats[0][48] = !port;
        wrong_port_sent++;
      end
      model.sts_message(beats);
      if (pick(0, 49) == 0) model.sts_message(beats);
      if (!flags[FLAG_PINNED]) begin
        beats.delete();
        beats.push_back({4'd2, 11'd0, port, list[k][15:0], list[k][127:96]});
        beats.push_back({40'd0, 24'(pick(0, 3000))});
        model.sts_message(beats);
      end
    end
  endfunction

  // CHECKS
  function automatic void check_frame(bit [31:0] frame);
    record_t list[$];
    string problem;
    model.get_list(list);
    lists++;
    lists_on_port[model.list_port()]++;
    records_seen += list.size();
    foreach (list[k]) begin
      if (list[k][56+FLAG_PINNED]) pinned_seen++;
      else if (!list[k][56+FLAG_QUIET] && !list[k][56+FLAG_EMPTY]) fill_seen++;
      if (list[k][56+FLAG_REPEAT]) repeats_seen++;
    end
    if (list.size() == 0) begin
      errors++;
      $error("frame %0d: no list", frame);
    end
    if (!model.check_list(list, problem)) begin
      errors++;
      $error("frame %0d: %s", frame, problem);
    end
    if (!model.check_ledger(problem)) begin
      errors++;
      $error("frame %0d: %s", frame, problem);
    end
    history.push_back(list);
    history_port.push_back(model.list_port());
    if (history.size() > 3) begin
      void'(history.pop_front());
      void'(history_port.pop_front());
    end
  endfunction

  initial begin
    bit [31:0] frame;
    build_timing_e timing;
    bit [1:0] fault;
    errors = 0;
    lists = 0;
    records_seen = 0;
    pinned_seen = 0;
    fill_seen = 0;
    repeats_seen = 0;

    moves = 0;
    lists_on_port = '{0, 0};
    wrong_port_sent = 0;
    fault = 2'b00;
    model = new(ONUS, ALLOCS, FH_ALLOCS, MAX_SPLITS, LOOKAHEAD, 1024, 1024, 4, WAVELENGTHS);
    configure();
    write(16'h0018, 32'd0);
    if (model.counter(COMMIT_REFUSED) != 0) begin
      errors++;
      $error("configuration refused");
    end
    write(16'h0010, 32'd1);
    if (PROTECT) write(16'h0070, 32'h0000_0201);

    frame = (pick(0, 1) == 0) ? 32'hFFFF_FF80 : 32'd100;
    for (int f = 0; f < FRAMES; f++) begin
      timing = (pick(0, 49) == 0) ? BUILD_MISSED : BUILD_ON_TIME;
      if (pick(0, 99) == 0) timing = BUILD_DROPPED;
      if (pick(0, 199) == 0) frame = frame + 32'(pick(2, 5));
      // Each fault level changes about every 30 frames
      if (PROTECT && pick(0, 29) == 0) fault[pick(0, 1)] ^= 1'b1;
      model.strobe(frame, 16'd0, 64'h1000 + longint'(frame) * FL * DEN / NUM, timing, fault);
      if (timing != BUILD_DROPPED) check_frame(frame);

      if (history.size() >= 3) send_feedback(history[0], history_port[0]);
      if (PROTECT && pick(0, 40) == 0) begin
        write(16'h0074, frame + 32'(pick(1, 4)));
        write(16'h0078, 32'(pick(0, 1)));
      end
      send_reports(frame);

      // Spacing, equalization and wavelength commits in flight. Delays stay
      // within FL / 8 and tuning times within FL / 2, so every move passes
      // the tuning check.
      if (f % 37 == 36) begin
        int onu;
        configure_fronthaul(pick(0, FH_ALLOCS - 1));
        onu = pick(0, ONUS - 1);
        eqd[onu] = pick(0, FL / 8);
        eqd1[onu] = pick(0, FL / 8);
        write_onu(onu);
        if (WAVELENGTHS > 1)
          for (int m = 0; m < 8; m++) begin
            onu = pick(0, ONUS - 1);
            wavelength[onu] = (wavelength[onu] + pick(1, WAVELENGTHS - 1)) % WAVELENGTHS;
            write_onu(onu);
            write(16'h1000 + 16'(4 * onu), pick(0, FL / 2));
            moves++;
          end
        write(16'h0018, frame + 32'(pick(2, 4)));
      end
      if (pick(0, 299) == 0) model.build_never_started();
      frame = frame + 32'd1;
    end

    $display("%0d lists, %0d records (%0d pinned, %0d fill, %0d repeated), %0d moves, %0d model moves, %0d blackout drops, %0d errors",
             lists, records_seen, pinned_seen, fill_seen, repeats_seen, moves, model.moves,
             model.blackout_drops, errors);
    $display("%0d and %0d lists on ports 0 and 1, %0d switches, %0d ONUs blacked out by a rise, %0d wrong ports sent, %0d dropped",
             lists_on_port[0], lists_on_port[1], model.switches, model.rise_blackouts,
             wrong_port_sent, model.wrong_port_drops);
    for (int k = 0; k < COUNTERS; k++) $write("%0d ", model.counter(k));
    $display("");
    if (PROTECT && (model.switches == 0 || lists_on_port[1] == 0 || model.wrong_port_drops == 0))
    begin
      errors++;
      $error("no switch, no list on port 1 or no wrong-port drop");
    end
    if (errors == 0 && pinned_seen > 0 && fill_seen > 0) $display("TEST PASSED");
    else $fatal(1, "model random self-test failed");
  end

endmodule
