// APB access sequence and read multiplexer of the register unit, with the commit and force holds.

`include "dsc_widths.vh"

module dsc_regs_apb #(
    parameter integer ONUS = 128,
    parameter integer ALLOCS = 512,
    parameter integer FH_ALLOCS = 32,
    parameter integer MAX_SPLITS = 16,
    parameter integer LOOKAHEAD = 8,
    parameter integer MAX_RECORDS = 1024,
    parameter integer REPORT_DEPTH = 1024,
    parameter integer OUTCOME_FRAMES = 4,
    parameter integer WAVELENGTHS = 4,
    parameter integer REASONS = 8,
    parameter integer IRQ_BITS = 14,
    parameter integer READ_SOURCES = 2  // tables with a read view, besides the control registers
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_pwrite,
    word_address,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    init_done,
    running,
    build_busy,
    current_frame,
    tod_offset,
    build_cycles_last,
    build_cycles_max,
    event_pulse,
    commit_frame,
    pending,
    refused,
    reasons,
    epoch,
    commit_refused,
    switch_apply,
    switch_event,
    commit_hold,
    force_hold,
    check_start,
    check_done,
    commit_value,
    commit_checked,
    read_address,
    source_hit,
    source_data,
    config_write,
    write_address,
    write_strobe,
    write_data,
    onu_write_strobe,
    onu_write_data,
    tune_write_strobe,
    tune_write_data,
    port_write_strobe,
    port_write_data,
    alloc_request,
    alloc_done,
    alloc_read_data,
    readout_request,
    readout_address,
    stats_readout_ack,
    stats_readout_data,
    ledger_readout_ack,
    ledger_readout_data,
    ctrl_enable,
    ctrl_clear_counters,
    cfg_tod_threshold,
    protect_status,
    protect_switch_frame,
    auto_enable,
    hold_off,
    force_write,
    force_port,
    force_frame
);

  `include "dsc_defs.vh"
  `include "dsc_regs_map.vh"

  // APB BUS
  localparam integer ADDR_W = `DSC_APB_ADDR_W;
  localparam integer DATA_W = `DSC_APB_DATA_W;
  localparam integer STRB_W = `DSC_APB_STRB_W;

  // STATUS FIELDS
  localparam integer TOD_W = `DSC_TOD_OFFSET_W;
  localparam integer CYCLES_W = `DSC_CYCLES_W;

  // Mapped and writable control offsets, one bit per offset
  localparam [15:0] CONTROL_MAPPED = 16'h7FFF;
  localparam [15:0] CONTROL_WRITABLE = (16'd1 << REG_CTRL) | (16'd1 << REG_COMMIT) |
      (16'd1 << REG_TOD_THRESHOLD) | (16'd1 << REG_IRQ_STATUS) | (16'd1 << REG_IRQ_ENABLE);

  // APB STATES
  localparam [2:0] AP_IDLE = 3'd0;
  localparam [2:0] AP_DONE = 3'd1;
  localparam [2:0] AP_ALLOC = 3'd2;
  localparam [2:0] AP_READOUT = 3'd3;
  localparam [2:0] AP_CHECK = 3'd4;
  localparam [2:0] AP_READ = 3'd5;

  // READ SOURCES
  // Source 0 is the control registers, source 1 the protection registers
  // and source s + 2 table port s.
  localparam integer SOURCES = READ_SOURCES + 2;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_pwrite;
  input wire [ADDR_W-1:2] word_address;  // PADDR without the byte offset
  input wire [DATA_W-1:0] s_apb_pwdata;
  input wire [STRB_W-1:0] s_apb_pstrb;
  output wire [DATA_W-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  output wire irq;

  // Status from the other units
  input wire init_done;
  input wire running;
  input wire build_busy;
  input wire [FRAME_W-1:0] current_frame;
  input wire [TOD_W-1:0] tod_offset;
  input wire [CYCLES_W-1:0] build_cycles_last;
  input wire [CYCLES_W-1:0] build_cycles_max;
  input wire [EVENT_COUNT-1:0] event_pulse;

  // Commit status and switch
  input wire [FRAME_W-1:0] commit_frame;
  input wire pending;
  input wire refused;
  input wire [REASONS-1:0] reasons;
  input wire [EPOCH_W-1:0] epoch;
  input wire commit_refused;
  input wire switch_apply;  // a commit is switched in
  input wire switch_event;
  output wire commit_hold;  // a COMMIT write is in its setup phase or its checks
  output wire force_hold;  // a FORCE write is in progress or just ended

  // Commit checks
  output wire check_start;
  input wire check_done;
  output wire [FRAME_W-1:0] commit_value;
  output wire commit_checked;

  // Table read views and shadow writes
  output wire [ADDR_W-1:2] read_address;  // registered word address of a read
  input wire [READ_SOURCES-1:0] source_hit;  // decoded from the port address
  input wire [READ_SOURCES*DATA_W-1:0] source_data;  // read views at read_address
  output wire config_write;
  output wire [ADDR_W-1:2] write_address;
  output wire [STRB_W-1:0] write_strobe;
  output wire [DATA_W-1:0] write_data;
  output wire [STRB_W-1:0] onu_write_strobe;
  output wire [DATA_W-1:0] onu_write_data;
  output wire [1:0] tune_write_strobe;
  output wire [WORD_W-1:0] tune_write_data;
  output wire [1:0] port_write_strobe;
  output wire [WORD_W-1:0] port_write_data;

  // Alloc-ID table
  output wire alloc_request;
  input wire alloc_done;
  input wire [DATA_W-1:0] alloc_read_data;

  // Counter readout
  output wire readout_request;
  output wire [ADDR_W-1:0] readout_address;
  input wire stats_readout_ack;
  input wire [DATA_W-1:0] stats_readout_data;
  input wire ledger_readout_ack;
  input wire [DATA_W-1:0] ledger_readout_data;

  // Control registers
  output wire ctrl_enable;
  output wire ctrl_clear_counters;
  output wire [TOD_W-1:0] cfg_tod_threshold;

  // Protection switching
  input wire [DATA_W-1:0] protect_status;
  input wire [FRAME_W-1:0] protect_switch_frame;
  output wire auto_enable;
  output wire [HOLD_OFF_W-1:0] hold_off;
  output wire force_write;
  output wire force_port;
  output wire [FRAME_W-1:0] force_frame;

  // STATE
  reg [2:0] apb_state_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg pready_reg;
  reg pslverr_reg;
  reg readout_request_reg;
  reg [ADDR_W-1:0] readout_address_reg;
  reg readout_ledger_reg;
  reg check_start_reg;
  reg [FRAME_W-1:0] commit_value_reg;  // C being checked
  reg control_write_reg;
  reg config_write_reg;
  reg protect_write_reg;
  reg [ADDR_W-1:2] write_address_reg;  // word address of the write in progress
  reg [ADDR_W-1:2] read_address_reg;
  reg [SOURCES-1:0] read_select_reg;
  reg [STRB_W-1:0] write_strobe_reg;

  // The ONU, tuning and port 1 tables take the write word and strobes from
  // copies of their own, to keep the nets short
  (* keep *) reg [DATA_W-1:0] write_data_reg;
  (* keep *) reg [STRB_W-1:0] onu_write_strobe_reg;
  (* keep *) reg [DATA_W-1:0] onu_write_data_reg;
  (* keep *) reg [1:0] tune_write_strobe_reg;
  (* keep *) reg [WORD_W-1:0] tune_write_data_reg;
  (* keep *) reg [1:0] port_write_strobe_reg;
  (* keep *) reg [WORD_W-1:0] port_write_data_reg;

  reg [1:0] force_tail_reg;
  reg commit_tail_reg;  // completion cycle of a checked COMMIT write

  // ADDRESS DECODE
  wire [ADDR_W-1:0] address = {word_address, 2'b00};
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
  wire protect_region = address[15:4] == 12'h007;  // 0x0070 to 0x007F
  wire switch_frame_address = address[15:2] == 14'h0020;  // 0x0080

  wire error_mapped = error_region && ({26'd0, address[7:2]} < EVENT_COUNT);
  wire ledger_mapped = ledger_region && ({27'd0, address[8:4]} < FH_ALLOCS);
  wire stats_mapped = stats_region && ({23'd0, address[13:5]} < ALLOCS) && (address[4:2] < 3'd6);
  wire load_mapped = (load_region && ({30'd0, address[5:4]} < WAVELENGTHS)) | load_frame_address;
  wire counter_mapped = error_mapped | ledger_mapped | histogram_region | stats_mapped |
      load_mapped;
  wire alloc_mapped = alloc_region && ({23'd0, address[12:4]} < ALLOCS) && (address[3:2] != 2'd3);

  wire control_mapped = control_region & CONTROL_MAPPED[control_offset];
  wire control_writable = CONTROL_WRITABLE[control_offset];

  // CONTROL AND PROTECTION REGISTERS
  wire protect_mapped = protect_region | switch_frame_address;
  wire protect_writable = protect_region & (address[3:2] != REG_PROTECT_STATUS);
  wire [DATA_W-1:0] control_data;
  wire [DATA_W-1:0] protect_data;

  dsc_regs_control #(
      .ONUS(ONUS),
      .ALLOCS(ALLOCS),
      .FH_ALLOCS(FH_ALLOCS),
      .MAX_SPLITS(MAX_SPLITS),
      .LOOKAHEAD(LOOKAHEAD),
      .MAX_RECORDS(MAX_RECORDS),
      .REPORT_DEPTH(REPORT_DEPTH),
      .OUTCOME_FRAMES(OUTCOME_FRAMES),
      .WAVELENGTHS(WAVELENGTHS),
      .REASONS(REASONS),
      .IRQ_BITS(IRQ_BITS)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .clear_bits(s_apb_pwdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]),
      .irq(irq),
      .init_done(init_done),
      .running(running),
      .build_busy(build_busy),
      .current_frame(current_frame),
      .tod_offset(tod_offset),
      .build_cycles_last(build_cycles_last),
      .build_cycles_max(build_cycles_max),
      .event_pulse(event_pulse),
      .commit_frame(commit_frame),
      .pending(pending),
      .refused(refused),
      .reasons(reasons),
      .epoch(epoch),
      .commit_refused(commit_refused),
      .switch_apply(switch_apply),
      .switch_event(switch_event),
      .read_address(read_address_reg),
      .control_data(control_data),
      .protect_data(protect_data),
      .control_write(control_write_reg),
      .protect_write(protect_write_reg),
      .write_address(write_address_reg),
      .write_strobe(write_strobe_reg),
      .write_data(write_data_reg),
      .ctrl_enable(ctrl_enable),
      .ctrl_clear_counters(ctrl_clear_counters),
      .cfg_tod_threshold(cfg_tod_threshold),
      .protect_status(protect_status),
      .protect_switch_frame(protect_switch_frame),
      .auto_enable(auto_enable),
      .hold_off(hold_off),
      .force_write(force_write),
      .force_port(force_port),
      .force_frame(force_frame)
  );

  // READ MULTIPLEXER
  // The address and the one-hot source select are registered in the setup
  // cycle, so no table multiplexer starts at the port. An empty select is an
  // unmapped read.
  wire [SOURCES-1:0] read_hit = {source_hit, protect_mapped, control_mapped};
  wire [SOURCES*DATA_W-1:0] read_views = {source_data, protect_data, control_data};

  integer source;
  reg [DATA_W-1:0] read_view;

  always @* begin
    read_view = 32'd0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      read_view = read_view | (read_views[source*DATA_W+:DATA_W] &
          {DATA_W{read_select_reg[source]}});
    end
  end

  // ACCESS DISPATCH
  // Every access is decided in the first cycle it is seen, which is the setup phase
  // except after a reset in mid-access. A register or flop-table write then finishes
  // in the next cycle with no wait state and takes effect at that edge. A register,
  // flop-table or unmapped read takes one wait state, in which its source is read.
  wire access_start = (apb_state_reg == AP_IDLE) & s_apb_psel & init_done;
  wire commit_write = control_mapped & (control_offset == REG_COMMIT) & s_apb_pwrite;
  wire table_hit = |source_hit;

  reg [2:0] dispatch_state;
  reg dispatch_error;
  reg dispatch_control_write;
  reg dispatch_config_write;
  reg dispatch_protect_write;

  always @* begin
    dispatch_state = AP_DONE;
    dispatch_error = 1'b0;
    dispatch_control_write = 1'b0;
    dispatch_config_write = 1'b0;
    dispatch_protect_write = 1'b0;
    if (!s_apb_pwrite) begin
      if (alloc_mapped) begin
        dispatch_state = AP_ALLOC;
      end else if (counter_mapped) begin
        dispatch_state = AP_READOUT;
      end else begin
        dispatch_state = AP_READ;
      end
    end else if (control_mapped) begin
      if (!control_writable) begin
        dispatch_error = 1'b1;
      end else if (control_offset == REG_COMMIT) begin
        if (pending) begin
          dispatch_error = 1'b1;
        end else begin
          dispatch_state = AP_CHECK;
        end
      end else begin
        dispatch_control_write = 1'b1;
      end
    end else if (protect_mapped) begin
      if (!protect_writable) begin
        dispatch_error = 1'b1;
      end else begin
        dispatch_protect_write = 1'b1;
      end
    end else if (table_hit) begin
      if (pending) begin
        dispatch_error = 1'b1;
      end else begin
        dispatch_config_write = 1'b1;
      end
    end else if (alloc_mapped) begin
      if (pending) begin
        dispatch_error = 1'b1;
      end else begin
        dispatch_state = AP_ALLOC;
      end
    end else begin
      // Counters are read-only
      dispatch_error = 1'b1;
    end
  end

  // The write word and its strobes are kept apart, and each table applies the
  // strobes to its own entry. The write path then holds no read multiplexer.
  wire [DATA_W-1:0] commit_merged = (commit_frame & ~byte_mask) | (s_apb_pwdata & byte_mask);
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
      protect_write_reg <= 1'b0;
      write_address_reg <= {(ADDR_W - 2) {1'b0}};
      read_address_reg <= {(ADDR_W - 2) {1'b0}};
      read_select_reg <= {SOURCES{1'b0}};
      write_strobe_reg <= {STRB_W{1'b0}};
      write_data_reg <= 32'd0;
      onu_write_strobe_reg <= {STRB_W{1'b0}};
      onu_write_data_reg <= 32'd0;
      tune_write_strobe_reg <= 2'd0;
      tune_write_data_reg <= {WORD_W{1'b0}};
      port_write_strobe_reg <= 2'd0;
      port_write_data_reg <= {WORD_W{1'b0}};
    end else begin
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      readout_request_reg <= 1'b0;
      check_start_reg <= 1'b0;
      control_write_reg <= 1'b0;
      config_write_reg <= 1'b0;
      protect_write_reg <= 1'b0;
      case (apb_state_reg)
        AP_IDLE: begin
          if (access_start) begin
            apb_state_reg <= dispatch_state;
            pready_reg <= dispatch_state == AP_DONE;
            pslverr_reg <= dispatch_error;
            prdata_reg <= 32'd0;
            readout_request_reg <= dispatch_state == AP_READOUT;
            readout_address_reg <= address;
            readout_ledger_reg <= ledger_region;
            check_start_reg <= dispatch_state == AP_CHECK;
            commit_value_reg <= commit_merged;
            control_write_reg <= dispatch_control_write;
            config_write_reg <= dispatch_config_write;
            protect_write_reg <= dispatch_protect_write;
            write_address_reg <= address[ADDR_W-1:2];
            write_strobe_reg <= s_apb_pstrb;
            write_data_reg <= s_apb_pwdata;
            onu_write_strobe_reg <= s_apb_pstrb;
            onu_write_data_reg <= s_apb_pwdata;
            tune_write_strobe_reg <= s_apb_pstrb[1:0];
            tune_write_data_reg <= s_apb_pwdata[WORD_W-1:0];
            port_write_strobe_reg <= s_apb_pstrb[1:0];
            port_write_data_reg <= s_apb_pwdata[WORD_W-1:0];
            // Loaded by reads alone, so the read views and the write selects are
            // driven by flops of their own
            if (!s_apb_pwrite) begin
              read_address_reg <= address[ADDR_W-1:2];
              read_select_reg  <= read_hit;
            end
          end
        end
        AP_READ: begin
          apb_state_reg <= AP_DONE;
          pready_reg <= 1'b1;
          pslverr_reg <= ~|read_select_reg;
          prdata_reg <= read_view;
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

  // A build start also waits two cycles past a FORCE write, so the switch
  // control has applied the command before it takes a decision.
  always @(posedge clk) begin
    if (!rst_n) begin
      force_tail_reg <= 2'd0;
    end else begin
      force_tail_reg <= {force_tail_reg[0], force_write};
    end
  end

  wire force_setup = (apb_state_reg == AP_IDLE) & s_apb_psel & s_apb_pwrite & protect_region &
      (address[3:2] == REG_FORCE);
  assign force_hold = force_setup | force_write | (|force_tail_reg);

  // SWITCH HANDSHAKE
  // A COMMIT write is seen from its setup phase, so the switch decision and the
  // grant never fall inside its wait states. The hold also covers the cycle that
  // completes the write, so a build decided next to it always follows the
  // status that the write leaves.
  assign commit_checked = (apb_state_reg == AP_CHECK) & check_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_tail_reg <= 1'b0;
    end else begin
      commit_tail_reg <= commit_checked;
    end
  end

  assign commit_hold = (apb_state_reg == AP_CHECK) | commit_tail_reg |
      ((apb_state_reg == AP_IDLE) & s_apb_psel & commit_write);
  assign alloc_request = apb_state_reg == AP_ALLOC;

  // OUTPUTS
  assign s_apb_prdata = prdata_reg;
  // PREADY is gated with the reset, which clears the register only at the end
  // of the first reset cycle.
  assign s_apb_pready = rst_n & pready_reg;
  assign s_apb_pslverr = rst_n & pslverr_reg;
  assign read_address = read_address_reg;
  assign readout_request = readout_request_reg;
  assign readout_address = readout_address_reg;
  assign check_start = check_start_reg;
  assign commit_value = commit_value_reg;
  assign config_write = config_write_reg;
  assign write_address = write_address_reg;
  assign write_strobe = write_strobe_reg;
  assign write_data = write_data_reg;
  assign onu_write_strobe = onu_write_strobe_reg;
  assign onu_write_data = onu_write_data_reg;
  assign tune_write_strobe = tune_write_strobe_reg;
  assign tune_write_data = tune_write_data_reg;
  assign port_write_strobe = port_write_strobe_reg;
  assign port_write_data = port_write_data_reg;

endmodule
