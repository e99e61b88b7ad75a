// Commit status and the switch handshake with the time base and the switch control.

`include "dsc_widths.vh"

module dsc_regs_switch #(
    parameter integer REASONS = 8
) (
    clk,
    rst_n,
    running,
    switch_request,
    switch_frame,
    switch_grant,
    strobe_event,
    commit_hold,
    force_hold,
    commit_checked,
    commit_value,
    check_reasons,
    copy_done,
    commit_frame,
    pending,
    refused,
    reasons,
    refused_event,
    epoch,
    copy_start,
    apply_next,
    serving_request,
    grant_without_switch,
    latest_build_frame,
    latest_build_valid,
    decide,
    decide_frame,
    switch_port,
    commit_switch,
    commit_apply,
    apply_switch
);

  `include "dsc_defs.vh"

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
  input wire running;

  // Time base
  input wire switch_request;
  input wire [FRAME_W-1:0] switch_frame;
  output wire switch_grant;
  input wire strobe_event;

  // COMMIT and FORCE accesses, and the commit checks
  input wire commit_hold;
  input wire force_hold;
  input wire commit_checked;
  input wire [FRAME_W-1:0] commit_value;
  input wire [REASONS-1:0] check_reasons;

  // Commit status
  output wire [FRAME_W-1:0] commit_frame;
  output wire pending;
  output wire refused;
  output wire [REASONS-1:0] reasons;
  output wire refused_event;
  output wire [EPOCH_W-1:0] epoch;

  // Switch steps
  input wire copy_done;
  output wire copy_start;
  output wire apply_next;  // high in the cycle before the switch cycle
  output wire serving_request;  // the switch answers a build's request
  output wire grant_without_switch;
  output wire [FRAME_W-1:0] latest_build_frame;
  output wire latest_build_valid;  // a build has started since the block began running

  // Port decision
  output wire decide;
  output wire [FRAME_W-1:0] decide_frame;
  input wire switch_port;  // valid in the cycle after decide
  output wire commit_switch;  // the switch in progress copies a commit
  output wire commit_apply;  // switch cycle of a commit
  output wire apply_switch;  // switch cycle of a port change

  // STATE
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
  reg commit_switch_reg;
  reg port_switch_reg;
  reg switch_grant_reg;
  reg [FRAME_W-1:0] latest_build_frame_reg;
  reg latest_build_valid_reg;
  reg switch_apply_reg;  // high in SW_APPLY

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
      if (commit_checked) begin
        commit_frame_reg <= commit_value;
        refused_reg <= |commit_reasons;
        reasons_reg <= commit_reasons;
        refused_event_reg <= |commit_reasons;
        pending_reg <= ~|commit_reasons;
        immediate_reg <= ~|commit_reasons & ~running;
      end
      // A port switch alone leaves a commit accepted during its steps pending
      if (switch_apply_reg & commit_switch_reg) begin
        pending_reg   <= 1'b0;
        immediate_reg <= 1'b0;
      end
      if (switch_apply_reg) begin
        epoch_reg <= epoch_reg + 1'b1;
      end
    end
  end

  // SWITCH HANDSHAKE
  // The build starts in the cycle its request is taken, where it takes its port
  // decision and becomes the latest started build. A COMMIT or FORCE access that
  // begins later is checked against it, so the steps after that never wait for
  // one. A request is not taken in a strobe_event cycle, because the strobe came
  // first and its port is sampled in that cycle.
  wire start_hold = commit_hold | force_hold;
  wire idle_commit = pending_reg & (immediate_reg | ~running);
  assign decide = (switch_state_reg == SW_IDLE) & ~idle_commit & switch_request &
      ~switch_grant_reg & ~start_hold & ~strobe_event;

  // frame >= C, wrap-safe, from the sign of frame - C taken in two halves
  wire [WORD_W-1:0] switch_high = switch_frame_reg[FRAME_W-1:WORD_W] -
      commit_frame_reg[FRAME_W-1:WORD_W] - {{(WORD_W - 1) {1'b0}}, switch_low_reg[WORD_W]};
  wire switch_due = pending_reg & (immediate_reg | ~switch_high[WORD_W-1]);
  // A grant with nothing switched ends the moves of the previous build
  assign grant_without_switch = (switch_state_reg == SW_COMPARE) & ~switch_due & ~switch_port;
  // A port switch alone copies no Alloc-ID entry
  assign apply_next = (switch_state_reg == SW_COPY) & (copy_done | ~commit_switch_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      switch_state_reg <= SW_IDLE;
      switch_frame_reg <= {FRAME_W{1'b0}};
      switch_low_reg <= {(WORD_W + 1) {1'b0}};
      serving_request_reg <= 1'b0;
      commit_switch_reg <= 1'b0;
      port_switch_reg <= 1'b0;
      switch_grant_reg <= 1'b0;
      latest_build_frame_reg <= {FRAME_W{1'b0}};
      latest_build_valid_reg <= 1'b0;
      switch_apply_reg <= 1'b0;
    end else begin
      switch_grant_reg <= 1'b0;
      switch_apply_reg <= apply_next;
      if (!running) begin
        latest_build_valid_reg <= 1'b0;
      end
      case (switch_state_reg)
        SW_IDLE: begin
          // Nothing reads the configuration while the block is not running
          if (idle_commit) begin
            switch_state_reg <= SW_PREPARE;
            serving_request_reg <= 1'b0;
            commit_switch_reg <= 1'b1;
            port_switch_reg <= 1'b0;
          end else if (decide) begin
            switch_state_reg <= SW_LOW;
            switch_frame_reg <= switch_frame;
            latest_build_frame_reg <= switch_frame;
            latest_build_valid_reg <= 1'b1;
          end
        end
        SW_LOW: begin
          switch_state_reg <= SW_COMPARE;
          switch_low_reg <= {1'b0, switch_frame_reg[WORD_W-1:0]} -
              {1'b0, commit_frame_reg[WORD_W-1:0]};
        end
        SW_COMPARE: begin
          if (switch_due | switch_port) begin
            switch_state_reg <= SW_PREPARE;
            serving_request_reg <= 1'b1;
            commit_switch_reg <= switch_due;
            port_switch_reg <= switch_port;
          end else begin
            switch_state_reg <= SW_IDLE;
            switch_grant_reg <= 1'b1;
          end
        end
        SW_PREPARE: switch_state_reg <= SW_PREPARE_SECOND;
        SW_PREPARE_SECOND: switch_state_reg <= SW_COPY;
        SW_COPY: begin
          if (apply_next) begin
            switch_state_reg <= SW_APPLY;
          end
        end
        default: begin
          // A request that arrives during an immediate switch waits for it and
          // then starts as usual, with its own port decision
          switch_state_reg <= SW_IDLE;
          if (serving_request_reg) begin
            switch_grant_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  // OUTPUTS
  assign switch_grant = switch_grant_reg;
  assign commit_frame = commit_frame_reg;
  assign pending = pending_reg;
  assign refused = refused_reg;
  assign reasons = reasons_reg;
  assign refused_event = refused_event_reg;
  assign epoch = epoch_reg;
  assign copy_start = (switch_state_reg == SW_PREPARE_SECOND) & commit_switch_reg;
  assign serving_request = serving_request_reg;
  assign latest_build_frame = latest_build_frame_reg;
  assign latest_build_valid = latest_build_valid_reg;
  assign decide_frame = switch_frame;
  assign commit_switch = commit_switch_reg;
  assign commit_apply = switch_apply_reg & commit_switch_reg;
  assign apply_switch = switch_apply_reg & port_switch_reg;

endmodule
