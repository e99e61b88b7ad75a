bind dsc_stats dsc_stats_checker #(
    .EVENT_COUNT(EVENT_COUNT)
) stats_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done_stats(init_done_stats),
    .clear          (clear_reg[0]),
    .error_count    (error_count_reg),
    .readout_request(readout_request),
    .readout_address(readout_address),
    .readout_ack    (readout_ack),
    .readout_data   (readout_data)
);
