bind dsc_stats_bank dsc_stats_bank_checker #(
    .INDEX_W(INDEX_W)
) bank_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .read_request     (read_request),
    .read_pending     (read_pending_reg),
    .read_valid       (read_valid),
    .take_read        (take_read),
    .take_update      (take_update),
    .queue_push       (queue_push),
    .queue_ready      (unused_queue_ready),
    .update_valid     (update_valid),
    .ram_write_enable (ram_write_enable),
    .ram_write_address(ram_write_address)
);
