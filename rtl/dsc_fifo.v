// First-word-fall-through FIFO in flops.

`include "dsc_widths.vh"

module dsc_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam POINTER_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [POINTER_WIDTH-1:0] LAST_POINTER = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg                      s_ready_reg;
  reg                      m_valid_reg;

  reg  [POINTER_WIDTH-1:0] write_pointer_next;
  reg  [POINTER_WIDTH-1:0] read_pointer_next;
  reg  [  COUNT_WIDTH-1:0] count_next;

  wire                     push = s_valid & s_ready_reg;
  wire                     pop = m_valid_reg & m_ready;

  // POINTERS AND COUNT
  always @* begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    count_next         = count_reg;

    if (push) begin
      write_pointer_next = (write_pointer_reg == LAST_POINTER) ? {POINTER_WIDTH{1'b0}} : write_pointer_reg + 1'b1;
    end
    if (pop) begin
      read_pointer_next = (read_pointer_reg == LAST_POINTER) ? {POINTER_WIDTH{1'b0}} : read_pointer_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + COUNT_ONE;
    end else if (pop && !push) begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg         <= {COUNT_WIDTH{1'b0}};
      s_ready_reg       <= 1'b0;
      m_valid_reg       <= 1'b0;
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      count_reg         <= count_next;
      s_ready_reg       <= (count_next != FULL_COUNT);
      m_valid_reg       <= (count_next != {COUNT_WIDTH{1'b0}});
    end
  end

  // STORAGE
  // The write select is held one-hot, with a copy for every 32 data bits, so
  // that each enable drives a short net. The copies are equal, and are kept so
  // that synthesis does not join them again. The read pointer never passes
  // LAST_POINTER; the guard on the read only keeps the netlist equal to the
  // simulation when DEPTH is not a power of two.
  localparam SLICE_WIDTH = 32;
  localparam SLICES = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;

  (* keep *) reg [SLICES*DEPTH-1:0] write_select_reg;

  integer entry;
  integer slice_index;

  always @(posedge clk) begin
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (!rst_n) begin
          write_select_reg[slice_index*DEPTH+entry] <= (entry == 0);
        end else begin
          write_select_reg[slice_index*DEPTH+entry] <= (write_pointer_next == entry[POINTER_WIDTH-1:0]);
        end
      end
    end
  end

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : data_slice
      localparam LOW = slice * SLICE_WIDTH;
      localparam BITS = (WIDTH - LOW < SLICE_WIDTH) ? WIDTH - LOW : SLICE_WIDTH;

      reg [BITS-1:0] storage[0:DEPTH-1];

      always @(posedge clk) begin
        for (entry = 0; entry < DEPTH; entry = entry + 1) begin
          if (push && write_select_reg[slice*DEPTH+entry]) begin
            storage[entry] <= s_data[LOW+:BITS];
          end
        end
      end

      if ((1 << POINTER_WIDTH) == DEPTH) begin : full_range
        assign m_data[LOW+:BITS] = storage[read_pointer_reg];
      end else begin : partial_range
        assign m_data[LOW+:BITS] = (read_pointer_reg <= LAST_POINTER) ? storage[read_pointer_reg] :
            {BITS{1'b0}};
      end
    end
  endgenerate

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign count   = count_reg;

endmodule
