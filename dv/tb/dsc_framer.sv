`timescale 1ns / 1ps

module dsc_framer #(
    parameter bit PORT = 0,  // the port whose lists this framer takes
    parameter bit SINK = 1   // drives the strobe and TREADY; one framer per frame sync does
) (
    input  int          wavelengths,  // a port, so that Verilator lets tests name ready_mode values
    input  logic        clk,
    input  logic        rst_n,
    output logic        frame_start,
    output logic [31:0] frame_number,
    output logic [15:0] record_deadline,
    input  logic        rec_tvalid,
    output logic        rec_tready,
    input  logic [63:0] rec_tdata,
    input  logic        rec_tlast,
    input  logic        rec_tdest
);

  import dsc_tb_pkg::*;

  ready_mode_e ready_mode = READY_RANDOM;
  int unsigned ready_percent = 50;
  int unsigned ready_beats = 0;  // READY_COUNT: beats still to take
  longint      ready_from = 0;   // READY_COUNT: first cycle that may take one
  longint      cycle;
  longint      last_strobe_cycle;
  longint      last_list_end_cycle;
  bit          list_open;  // a list has begun and not yet ended
  bit          strobe_pending;
  bit [31:0]   pending_number;
  bit [15:0]   pending_deadline;
  int unsigned strobes;
  bit          toggle;

  // Bandwidth maps of the latest list, one per wavelength
  tb_record_t  maps[4][$];
  bit [31:0]   map_frame;
  tb_record_t  list[$];
  bit [63:0]   beat0;
  bit          have_beat0;
  int unsigned maps_built;
  int unsigned errors;
  bit [31:0]   map_frames[$];  // frames of the lists taken, latest last

  initial begin
    cycle = 0;
    last_strobe_cycle = -1;
    last_list_end_cycle = -1;
    list_open = 0;
    strobe_pending = 0;
    pending_number = 0;
    pending_deadline = 0;
    strobes = 0;
    toggle = 0;
    have_beat0 = 0;
    maps_built = 0;
    errors = 0;
    frame_start <= 1'b0;
    frame_number <= '0;
    record_deadline <= '0;
    rec_tready <= 1'b0;
  end

  // STROBE
  // The strobe is driven for exactly one cycle, and frame_number and
  // record_deadline are scrambled outside it.
  task automatic strobe(input bit [31:0] number, input bit [15:0] deadline);
    strobe_pending = 1;
    pending_number = number;
    pending_deadline = deadline;
    @(posedge clk);
    while (strobe_pending) @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!SINK) begin
      frame_start <= 1'b0;
    end else if (strobe_pending) begin
      frame_start <= 1'b1;
      frame_number <= pending_number;
      record_deadline <= pending_deadline;
      strobe_pending = 0;
      last_strobe_cycle = cycle + 1;
      strobes++;
    end else begin
      frame_start <= 1'b0;
      frame_number <= $urandom();
      record_deadline <= 16'($urandom());
    end
  end

  // MAPS
  // Each list is split by WAVELENGTH. Every map must be in start-word order
  // and the groups must follow the rotating order, from FRAME mod
  // WAVELENGTHS for a built list and from its first group for a repeat.
  function automatic void map_error(string text);
    errors++;
    $error("framer: %s", text);
  endfunction

  function automatic void split_list();
    int first_group, group, offset, last_offset, w;
    bit [7:0] flags;
    foreach (maps[k]) maps[k].delete();
    if (list.size() == 0) return;
    map_frame = rec_frame(list[0]);
    maps_built++;
    map_frames.push_back(map_frame);
    if (map_frames.size() > 64) void'(map_frames.pop_front());
    if (rec_flags(list[0])[FLAG_EMPTY]) return;
    group = -1;
    last_offset = -1;
    first_group = 0;
    foreach (list[r]) begin
      w = rec_wavelength(list[r]);
      flags = rec_flags(list[r]);
      if (w >= wavelengths) begin
        map_error($sformatf("record %0d on wavelength %0d: %s", r, w, record_text(list[r])));
        continue;
      end
      if (w != group) begin
        if (group < 0)
          first_group = flags[FLAG_REPEAT] ? w : int'(map_frame % 32'(wavelengths));
        offset = (w - first_group + wavelengths) % wavelengths;
        if (offset <= last_offset)
          map_error($sformatf("frame %0d: group of wavelength %0d out of the order from %0d",
                              map_frame, w, first_group));
        last_offset = offset;
        group = w;
      end
      if (maps[w].size() != 0 && rec_start(list[r]) <= rec_start(maps[w][maps[w].size()-1]))
        map_error($sformatf("frame %0d wavelength %0d: start %0d not after %0d", map_frame, w,
                            rec_start(list[r]), rec_start(maps[w][maps[w].size()-1])));
      maps[w].push_back(list[r]);
    end
  endfunction

  // A list of the other port is in progress
  bit started_elsewhere;

  initial started_elsewhere = 0;

  always @(posedge clk) begin
    if (!rst_n) started_elsewhere <= 0;
    else if (rec_tvalid && rec_tready) started_elsewhere <= !rec_tlast && rec_tdest !== PORT;
  end

  // A list that changes TDEST in mid-list leaves one framer with its head
  // and the other with its tail; both are reported.
  bit taking;

  initial taking = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      list.delete();
      have_beat0 = 0;
      taking = 0;
    end else if (rec_tvalid && rec_tready && rec_tdest !== PORT) begin
      if (taking) map_error($sformatf("port %0d: list left for the other port after %0d records",
                                      PORT, list.size()));
      list.delete();
      have_beat0 = 0;
      taking = 0;
    end else if (rec_tvalid && rec_tready) begin
      if (!taking && list.size() == 0 && !have_beat0 && started_elsewhere)
        map_error($sformatf("port %0d: a list began on the other port and ends here", PORT));
      taking = !rec_tlast;
      if (!have_beat0) begin
        beat0 = rec_tdata;
        have_beat0 = 1;
      end else begin
        list.push_back({beat0, rec_tdata});
        have_beat0 = 0;
      end
      if (rec_tlast) begin
        have_beat0 = 0;
        split_list();
        list.delete();
      end
    end
  end

  // SINK
  always @(posedge clk) begin
    if (rec_tvalid && rec_tready) begin
      list_open <= !rec_tlast;
      if (rec_tlast) last_list_end_cycle = cycle;
    end else if (rec_tvalid) begin
      list_open <= 1'b1;
    end
    if (!rst_n) list_open <= 1'b0;
    if (!SINK) rec_tready <= 1'b0;
    else case (ready_mode)
      READY_ALTERNATE: begin
        toggle = !toggle;
        rec_tready <= toggle;
      end
      READY_STALL: rec_tready <= 1'b0;
      READY_COUNT: begin
        if (rec_tvalid && rec_tready && ready_beats != 0) ready_beats--;
        rec_tready <= ready_beats != 0 && cycle + 1 >= ready_from;
      end
      default: rec_tready <= ($urandom_range(99) < ready_percent);
    endcase
  end

endmodule
