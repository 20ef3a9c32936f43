// Sequencer unit testbench
module tb_lgm_seq
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 4,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES   = 64,
    parameter int unsigned NUM_RUS     = 4,
    parameter int unsigned WBUF_TONES  = 64
);

  localparam int VerdictLatency = 20;
  localparam int ReadSample = WbufRdLat + 1;
  localparam int Watchdog = 200000;

  // Word marks written by the preprocessing stand-in
  localparam logic [3:0] KindWeights = 4'd0;
  localparam logic [3:0] KindH = 4'd1;

  localparam int CorrNone = -1;
  localparam int CorrAny = -2;
  localparam int SrcAny = -1;

  typedef struct {
    int tag;
    int tones;
    int symbols;
    int tone_field;
    policy_e policy;
    int nw_code;
    int chain_mask;
    int ru_sel;
    int exp_reason;
    int exp_role;
    int exp_src;
    int exp_corr;
    bit exp_detect;
    bit trip;
    bit est_send;
    int est_tones;
    bit est_last;
    bit est_order_error;
    int est_delay;
    int data_bad_beat;
    int data_early_beat;
    bit data_no_last;
    int data_pause;
    int data_stop;
  } pkt_t;

  typedef struct {
    int pkt;
    int tag;
    int tones;
    bit last;
    longint avail;
    int seq;
  } est_t;

  typedef struct {
    logic [DataUserW-1:0] tuser;
    logic [DataDataW-1:0] tdata;
    bit tlast;
    int gap;
    int seq;
    int pkt;
  } beat_t;

  typedef struct {
    int pkt;
    int tag;
    int symbol;
    int tone;
    int reason;
    bit last;
    logic [31:0] sig;
    cplx16_t phase;
    bit flushable;
  } expect_t;

  typedef struct {
    longint due;
    int bank;
    int addr;
    logic [WordW-1:0] word;
    bit eoj;
    bit dummy;
    int tag;
  } write_t;

  typedef struct {
    longint due;
    int tag;
    bit trip;
    cplx16_t corr;
  } verdict_s;

  typedef struct {
    longint at;
    eq_job_t job;
    int src;
    bit check;
  } eq_read_t;

  typedef struct {
    longint at;
    int tone;
    int bank;
  } back_read_t;

  // Clock, reset and control
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   soft_reset = 1'b0;
  logic   enable = 1'b1;
  logic   flush = 1'b0;
  longint cyc = 0;

  always #5 clk = !clk;

  // Interfaces
  logic s_axis_desc_tvalid = 1'b0;
  logic s_axis_desc_tready;
  logic [DescDataW-1:0] s_axis_desc_tdata = '0;
  logic s_axis_data_tvalid = 1'b0;
  logic s_axis_data_tready;
  logic [DataDataW-1:0] s_axis_data_tdata = '0;
  logic [DataUserW-1:0] s_axis_data_tuser = '0;
  logic s_axis_data_tlast = 1'b0;
  logic chest_valid = 1'b0;
  logic [ChestUserW-1:0] chest_user = '0;
  cfg_t cfg = '0;
  ru_table_t [NumRuTables-1:0] ru_tables = '0;
  logic [NumRuTables-1:0] ru_written = '0;
  status_t status;
  cfg_t [NumCtxSlots-1:0] ctx_cfg;
  logic job_valid;
  logic job_ready = 1'b0;
  chest_job_t job;
  logic [NumTags-1:0] later_tags;
  logic desc_pending;
  logic ing_flush;
  logic ing_done = 1'b0;
  chest_status_t ing_status = '0;
  logic bg_valid;
  logic bg_ready = 1'b0;
  bg_job_t bg_job;
  logic bg_abort;
  logic bg_done = 1'b0;
  logic verdict_valid = 1'b0;
  verdict_t verdict = '0;
  logic cmd_valid;
  bank_cmd_t cmd;
  bank_state_e [NumBanks-1:0] bank_state;
  bank_tag_t [NumBanks-1:0] bank_tag;
  logic [NumBanks-1:0][ToneCountW-1:0] bank_mark;
  logic eq_valid;
  eq_job_t eq_job;
  logic credit = 1'b0;
  logic demap_flush;
  events_t seq_events;
  events_t wbuf_events;

  logic tag_valid = 1'b0;
  logic [0:0] tag_bank = '0;
  logic wgen_valid = 1'b0;
  logic [0:0] wgen_bank = '0;
  logic [ToneW-1:0] wgen_addr = '0;
  logic [WordW-1:0] wgen_word = '0;
  logic wgen_eoj = 1'b0;
  logic wgen_dummy = 1'b0;
  logic [TagW-1:0] wgen_tag = '0;
  logic hw_valid = 1'b0;
  logic [0:0] hw_bank = '0;
  logic [ToneW-1:0] hw_addr = '0;
  logic [WordW-1:0] hw_word = '0;
  logic hw_eoj = 1'b0;
  logic back_valid = 1'b0;
  logic [0:0] back_bank = '0;
  logic [ToneW-1:0] back_addr = '0;
  logic [WordW-1:0] back_data;
  logic eq_rd_valid = 1'b0;
  logic [0:0] eq_rd_bank = '0;
  logic [ToneW-1:0] eq_rd_addr = '0;
  logic [WordW-1:0] eq_rd_data;
  logic eq_rd_invalid;

  lgm_seq #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES)
  ) dut (
      .clk                      (clk),
      .rst_ni                   (rst_n),
      .rst_ready_ni             (rst_n),
      .soft_reset_i             (soft_reset),
      .enable_i                 (enable),
      .flush_i                  (flush),
      .s_axis_desc_tvalid       (s_axis_desc_tvalid),
      .s_axis_desc_tready       (s_axis_desc_tready),
      .s_axis_desc_tdata        (s_axis_desc_tdata),
      .s_axis_data_tvalid       (s_axis_data_tvalid),
      .s_axis_data_tready       (s_axis_data_tready),
      .s_axis_data_tdata        (s_axis_data_tdata),
      .s_axis_data_tuser        (s_axis_data_tuser),
      .s_axis_data_tlast        (s_axis_data_tlast),
      .s_axis_chest_tvalid      (chest_valid),
      .s_axis_chest_tuser       (chest_user),
      .csr_seq_cfg_i            (cfg),
      .csr_seq_ru_tables_i      (ru_tables),
      .csr_seq_ru_written_i     (ru_written),
      .seq_csr_status_o         (status),
      .seq_all_ctx_cfg_o        (ctx_cfg),
      .seq_ingest_job_valid_o   (job_valid),
      .ingest_seq_job_ready_i   (job_ready),
      .seq_ingest_job_o         (job),
      .seq_ingest_later_tags_o  (later_tags),
      .seq_ingest_desc_pending_o(desc_pending),
      .seq_ingest_flush_o       (ing_flush),
      .ingest_seq_done_i        (ing_done),
      .ingest_seq_status_i      (ing_status),
      .seq_ingest_bg_valid_o    (bg_valid),
      .ingest_seq_bg_ready_i    (bg_ready),
      .seq_ingest_bg_job_o      (bg_job),
      .seq_ingest_bg_abort_o    (bg_abort),
      .ingest_seq_bg_done_i     (bg_done),
      .track_seq_verdict_valid_i(verdict_valid),
      .track_seq_verdict_i      (verdict),
      .seq_wbuf_cmd_valid_o     (cmd_valid),
      .seq_wbuf_cmd_o           (cmd),
      .wbuf_seq_state_i         (bank_state),
      .wbuf_seq_tag_i           (bank_tag),
      .wbuf_seq_watermark_i     (bank_mark),
      .seq_eq_valid_o           (eq_valid),
      .seq_eq_job_o             (eq_job),
      .demap_seq_credit_i       (credit),
      .seq_demap_flush_o        (demap_flush),
      .seq_events_o             (seq_events)
  );

  lgm_wbuf #(
      .WBUF_TONES(WBUF_TONES)
  ) u_wbuf (
      .clk                    (clk),
      .rst_ni                 (rst_n),
      .soft_reset_i           (soft_reset),
      .seq_wbuf_cmd_valid_i   (cmd_valid),
      .seq_wbuf_cmd_i         (cmd),
      .wbuf_all_state_o       (bank_state),
      .wbuf_all_tag_o         (bank_tag),
      .wbuf_all_watermark_o   (bank_mark),
      .ingest_wbuf_tag_valid_i(tag_valid),
      .ingest_wbuf_tag_bank_i (tag_bank),
      .ingest_wbuf_tag_scale_i('0),
      .ingest_wbuf_tag_noise_i('0),
      .wgen_wbuf_wr_valid_i   (wgen_valid),
      .wgen_wbuf_wr_bank_i    (wgen_bank),
      .wgen_wbuf_wr_addr_i    (wgen_addr),
      .wgen_wbuf_wr_data_i    (wword_t'(wgen_word)),
      .wgen_wbuf_wr_eoj_i     (wgen_eoj),
      .wgen_wbuf_wr_dummy_i   (wgen_dummy),
      .wgen_wbuf_wr_tag_i     (wgen_tag),
      .ingest_wbuf_wr_valid_i (hw_valid),
      .ingest_wbuf_wr_bank_i  (hw_bank),
      .ingest_wbuf_wr_addr_i  (hw_addr),
      .ingest_wbuf_wr_data_i  (hword_t'(hw_word)),
      .ingest_wbuf_wr_eoj_i   (hw_eoj),
      .ingest_wbuf_rd_valid_i (back_valid),
      .ingest_wbuf_rd_bank_i  (back_bank),
      .ingest_wbuf_rd_addr_i  (back_addr),
      .wbuf_ingest_rd_data_o  (back_data),
      .eq_wbuf_rd_valid_i     (eq_rd_valid),
      .eq_wbuf_rd_bank_i      (eq_rd_bank),
      .eq_wbuf_rd_addr_i      (eq_rd_addr),
      .wbuf_eq_rd_data_o      (eq_rd_data),
      .wbuf_eq_rd_invalid_o   (eq_rd_invalid),
      .wbuf_events_o          (wbuf_events)
  );

  // Test state
  string test_name;
  int seed;
  int errors = 0;
  pkt_t pkts[$];
  est_t est_q[$];
  beat_t beat_q[$];
  logic [DescDataW-1:0] desc_q[$];
  int desc_queued = 0;
  int desc_presented = 0;
  int desc_seen = 0;
  expect_t expect_q[$];
  int roles_seen[$];
  bit detect_seen[$];
  int role_pkt[$];
  bit flush_seen = 1'b0;
  int desc_gap = 0;
  int data_gap_max = 3;
  int est_gap_max = 1;
  int credit_delay_max = 30;
  int stall_percent = 5;

  // Event counts
  int count_packet = 0;
  int count_malformed[NumMalformed];
  int count_dropped = 0;
  int count_stall = 0;
  int count_late = 0;
  int count_flush_done = 0;
  int count_read_invalid = 0;
  int count_chest_dropped = 0;
  int count_tones = 0;
  int count_flush_tones = 0;
  int count_no_read = 0;
  int data_taken[int];
  longint desc_present_at[$];
  longint job_taken_at[$];
  longint est_done_at[int];
  longint busy_fall_at = -1;
  bit busy_seen = 1'b0;
  longint desc_taken_at[$];
  longint data_take_at = -1;
  longint timeout_delays[$];

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic cplx16_t corr_of(input int p);
    cplx16_t value;
    value.i = 16'(16000 + p);
    value.q = 16'(p);
    return value;
  endfunction

  // Tones erased before equalization, which read no weight word
  function automatic bit no_read(input logic [3:0] reason);
    return (reason == ReasonDescError) || (reason == ReasonDataIndex)
        || (reason == ReasonEstMissing);
  endfunction

  function automatic logic [WordW-1:0] word_of(input logic [3:0] kind, input int p, input int tone);
    logic [WordW-1:0] word;
    word = '0;
    word[15:0] = 16'(p);
    word[27:16] = 12'(tone);
    word[31:28] = kind;
    return word;
  endfunction

  // Count events every cycle
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      count_packet += int'(seq_events.packet);
      for (int m = 0; m < NumMalformed; m++) count_malformed[m] += int'(seq_events.malformed[m]);
      count_dropped += int'(seq_events.data_dropped);
      count_stall += int'(seq_events.fifo_stall);
      count_late += int'(seq_events.late_build);
      count_flush_done += int'(seq_events.flush_done);
      count_read_invalid += int'(wbuf_events.bank_read_invalid);
    end
    if (soft_reset && (s_axis_desc_tready || s_axis_data_tready)) begin
      fail("TREADY high during soft reset");
    end
    if (!rst_n && s_axis_data_tready) fail("data TREADY high while rst_ni is low");

    // Measure each data timeout from the newest beat taken
    if (rst_n && s_axis_data_tvalid && s_axis_data_tready) data_take_at = cyc;
    if (rst_n && seq_events.malformed[MalDataTimeout]) timeout_delays.push_back(cyc - data_take_at);
    if (busy_seen && !status.flush_busy) busy_fall_at = cyc;
    busy_seen = status.flush_busy;
  end

  // Drive descriptors
  bit drop_traffic = 1'b0;
  bit desc_hold = 1'b0;
  bit desc_busy = 1'b0;
  int desc_wait = 0;
  always @(posedge clk) begin
    if (!rst_n || drop_traffic) begin
      s_axis_desc_tvalid <= 1'b0;
      desc_busy = 1'b0;
      desc_wait = 0;
    end else begin
      if (desc_busy && s_axis_desc_tready) begin
        void'(desc_q.pop_front());
        desc_taken_at.push_back(cyc);
        desc_busy = 1'b0;
        desc_wait = desc_gap;
        s_axis_desc_tvalid <= 1'b0;
      end
      if (!desc_busy) begin
        if (desc_wait > 0) begin
          desc_wait--;
        end else if (desc_q.size() && !desc_hold) begin
          s_axis_desc_tvalid <= 1'b1;
          s_axis_desc_tdata  <= desc_q[0];
          desc_busy = 1'b1;
          desc_presented++;
          desc_present_at.push_back(cyc);
        end
      end
    end
  end

  // Note the cycle in which the bank of each fill job leaves WRITING, by the job's tag
  int build_bank[int];
  longint build_end_at[int];
  always @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      build_bank.delete();
    end else begin
      int ended[$];
      ended.delete();
      foreach (build_bank[t]) if (bank_state[build_bank[t]] != BankWriting) ended.push_back(t);
      foreach (ended[i]) begin
        build_end_at[ended[i]] = cyc;
        build_bank.delete(ended[i]);
      end
      if (job_valid && job_ready && (job.role == RoleCompute)) build_bank[int'(job.tag)] = int'(job.bank);
    end
  end

  // Count the cycles in which a job of the watched tag is presented
  int watch_tag = -1;
  int watch_jobs = 0;
  always @(posedge clk) begin
    if (rst_n && job_valid && (int'(job.tag) == watch_tag)) watch_jobs++;
  end

  // Count a descriptor as presented from the cycle after its TVALID rises, so that no beat of
  // its packet comes ahead of it
  always @(posedge clk) desc_seen <= desc_presented;

  // Drive data beats
  bit data_busy = 1'b0;
  bit data_hold = 1'b0;
  int data_wait = 0;
  always @(posedge clk) begin
    if (!rst_n || drop_traffic) begin
      s_axis_data_tvalid <= 1'b0;
      data_busy = 1'b0;
      data_wait = 0;
    end else begin
      if (data_busy && s_axis_data_tready) begin
        beat_t taken;
        taken = beat_q.pop_front();
        if (data_taken.exists(taken.pkt)) data_taken[taken.pkt]++;
        else data_taken[taken.pkt] = 1;
        data_busy = 1'b0;
        s_axis_data_tvalid <= 1'b0;
        if (beat_q.size()) data_wait = beat_q[0].gap + rand_range(0, data_gap_max);
      end
      if (!data_busy) begin
        if (data_wait > 0) begin
          data_wait--;
        end else if (beat_q.size() && !data_hold && (desc_seen > beat_q[0].seq)) begin
          s_axis_data_tvalid <= 1'b1;
          s_axis_data_tuser  <= beat_q[0].tuser;
          s_axis_data_tdata  <= beat_q[0].tdata;
          s_axis_data_tlast  <= beat_q[0].tlast;
          data_busy = 1'b1;
        end
      end
    end
  end

  // Preprocessing stand-in: ingest, the write pipeline, background build and detector
  typedef enum int {
    IngIdle,
    IngRun,
    IngWaitClose
  } ing_state_e;

  ing_state_e ing_state = IngIdle;
  longint drop_done_at = -1;
  bit chest_shown = 1'b0;
  longint recovery_max = 0;
  longint alloc_at[NumContexts];

  // Note when each slot takes its packet
  always @(posedge clk) begin
    if (dut.desc_new_valid) alloc_at[dut.u_ctx.tail_slot] <= cyc;
  end
  bit ing_take_close = 1'b0;
  bit take_hold = 1'b0;
  bit take_first = 1'b0;
  chest_job_t ing_job;
  est_t ing_est;
  int ing_tone = 0;
  int ing_got = 0;
  write_t pipe_q[$];
  longint pipe_last = 0;
  verdict_s verdict_q[$];
  bit bg_run = 1'b0;
  bg_job_t bg_cur;
  int bg_issue = 0;
  longint bg_next = 0;
  back_read_t back_q[$];
  int bg_wait = 0;
  int abort_wait = -1;

  // Default weight write latency, raised by a test that needs a slow preprocessing chain
  int write_latency = 24;

  function automatic void pipe_push(input int bank, input int addr, input logic [WordW-1:0] word,
                                    input bit eoj, input bit dummy, input int tag);
    write_t entry;
    entry.due   = (cyc + write_latency > pipe_last + 1) ? cyc + write_latency : pipe_last + 1;
    entry.bank  = bank;
    entry.addr  = addr;
    entry.word  = word;
    entry.eoj   = eoj;
    entry.dummy = dummy;
    entry.tag   = tag;
    pipe_last   = entry.due;
    pipe_q.push_back(entry);
  endfunction

  function automatic bit pipe_writes(input int bank);
    foreach (pipe_q[k]) if ((pipe_q[k].due == cyc) && (pipe_q[k].bank == bank)) return 1'b1;
    return 1'b0;
  endfunction

  // Write the end of job of a fill job and queue the verdict of a detect job
  function automatic void ingest_close(input bit need_eoj, input bit trip, input int p);
    verdict_s v;
    if (need_eoj && (ing_job.role == RoleCompute)) begin
      pipe_push(ing_job.bank, 0, '0, 1'b1, 1'b1, int'(ing_job.tag));
    end
    if (need_eoj && (ing_job.role == RoleStoreH)) begin
      hw_valid <= 1'b0;
      hw_eoj   <= 1'b1;
      hw_bank  <= ing_job.bank;
    end
    if (ing_job.detect) begin
      v.due  = cyc + VerdictLatency;
      v.tag  = ing_job.tag;
      v.trip = trip;
      v.corr = corr_of(p);
      verdict_q.push_back(v);
    end
    ing_state = IngIdle;
  endfunction

  function automatic void ingest_finish(input bit closed, input bit need_eoj);
    chest_status_t st;
    int p;
    p = ing_est.pkt;
    st = '0;
    st.closed_by_tag = closed;
    st.early_last = !closed && (ing_got < int'(ing_job.tone_count)) && (ing_job.role != RoleDrop);
    st.order_error = (p >= 0) && pkts[p].est_order_error;
    st.watermark = ToneCountW'(ing_got);
    if (p >= 0) est_done_at[p] = cyc;
    ing_status <= st;
    ing_done   <= 1'b1;
    drop_done_at = (ing_job.role == RoleDrop) ? cyc : -1;
    ingest_close(need_eoj, closed || st.early_last || ((p >= 0) && pkts[p].trip), p);
  endfunction

  // Close a job on the flush line with an end of job and no framing status
  function automatic void ingest_flush_close();
    $display("[%0d] ingest closes the job of tag %0d on the flush after %0d tones", cyc,
             ing_job.tag, ing_got);
    ing_status <= '0;
    ing_done   <= 1'b1;
    ingest_close(1'b1, 1'b0, ing_est.pkt);
  endfunction

  always @(posedge clk) begin
    job_ready     <= 1'b0;
    ing_done      <= 1'b0;
    tag_valid     <= 1'b0;
    hw_valid      <= 1'b0;
    hw_eoj        <= 1'b0;
    wgen_valid    <= 1'b0;
    wgen_eoj      <= 1'b0;
    wgen_dummy    <= 1'b0;
    back_valid    <= 1'b0;
    bg_ready      <= 1'b0;
    bg_done       <= 1'b0;
    verdict_valid <= 1'b0;
    if (!rst_n || soft_reset) begin
      ing_state = IngIdle;
      pipe_q.delete();
      verdict_q.delete();
      back_q.delete();
      bg_run = 1'b0;
      abort_wait = -1;
    end else begin
      // Drop only the beat the sequencer saw, because it holds a beat by its tag
      chest_shown = chest_valid && (est_q.size() != 0)
          && (chest_user[ToneW+:TagW] == TagW'(est_q[0].tag));

      // Take, close or drop against the estimate stream
      unique case (ing_state)
        IngIdle: begin
          if (job_valid && job_ready) begin
            if (take_first && (est_q[0].tag != int'(job.tag))) begin
              fail($sformatf(
                   "job of tag %0d taken against estimates of tag %0d", job.tag, est_q[0].tag));
            end
            roles_seen.push_back(int'(job.role));
            detect_seen.push_back(job.detect);
            role_pkt.push_back(ing_take_close ? -1 : est_q[0].pkt);
            if ((drop_done_at >= 0) && (job.role != RoleDrop)) begin
              longint start;
              start = (alloc_at[job.ctx] > drop_done_at) ? alloc_at[job.ctx] : drop_done_at;
              if (cyc - start > recovery_max) recovery_max = cyc - start;
            end
            drop_done_at = -1;
            job_taken_at.push_back(cyc);
            ing_job  = job;
            ing_got  = 0;
            ing_tone = 0;
            if (ing_take_close) begin
              ing_est.pkt = -1;
              ingest_finish(1'b1, 1'b1);
            end else begin
              ing_est   = est_q.pop_front();
              ing_state = IngRun;
              if ((job.role == RoleCompute) || (job.role == RoleStoreH)) begin
                tag_valid <= 1'b1;
                tag_bank  <= job.bank;
              end
            end
          end else if (est_q.size() && (est_q[0].avail <= cyc) && (desc_seen > est_q[0].seq)) begin
            // Offer to take the next job before it is presented, as ingest does with a beat waiting
            if (take_first) begin
              job_ready <= 1'b1;
              ing_take_close = 1'b0;
            end else if (job_valid && (est_q[0].tag == int'(job.tag))) begin
              job_ready <= !take_hold;
              ing_take_close = 1'b0;
            end else if (job_valid && later_tags[est_q[0].tag]) begin
              job_ready <= !take_hold;
              ing_take_close = 1'b1;
            end else if (!later_tags[est_q[0].tag] && !desc_pending && chest_shown) begin
              $display("[%0d] ingest drops estimates of packet %0d", cyc, est_q[0].pkt);
              count_chest_dropped++;
              void'(est_q.pop_front());
            end
          end
        end
        IngRun: begin
          if (ing_flush) begin
            ingest_flush_close();
          end else if (rand_range(0, 99) >= est_gap_max) begin
            bit eoj;
            eoj = (ing_tone == ing_est.tones - 1) && ing_est.last;
            if (ing_job.role == RoleCompute) begin
              pipe_push(ing_job.bank, ing_tone, word_of(KindWeights, ing_est.pkt, ing_tone), eoj,
                        1'b0, int'(ing_job.tag));
            end else if (ing_job.role == RoleStoreH) begin
              hw_valid <= 1'b1;
              hw_bank  <= ing_job.bank;
              hw_addr  <= ToneW'(ing_tone);
              hw_word  <= word_of(KindH, ing_est.pkt, ing_tone);
              hw_eoj   <= eoj;
            end
            ing_tone++;
            ing_got++;
            if (ing_tone >= ing_est.tones) begin
              if (ing_est.last) ingest_finish(1'b0, 1'b0);
              else ing_state = IngWaitClose;
            end
          end
        end
        default: begin
          if (ing_flush) begin
            ingest_flush_close();
          end else if (est_q.size() && (est_q[0].avail <= cyc) && (desc_seen > est_q[0].seq)) begin
            if (later_tags[est_q[0].tag]) begin
              ingest_finish(1'b1, 1'b1);
            end else if (!desc_pending && chest_shown) begin
              count_chest_dropped++;
              void'(est_q.pop_front());
            end
          end
        end
      endcase

      // Show the sequencer the estimate beat that waits for a job
      chest_valid <= (ing_state != IngRun) && (est_q.size() != 0) && (est_q[0].avail <= cyc)
          && (desc_seen > est_q[0].seq);
      chest_user  <= (est_q.size() != 0) ? {TagW'(est_q[0].tag), ToneW'(0)} : '0;

      // Run the background build
      if (!bg_run && bg_valid && bg_ready) begin
        bg_run   = 1'b1;
        bg_cur   = bg_job;
        bg_issue = 0;
        bg_next  = cyc;
        $display("[%0d] build of bank %0d from tag %0d starts, interval %0d", cyc, bg_job.bank,
                 bg_job.tag, bg_job.interval);
      end else if (!bg_run && bg_valid) begin
        if (bg_wait > 0) bg_wait--;
        else begin
          bg_ready <= 1'b1;
          bg_wait = rand_range(0, 4);
        end
      end
      // Acknowledge an abort after the slots already inside ingest have left
      if (bg_run && bg_abort) begin
        abort_wait = rand_range(0, 120);
        back_q.delete();
        $display("[%0d] build of bank %0d aborted, end of job in %0d cycles", cyc, bg_cur.bank,
                 abort_wait);
      end
      if (bg_run && (abort_wait == 0)) begin
        pipe_push(bg_cur.bank, 0, '0, 1'b1, 1'b1, int'(bg_cur.tag));
        bg_done <= 1'b1;
        bg_run = 1'b0;
        abort_wait = -1;
      end else if (bg_run && (abort_wait > 0)) begin
        abort_wait--;
      end else if (bg_run) begin
        if ((bg_issue < int'(bg_cur.tone_count)) && (cyc >= bg_next) && !pipe_writes(
                bg_cur.bank
            )) begin
          back_read_t rd;
          back_valid <= 1'b1;
          back_bank  <= bg_cur.bank;
          back_addr  <= ToneW'(bg_issue);
          rd.at   = cyc + ReadSample;
          rd.tone = bg_issue;
          rd.bank = bg_cur.bank;
          back_q.push_back(rd);
          bg_issue++;
          bg_next = cyc + bg_cur.interval;
        end
        if (back_q.size() && (back_q[0].at == cyc)) begin
          back_read_t rd;
          bit last;
          rd = back_q.pop_front();
          if ((back_data[31:28] != KindH) || (int'(back_data[27:16]) != rd.tone)) begin
            fail($sformatf("read-back of tone %0d returned %h", rd.tone, back_data[31:0]));
          end
          last = rd.tone == int'(bg_cur.tone_count) - 1;
          pipe_push(rd.bank, rd.tone, word_of(KindWeights, int'(back_data[15:0]), rd.tone), last,
                    1'b0, int'(bg_cur.tag));
          if (last) begin
            bg_done <= 1'b1;
            bg_run = 1'b0;
          end
        end
      end

      // Write the weights at the fixed latency
      if (pipe_q.size() && (pipe_q[0].due == cyc)) begin
        write_t entry;
        entry = pipe_q.pop_front();
        wgen_valid <= 1'b1;
        wgen_bank  <= entry.bank;
        wgen_addr  <= ToneW'(entry.addr);
        wgen_word  <= entry.word;
        wgen_eoj   <= entry.eoj;
        wgen_dummy <= entry.dummy;
        wgen_tag   <= TagW'(entry.tag);
      end

      // Report verdicts
      if (verdict_q.size() && (verdict_q[0].due <= cyc)) begin
        verdict_s v;
        v = verdict_q.pop_front();
        verdict_valid <= 1'b1;
        verdict.tag   <= TagW'(v.tag);
        verdict.trip  <= v.trip;
        verdict.corr  <= v.corr;
      end
    end
  end

  // Check IDLE against the weight writes still to come
  // Sample between clock edges, so that a write presented in this cycle still counts as to come.
  longint last_write_at = -1;
  bit idle_early = 1'b0;
  always @(negedge clk) begin
    bit pending;
    if (!rst_n || soft_reset) begin
      idle_early = 1'b0;
    end else begin
      if (wgen_valid || hw_valid || hw_eoj) last_write_at = cyc;
      pending = (pipe_q.size() != 0) || wgen_valid || hw_valid || hw_eoj || bg_run || bg_valid
          || (dut.u_bind.next_stage_q == 3'd2);
      if (status.idle && pending && !idle_early) begin
        fail($sformatf("IDLE set with %0d weight writes to come, build running %0b, banks %0d %0d",
                       pipe_q.size() + int'(wgen_valid), bg_run || bg_valid, bank_state[0],
                       bank_state[NumBanks-1]));
      end
      idle_early = status.idle && pending;
    end
  end

  // Equalizer and demapper stand-in with the scoreboard
  eq_read_t eq_q[$];
  longint credit_due[$];
  longint credit_last = 0;

  function automatic void check_tone(input eq_job_t got);
    expect_t exp;
    string where;
    int reason;
    count_tones++;
    if (!expect_q.size()) begin
      fail($sformatf("unexpected tone tag %0d symbol %0d tone %0d", got.tag, got.symbol, got.tone));
      return;
    end
    exp   = expect_q.pop_front();
    where = $sformatf("packet %0d symbol %0d tone %0d", exp.pkt, exp.symbol, exp.tone);
    if ((int'(got.tag) != exp.tag) || (int'(got.symbol) != exp.symbol)
        || (int'(got.tone) != exp.tone) || (got.last != exp.last)) begin
      fail($sformatf(
           "%s: got tag %0d symbol %0d tone %0d last %0d, expected last %0d",
           where,
           got.tag,
           got.symbol,
           got.tone,
           got.last,
           exp.last
           ));
    end
    reason = int'(got.reason);
    if (no_read(got.reason)) begin
      count_no_read++;
      if ((got.y != '0) || (got.phase != '0)) begin
        fail($sformatf(
             "%s: reason %0d with samples %h and rotation %h", where, reason, got.y[0], got.phase));
      end
    end else if ((got.y[0] != exp.sig) || (got.phase != exp.phase)) begin
      fail($sformatf(
           "%s: data word %h rotation %h, expected %h and %h",
           where,
           got.y[0],
           got.phase,
           exp.sig,
           exp.phase
           ));
    end
    count_flush_tones += int'(reason == ReasonFlush);
    if (exp.flushable && (flush_seen || (reason == ReasonFlush))) begin
      flush_seen = 1'b1;
      if (reason != ReasonFlush) fail($sformatf("%s: reason %0d after flush", where, reason));
    end else if (reason != exp.reason) begin
      fail($sformatf("%s: reason %0d, expected %0d", where, reason, exp.reason));
    end
    if (got.sinr_first != (got.symbol == 0)) fail($sformatf("%s: sinr_first wrong", where));
    if ((pkts[exp.pkt].exp_reason == ReasonDescError)
        && ((got.ru != '0) || (got.nstreams != '0) || (got.bits_m1 != '0))) begin
      fail($sformatf("%s: RU %0d, %0d streams, bits %0d on a packet with a descriptor error",
                     where, got.ru, got.nstreams, got.bits_m1));
    end
    // Every tone carries the fields of its RU, erased or not, unless its descriptor was malformed
    if ((pkts[exp.pkt].ru_sel == 0) && (pkts[exp.pkt].exp_reason != ReasonDescError)) begin
      int nstreams;
      nstreams = (exp.tone < 4) ? 2 : (exp.tone < 8) ? 1 : 0;
      if (int'(got.nstreams) != nstreams) fail($sformatf("%s: nstreams %0d", where, got.nstreams));
      if (got.ru_last != ((exp.tone == 3) || (exp.tone == 7))) begin
        fail($sformatf("%s: ru_last %0d", where, got.ru_last));
      end
      if (got.pkt_last_ru != (exp.tone == 7)) fail($sformatf("%s: pkt_last_ru wrong", where));
    end
    if (!reason_is_erasure(got.reason)) begin
      int corr;
      corr = pkts[exp.pkt].exp_corr;
      if ((corr == CorrNone) && (got.corr != {16'sd0, 16'sd16384})) begin
        fail($sformatf("%s: correction %h, expected one", where, got.corr));
      end else if ((corr >= 0) && (got.corr != corr_of(corr))) begin
        fail($sformatf("%s: correction %h, expected that of packet %0d", where, got.corr, corr));
      end
    end
  endfunction

  always @(posedge clk) begin
    eq_rd_valid <= 1'b0;
    credit      <= 1'b0;
    if (!rst_n || soft_reset) begin
      eq_q.delete();
      credit_due.delete();
      credit_last = 0;
    end else begin
      // Take the tone and read its weights
      if (eq_valid) begin
        eq_read_t rd;
        longint   due;
        rd.at = cyc + ReadSample;
        rd.job = eq_job;
        rd.check = 1'b0;
        rd.src = SrcAny;
        if (expect_q.size()) begin
          rd.src   = pkts[expect_q[0].pkt].exp_src;
          rd.check = !reason_is_erasure(eq_job.reason);
        end
        check_tone(eq_job);
        eq_rd_valid <= !no_read(eq_job.reason);
        eq_rd_bank  <= eq_job.bank;
        eq_rd_addr  <= eq_job.tone;
        eq_q.push_back(rd);
        due = cyc + rand_range(4, credit_delay_max);
        if (rand_range(0, 99) < stall_percent) due += 150;
        if (due <= credit_last) due = credit_last + 1;
        credit_last = due;
        credit_due.push_back(due);
      end

      // Check the weights of tones that keep their LLRs
      if (eq_q.size() && (eq_q[0].at == cyc)) begin
        eq_read_t rd;
        rd = eq_q.pop_front();
        if (rd.check) begin
          if (eq_rd_invalid) begin
            fail($sformatf("tag %0d tone %0d: weight read invalid", rd.job.tag, rd.job.tone));
          end else if ((eq_rd_data[31:28] != KindWeights) || (int'(eq_rd_data[27:16])
              != int'(rd.job.tone)) || ((rd.src >= 0) && (int'(eq_rd_data[15:0]) != rd.src))) begin
            fail($sformatf(
                 "tag %0d tone %0d: weights %h, expected packet %0d",
                 rd.job.tag,
                 rd.job.tone,
                 eq_rd_data[31:0],
                 rd.src
                 ));
          end
        end
      end

      // Return credits
      if (credit_due.size() && (credit_due[0] <= cyc)) begin
        void'(credit_due.pop_front());
        credit <= 1'b1;
      end
    end
  end

  // Packet building
  function automatic pkt_t pkt_new(input int tag, input int tones, input int symbols,
                                   input policy_e policy, input int nw_code);
    pkt_t p;
    p.tag = tag % NumTags;
    p.tones = (tones > int'(MAX_TONES)) ? int'(MAX_TONES) : tones;
    p.symbols = symbols;
    p.tone_field = p.tones;
    p.policy = policy;
    p.nw_code = nw_code;
    p.chain_mask = 4'b1111;
    p.ru_sel = 0;
    p.exp_reason = ReasonOk;
    p.exp_role = RoleCompute;
    p.exp_src = pkts.size();
    p.exp_corr = CorrNone;
    p.exp_detect = 1'b0;
    p.trip = 1'b0;
    p.est_send = 1'b1;
    p.est_tones = p.tones;
    p.est_last = 1'b1;
    p.est_order_error = 1'b0;
    p.est_delay = 0;
    p.data_bad_beat = -1;
    p.data_early_beat = -1;
    p.data_no_last = 1'b0;
    p.data_pause = 0;
    p.data_stop = -1;
    return p;
  endfunction

  function automatic logic [DescDataW-1:0] desc_of(input pkt_t p);
    desc_t d;
    d = '0;
    d.tone_count = ToneCountW'(p.tone_field);
    d.chain_mask = MaxChains'(p.chain_mask);
    d.ru_sel = 2'(p.ru_sel);
    d.policy = p.policy;
    d.nw_code = 2'(p.nw_code);
    d.tag = TagW'(p.tag);
    for (int r = 0; r < MaxChains; r++) d.noise_var[r] = noise_var_t'(12'h010 + r);
    return DescDataW'(d);
  endfunction

  // Queue the descriptor, estimates and data of packet index k
  task automatic queue_packet(input int k, input bit flushable, input bit with_desc);
    pkt_t p;
    int   beats;
    int   symbol;
    int   tone;
    bit   cut;
    int   seq;
    p   = pkts[k];
    seq = desc_queued;
    if (with_desc) begin
      desc_q.push_back(desc_of(p));
      desc_queued++;
    end
    if (p.est_send) begin
      est_t e;
      e.pkt   = k;
      e.tag   = p.tag;
      e.tones = p.est_tones;
      e.last  = p.est_last;
      e.avail = cyc + p.est_delay;
      e.seq   = seq;
      est_q.push_back(e);
    end
    cut   = !p.est_send || !p.est_last || (p.est_tones < p.tones);
    beats = p.tones * p.symbols;
    if (p.data_early_beat >= 0) beats = p.data_early_beat + 1;
    if (p.data_stop >= 0) beats = p.data_stop;
    for (int b = 0; b < beats; b++) begin
      beat_t bt;
      expect_t ex;
      int sent_tone;
      symbol = (p.tones > 0) ? b / p.tones : 0;
      tone = (p.tones > 0) ? b % p.tones : b;
      sent_tone = (b == p.data_bad_beat) ? (tone ^ 1) : tone;
      bt.tuser = '0;
      bt.tuser[11:0] = 12'(sent_tone);
      bt.tuser[23:12] = 12'(symbol);
      bt.tuser[27:24] = 4'(p.tag);
      bt.tuser[43:28] = 16'(1000 + k);
      bt.tuser[59:44] = 16'(b);
      bt.tdata = '0;
      bt.tdata[31:0] = {16'(k), 16'(b)};
      bt.tlast = (b == beats - 1) && !p.data_no_last && (p.data_stop < 0);
      bt.gap = (b == 0) ? pkts[k].data_pause : 0;
      bt.seq = seq;
      bt.pkt = k;
      beat_q.push_back(bt);
      ex.pkt = k;
      ex.tag = p.tag;
      ex.symbol = symbol;
      ex.tone = tone;
      ex.reason = p.exp_reason;
      if (b == p.data_bad_beat) ex.reason = reason_merge(4'(ex.reason), ReasonDataIndex);
      if (cut && (p.exp_reason != ReasonDescError) && (tone >= (p.est_send ? p.est_tones : 0))) begin
        ex.reason = reason_merge(4'(ex.reason), ReasonEstMissing);
      end
      ex.last = b == beats - 1;
      ex.sig = {16'(k), 16'(b)};
      ex.phase = bt.tuser[59:28];
      ex.flushable = flushable;
      expect_q.push_back(ex);
    end
  endtask

  task automatic queue_all(input bit flushable);
    for (int k = 0; k < pkts.size(); k++) queue_packet(k, flushable, 1'b1);
  endtask

  // Add and queue recompute packets first to last of 16 tones
  task automatic queue_recompute(input int first, input int last, input int symbols);
    for (int k = first; k <= last; k++) pkts.push_back(pkt_new(k, 16, symbols, PolicyRecompute, 0));
    for (int k = first; k <= last; k++) queue_packet(k, 1'b0, 1'b1);
  endtask

  // Wait until every expected tone has left and every credit is home
  task automatic drain(input string phase);
    longint start;
    start = cyc;
    while ((expect_q.size() || credit_due.size() || beat_q.size() || !status.idle)
           && (cyc - start < Watchdog)) begin
      @(posedge clk);
    end
    if (cyc - start >= Watchdog) begin
      fail($sformatf(
           "%s: watchdog, %0d tones outstanding, %0d beats unsent, %0d contexts",
           phase,
           expect_q.size(),
           beat_q.size(),
           status.contexts
           ));
      $display("  bind %0d kind %0d ready %0b prev %0b inflight %0b verdict %0b window %0b pos %0d",
               dut.u_bind.bind_state_q, dut.u_bind.kind, dut.u_bind.cand_ready,
               dut.u_bind.prev_done, dut.u_bind.job_inflight_q, dut.u_bind.verdict_wait_q,
               dut.u_bind.win_open_q, dut.u_bind.win_pos_q);
      $display(
          "  next %0b stage %0d bank %0d live %0d banks %0d %0d refs %0d %0d ingest %0d est %0d",
          dut.u_bind.next_valid_q, dut.u_bind.next_stage_q, dut.u_bind.next_bank_q,
          dut.u_bind.live_bank_q, bank_state[0], bank_state[1], dut.u_bind.u_bank.ref_q[0],
          dut.u_bind.u_bank.ref_q[1], ing_state, est_q.size());
      $display("  job %0b tag %0d role %0d bank %0d, estimates head tag %0d seq %0d, presented %0d",
               job_valid, job.tag, job.role, job.bank, est_q.size() ? est_q[0].tag : -1,
               est_q.size() ? est_q[0].seq : -1, desc_presented);
    end else begin
      $display("[%0d] %s drained, %0d tones checked", cyc, phase, count_tones);
    end
  endtask

  task automatic check_roles();
    int n;
    n = 0;
    for (int k = 0; k < roles_seen.size(); k++) begin
      int p;
      p = role_pkt[k];
      if ((p >= 0) && (pkts[p].exp_role >= 0) && (roles_seen[k] != pkts[p].exp_role)) begin
        fail($sformatf(
             "packet %0d bound as role %0d, expected %0d", p, roles_seen[k], pkts[p].exp_role));
      end
      if ((p >= 0) && (pkts[p].exp_role >= 0) && (detect_seen[k] != pkts[p].exp_detect)) begin
        fail($sformatf(
             "packet %0d asks for a verdict: %0d, expected %0d",
             p,
             detect_seen[k],
             pkts[p].exp_detect
             ));
      end
      n++;
    end
    $display("[%0d] %0d estimate jobs taken", cyc, n);
  endtask

  task automatic expect_count(input string what, input int got, input int want);
    if (got != want) fail($sformatf("%s counted %0d, expected %0d", what, got, want));
  endtask

  // Load the four RU tables
  task automatic set_tables();
    ru_entry_t entry;
    ru_tables = '0;
    entry = '0;
    entry.valid = 1'b1;
    entry.start = 12'd0;
    entry.length_m1 = 12'd3;
    entry.streams_m1 = 2'd1;
    entry.bits_m1 = 4'd3;
    ru_tables[0][0] = entry;
    entry.start = 12'd4;
    entry.streams_m1 = 2'd0;
    entry.bits_m1 = 4'd1;
    ru_tables[0][1] = entry;
    entry.start = 12'd0;
    entry.streams_m1 = 2'd3;
    ru_tables[1][0] = entry;
    entry.streams_m1 = 2'd0;
    ru_tables[2][0] = entry;
    entry.start = 12'd2;
    ru_tables[2][1] = entry;
    entry.start = 12'd0;
    entry.length_m1 = (MAX_TONES < 64) ? 12'(MAX_TONES - 1) : 12'd63;
    ru_tables[3][0] = entry;
  endtask

  // Tests
  task automatic test_recompute_b2b();
    for (int k = 0; k < 8; k++)
      pkts.push_back(pkt_new(k, rand_range(8, 64), rand_range(1, 3), PolicyRecompute, 0));
    queue_all(1'b0);
    drain("recompute");
    check_roles();
  endtask

  task automatic test_rate();
    longint first;
    longint last;
    int seen;
    int tones;
    tones = (MAX_TONES < 64) ? int'(MAX_TONES) : 64;
    data_gap_max = 0;
    est_gap_max = 0;
    credit_delay_max = 12;
    stall_percent = 0;
    for (int k = 0; k < 3; k++) pkts.push_back(pkt_new(k, tones, 256 / tones, PolicyRecompute, 0));
    for (int k = 0; k < 3; k++) pkts[k].data_pause = 300;
    queue_all(1'b0);
    wait (count_tones >= 256 + 16);
    first = cyc;
    seen  = count_tones;
    wait (count_tones >= 512 - 16);
    last = cyc;
    $display("[%0d] %0d tones in %0d cycles inside the second packet", cyc, count_tones - seen,
             last - first);
    if (last - first > longint'(count_tones - seen))
      fail("admission slower than one tone per clock");
    drain("rate");
    check_roles();
  endtask

  task automatic test_malformed();
    pkt_t p;
    pkts.push_back(pkt_new(0, 16, 2, PolicyRecompute, 0));
    p = pkt_new(1, 8, 1, PolicyRecompute, 0);
    p.tone_field = 0;
    p.policy = PolicyReserved;
    pkts.push_back(p);
    pkts.push_back(pkt_new(2, 16, 1, PolicyRecompute, 0));
    p = pkt_new(3, 8, 1, PolicyRecompute, 0);
    p.tone_field = MAX_TONES + 1;
    pkts.push_back(p);
    p = pkt_new(4, 8, 1, PolicyRecompute, 0);
    p.chain_mask = 0;
    pkts.push_back(p);
    p = pkt_new(5, 8, 4, PolicyReserved, 0);
    pkts.push_back(p);
    p = pkt_new(5, 8, 1, PolicyRecompute, 0);
    pkts.push_back(p);
    p = pkt_new(7, 8, 1, PolicyRecompute, 0);
    p.chain_mask = 4'b0011;
    p.ru_sel = 1;
    pkts.push_back(p);
    p = pkt_new(8, 8, 1, PolicyRecompute, 0);
    p.ru_sel = 2;
    pkts.push_back(p);
    p = pkt_new(9, 8, 1, PolicyRecompute, 0);
    p.ru_sel = 3;
    pkts.push_back(p);
    pkts.push_back(pkt_new(10, 16, 1, PolicyRecompute, 0));
    for (int k = 1; k < 10; k++) begin
      if (k != 2) begin
        pkts[k].exp_reason = ReasonDescError;
        pkts[k].exp_role = RoleDrop;
        pkts[k].exp_src = SrcAny;
      end
    end
    data_gap_max = 6;
    queue_all(1'b0);
    drain("malformed");
    check_roles();
    expect_count("MalToneCount", count_malformed[MalToneCount], 2);
    expect_count("MalChainMask", count_malformed[MalChainMask], 1);
    expect_count("MalPolicy", count_malformed[MalPolicy], 1);
    expect_count("MalTagInUse", count_malformed[MalTagInUse], 1);
    expect_count("MalRuTable", count_malformed[MalRuTable], 3);
    expect_count("packets", count_packet, 11);
    $display("[%0d] next job taken at most %0d cycles after a dropped packet and its descriptor",
             cyc, recovery_max);
    if (recovery_max > 64) fail("recovery after a malformed packet above 64 cycles");
  endtask

  // Expect the roles of a reuse sequence, where a fill job that reads another bank is dual-role
  function automatic void set_reuse(input int k, input role_e role, input int src, input int corr);
    pkts[k].exp_role = role;
    pkts[k].exp_src = src;
    pkts[k].exp_corr = corr;
    pkts[k].exp_detect = (role == RoleDetect) || (role == RoleStoreH)
        || ((role == RoleCompute) && (src != k) && (src >= 0));
  endfunction

  // Expect the roles of a window of Nw from its opener first to packet last. In short delay,
  // window packet Nw is dual-role and its bank serves the next window. In long delay, window
  // packet 2 stores H and its build serves the next window.
  function automatic void set_window(input policy_e policy, input int first, input int last,
                                     input int nw);
    int pos;
    int live;
    int next;
    set_reuse(first, RoleCompute, first, CorrNone);
    pos  = 0;
    live = first;
    next = -1;
    for (int k = first + 1; k <= last; k++) begin
      if (policy == PolicyShortDelay) begin
        pos++;
        if (pos == nw) begin
          set_reuse(k, RoleCompute, live, k);
          live = k;
          pos  = 0;
        end else begin
          set_reuse(k, RoleDetect, live, k);
        end
      end else if (pos == nw) begin
        live = next;
        pos  = 1;
        set_reuse(k, RoleDetect, live, k);
      end else begin
        pos++;
        if (pos == 2) begin
          set_reuse(k, RoleStoreH, live, k);
          next = k;
        end else begin
          set_reuse(k, RoleDetect, live, k);
        end
      end
    end
  endfunction

  task automatic test_short_nw2_trip();
    for (int k = 0; k < 9; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, 0, 5, 2);
    pkts[5].trip = 1'b1;
    pkts[5].exp_reason = ReasonChanChanged;
    set_window(PolicyShortDelay, 6, 8, 2);
    queue_all(1'b0);
    drain("short delay");
    check_roles();
  endtask

  task automatic test_long(input int nw_code, input int count, input int tones);
    data_gap_max = 8;
    for (int k = 0; k < count; k++) pkts.push_back(pkt_new(k, tones, 2, PolicyLongDelay, nw_code));
    set_window(PolicyLongDelay, 0, count - 1, 2 << nw_code);
    queue_all(1'b0);
    drain("long delay");
    check_roles();
    $display("[%0d] late builds counted: %0d", cyc, count_late);
  endtask

  // Window packet Nw passes its verdict, so the bank it builds serves no packet, either because
  // its estimates carry an index error or because the next packet falls back. The next packet
  // computes in that bank without waiting for the build to end.
  task automatic test_fill_unused(input bit mismatch);
    longint start;
    longint taken;
    write_latency = 120;
    for (int k = 0; k < 5; k++) begin
      pkts.push_back(pkt_new(k, (mismatch && (k > 2)) ? 8 : 16, 1, PolicyShortDelay, 0));
    end
    set_window(PolicyShortDelay, 0, 2, 2);
    if (!mismatch) pkts[2].est_order_error = 1'b1;
    set_window(PolicyShortDelay, 3, 4, 2);
    queue_all(1'b0);
    drain("unused fill");
    check_roles();
    taken = -1;
    foreach (role_pkt[i]) if ((role_pkt[i] == 3) && (taken < 0)) taken = job_taken_at[i];
    start = (est_done_at[2] > desc_present_at[3]) ? est_done_at[2] : desc_present_at[3];
    $display("[%0d] job of packet 3 taken %0d cycles after packet 2's estimates", cyc,
             taken - start);
    if ((taken < 0) || (taken - start > 64)) fail("packet 3 waited for the unused build");
  endtask

  task automatic test_unclean_opener();
    for (int k = 0; k < 4; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyShortDelay, 0));
    pkts[0].est_tones = 10;
    set_reuse(0, RoleCompute, 0, CorrNone);
    set_window(PolicyShortDelay, 1, 3, 2);
    for (int k = 4; k < 10; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyLongDelay, 0));
    pkts[4].est_last = 1'b0;
    set_reuse(4, RoleCompute, 4, CorrNone);
    set_window(PolicyLongDelay, 5, 7, 2);
    pkts[7].est_tones  = 12;
    pkts[7].exp_reason = ReasonChanChanged;
    set_window(PolicyLongDelay, 8, 9, 2);
    queue_all(1'b0);
    drain("unclean opener");
    check_roles();
  endtask

  // Trip window packet trip_at, and open a new window with the next packet
  task automatic test_long_trip(input int trip_at, input int count, input string phase);
    cfg.ld_interval = 8'd100;
    for (int k = 0; k < count; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyLongDelay, 1));
    set_window(PolicyLongDelay, 0, trip_at, 4);
    pkts[trip_at].trip = 1'b1;
    pkts[trip_at].exp_reason = ReasonChanChanged;
    set_window(PolicyLongDelay, trip_at + 1, count - 1, 4);
    queue_all(1'b0);
    drain(phase);
    check_roles();
  endtask

  task automatic test_ctx_change_long();
    pkt_t p;
    cfg.ld_interval = 8'd200;
    for (int k = 0; k < 4; k++) pkts.push_back(pkt_new(k, 8, 1, PolicyLongDelay, 1));
    set_window(PolicyLongDelay, 0, 3, 4);
    for (int k = 4; k < 11; k++) begin
      p = pkt_new(k, 32, 1, PolicyLongDelay, 1);
      p.chain_mask = 4'b0111;
      pkts.push_back(p);
    end
    set_window(PolicyLongDelay, 4, 10, 4);
    queue_all(1'b0);
    drain("context change");
    check_roles();
    if (count_late == 0) fail("no late build counted");
  endtask

  task automatic test_early_data();
    enable = 1'b0;
    for (int k = 0; k < 7; k++) pkts.push_back(pkt_new(k, 24, 2, PolicyRecompute, 0));
    data_gap_max = 0;
    queue_all(1'b0);
    repeat (300) @(posedge clk);
    if (count_dropped != 0) fail("beats dropped before the descriptor was accepted");
    $display("[%0d] enabling descriptor intake with %0d beats waiting", cyc, beat_q.size());
    enable = 1'b1;
    drain("early data");
    check_roles();
    expect_count("dropped beats", count_dropped, 0);
  endtask

  task automatic test_est_dropout();
    for (int k = 0; k < 7; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyRecompute, 0));
    pkts[2].est_send  = 1'b0;
    pkts[2].exp_role  = -1;
    pkts[4].est_tones = 5;
    pkts[5].est_last  = 1'b0;
    queue_all(1'b0);
    drain("estimate dropout");
    check_roles();
  endtask

  task automatic test_data_faults();
    cfg.data_timeout = 16'd60;
    for (int k = 0; k < 7; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyRecompute, 0));
    pkts[1].data_bad_beat = 5;
    pkts[2].data_early_beat = 9;
    pkts[3].data_no_last = 1'b1;
    pkts[5].data_no_last = 1'b1;
    pkts[6].data_pause = 400;
    queue_all(1'b0);
    drain("data faults");
    check_roles();
    expect_count("MalDataOrder", count_malformed[MalDataOrder], 1);
    expect_count("MalDataEarly", count_malformed[MalDataEarly], 1);
    expect_count("MalDataNoLast", count_malformed[MalDataNoLast], 1);
    expect_count("MalDataTimeout", count_malformed[MalDataTimeout], 1);
  endtask

  // Tones erased before equalization: a descriptor error, a data index error, estimates ended
  // by TLAST and by a later tag on compute packets, and an early TLAST on a reuse packet
  task automatic test_erased_reads();
    int expected;
    for (int k = 0; k < 5; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyRecompute, 0));
    pkts[1].chain_mask = 0;
    pkts[1].exp_reason = ReasonDescError;
    pkts[1].exp_role = RoleDrop;
    pkts[1].exp_src = SrcAny;
    pkts[2].data_bad_beat = 21;
    pkts[3].est_tones = 6;
    pkts[4].est_tones = 10;
    pkts[4].est_last = 1'b0;
    for (int k = 5; k < 7; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, 5, 6, 2);
    pkts[6].est_tones  = 8;
    pkts[6].exp_reason = ReasonChanChanged;
    pkts.push_back(pkt_new(7, 16, 1, PolicyRecompute, 0));
    queue_all(1'b0);
    drain("erased reads");
    check_roles();

    // Count the tones of reasons 3, 4 and 5 from the stimulus
    expected = 32 + 1 + 2 * (16 - 6) + 2 * (16 - 10) + 2 * (16 - 8);
    expect_count("tones read with no weight word", count_no_read, expected);
    expect_count("invalid weight reads", count_read_invalid, 0);
  endtask

  task automatic test_short_dual_trip();
    for (int k = 0; k < 8; k++) pkts.push_back(pkt_new(k, 16, 2, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, 0, 2, 2);
    pkts[2].trip = 1'b1;
    pkts[2].exp_src = 2;
    pkts[2].exp_corr = CorrNone;
    set_window(PolicyShortDelay, 3, 7, 2);
    queue_all(1'b0);
    drain("short delay dual-role trip");
    check_roles();
  endtask

  // Trip the first packet of a new window on a bank whose weights are still being written
  task automatic test_short_handover_trip();
    write_latency = 120;
    for (int k = 0; k < 5; k++) pkts.push_back(pkt_new(k, 8, 1, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, 0, 3, 2);
    pkts[3].trip = 1'b1;
    pkts[3].exp_reason = ReasonChanChanged;
    set_reuse(4, RoleCompute, 4, CorrNone);
    queue_all(1'b0);
    drain("short delay trip after handover");
    check_roles();
    expect_count("invalid weight reads", count_read_invalid, 0);
  endtask

  task automatic test_flush_no_est();
    longint start;
    pkts.push_back(pkt_new(0, 16, 1, PolicyRecompute, 0));
    pkts.push_back(pkt_new(1, 16, 2, PolicyShortDelay, 0));
    pkts[1].est_send = 1'b0;
    pkts[1].exp_role = -1;
    queue_packet(0, 1'b0, 1'b1);
    queue_packet(1, 1'b1, 1'b1);
    wait (job_valid && (job.tag == TagW'(1)) && (beat_q.size() == 0));
    repeat (50) @(posedge clk);
    $display("[%0d] flush requested while the job of tag 1 waits for estimates that never come",
             cyc);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    flush_seen = 1'b1;
    start = cyc;
    while (!count_flush_done && (cyc - start < Watchdog)) @(posedge clk);
    if (!count_flush_done) begin
      fail("flush not done without the estimates");
    end else begin
      $display("[%0d] flush done %0d cycles after the request", cyc, cyc - start);
    end
    repeat (4) @(posedge clk);
    if (job_valid) fail("estimate job still presented after the flush");
    if (expect_q.size()) fail($sformatf("%0d tones missing after the flush", expect_q.size()));
    check_banks_free();
    queue_recompute(2, 4, 1);
    drain("after flush");
    check_roles();
    expect_count("flush done", count_flush_done, 1);
  endtask

  task automatic test_data_before_desc();
    expect_t first[$];
    int beats;
    pkts.push_back(pkt_new(0, 24, 3, PolicyLongDelay, 0));
    pkts.push_back(pkt_new(1, 24, 1, PolicyLongDelay, 0));
    set_reuse(1, RoleDetect, 0, 1);
    desc_hold = 1'b1;
    queue_all(1'b0);
    beats = pkts[0].tones * pkts[0].symbols;

    // Present the first data beat ahead of its descriptor
    beat_q[0].seq = -1;
    wait (count_dropped == 1);
    @(posedge clk);
    $display("[%0d] first data beat dropped before its descriptor, releasing the descriptor", cyc);
    desc_hold = 1'b0;

    // Expect every later beat one index early and erased, with TLAST on the last
    for (int b = 0; b < beats; b++) first.push_back(expect_q.pop_front());
    for (int b = beats - 1; b >= 1; b--) begin
      expect_t ex;
      ex = first[b-1];
      ex.sig = first[b].sig;
      ex.phase = first[b].phase;
      ex.last = first[b].last;
      ex.reason = ReasonDataIndex;
      expect_q.push_front(ex);
    end
    drain("data before descriptor");
    check_roles();
    expect_count("dropped beats", count_dropped, 1);
    expect_count("MalDataOrder", count_malformed[MalDataOrder], beats - 1);
  endtask

  // Send the rest of an ended packet with its tag while four packets are in flight
  task automatic test_ended_tag(input bit on_data);
    est_t  rest_est;
    beat_t rest;
    for (int k = 0; k < 8; k++) pkts.push_back(pkt_new(k, 8, 1, PolicyRecompute, 0));
    if (on_data) pkts[0].data_early_beat = 2;
    else pkts[0].est_tones = 3;
    queue_all(1'b0);

    // Put tones 3 to 7 of packet 0 right behind its last beat
    if (on_data) begin
      for (int b = 3; b < 8; b++) begin
        rest = beat_q[2];
        rest.tuser[11:0] = 12'(b);
        rest.tuser[59:44] = 16'(b);
        rest.tlast = b == 7;
        beat_q.insert(b, rest);
      end
    end else begin
      rest_est = est_q[0];
      rest_est.tones = 5;
      est_q.insert(1, rest_est);
    end

    drain(on_data ? "data of an ended tag" : "estimates of an ended tag");
    check_roles();
    expect_count("dropped beats", count_dropped, on_data ? 5 : 0);
    expect_count("dropped estimate runs", count_chest_dropped, on_data ? 0 : 1);
  endtask

  // Make packet k a descriptor error without estimates
  function automatic void set_desc_error(input int k);
    pkts[k].chain_mask = 0;
    pkts[k].est_send = 1'b0;
    pkts[k].exp_reason = ReasonDescError;
    pkts[k].exp_role = RoleDrop;
    pkts[k].exp_src = SrcAny;
  endfunction

  // Send estimates with the tag of the newest of four packets in flight 400 cycles after its
  // estimate TLAST, while no descriptor is presented. Packets 1 and 2 are descriptor errors, so
  // packet 3 finds a free bank while the data of all four are held back.
  task automatic test_ended_tag_full();
    est_t rest_est;
    longint start;
    for (int k = 0; k < NumContexts; k++) pkts.push_back(pkt_new(k, 8, 1, PolicyRecompute, 0));
    set_desc_error(1);
    set_desc_error(2);
    data_hold = 1'b1;
    queue_all(1'b0);
    rest_est = est_q[1];
    rest_est.tones = 5;
    rest_est.avail = cyc + 400;
    est_q.insert(2, rest_est);

    // Expect the rest dropped while no packet can leave
    start = cyc;
    while ((count_chest_dropped == 0) && (cyc - start < 3000)) @(posedge clk);
    if (count_chest_dropped == 0) begin
      fail($sformatf("estimates of an ended tag held for %0d cycles with no descriptor presented",
                     cyc - start));
    end else begin
      $display("[%0d] estimates of an ended tag dropped with %0d packets in flight", cyc,
               status.contexts);
    end
    if (status.contexts != NumContexts) fail("a packet left before the data were released");
    data_hold = 1'b0;
    drain("estimates of the newest packet after its TLAST");
    check_roles();
    expect_count("dropped estimate runs", count_chest_dropped, 1);
  endtask

  // Present an estimate beat of the waiting descriptor's tag while descriptor-error packet 3
  // waits for the open job of packet 2, with four packets in flight
  task automatic test_held_beat_closes_error();
    longint start;
    for (int k = 0; k < 5; k++) pkts.push_back(pkt_new(k, 8, 1, PolicyRecompute, 0));
    set_desc_error(1);
    set_desc_error(3);
    pkts[2].est_last = 1'b0;
    watch_tag = pkts[3].tag;
    data_hold = 1'b1;
    queue_all(1'b0);

    // Hold the data back until the beat of packet 4 has closed packets 2 and 3
    start = cyc;
    while (!(chest_shown && (est_q[0].pkt == 4)) && (cyc - start < 3000)) @(posedge clk);
    repeat (50) @(posedge clk);
    $display("[%0d] estimate beat of waiting packet 4 presented, %0d packets in flight", cyc,
             status.contexts);
    if (status.contexts != NumContexts) fail("packet 4 was accepted before the data were released");
    data_hold = 1'b0;
    drain("estimate beat of a waiting descriptor behind a descriptor error");
    check_roles();
    if (watch_jobs != 0) begin
      fail($sformatf("job of descriptor-error packet 3 presented in %0d cycles after a later beat",
                     watch_jobs));
    end
    watch_tag = -1;
  endtask

  task automatic test_flush_mid(input policy_e policy);
    cfg.ld_interval = 8'd100;
    for (int k = 0; k < 4; k++) pkts.push_back(pkt_new(k, 32, 2, policy, 1));
    set_reuse(1, RoleDetect, 0, 1);
    if (policy == PolicyShortDelay) begin
      set_reuse(2, RoleDetect, 0, 2);
      set_reuse(3, RoleDetect, 0, 3);
    end else begin
      set_reuse(2, RoleStoreH, 0, 2);
      set_reuse(3, RoleDetect, 0, 3);
    end
    for (int k = 0; k < 4; k++) queue_packet(k, 1'b1, 1'b1);
    wait (count_packet == 4);
    enable = 1'b0;
    pkts.push_back(pkt_new(4, 16, 1, PolicyRecompute, 0));
    pkts[4].exp_role = -1;
    queue_packet(4, 1'b1, 1'b1);
    wait ((count_tones >= 70) && (status.contexts < 4));
    @(posedge clk);
    $display("[%0d] flush requested after %0d tones, with a descriptor waiting", cyc, count_tones);
    flush  <= 1'b1;
    enable <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    if (!(s_axis_desc_tvalid && s_axis_desc_tready)) begin
      fail("descriptor not taken in the cycle of the flush request");
    end
    @(posedge clk);
    #1;
    trim_flushed();
    for (int wait_cycles = 0; !count_flush_done && (wait_cycles < Watchdog); wait_cycles++) begin
      @(posedge clk);
    end
    $display("[%0d] flush done, %0d tones checked", cyc, count_tones);
    if (status.flush_busy) fail("flush_busy still set after flush_done");
    if (expect_q.size()) fail($sformatf("%0d tones missing after the flush", expect_q.size()));
    check_banks_free();
    queue_recompute(5, 8, 1);
    drain("after flush");
    expect_count("flush done", count_flush_done, 1);
    if (count_flush_tones == 0) fail("no tone left with the flush reason");
    $display("[%0d] %0d tones left with the flush reason", cyc, count_flush_tones);
  endtask

  task automatic test_soft_reset_mid();
    for (int k = 0; k < 6; k++) begin
      pkts.push_back(pkt_new(k, 32, 2, PolicyLongDelay, 0));
      pkts[k].exp_role = -1;
      pkts[k].exp_src  = SrcAny;
      pkts[k].exp_corr = CorrAny;
    end
    for (int k = 0; k < 6; k++) queue_packet(k, 1'b0, 1'b1);
    wait (count_tones >= 90);
    @(posedge clk);
    $display("[%0d] soft reset after %0d tones", cyc, count_tones);
    soft_reset <= 1'b1;
    flush <= 1'b1;
    drop_traffic = 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    desc_q.delete();
    beat_q.delete();
    est_q.delete();
    expect_q.delete();
    desc_presented = desc_queued;
    queue_recompute(6, 9, 2);
    repeat (SoftResetCycles - 2) @(posedge clk);
    drop_traffic = 1'b0;
    @(posedge clk);
    soft_reset <= 1'b0;
    @(posedge clk);
    if (!s_axis_desc_tvalid || !s_axis_desc_tready) begin
      fail("descriptor not taken in the first cycle after soft reset");
    end else begin
      $display("[%0d] descriptor taken in the first cycle after soft reset", cyc);
    end
    drain("after soft reset");
    expect_count("flush done beside the soft reset", count_flush_done, 1);
  endtask

  // Keep the expected tones of flushed packets to the beats taken up to the flush request, the
  // last of them with TLAST
  function automatic void trim_flushed();
    expect_t kept[$];
    int removed;
    removed = 0;
    foreach (expect_q[i]) begin
      expect_t ex;
      int taken;
      ex = expect_q[i];
      taken = data_taken.exists(ex.pkt) ? data_taken[ex.pkt] : 0;
      if (!ex.flushable || (int'(ex.sig[15:0]) < taken)) begin
        if (ex.flushable) ex.last = int'(ex.sig[15:0]) == taken - 1;
        kept.push_back(ex);
      end else begin
        removed++;
      end
    end
    expect_q = kept;
    $display("[%0d] flush: %0d expected tones kept, %0d beats not taken", cyc, expect_q.size(),
             removed);
  endfunction

  // Check that the flush left every bank free
  function automatic void check_banks_free();
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_state[b] != BankFree) fail($sformatf("bank %0d not free after the flush", b));
    end
  endfunction

  // Request a flush and follow the beats it cuts off
  task automatic request_flush();
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    #1;
    trim_flushed();
  endtask

  // Wait for the flush to complete and check that it left nothing behind
  task automatic flush_wait(input longint start, input bit next_queued);
    int left;
    while (!count_flush_done && (cyc - start < Watchdog)) @(posedge clk);
    if (!count_flush_done) begin
      fail($sformatf(
           "flush not done, %0d contexts, %0d tones outstanding", status.contexts, expect_q.size()
           ));
      return;
    end
    $display("[%0d] flush done %0d cycles after the request", cyc, cyc - start);
    repeat (4) @(posedge clk);
    if (status.flush_busy) fail("flush_busy still set after flush_done");
    left = 0;
    foreach (expect_q[i]) left += int'(expect_q[i].flushable);
    if (left) fail($sformatf("%0d flushed tones missing after the flush", left));
    if (next_queued) return;
    if (status.contexts != 0) fail($sformatf("%0d contexts left after the flush", status.contexts));
    if (job_valid) fail("estimate job still presented after the flush");
    if (dut.u_bind.job_inflight_q) fail("estimate job still in flight after the flush");
    check_banks_free();
  endtask

  // Check that the first job after the flush is taken within 64 cycles of its start
  task automatic check_recovery(input int seq);
    longint start;
    longint taken;
    taken = -1;
    start = (busy_fall_at > desc_present_at[seq]) ? busy_fall_at : desc_present_at[seq];
    foreach (job_taken_at[i]) begin
      if ((job_taken_at[i] >= busy_fall_at) && (taken < 0)) taken = job_taken_at[i];
    end
    if (taken < 0) begin
      fail("no estimate job taken after the flush");
    end else begin
      $display("[%0d] first job after the flush taken %0d cycles after its start", cyc,
               taken - start);
      if (taken - start > 64) fail("first packet after the flush took over 64 cycles");
    end
  endtask

  // Flush with estimates stopped inside a taken job, data cut without TLAST, and a packet
  // that never starts
  task automatic test_flush_est_stop(input policy_e policy);
    int stop;
    int seq;
    longint start;
    bit taken;
    data_gap_max = 2;
    for (int k = 0; k < 4; k++) pkts.push_back(pkt_new(k, 32, 2, policy, 1));
    if (policy == PolicyShortDelay) begin
      stop = 1;
      set_reuse(1, RoleDetect, 0, 1);
    end else begin
      stop = 2;
      set_reuse(1, RoleDetect, 0, 1);
      set_reuse(2, RoleStoreH, 0, 2);
    end
    pkts[stop].est_tones  = 13;
    pkts[stop].est_last   = 1'b0;
    pkts[stop].data_stop  = 21;
    pkts[stop].exp_reason = ReasonFlush;
    for (int k = stop + 1; k < 4; k++) begin
      pkts[k].est_send  = 1'b0;
      pkts[k].exp_role  = -1;
      pkts[k].data_stop = 0;
    end
    for (int k = 0; k < 4; k++) queue_packet(k, 1'b1, 1'b1);
    wait ((ing_state == IngWaitClose) && (beat_q.size() == 0) && (count_packet == 4));
    repeat (200) @(posedge clk);
    $display("[%0d] estimates of packet %0d stopped after %0d tones, data after %0d beats", cyc,
             stop, pkts[stop].est_tones, pkts[stop].data_stop);
    start = cyc;
    request_flush();
    flush_wait(start, 1'b0);
    taken = 1'b0;
    foreach (role_pkt[i]) taken |= role_pkt[i] == stop;
    if (!taken) fail("the stopped packet's job was not taken by ingest");
    seq = desc_queued;
    queue_recompute(4, 6, 1);
    drain("after flush");
    check_roles();
    check_recovery(seq);
    expect_count("flush done", count_flush_done, 1);
    expect_count("MalChestNoLast", count_malformed[MalChestNoLast], 0);
  endtask

  // Flush two packets whose data never starts, with the next packets waiting during the flush
  task automatic test_flush_no_data();
    int seq;
    longint start;
    cfg.data_timeout = 16'd50;
    for (int k = 0; k < 2; k++) begin
      pkts.push_back(pkt_new(k, 16, 2, PolicyRecompute, 0));
      pkts[k].data_stop = 0;
    end
    for (int k = 0; k < 2; k++) queue_packet(k, 1'b1, 1'b1);
    wait ((roles_seen.size() == 2) && (ing_state == IngIdle));
    repeat (300) @(posedge clk);
    $display("[%0d] flush with two packets whose data never started", cyc);
    start = cyc;
    request_flush();
    seq = desc_queued;
    queue_recompute(2, 4, 2);
    flush_wait(start, 1'b1);
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_state[b] == BankReady) fail($sformatf("bank %0d of a flushed packet kept", b));
    end
    drain("after flush");
    check_roles();
    check_recovery(seq);
    expect_count("flush done", count_flush_done, 1);
    expect_count("dropped beats", count_dropped, 0);
    expect_count("MalDataTimeout", count_malformed[MalDataTimeout], 0);
  endtask

  // Pulse table writes as the register block does, the new value with the first
  task automatic write_table(input int table_sel, input ru_table_t value, input int writes);
    for (int w = 0; w < writes; w++) begin
      @(posedge clk);
      if (w == 0) ru_tables[table_sel] <= value;
      ru_written <= NumRuTables'(1) << table_sel;
      @(posedge clk);
      ru_written <= '0;
    end
  endtask

  // Build six short-delay packets on RU table 3, and return the table with one entry changed
  function automatic ru_table_t ru_write_packets(input int nw_code);
    ru_table_t changed;
    changed = ru_tables[3];
    changed[0].streams_m1 = 2'd1;
    for (int k = 0; k < 6; k++) begin
      pkts.push_back(pkt_new(k, 64, 1, PolicyShortDelay, nw_code));
      pkts[k].ru_sel = 3;
    end
    return changed;
  endfunction

  // Reuse across 256 writes to the RU table of the live bank, and a write after two packets'
  // acceptance and before either binds, which makes the banks they build stale as well
  task automatic test_ru_write_256();
    ru_table_t changed;
    changed = ru_write_packets(1);
    for (int k = 0; k < 4; k++) set_reuse(k, RoleCompute, k, CorrNone);
    set_window(PolicyShortDelay, 4, 5, 4);
    queue_packet(0, 1'b0, 1'b1);
    drain("bank of the old table");
    $display("[%0d] 256 writes to RU table 3, the first one changing it", cyc);
    write_table(3, changed, 256);
    queue_packet(1, 1'b0, 1'b1);
    drain("bank of the new table");
    pkts[2].est_delay = 300;
    queue_packet(2, 1'b0, 1'b1);
    queue_packet(3, 1'b0, 1'b1);
    wait (count_packet == 4);
    repeat (10) @(posedge clk);
    if ((dut.snap_q[dut.est_ptr_q].desc.tag != TagW'(2)) || dut.ctx_q[2'(dut.est_ptr_q + 1)].bound)
    begin
      fail("packet 3 is bound before the write");
    end
    $display("[%0d] one write to RU table 3 after packet 3 is accepted and before it binds", cyc);
    write_table(3, changed, 1);
    queue_packet(4, 1'b0, 1'b1);
    queue_packet(5, 1'b0, 1'b1);
    drain("after the write");
    check_roles();
  endtask

  // A write to the live bank's table after a window packet is accepted and before ingest takes
  // its job, so that packet computes its own weights on a bank no later packet reuses
  task automatic test_ru_write_in_window();
    ru_table_t changed;
    int slot;
    changed = ru_write_packets(1);
    set_reuse(0, RoleCompute, 0, CorrNone);
    set_reuse(1, RoleCompute, 1, CorrNone);
    set_window(PolicyShortDelay, 2, 5, 4);
    queue_packet(0, 1'b0, 1'b1);
    drain("opener");

    // Hold the estimates of packet 1 back while its reuse job is presented
    pkts[1].est_delay = 300;
    queue_packet(1, 1'b0, 1'b1);
    wait (job_valid && (job.tag == TagW'(1)));
    repeat (10) @(posedge clk);
    slot = int'(dut.est_ptr_q);
    if (!job_valid || (job.role != RoleDetect) || (dut.snap_q[slot].desc.tag != TagW'(1))) begin
      fail("packet 1 is not presented as a reuse job before the write");
    end
    $display("[%0d] one write to RU table 3 after packet 1 is accepted and before ingest takes it",
             cyc);
    write_table(3, changed, 1);

    // Send the rest after the write
    for (int k = 2; k < 6; k++) queue_packet(k, 1'b0, 1'b1);
    drain("after the write");
    check_roles();
  endtask

  // A write to the live bank's table that completes a given number of cycles before ingest takes
  // window packet 1's reuse job. The register block shows the new table and the write strobe in
  // the cycle after the write completes. A write one or more cycles before the take ends reuse,
  // a write in the cycle of the take leaves the packet on the bank it was bound to.
  task automatic test_ru_write_take(input int lead);
    ru_table_t changed;
    bit kept;
    kept = lead == 0;
    changed = ru_write_packets(1);
    set_reuse(0, RoleCompute, 0, CorrNone);
    if (kept) begin
      set_reuse(1, RoleDetect, 0, 1);
    end else begin
      set_reuse(1, RoleCompute, 1, CorrNone);
    end
    set_window(PolicyShortDelay, 2, 5, 4);
    queue_packet(0, 1'b0, 1'b1);
    drain("opener");

    // Hold ingest back while window packet 1's reuse job is presented
    take_hold = 1'b1;
    queue_packet(1, 1'b0, 1'b1);
    wait (job_valid && (job.tag == TagW'(1)));
    repeat (10) @(posedge clk);
    if (!job_valid || (job.role != RoleDetect)) fail("packet 1 is not presented as a reuse job");

    // Release ingest, which takes the job in the second cycle from here, and time the write
    @(posedge clk);
    take_hold <= 1'b0;
    repeat (2 - lead) @(posedge clk);
    ru_tables[3] <= changed;
    ru_written   <= NumRuTables'(8);
    $display("[%0d] RU table 3 written %0d cycles before ingest takes the job of packet 1", cyc,
             lead);
    @(posedge clk);
    ru_written <= '0;

    // Send the rest after the write
    for (int k = 2; k < 6; k++) queue_packet(k, 1'b0, 1'b1);
    drain("after the write");
    check_roles();
  endtask

  // Hold the slot of a packet that leaves while the bank it fills is still WRITING, here the
  // dual-role packets, which read the live bank and fill the next one
  task automatic test_slot_build_hold();
    write_latency = 200;
    stall_percent = 0;
    for (int k = 0; k < 8; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, 0, 7, 2);
    pkts[2].est_delay = 300;
    queue_all(1'b0);
    drain("slot held for a build");
    check_roles();

    // Compare each acceptance with the build of the packet four descriptors earlier
    for (int d = 4; d < pkts.size(); d++) begin
      int tag;
      tag = pkts[d-4].tag;
      if (!build_end_at.exists(tag)) continue;
      $display("[%0d] descriptor %0d presented %0d, accepted %0d, build of packet %0d ended %0d",
               cyc, d, desc_present_at[d], desc_taken_at[d], d - 4, build_end_at[tag]);
      if (desc_taken_at[d] <= build_end_at[tag]) begin
        fail($sformatf("descriptor %0d accepted while the bank filled by packet %0d was WRITING",
                       d, d - 4));
      end
    end

    // Packet 2 leaves long before its build ends, so descriptor 6 must wait for that build
    if (!build_end_at.exists(pkts[2].tag) || (desc_present_at[6] >= build_end_at[pkts[2].tag])) begin
      fail("descriptor 6 was not presented during the build of packet 2, so no slot was held");
    end
  endtask

  // Let chain-mask bits above the built chains take part in the reuse match
  task automatic test_mask_high_bits();
    for (int k = 0; k < 5; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyShortDelay, 1));
    for (int k = 2; k < 5; k++) pkts[k].chain_mask = 'h1F;
    set_window(PolicyShortDelay, 0, 1, 4);
    set_window(PolicyShortDelay, 2, 4, 4);
    queue_all(1'b0);
    drain("chain-mask bits above the built chains");
    check_roles();
  endtask

  // Present data beats of no accepted packet while rst_ni is low, then run packets
  task automatic test_reset_tready();
    for (int k = 0; k < 2; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyRecompute, 0));
    queue_all(1'b0);
    drain("before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    $display("[%0d] rst_ni low with data beats of tags 9 to 12 presented", cyc);
    for (int c = 0; c < 4; c++) begin
      s_axis_data_tuser = '0;
      s_axis_data_tuser[27:24] = 4'(9 + c);
      s_axis_data_tvalid = 1'b1;
      #1;
      if (s_axis_data_tready) fail("data TREADY high while rst_ni is low");
      @(negedge clk);
    end
    s_axis_data_tvalid = 1'b0;
    rst_n = 1'b1;
    queue_recompute(2, 5, 1);
    drain("after the reset");
    check_roles();
    expect_count("dropped beats", count_dropped, 0);
  endtask

  // Close packets by the data timeout and check the cycle of each closing
  task automatic test_data_timeout_exact();
    cfg.data_timeout = 16'd37;
    stall_percent = 0;
    for (int k = 0; k < 4; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyRecompute, 0));
    pkts[0].data_no_last = 1'b1;
    pkts[1].data_pause = 300;
    pkts[1].data_no_last = 1'b1;
    pkts[2].data_pause = 300;
    queue_all(1'b0);
    drain("data timeout");
    check_roles();
    expect_count("MalDataTimeout", count_malformed[MalDataTimeout], 2);

    // The timeout expires at the end of cycle T + DATA_TIMEOUT after the newest beat in cycle T,
    // the packet closes in the next cycle and its event register shows it one cycle later
    foreach (timeout_delays[i]) begin
      $display("[%0d] timeout %0d closed %0d cycles after the newest beat", cyc, i,
               timeout_delays[i]);
      if (timeout_delays[i] != longint'(cfg.data_timeout) + 2) begin
        fail($sformatf("timeout event %0d cycles after the newest beat, expected %0d",
                       timeout_delays[i], cfg.data_timeout + 2));
      end
    end
  endtask

  // A write to the live bank's table in the cycle in which window packet Nw claims its free
  // bank, with ingest ready to take the dual-role job in the first cycle it is presented
  task automatic test_ru_write_in_claim();
    ru_table_t changed;
    changed = ru_write_packets(0);
    set_window(PolicyShortDelay, 0, 1, 2);
    set_reuse(2, RoleCompute, 2, CorrNone);
    set_window(PolicyShortDelay, 3, 5, 2);
    take_first = 1'b1;
    for (int k = 0; k < 3; k++) queue_packet(k, 1'b0, 1'b1);

    // Write in the claim cycle of packet 2's job, which is presented in the next cycle
    wait ((dut.u_bind.bind_state_q == 2'd1) && (dut.snap_q[dut.est_ptr_q].desc.tag == TagW'(2)));
    ru_tables[3] <= changed;
    ru_written   <= NumRuTables'(8);
    $display("[%0d] RU table 3 written while packet 2 claims its bank", cyc);
    @(posedge clk);
    ru_written <= '0;
    drain("after the write");
    for (int k = 3; k < 6; k++) queue_packet(k, 1'b0, 1'b1);
    drain("next window");
    check_roles();
  endtask

  // Wait for the packets to leave, for IDLE and for the last weight write. Expect that write
  // after the packets left, so that the phase covers a build that outlasts its packets, and
  // IDLE after it.
  task automatic idle_wait(input string phase);
    longint start;
    longint left_at;
    longint idle_at;
    start = cyc;
    while ((expect_q.size() || beat_q.size() || (status.contexts != 0))
           && (cyc - start < Watchdog)) begin
      @(posedge clk);
    end
    left_at = cyc;
    while (!status.idle && (cyc - start < Watchdog)) @(posedge clk);
    idle_at = cyc;
    while ((pipe_q.size() || wgen_valid || (bank_state[0] == BankWriting)
            || (bank_state[NumBanks-1] == BankWriting)) && (cyc - start < Watchdog)) begin
      @(posedge clk);
    end
    if (cyc - start >= Watchdog) begin
      fail($sformatf("%s: watchdog, IDLE %0b, banks %0d %0d", phase, status.idle, bank_state[0],
                     bank_state[NumBanks-1]));
      return;
    end
    $display("[%0d] %s: packets left at %0d, last weight write at %0d, IDLE from %0d", cyc, phase,
             left_at, last_write_at, idle_at);
    if (last_write_at <= left_at) fail($sformatf("%s: no build outlasted its packets", phase));
    if (last_write_at >= idle_at) begin
      fail($sformatf("%s: IDLE set %0d cycles before the last weight write", phase,
                     last_write_at - idle_at + 1));
    end
    while (credit_due.size() && (cyc - start < Watchdog)) @(posedge clk);
  endtask

  // Let every kind of build end after its packets have left: a recompute packet whose data a
  // descriptor error closes, window packet Nw in short delay, a long-delay build, a discarded
  // short-delay build and a long-delay build discarded on a trip
  task automatic test_idle_builds();
    int first;
    write_latency = 200;
    data_gap_max = 0;
    credit_delay_max = 8;
    stall_percent = 0;

    // Recompute packet without data, closed by the next packet's beats
    pkts.push_back(pkt_new(0, 16, 1, PolicyRecompute, 0));
    pkts[0].data_stop = 0;
    pkts.push_back(pkt_new(1, 16, 1, PolicyRecompute, 0));
    set_desc_error(1);
    pkts[1].est_send = 1'b1;
    queue_packet(0, 1'b0, 1'b1);
    queue_packet(1, 1'b0, 1'b1);
    idle_wait("recompute");

    // Short delay, Nw = 2, ending on the dual-role packet with late estimates
    first = pkts.size();
    for (int k = first; k < first + 3; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, first, first + 2, 2);
    pkts[first+2].est_delay = 300;
    for (int k = first; k < first + 3; k++) queue_packet(k, 1'b0, 1'b1);
    idle_wait("short delay");

    // Long delay, Nw = 2, the build spread over 250-cycle intervals
    cfg.ld_interval = 8'd250;
    first = pkts.size();
    for (int k = first; k < first + 3; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyLongDelay, 0));
    set_window(PolicyLongDelay, first, first + 2, 2);
    for (int k = first; k < first + 3; k++) queue_packet(k, 1'b0, 1'b1);
    idle_wait("long delay");

    // Short delay, Nw = 2, window packet Nw building from late estimates with an index error
    first = pkts.size();
    for (int k = first; k < first + 3; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyShortDelay, 0));
    set_window(PolicyShortDelay, first, first + 2, 2);
    pkts[first+2].est_order_error = 1'b1;
    pkts[first+2].est_delay = 300;
    for (int k = first; k < first + 3; k++) queue_packet(k, 1'b0, 1'b1);
    idle_wait("discarded short-delay build");

    // Long delay, Nw = 4, a trip on window packet 3 while the build runs
    cfg.ld_interval = 8'd100;
    first = pkts.size();
    for (int k = first; k < first + 4; k++) pkts.push_back(pkt_new(k, 16, 1, PolicyLongDelay, 1));
    set_window(PolicyLongDelay, first, first + 3, 4);
    pkts[first+3].trip = 1'b1;
    pkts[first+3].exp_reason = ReasonChanChanged;
    for (int k = first; k < first + 4; k++) queue_packet(k, 1'b0, 1'b1);
    idle_wait("discarded long-delay build");
    check_roles();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "recompute_b2b";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (count_malformed[m]) count_malformed[m] = 0;
    set_tables();
    cfg.ld_interval  = 8'd0;
    cfg.data_timeout = 16'd0;
    $display("tb_lgm_seq: test %s seed %0d", test_name, seed);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (test_name == "recompute_b2b") test_recompute_b2b();
    else if (test_name == "rate") test_rate();
    else if (test_name == "malformed") test_malformed();
    else if (test_name == "short_nw2_trip") test_short_nw2_trip();
    else if (test_name == "long_nw2") test_long(0, 9, 16);
    else if (test_name == "long_nw16") test_long(3, 24, 16);
    else if (test_name == "ctx_change_long") test_ctx_change_long();
    else if (test_name == "unclean_opener") test_unclean_opener();
    else if (test_name == "fill_unclean") test_fill_unused(1'b0);
    else if (test_name == "fill_mismatch") test_fill_unused(1'b1);
    else if (test_name == "long_trip") test_long_trip(3, 9, "long delay trip");
    else if (test_name == "flush_long") test_flush_mid(PolicyLongDelay);
    else if (test_name == "early_data") test_early_data();
    else if (test_name == "est_dropout") test_est_dropout();
    else if (test_name == "data_faults") test_data_faults();
    else if (test_name == "erased_reads") test_erased_reads();
    else if (test_name == "flush_mid") test_flush_mid(PolicyShortDelay);
    else if (test_name == "soft_reset_mid") test_soft_reset_mid();
    else if (test_name == "short_dual_trip") test_short_dual_trip();
    else if (test_name == "short_handover_trip") test_short_handover_trip();
    else if (test_name == "long_dual_trip") test_long_trip(2, 8, "long delay dual-role trip");
    else if (test_name == "flush_no_est") test_flush_no_est();
    else if (test_name == "data_before_desc") test_data_before_desc();
    else if (test_name == "flush_est_stop") test_flush_est_stop(PolicyShortDelay);
    else if (test_name == "flush_est_stop_long") test_flush_est_stop(PolicyLongDelay);
    else if (test_name == "flush_no_data") test_flush_no_data();
    else if (test_name == "ru_write_256") test_ru_write_256();
    else if (test_name == "ru_write_in_window") test_ru_write_in_window();
    else if (test_name == "ru_write_before_take") test_ru_write_take(2);
    else if (test_name == "ru_write_just_before_take") test_ru_write_take(1);
    else if (test_name == "ru_write_at_take") test_ru_write_take(0);
    else if (test_name == "ru_write_in_claim") test_ru_write_in_claim();
    else if (test_name == "slot_build_hold") test_slot_build_hold();
    else if (test_name == "mask_high_bits") test_mask_high_bits();
    else if (test_name == "reset_tready") test_reset_tready();
    else if (test_name == "data_timeout_exact") test_data_timeout_exact();
    else if (test_name == "ended_tag_est") test_ended_tag(1'b0);
    else if (test_name == "ended_tag_data") test_ended_tag(1'b1);
    else if (test_name == "ended_tag_full") test_ended_tag_full();
    else if (test_name == "held_beat_closes_error") test_held_beat_closes_error();
    else if (test_name == "idle_builds") test_idle_builds();
    else fail({"unknown test ", test_name});
    repeat (20) @(posedge clk);
    $display("tb_lgm_seq: %0d tones, %0d packets, %0d stalls, %0d invalid reads, %0d late builds",
             count_tones, count_packet, count_stall, count_read_invalid, count_late);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", test_name, errors);
      $fatal(1);
    end
  end

  // End a hung test
  initial begin
    #(64'd10 * 64'd2000000);
    $display("FAIL %s (simulation time limit)", test_name);
    $fatal(1);
  end

endmodule

bind lgm_fifo lgm_fifo_checker #(
    .DEPTH(DEPTH)
) u_lgm_fifo_checker (
    .clk    (clk),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .empty_o(empty_o),
    .count_o(count_o)
);
