module dsc_moves_checker #(
    parameter int MOVES_BOUND = 256
) (
    input logic       clk,
    input logic       rst_n,
    input logic       strobe_event,
    input logic       request_ready,
    input logic       request_go,
    input logic       ledger_settled,
    input logic       reports_idle,
    input logic [1:0] ready_dropped,
    input logic       build_dropped,
    input logic       list_end,
    input logic [2:0] discard_pending,
    input logic       discard_shown,
    input logic       list_end_held,
    input logic       queue_push,
    input logic       queue_stored,
    input logic       queue_head
);

  `include "dsc_checker_reset.svh"

  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  default disable iff (!rst_n || reset_edge || !reset_done);

  logic emitter_owes;
  logic ledger_owes;

  assign emitter_owes = discard_pending != '0 || discard_shown || list_end_held;
  assign ledger_owes  = queue_stored || queue_head;

  // FLAGS
  assert_idle_flag :
  assert property (reports_idle == !emitter_owes)
  else $error("reports_idle disagrees with the emitter's discard slots and report registers");

  assert_settled_flag :
  assert property (ledger_settled == !ledger_owes)
  else $error("ledger_settled disagrees with the ledger's event queue");

  // Every event that the emitter raises, and every event that the ledger
  // takes, clears its flag from the next cycle on.
  assert_idle_falls :
  assert property (ready_dropped != '0 || build_dropped || list_end |=> !reports_idle)
  else $error("a discard or list end raised with reports_idle high in the next cycle");

  assert_settled_falls :
  assert property (queue_push |=> !ledger_settled)
  else $error("a ledger event taken with ledger_settled high in the next cycle");

  // ORDER AT THE REQUEST
  // The request comes neither in the cycle of a strobe's own events nor
  // while any event raised in an earlier cycle is still on its way to the
  // accounts, so the regrant of the build holds every byte move owed before it.
  assert_request_after_strobe :
  assert property (strobe_event |-> !request_go)
  else $error("build requested in the cycle of the strobe's own events");

  assert_request_after_moves :
  assert property (request_go |-> !emitter_owes && !ledger_owes && ready_dropped == '0 &&
                   !build_dropped)
  else $error("build requested while the emitter or the ledger still owed byte moves");

  // WAIT BOUND
  int wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !request_ready || request_go) wait_cycles <= 0;
    else wait_cycles <= wait_cycles + 1;
  end

  assert_wait_bound :
  assert property (wait_cycles <= MOVES_BOUND)
  else $error("build waited more than %0d cycles for owed byte moves", MOVES_BOUND);

endmodule
