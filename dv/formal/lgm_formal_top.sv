// Control plane proof harness
module lgm_formal_top
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 2,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned MAX_TONES = 16,
    parameter int unsigned NUM_RUS = 2,
    parameter int unsigned WBUF_TONES = 16,
    parameter int unsigned ENV_MODE = 0,
    parameter int unsigned WRITE_LATENCY = 3,
    parameter int unsigned CREDIT_LATENCY = 6,
    parameter int unsigned ENV_JOB_CYCLES = 8,
    parameter int unsigned ENV_VERDICT_CYCLES = 4,
    parameter int unsigned ENV_BUILD_CYCLES = 12
) (
    input logic clk,
    input logic [5:0] pick_i,
    input logic soft_reset_i,
    input logic enable_i,
    input logic flush_i,
    input logic desc_valid_i,
    input logic [DescDataW-1:0] desc_data_i,
    input logic data_valid_i,
    input logic [ToneW-1:0] data_tone_i,
    input logic [SymbolW-1:0] data_symbol_i,
    input logic [TagW-1:0] data_tag_i,
    input logic data_last_i,
    input cfg_t cfg_i,
    input ru_table_t [NumRuTables-1:0] ru_tables_i,
    input logic [NumRuTables-1:0] ru_written_i,
    input logic est_beat_i,
    input logic est_later_i,
    input logic [TagW-1:0] est_tag_i,
    input logic job_ready_i,
    input logic job_done_i,
    input chest_status_t job_status_i,
    input logic bg_ready_i,
    input logic bg_done_i,
    input logic tone_write_i,
    input logic tone_dummy_i,
    input logic back_read_i,
    input logic verdict_valid_i,
    input logic verdict_trip_i,
    input cplx16_t verdict_corr_i,
    input logic credit_i
);

  localparam int unsigned EnvLatency = 1;
  localparam int unsigned AddrCountW = 5;

  typedef struct packed {
    logic             valid;
    logic             eoj;
    logic             dummy;
    logic [0:0]       bank;
    logic [TagW-1:0]  tag;
    logic [ToneW-1:0] addr;
  } slot_t;

  // Reset for the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Sequencer ports
  logic s_axis_desc_tready;
  logic [DescDataW-1:0] s_axis_desc_tdata;
  logic s_axis_data_tready;
  logic [DataDataW-1:0] s_axis_data_tdata;
  logic [DataUserW-1:0] s_axis_data_tuser;
  status_t seq_csr_status;
  cfg_t [NumCtxSlots-1:0] seq_all_ctx_cfg;
  logic seq_ingest_job_valid;
  logic ingest_seq_job_ready;
  chest_job_t seq_ingest_job;
  logic [NumTags-1:0] seq_ingest_later_tags;
  logic seq_ingest_desc_pending;
  logic seq_ingest_flush;
  logic ingest_seq_done;
  logic seq_ingest_bg_valid;
  logic ingest_seq_bg_ready;
  bg_job_t seq_ingest_bg_job;
  logic seq_ingest_bg_abort;
  logic ingest_seq_bg_done;
  logic track_seq_verdict_valid;
  verdict_t track_seq_verdict;
  logic seq_wbuf_cmd_valid;
  bank_cmd_t seq_wbuf_cmd;
  bank_state_e [NumBanks-1:0] wbuf_all_state;
  bank_tag_t [NumBanks-1:0] wbuf_all_tag;
  logic [NumBanks-1:0][ToneCountW-1:0] wbuf_all_watermark;
  logic seq_eq_valid;
  eq_job_t seq_eq_job;
  logic demap_seq_credit;
  logic seq_demap_flush;
  events_t seq_events;

  // Weight store ports
  logic wgen_wbuf_wr_valid;
  logic [0:0] wgen_wbuf_wr_bank;
  logic [ToneW-1:0] wgen_wbuf_wr_addr;
  logic wgen_wbuf_wr_eoj;
  logic wgen_wbuf_wr_dummy;
  logic [TagW-1:0] wgen_wbuf_wr_tag;
  logic ingest_wbuf_wr_valid;
  logic [0:0] ingest_wbuf_wr_bank;
  logic [ToneW-1:0] ingest_wbuf_wr_addr;
  logic ingest_wbuf_wr_eoj;
  logic ingest_wbuf_rd_valid;
  logic [0:0] ingest_wbuf_rd_bank;
  logic [ToneW-1:0] ingest_wbuf_rd_addr;
  logic [WordW-1:0] wbuf_ingest_rd_data;
  logic [WordW-1:0] wbuf_eq_rd_data;
  logic wbuf_eq_rd_invalid;
  events_t wbuf_events;

  // Ingest stand-in
  logic job_busy_q;
  chest_job_t job_q;
  logic [AddrCountW-1:0] job_addr_q;
  logic job_handshake;
  logic job_done;
  logic job_tone;
  logic job_flush_q;
  logic [3:0] job_age_q;

  // Background build stand-in
  logic bg_busy_q;
  logic bg_abort_seen_q;
  logic [0:0] bg_bank_q;
  logic [TagW-1:0] bg_tag_q;
  logic [ToneCountW-1:0] bg_count_q;
  logic [AddrCountW-1:0] bg_addr_q;
  logic bg_handshake;
  logic bg_done;
  logic bg_read;

  // Preprocessing pipeline stand-in
  slot_t pipe_in;
  slot_t [WRITE_LATENCY-1:0] pipe_q;
  logic pipe_clash;

  // Detector stand-in
  logic verdict_pending_q;
  logic [TagW-1:0] verdict_tag_q;

  // Equalizer and demapper stand-in
  logic [6:0] outstanding_q;
  logic [CREDIT_LATENCY-1:0] credit_line_q;

  // Mode-dependent answer bounds
  logic [4:0] done_wait_q;
  logic [4:0] verdict_wait_q;
  logic [4:0] bg_wait_q;
  logic bounded_answers;

  // Assemble the stream words
  assign s_axis_desc_tdata = desc_data_i;
  assign s_axis_data_tdata = '0;

  always_comb begin
    s_axis_data_tuser = '0;
    s_axis_data_tuser[DataToneLsb+:ToneW] = data_tone_i;
    s_axis_data_tuser[DataSymbolLsb+:SymbolW] = data_symbol_i;
    s_axis_data_tuser[DataTagLsb+:TagW] = data_tag_i;
  end

  lgm_seq #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES)
  ) u_seq (
      .clk                      (clk),
      .rst_ni                   (rst_ni),
      .rst_ready_ni             (rst_ni),
      .soft_reset_i             (soft_reset_i),
      .enable_i                 (enable_i),
      .flush_i                  (flush_i),
      .s_axis_desc_tvalid       (desc_valid_i),
      .s_axis_desc_tready       (s_axis_desc_tready),
      .s_axis_desc_tdata        (s_axis_desc_tdata),
      .s_axis_data_tvalid       (data_valid_i),
      .s_axis_data_tready       (s_axis_data_tready),
      .s_axis_data_tdata        (s_axis_data_tdata),
      .s_axis_data_tuser        (s_axis_data_tuser),
      .s_axis_data_tlast        (data_last_i),
      .s_axis_chest_tvalid      (est_later_i),
      .s_axis_chest_tuser       ({est_tag_i, ToneW'(0)}),
      .csr_seq_cfg_i            (cfg_i),
      .csr_seq_ru_tables_i      (ru_tables_i),
      .csr_seq_ru_written_i     (ru_written_i),
      .seq_csr_status_o         (seq_csr_status),
      .seq_all_ctx_cfg_o        (seq_all_ctx_cfg),
      .seq_ingest_job_valid_o   (seq_ingest_job_valid),
      .ingest_seq_job_ready_i   (ingest_seq_job_ready),
      .seq_ingest_job_o         (seq_ingest_job),
      .seq_ingest_later_tags_o  (seq_ingest_later_tags),
      .seq_ingest_desc_pending_o(seq_ingest_desc_pending),
      .seq_ingest_flush_o       (seq_ingest_flush),
      .ingest_seq_done_i        (ingest_seq_done),
      .ingest_seq_status_i      (job_status_i),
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

  lgm_wbuf #(
      .WBUF_TONES(WBUF_TONES)
  ) u_wbuf (
      .clk                    (clk),
      .rst_ni                 (rst_ni),
      .soft_reset_i           (soft_reset_i),
      .seq_wbuf_cmd_valid_i   (seq_wbuf_cmd_valid),
      .seq_wbuf_cmd_i         (seq_wbuf_cmd),
      .wbuf_all_state_o       (wbuf_all_state),
      .wbuf_all_tag_o         (wbuf_all_tag),
      .wbuf_all_watermark_o   (wbuf_all_watermark),
      .ingest_wbuf_tag_valid_i(1'b0),
      .ingest_wbuf_tag_bank_i (1'b0),
      .ingest_wbuf_tag_scale_i('0),
      .ingest_wbuf_tag_noise_i('0),
      .wgen_wbuf_wr_valid_i   (wgen_wbuf_wr_valid),
      .wgen_wbuf_wr_bank_i    (wgen_wbuf_wr_bank),
      .wgen_wbuf_wr_addr_i    (wgen_wbuf_wr_addr),
      .wgen_wbuf_wr_data_i    ('0),
      .wgen_wbuf_wr_eoj_i     (wgen_wbuf_wr_eoj),
      .wgen_wbuf_wr_dummy_i   (wgen_wbuf_wr_dummy),
      .wgen_wbuf_wr_tag_i     (wgen_wbuf_wr_tag),
      .ingest_wbuf_wr_valid_i (ingest_wbuf_wr_valid),
      .ingest_wbuf_wr_bank_i  (ingest_wbuf_wr_bank),
      .ingest_wbuf_wr_addr_i  (ingest_wbuf_wr_addr),
      .ingest_wbuf_wr_data_i  ('0),
      .ingest_wbuf_wr_eoj_i   (ingest_wbuf_wr_eoj),
      .ingest_wbuf_rd_valid_i (ingest_wbuf_rd_valid),
      .ingest_wbuf_rd_bank_i  (ingest_wbuf_rd_bank),
      .ingest_wbuf_rd_addr_i  (ingest_wbuf_rd_addr),
      .wbuf_ingest_rd_data_o  (wbuf_ingest_rd_data),
      .eq_wbuf_rd_valid_i     (seq_eq_valid),
      .eq_wbuf_rd_bank_i      (seq_eq_job.bank),
      .eq_wbuf_rd_addr_i      (seq_eq_job.tone),
      .wbuf_eq_rd_data_o      (wbuf_eq_rd_data),
      .wbuf_eq_rd_invalid_o   (wbuf_eq_rd_invalid),
      .wbuf_events_o          (wbuf_events)
  );

  // Hold presented stream beats until they are taken
  logic desc_wait_q;
  logic [DescDataW-1:0] desc_data_q;
  logic data_wait_q;
  logic [ToneW-1:0] data_tone_q;
  logic [SymbolW-1:0] data_symbol_q;
  logic [TagW-1:0] data_tag_q;
  logic data_last_q;

  always_ff @(posedge clk) begin
    desc_wait_q   <= rst_ni && desc_valid_i && !s_axis_desc_tready;
    desc_data_q   <= desc_data_i;
    data_wait_q   <= rst_ni && data_valid_i && !s_axis_data_tready;
    data_tone_q   <= data_tone_i;
    data_symbol_q <= data_symbol_i;
    data_tag_q    <= data_tag_i;
    data_last_q   <= data_last_i;
  end

  always @(posedge clk) begin
    if (desc_wait_q) assume (desc_valid_i && (desc_data_i == desc_data_q));
    if (data_wait_q) begin
      assume (data_valid_i && (data_tone_i == data_tone_q)
              && (data_symbol_i == data_symbol_q) && (data_tag_i == data_tag_q)
              && (data_last_i == data_last_q));
    end
  end

  // Take and close estimate jobs
  assign job_done = job_done_i && job_busy_q;
  assign ingest_seq_job_ready = job_ready_i && (!job_busy_q || job_done);
  assign job_handshake = seq_ingest_job_valid && ingest_seq_job_ready;
  assign ingest_seq_done = job_done;
  assign job_tone = tone_write_i && job_busy_q && !seq_ingest_flush
      && ({1'b0, job_addr_q} < job_q.tone_count);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= 1'b0;
      job_q      <= '0;
      job_addr_q <= '0;
    end else if (soft_reset_i) begin
      job_busy_q <= 1'b0;
      job_addr_q <= '0;
    end else begin
      if (job_handshake) begin
        job_busy_q <= 1'b1;
        job_q      <= seq_ingest_job;
        job_addr_q <= '0;
      end else begin
        if (job_done) job_busy_q <= 1'b0;
        if (job_tone && ((job_q.role == RoleCompute) || (job_q.role == RoleStoreH))) begin
          job_addr_q <= job_addr_q + AddrCountW'(1);
        end
      end
    end
  end

  // Close a flushed job as ingest does
  // Ingest ignores the flush until its setup has run, so a job taken just before the flush can
  // stay open for IngestSetupLatency cycles. It then closes with an empty status.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_flush_q <= 1'b0;
      job_age_q   <= '0;
    end else begin
      job_flush_q <= seq_ingest_flush && job_busy_q && !job_done && !soft_reset_i;
      if (job_handshake) job_age_q <= '0;
      else if (job_busy_q && (job_age_q != '1)) job_age_q <= job_age_q + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_ni && job_busy_q && job_flush_q
        && (job_age_q >= 4'(lgm_front_pkg::IngestSetupLatency))) begin
      assume (job_done_i);
    end
    if (rst_ni && job_done && job_flush_q) assume (job_status_i == '0);
  end

  // Write H words of a store job directly
  assign ingest_wbuf_wr_valid = job_tone && (job_q.role == RoleStoreH);
  assign ingest_wbuf_wr_bank = job_q.bank;
  assign ingest_wbuf_wr_addr = ToneW'(job_addr_q);
  assign ingest_wbuf_wr_eoj = job_done && (job_q.role == RoleStoreH);

  // Run the background build
  assign bg_handshake = seq_ingest_bg_valid && ingest_seq_bg_ready;
  assign ingest_seq_bg_ready = bg_ready_i && !bg_busy_q;
  assign bg_done = bg_done_i && bg_busy_q;
  assign ingest_seq_bg_done = bg_done;

  // Skip a read-back in a cycle in which the pipeline writes the same bank
  assign bg_read = back_read_i && bg_busy_q && !bg_abort_seen_q && !bg_done
      && ({1'b0, bg_addr_q} < bg_count_q)
      && !(wgen_wbuf_wr_valid && (wgen_wbuf_wr_bank == bg_bank_q));
  assign ingest_wbuf_rd_valid = bg_read;
  assign ingest_wbuf_rd_bank = bg_bank_q;
  assign ingest_wbuf_rd_addr = ToneW'(bg_addr_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_busy_q       <= 1'b0;
      bg_abort_seen_q <= 1'b0;
      bg_bank_q       <= '0;
      bg_tag_q        <= '0;
      bg_count_q      <= '0;
      bg_addr_q       <= '0;
    end else if (soft_reset_i) begin
      bg_busy_q       <= 1'b0;
      bg_abort_seen_q <= 1'b0;
      bg_addr_q       <= '0;
    end else begin
      if (bg_handshake) begin
        bg_busy_q       <= 1'b1;
        bg_abort_seen_q <= 1'b0;
        bg_bank_q       <= seq_ingest_bg_job.bank;
        bg_tag_q        <= seq_ingest_bg_job.tag;
        bg_count_q      <= seq_ingest_bg_job.tone_count;
        bg_addr_q       <= '0;
      end else begin
        if (bg_done) bg_busy_q <= 1'b0;
        if (seq_ingest_bg_abort && bg_busy_q) bg_abort_seen_q <= 1'b1;
        if (bg_read) bg_addr_q <= bg_addr_q + AddrCountW'(1);
      end
    end
  end

  // Feed the fixed-latency write pipeline from compute jobs and the build
  always_comb begin
    pipe_in = '0;
    if (job_busy_q && (job_q.role == RoleCompute) && (job_tone || job_done)) begin
      pipe_in.valid = 1'b1;
      pipe_in.eoj   = job_done;
      pipe_in.dummy = !job_tone || (job_done && tone_dummy_i);
      pipe_in.bank  = job_q.bank;
      pipe_in.tag   = job_q.tag;
      pipe_in.addr  = ToneW'(job_addr_q);
    end else if (bg_busy_q && (bg_read || bg_done)) begin
      pipe_in.valid = 1'b1;
      pipe_in.eoj   = bg_done;
      pipe_in.dummy = !bg_read;
      pipe_in.bank  = bg_bank_q;
      pipe_in.tag   = bg_tag_q;
      pipe_in.addr  = ToneW'(bg_addr_q);
    end
  end

  assign pipe_clash = job_busy_q && (job_q.role == RoleCompute) && (job_tone || job_done)
      && bg_busy_q && (bg_read || bg_done);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else if (soft_reset_i) begin
      pipe_q <= '0;
    end else begin
      pipe_q[0] <= pipe_in;
      for (int stage = 1; stage < WRITE_LATENCY; stage++) pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  assign wgen_wbuf_wr_valid = pipe_q[WRITE_LATENCY-1].valid;
  assign wgen_wbuf_wr_bank = pipe_q[WRITE_LATENCY-1].bank;
  assign wgen_wbuf_wr_addr = pipe_q[WRITE_LATENCY-1].addr;
  assign wgen_wbuf_wr_eoj = pipe_q[WRITE_LATENCY-1].eoj;
  assign wgen_wbuf_wr_dummy = pipe_q[WRITE_LATENCY-1].dummy;
  assign wgen_wbuf_wr_tag = pipe_q[WRITE_LATENCY-1].tag;

  // Answer every job that asks for a verdict with one verdict
  assign track_seq_verdict_valid = verdict_valid_i && verdict_pending_q;
  assign track_seq_verdict.trip = verdict_trip_i;
  assign track_seq_verdict.tag = verdict_tag_q;
  assign track_seq_verdict.corr = verdict_corr_i;
  assign track_seq_verdict.derate = PacketDerateOne;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_pending_q <= 1'b0;
      verdict_tag_q     <= '0;
    end else if (soft_reset_i) begin
      verdict_pending_q <= 1'b0;
    end else if (job_handshake && seq_ingest_job.detect) begin
      verdict_pending_q <= 1'b1;
      verdict_tag_q     <= seq_ingest_job.tag;
    end else if (track_seq_verdict_valid) begin
      verdict_pending_q <= 1'b0;
    end
  end

  // Return credits, at any time or after a fixed delay
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      credit_line_q <= '0;
    end else if (soft_reset_i) begin
      outstanding_q <= '0;
      credit_line_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 7'(seq_eq_valid) - 7'(demap_seq_credit);
      credit_line_q <= {credit_line_q[CREDIT_LATENCY-2:0], seq_eq_valid};
    end
  end

  if (ENV_MODE == EnvLatency) begin : g_fixed_credit
    assign demap_seq_credit = credit_line_q[CREDIT_LATENCY-1];
  end else begin : g_free_credit
    assign demap_seq_credit = credit_i && (outstanding_q != '0);
  end

  // Bound the answers of ingest, track and the build where the mode asks for it
  assign bounded_answers = (ENV_MODE == EnvLatency);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q    <= '0;
      verdict_wait_q <= '0;
      bg_wait_q      <= '0;
    end else begin
      done_wait_q <= (job_busy_q && !job_done && !soft_reset_i) ? done_wait_q + 5'd1 : '0;
      verdict_wait_q <= (verdict_pending_q && !job_busy_q && !track_seq_verdict_valid
                         && !soft_reset_i) ? verdict_wait_q + 5'd1 : '0;
      bg_wait_q <= (bg_busy_q && !bg_done && !soft_reset_i) ? bg_wait_q + 5'd1 : '0;
    end
  end

  always @(posedge clk) begin
    if (bounded_answers) begin
      assume (done_wait_q < 5'(ENV_JOB_CYCLES));
      assume (verdict_wait_q < 5'(ENV_VERDICT_CYCLES));
      assume (bg_wait_q < 5'(ENV_BUILD_CYCLES));
      assume (!seq_ingest_job_valid || job_busy_q || job_ready_i);
      assume (!seq_ingest_bg_valid || bg_busy_q || bg_ready_i);
    end
  end

endmodule
