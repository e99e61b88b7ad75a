// Checks that every control output of the block is known once reset has ended.
module dsc_top_known_checker (
    input wire clk,
    input wire rst_n,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire s_axis_adv_tready,
    input wire s_axis_sts_tready,
    input wire m_axis_rec_tvalid,
    input wire m_axis_rec_tlast,
    input wire m_axis_rec_tdest,
    input wire irq
);

  wire [7:0] controls = {
    s_apb_pready,
    s_apb_pslverr,
    s_axis_adv_tready,
    s_axis_sts_tready,
    m_axis_rec_tvalid,
    m_axis_rec_tlast,
    m_axis_rec_tdest,
    irq
  };

  // Held from the first edge after reset on, X and Z alike
  known_after_reset :
  assert property (@(posedge clk) rst_n |-> !$isunknown(controls))
  else $error("control output unknown after reset: pready,pslverr,adv_tready,sts_tready,rec_tvalid,rec_tlast,rec_tdest,irq = %b", controls);

endmodule

bind dsc_top dsc_top_known_checker known_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .s_axis_adv_tready(s_axis_adv_tready),
    .s_axis_sts_tready(s_axis_sts_tready),
    .m_axis_rec_tvalid(m_axis_rec_tvalid),
    .m_axis_rec_tlast (m_axis_rec_tlast),
    .m_axis_rec_tdest (m_axis_rec_tdest),
    .irq              (irq)
);
