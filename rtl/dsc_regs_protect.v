// Protection switch control: fault counts, automatic and forced requests, the port decision.

`include "dsc_widths.vh"

module dsc_regs_protect #(
    parameter integer STROBE_LATENCY = 1  // cycles from frame_start to strobe_event here
) (
    input wire clk,
    input wire rst_n,
    input wire running,

    // Strobes and fault levels
    input wire       strobe_event,
    input wire [1:0] fault_sync,

    // PROTECT_CTRL
    input wire                       auto_enable,
    input wire [`DSC_HOLD_OFF_W-1:0] hold_off,

    // FORCE write and its late check
    input wire                    force_write,
    input wire                    force_port,
    input wire [`DSC_FRAME_W-1:0] force_frame,
    input wire                    build_seen,
    input wire [`DSC_FRAME_W-1:0] latest_build_frame,

    // Build start
    input  wire                    build_request,  // decide_frame holds its frame
    input  wire [`DSC_FRAME_W-1:0] current_frame,
    input  wire                    decide,
    input  wire [`DSC_FRAME_W-1:0] decide_frame,
    output wire                    switch_port,
    input  wire                    apply_switch,
    output wire                    active_port,
    output wire                    build_port,

    // Events
    output wire force_refused,
    output wire switch_event,

    // PROTECT_STATUS and SWITCH_FRAME
    output wire                    force_pending,
    output wire                    force_pending_port,
    output wire                    force_refused_status,
    output wire [             1:0] last_cause,
    output wire [`DSC_FRAME_W-1:0] switch_frame,
    output wire [             1:0] fault_level
);

  `include "dsc_defs.vh"

  localparam integer PORTS = 2;
  localparam integer SYNC_STAGES = 2;

  // The synchronizer gives the level of SYNC_STAGES cycles ago and the strobe
  // reaches this unit STROBE_LATENCY cycles after frame_start, so the levels
  // wait SAMPLE_DELAY more cycles to give each strobe the input of SYNC_DEPTH
  // cycles before its frame_start.
  localparam integer SAMPLE_DELAY = SYNC_DEPTH + STROBE_LATENCY - SYNC_STAGES;
  localparam [FAULT_COUNT_W-1:0] COUNT_FULL = {FAULT_COUNT_W{1'b1}};
  localparam [FAULT_COUNT_W-1:0] COUNT_ONE = 1;

  // FAULT SAMPLE ALIGNMENT
  wire [PORTS*(SAMPLE_DELAY+1)-1:0] fault_chain;

  assign fault_chain[PORTS-1:0] = fault_sync;

  genvar stage;
  generate
    for (stage = 0; stage < SAMPLE_DELAY; stage = stage + 1) begin : g_delay
      reg [PORTS-1:0] level_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          level_reg <= {PORTS{1'b0}};
        end else begin
          level_reg <= fault_chain[stage*PORTS+:PORTS];
        end
      end

      assign fault_chain[(stage+1)*PORTS+:PORTS] = level_reg;
    end
  endgenerate

  wire    [              PORTS-1:0] fault_sample = fault_chain[SAMPLE_DELAY*PORTS+:PORTS];

  // STATE
  reg     [PORTS*FAULT_COUNT_W-1:0] fault_count_reg;
  reg                               auto_request_reg;
  reg                               force_pending_reg;
  reg                               force_port_reg;
  reg     [            FRAME_W-1:0] force_frame_reg;
  reg                               force_refused_status_reg;
  reg                               force_refused_reg;
  reg                               active_port_reg;
  reg                               switch_port_reg;  // decided, waiting for apply_switch
  reg     [                    1:0] decided_cause_reg;
  reg     [            FRAME_W-1:0] decided_frame_reg;
  reg                               switch_event_reg;
  reg     [                    1:0] last_cause_reg;
  reg     [            FRAME_W-1:0] switch_frame_reg;
  reg                               own_strobe_reg;  // the requested build's frame is current

  // FAULT COUNTS
  reg     [PORTS*FAULT_COUNT_W-1:0] count_next;
  integer                           port;

  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      if (!fault_sample[port]) begin
        count_next[port*FAULT_COUNT_W+:FAULT_COUNT_W] = {FAULT_COUNT_W{1'b0}};
      end else if (fault_count_reg[port*FAULT_COUNT_W+:FAULT_COUNT_W] == COUNT_FULL) begin
        count_next[port*FAULT_COUNT_W+:FAULT_COUNT_W] = COUNT_FULL;
      end else begin
        count_next[port*FAULT_COUNT_W+:FAULT_COUNT_W] =
            fault_count_reg[port*FAULT_COUNT_W+:FAULT_COUNT_W] + COUNT_ONE;
      end
    end
  end

  // PORT OF THE LATEST BUILD STARTED
  // A build has started once it is decided, while active_port follows the
  // configuration switch at apply_switch. A strobe between the two belongs
  // to the new port.
  wire started_port = active_port_reg ^ switch_port_reg;

  // BUILD AFTER ITS OWN STROBE
  // A build whose strobe came while its start was held is sent to the port
  // sampled at that strobe, so it takes neither request. The compare is
  // registered to keep it off the decide path. Its inputs hold still into
  // every decide cycle, because no decide falls in a strobe_event cycle and a
  // request never begins with its own frame current.
  always @(posedge clk) begin
    if (!rst_n) begin
      own_strobe_reg <= 1'b0;
    end else begin
      own_strobe_reg <= build_request & (decide_frame == current_frame);
    end
  end

  wire takes_requests = ~own_strobe_reg;

  // FORCED COMMAND
  // Late unless S is after the latest build: S - F positive as a signed
  // 32-bit difference.
  wire [FRAME_W-1:0] force_lead = force_frame - latest_build_frame;
  wire force_after = ~force_lead[FRAME_W-1] & (force_frame != latest_build_frame);
  wire force_late = running & build_seen & ~force_after;

  // Due when the build's frame is at or after S
  wire [FRAME_W-1:0] decide_lead = decide_frame - force_frame_reg;
  wire force_due = force_pending_reg & ~decide_lead[FRAME_W-1] & takes_requests;

  // The write is applied after the decide, so a command accepted in a decide
  // cycle stays pending.
  always @(posedge clk) begin
    if (!rst_n) begin
      force_pending_reg <= 1'b0;
      force_port_reg <= 1'b0;
      force_frame_reg <= {FRAME_W{1'b0}};
      force_refused_status_reg <= 1'b0;
      force_refused_reg <= 1'b0;
    end else begin
      force_refused_reg <= force_write & force_late;
      if (decide && force_due) begin
        force_pending_reg <= 1'b0;
      end
      if (force_write) begin
        if (force_late) begin
          force_refused_status_reg <= 1'b1;
        end else begin
          force_pending_reg <= 1'b1;
          force_port_reg <= force_port;
          force_frame_reg <= force_frame;
          force_refused_status_reg <= 1'b0;
        end
      end
    end
  end

  // SWITCH DECISION
  // A decided switch is kept until its switch edge, also across a stop, because
  // the register unit runs the steps of a started build to their end and the
  // served bits and delays must switch with the port.
  wire forced_switch = force_due & (force_port_reg != started_port);
  wire auto_taken = auto_request_reg & takes_requests;
  wire switch_now = forced_switch | auto_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_port_reg   <= 1'b0;
      decided_cause_reg <= 2'd0;
      decided_frame_reg <= {FRAME_W{1'b0}};
    end else if (decide) begin
      switch_port_reg   <= switch_now;
      decided_cause_reg <= {forced_switch, auto_taken};
      decided_frame_reg <= decide_frame;
    end else if (apply_switch) begin
      switch_port_reg <= 1'b0;
    end
  end

  // AUTOMATIC REQUEST
  // Worked out for either port and picked last, so that a build decided in
  // the strobe's own cycle adds only a select to the path.
  wire due_on_port0 = auto_enable & ~fault_sample[1] &
      (count_next[0+:FAULT_COUNT_W] > {1'b0, hold_off});
  wire due_on_port1 = auto_enable & ~fault_sample[0] &
      (count_next[FAULT_COUNT_W+:FAULT_COUNT_W] > {1'b0, hold_off});
  wire strobe_port = started_port ^ (decide & switch_now);
  wire auto_due = strobe_port ? due_on_port1 : due_on_port0;

  // A strobe's request replaces the one before. A decide in the same cycle
  // belongs to a build started before that strobe, so it takes the old
  // request and leaves the new one for the next build.
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_count_reg  <= {PORTS * FAULT_COUNT_W{1'b0}};
      auto_request_reg <= 1'b0;
    end else if (strobe_event) begin
      fault_count_reg  <= count_next;
      auto_request_reg <= auto_due;
    end else if (!running) begin
      fault_count_reg  <= {PORTS * FAULT_COUNT_W{1'b0}};
      auto_request_reg <= 1'b0;
    end else if (decide && takes_requests) begin
      auto_request_reg <= 1'b0;
    end
  end

  // ACTIVE PORT AND STATUS
  wire switch_apply = apply_switch & switch_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_port_reg  <= 1'b0;
      switch_event_reg <= 1'b0;
      last_cause_reg   <= 2'd0;
      switch_frame_reg <= {FRAME_W{1'b0}};
    end else begin
      switch_event_reg <= switch_apply;
      if (switch_apply) begin
        active_port_reg  <= ~active_port_reg;
        last_cause_reg   <= decided_cause_reg;
        switch_frame_reg <= decided_frame_reg;
      end
    end
  end

  // OUTPUTS
  assign switch_port          = switch_port_reg;
  assign active_port          = active_port_reg;
  assign build_port           = started_port;
  assign force_refused        = force_refused_reg;
  assign switch_event         = switch_event_reg;
  assign force_pending        = force_pending_reg;
  assign force_pending_port   = force_port_reg;
  assign force_refused_status = force_refused_status_reg;
  assign last_cause           = last_cause_reg;
  assign switch_frame         = switch_frame_reg;
  assign fault_level          = fault_sync;

endmodule
