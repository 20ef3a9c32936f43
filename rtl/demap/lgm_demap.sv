// lgm_demap
module lgm_demap
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 4
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic soft_reset_i,
  input  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_i,
  input  logic seq_demap_flush_i,
  input  logic eq_demap_valid_i,
  input  lgm_back_pkg::eq_demap_t eq_demap_tone_i,
  output logic demap_seq_credit_o,
  output logic m_axis_llr_tvalid,
  input  logic m_axis_llr_tready,
  output logic [LlrDataW-1:0] m_axis_llr_tdata,
  output logic [LlrUserW-1:0] m_axis_llr_tuser,
  output logic m_axis_llr_tlast,
  output logic m_axis_sinr_tvalid,
  input  logic m_axis_sinr_tready,
  output logic [SinrDataW-1:0] m_axis_sinr_tdata,
  output logic m_axis_sinr_tlast,
  output events_t demap_events_o
);

endmodule
