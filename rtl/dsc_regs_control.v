// Control and protection registers of the register unit, their read views and the interrupt status.

`include "dsc_widths.vh"

module dsc_regs_control #(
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
    parameter integer IRQ_BITS = 14
) (
    clk,
    rst_n,
    clear_bits,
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
    read_address,
    control_data,
    protect_data,
    control_write,
    protect_write,
    write_address,
    write_strobe,
    write_data,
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

  // READ-ONLY VALUES
  localparam [DATA_W-1:0] ID_VALUE = 32'h4453_4331;
  localparam [DATA_W-1:0] PARAM0_VALUE = ALLOCS * 65536 + ONUS;
  localparam [DATA_W-1:0] PARAM1_VALUE = OUTCOME_FRAMES * 16777216 + LOOKAHEAD * 65536 +
      MAX_SPLITS * 256 + FH_ALLOCS;
  localparam [DATA_W-1:0] PARAM2_VALUE = REPORT_DEPTH * 65536 + MAX_RECORDS;
  localparam [DATA_W-1:0] PARAM3_VALUE = WAVELENGTHS;

  // IRQ STATUS BITS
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
  localparam integer IRQ_SWITCH = 13;

  input wire clk;
  input wire rst_n;

  // Interrupt status
  input wire [IRQ_BITS-1:0] clear_bits;  // PWDATA under PSTRB in the access phase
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

  // Commit status
  input wire [FRAME_W-1:0] commit_frame;
  input wire pending;
  input wire refused;
  input wire [REASONS-1:0] reasons;
  input wire [EPOCH_W-1:0] epoch;
  input wire commit_refused;
  input wire switch_apply;  // a commit is switched in
  input wire switch_event;

  // Read views
  input wire [ADDR_W-1:2] read_address;  // registered word address of a read
  output reg [DATA_W-1:0] control_data;
  output reg [DATA_W-1:0] protect_data;

  // Register writes, registered in the setup cycle
  input wire control_write;
  input wire protect_write;
  input wire [ADDR_W-1:2] write_address;
  input wire [STRB_W-1:0] write_strobe;
  input wire [DATA_W-1:0] write_data;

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
  reg ctrl_enable_reg;
  reg clear_counters_reg;
  reg [TOD_W-1:0] tod_threshold_reg;
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg auto_enable_reg;
  reg [HOLD_OFF_W-1:0] hold_off_reg;
  reg [FRAME_W-1:0] force_frame_reg;
  reg force_port_reg;  // last PORT written to FORCE

  // CONTROL READ VIEW
  wire [3:0] read_offset = read_address[5:2];

  always @* begin
    case (read_offset)
      REG_ID: control_data = ID_VALUE;
      REG_PARAM0: control_data = PARAM0_VALUE;
      REG_PARAM1: control_data = PARAM1_VALUE;
      REG_PARAM2: control_data = PARAM2_VALUE;
      REG_CTRL: control_data = {31'd0, ctrl_enable_reg};
      REG_STATUS: control_data = {29'd0, build_busy, running, init_done};
      REG_COMMIT: control_data = commit_frame;
      REG_COMMIT_STATUS: control_data = {epoch, reasons, 6'd0, refused, pending};
      REG_CURRENT_FRAME: control_data = current_frame;
      REG_TOD_OFFSET: control_data = tod_offset;
      REG_TOD_THRESHOLD: control_data = tod_threshold_reg;
      REG_BUILD_CYCLES: control_data = {build_cycles_max, build_cycles_last};
      REG_IRQ_STATUS: control_data = {{(32 - IRQ_BITS) {1'b0}}, irq_status_reg};
      REG_IRQ_ENABLE: control_data = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_reg};
      REG_PARAM3: control_data = PARAM3_VALUE;
      default: control_data = 32'd0;
    endcase
  end

  // PROTECTION READ VIEW
  wire read_switch_frame = read_address[7];  // 0x0080, the only protection word with bit 7 set

  always @* begin
    if (read_switch_frame) begin
      protect_data = protect_switch_frame;
    end else begin
      case (read_address[3:2])
        REG_PROTECT_CTRL: protect_data = {16'd0, hold_off_reg, 7'd0, auto_enable_reg};
        REG_FORCE_FRAME: protect_data = force_frame_reg;
        REG_FORCE: protect_data = {31'd0, force_port_reg};
        default: protect_data = protect_status;
      endcase
    end
  end

  // CONTROL REGISTERS
  wire [3:0] write_offset = write_address[5:2];
  reg [IRQ_BITS-1:0] irq_set;
  wire [IRQ_BITS-1:0] irq_clear = (control_write && write_offset == REG_IRQ_STATUS) ?
      clear_bits : {IRQ_BITS{1'b0}};

  always @* begin
    irq_set = {IRQ_BITS{1'b0}};
    irq_set[IRQ_ADV_DROP] = event_pulse[EV_ADV_MALFORMED] | event_pulse[EV_ADV_UNKNOWN] |
        event_pulse[EV_ADV_ONU_MISMATCH] | event_pulse[EV_ADV_ONU_INACTIVE] |
        event_pulse[EV_ADV_OUT_OF_WINDOW] | event_pulse[EV_ADV_BANK_FULL];
    irq_set[IRQ_ADV_LATE] = event_pulse[EV_ADV_LATE];
    irq_set[IRQ_STS_DROP] = event_pulse[EV_STS_MALFORMED] | event_pulse[EV_STS_UNKNOWN] |
        event_pulse[EV_STS_STALE] | event_pulse[EV_OUT_DUPLICATE] | event_pulse[EV_OUT_STALE] |
        event_pulse[EV_OUT_UNKNOWN] | event_pulse[EV_OUT_TIMEOUT] | event_pulse[EV_STS_WRONG_PORT];
    irq_set[IRQ_COLLISION] = event_pulse[EV_COLLISION];
    irq_set[IRQ_DEADLINE_MISS] = event_pulse[EV_DEADLINE_MISS];
    irq_set[IRQ_RECORD_CAP] = event_pulse[EV_RECORD_CAP];
    irq_set[IRQ_COMMIT_REFUSED] = event_pulse[EV_COMMIT_REFUSED] | commit_refused;
    irq_set[IRQ_RESYNC] = event_pulse[EV_RESYNC];
    irq_set[IRQ_TOD_ALARM] = event_pulse[EV_TOD_ALARM];
    irq_set[IRQ_COMMIT_DONE] = switch_apply;
    irq_set[IRQ_STROBE_EARLY] = event_pulse[EV_STROBE_EARLY];
    irq_set[IRQ_IDLE_DROP] = event_pulse[EV_IDLE_DROP];
    irq_set[IRQ_BLACKOUT_DROP] = event_pulse[EV_BLACKOUT_DROP];
    irq_set[IRQ_SWITCH] = event_pulse[EV_SWITCH] | switch_event;
  end

  // BYTE LANES
  function [DATA_W-1:0] merge_lanes;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer lane;
    begin
      merge_lanes = old_value;
      for (lane = 0; lane < STRB_W; lane = lane + 1) begin
        if (strobe[lane]) begin
          merge_lanes[lane*8+:8] = new_value[lane*8+:8];
        end
      end
    end
  endfunction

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
      if (control_write) begin
        case (write_offset)
          REG_CTRL: begin
            if (write_strobe[0]) begin
              ctrl_enable_reg <= write_data[0];
              clear_counters_reg <= write_data[1];
            end
          end
          REG_TOD_THRESHOLD: begin
            tod_threshold_reg <= merge_lanes(tod_threshold_reg, write_data, write_strobe);
          end
          REG_IRQ_ENABLE: begin
            if (write_strobe[0]) begin
              irq_enable_reg[7:0] <= write_data[7:0];
            end
            if (write_strobe[1]) begin
              irq_enable_reg[IRQ_BITS-1:8] <= write_data[IRQ_BITS-1:8];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // PROTECTION REGISTERS
  wire [1:0] protect_offset = write_address[3:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      auto_enable_reg <= 1'b0;
      hold_off_reg <= {HOLD_OFF_W{1'b0}};
      force_frame_reg <= {FRAME_W{1'b0}};
      force_port_reg <= 1'b0;
    end else if (protect_write) begin
      case (protect_offset)
        REG_PROTECT_CTRL: begin
          if (write_strobe[0]) begin
            auto_enable_reg <= write_data[0];
          end
          if (write_strobe[1]) begin
            hold_off_reg <= write_data[15:8];
          end
        end
        REG_FORCE_FRAME: begin
          force_frame_reg <= merge_lanes(force_frame_reg, write_data, write_strobe);
        end
        REG_FORCE: begin
          if (write_strobe[0]) begin
            force_port_reg <= write_data[0];
          end
        end
        default: ;
      endcase
    end
  end

  // The command carries PORT as merged by this write, so a write with lane 0
  // off issues the last port again.
  assign force_write = protect_write & (protect_offset == REG_FORCE);
  assign force_port = write_strobe[0] ? write_data[0] : force_port_reg;

  // OUTPUTS
  assign irq = |(irq_status_reg & irq_enable_reg);
  assign ctrl_enable = ctrl_enable_reg;
  assign ctrl_clear_counters = clear_counters_reg;
  assign cfg_tod_threshold = tod_threshold_reg;
  assign auto_enable = auto_enable_reg;
  assign hold_off = hold_off_reg;
  assign force_frame = force_frame_reg;

  // The region decode of the access sequence selects these views and writes
  wire unused_address = &{
    1'b0, read_address[ADDR_W-1:8], read_address[6], write_address[ADDR_W-1:6]
  };

endmodule
