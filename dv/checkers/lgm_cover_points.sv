// Top-level cover points
module lgm_cover_points
  import lgm_pkg::*;
(
    // Only a few fields of each bus are covered
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk,
    input logic                        rst_n,
    input logic                        csr_all_soft_reset,
    input logic                        s_axis_desc_tvalid,
    input logic                        s_axis_desc_tready,
    input logic        [DescDataW-1:0] s_axis_desc_tdata,
    input logic                        s_axis_chest_tvalid,
    input logic                        s_axis_data_tvalid,
    input logic                        m_axis_llr_tvalid,
    input logic                        m_axis_llr_tready,
    input logic        [ LlrUserW-1:0] m_axis_llr_tuser,
    input status_t                     seq_csr_status,
    input events_t                     all_csr_events,
    input logic                        track_seq_verdict_valid,
    input verdict_t                    track_seq_verdict,
    input logic                        seq_eq_valid,
    input eq_job_t                     seq_eq_job,
    input logic                        demap_seq_credit,
    input bank_state_e [ NumBanks-1:0] wbuf_all_state,
    input logic                        inv_wgen_valid,
    input inv_out_t                    inv_wgen_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ReasonLsb = 8;
  localparam int unsigned BitsLsb = 12;
  localparam int unsigned CreditW = $clog2(LlrFifoDepth + 1);
  localparam cplx16_t CorrOne = '{q: '0, i: 16'sd16384};

  logic active;
  logic llr_beat;
  logic [3:0] llr_reason;
  logic [3:0] llr_bits;
  logic desc_beat;
  policy_e desc_policy;
  logic [1:0] desc_nw_code;
  logic [CreditW-1:0] outstanding_q;
  logic llr_data_beat;
  bank_state_e [NumBanks-1:0] bank_state_q;
  logic [3:0] bank_in;
  logic [3:0][3:0] bank_moved;

  assign active = rst_n && !csr_all_soft_reset;
  assign llr_beat = m_axis_llr_tvalid && m_axis_llr_tready;
  assign llr_reason = m_axis_llr_tuser[ReasonLsb+:4];
  assign llr_bits = m_axis_llr_tuser[BitsLsb+:4];
  assign llr_data_beat = llr_beat && !reason_is_erasure(llr_reason);
  assign desc_beat = s_axis_desc_tvalid && s_axis_desc_tready;
  assign desc_policy = policy_e'(s_axis_desc_tdata[DescPolicyLsb+:2]);
  assign desc_nw_code = s_axis_desc_tdata[DescNwLsb+:2];

  // Track tones admitted against credits returned
  // The count lags the sequencer by the admit register, so it never reads above the true figure.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (csr_all_soft_reset) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CreditW'(seq_eq_valid)
          - CreditW'(demap_seq_credit && (outstanding_q != '0));
    end
  end

  // Follow the state of each bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state_q <= {NumBanks{BankFree}};
    end else begin
      bank_state_q <= wbuf_all_state;
    end
  end

  // Collect states and moves of either bank, indexed by state
  always_comb begin
    bank_in    = '0;
    bank_moved = '0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_in[wbuf_all_state[b]] = 1'b1;
      if (bank_state_q[b] != wbuf_all_state[b]) begin
        bank_moved[bank_state_q[b]][wbuf_all_state[b]] = 1'b1;
      end
    end
  end

  // Reason codes on the LLR stream
  cover_reason_ok :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonOk);
  cover_reason_ill_cond :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonIllCond);
  cover_reason_flush :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonFlush);
  cover_reason_desc_error :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonDescError);
  cover_reason_data_index :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonDataIndex);
  cover_reason_est_missing :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonEstMissing);
  cover_reason_est_index :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonEstIndex);
  cover_reason_no_ru :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonNoRu);
  cover_reason_chan_changed :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonChanChanged);
  cover_reason_inv_invalid :
  cover property (@(posedge clk) disable iff (!active) llr_beat && llr_reason == ReasonInvInvalid);

  // Bits per symbol on tones with LLRs
  cover_bits_1 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd1);
  cover_bits_2 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd2);
  cover_bits_3 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd3);
  cover_bits_4 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd4);
  cover_bits_5 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd5);
  cover_bits_6 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd6);
  cover_bits_7 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd7);
  cover_bits_8 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd8);
  cover_bits_9 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd9);
  cover_bits_10 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd10);
  cover_bits_11 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd11);
  cover_bits_12 :
  cover property (@(posedge clk) disable iff (!active) llr_data_beat && llr_bits == 4'd12);

  // Malformed-input events
  cover_malformed_tone_count :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalToneCount]);
  cover_malformed_chain_mask :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalChainMask]);
  cover_malformed_policy :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalPolicy]);
  cover_malformed_tag_in_use :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalTagInUse]);
  cover_malformed_ru_table :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalRuTable]);
  cover_malformed_chest_order :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalChestOrder]);
  cover_malformed_chest_range :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalChestRange]);
  cover_malformed_chest_early :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalChestEarly]);
  cover_malformed_chest_extra :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalChestExtra]);
  cover_malformed_chest_no_last :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalChestNoLast]);
  cover_malformed_data_order :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalDataOrder]);
  cover_malformed_data_early :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalDataEarly]);
  cover_malformed_data_no_last :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalDataNoLast]);
  cover_malformed_data_timeout :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.malformed[MalDataTimeout]);

  // Weight policies and reuse windows
  cover_policy_recompute :
  cover property (@(posedge clk) disable iff (!active) desc_beat && desc_policy == PolicyRecompute);
  cover_policy_short_delay :
  cover property (@(posedge clk) disable iff (!active)
      desc_beat && desc_policy == PolicyShortDelay);
  cover_policy_long_delay :
  cover property (@(posedge clk) disable iff (!active) desc_beat && desc_policy == PolicyLongDelay);
  cover_reuse_nw_2 :
  cover property (@(posedge clk) disable iff (!active)
      desc_beat && desc_policy inside {PolicyShortDelay, PolicyLongDelay} && desc_nw_code == 2'd0);
  cover_reuse_nw_4 :
  cover property (@(posedge clk) disable iff (!active)
      desc_beat && desc_policy inside {PolicyShortDelay, PolicyLongDelay} && desc_nw_code == 2'd1);
  cover_reuse_nw_8 :
  cover property (@(posedge clk) disable iff (!active)
      desc_beat && desc_policy inside {PolicyShortDelay, PolicyLongDelay} && desc_nw_code == 2'd2);
  cover_reuse_nw_16 :
  cover property (@(posedge clk) disable iff (!active)
      desc_beat && desc_policy inside {PolicyShortDelay, PolicyLongDelay} && desc_nw_code == 2'd3);

  // Detector verdicts
  cover_detector_pass :
  cover property (@(posedge clk) disable iff (!active)
      track_seq_verdict_valid && !track_seq_verdict.trip);
  cover_detector_trip :
  cover property (@(posedge clk) disable iff (!active)
      track_seq_verdict_valid && track_seq_verdict.trip);
  cover_reuse_corrected :
  cover property (@(posedge clk) disable iff (!active) seq_eq_valid && !reason_is_erasure(
      seq_eq_job.reason
  ) && seq_eq_job.corr != CorrOne);
  cover_late_build :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.late_build);

  // Bank states, either bank
  cover_bank_free :
  cover property (@(posedge clk) disable iff (!active) bank_in[BankFree]);
  cover_bank_writing :
  cover property (@(posedge clk) disable iff (!active) bank_in[BankWriting]);
  cover_bank_ready :
  cover property (@(posedge clk) disable iff (!active) bank_in[BankReady]);
  cover_bank_live :
  cover property (@(posedge clk) disable iff (!active) bank_in[BankLive]);

  // Bank transitions outside a reset, either bank
  cover_bank_free_to_writing :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankFree][BankWriting]);
  cover_bank_writing_to_ready :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankWriting][BankReady]);
  cover_bank_writing_to_free :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankWriting][BankFree]);
  cover_bank_ready_to_live :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankReady][BankLive]);
  cover_bank_ready_to_writing :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankReady][BankWriting]);
  cover_bank_ready_to_free :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankReady][BankFree]);
  cover_bank_live_to_free :
  cover property (@(posedge clk) disable iff (!active) bank_moved[BankLive][BankFree]);

  // Flow control
  cover_data_fifo_full :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.fifo_stall);
  cover_credits_exhausted :
  cover property (@(posedge clk) disable iff (!active) outstanding_q == CreditW'(LlrFifoDepth));
  cover_four_contexts :
  cover property (@(posedge clk) disable iff (!active) seq_csr_status.contexts == 3'(NumContexts));
  cover_desc_waits_for_slot :
  cover property (@(posedge clk) disable iff (!active)
      s_axis_desc_tvalid && !s_axis_desc_tready && seq_csr_status.contexts == 3'(NumContexts));
  cover_chest_dropped :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.chest_dropped);
  cover_data_dropped :
  cover property (@(posedge clk) disable iff (!active) all_csr_events.data_dropped);

  // Resets and flush under traffic
  cover_soft_reset_beat_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      csr_all_soft_reset && m_axis_llr_tvalid && !m_axis_llr_tready);
  cover_hard_reset_under_traffic :
  cover property (@(posedge clk) !rst_n && (s_axis_chest_tvalid || s_axis_data_tvalid));
  cover_flush_done :
  cover property (@(posedge clk) disable iff (!active) $fell(seq_csr_status.flush_busy));

  // Inversion outcomes
  cover_inv_ill_cond :
  cover property (@(posedge clk) disable iff (!active) inv_wgen_valid && inv_wgen_r.ill_cond);
  cover_inv_det_floored :
  cover property (@(posedge clk) disable iff (!active) inv_wgen_valid && inv_wgen_r.det_floored);
  cover_inv_invalid :
  cover property (@(posedge clk) disable iff (!active) inv_wgen_valid && inv_wgen_r.invalid);

endmodule

bind lgm_top lgm_cover_points u_lgm_cover_points (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_all_soft_reset     (csr_all_soft_reset),
    .s_axis_desc_tvalid     (s_axis_desc_tvalid),
    .s_axis_desc_tready     (s_axis_desc_tready),
    .s_axis_desc_tdata      (s_axis_desc_tdata),
    .s_axis_chest_tvalid    (s_axis_chest_tvalid),
    .s_axis_data_tvalid     (s_axis_data_tvalid),
    .m_axis_llr_tvalid      (m_axis_llr_tvalid),
    .m_axis_llr_tready      (m_axis_llr_tready),
    .m_axis_llr_tuser       (m_axis_llr_tuser),
    .seq_csr_status         (seq_csr_status),
    .all_csr_events         (all_csr_events),
    .track_seq_verdict_valid(track_seq_verdict_valid),
    .track_seq_verdict      (track_seq_verdict),
    .seq_eq_valid           (seq_eq_valid),
    .seq_eq_job             (seq_eq_job),
    .demap_seq_credit       (demap_seq_credit),
    .wbuf_all_state         (wbuf_all_state),
    .inv_wgen_valid         (inv_wgen_valid),
    .inv_wgen_r             (inv_wgen_r)
);
