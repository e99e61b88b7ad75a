bind dsc_ram_1p dsc_ram_1p_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ram_checker (
    .clk         (clk),
    .enable      (enable),
    .write_enable(write_enable),
    .address     (address)
);
