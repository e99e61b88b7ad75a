bind dsc_ram_1r1w dsc_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ram_checker (
    .clk          (clk),
    .read_enable  (read_enable),
    .read_address (read_address),
    .write_enable (write_enable),
    .write_address(write_address)
);
