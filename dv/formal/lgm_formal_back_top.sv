// Equalizer and demapper proof harness
module lgm_formal_back_top
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 2,
    parameter int unsigned NUM_STREAMS = 2
) (
    input logic clk,
    input logic soft_reset_i,
    input logic choose_i,
    input cfg_t [NumCtxSlots-1:0] cfg_i,
    input logic flush_i,
    input logic job_valid_i,
    input eq_job_t job_i,
    input logic [WordW-1:0] word_i,
    input logic word_invalid_i,
    input bank_tag_t [NumBanks-1:0] bank_tag_i,
    input logic llr_ready_i,
    input logic sinr_ready_i
);

  localparam int unsigned CreditW = $clog2(LlrFifoDepth + 1);

  // Reset for the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Ports of the two units, some left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_eq_valid;
  logic eq_wbuf_rd_valid;
  logic [0:0] eq_wbuf_rd_bank;
  logic [ToneW-1:0] eq_wbuf_rd_addr;
  logic eq_demap_valid;
  lgm_back_pkg::eq_demap_t eq_demap_tone;
  events_t eq_events;
  logic demap_seq_credit;
  logic m_axis_llr_tvalid;
  logic [LlrDataW-1:0] m_axis_llr_tdata;
  logic [LlrUserW-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic m_axis_sinr_tvalid;
  logic [SinrDataW-1:0] m_axis_sinr_tdata;
  logic m_axis_sinr_tlast;
  events_t demap_events;
  /* verilator lint_on UNUSEDSIGNAL */

  // Admit a tone only against a credit, as the sequencer does
  logic [CreditW-1:0] credit_q;

  assign seq_eq_valid = job_valid_i && (credit_q != '0) && !soft_reset_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(LlrFifoDepth);
    end else if (soft_reset_i) begin
      credit_q <= CreditW'(LlrFifoDepth);
    end else begin
      credit_q <= credit_q - CreditW'(seq_eq_valid) + CreditW'(demap_seq_credit);
    end
  end

  lgm_eq #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_eq (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .soft_reset_i        (soft_reset_i),
      .seq_all_ctx_cfg_i   (cfg_i),
      .seq_eq_valid_i      (seq_eq_valid),
      .seq_eq_job_i        (job_i),
      .eq_wbuf_rd_valid_o  (eq_wbuf_rd_valid),
      .eq_wbuf_rd_bank_o   (eq_wbuf_rd_bank),
      .eq_wbuf_rd_addr_o   (eq_wbuf_rd_addr),
      .wbuf_eq_rd_data_i   (word_i),
      .wbuf_eq_rd_invalid_i(word_invalid_i),
      .wbuf_eq_tag_i       (bank_tag_i),
      .eq_demap_valid_o    (eq_demap_valid),
      .eq_demap_tone_o     (eq_demap_tone),
      .eq_events_o         (eq_events)
  );

  lgm_demap #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_demap (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset_i),
      .seq_all_ctx_cfg_i (cfg_i),
      .seq_demap_flush_i (flush_i),
      .eq_demap_valid_i  (eq_demap_valid),
      .eq_demap_tone_i   (eq_demap_tone),
      .demap_seq_credit_o(demap_seq_credit),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (llr_ready_i),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_sinr_tvalid(m_axis_sinr_tvalid),
      .m_axis_sinr_tready(sinr_ready_i),
      .m_axis_sinr_tdata (m_axis_sinr_tdata),
      .m_axis_sinr_tlast (m_axis_sinr_tlast),
      .demap_events_o    (demap_events)
  );

endmodule
