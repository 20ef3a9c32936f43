// Packet sequencer
module lgm_seq
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned WBUF_TONES = 4096
) (
    input logic clk,
    input logic rst_ni,
    input logic rst_ready_ni,
    input logic soft_reset_i,
    input logic enable_i,
    input logic flush_i,
    input logic s_axis_desc_tvalid,
    output logic s_axis_desc_tready,
    input logic [DescDataW-1:0] s_axis_desc_tdata,
    input logic s_axis_data_tvalid,
    output logic s_axis_data_tready,
    input logic [DataDataW-1:0] s_axis_data_tdata,
    input logic [DataUserW-1:0] s_axis_data_tuser,
    input logic s_axis_data_tlast,
    input logic s_axis_chest_tvalid,
    input logic [ChestUserW-1:0] s_axis_chest_tuser,
    input cfg_t csr_seq_cfg_i,
    input ru_table_t [NumRuTables-1:0] csr_seq_ru_tables_i,
    input logic [NumRuTables-1:0] csr_seq_ru_written_i,
    output status_t seq_csr_status_o,
    output cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg_o,
    output logic seq_ingest_job_valid_o,
    input logic ingest_seq_job_ready_i,
    output chest_job_t seq_ingest_job_o,
    output logic [NumTags-1:0] seq_ingest_later_tags_o,
    output logic seq_ingest_desc_pending_o,
    output logic seq_ingest_flush_o,
    input logic ingest_seq_done_i,
    input chest_status_t ingest_seq_status_i,
    output logic seq_ingest_bg_valid_o,
    input logic ingest_seq_bg_ready_i,
    output bg_job_t seq_ingest_bg_job_o,
    output logic seq_ingest_bg_abort_o,
    input logic ingest_seq_bg_done_i,
    input logic track_seq_verdict_valid_i,
    input verdict_t track_seq_verdict_i,
    output logic seq_wbuf_cmd_valid_o,
    output bank_cmd_t seq_wbuf_cmd_o,
    input bank_state_e [NumBanks-1:0] wbuf_seq_state_i,
    input bank_tag_t [NumBanks-1:0] wbuf_seq_tag_i,
    // The job status gives the fill point
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NumBanks-1:0][ToneCountW-1:0] wbuf_seq_watermark_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic seq_eq_valid_o,
    output eq_job_t seq_eq_job_o,
    input logic demap_seq_credit_i,
    output logic seq_demap_flush_o,
    output events_t seq_events_o
);

  // Context slots
  ctx_state_t [NumContexts-1:0] ctx_q;
  ctx_snap_t [NumContexts-1:0] snap_q;
  desc_snap_t [NumContexts-1:0] desc_snaps;
  ru_table_t [NumContexts-1:0] ru_tables;
  snap_view_t [NumContexts-1:0] snap_view;
  logic [SlotW-1:0] tail_slot;
  logic [SlotW-1:0] est_ptr_q;
  logic [SlotW-1:0] data_ptr_q;
  logic flush_busy_q;

  // Descriptor intake
  logic intake_en;
  logic desc_busy;
  logic desc_new_valid;
  logic snap_write;
  ctx_snap_t snap_new;
  logic [ToneW-1:0] desc_new_last_ru_end;
  logic desc_new_stale;
  logic [NumMalformed-1:0] desc_malformed;
  logic [NumContexts-1:0] ctx_valid;
  logic [NumContexts-1:0][TagW-1:0] ctx_tag;
  desc_snap_t desc_snap_new;
  logic [NumContexts-1:0][MaxRus-1:0] ctx_ru_valid;
  ru_table_t [NumContexts-1:0] ctx_tables;

  // Data input
  logic open_valid;
  logic [TagW-1:0] open_tag;
  logic [ToneCountW-1:0] open_tone_count;
  logic open_malformed;
  logic open_flushed;
  logic [TimeoutW-1:0] open_timeout;
  logic [NumTags-1:0] data_later_tags;
  logic data_desc_pending;
  logic data_close;
  logic data_close_empty;
  logic head_valid;
  data_entry_t head;
  logic fifo_empty;
  logic hold_valid;
  logic mal_order;
  logic mal_early;
  logic mal_no_last;
  logic mal_timeout;
  logic data_dropped;
  logic data_stall;

  // Binding
  logic chest_closes;
  logic cand_skip;
  logic cand_close;
  logic bind_go;
  logic bind_reads;
  logic [BankW-1:0] bind_read_bank;
  logic [BankW-1:0] bind_job_bank;
  logic bind_opener;
  logic bind_next_writer;
  logic bind_fills_own;
  logic job_handshake;
  logic job_withdraw;
  logic job_unbind;
  logic job_detect;
  logic job_builds;
  logic done_hit;
  logic [SlotW-1:0] job_slot;
  logic bind_busy;
  logic late_build;
  cfg_t bg_cfg;

  // Events of the cycle
  logic verdict_hit;
  logic rebind;
  logic [BankW-1:0] rebind_from;
  logic [BankW-1:0] rebind_to;
  logic flush_start;
  logic est_clean;

  // Admission
  logic admit;
  issue_t admit_tone;

  // Freeing
  logic free_go;
  logic free_reads;
  logic [BankW-1:0] free_bank;

  // Keep the context slots and admission
  lgm_seq_ctx u_ctx (
      .clk                      (clk),
      .rst_ni                   (rst_ni),
      .soft_reset_i             (soft_reset_i),
      .enable_i                 (enable_i),
      .flush_i                  (flush_i),
      .s_axis_desc_tvalid       (s_axis_desc_tvalid),
      .s_axis_desc_tready       (s_axis_desc_tready),
      .s_axis_desc_tdata        (s_axis_desc_tdata),
      .s_axis_data_tuser        (s_axis_data_tuser),
      .s_axis_chest_tuser       (s_axis_chest_tuser),
      .s_axis_chest_tvalid      (s_axis_chest_tvalid),
      .csr_seq_ru_written_i     (csr_seq_ru_written_i),
      .job_valid_i              (seq_ingest_job_valid_o),
      .ingest_seq_status_i      (ingest_seq_status_i),
      .track_seq_verdict_valid_i(track_seq_verdict_valid_i),
      .track_seq_verdict_i      (track_seq_verdict_i),
      .wbuf_seq_state_i         (wbuf_seq_state_i),
      .demap_seq_credit_i       (demap_seq_credit_i),
      .seq_csr_status_o         (seq_csr_status_o),
      .seq_ingest_later_tags_o  (seq_ingest_later_tags_o),
      .seq_ingest_desc_pending_o(seq_ingest_desc_pending_o),
      .seq_ingest_flush_o       (seq_ingest_flush_o),
      .seq_demap_flush_o        (seq_demap_flush_o),
      .seq_events_o             (seq_events_o),
      .desc_busy                (desc_busy),
      .desc_new_valid           (desc_new_valid),
      .snap_write               (snap_write),
      .desc_new_stale           (desc_new_stale),
      .desc_malformed           (desc_malformed),
      .snap_view                (snap_view),
      .intake_en                (intake_en),
      .tail_slot                (tail_slot),
      .ctx_valid                (ctx_valid),
      .ctx_tag                  (ctx_tag),
      .data_close               (data_close),
      .data_close_empty         (data_close_empty),
      .head_valid               (head_valid),
      .head                     (head),
      .fifo_empty               (fifo_empty),
      .hold_valid               (hold_valid),
      .mal_order                (mal_order),
      .mal_early                (mal_early),
      .mal_no_last              (mal_no_last),
      .mal_timeout              (mal_timeout),
      .data_dropped             (data_dropped),
      .data_stall               (data_stall),
      .open_valid               (open_valid),
      .data_ptr_q               (data_ptr_q),
      .open_tag                 (open_tag),
      .open_tone_count          (open_tone_count),
      .open_malformed           (open_malformed),
      .open_flushed             (open_flushed),
      .open_timeout             (open_timeout),
      .data_later_tags          (data_later_tags),
      .data_desc_pending        (data_desc_pending),
      .cand_skip                (cand_skip),
      .cand_close               (cand_close),
      .bind_go                  (bind_go),
      .bind_reads               (bind_reads),
      .bind_read_bank           (bind_read_bank),
      .bind_job_bank            (bind_job_bank),
      .bind_opener              (bind_opener),
      .bind_next_writer         (bind_next_writer),
      .bind_fills_own           (bind_fills_own),
      .job_handshake            (job_handshake),
      .job_withdraw             (job_withdraw),
      .job_unbind               (job_unbind),
      .job_detect               (job_detect),
      .job_builds               (job_builds),
      .done_hit                 (done_hit),
      .job_slot                 (job_slot),
      .bind_busy                (bind_busy),
      .late_build               (late_build),
      .ctx_q                    (ctx_q),
      .est_ptr_q                (est_ptr_q),
      .chest_closes             (chest_closes),
      .flush_start              (flush_start),
      .flush_busy_q             (flush_busy_q),
      .verdict_hit              (verdict_hit),
      .rebind                   (rebind),
      .rebind_from              (rebind_from),
      .rebind_to                (rebind_to),
      .est_clean                (est_clean),
      .free_go                  (free_go),
      .free_reads               (free_reads),
      .free_bank                (free_bank),
      .admit                    (admit),
      .admit_tone               (admit_tone),
      .ctx_ru_valid             (ctx_ru_valid)
  );

  // Split the new snapshot
  always_comb begin
    desc_snap_new.malformed   = snap_new.malformed;
    desc_snap_new.desc        = snap_new.desc;
    desc_snap_new.last_ru_end = snap_new.last_ru_end;
    desc_snap_new.cfg         = snap_new.cfg;
  end

  // Keep the descriptor snapshots
  lgm_seq_snap u_snap (
      .clk                   (clk),
      .snap_write_i          (snap_write),
      .desc_new_valid_i      (desc_new_valid),
      .tail_slot_i           (tail_slot),
      .snap_new_i            (desc_snap_new),
      .desc_malformed_i      (desc_malformed),
      .desc_new_last_ru_end_i(desc_new_last_ru_end),
      .snap_o                (desc_snaps)
  );

  // Keep the RU table snapshots
  lgm_seq_tables u_tables (
      .clk         (clk),
      .snap_write_i(snap_write),
      .tail_slot_i (tail_slot),
      .table_new_i (snap_new.ru_table),
      .tables_o    (ru_tables)
  );

  // Join the snapshot views
  always_comb begin
    for (int s = 0; s < NumContexts; s++) begin
      snap_q[s].malformed       = desc_snaps[s].malformed;
      snap_q[s].desc            = desc_snaps[s].desc;
      snap_q[s].ru_table        = ru_tables[s];
      snap_q[s].last_ru_end     = desc_snaps[s].last_ru_end;
      snap_q[s].cfg             = desc_snaps[s].cfg;
      snap_view[s].malformed    = desc_snaps[s].malformed;
      snap_view[s].tag          = desc_snaps[s].desc.tag;
      snap_view[s].ru_sel       = desc_snaps[s].desc.ru_sel;
      snap_view[s].tone_count   = desc_snaps[s].desc.tone_count;
      snap_view[s].last_ru_end  = desc_snaps[s].last_ru_end;
      snap_view[s].data_timeout = desc_snaps[s].cfg.data_timeout;
      ctx_tables[s]             = ru_tables[s];
      for (int r = 0; r < MaxRus; r++) begin
        snap_view[s].ru_valid[r] = ru_tables[s][r].valid;
        ctx_tables[s][r].valid   = ctx_ru_valid[s][r];
      end
    end
  end

  lgm_seq_desc #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES)
  ) u_desc (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .soft_reset_i          (soft_reset_i),
      .intake_en_i           (intake_en),
      .s_axis_desc_tvalid    (s_axis_desc_tvalid),
      .s_axis_desc_tready    (s_axis_desc_tready),
      .s_axis_desc_tdata     (s_axis_desc_tdata),
      .csr_seq_cfg_i         (csr_seq_cfg_i),
      .csr_seq_ru_tables_i   (csr_seq_ru_tables_i),
      .csr_seq_ru_written_i  (csr_seq_ru_written_i),
      .ctx_valid_i           (ctx_valid),
      .ctx_tag_i             (ctx_tag),
      .desc_busy_o           (desc_busy),
      .snap_write_o          (snap_write),
      .snap_new_o            (snap_new),
      .desc_new_valid_o      (desc_new_valid),
      .desc_new_last_ru_end_o(desc_new_last_ru_end),
      .desc_new_stale_o      (desc_new_stale),
      .desc_malformed_o      (desc_malformed)
  );

  // Take the data tones
  lgm_seq_data u_data (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .rst_ready_ni      (rst_ready_ni),
      .soft_reset_i      (soft_reset_i),
      .s_axis_data_tvalid(s_axis_data_tvalid),
      .s_axis_data_tready(s_axis_data_tready),
      .s_axis_data_tdata (s_axis_data_tdata),
      .s_axis_data_tuser (s_axis_data_tuser),
      .s_axis_data_tlast (s_axis_data_tlast),
      .open_valid_i      (open_valid),
      .open_slot_i       (data_ptr_q),
      .open_tag_i        (open_tag),
      .open_tone_count_i (open_tone_count),
      .open_malformed_i  (open_malformed),
      .open_flushed_i    (open_flushed),
      .open_timeout_i    (open_timeout),
      .later_tags_i      (data_later_tags),
      .desc_pending_i    (data_desc_pending),
      .close_o           (data_close),
      .close_empty_o     (data_close_empty),
      .head_valid_o      (head_valid),
      .head_o            (head),
      .pop_i             (admit),
      .fifo_empty_o      (fifo_empty),
      .hold_valid_o      (hold_valid),
      .mal_order_o       (mal_order),
      .mal_early_o       (mal_early),
      .mal_no_last_o     (mal_no_last),
      .mal_timeout_o     (mal_timeout),
      .dropped_o         (data_dropped),
      .stall_o           (data_stall)
  );

  // Bind roles and banks
  lgm_seq_bind u_bind (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .soft_reset_i          (soft_reset_i),
      .ctx_i                 (ctx_q),
      .snap_i                (snap_q),
      .ru_written_i          (csr_seq_ru_written_i),
      .est_ptr_i             (est_ptr_q),
      .chest_closes_i        (chest_closes),
      .flush_start_i         (flush_start),
      .flush_busy_i          (flush_busy_q),
      .verdict_valid_i       (track_seq_verdict_valid_i),
      .verdict_hit_i         (verdict_hit),
      .verdict_trip_i        (track_seq_verdict_i.trip),
      .free_go_i             (free_go),
      .free_reads_i          (free_reads),
      .free_bank_i           (free_bank),
      .rebind_i              (rebind),
      .rebind_from_i         (rebind_from),
      .rebind_to_i           (rebind_to),
      .cand_skip_o           (cand_skip),
      .cand_close_o          (cand_close),
      .bind_go_o             (bind_go),
      .bind_reads_o          (bind_reads),
      .bind_read_bank_o      (bind_read_bank),
      .bind_job_bank_o       (bind_job_bank),
      .bind_opener_o         (bind_opener),
      .bind_next_writer_o    (bind_next_writer),
      .bind_fills_own_o      (bind_fills_own),
      .job_handshake_o       (job_handshake),
      .job_withdraw_o        (job_withdraw),
      .job_unbind_o          (job_unbind),
      .job_detect_o          (job_detect),
      .job_builds_o          (job_builds),
      .done_hit_o            (done_hit),
      .job_slot_o            (job_slot),
      .busy_o                (bind_busy),
      .late_build_o          (late_build),
      .bg_cfg_o              (bg_cfg),
      .seq_ingest_job_valid_o(seq_ingest_job_valid_o),
      .ingest_seq_job_ready_i(ingest_seq_job_ready_i),
      .seq_ingest_job_o      (seq_ingest_job_o),
      .ingest_seq_done_i     (ingest_seq_done_i),
      .done_clean_i          (est_clean),
      .seq_ingest_bg_valid_o (seq_ingest_bg_valid_o),
      .ingest_seq_bg_ready_i (ingest_seq_bg_ready_i),
      .seq_ingest_bg_job_o   (seq_ingest_bg_job_o),
      .seq_ingest_bg_abort_o (seq_ingest_bg_abort_o),
      .ingest_seq_bg_done_i  (ingest_seq_bg_done_i),
      .seq_wbuf_cmd_valid_o  (seq_wbuf_cmd_valid_o),
      .seq_wbuf_cmd_o        (seq_wbuf_cmd_o),
      .wbuf_seq_state_i      (wbuf_seq_state_i),
      .wbuf_seq_tag_i        (wbuf_seq_tag_i)
  );

  // Issue equalizer jobs
  lgm_seq_issue #(
      .NUM_RUS(NUM_RUS)
  ) u_issue (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .soft_reset_i  (soft_reset_i),
      .admit_i       (admit),
      .admit_tone_i  (admit_tone),
      .ctx_tables_i  (ctx_tables),
      .seq_eq_valid_o(seq_eq_valid_o),
      .seq_eq_job_o  (seq_eq_job_o)
  );

  // Expose the slot registers
  always_comb begin
    for (int s = 0; s < NumContexts; s++) seq_all_ctx_cfg_o[s] = snap_q[s].cfg;
    seq_all_ctx_cfg_o[BgCtx] = bg_cfg;
  end

endmodule
