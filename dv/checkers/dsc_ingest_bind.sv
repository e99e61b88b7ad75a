bind dsc_ingest dsc_ingest_checker #(
    .IN_FLIGHT_W(8),
    .IDLE_PENDING_W(IDLE_PENDING_W)
) ingest_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .adv_hold         (adv_hold),
    .sts_hold         (sts_hold),
    .adv_tvalid       (s_axis_adv_tvalid),
    .adv_tready       (s_axis_adv_tready),
    .adv_tlast        (s_axis_adv_tlast),
    .sts_tvalid       (s_axis_sts_tvalid),
    .sts_tready       (s_axis_sts_tready),
    .ingest_drained   (ingest_drained),
    .conv_in_valid    (conv_in_valid),
    .conv_out_valid   (conv_out_valid),
    .in_flight        (u_adv.in_flight_reg),
    .store_write_valid(store_write_valid),
    .store_write_late (store_write_late),
    .store_write_word (store_write_word),
    .status_valid     (status_valid),
    .outcome_valid    (outcome_valid),
    .idle_pending     (idle_pending_reg),
    .event_ingest     (event_ingest)
);
