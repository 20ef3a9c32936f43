// Weight store proof harness
module lgm_formal_wbuf_top
  import lgm_pkg::*;
#(
    parameter int unsigned WBUF_TONES = 16
) (
    input logic clk,
    input logic soft_reset_i,
    input logic seq_wbuf_cmd_valid_i,
    input bank_cmd_t seq_wbuf_cmd_i,
    input logic ingest_wbuf_tag_valid_i,
    input logic [0:0] ingest_wbuf_tag_bank_i,
    input logic wgen_wbuf_wr_valid_i,
    input logic [0:0] wgen_wbuf_wr_bank_i,
    input logic [ToneW-1:0] wgen_wbuf_wr_addr_i,
    input logic wgen_wbuf_wr_eoj_i,
    input logic wgen_wbuf_wr_dummy_i,
    input logic [TagW-1:0] wgen_wbuf_wr_tag_i,
    input logic ingest_wbuf_wr_valid_i,
    input logic [0:0] ingest_wbuf_wr_bank_i,
    input logic [ToneW-1:0] ingest_wbuf_wr_addr_i,
    input logic ingest_wbuf_wr_eoj_i,
    input logic ingest_wbuf_rd_valid_i,
    input logic [0:0] ingest_wbuf_rd_bank_i,
    input logic [ToneW-1:0] ingest_wbuf_rd_addr_i,
    input logic eq_wbuf_rd_valid_i,
    input logic [0:0] eq_wbuf_rd_bank_i,
    input logic [ToneW-1:0] eq_wbuf_rd_addr_i
);

  // Reset for the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Leave every output open, the bound checker reads them
  /* verilator lint_off UNUSEDSIGNAL */
  bank_state_e [NumBanks-1:0] wbuf_all_state;
  bank_tag_t [NumBanks-1:0] wbuf_all_tag;
  logic [NumBanks-1:0][ToneCountW-1:0] wbuf_all_watermark;
  logic [WordW-1:0] wbuf_ingest_rd_data;
  logic [WordW-1:0] wbuf_eq_rd_data;
  logic wbuf_eq_rd_invalid;
  events_t wbuf_events;
  /* verilator lint_on UNUSEDSIGNAL */

  lgm_wbuf #(
      .WBUF_TONES(WBUF_TONES)
  ) u_wbuf (
      .clk                    (clk),
      .rst_ni                 (rst_ni),
      .soft_reset_i           (soft_reset_i),
      .seq_wbuf_cmd_valid_i   (seq_wbuf_cmd_valid_i),
      .seq_wbuf_cmd_i         (seq_wbuf_cmd_i),
      .wbuf_all_state_o       (wbuf_all_state),
      .wbuf_all_tag_o         (wbuf_all_tag),
      .wbuf_all_watermark_o   (wbuf_all_watermark),
      .ingest_wbuf_tag_valid_i(ingest_wbuf_tag_valid_i),
      .ingest_wbuf_tag_bank_i (ingest_wbuf_tag_bank_i),
      .ingest_wbuf_tag_scale_i('0),
      .ingest_wbuf_tag_noise_i('0),
      .wgen_wbuf_wr_valid_i   (wgen_wbuf_wr_valid_i),
      .wgen_wbuf_wr_bank_i    (wgen_wbuf_wr_bank_i),
      .wgen_wbuf_wr_addr_i    (wgen_wbuf_wr_addr_i),
      .wgen_wbuf_wr_data_i    ('0),
      .wgen_wbuf_wr_eoj_i     (wgen_wbuf_wr_eoj_i),
      .wgen_wbuf_wr_dummy_i   (wgen_wbuf_wr_dummy_i),
      .wgen_wbuf_wr_tag_i     (wgen_wbuf_wr_tag_i),
      .ingest_wbuf_wr_valid_i (ingest_wbuf_wr_valid_i),
      .ingest_wbuf_wr_bank_i  (ingest_wbuf_wr_bank_i),
      .ingest_wbuf_wr_addr_i  (ingest_wbuf_wr_addr_i),
      .ingest_wbuf_wr_data_i  ('0),
      .ingest_wbuf_wr_eoj_i   (ingest_wbuf_wr_eoj_i),
      .ingest_wbuf_rd_valid_i (ingest_wbuf_rd_valid_i),
      .ingest_wbuf_rd_bank_i  (ingest_wbuf_rd_bank_i),
      .ingest_wbuf_rd_addr_i  (ingest_wbuf_rd_addr_i),
      .wbuf_ingest_rd_data_o  (wbuf_ingest_rd_data),
      .eq_wbuf_rd_valid_i     (eq_wbuf_rd_valid_i),
      .eq_wbuf_rd_bank_i      (eq_wbuf_rd_bank_i),
      .eq_wbuf_rd_addr_i      (eq_wbuf_rd_addr_i),
      .wbuf_eq_rd_data_o      (wbuf_eq_rd_data),
      .wbuf_eq_rd_invalid_o   (wbuf_eq_rd_invalid),
      .wbuf_events_o          (wbuf_events)
  );

endmodule
