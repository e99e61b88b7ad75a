bind dsc_divider dsc_divider_checker #(
    .NUMERATOR_WIDTH  (NUMERATOR_WIDTH),
    .DENOMINATOR_WIDTH(DENOMINATOR_WIDTH)
) divider_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .busy     (busy),
    .done     (done),
    .quotient (quotient),
    .remainder(remainder)
);
