// One multiplier under random operands, checked against a wide multiply.
module tb_dsc_mult_lane #(
    parameter A_WIDTH = 32,
    parameter B_WIDTH = 24
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output int   checked
);

  `include "dsc_mult_latency.vh"

  localparam TAG_WIDTH = 12;
  localparam PRODUCT_WIDTH = A_WIDTH + B_WIDTH;
  localparam LATENCY = dsc_mult_latency(A_WIDTH, B_WIDTH);

  logic                     in_valid = 1'b0;
  logic [      A_WIDTH-1:0] in_a = '0;
  logic [      B_WIDTH-1:0] in_b = '0;
  logic [    TAG_WIDTH-1:0] in_tag = '0;
  logic                     out_valid;
  logic [PRODUCT_WIDTH-1:0] out_product;
  logic [    TAG_WIDTH-1:0] out_tag;

  dsc_mult #(
      .A_WIDTH  (A_WIDTH),
      .B_WIDTH  (B_WIDTH),
      .TAG_WIDTH(TAG_WIDTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_a       (in_a),
      .in_b       (in_b),
      .in_tag     (in_tag),
      .out_valid  (out_valid),
      .out_product(out_product),
      .out_tag    (out_tag)
  );

  // OPERANDS
  // One draw in four is an edge value: zero, one, all ones or a single bit.
  function automatic logic [255:0] random_operand(input int width);
    logic [255:0] value;
    value = {8{$urandom}};
    case ($urandom_range(
        15
    ))
      0: value = '0;
      1: value = 1;
      2: value = '1;
      3: value = 256'(1) << $urandom_range(width - 1);
      default: ;
    endcase
    return value & ((256'(1) << width) - 1);
  endfunction

  // MODEL AND MONITOR
  typedef struct {
    logic [PRODUCT_WIDTH-1:0] product;
    logic [TAG_WIDTH-1:0]     tag;
    longint                   issued;
  } operation_t;

  operation_t pending[$];
  longint cycle = 0;
  int issue_chance = 70;

  initial begin
    errors  = 0;
    checked = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (out_valid) begin
        if (pending.size() == 0) begin
          errors++;
          $error("%0dx%0d: result without an operation", A_WIDTH, B_WIDTH);
        end else begin
          if (out_tag !== pending[0].tag || out_product !== pending[0].product
              || cycle - pending[0].issued != LATENCY) begin
            errors++;
            $error(
                "%0dx%0d: tag %h product %h after %0d cycles, expected tag %h product %h after %0d",
                A_WIDTH, B_WIDTH, out_tag, out_product, cycle - pending[0].issued, pending[0].tag,
                pending[0].product, LATENCY);
          end
          void'(pending.pop_front());
          checked++;
        end
      end else if (pending.size() != 0 && cycle - pending[0].issued >= LATENCY) begin
        errors++;
        $error("%0dx%0d: result missing after %0d cycles", A_WIDTH, B_WIDTH, LATENCY);
        void'(pending.pop_front());
      end
      if (in_valid) begin
        pending.push_back('{product: PRODUCT_WIDTH'(in_a) * PRODUCT_WIDTH'(in_b), tag: in_tag,
                          issued: cycle});
      end
    end
  end

  // DRIVER
  always @(negedge clk) begin
    in_valid <= ($urandom_range(99) < issue_chance);
    in_a     <= A_WIDTH'(random_operand(A_WIDTH));
    in_b     <= B_WIDTH'(random_operand(B_WIDTH));
    in_tag   <= TAG_WIDTH'($urandom);
  end

endmodule
