// One 1R1W RAM under random reads and writes, checked against an array.
module tb_dsc_ram_1r1w_lane #(
    parameter WIDTH = 32,
    parameter DEPTH = 512
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   checked
);

  localparam ADDRESS_WIDTH = $clog2(DEPTH);

  logic                     read_enable = 1'b0;
  logic [ADDRESS_WIDTH-1:0] read_address = '0;
  logic [        WIDTH-1:0] read_data;
  logic                     write_enable = 1'b0;
  logic [ADDRESS_WIDTH-1:0] write_address = '0;
  logic [        WIDTH-1:0] write_data = '0;

  dsc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data)
  );

  // MODEL AND MONITOR
  // A read of the word written in the same cycle expects the old word.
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
  int                  collisions = 0;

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
    if (read_enable) begin
      first_stage = '{valid: 1, known: written[read_address], data: model[read_address]};
      if (write_enable && write_address == read_address && written[read_address]) begin
        collisions++;
      end
    end
    if (write_enable) begin
      model[write_address]   = write_data;
      written[write_address] = 1'b1;
    end
  end

  // DRIVER
  // Writes fill every word first while reads run behind them. Then accesses
  // are random, with a read of the word being written one time in five.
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

  logic [ADDRESS_WIDTH-1:0] next_write_address;

  always @(negedge clk) begin
    if (!run) begin
      read_enable  <= 1'b0;
      write_enable <= 1'b0;
    end else begin
      if ($urandom_range(63) == 0) begin
        window = $urandom_range(DEPTH - 1);
      end
      if (fill_address < DEPTH) begin
        next_write_address = ADDRESS_WIDTH'(fill_address);
        write_enable <= 1'b1;
        fill_address++;
      end else begin
        next_write_address = random_address();
        write_enable <= ($urandom_range(99) < 50);
      end
      write_address <= next_write_address;
      write_data    <= random_word();
      read_enable   <= ($urandom_range(99) < 70);
      read_address  <= ($urandom_range(4) == 0) ? next_write_address : random_address();
    end
  end

endmodule
