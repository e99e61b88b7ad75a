bind dsc_reg_slice dsc_reg_slice_checker #(
    .WIDTH(WIDTH)
) reg_slice_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
