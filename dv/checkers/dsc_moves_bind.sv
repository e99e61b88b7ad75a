bind dsc_top dsc_moves_checker moves_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .strobe_event   (strobe_event),
    .request_ready  (u_timebase.u_sequencer.request_ready),
    .request_go     (u_timebase.u_sequencer.request_go),
    .ledger_settled (ledger_settled),
    .reports_idle   (reports_idle),
    .ready_dropped  (u_emitter.ready_dropped),
    .build_dropped  (u_emitter.build_dropped),
    .list_end       (u_emitter.list_end),
    .discard_pending(u_emitter.u_reports.discard_pending_reg),
    .discard_shown  (u_emitter.u_reports.build_discard_reg),
    .list_end_held  (u_emitter.u_reports.list_done_reg),
    .queue_push     (u_ledger.u_intake.queue_push),
    .queue_stored   (u_ledger.u_intake.u_queue.count_reg != '0),
    .queue_head     (u_ledger.u_intake.u_queue.head_valid_reg)
);
