// One divider under random and edge operands, checked against wide / and %.
module tb_dsc_divider_lane #(
    parameter NUMERATOR_WIDTH   = 32,
    parameter DENOMINATOR_WIDTH = 16
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   checked
);

  localparam N = NUMERATOR_WIDTH;
  localparam D = DENOMINATOR_WIDTH;

  logic         start = 1'b0;
  logic [N-1:0] numerator = '0;
  logic [D-1:0] denominator = '0;
  logic         busy;
  logic         done;
  logic [N-1:0] quotient;
  logic [D-1:0] remainder;

  dsc_divider #(
      .NUMERATOR_WIDTH  (N),
      .DENOMINATOR_WIDTH(D)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .numerator  (numerator),
      .denominator(denominator),
      .busy       (busy),
      .done       (done),
      .quotient   (quotient),
      .remainder  (remainder)
  );

  // OPERANDS
  function automatic logic [127:0] random_value(input int width);
    logic [127:0] value;
    value = {4{$urandom}};
    value = value >> $urandom_range(127);
    return value & ((128'(1) << width) - 1);
  endfunction

  task automatic draw_operands(output logic [N-1:0] top, output logic [D-1:0] bottom);
    top    = N'(random_value(N));
    bottom = D'(random_value(D));
    case ($urandom_range(
        11
    ))
      0: bottom = '0;
      1: bottom = 1;
      2: bottom = '1;
      3: top = '0;
      4: top = '1;
      5: top = N'(bottom);
      6: top = N'(bottom) - 1;
      7: top = N'(bottom) * N'($urandom_range(1000));
      default: ;
    endcase
  endtask

  // MODEL AND MONITOR
  // A zero denominator gives a quotient of all ones and the low bits of the
  // numerator as the remainder.
  logic [N-1:0] expected_quotient;
  logic [D-1:0] expected_remainder;
  bit outstanding = 1'b0;
  longint cycle = 0;
  longint started = 0;
  int gap = 0;

  initial begin
    errors  = 0;
    checked = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      outstanding = 1'b0;
    end else begin
      if (done) begin
        if (!outstanding) begin
          errors++;
          $error("%0d/%0d: done without a start", N, D);
        end else if (quotient !== expected_quotient || remainder !== expected_remainder
                     || cycle - started != N + 1) begin
          errors++;
          $error("%0d/%0d: %h rem %h after %0d cycles, expected %h rem %h after %0d", N, D,
                 quotient, remainder, cycle - started, expected_quotient, expected_remainder,
                 N + 1);
        end
        outstanding = 1'b0;
        checked++;
        gap = $urandom_range(3);
      end
      if (start && !busy) begin
        outstanding = 1'b1;
        started = cycle;
        if (denominator == 0) begin
          expected_quotient  = '1;
          expected_remainder = D'(numerator);
        end else begin
          expected_quotient  = numerator / N'(denominator);
          expected_remainder = D'(numerator % N'(denominator));
        end
      end
    end
  end

  // DRIVER
  // A start may come in the cycle of done, since busy is low then.
  logic [N-1:0] next_numerator;
  logic [D-1:0] next_denominator;

  always @(negedge clk) begin
    start <= 1'b0;
    if (rst_n && (!outstanding || done) && !busy) begin
      if (gap == 0 || done) begin
        draw_operands(next_numerator, next_denominator);
        start       <= 1'b1;
        numerator   <= next_numerator;
        denominator <= next_denominator;
      end else begin
        gap--;
      end
    end
  end

endmodule
