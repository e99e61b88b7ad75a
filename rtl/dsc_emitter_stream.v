// Record stream of the emitter: prefetch queue, two beats per record and the sent-record report.

`include "dsc_widths.vh"

module dsc_emitter_stream #(
    parameter integer QUEUE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // Records read from the buffers
    input  wire                             record_valid,
    input  wire                             record_last,
    input  wire [        `DSC_RECORD_W-1:0] record_data,
    output wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    output wire                             list_end,
    input  wire                             second_allowed, // a second beat may be loaded

    // Record stream
    output wire                   m_axis_rec_tvalid,
    input  wire                   m_axis_rec_tready,
    output wire [`DSC_AXIS_W-1:0] m_axis_rec_tdata,
    output wire                   m_axis_rec_tlast,

    // Records sent
    output wire                    sent_valid,
    input  wire                    sent_taken,
    output wire [`DSC_FRAME_W-1:0] sent_frame,
    output wire [  `DSC_TAG_W-1:0] sent_tag,
    output wire [ `DSC_WORD_W-1:0] sent_words,
    output wire [`DSC_FLAGS_W-1:0] sent_flags
);

  `include "dsc_defs.vh"

  localparam integer QUEUE_W = RECORD_W + 1;
  localparam integer BEAT_W = RECORD_W / 2;
  localparam integer FLAGS_W = `DSC_FLAGS_W;

  reg tvalid_reg;
  reg [BEAT_W-1:0] tdata_reg;
  reg tlast_reg;
  reg beat1_reg;
  reg half_reg;
  reg [FRAME_W-1:0] meta_frame_reg;
  reg [TAG_W-1:0] meta_tag_reg;
  reg [WORD_W-1:0] meta_words_reg;
  reg [FLAGS_W-1:0] meta_flags_reg;

  reg sent_valid_reg;
  reg [FRAME_W-1:0] sent_frame_reg;
  reg [TAG_W-1:0] sent_tag_reg;
  reg [WORD_W-1:0] sent_words_reg;
  reg [FLAGS_W-1:0] sent_flags_reg;

  // OUTPUT HANDSHAKE
  wire queue_valid;
  wire [QUEUE_W-1:0] queue_data;
  wire beat_move = tvalid_reg & m_axis_rec_tready;
  wire record_sent = beat_move & beat1_reg;
  wire output_free = ~tvalid_reg | m_axis_rec_tready;
  wire output_load = output_free & queue_valid & (~half_reg | second_allowed);
  wire queue_pop = output_load & half_reg;

  // PREFETCH QUEUE
  wire unused_queue_ready;  // read issue keeps the queue from filling

  dsc_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(record_valid),
      .s_ready(unused_queue_ready),
      .s_data ({record_last, record_data}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  // OUTPUT BEAT
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg     <= 1'b0;
      tdata_reg      <= {BEAT_W{1'b0}};
      tlast_reg      <= 1'b0;
      beat1_reg      <= 1'b0;
      half_reg       <= 1'b0;
      meta_frame_reg <= {FRAME_W{1'b0}};
      meta_tag_reg   <= {TAG_W{1'b0}};
      meta_words_reg <= {WORD_W{1'b0}};
      meta_flags_reg <= {FLAGS_W{1'b0}};
    end else if (output_load) begin
      tvalid_reg <= 1'b1;
      tdata_reg  <= half_reg ? queue_data[BEAT_W-1:0] : queue_data[RECORD_W-1:BEAT_W];
      tlast_reg  <= half_reg & queue_data[RECORD_W];
      beat1_reg  <= half_reg;
      half_reg   <= ~half_reg;
      if (half_reg) begin
        meta_tag_reg   <= queue_data[REC_TAG_LSB+:TAG_W];
        meta_flags_reg <= queue_data[REC_FLAGS_LSB+:FLAGS_W];
      end else begin
        meta_frame_reg <= queue_data[REC_FRAME_LSB+:FRAME_W];
        meta_words_reg <= queue_data[REC_SIZE_LSB+:WORD_W];
      end
    end else if (beat_move) begin
      tvalid_reg <= 1'b0;
    end
  end

  // SENT RECORDS
  // A report waits here until it is taken. The next second beat is loaded
  // only as it leaves, so a record sent always finds the register empty.
  always @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_reg <= 1'b0;
      sent_frame_reg <= {FRAME_W{1'b0}};
      sent_tag_reg   <= {TAG_W{1'b0}};
      sent_words_reg <= {WORD_W{1'b0}};
      sent_flags_reg <= {FLAGS_W{1'b0}};
    end else begin
      if (record_sent) begin
        sent_valid_reg <= 1'b1;
      end else if (sent_taken) begin
        sent_valid_reg <= 1'b0;
      end
      if (record_sent) begin
        sent_frame_reg <= meta_frame_reg;
        sent_tag_reg   <= meta_tag_reg;
        sent_words_reg <= meta_words_reg;
        sent_flags_reg <= meta_flags_reg;
      end
    end
  end

  // OUTPUTS
  assign list_end = beat_move & tlast_reg;

  // TVALID is gated with the reset so that the first reset cycle, which the
  // registers only clear at its end, shows no beat either.
  assign m_axis_rec_tvalid = rst_n & tvalid_reg;
  assign m_axis_rec_tdata = tdata_reg;
  assign m_axis_rec_tlast = tlast_reg;
  assign sent_valid = sent_valid_reg;
  assign sent_frame = sent_frame_reg;
  assign sent_tag = sent_tag_reg;
  assign sent_words = sent_words_reg;
  assign sent_flags = sent_flags_reg;

endmodule
