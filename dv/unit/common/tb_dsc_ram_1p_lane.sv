// One one-port RAM under random reads and writes, checked against an array.
module tb_dsc_ram_1p_lane #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   checked
);

  localparam ADDRESS_WIDTH = $clog2(DEPTH);

  logic                     enable = 1'b0;
  logic                     write_enable = 1'b0;
  logic [ADDRESS_WIDTH-1:0] address = '0;
  logic [        WIDTH-1:0] write_data = '0;
  logic [        WIDTH-1:0] read_data;

  dsc_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  // MODEL AND MONITOR
  // A read result is compared from the second clock after the read until
  // the next result replaces it.
  typedef struct {
    bit               valid;
    bit               known;
    logic [WIDTH-1:0] data;
  } result_t;

  logic    [WIDTH-1:0] model                        [DEPTH];
  bit                  written                      [DEPTH];
  result_t             first_stage = '{default: 0};
  result_t             second_stage = '{default: 0};
  result_t             holding = '{default: 0};

  initial begin
    errors  = 0;
    checked = 0;
  end

  always @(posedge clk) begin
    if (second_stage.valid) begin
      holding = second_stage;
    end
    if (holding.valid && holding.known) begin
      if (read_data !== holding.data) begin
        errors++;
        $error("%0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, holding.data);
      end
      checked++;
    end
    second_stage = first_stage;
    first_stage  = '{default: 0};
    if (enable && !write_enable) begin
      first_stage = '{valid: 1, known: written[address], data: model[address]};
    end
    if (enable && write_enable) begin
      model[address]   = write_data;
      written[address] = 1'b1;
    end
  end

  // DRIVER
  // The first pass writes every word, then accesses are random, half of them
  // inside a small window so that reads meet recent writes.
  int fill_address = 0;
  int window = 0;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({8{$urandom}});
  endfunction

  function automatic logic [ADDRESS_WIDTH-1:0] random_address();
    if ($urandom_range(1)) begin
      return ADDRESS_WIDTH'((window + $urandom_range(7)) % DEPTH);
    end
    return ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  always @(negedge clk) begin
    if (!run) begin
      enable <= 1'b0;
    end else if (fill_address < DEPTH) begin
      enable       <= 1'b1;
      write_enable <= 1'b1;
      address      <= ADDRESS_WIDTH'(fill_address);
      write_data   <= random_word();
      fill_address++;
    end else begin
      if ($urandom_range(63) == 0) begin
        window = $urandom_range(DEPTH - 1);
      end
      enable       <= ($urandom_range(99) < 80);
      write_enable <= ($urandom_range(99) < 40);
      address      <= random_address();
      write_data   <= random_word();
    end
  end

endmodule
