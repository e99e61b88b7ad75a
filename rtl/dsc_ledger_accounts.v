// Regrant ledger accounts: byte counts and backlog per fronthaul entry, and the regrant within its bound.

`include "dsc_widths.vh"
`include "dsc_ledger_widths.vh"

module dsc_ledger_accounts #(
    parameter integer FH_ALLOCS  = 32,
    parameter integer RUN_COPIES = 4
) (
    input wire clk,
    input wire rst_n,

    // Run, build start and flushes
    input  wire [RUN_COPIES-1:0] running,           // copies, one per group of entries
    input  wire                  build_start,
    input  wire [ FH_ALLOCS-1:0] generation_flush,
    input  wire                  backlog_flush,
    output wire                  accounts_busy,     // a flush or a regrant in this cycle

    input wire [FH_ALLOCS*`DSC_REGRANT_W-1:0] cfg_fh_regrant_bound,

    // Reports and bank flushes, registered with their one-hot entry
    input wire [          FH_ALLOCS-1:0] report_select,
    input wire [`DSC_REPORT_BYTES_W-1:0] report_bytes,
    input wire [          FH_ALLOCS-1:0] bank_flush_select,
    input wire [       `DSC_BYTES_W-1:0] bank_flush_bytes,

    // Outcome credits and closures
    input wire                                 delivered_valid,
    input wire [                FH_ALLOCS-1:0] delivered_select,
    input wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] delivered_bytes,
    input wire                                 closed_valid,
    input wire [`DSC_LEDGER_FRAME_BYTES_W-1:0] closed_bytes,
    input wire                                 closed_flush,

    // List steps, from the exposure and the control
    input wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] exposure_backlog,
    input wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] exposure_flush,
    input wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] control_backlog,
    input wire [FH_ALLOCS*`DSC_LEDGER_FRAME_BYTES_W-1:0] control_flush,

    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] regrant_bytes,

    // Counts and places, entry 0 in the low bits
    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] reported_flat,
    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] delivered_flat,
    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] flushed_bank_flat,
    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] flushed_own_flat,
    output wire [FH_ALLOCS*`DSC_BYTES_W-1:0] backlog_flat,
    output wire [FH_ALLOCS*2*`DSC_LEDGER_FRAME_BYTES_W-1:0] moving_flat,  // to the backlog, then to the flushed count
    output wire [FH_ALLOCS*2*`DSC_LEDGER_FRAME_BYTES_W-1:0] closing_flat
);

  `include "dsc_defs.vh"

  // SIZES
  localparam integer FRAME_BYTES_W = `DSC_LEDGER_FRAME_BYTES_W;
  localparam integer HALF_W = BYTES_W / 2;

  genvar gi;

  // ACCOUNTS PER ENTRY
  // List steps and outcome closures are registered with their target before
  // the accounts add them, so every account adds registered operands only.
  // A generation flush acts on the backlog two cycles after its pulse, and
  // the backlog flush at the end of a stop one cycle after its pulse. List
  // steps wait in the cycle before the flush acts, and the time base keeps a
  // flush at least five cycles after the last outcome, so nothing is on its
  // way to the backlog when the flush acts. The generation flush is
  // registered once ahead of the wait to keep cfg_fh_flush off the list steps.

  // REGRANT STAGES
  // A regrant registers the backlog less the bound in the cycle after
  // build_start and writes both in the cycle after that. List steps wait in
  // the build_start cycle and the next, so the backlog does not move between
  // the two. The bound is read from a copy one cycle late, which holds the
  // new bound by then because the buses change only with switch_grant.
  reg [FH_ALLOCS*REGRANT_W-1:0] bound_reg;
  reg regrant_start_reg;
  reg [FH_ALLOCS-1:0] flush_pulse_reg;
  reg flush_wait_reg;

  always @(posedge clk) begin
    bound_reg <= cfg_fh_regrant_bound;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      regrant_start_reg <= 1'b0;
      flush_pulse_reg   <= {FH_ALLOCS{1'b0}};
      flush_wait_reg    <= 1'b0;
    end else begin
      regrant_start_reg <= build_start;
      flush_pulse_reg   <= generation_flush;
      flush_wait_reg    <= |generation_flush;
    end
  end

  assign accounts_busy = flush_wait_reg | build_start | regrant_start_reg;

  // Reports, bank flushes and credits each reach one entry a cycle at most,
  // so each of these counts has one adder. The entry's count is read through
  // an AND-OR tree under its one-hot select and the sum is written back in
  // the same cycle.
  reg [BYTES_W-1:0] reported_picked;
  reg [BYTES_W-1:0] flushed_bank_picked;
  reg [BYTES_W-1:0] delivered_picked;
  integer e;

  always @* begin
    reported_picked     = {BYTES_W{1'b0}};
    flushed_bank_picked = {BYTES_W{1'b0}};
    delivered_picked    = {BYTES_W{1'b0}};
    for (e = 0; e < FH_ALLOCS; e = e + 1) begin
      reported_picked = reported_picked |
          (reported_flat[e*BYTES_W+:BYTES_W] & {BYTES_W{report_select[e]}});
      flushed_bank_picked = flushed_bank_picked |
          (flushed_bank_flat[e*BYTES_W+:BYTES_W] & {BYTES_W{bank_flush_select[e]}});
      delivered_picked = delivered_picked |
          (delivered_flat[e*BYTES_W+:BYTES_W] & {BYTES_W{delivered_select[e]}});
    end
  end

  wire [BYTES_W-1:0] reported_sum = reported_picked +
      {{(BYTES_W - REPORT_BYTES_W) {1'b0}}, report_bytes};
  wire [BYTES_W-1:0] flushed_bank_sum = flushed_bank_picked + bank_flush_bytes;
  wire [BYTES_W-1:0] delivered_sum = delivered_picked +
      {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, delivered_bytes};

  generate
    for (gi = 0; gi < FH_ALLOCS; gi = gi + 1) begin : account
      reg [BYTES_W-1:0] reported_reg;
      reg [BYTES_W-1:0] delivered_reg;
      reg [BYTES_W-1:0] flushed_bank_reg;
      reg [BYTES_W-1:0] flushed_own_reg;
      reg [BYTES_W-1:0] backlog_reg;
      reg [BYTES_W-1:0] regrant_reg;

      reg [FRAME_BYTES_W-1:0] move_backlog_reg;
      reg [FRAME_BYTES_W-1:0] move_flush_reg;
      reg [FRAME_BYTES_W-1:0] closure_backlog_reg;
      reg [FRAME_BYTES_W-1:0] closure_flush_reg;
      reg flush_act_reg;
      (* keep *) reg [1:0] flush_own_act_reg;  // copies for the two halves of the flushed count
      (* keep *) reg regrant_write_reg;  // a copy per entry
      reg regrant_go_reg;  // not flushed in the first regrant cycle
      reg [BYTES_W-1:0] beyond_reg;
      (* keep *) reg under_backlog_reg;
      (* keep *) reg under_regrant_reg;

      wire report_hit = report_select[gi];
      wire bank_hit = bank_flush_select[gi];
      wire delivered_hit = delivered_valid && delivered_select[gi];
      wire closed_hit = closed_valid && delivered_select[gi];

      // A list step moves an entry's bytes one way only. While the block is
      // stopped nothing reaches the backlog, so those bytes are flushed.
      wire [FRAME_BYTES_W-1:0] list_backlog =
          exposure_backlog[gi*FRAME_BYTES_W+:FRAME_BYTES_W] |
          control_backlog[gi*FRAME_BYTES_W+:FRAME_BYTES_W];
      wire [FRAME_BYTES_W-1:0] list_flush =
          exposure_flush[gi*FRAME_BYTES_W+:FRAME_BYTES_W] |
          control_flush[gi*FRAME_BYTES_W+:FRAME_BYTES_W];
      wire running_here = running[gi*RUN_COPIES/FH_ALLOCS];
      wire closure_to_flush = closed_flush || !running_here;

      // moves and closures, registered by target
      always @(posedge clk) begin
        if (!rst_n) begin
          move_backlog_reg    <= {FRAME_BYTES_W{1'b0}};
          move_flush_reg      <= {FRAME_BYTES_W{1'b0}};
          closure_backlog_reg <= {FRAME_BYTES_W{1'b0}};
          closure_flush_reg   <= {FRAME_BYTES_W{1'b0}};
          flush_act_reg       <= 1'b0;
          flush_own_act_reg   <= 2'b00;
        end else begin
          move_backlog_reg <= running_here ? list_backlog : {FRAME_BYTES_W{1'b0}};
          move_flush_reg <= list_flush | (running_here ? {FRAME_BYTES_W{1'b0}} : list_backlog);
          closure_backlog_reg <= (closed_hit && !closure_to_flush) ? closed_bytes :
              {FRAME_BYTES_W{1'b0}};
          closure_flush_reg <= (closed_hit && closure_to_flush) ? closed_bytes :
              {FRAME_BYTES_W{1'b0}};
          flush_act_reg <= flush_pulse_reg[gi] | backlog_flush;
          flush_own_act_reg <= {2{flush_pulse_reg[gi] | backlog_flush}};
        end
      end

      // List steps wait in the cycle before a flush acts, so the move to the
      // flushed count is empty while the flush acts and the two can be ORed.
      wire [BYTES_W-1:0] flush_addend = {
        backlog_reg[BYTES_W-1:HALF_W] & {(BYTES_W - HALF_W) {flush_own_act_reg[1]}},
        backlog_reg[HALF_W-1:0] & {HALF_W{flush_own_act_reg[0]}}
      } | {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, move_flush_reg};

      // Regrant difference in halves, with the high half formed for both
      // borrows of the low half, which keeps the carry chain short.
      wire [REGRANT_W-1:0] bound = bound_reg[gi*REGRANT_W+:REGRANT_W];
      wire [HALF_W:0] beyond_low = {1'b0, backlog_reg[HALF_W-1:0]} - {1'b0, bound[HALF_W-1:0]};
      wire [HALF_W:0] beyond_high_clear = {1'b0, backlog_reg[BYTES_W-1:HALF_W]} -
          {{(BYTES_W - REGRANT_W + 1) {1'b0}}, bound[REGRANT_W-1:HALF_W]};
      wire [HALF_W:0] beyond_high_borrow = {1'b0, backlog_reg[BYTES_W-1:HALF_W]} +
          {1'b1, {(BYTES_W - REGRANT_W) {1'b1}}, ~bound[REGRANT_W-1:HALF_W]};
      wire [HALF_W:0] beyond_high = beyond_low[HALF_W] ? beyond_high_borrow : beyond_high_clear;
      wire [BYTES_W:0] beyond_bound = {beyond_high, beyond_low[HALF_W-1:0]};

      always @(posedge clk) begin
        if (!rst_n) begin
          regrant_write_reg <= 1'b0;
          regrant_go_reg    <= 1'b0;
        end else begin
          regrant_write_reg <= regrant_start_reg;
          regrant_go_reg    <= regrant_start_reg & ~flush_act_reg;
        end
      end

      always @(posedge clk) begin
        beyond_reg        <= beyond_bound[BYTES_W-1:0];
        under_backlog_reg <= beyond_bound[BYTES_W];
        under_regrant_reg <= beyond_bound[BYTES_W];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reported_reg     <= {BYTES_W{1'b0}};
          delivered_reg    <= {BYTES_W{1'b0}};
          flushed_bank_reg <= {BYTES_W{1'b0}};
          flushed_own_reg  <= {BYTES_W{1'b0}};
          backlog_reg      <= {BYTES_W{1'b0}};
          regrant_reg      <= {BYTES_W{1'b0}};
        end else begin
          if (report_hit) begin
            reported_reg <= reported_sum;
          end
          if (bank_hit) begin
            flushed_bank_reg <= flushed_bank_sum;
          end
          if (delivered_hit) begin
            delivered_reg <= delivered_sum;
          end

          // three inputs, so one carry-save level ahead of the adder
          flushed_own_reg <= flushed_own_reg + flush_addend +
              {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, closure_flush_reg};

          if (flush_act_reg) begin
            backlog_reg <= {BYTES_W{1'b0}};
          end else if (regrant_go_reg) begin
            backlog_reg <= under_backlog_reg ? {BYTES_W{1'b0}} : beyond_reg;
          end else begin
            backlog_reg <= backlog_reg + {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, move_backlog_reg} +
                {{(BYTES_W - FRAME_BYTES_W) {1'b0}}, closure_backlog_reg};
          end

          // A flush that acts in either regrant cycle leaves nothing to regrant.
          if (regrant_write_reg) begin
            if (regrant_go_reg && !flush_act_reg) begin
              regrant_reg <= under_regrant_reg ? backlog_reg :
                  {{(BYTES_W - REGRANT_W) {1'b0}}, bound};
            end else begin
              regrant_reg <= {BYTES_W{1'b0}};
            end
          end
        end
      end

      assign reported_flat[gi*BYTES_W+:BYTES_W] = reported_reg;
      assign delivered_flat[gi*BYTES_W+:BYTES_W] = delivered_reg;
      assign flushed_bank_flat[gi*BYTES_W+:BYTES_W] = flushed_bank_reg;
      assign flushed_own_flat[gi*BYTES_W+:BYTES_W] = flushed_own_reg;
      assign backlog_flat[gi*BYTES_W+:BYTES_W] = backlog_reg;
      assign moving_flat[gi*2*FRAME_BYTES_W+:2*FRAME_BYTES_W] = {move_flush_reg, move_backlog_reg};
      assign closing_flat[gi*2*FRAME_BYTES_W+:2*FRAME_BYTES_W] = {
        closure_flush_reg, closure_backlog_reg
      };
      assign regrant_bytes[gi*BYTES_W+:BYTES_W] = regrant_reg;
    end
  endgenerate

endmodule
