// Record store of the emitter: the two build buffers, the last pinned schedule and the read pipeline.

`include "dsc_widths.vh"

module dsc_emitter_records #(
    parameter integer MAX_RECORDS  = 1024,
    parameter integer COPY_RECORDS = 512
) (
    input wire clk,
    input wire rst_n,

    // Records of the build
    input wire [      `DSC_RECORD_W-1:0] record_write_data,
    input wire                           record_write_pinned,
    input wire                           record_write,
    input wire                           build_slot,
    input wire [$clog2(MAX_RECORDS)-1:0] write_address,

    // Reads of the list
    input wire                           read_issue,
    input wire                           read_last,
    input wire [$clog2(MAX_RECORDS)-1:0] read_address,
    input wire [                    1:0] list_read,
    input wire [                    1:0] list_read_next,
    input wire                           list_buffer,
    input wire                           list_buffer_next,
    input wire [       `DSC_FRAME_W-1:0] list_frame,
    input wire [       `DSC_FLAGS_W-1:0] list_flags,

    // Last pinned schedule
    input  wire [$clog2(COPY_RECORDS+1)-1:0] copy_written,
    output wire                              copy_write_enable,

    // Records read, in list order
    output wire                     pipe1_valid,
    output wire                     pipe2_valid,
    output wire                     pipe2_last,
    output wire [`DSC_RECORD_W-1:0] pipe2_record
);

  `include "dsc_defs.vh"
  `include "dsc_emitter_fields.vh"

  // SIZES
  localparam integer ADDRESS_W = $clog2(MAX_RECORDS);
  localparam integer COPY_ADDRESS_W = $clog2(COPY_RECORDS);
  localparam integer COPY_COUNT_W = $clog2(COPY_RECORDS + 1);
  localparam integer FLAGS_W = `DSC_FLAGS_W;

  localparam [COPY_COUNT_W-1:0] COPY_FULL_COUNT = COPY_RECORDS[COPY_COUNT_W-1:0];

  // The pinned mark of a record rides in the low bit of the reserved field,
  // above WAVELENGTH, while the record sits in a build buffer. The field is
  // cleared on the way out.
  localparam integer RESERVED_LSB = REC_WAVELENGTH_LSB + WAVELENGTH_W;
  localparam integer RESERVED_W = 32 - RESERVED_LSB;
  localparam integer MARK_BIT = RESERVED_LSB;

  // READ PIPELINE
  reg pipe1_valid_reg;
  reg pipe1_last_reg;
  reg pipe2_valid_reg;
  reg pipe2_last_reg;

  // RAM PORTS
  wire [RECORD_W-1:0] buffer0_read_data;
  wire [RECORD_W-1:0] buffer1_read_data;
  wire [RECORD_W-1:0] copy_read_data;
  reg [1:0] buffer_enable;
  reg [1:0] buffer_write_enable;
  reg [ADDRESS_W-1:0] buffer_address[0:1];
  wire [RECORD_W-1:0] buffer_write_data;
  wire copy_enable;
  wire [COPY_ADDRESS_W-1:0] copy_address;

  integer index;

  // BUFFER RAMS
  wire unused_reserved_bit = record_write_data[MARK_BIT];  // written as 0
  assign buffer_write_data = {
    record_write_data[RECORD_W-1:MARK_BIT+1], record_write_pinned, record_write_data[MARK_BIT-1:0]
  };

  // The RAMs have no reset, so their enables are held low in reset, where
  // the control flops may still be unknown.
  always @* begin
    for (index = 0; index < 2; index = index + 1) begin
      buffer_write_enable[index] = rst_n && record_write && (build_slot == index[0]);
      buffer_enable[index] = buffer_write_enable[index] || (rst_n && read_issue &&
          list_read == READ_BUFFER && list_buffer == index[0]);
      buffer_address[index] = buffer_write_enable[index] ? write_address : read_address;
    end
  end

  dsc_ram_1p #(
      .WIDTH(RECORD_W),
      .DEPTH(MAX_RECORDS)
  ) u_buffer0 (
      .clk         (clk),
      .enable      (buffer_enable[0]),
      .write_enable(buffer_write_enable[0]),
      .address     (buffer_address[0]),
      .write_data  (buffer_write_data),
      .read_data   (buffer0_read_data)
  );

  dsc_ram_1p #(
      .WIDTH(RECORD_W),
      .DEPTH(MAX_RECORDS)
  ) u_buffer1 (
      .clk         (clk),
      .enable      (buffer_enable[1]),
      .write_enable(buffer_write_enable[1]),
      .address     (buffer_address[1]),
      .write_data  (buffer_write_data),
      .read_data   (buffer1_read_data)
  );

  // RECORD AT THE RAM OUTPUT
  // The list's buffer and source are copied for every 32 record bits, so
  // that each select drives a short net. The copies are equal, and are kept
  // so that synthesis does not join them again.
  localparam integer SLICE_W = 32;
  localparam integer SLICES = RECORD_W / SLICE_W;

  (* keep *)reg [  SLICES-1:0] select_buffer_reg;
  (* keep *)reg [2*SLICES-1:0] select_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_buffer_reg <= {SLICES{1'b0}};
      select_read_reg   <= {SLICES{READ_NONE}};
    end else begin
      select_buffer_reg <= {SLICES{list_buffer_next}};
      select_read_reg   <= {SLICES{list_read_next}};
    end
  end

  wire [RECORD_W-1:0] buffer_record;
  reg  [RECORD_W-1:0] buffer_output;
  reg  [RECORD_W-1:0] copy_output;
  reg  [RECORD_W-1:0] marker_output;

  always @* begin
    buffer_output = buffer_record;
    buffer_output[RESERVED_LSB+:RESERVED_W] = {RESERVED_W{1'b0}};

    copy_output = copy_read_data;
    copy_output[REC_FRAME_LSB+:FRAME_W] = list_frame;
    copy_output[REC_FLAGS_LSB+:FLAGS_W] = copy_read_data[REC_FLAGS_LSB+:FLAGS_W] | list_flags;

    marker_output = {RECORD_W{1'b0}};
    marker_output[REC_FRAME_LSB+:FRAME_W] = list_frame;
    marker_output[REC_FLAGS_LSB+:FLAGS_W] = list_flags;
  end

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : record_slice
      localparam integer LOW = slice * SLICE_W;
      wire [1:0] read_kind = select_read_reg[2*slice+:2];

      assign buffer_record[LOW+:SLICE_W] = select_buffer_reg[slice] ?
          buffer1_read_data[LOW+:SLICE_W] : buffer0_read_data[LOW+:SLICE_W];
      assign pipe2_record[LOW+:SLICE_W] = (read_kind == READ_BUFFER) ?
          buffer_output[LOW+:SLICE_W] : (read_kind == READ_COPY) ? copy_output[LOW+:SLICE_W] :
          marker_output[LOW+:SLICE_W];
    end
  endgenerate

  // LAST PINNED SCHEDULE
  assign copy_write_enable = rst_n && pipe2_valid_reg && (list_read == READ_BUFFER) &&
      buffer_record[MARK_BIT] && (copy_written != COPY_FULL_COUNT);
  assign copy_enable = copy_write_enable || (rst_n && read_issue && list_read == READ_COPY);
  assign copy_address = copy_write_enable ? copy_written[COPY_ADDRESS_W-1:0] :
      read_address[COPY_ADDRESS_W-1:0];

  dsc_ram_1p #(
      .WIDTH(RECORD_W),
      .DEPTH(COPY_RECORDS)
  ) u_copy (
      .clk         (clk),
      .enable      (copy_enable),
      .write_enable(copy_write_enable),
      .address     (copy_address),
      .write_data  (pipe2_record),
      .read_data   (copy_read_data)
  );

  // READ PIPELINE, AS LONG AS THE RAM LATENCY
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe1_valid_reg <= 1'b0;
      pipe1_last_reg  <= 1'b0;
      pipe2_valid_reg <= 1'b0;
      pipe2_last_reg  <= 1'b0;
    end else begin
      pipe1_valid_reg <= read_issue;
      pipe1_last_reg  <= read_last;
      pipe2_valid_reg <= pipe1_valid_reg;
      pipe2_last_reg  <= pipe1_last_reg;
    end
  end

  assign pipe1_valid = pipe1_valid_reg;
  assign pipe2_valid = pipe2_valid_reg;
  assign pipe2_last  = pipe2_last_reg;

endmodule
