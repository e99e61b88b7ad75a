// Ledger event queue that takes an event in every cycle and keeps its head in a register.

`include "dsc_widths.vh"

module dsc_ledger_queue #(
    parameter integer WIDTH   = 113,
    parameter integer DEPTH   = 16,
    parameter integer RESERVE = 2
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             s_room,   // more than RESERVE entries free

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire empty,    // nothing stored and no head, from a register of its own
    output wire overflow  // an event was lost
);

  localparam integer ROWS = DEPTH + 1;
  localparam integer POINTER_W = $clog2(ROWS);
  localparam [POINTER_W-1:0] LAST_ROW = DEPTH[POINTER_W-1:0];
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer ROOM_LIMIT = (DEPTH > RESERVE) ? DEPTH - RESERVE - 1 : 0;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ROOM_COUNT = ROOM_LIMIT[COUNT_W-1:0];

  // Sources that can wait look at s_room, which comes from the count register
  // alone, and the last RESERVE entries are left to those that cannot. The
  // head sits in its own register to keep the storage read off the paths
  // that follow. Every event is written to the storage, also one that goes
  // straight to the head. A full storage still takes an event in a cycle
  // where its oldest entry moves to the head. The storage has one row more
  // than it holds, and every event is written to the row after the newest
  // entry whether it is kept or not, so the row writes do not wait for the
  // head's pop. Only the pointer and the count follow the pop. The read
  // pointer never passes LAST_ROW, and the guard on the read only keeps the
  // netlist equal to the simulation.
  reg  [    WIDTH-1:0] storage                                           [0:ROWS-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg                  head_valid_reg;
  reg  [    WIDTH-1:0] head_reg;
  reg                  empty_reg;

  wire                 head_load = ~head_valid_reg | m_ready;
  wire                 storage_empty = (count_reg == {COUNT_W{1'b0}});
  wire                 storage_full = (count_reg == FULL_COUNT);
  wire                 take = head_load & ~storage_empty;
  wire                 write = s_valid & (~storage_full | take);
  wire                 bypass = head_load & storage_empty & s_valid;
  wire                 consume = take | bypass;

  // The queue is empty after this edge when nothing comes in, nothing is
  // stored and the head leaves or is already gone.
  wire                 empty_next = ~s_valid & storage_empty & head_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
      head_valid_reg    <= 1'b0;
      empty_reg         <= 1'b1;
    end else begin
      empty_reg <= empty_next;
      if (write) begin
        write_pointer_reg <= (write_pointer_reg == LAST_ROW) ? {POINTER_W{1'b0}} :
            write_pointer_reg + 1'b1;
      end
      if (consume) begin
        read_pointer_reg <= (read_pointer_reg == LAST_ROW) ? {POINTER_W{1'b0}} :
            read_pointer_reg + 1'b1;
      end
      if (write && !consume) begin
        count_reg <= count_reg + 1'b1;
      end else if (take && !write) begin
        count_reg <= count_reg - 1'b1;
      end
      if (head_load) begin
        head_valid_reg <= consume;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      storage[write_pointer_reg] <= s_data;
    end
    if (take) begin
      head_reg <= (read_pointer_reg <= LAST_ROW) ? storage[read_pointer_reg] : {WIDTH{1'b0}};
    end else if (bypass) begin
      head_reg <= s_data;
    end
  end

  assign s_room   = (count_reg <= ROOM_COUNT);
  assign m_valid  = head_valid_reg;
  assign m_data   = head_reg;
  assign empty    = empty_reg;
  assign overflow = s_valid & ~write;

endmodule
