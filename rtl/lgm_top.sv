// Loge-MMSE top level
module lgm_top
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned WBUF_TONES = 4096
) (
    input logic clk,
    input logic rst_ni,

    input  logic                 s_axis_desc_tvalid,
    output logic                 s_axis_desc_tready,
    input  logic [DescDataW-1:0] s_axis_desc_tdata,

    input  logic                  s_axis_chest_tvalid,
    output logic                  s_axis_chest_tready,
    input  logic [ChestDataW-1:0] s_axis_chest_tdata,
    input  logic [ChestUserW-1:0] s_axis_chest_tuser,
    input  logic                  s_axis_chest_tlast,

    input  logic                 s_axis_data_tvalid,
    output logic                 s_axis_data_tready,
    input  logic [DataDataW-1:0] s_axis_data_tdata,
    input  logic [DataUserW-1:0] s_axis_data_tuser,
    input  logic                 s_axis_data_tlast,

    output logic                m_axis_llr_tvalid,
    input  logic                m_axis_llr_tready,
    output logic [LlrDataW-1:0] m_axis_llr_tdata,
    output logic [LlrUserW-1:0] m_axis_llr_tuser,
    output logic                m_axis_llr_tlast,

    output logic                 m_axis_sinr_tvalid,
    input  logic                 m_axis_sinr_tready,
    output logic [SinrDataW-1:0] m_axis_sinr_tdata,
    output logic                 m_axis_sinr_tlast,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [ApbStrbW-1:0] pstrb,
    input  logic [ApbProtW-1:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output logic irq_o
);

  // Check build parameters
  if (NUM_CHAINS < 1 || NUM_CHAINS > MaxChains) begin : g_bad_chains
    $fatal(1, "lgm_top: NUM_CHAINS must lie in 1 to 8");
  end
  if (NUM_STREAMS < 1 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $fatal(1, "lgm_top: NUM_STREAMS must lie in 1 to 4");
  end
  // An RU with more streams than active chains is a descriptor error, so such lanes never run
  if (NUM_STREAMS > NUM_CHAINS) begin : g_streams_over_chains
    $fatal(1, "lgm_top: NUM_STREAMS must not exceed NUM_CHAINS");
  end
  if (NUM_RUS < 1 || NUM_RUS > MaxRus) begin : g_bad_rus
    $fatal(1, "lgm_top: NUM_RUS must lie in 1 to 16");
  end
  if (MAX_TONES < 16 || MAX_TONES > (1 << ToneW) || (MAX_TONES & (MAX_TONES - 1)) != 0)
  begin : g_bad_max_tones
    $fatal(1, "lgm_top: MAX_TONES must be a power of two from 16 to 4096");
  end
  if (WBUF_TONES < 16 || WBUF_TONES > MAX_TONES || (WBUF_TONES & (WBUF_TONES - 1)) != 0)
  begin : g_bad_wbuf_tones
    $fatal(1, "lgm_top: WBUF_TONES must be a power of two from 16 to MAX_TONES");
  end

  // Reset synchronizer
  // The ready outputs take their own copy of the released reset, so that their release
  // does not wait on the reset net of every flop.
  logic rst_n;
  logic rst_ready_n;

  lgm_rst_sync u_rst_sync (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .rst_no      (rst_n),
      .rst_ready_no(rst_ready_n)
  );

  // Control plane
  cfg_t                                                          csr_seq_cfg;
  ru_table_t                   [NumRuTables-1:0]                 csr_seq_ru_tables;
  logic                        [NumRuTables-1:0]                 csr_seq_ru_written;
  logic                                                          csr_all_enable;
  logic                                                          csr_all_soft_reset;
  logic                                                          csr_seq_flush;
  status_t                                                       seq_csr_status;
  events_t                                                       all_csr_events;

  events_t                                                       seq_events;
  events_t                                                       ingest_events;
  events_t                                                       gram_events;
  events_t                                                       inv_events;
  events_t                                                       wgen_events;
  events_t                                                       wbuf_events;
  events_t                                                       track_events;
  events_t                                                       eq_events;
  events_t                                                       demap_events;

  // Per-context configuration snapshots
  cfg_t                        [NumCtxSlots-1:0]                 seq_all_ctx_cfg;

  // Sequencer to ingest
  logic                                                          seq_ingest_job_valid;
  logic                                                          ingest_seq_job_ready;
  chest_job_t                                                    seq_ingest_job;
  logic                        [    NumTags-1:0]                 seq_ingest_later_tags;
  logic                                                          seq_ingest_desc_pending;
  logic                                                          seq_ingest_flush;
  logic                                                          ingest_seq_done;
  chest_status_t                                                 ingest_seq_status;
  logic                                                          seq_ingest_bg_valid;
  logic                                                          ingest_seq_bg_ready;
  bg_job_t                                                       seq_ingest_bg_job;
  logic                                                          seq_ingest_bg_abort;
  logic                                                          ingest_seq_bg_done;

  // Ingest to Gram
  logic                                                          ingest_gram_valid;
  lgm_front_pkg::ingest_gram_t                                   ingest_gram_tone;

  // Ingest taps
  logic                                                          ingest_track_valid;
  track_tap_t                                                    ingest_track_tap;

  // Ingest to weight store
  logic                                                          ingest_wbuf_wr_valid;
  logic                        [      BankW-1:0]                 ingest_wbuf_wr_bank;
  logic                        [      ToneW-1:0]                 ingest_wbuf_wr_addr;
  hword_t                                                        ingest_wbuf_wr_data;
  logic                                                          ingest_wbuf_wr_eoj;
  logic                                                          ingest_wbuf_rd_valid;
  logic                        [      BankW-1:0]                 ingest_wbuf_rd_bank;
  logic                        [      ToneW-1:0]                 ingest_wbuf_rd_addr;
  logic                        [      WordW-1:0]                 wbuf_ingest_rd_data;
  logic                                                          ingest_wbuf_tag_valid;
  logic                        [      BankW-1:0]                 ingest_wbuf_tag_bank;
  logic                        [  MaxChains-1:0][    ScaleW-1:0] ingest_wbuf_tag_scale;
  noise_var_t                  [  MaxChains-1:0]                 ingest_wbuf_tag_noise;

  // Preprocessing pipeline
  logic                                                          gram_inv_valid;
  gram_inv_t                                                     gram_inv_blocks;
  logic                                                          gram_wgen_valid;
  gram_q_t                                                       gram_wgen_q;
  logic                                                          inv_wgen_valid;
  inv_out_t                                                      inv_wgen_r;

  // Weight writes
  logic                                                          wgen_wbuf_wr_valid;
  logic                        [      BankW-1:0]                 wgen_wbuf_wr_bank;
  logic                        [      ToneW-1:0]                 wgen_wbuf_wr_addr;
  wword_t                                                        wgen_wbuf_wr_data;
  logic                                                          wgen_wbuf_wr_eoj;
  logic                                                          wgen_wbuf_wr_dummy;
  logic                        [       TagW-1:0]                 wgen_wbuf_wr_tag;

  // Bank control
  logic                                                          seq_wbuf_cmd_valid;
  bank_cmd_t                                                     seq_wbuf_cmd;
  bank_state_e                 [   NumBanks-1:0]                 wbuf_all_state;
  bank_tag_t                   [   NumBanks-1:0]                 wbuf_all_tag;
  logic                        [   NumBanks-1:0][ToneCountW-1:0] wbuf_all_watermark;

  // Detector verdict
  logic                                                          track_seq_verdict_valid;
  verdict_t                                                      track_seq_verdict;

  // Equalization path
  logic                                                          seq_eq_valid;
  eq_job_t                                                       seq_eq_job;
  logic                                                          eq_wbuf_rd_valid;
  logic                        [      BankW-1:0]                 eq_wbuf_rd_bank;
  logic                        [      ToneW-1:0]                 eq_wbuf_rd_addr;
  logic                        [      WordW-1:0]                 wbuf_eq_rd_data;
  logic                                                          wbuf_eq_rd_invalid;
  logic                                                          eq_demap_valid;
  lgm_back_pkg::eq_demap_t                                       eq_demap_tone;
  logic                                                          demap_seq_credit;
  logic                                                          seq_demap_flush;

  lgm_csr #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES)
  ) u_csr (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .rst_ready_ni        (rst_ready_n),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .csr_seq_cfg_o       (csr_seq_cfg),
      .csr_seq_ru_tables_o (csr_seq_ru_tables),
      .csr_seq_ru_written_o(csr_seq_ru_written),
      .csr_all_enable_o    (csr_all_enable),
      .csr_all_soft_reset_o(csr_all_soft_reset),
      .csr_seq_flush_o     (csr_seq_flush),
      .seq_csr_status_i    (seq_csr_status),
      .all_csr_events_i    (all_csr_events),
      .irq_o               (irq_o)
  );

  // Merge event pulses
  assign all_csr_events = seq_events | ingest_events | gram_events | inv_events | wgen_events
                        | wbuf_events | track_events | eq_events | demap_events;

  lgm_seq #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES)
  ) u_seq (
      .clk                      (clk),
      .rst_ni                   (rst_n),
      .rst_ready_ni             (rst_ready_n),
      .soft_reset_i             (csr_all_soft_reset),
      .enable_i                 (csr_all_enable),
      .flush_i                  (csr_seq_flush),
      .s_axis_desc_tvalid       (s_axis_desc_tvalid),
      .s_axis_desc_tready       (s_axis_desc_tready),
      .s_axis_desc_tdata        (s_axis_desc_tdata),
      .s_axis_data_tvalid       (s_axis_data_tvalid),
      .s_axis_data_tready       (s_axis_data_tready),
      .s_axis_data_tdata        (s_axis_data_tdata),
      .s_axis_data_tuser        (s_axis_data_tuser),
      .s_axis_data_tlast        (s_axis_data_tlast),
      .s_axis_chest_tvalid      (s_axis_chest_tvalid),
      .s_axis_chest_tuser       (s_axis_chest_tuser),
      .csr_seq_cfg_i            (csr_seq_cfg),
      .csr_seq_ru_tables_i      (csr_seq_ru_tables),
      .csr_seq_ru_written_i     (csr_seq_ru_written),
      .seq_csr_status_o         (seq_csr_status),
      .seq_all_ctx_cfg_o        (seq_all_ctx_cfg),
      .seq_ingest_job_valid_o   (seq_ingest_job_valid),
      .ingest_seq_job_ready_i   (ingest_seq_job_ready),
      .seq_ingest_job_o         (seq_ingest_job),
      .seq_ingest_later_tags_o  (seq_ingest_later_tags),
      .seq_ingest_desc_pending_o(seq_ingest_desc_pending),
      .seq_ingest_flush_o       (seq_ingest_flush),
      .ingest_seq_done_i        (ingest_seq_done),
      .ingest_seq_status_i      (ingest_seq_status),
      .seq_ingest_bg_valid_o    (seq_ingest_bg_valid),
      .ingest_seq_bg_ready_i    (ingest_seq_bg_ready),
      .seq_ingest_bg_job_o      (seq_ingest_bg_job),
      .seq_ingest_bg_abort_o    (seq_ingest_bg_abort),
      .ingest_seq_bg_done_i     (ingest_seq_bg_done),
      .track_seq_verdict_valid_i(track_seq_verdict_valid),
      .track_seq_verdict_i      (track_seq_verdict),
      .seq_wbuf_cmd_valid_o     (seq_wbuf_cmd_valid),
      .seq_wbuf_cmd_o           (seq_wbuf_cmd),
      .wbuf_seq_state_i         (wbuf_all_state),
      .wbuf_seq_tag_i           (wbuf_all_tag),
      .wbuf_seq_watermark_i     (wbuf_all_watermark),
      .seq_eq_valid_o           (seq_eq_valid),
      .seq_eq_job_o             (seq_eq_job),
      .demap_seq_credit_i       (demap_seq_credit),
      .seq_demap_flush_o        (seq_demap_flush),
      .seq_events_o             (seq_events)
  );

  // Background read-backs must skip the cycles in which wgen writes the same bank
  localparam int unsigned BgWriteLatency = lgm_front_pkg::IngestBgLatency
      + lgm_front_pkg::GramLatency + lgm_wgen_pkg::InvLatency + lgm_wgen_pkg::WgenLatency;

  lgm_ingest #(
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_STREAMS  (NUM_STREAMS),
      .MAX_TONES    (MAX_TONES),
      .NUM_RUS      (NUM_RUS),
      .WRITE_LATENCY(BgWriteLatency)
  ) u_ingest (
      .clk                      (clk),
      .rst_ni                   (rst_n),
      .rst_ready_ni             (rst_ready_n),
      .soft_reset_i             (csr_all_soft_reset),
      .s_axis_chest_tvalid      (s_axis_chest_tvalid),
      .s_axis_chest_tready      (s_axis_chest_tready),
      .s_axis_chest_tdata       (s_axis_chest_tdata),
      .s_axis_chest_tuser       (s_axis_chest_tuser),
      .s_axis_chest_tlast       (s_axis_chest_tlast),
      .seq_all_ctx_cfg_i        (seq_all_ctx_cfg),
      .seq_ingest_job_valid_i   (seq_ingest_job_valid),
      .ingest_seq_job_ready_o   (ingest_seq_job_ready),
      .seq_ingest_job_i         (seq_ingest_job),
      .seq_ingest_later_tags_i  (seq_ingest_later_tags),
      .seq_ingest_desc_pending_i(seq_ingest_desc_pending),
      .seq_ingest_flush_i       (seq_ingest_flush),
      .ingest_seq_done_o        (ingest_seq_done),
      .ingest_seq_status_o      (ingest_seq_status),
      .seq_ingest_bg_valid_i    (seq_ingest_bg_valid),
      .ingest_seq_bg_ready_o    (ingest_seq_bg_ready),
      .seq_ingest_bg_job_i      (seq_ingest_bg_job),
      .seq_ingest_bg_abort_i    (seq_ingest_bg_abort),
      .ingest_seq_bg_done_o     (ingest_seq_bg_done),
      .ingest_gram_valid_o      (ingest_gram_valid),
      .ingest_gram_tone_o       (ingest_gram_tone),
      .ingest_track_valid_o     (ingest_track_valid),
      .ingest_track_tap_o       (ingest_track_tap),
      .ingest_wbuf_wr_valid_o   (ingest_wbuf_wr_valid),
      .ingest_wbuf_wr_bank_o    (ingest_wbuf_wr_bank),
      .ingest_wbuf_wr_addr_o    (ingest_wbuf_wr_addr),
      .ingest_wbuf_wr_data_o    (ingest_wbuf_wr_data),
      .ingest_wbuf_wr_eoj_o     (ingest_wbuf_wr_eoj),
      .ingest_wbuf_rd_valid_o   (ingest_wbuf_rd_valid),
      .ingest_wbuf_rd_bank_o    (ingest_wbuf_rd_bank),
      .ingest_wbuf_rd_addr_o    (ingest_wbuf_rd_addr),
      .wbuf_ingest_rd_data_i    (wbuf_ingest_rd_data),
      .wbuf_ingest_tag_i        (wbuf_all_tag),
      .ingest_wbuf_tag_valid_o  (ingest_wbuf_tag_valid),
      .ingest_wbuf_tag_bank_o   (ingest_wbuf_tag_bank),
      .ingest_wbuf_tag_scale_o  (ingest_wbuf_tag_scale),
      .ingest_wbuf_tag_noise_o  (ingest_wbuf_tag_noise),
      .ingest_events_o          (ingest_events)
  );

  lgm_gram #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_gram (
      .clk                (clk),
      .rst_ni             (rst_n),
      .soft_reset_i       (csr_all_soft_reset),
      .seq_all_ctx_cfg_i  (seq_all_ctx_cfg),
      .ingest_gram_valid_i(ingest_gram_valid),
      .ingest_gram_tone_i (ingest_gram_tone),
      .gram_inv_valid_o   (gram_inv_valid),
      .gram_inv_blocks_o  (gram_inv_blocks),
      .gram_wgen_valid_o  (gram_wgen_valid),
      .gram_wgen_q_o      (gram_wgen_q),
      .gram_events_o      (gram_events)
  );

  lgm_inv4 #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_inv4 (
      .clk              (clk),
      .rst_ni           (rst_n),
      .soft_reset_i     (csr_all_soft_reset),
      .seq_all_ctx_cfg_i(seq_all_ctx_cfg),
      .gram_inv_valid_i (gram_inv_valid),
      .gram_inv_blocks_i(gram_inv_blocks),
      .inv_wgen_valid_o (inv_wgen_valid),
      .inv_wgen_r_o     (inv_wgen_r),
      .inv_events_o     (inv_events)
  );

  lgm_wgen #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_wgen (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .soft_reset_i        (csr_all_soft_reset),
      .seq_all_ctx_cfg_i   (seq_all_ctx_cfg),
      .gram_wgen_valid_i   (gram_wgen_valid),
      .gram_wgen_q_i       (gram_wgen_q),
      .inv_wgen_valid_i    (inv_wgen_valid),
      .inv_wgen_r_i        (inv_wgen_r),
      .wgen_wbuf_wr_valid_o(wgen_wbuf_wr_valid),
      .wgen_wbuf_wr_bank_o (wgen_wbuf_wr_bank),
      .wgen_wbuf_wr_addr_o (wgen_wbuf_wr_addr),
      .wgen_wbuf_wr_data_o (wgen_wbuf_wr_data),
      .wgen_wbuf_wr_eoj_o  (wgen_wbuf_wr_eoj),
      .wgen_wbuf_wr_dummy_o(wgen_wbuf_wr_dummy),
      .wgen_wbuf_wr_tag_o  (wgen_wbuf_wr_tag),
      .wgen_events_o       (wgen_events)
  );

  lgm_wbuf #(
      .WBUF_TONES(WBUF_TONES)
  ) u_wbuf (
      .clk                    (clk),
      .rst_ni                 (rst_n),
      .soft_reset_i           (csr_all_soft_reset),
      .seq_wbuf_cmd_valid_i   (seq_wbuf_cmd_valid),
      .seq_wbuf_cmd_i         (seq_wbuf_cmd),
      .wbuf_all_state_o       (wbuf_all_state),
      .wbuf_all_tag_o         (wbuf_all_tag),
      .wbuf_all_watermark_o   (wbuf_all_watermark),
      .ingest_wbuf_tag_valid_i(ingest_wbuf_tag_valid),
      .ingest_wbuf_tag_bank_i (ingest_wbuf_tag_bank),
      .ingest_wbuf_tag_scale_i(ingest_wbuf_tag_scale),
      .ingest_wbuf_tag_noise_i(ingest_wbuf_tag_noise),
      .wgen_wbuf_wr_valid_i   (wgen_wbuf_wr_valid),
      .wgen_wbuf_wr_bank_i    (wgen_wbuf_wr_bank),
      .wgen_wbuf_wr_addr_i    (wgen_wbuf_wr_addr),
      .wgen_wbuf_wr_data_i    (wgen_wbuf_wr_data),
      .wgen_wbuf_wr_eoj_i     (wgen_wbuf_wr_eoj),
      .wgen_wbuf_wr_dummy_i   (wgen_wbuf_wr_dummy),
      .wgen_wbuf_wr_tag_i     (wgen_wbuf_wr_tag),
      .ingest_wbuf_wr_valid_i (ingest_wbuf_wr_valid),
      .ingest_wbuf_wr_bank_i  (ingest_wbuf_wr_bank),
      .ingest_wbuf_wr_addr_i  (ingest_wbuf_wr_addr),
      .ingest_wbuf_wr_data_i  (ingest_wbuf_wr_data),
      .ingest_wbuf_wr_eoj_i   (ingest_wbuf_wr_eoj),
      .ingest_wbuf_rd_valid_i (ingest_wbuf_rd_valid),
      .ingest_wbuf_rd_bank_i  (ingest_wbuf_rd_bank),
      .ingest_wbuf_rd_addr_i  (ingest_wbuf_rd_addr),
      .wbuf_ingest_rd_data_o  (wbuf_ingest_rd_data),
      .eq_wbuf_rd_valid_i     (eq_wbuf_rd_valid),
      .eq_wbuf_rd_bank_i      (eq_wbuf_rd_bank),
      .eq_wbuf_rd_addr_i      (eq_wbuf_rd_addr),
      .wbuf_eq_rd_data_o      (wbuf_eq_rd_data),
      .wbuf_eq_rd_invalid_o   (wbuf_eq_rd_invalid),
      .wbuf_events_o          (wbuf_events)
  );

  lgm_track #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_track (
      .clk                      (clk),
      .rst_ni                   (rst_n),
      .soft_reset_i             (csr_all_soft_reset),
      .seq_all_ctx_cfg_i        (seq_all_ctx_cfg),
      .ingest_track_valid_i     (ingest_track_valid),
      .ingest_track_tap_i       (ingest_track_tap),
      .wbuf_track_tag_i         (wbuf_all_tag),
      .track_seq_verdict_valid_o(track_seq_verdict_valid),
      .track_seq_verdict_o      (track_seq_verdict),
      .track_events_o           (track_events)
  );

  lgm_eq #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_eq (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .soft_reset_i        (csr_all_soft_reset),
      .seq_all_ctx_cfg_i   (seq_all_ctx_cfg),
      .seq_eq_valid_i      (seq_eq_valid),
      .seq_eq_job_i        (seq_eq_job),
      .eq_wbuf_rd_valid_o  (eq_wbuf_rd_valid),
      .eq_wbuf_rd_bank_o   (eq_wbuf_rd_bank),
      .eq_wbuf_rd_addr_o   (eq_wbuf_rd_addr),
      .wbuf_eq_rd_data_i   (wbuf_eq_rd_data),
      .wbuf_eq_rd_invalid_i(wbuf_eq_rd_invalid),
      .wbuf_eq_tag_i       (wbuf_all_tag),
      .eq_demap_valid_o    (eq_demap_valid),
      .eq_demap_tone_o     (eq_demap_tone),
      .eq_events_o         (eq_events)
  );

  lgm_demap #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_demap (
      .clk               (clk),
      .rst_ni            (rst_n),
      .soft_reset_i      (csr_all_soft_reset),
      .seq_all_ctx_cfg_i (seq_all_ctx_cfg),
      .seq_demap_flush_i (seq_demap_flush),
      .eq_demap_valid_i  (eq_demap_valid),
      .eq_demap_tone_i   (eq_demap_tone),
      .demap_seq_credit_o(demap_seq_credit),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_sinr_tvalid(m_axis_sinr_tvalid),
      .m_axis_sinr_tready(m_axis_sinr_tready),
      .m_axis_sinr_tdata (m_axis_sinr_tdata),
      .m_axis_sinr_tlast (m_axis_sinr_tlast),
      .demap_events_o    (demap_events)
  );

endmodule
