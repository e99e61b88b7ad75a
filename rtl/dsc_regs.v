// APB4 register file with shadow and active configuration and the commit switch.

`include "dsc_widths.vh"

module dsc_regs #(
    parameter integer ONUS = 128,
    parameter integer ALLOCS = 512,
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer LOOKAHEAD = 8,
    parameter integer MAX_RECORDS = 1024,
    parameter integer REPORT_DEPTH = 1024,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS = 4
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    init_done,
    init_done_regs,
    running,
    build_busy,
    current_frame,
    tod_offset,
    build_cycles_last,
    build_cycles_max,
    event_pulse,
    event_regs,
    switch_request,
    switch_frame,
    switch_grant,
    readout_request,
    readout_address,
    stats_readout_ack,
    stats_readout_data,
    ledger_readout_ack,
    ledger_readout_data,
    alloc_rd_enable,
    alloc_rd_index,
    alloc_rd_data,
    ctrl_enable,
    ctrl_clear_counters,
    cfg_frame_length,
    cfg_ratio_num,
    cfg_ratio_den,
    cfg_anchor_tick,
    cfg_anchor_frame,
    cfg_min_grant,
    cfg_poll_words,
    cfg_poll_interval,
    cfg_wait_bin,
    cfg_tod_threshold,
    cfg_epoch,
    cfg_fh_enable,
    cfg_fh_eligible,
    cfg_fh_alloc_id,
    cfg_fh_onu,
    cfg_fh_phase,
    cfg_fh_spacing,
    cfg_fh_splits,
    cfg_fh_profile,
    cfg_fh_fixed_words,
    cfg_fh_regrant_bound,
    cfg_fh_generation,
    cfg_fh_flush,
    cfg_onu_active,
    cfg_onu_eqd,
    cfg_profile_overhead,
    cfg_quiet_enable,
    cfg_quiet_start,
    cfg_quiet_length,
    cfg_quiet_alloc_id,
    cfg_quiet_wavelength,
    cfg_onu_wavelength,
    cfg_onu_moving,
    cfg_onu_tune_need,
    cfg_fh_wavelength
);

  `include "dsc_defs.vh"

  // APB BUS
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;
  localparam integer STRB_W = `DSC_APB_STRB_W;
  localparam integer PROT_W = `DSC_APB_PROT_W;

  // STATUS FIELDS
  localparam integer TOD_W = `DSC_TOD_OFFSET_W;
  localparam integer CYCLES_W = `DSC_CYCLES_W;

  // CONTROL REGISTER OFFSETS (word index)
  localparam [3:0] REG_ID = 4'd0;
  localparam [3:0] REG_PARAM0 = 4'd1;
  localparam [3:0] REG_PARAM1 = 4'd2;
  localparam [3:0] REG_PARAM2 = 4'd3;
  localparam [3:0] REG_CTRL = 4'd4;
  localparam [3:0] REG_STATUS = 4'd5;
  localparam [3:0] REG_COMMIT = 4'd6;
  localparam [3:0] REG_COMMIT_STATUS = 4'd7;
  localparam [3:0] REG_CURRENT_FRAME = 4'd8;
  localparam [3:0] REG_TOD_OFFSET = 4'd9;
  localparam [3:0] REG_TOD_THRESHOLD = 4'd10;
  localparam [3:0] REG_BUILD_CYCLES = 4'd11;
  localparam [3:0] REG_IRQ_STATUS = 4'd12;
  localparam [3:0] REG_IRQ_ENABLE = 4'd13;
  localparam [3:0] REG_PARAM3 = 4'd14;

  localparam [DATA_W-1:0] ID_VALUE = 32'h4453_4331;
  localparam [DATA_W-1:0] PARAM0_VALUE = ALLOCS * 65536 + ONUS;
  localparam [DATA_W-1:0] PARAM1_VALUE = OUTCOME_FRAMES * 16777216 + LOOKAHEAD * 65536 +
      MAX_SPLITS * 256 + FH_ALLOCS;
  localparam [DATA_W-1:0] PARAM2_VALUE = REPORT_DEPTH * 65536 + MAX_RECORDS;
  localparam [DATA_W-1:0] PARAM3_VALUE = WAVELENGTHS;

  // IRQ STATUS BITS
  localparam integer IRQ_BITS = 13;
  localparam integer IRQ_ADV_DROP = 0;
  localparam integer IRQ_ADV_LATE = 1;
  localparam integer IRQ_STS_DROP = 2;
  localparam integer IRQ_COLLISION = 3;
  localparam integer IRQ_DEADLINE_MISS = 4;
  localparam integer IRQ_RECORD_CAP = 5;
  localparam integer IRQ_COMMIT_REFUSED = 6;
  localparam integer IRQ_RESYNC = 7;
  localparam integer IRQ_TOD_ALARM = 8;
  localparam integer IRQ_COMMIT_DONE = 9;
  localparam integer IRQ_STROBE_EARLY = 10;
  localparam integer IRQ_IDLE_DROP = 11;
  localparam integer IRQ_BLACKOUT_DROP = 12;

  localparam integer REASONS = 8;

  // APB STATES
  localparam [2:0] AP_IDLE = 3'd0;
  localparam [2:0] AP_DONE = 3'd1;
  localparam [2:0] AP_ALLOC = 3'd2;
  localparam [2:0] AP_READOUT = 3'd3;
  localparam [2:0] AP_CHECK = 3'd4;

  // SWITCH STATES
  localparam [2:0] SW_IDLE = 3'd0;
  localparam [2:0] SW_LOW = 3'd1;
  localparam [2:0] SW_COMPARE = 3'd2;
  localparam [2:0] SW_PREPARE = 3'd3;
  localparam [2:0] SW_PREPARE_SECOND = 3'd4;
  localparam [2:0] SW_COPY = 3'd5;
  localparam [2:0] SW_APPLY = 3'd6;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [ADDR_W-1:0] s_apb_paddr;
  input wire [DATA_W-1:0] s_apb_pwdata;
  input wire [STRB_W-1:0] s_apb_pstrb;
  input wire [PROT_W-1:0] s_apb_pprot;
  output wire [DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;

  // Status from the other units
  input wire init_done;
  output wire init_done_regs;
  input wire running;
  input wire build_busy;
  input wire [FRAME_W-1:0] current_frame;
  input wire [TOD_W-1:0] tod_offset;
  input wire [CYCLES_W-1:0] build_cycles_last;
  input wire [CYCLES_W-1:0] build_cycles_max;
  input wire [EVENT_COUNT-1:0] event_pulse;
  output wire [EVENT_COUNT-1:0] event_regs;

  // Commit switch at build start
  input wire switch_request;
  input wire [FRAME_W-1:0] switch_frame;
  output wire switch_grant;

  // Counter readout
  output wire readout_request;
  output wire [ADDR_W-1:0] readout_address;
  input wire stats_readout_ack;
  input wire [DATA_W-1:0] stats_readout_data;
  input wire ledger_readout_ack;
  input wire [DATA_W-1:0] ledger_readout_data;

  // Alloc-ID table read port (active copy)
  input wire alloc_rd_enable;
  input wire [INDEX_W-1:0] alloc_rd_index;
  output wire [ALLOC_ENTRY_W-1:0] alloc_rd_data;

  // Active configuration
  output wire ctrl_enable;
  output wire ctrl_clear_counters;
  output wire [WORD_W-1:0] cfg_frame_length;
  output wire [RATIO_W-1:0] cfg_ratio_num;
  output wire [RATIO_W-1:0] cfg_ratio_den;
  output wire [TIME_W-1:0] cfg_anchor_tick;
  output wire [FRAME_W-1:0] cfg_anchor_frame;
  output wire [WORD_W-1:0] cfg_min_grant;
  output wire [WORD_W-1:0] cfg_poll_words;
  output wire [WORD_W-1:0] cfg_poll_interval;
  output wire [WORD_W-1:0] cfg_wait_bin;
  output wire [TOD_W-1:0] cfg_tod_threshold;
  output wire [EPOCH_W-1:0] cfg_epoch;
  output wire [FH_ALLOCS-1:0] cfg_fh_enable;
  output wire [FH_ALLOCS-1:0] cfg_fh_eligible;
  output wire [FH_ALLOCS*ALLOC_ID_W-1:0] cfg_fh_alloc_id;
  output wire [FH_ALLOCS*ONU_W-1:0] cfg_fh_onu;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_phase;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_spacing;
  output wire [FH_ALLOCS*SPLITS_W-1:0] cfg_fh_splits;
  output wire [FH_ALLOCS*PROFILE_W-1:0] cfg_fh_profile;
  output wire [FH_ALLOCS*WORD_W-1:0] cfg_fh_fixed_words;
  output wire [FH_ALLOCS*REGRANT_W-1:0] cfg_fh_regrant_bound;
  output wire [FH_ALLOCS*GENERATION_W-1:0] cfg_fh_generation;
  output wire [FH_ALLOCS-1:0] cfg_fh_flush;
  output wire [ONUS-1:0] cfg_onu_active;
  output wire [ONUS*WORD_W-1:0] cfg_onu_eqd;
  output wire [PROFILES*OVERHEAD_W-1:0] cfg_profile_overhead;
  output wire [QUIET_WINDOWS-1:0] cfg_quiet_enable;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_start;
  output wire [QUIET_WINDOWS*WORD_W-1:0] cfg_quiet_length;
  output wire [QUIET_WINDOWS*ALLOC_ID_W-1:0] cfg_quiet_alloc_id;
  output wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] cfg_quiet_wavelength;
  output wire [ONUS*WAVELENGTH_W-1:0] cfg_onu_wavelength;
  output wire [ONUS-1:0] cfg_onu_moving;
  output wire [ONUS*WORD_W-1:0] cfg_onu_tune_need;
  output wire [FH_ALLOCS*WAVELENGTH_W-1:0] cfg_fh_wavelength;

  // STATE
  reg [2:0] apb_state_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg pready_reg;
  reg pslverr_reg;
  reg readout_request_reg;
  reg [ADDR_W-1:0] readout_address_reg;
  reg readout_ledger_reg;
  reg check_start_reg;
  reg control_write_reg;
  reg config_write_reg;
  reg [DATA_W-1:0] write_data_reg;
  reg [ADDR_W-1:2] write_address_reg;  // word address of the write in progress

  reg ctrl_enable_reg;
  reg clear_counters_reg;
  reg [TOD_W-1:0] tod_threshold_reg;
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;

  reg [FRAME_W-1:0] commit_value_reg;  // C being checked
  reg [FRAME_W-1:0] commit_frame_reg;  // last C written
  reg pending_reg;
  reg immediate_reg;
  reg refused_reg;
  reg [REASONS-1:0] reasons_reg;
  reg refused_event_reg;
  reg [EPOCH_W-1:0] epoch_reg;

  reg [2:0] switch_state_reg;
  reg [FRAME_W-1:0] switch_frame_reg;
  reg [WORD_W:0] switch_low_reg;  // low half of frame - C, with its borrow
  reg serving_request_reg;
  reg switch_grant_reg;
  reg [FRAME_W-1:0] latest_build_frame_reg;
  reg latest_build_valid_reg;

  // SUBMODULE SIGNALS
  wire config_hit;
  wire [DATA_W-1:0] config_read_data;
  wire tune_hit;
  wire [DATA_W-1:0] tune_read_data;
  wire shadow_hit;
  wire [DATA_W-1:0] shadow_read_data;
  wire config_write;
  wire alloc_done;
  wire [DATA_W-1:0] alloc_read_data;
  wire copy_done;
  wire check_done;
  wire [REASONS-1:0] check_reasons;

  wire [WORD_W-1:0] shadow_frame_length;
  wire [RATIO_W-1:0] shadow_ratio_num;
  wire [RATIO_W-1:0] shadow_ratio_den;
  wire [WORD_W-1:0] shadow_min_grant;
  wire [WORD_W-1:0] shadow_wait_bin;
  wire [FH_ALLOCS-1:0] shadow_fh_enable;
  wire [FH_ALLOCS*ALLOC_ID_W-1:0] shadow_fh_alloc_id;
  wire [FH_ALLOCS*ONU_W-1:0] shadow_fh_onu;
  wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_phase;
  wire [FH_ALLOCS*WORD_W-1:0] shadow_fh_spacing;
  wire [FH_ALLOCS*SPLITS_W-1:0] shadow_fh_splits;
  wire [FH_ALLOCS*PROFILE_W-1:0] shadow_fh_profile;
  wire [ONUS-1:0] shadow_onu_active;
  wire [ONUS*WORD_W-1:0] shadow_onu_eqd;
  wire [PROFILES*OVERHEAD_W-1:0] shadow_profile_overhead;
  wire [QUIET_WINDOWS-1:0] shadow_quiet_enable;
  wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_start;
  wire [QUIET_WINDOWS*WORD_W-1:0] shadow_quiet_length;
  wire [QUIET_WINDOWS*WAVELENGTH_W-1:0] shadow_quiet_wavelength;
  wire [ONUS*WAVELENGTH_W-1:0] shadow_onu_wavelength;
  wire [ONUS*WORD_W-1:0] shadow_onu_tune_words;

  // ADDRESS DECODE
  wire [ADDR_W-1:0] address = {s_apb_paddr[ADDR_W-1:2], 2'b00};
  wire [DATA_W-1:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  wire control_region = address[15:6] == 10'd0;
  wire [3:0] control_offset = address[5:2];
  wire error_region = address[15:8] == 8'h01;
  wire ledger_region = address[15:9] == 7'h06;
  wire histogram_region = address[15:6] == 10'h038;
  wire stats_region = address[15:14] == 2'b10;
  wire alloc_region = address[15:13] == 3'b001;
  wire load_region = address[15:6] == 10'h048;  // 0x1200 to 0x123F
  wire load_frame_address = address[15:2] == 14'h0490;  // 0x1240

  wire error_mapped = error_region && ({26'd0, address[7:2]} < EVENT_COUNT);
  wire ledger_mapped = ledger_region && ({27'd0, address[8:4]} < FH_ALLOCS);
  wire stats_mapped = stats_region && ({23'd0, address[13:5]} < ALLOCS) && (address[4:2] < 3'd6);
  wire load_mapped = (load_region && ({30'd0, address[5:4]} < WAVELENGTHS)) | load_frame_address;
  wire counter_mapped = error_mapped | ledger_mapped | histogram_region | stats_mapped |
      load_mapped;
  wire alloc_mapped = alloc_region && ({23'd0, address[12:4]} < ALLOCS) && (address[3:2] != 2'd3);

  reg control_mapped;
  reg control_writable;
  reg [DATA_W-1:0] control_data;

  always @* begin
    control_mapped   = control_region;
    control_writable = 1'b0;
    control_data     = 32'd0;
    case (control_offset)
      REG_ID: control_data = ID_VALUE;
      REG_PARAM0: control_data = PARAM0_VALUE;
      REG_PARAM1: control_data = PARAM1_VALUE;
      REG_PARAM2: control_data = PARAM2_VALUE;
      REG_CTRL: begin
        control_writable = 1'b1;
        control_data = {31'd0, ctrl_enable_reg};
      end
      REG_STATUS: control_data = {29'd0, build_busy, running, init_done};
      REG_COMMIT: begin
        control_writable = 1'b1;
        control_data = commit_frame_reg;
      end
      REG_COMMIT_STATUS: control_data = {epoch_reg, reasons_reg, 6'd0, refused_reg, pending_reg};
      REG_CURRENT_FRAME: control_data = current_frame;
      REG_TOD_OFFSET: control_data = tod_offset;
      REG_TOD_THRESHOLD: begin
        control_writable = 1'b1;
        control_data = tod_threshold_reg;
      end
      REG_BUILD_CYCLES: control_data = {build_cycles_max, build_cycles_last};
      REG_IRQ_STATUS: begin
        control_writable = 1'b1;
        control_data = {{(32 - IRQ_BITS) {1'b0}}, irq_status_reg};
      end
      REG_IRQ_ENABLE: begin
        control_writable = 1'b1;
        control_data = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_reg};
      end
      REG_PARAM3: control_data = PARAM3_VALUE;
      default: control_mapped = 1'b0;
    endcase
  end

  // ACCESS DISPATCH
  // Every access is decided in the first cycle it is seen, which is the setup phase
  // except after a reset in mid-access. Register and flop-table accesses then finish
  // in the next cycle with no wait state, and their writes take effect at that edge.
  wire access_start = (apb_state_reg == AP_IDLE) & s_apb_psel & init_done;
  assign shadow_hit = config_hit | tune_hit;
  assign shadow_read_data = config_hit ? config_read_data : tune_read_data;
  wire [DATA_W-1:0] merge_base = control_mapped ? control_data : shadow_read_data;
  wire [DATA_W-1:0] merged = (merge_base & ~byte_mask) | (s_apb_pwdata & byte_mask);
  wire commit_write = control_mapped & (control_offset == REG_COMMIT) & s_apb_pwrite;

  reg [2:0] dispatch_state;
  reg dispatch_error;
  reg [DATA_W-1:0] dispatch_data;
  reg dispatch_control_write;
  reg dispatch_config_write;

  always @* begin
    dispatch_state = AP_DONE;
    dispatch_error = 1'b0;
    dispatch_data = 32'd0;
    dispatch_control_write = 1'b0;
    dispatch_config_write = 1'b0;
    if (control_mapped) begin
      if (!s_apb_pwrite) begin
        dispatch_data = control_data;
      end else if (!control_writable) begin
        dispatch_error = 1'b1;
      end else if (control_offset == REG_COMMIT) begin
        if (pending_reg) begin
          dispatch_error = 1'b1;
        end else begin
          dispatch_state = AP_CHECK;
        end
      end else begin
        dispatch_control_write = 1'b1;
      end
    end else if (shadow_hit) begin
      if (!s_apb_pwrite) begin
        dispatch_data = shadow_read_data;
      end else if (pending_reg) begin
        dispatch_error = 1'b1;
      end else begin
        dispatch_config_write = 1'b1;
      end
    end else if (alloc_mapped) begin
      if (s_apb_pwrite && pending_reg) begin
        dispatch_error = 1'b1;
      end else begin
        dispatch_state = AP_ALLOC;
      end
    end else if (counter_mapped) begin
      if (s_apb_pwrite) begin
        dispatch_error = 1'b1;
      end else begin
        dispatch_state = AP_READOUT;
      end
    end else begin
      dispatch_error = 1'b1;
    end
  end

  // The word merged with the byte strobes and its address are kept from the
  // first cycle, so the table write decodes from flops and not from the bus.
  assign config_write = config_write_reg;
  wire control_write_now = control_write_reg;
  wire [3:0] write_offset = write_address_reg[5:2];
  wire readout_ack = readout_ledger_reg ? ledger_readout_ack : stats_readout_ack;
  wire [DATA_W-1:0] readout_data = readout_ledger_reg ? ledger_readout_data : stats_readout_data;

  // APB SEQUENCE
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_state_reg <= AP_IDLE;
      prdata_reg <= 32'd0;
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      readout_request_reg <= 1'b0;
      readout_address_reg <= 16'd0;
      readout_ledger_reg <= 1'b0;
      check_start_reg <= 1'b0;
      commit_value_reg <= {FRAME_W{1'b0}};
      control_write_reg <= 1'b0;
      config_write_reg <= 1'b0;
      write_data_reg <= 32'd0;
      write_address_reg <= {(ADDR_W - 2) {1'b0}};
    end else begin
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      readout_request_reg <= 1'b0;
      check_start_reg <= 1'b0;
      control_write_reg <= 1'b0;
      config_write_reg <= 1'b0;
      case (apb_state_reg)
        AP_IDLE: begin
          if (access_start) begin
            apb_state_reg <= dispatch_state;
            pready_reg <= dispatch_state == AP_DONE;
            pslverr_reg <= dispatch_error;
            prdata_reg <= dispatch_data;
            readout_request_reg <= dispatch_state == AP_READOUT;
            readout_address_reg <= address;
            readout_ledger_reg <= ledger_region;
            check_start_reg <= dispatch_state == AP_CHECK;
            commit_value_reg <= merged;
            control_write_reg <= dispatch_control_write;
            config_write_reg <= dispatch_config_write;
            write_data_reg <= merged;
            write_address_reg <= address[ADDR_W-1:2];
          end
        end
        AP_ALLOC: begin
          if (alloc_done) begin
            apb_state_reg <= AP_DONE;
            pready_reg <= 1'b1;
            prdata_reg <= s_apb_pwrite ? 32'd0 : alloc_read_data;
          end
        end
        AP_READOUT: begin
          if (readout_ack) begin
            apb_state_reg <= AP_DONE;
            pready_reg <= 1'b1;
            prdata_reg <= readout_data;
          end
        end
        AP_CHECK: begin
          if (check_done) begin
            apb_state_reg <= AP_DONE;
            pready_reg <= 1'b1;
          end
        end
        default: apb_state_reg <= AP_IDLE;
      endcase
    end
  end

  // CONTROL REGISTERS
  reg [IRQ_BITS-1:0] irq_set;
  wire [IRQ_BITS-1:0] irq_clear = (control_write_now && write_offset == REG_IRQ_STATUS) ?
      (s_apb_pwdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]) : {IRQ_BITS{1'b0}};
  // High exactly in the SW_APPLY cycle. It loads the whole active copy, so it
  // comes from a flop of its own rather than from the state decode.
  reg switch_apply_reg;
  wire switch_apply = switch_apply_reg;

  always @* begin
    irq_set = {IRQ_BITS{1'b0}};
    irq_set[IRQ_ADV_DROP] = event_pulse[EV_ADV_MALFORMED] | event_pulse[EV_ADV_UNKNOWN] |
        event_pulse[EV_ADV_ONU_MISMATCH] | event_pulse[EV_ADV_ONU_INACTIVE] |
        event_pulse[EV_ADV_OUT_OF_WINDOW] | event_pulse[EV_ADV_BANK_FULL];
    irq_set[IRQ_ADV_LATE] = event_pulse[EV_ADV_LATE];
    irq_set[IRQ_STS_DROP] = event_pulse[EV_STS_MALFORMED] | event_pulse[EV_STS_UNKNOWN] |
        event_pulse[EV_STS_STALE] | event_pulse[EV_OUT_DUPLICATE] | event_pulse[EV_OUT_STALE] |
        event_pulse[EV_OUT_UNKNOWN] | event_pulse[EV_OUT_TIMEOUT];
    irq_set[IRQ_COLLISION] = event_pulse[EV_COLLISION];
    irq_set[IRQ_DEADLINE_MISS] = event_pulse[EV_DEADLINE_MISS];
    irq_set[IRQ_RECORD_CAP] = event_pulse[EV_RECORD_CAP];
    irq_set[IRQ_COMMIT_REFUSED] = event_pulse[EV_COMMIT_REFUSED] | refused_event_reg;
    irq_set[IRQ_RESYNC] = event_pulse[EV_RESYNC];
    irq_set[IRQ_TOD_ALARM] = event_pulse[EV_TOD_ALARM];
    irq_set[IRQ_COMMIT_DONE] = switch_apply;
    irq_set[IRQ_STROBE_EARLY] = event_pulse[EV_STROBE_EARLY];
    irq_set[IRQ_IDLE_DROP] = event_pulse[EV_IDLE_DROP];
    irq_set[IRQ_BLACKOUT_DROP] = event_pulse[EV_BLACKOUT_DROP];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg <= 1'b0;
      clear_counters_reg <= 1'b0;
      tod_threshold_reg <= 32'd0;
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_enable_reg <= {IRQ_BITS{1'b0}};
    end else begin
      clear_counters_reg <= 1'b0;
      // A new event in the cycle of a write-one-to-clear keeps its bit set
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (control_write_now) begin
        case (write_offset)
          REG_CTRL: begin
            ctrl_enable_reg <= write_data_reg[0];
            clear_counters_reg <= write_data_reg[1];
          end
          REG_TOD_THRESHOLD: tod_threshold_reg <= write_data_reg;
          REG_IRQ_ENABLE: irq_enable_reg <= write_data_reg[IRQ_BITS-1:0];
          default: ;
        endcase
      end
    end
  end

  // COMMIT STATUS
  // PASSED applies only while running and once a build of this run has started.
  // TUNING applies only while running, because a switch made while stopped
  // moves no ONU.
  wire [REASONS-1:0] commit_reasons = {
    check_reasons[REASONS-1] & running,
    check_reasons[REASONS-2:1],
    check_reasons[0] & running & latest_build_valid_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_frame_reg <= {FRAME_W{1'b0}};
      pending_reg <= 1'b0;
      immediate_reg <= 1'b0;
      refused_reg <= 1'b0;
      reasons_reg <= {REASONS{1'b0}};
      refused_event_reg <= 1'b0;
      epoch_reg <= {EPOCH_W{1'b0}};
    end else begin
      refused_event_reg <= 1'b0;
      if ((apb_state_reg == AP_CHECK) && check_done) begin
        commit_frame_reg <= commit_value_reg;
        refused_reg <= |commit_reasons;
        reasons_reg <= commit_reasons;
        refused_event_reg <= |commit_reasons;
        pending_reg <= ~|commit_reasons;
        immediate_reg <= ~|commit_reasons & ~running;
      end
      if (switch_apply) begin
        pending_reg <= 1'b0;
        immediate_reg <= 1'b0;
        epoch_reg <= epoch_reg + 1'b1;
      end
    end
  end

  // SWITCH HANDSHAKE
  // A COMMIT write is seen from its setup phase, so the switch decision and the
  // grant never fall inside its wait states.
  wire commit_hold = (apb_state_reg == AP_CHECK) |
      ((apb_state_reg == AP_IDLE) & s_apb_psel & commit_write);
  // frame >= C, wrap-safe, from the sign of frame - C taken in two halves
  wire [WORD_W-1:0] switch_high = switch_frame_reg[FRAME_W-1:WORD_W] -
      commit_frame_reg[FRAME_W-1:WORD_W] - {{(WORD_W - 1) {1'b0}}, switch_low_reg[WORD_W]};
  wire switch_due = pending_reg & (immediate_reg | ~switch_high[WORD_W-1]);
  // A grant with nothing switched ends the moves of the previous build
  wire grant_without_switch = (switch_state_reg == SW_COMPARE) & ~commit_hold & ~switch_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_state_reg <= SW_IDLE;
      switch_frame_reg <= {FRAME_W{1'b0}};
      switch_low_reg <= {(WORD_W + 1) {1'b0}};
      serving_request_reg <= 1'b0;
      switch_grant_reg <= 1'b0;
      latest_build_frame_reg <= {FRAME_W{1'b0}};
      latest_build_valid_reg <= 1'b0;
      switch_apply_reg <= 1'b0;
    end else begin
      switch_grant_reg <= 1'b0;
      switch_apply_reg <= (switch_state_reg == SW_COPY) & copy_done;
      if (!running) begin
        latest_build_valid_reg <= 1'b0;
      end
      case (switch_state_reg)
        SW_IDLE: begin
          // Nothing reads the configuration while the block is not running
          if (pending_reg & (immediate_reg | ~running)) begin
            switch_state_reg <= SW_PREPARE;
            serving_request_reg <= 1'b0;
          end else if (switch_request & ~switch_grant_reg & ~commit_hold) begin
            switch_state_reg <= SW_LOW;
            switch_frame_reg <= switch_frame;
          end
        end
        SW_LOW: begin
          switch_state_reg <= commit_hold ? SW_IDLE : SW_COMPARE;
          switch_low_reg <= {1'b0, switch_frame_reg[WORD_W-1:0]} -
              {1'b0, commit_frame_reg[WORD_W-1:0]};
        end
        SW_COMPARE: begin
          if (commit_hold) begin
            switch_state_reg <= SW_IDLE;
          end else if (switch_due) begin
            switch_state_reg <= SW_PREPARE;
            serving_request_reg <= 1'b1;
          end else begin
            switch_state_reg <= SW_IDLE;
            switch_grant_reg <= 1'b1;
            latest_build_frame_reg <= switch_frame_reg;
            latest_build_valid_reg <= 1'b1;
          end
        end
        SW_PREPARE: switch_state_reg <= SW_PREPARE_SECOND;
        SW_PREPARE_SECOND: switch_state_reg <= SW_COPY;
        SW_COPY: begin
          if (copy_done) begin
            switch_state_reg <= SW_APPLY;
          end
        end
        default: begin
          // A request that arrives during an immediate switch is answered with it
          switch_state_reg <= SW_IDLE;
          if (serving_request_reg | switch_request) begin
            switch_grant_reg <= 1'b1;
            latest_build_frame_reg <= serving_request_reg ? switch_frame_reg : switch_frame;
            latest_build_valid_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  // CONFIGURATION TABLES
  dsc_regs_config #(
      .ONUS(ONUS),
      .FH_ALLOCS(FH_ALLOCS)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .address(address[ADDR_W-1:2]),
      .write_address(write_address_reg),
      .hit(config_hit),
      .read_data(config_read_data),
      .write_enable(config_write),
      .write_data(write_data_reg),
      .prepare(switch_state_reg == SW_PREPARE),
      .apply(switch_apply),
      .shadow_frame_length(shadow_frame_length),
      .shadow_ratio_num(shadow_ratio_num),
      .shadow_ratio_den(shadow_ratio_den),
      .shadow_min_grant(shadow_min_grant),
      .shadow_wait_bin(shadow_wait_bin),
      .shadow_fh_enable(shadow_fh_enable),
      .shadow_fh_alloc_id(shadow_fh_alloc_id),
      .shadow_fh_onu(shadow_fh_onu),
      .shadow_fh_phase(shadow_fh_phase),
      .shadow_fh_spacing(shadow_fh_spacing),
      .shadow_fh_splits(shadow_fh_splits),
      .shadow_fh_profile(shadow_fh_profile),
      .shadow_onu_active(shadow_onu_active),
      .shadow_onu_eqd(shadow_onu_eqd),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .shadow_profile_overhead(shadow_profile_overhead),
      .shadow_quiet_enable(shadow_quiet_enable),
      .shadow_quiet_start(shadow_quiet_start),
      .shadow_quiet_length(shadow_quiet_length),
      .shadow_quiet_wavelength(shadow_quiet_wavelength),
      .cfg_frame_length(cfg_frame_length),
      .cfg_ratio_num(cfg_ratio_num),
      .cfg_ratio_den(cfg_ratio_den),
      .cfg_anchor_tick(cfg_anchor_tick),
      .cfg_anchor_frame(cfg_anchor_frame),
      .cfg_min_grant(cfg_min_grant),
      .cfg_poll_words(cfg_poll_words),
      .cfg_poll_interval(cfg_poll_interval),
      .cfg_wait_bin(cfg_wait_bin),
      .cfg_fh_enable(cfg_fh_enable),
      .cfg_fh_eligible(cfg_fh_eligible),
      .cfg_fh_alloc_id(cfg_fh_alloc_id),
      .cfg_fh_onu(cfg_fh_onu),
      .cfg_fh_phase(cfg_fh_phase),
      .cfg_fh_spacing(cfg_fh_spacing),
      .cfg_fh_splits(cfg_fh_splits),
      .cfg_fh_profile(cfg_fh_profile),
      .cfg_fh_fixed_words(cfg_fh_fixed_words),
      .cfg_fh_regrant_bound(cfg_fh_regrant_bound),
      .cfg_fh_generation(cfg_fh_generation),
      .cfg_fh_flush(cfg_fh_flush),
      .cfg_onu_active(cfg_onu_active),
      .cfg_onu_eqd(cfg_onu_eqd),
      .cfg_profile_overhead(cfg_profile_overhead),
      .cfg_quiet_enable(cfg_quiet_enable),
      .cfg_quiet_start(cfg_quiet_start),
      .cfg_quiet_length(cfg_quiet_length),
      .cfg_quiet_alloc_id(cfg_quiet_alloc_id),
      .cfg_quiet_wavelength(cfg_quiet_wavelength),
      .cfg_onu_wavelength(cfg_onu_wavelength),
      .cfg_fh_wavelength(cfg_fh_wavelength)
  );

  // TUNING TABLE AND MOVES
  dsc_regs_tuning #(
      .ONUS(ONUS)
  ) u_tuning (
      .clk(clk),
      .rst_n(rst_n),
      .address(address[ADDR_W-1:2]),
      .write_address(write_address_reg),
      .hit(tune_hit),
      .read_data(tune_read_data),
      .write_enable(config_write),
      .write_words(write_data_reg[WORD_W-1:0]),
      .apply(switch_apply),
      .apply_moves(serving_request_reg),
      .clear_moves(grant_without_switch),
      .shadow_onu_eqd(shadow_onu_eqd),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .active_onu_eqd(cfg_onu_eqd),
      .active_onu_wavelength(cfg_onu_wavelength),
      .shadow_onu_tune_words(shadow_onu_tune_words),
      .cfg_onu_moving(cfg_onu_moving),
      .cfg_onu_tune_need(cfg_onu_tune_need)
  );

  // COMMIT CHECKS
  dsc_regs_check #(
      .ONUS(ONUS),
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .WAVELENGTHS(WAVELENGTHS)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_start_reg),
      .commit_frame(commit_value_reg),
      .latest_build_frame(latest_build_frame_reg),
      .shadow_frame_length(shadow_frame_length),
      .shadow_ratio_num(shadow_ratio_num),
      .shadow_ratio_den(shadow_ratio_den),
      .shadow_min_grant(shadow_min_grant),
      .shadow_wait_bin(shadow_wait_bin),
      .shadow_fh_enable(shadow_fh_enable),
      .shadow_fh_alloc_id(shadow_fh_alloc_id),
      .shadow_fh_onu(shadow_fh_onu),
      .shadow_fh_phase(shadow_fh_phase),
      .shadow_fh_spacing(shadow_fh_spacing),
      .shadow_fh_splits(shadow_fh_splits),
      .shadow_fh_profile(shadow_fh_profile),
      .shadow_onu_active(shadow_onu_active),
      .shadow_onu_eqd(shadow_onu_eqd),
      .shadow_profile_overhead(shadow_profile_overhead),
      .shadow_quiet_enable(shadow_quiet_enable),
      .shadow_quiet_start(shadow_quiet_start),
      .shadow_quiet_length(shadow_quiet_length),
      .shadow_quiet_wavelength(shadow_quiet_wavelength),
      .shadow_onu_wavelength(shadow_onu_wavelength),
      .shadow_onu_tune_words(shadow_onu_tune_words),
      .active_frame_length(cfg_frame_length),
      .active_onu_eqd(cfg_onu_eqd),
      .active_onu_wavelength(cfg_onu_wavelength),
      .done(check_done),
      .reasons(check_reasons)
  );

  // ALLOC-ID TABLE
  dsc_regs_alloc #(
      .ALLOCS(ALLOCS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done_regs),
      .apb_request(apb_state_reg == AP_ALLOC),
      .apb_write(s_apb_pwrite),
      .apb_index(address[12:4]),
      .apb_word(address[3:2]),
      .apb_write_data(s_apb_pwdata),
      .apb_byte_mask(byte_mask),
      .apb_done(alloc_done),
      .apb_read_data(alloc_read_data),
      .copy_start(switch_state_reg == SW_PREPARE_SECOND),
      .copy_done(copy_done),
      .alloc_rd_enable(alloc_rd_enable),
      .alloc_rd_index(alloc_rd_index),
      .alloc_rd_data(alloc_rd_data)
  );

  // OUTPUTS
  assign s_apb_prdata = prdata_reg;
  // PREADY is gated with the reset, which clears the register only at the end
  // of the first reset cycle.
  assign s_apb_pready = rst_n & pready_reg;
  assign s_apb_pslverr = rst_n & pslverr_reg;
  assign irq = |(irq_status_reg & irq_enable_reg);
  assign event_regs = {
    {(EVENT_COUNT - EV_COMMIT_REFUSED - 1) {1'b0}}, refused_event_reg, {EV_COMMIT_REFUSED{1'b0}}
  };
  assign switch_grant = switch_grant_reg;
  assign readout_request = readout_request_reg;
  assign readout_address = readout_address_reg;
  assign ctrl_enable = ctrl_enable_reg;
  assign ctrl_clear_counters = clear_counters_reg;
  assign cfg_tod_threshold = tod_threshold_reg;
  assign cfg_epoch = epoch_reg;

  // Accepted and ignored: PPROT, the byte offset and the flushed-report event
  wire unused_inputs = &{1'b0, s_apb_pprot, s_apb_paddr[1:0], s_apb_penable,
                         event_pulse[EV_FLUSHED_REPORTS]};

endmodule
