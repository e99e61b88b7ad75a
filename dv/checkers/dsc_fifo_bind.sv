bind dsc_fifo dsc_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
