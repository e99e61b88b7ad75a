function integer dsc_mult_latency;
  input integer a_width;
  input integer b_width;
  integer a_digits;
  integer b_digits;
  integer operands;
  integer levels;
  integer step;
  begin
    a_digits = (a_width + 15) / 16;
    b_digits = (b_width + 15) / 16;
    operands = 2 * ((a_digits < b_digits) ? a_digits : b_digits);
    levels   = 0;
    for (step = 0; step < 32; step = step + 1) begin
      if (operands > 2) begin
        operands = 2 * (operands / 3) + operands % 3;
        levels   = levels + 1;
      end
    end
    dsc_mult_latency = 2 + levels + (a_width + b_width + 31) / 32;
  end
endfunction
