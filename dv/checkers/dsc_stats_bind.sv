bind dsc_stats dsc_stats_checker #(
    .EVENT_COUNT(EVENT_COUNT),
    .LOAD_W     (3 * WAVELENGTHS * LOAD_W + FRAME_W),
    .UNSERVED_W (WAVELENGTHS * LOAD_W),
    .WAVELENGTHS(WAVELENGTHS)
) stats_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done_stats(init_done_stats),
    .clear          (clear_reg[0]),
    .error_count    (error_count_reg),
    .readout_request(readout_request),
    .readout_address(readout_address),
    .readout_ack    (readout_ack),
    .readout_data   (readout_data),
    .build_done_copy(build_done),
    .unserved_latch (unserved_delay_reg[UNSERVED_DELAY-1]),
    .load_report    ({load_pinned_reg, load_be_reg, load_idle_reg, load_frame_reg}),
    .unserved_report(load_unserved_reg)
);
