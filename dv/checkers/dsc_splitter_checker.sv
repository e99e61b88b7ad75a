// Handshake, order and buffer checks for dsc_splitter.
`include "dsc_widths.vh"

module dsc_splitter_checker #(
    parameter int FH_ALLOCS   = 32,
    parameter int WAVELENGTHS = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [            `DSC_WORD_W-1:0] cfg_frame_length,
    input logic [FH_ALLOCS*`DSC_SPLITS_W-1:0] cfg_fh_splits,
    input logic                               s_slot_valid,
    input logic                               s_slot_ready,
    input logic                               s_slot_end,
    input logic [        `DSC_FH_INDEX_W-1:0] s_slot_index,
    input logic [            `DSC_SLOT_W-1:0] s_slot_number,
    input logic [           `DSC_BYTES_W-1:0] s_slot_bytes,
    input logic                               carry_valid,
    input logic                               m_pin_valid,
    input logic                               m_pin_ready,
    input logic                               m_pin_end,
    input logic [        `DSC_FH_INDEX_W-1:0] m_pin_index,
    input logic [            `DSC_SLOT_W-1:0] m_pin_slot,
    input logic [            `DSC_WORD_W-1:0] m_pin_start,
    input logic [            `DSC_WORD_W-1:0] m_pin_words,
    input logic [            `DSC_WORD_W-1:0] m_pin_cap,
    input logic [           `DSC_BYTES_W-1:0] m_pin_bytes,
    input logic [      `DSC_WAVELENGTH_W-1:0] m_pin_wavelength,
    input logic                               fetch_item,
    input logic                               root_written,
    input logic                               output_push,
    input logic                               output_room,
    input logic                               pipeline_busy
);

  `include "dsc_checker_reset.svh"

  default disable iff (!rst_n || reset_edge);

  wire slot_take = s_slot_valid & s_slot_ready;
  wire pin_take = m_pin_valid & m_pin_ready;

  // HANDSHAKES
  assert_slot_held :
  assert property (s_slot_valid && !s_slot_ready |=> s_slot_valid && $stable(
      {s_slot_end, s_slot_index, s_slot_number, s_slot_bytes}
  ))
  else $error("slot beat withdrawn before it was taken");

  assert_pin_held :
  assert property (m_pin_valid && !m_pin_ready |=> m_pin_valid && $stable(
      {
        m_pin_end,
        m_pin_index,
        m_pin_slot,
        m_pin_start,
        m_pin_words,
        m_pin_cap,
        m_pin_bytes,
        m_pin_wavelength
      }
  ))
  else $error("pinned item changed before it was taken");

  assert_known_control :
  assert property (!$isunknown({s_slot_valid, m_pin_ready, m_pin_valid, s_slot_ready, carry_valid}))
  else $error("splitter handshake unknown");

  // SLOT STREAM CONTRACT
  // Each enabled entry sends slots 0 to SPLITS - 1, entries in rising index.
  logic       entry_open_reg;
  logic [4:0] entry_index_reg;
  logic [3:0] entry_slot_reg;
  logic       any_entry_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_open_reg <= 1'b0;
      any_entry_reg  <= 1'b0;
    end else if (slot_take) begin
      entry_open_reg  <= ~s_slot_end;
      any_entry_reg   <= ~s_slot_end;
      entry_index_reg <= s_slot_index;
      entry_slot_reg  <= s_slot_number;
    end
  end

  wire [4:0] open_splits = cfg_fh_splits[entry_index_reg*5+:5];
  wire       open_entry_complete = ({1'b0, entry_slot_reg} + 5'd1) == open_splits;

  assert_slot_sequence :
  assert property (slot_take && !s_slot_end && entry_open_reg && s_slot_index == entry_index_reg
      |-> s_slot_number == entry_slot_reg + 4'd1)
  else $error("slot %0d of entry %0d out of sequence", s_slot_number, s_slot_index);

  assert_entry_first_slot :
  assert property (slot_take && !s_slot_end && (!entry_open_reg || s_slot_index != entry_index_reg)
      |-> s_slot_number == 4'd0 && (!any_entry_reg || s_slot_index > entry_index_reg))
  else $error("entry %0d starts at slot %0d or out of index order", s_slot_index, s_slot_number);

  assert_entry_complete :
  assert property (slot_take && entry_open_reg && (s_slot_end || s_slot_index != entry_index_reg)
      |-> open_entry_complete)
  else $error("entry %0d ended after slot %0d", entry_index_reg, entry_slot_reg);

  // OUTPUT ORDER
  // Items leave in (wavelength, start word, entry index) order.
  logic        out_open_reg;
  logic [ 1:0] out_wavelength_reg;
  logic [15:0] out_start_reg;
  logic [ 4:0] out_index_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open_reg <= 1'b0;
    end else if (pin_take) begin
      out_open_reg       <= ~m_pin_end;
      out_wavelength_reg <= m_pin_wavelength;
      out_start_reg      <= m_pin_start;
      out_index_reg      <= m_pin_index;
    end
  end

  wire [22:0] pin_key = {m_pin_wavelength, m_pin_start, m_pin_index};
  wire [22:0] out_key = {out_wavelength_reg, out_start_reg, out_index_reg};

  assert_start_order :
  assert property (pin_take && !m_pin_end && out_open_reg |-> pin_key > out_key)
  else
    $error(
        "item (%0d,%0d) at wavelength %0d word %0d out of order",
        m_pin_index,
        m_pin_slot,
        m_pin_wavelength,
        m_pin_start
    );

  assert_wavelength_range :
  assert property (m_pin_valid && !m_pin_end |-> 32'(m_pin_wavelength) < WAVELENGTHS)
  else $error("item wavelength %0d past the last wavelength", m_pin_wavelength);

  assert_words_in_cap :
  assert property (m_pin_valid && !m_pin_end |-> m_pin_words <= m_pin_cap)
  else $error("item words %0d above cap %0d", m_pin_words, m_pin_cap);

  assert_bytes_in_words :
  assert property (m_pin_valid && !m_pin_end |-> m_pin_bytes <= {14'd0, m_pin_words, 2'b00})
  else $error("item bytes %0d above its words %0d", m_pin_bytes, m_pin_words);

  assert_inside_frame :
  assert property (m_pin_valid && !m_pin_end |->
      {1'b0, m_pin_start} + {1'b0, m_pin_cap} <= {1'b0, cfg_frame_length})
  else $error("item at %0d with cap %0d crosses the frame end", m_pin_start, m_pin_cap);

  wire [4:0] pin_splits = cfg_fh_splits[m_pin_index*5+:5];
  wire       pin_last_slot = ({1'b0, m_pin_slot} + 5'd1) == pin_splits;

  assert_last_slot_to_frame_end :
  assert property (m_pin_valid && !m_pin_end && pin_last_slot |->
      m_pin_start + m_pin_cap == cfg_frame_length)
  else $error("last slot cap does not reach the frame end");

  // PAYLOAD BUFFER AND OUTPUT FIFO
  assert_fetch_written :
  assert property (fetch_item |-> root_written)
  else $error("payload fetched before it was written");

  assert_output_room :
  assert property (output_push |-> output_room)
  else $error("output FIFO refused a fetched item");

  // The build closes with the output end beat, so nothing may be left behind.
  assert_closed_empty :
  assert property (pin_take && m_pin_end |-> !pipeline_busy)
  else $error("build closed with slots still in the pipeline");

endmodule
