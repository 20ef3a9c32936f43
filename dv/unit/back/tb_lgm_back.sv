// Equalizer and demapper testbench
module tb_lgm_back;
  import lgm_pkg::*;
  import lgm_back_pkg::*;

  parameter int unsigned NUM_CHAINS = 8;
  parameter int unsigned NUM_STREAMS = 4;

  localparam int unsigned MaxJobs = 4096;
  localparam int unsigned JobW = $bits(eq_job_t);
  localparam int unsigned TagBitsW = $bits(bank_tag_t);
  localparam int unsigned CfgW = $bits(cfg_t);
  localparam int unsigned EqExpW = 180;
  localparam int unsigned LlrBeatW = LlrDataW + LlrUserW + 1;
  localparam int unsigned SinrBeatW = SinrDataW + 1;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxErrors = 10;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic soft_reset = 1'b0;

  always #1 clk = ~clk;

  // Case files
  logic  [     JobW-1:0] jobs_mem        [    MaxJobs];
  logic  [    WordW-1:0] words_mem       [    MaxJobs];
  logic  [          3:0] ctl_mem         [    MaxJobs];
  logic  [ TagBitsW-1:0] tags_mem        [   NumBanks];
  logic  [     CfgW-1:0] cfg_mem         [NumCtxSlots];
  logic  [   EqExpW-1:0] eq_exp          [          2] [MaxJobs];
  logic  [ LlrBeatW-1:0] llr_exp         [          2] [MaxJobs];
  logic  [SinrBeatW-1:0] sinr_exp        [          2] [MaxJobs];
  logic  [   EqExpW-1:0] eq_load         [    MaxJobs];
  logic  [ LlrBeatW-1:0] llr_load        [    MaxJobs];
  logic  [SinrBeatW-1:0] sinr_load       [    MaxJobs];

  string                 dir;
  int                    job_count;
  int                    llr_count       [          2];
  int                    sinr_count      [          2];
  int                    ready_prob;
  int                    sinr_ready_prob;
  int                    reset_after;
  int                    max_dropped;
  int                    seed;
  int                    erasure_exp     [         16];
  int                    admit_prob;
  int                    check_rate;
  int                    eq_sat_exp;
  int                    demap_sat_exp;
  int                    ceiling_exp     [          2];
  bit                    check_events;
  int                    errors = 0;

  // Xorshift random source
  logic  [         31:0] rand_state;

  function automatic logic [31:0] next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic bit chance(input int percent);
    return (next_random() % 100) < 32'(percent);
  endfunction

  // DUT connections
  cfg_t      [NumCtxSlots-1:0] ctx_cfg;
  bank_tag_t [   NumBanks-1:0] bank_tags;
  logic                        eq_valid;
  eq_job_t                     eq_job;
  logic                        rd_valid;
  logic      [            0:0] rd_bank;
  logic      [      ToneW-1:0] rd_addr;
  logic      [      WordW-1:0] rd_data;
  logic                        rd_invalid;
  logic                        demap_valid;
  eq_demap_t                   demap_tone;
  events_t                     eq_events;
  events_t                     demap_events;
  logic                        credit;
  logic                        llr_tvalid;
  logic                        llr_tready;
  logic      [   LlrDataW-1:0] llr_tdata;
  logic      [   LlrUserW-1:0] llr_tuser;
  logic                        llr_tlast;
  logic                        sinr_tvalid;
  logic                        sinr_tready;
  logic      [  SinrDataW-1:0] sinr_tdata;
  logic                        sinr_tlast;

  lgm_eq #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_eq (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .soft_reset_i        (soft_reset),
      .seq_all_ctx_cfg_i   (ctx_cfg),
      .seq_eq_valid_i      (eq_valid),
      .seq_eq_job_i        (eq_job),
      .eq_wbuf_rd_valid_o  (rd_valid),
      .eq_wbuf_rd_bank_o   (rd_bank),
      .eq_wbuf_rd_addr_o   (rd_addr),
      .wbuf_eq_rd_data_i   (rd_data),
      .wbuf_eq_rd_invalid_i(rd_invalid),
      .wbuf_eq_tag_i       (bank_tags),
      .eq_demap_valid_o    (demap_valid),
      .eq_demap_tone_o     (demap_tone),
      .eq_events_o         (eq_events)
  );

  lgm_demap #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_demap (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .soft_reset_i      (soft_reset),
      .seq_all_ctx_cfg_i (ctx_cfg),
      .seq_demap_flush_i (1'b0),
      .eq_demap_valid_i  (demap_valid),
      .eq_demap_tone_i   (demap_tone),
      .demap_seq_credit_o(credit),
      .m_axis_llr_tvalid (llr_tvalid),
      .m_axis_llr_tready (llr_tready),
      .m_axis_llr_tdata  (llr_tdata),
      .m_axis_llr_tuser  (llr_tuser),
      .m_axis_llr_tlast  (llr_tlast),
      .m_axis_sinr_tvalid(sinr_tvalid),
      .m_axis_sinr_tready(sinr_tready),
      .m_axis_sinr_tdata (sinr_tdata),
      .m_axis_sinr_tlast (sinr_tlast),
      .demap_events_o    (demap_events)
  );

  // Stand-in admitter with the credit loop closed
  int next_job = 0;
  int phase_end;
  int credits = LlrFifoDepth;
  int admitted_queue[$];
  int phase = 0;

  always @(posedge clk) begin
    int credit_return;
    eq_job_t admitted_job;
    credit_return = credit ? 1 : 0;
    eq_valid <= 1'b0;
    if (rst_ni && !soft_reset) begin
      if (next_job < phase_end && credits > 0 && chance(admit_prob)) begin
        eq_valid <= 1'b1;
        eq_job   <= eq_job_t'(jobs_mem[next_job]);
        // Queue the reads, which a tone erased before equalization does not issue
        admitted_job = eq_job_t'(jobs_mem[next_job]);
        if (!(admitted_job.reason inside {4'd3, 4'd4, 4'd5})) begin
          admitted_queue.push_back(next_job);
        end
        next_job <= next_job + 1;
        credits  <= credits - 1 + credit_return;
      end else begin
        credits <= credits + credit_return;
      end
      if (credits + credit_return > int'(LlrFifoDepth)) begin
        $display("tb_lgm_back: ERROR credit count above %0d", LlrFifoDepth);
        errors++;
      end
    end
  end

  // Stand-in weight store with the store's read latency
  logic read_valid_q[1:WbufRdLat];
  int   read_job_q  [1:WbufRdLat];

  always @(posedge clk) begin
    read_valid_q[1] <= 1'b0;
    if (rd_valid) begin
      eq_job_t job;
      if (admitted_queue.size() == 0) begin
        $display("tb_lgm_back: ERROR weight read without an admitted tone");
        errors++;
      end else begin
        read_job_q[1] <= admitted_queue[0];
        job = eq_job_t'(jobs_mem[admitted_queue[0]]);
        if (rd_bank != job.bank || rd_addr != job.tone) begin
          $display("tb_lgm_back: ERROR read of bank %0d tone %0d, expected bank %0d tone %0d",
                   rd_bank, rd_addr, job.bank, job.tone);
          errors++;
        end
        void'(admitted_queue.pop_front());
        read_valid_q[1] <= 1'b1;
      end
    end
    for (int i = 2; i <= WbufRdLat; i++) begin
      read_valid_q[i] <= read_valid_q[i-1];
      read_job_q[i]   <= read_job_q[i-1];
    end
  end

  always_comb begin
    if (read_valid_q[WbufRdLat]) begin
      rd_data    = ctl_mem[read_job_q[WbufRdLat]][0] ? '0 : words_mem[read_job_q[WbufRdLat]];
      rd_invalid = ctl_mem[read_job_q[WbufRdLat]][0];
    end else begin
      rd_data    = '0;
      rd_invalid = 1'b0;
    end
  end

  // Equalizer output against the reference
  int eq_seen = 0;
  int eq_phase = 0;

  always @(posedge clk) begin
    if (rst_ni && !soft_reset && demap_valid) begin
      logic [EqExpW-1:0] got;
      got = {demap_tone.reason, demap_tone.sinr, demap_tone.x_hat};
      if (eq_seen >= job_count || got !== eq_exp[eq_phase][eq_seen]) begin
        if (errors < MaxErrors) begin
          $display("tb_lgm_back: ERROR equalized tone %0d of phase %0d (tone %0d symbol %0d)",
                   eq_seen, eq_phase, demap_tone.tone, demap_tone.symbol);
          $display("  expected %h", eq_exp[eq_phase][eq_seen]);
          $display("  got      %h", got);
          for (int k = 0; k < MaxStreams; k++) begin
            logic signed [XhatW-1:0] want_i;
            logic signed [XhatW-1:0] want_q;
            logic signed [XhatW-1:0] got_i;
            logic signed [XhatW-1:0] got_q;
            want_i = eq_exp[eq_phase][eq_seen][2*XhatW*k+:XhatW];
            want_q = eq_exp[eq_phase][eq_seen][2*XhatW*k+XhatW+:XhatW];
            got_i  = demap_tone.x_hat[k].i;
            got_q  = demap_tone.x_hat[k].q;
            if (want_i !== got_i || want_q !== got_q) begin
              $display("  stream %0d x expected (%0d, %0d), got (%0d, %0d)", k, want_i, want_q,
                       got_i, got_q);
            end
          end
        end
        errors++;
      end
      eq_seen <= eq_seen + 1;
    end
  end

  // LLR sink
  int llr_seen = 0;
  bit stall = 1'b0;
  bit expect_close = 1'b0;
  bit held_pending = 1'b0;
  logic [LlrBeatW-1:0] close_beat;
  int tone_out_count = 0;
  int credit_count = 0;
  int erasure_count[16];
  int sinr_dropped_count = 0;
  int eq_sat_count = 0;
  int demap_sat_count = 0;

  always @(posedge clk) begin
    llr_tready <= !stall && chance(ready_prob);
  end

  function automatic string describe(input logic [LlrBeatW-1:0] beat);
    return $sformatf(
        "tlast %0d tone %0d symbol %0d tag %0d bits %0d reason %0d mask %h ru %0d",
        beat[LlrBeatW-1],
        beat[LlrDataW+43-:12],
        beat[LlrDataW+31-:12],
        beat[LlrDataW+19-:4],
        beat[LlrDataW+15-:4],
        beat[LlrDataW+11-:4],
        beat[LlrDataW+7-:4],
        beat[LlrDataW+3-:4]
    );
  endfunction

  int cycle_count = 0;
  int first_accept = -1;
  int last_accept = -1;
  int first_admit = -1;
  int first_valid = -1;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_ni && eq_valid && first_admit < 0) first_admit = cycle_count;
    if (rst_ni && llr_tvalid && first_valid < 0) first_valid = cycle_count;
    if (rst_ni && llr_tvalid && llr_tready) begin
      if (first_accept < 0) first_accept = cycle_count;
      last_accept = cycle_count;
    end
  end

  always @(posedge clk) begin
    if (rst_ni && llr_tvalid && llr_tready) begin
      logic [LlrBeatW-1:0] got;
      logic [LlrBeatW-1:0] want;
      got = {llr_tlast, llr_tuser, llr_tdata};
      if (expect_close) begin
        want = close_beat;
        expect_close <= 1'b0;
      end else begin
        want = llr_exp[phase][llr_seen];
        llr_seen <= llr_seen + 1;
        if (held_pending) begin
          held_pending <= 1'b0;
          if (!want[LlrBeatW-1]) begin
            close_beat = '0;
            close_beat[LlrBeatW-1] = 1'b1;
            close_beat[LlrDataW+43-:28] = want[LlrDataW+43-:28];
            close_beat[LlrDataW+11-:4] = 4'(ReasonFlush);
            expect_close <= 1'b1;
          end
          phase    <= 1;
          llr_seen <= 0;
        end
      end
      if (got !== want) begin
        if (errors < MaxErrors) begin
          $display("tb_lgm_back: ERROR LLR beat %0d of phase %0d", llr_seen, phase);
          $display("  expected %s", describe(want));
          $display("  got      %s", describe(got));
          $display("  expected data %h", want[LlrDataW-1:0]);
          $display("  got data      %h", got[LlrDataW-1:0]);
        end
        errors++;
      end
    end
  end

  // Event counters
  always @(posedge clk) begin
    if (rst_ni) begin
      if (demap_events.tone_out) tone_out_count++;
      if (credit) credit_count++;
      for (int r = 0; r < 16; r++) begin
        if (demap_events.erasure[r]) erasure_count[r]++;
      end
      if (demap_events.sinr_dropped) sinr_dropped_count++;
      if (eq_events.sat[UnitEq]) eq_sat_count++;
      if (demap_events.sat[UnitDemap]) demap_sat_count++;
      begin
        events_t allowed_eq;
        events_t allowed_demap;
        allowed_eq = '0;
        allowed_eq.sat[UnitEq] = 1'b1;
        allowed_demap = '0;
        allowed_demap.tone_out = 1'b1;
        allowed_demap.erasure = '1;
        allowed_demap.sinr_dropped = 1'b1;
        allowed_demap.sat[UnitDemap] = 1'b1;
        if ((eq_events & ~allowed_eq) != '0 || (demap_events & ~allowed_demap) != '0) begin
          $display("tb_lgm_back: ERROR an event outside the unit's own fields");
          errors++;
        end
      end
    end
  end

  // Count the streams held at the LLR ceiling, by reason
  logic [NUM_STREAMS-1:0] stream_ceiling;
  int ceiling_count[2] = '{0, 0};

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_ceiling
    assign stream_ceiling[k] = u_demap.g_stream[k].u_stream.u_metric.ceiling_q4;
  end

  always @(posedge clk) begin
    if (rst_ni && u_demap.valid_q[4]) begin
      if (u_demap.info_q[4].reason == ReasonCodeW'(ReasonIllCond))
        ceiling_count[1] += $countones(stream_ceiling);
      else ceiling_count[0] += $countones(stream_ceiling);
    end
  end

  // SINR sink, accepting a subsequence when beats may be dropped
  int sinr_seen = 0;
  int sinr_next = 0;
  bit sinr_close = 1'b0;
  logic [SinrBeatW-1:0] sinr_last_beat;
  bit sinr_any = 1'b0;

  always @(posedge clk) begin
    sinr_tready <= chance(sinr_ready_prob);
  end

  always @(posedge clk) begin
    if (rst_ni && sinr_tvalid && sinr_tready) begin
      logic [SinrBeatW-1:0] got;
      bit matched;
      got = {sinr_tlast, sinr_tdata};
      matched = 1'b0;
      if (sinr_close) begin
        matched = got === {1'b1, 60'd0, sinr_last_beat[3:0]};
        sinr_close <= 1'b0;
      end else begin
        for (int i = sinr_next; i < sinr_count[phase]; i++) begin
          if (got === sinr_exp[phase][i]) begin
            matched = 1'b1;
            sinr_next <= i + 1;
            break;
          end
          if (max_dropped == 0) break;
        end
      end
      if (!matched) begin
        if (errors < MaxErrors) begin
          $display("tb_lgm_back: ERROR SINR beat %0d of phase %0d", sinr_seen, phase);
          $display("  expected %h", sinr_exp[phase][sinr_next]);
          $display("  got      %h", got);
        end
        errors++;
      end
      sinr_seen <= sinr_seen + 1;
      sinr_last_beat <= got;
      sinr_any <= 1'b1;
    end
  end

  // Sequence the test
  initial begin
    int cycles;
    int idle;
    int reset_phase_start;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "tb_lgm_back: +dir is missing");
    void'($value$plusargs("jobs=%d", job_count));
    void'($value$plusargs("llr0=%d", llr_count[0]));
    void'($value$plusargs("llr1=%d", llr_count[1]));
    void'($value$plusargs("sinr0=%d", sinr_count[0]));
    void'($value$plusargs("sinr1=%d", sinr_count[1]));
    void'($value$plusargs("ready=%d", ready_prob));
    void'($value$plusargs("sinr_ready=%d", sinr_ready_prob));
    void'($value$plusargs("reset_after=%d", reset_after));
    void'($value$plusargs("max_dropped=%d", max_dropped));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("admit=%d", admit_prob));
    void'($value$plusargs("check_rate=%d", check_rate));
    if (!$value$plusargs("eq_sat=%d", eq_sat_exp)) eq_sat_exp = -1;
    if (!$value$plusargs("demap_sat=%d", demap_sat_exp)) demap_sat_exp = -1;
    if (!$value$plusargs("ceiling_0=%d", ceiling_exp[0])) ceiling_exp[0] = -1;
    if (!$value$plusargs("ceiling_1=%d", ceiling_exp[1])) ceiling_exp[1] = -1;
    check_events = 1'b1;
    for (int r = 0; r < 16; r++) begin
      if (!$value$plusargs($sformatf("erasure_%0d=%%d", r), erasure_exp[r])) check_events = 1'b0;
      erasure_count[r] = 0;
    end
    rand_state = 32'(seed) | 32'h1;

    // Load the case
    $readmemh({dir, "/jobs.hex"}, jobs_mem);
    $readmemh({dir, "/words.hex"}, words_mem);
    $readmemh({dir, "/ctl.hex"}, ctl_mem);
    $readmemh({dir, "/tags.hex"}, tags_mem);
    $readmemh({dir, "/cfg.hex"}, cfg_mem);
    for (int p = 0; p < 2; p++) begin
      $readmemh($sformatf("%s/eq_exp%0d.hex", dir, p), eq_load);
      $readmemh($sformatf("%s/llr_exp%0d.hex", dir, p), llr_load);
      $readmemh($sformatf("%s/sinr_exp%0d.hex", dir, p), sinr_load);
      for (int i = 0; i < MaxJobs; i++) begin
        eq_exp[p][i]   = eq_load[i];
        llr_exp[p][i]  = llr_load[i];
        sinr_exp[p][i] = sinr_load[i];
      end
    end
    for (int b = 0; b < NumBanks; b++) bank_tags[b] = bank_tag_t'(tags_mem[b]);
    for (int c = 0; c < NumCtxSlots; c++) ctx_cfg[c] = cfg_t'(cfg_mem[c]);
    reset_phase_start = 0;
    for (int j = 0; j < job_count; j++) begin
      if (ctl_mem[j][1] && reset_phase_start == 0) reset_phase_start = j;
    end
    phase_end = (reset_after >= 0) ? reset_phase_start : job_count;
    $display("tb_lgm_back: %s, %0d tones, ready %0d%%, SINR ready %0d%%", dir, job_count,
             ready_prob, sinr_ready_prob);

    // Leave reset
    eq_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni = 1'b1;

    // Cut the traffic with a soft reset while a beat is held
    if (reset_after >= 0) begin
      wait (llr_seen >= reset_after);
      stall = 1'b1;
      @(posedge clk);
      while (!(llr_tvalid && !llr_tready)) @(posedge clk);
      $display("tb_lgm_back: soft reset with tone %0d held, %0d SINR beats taken", llr_seen,
               sinr_seen);
      soft_reset <= 1'b1;
      held_pending = 1'b1;
      repeat (SoftResetCycles) @(posedge clk);
      soft_reset <= 1'b0;

      // The SINR sink is always ready, so its last beat is in by now
      sinr_close = sinr_any && !sinr_last_beat[SinrBeatW-1];
      admitted_queue.delete();
      eq_phase  = 1;
      eq_seen   = 0;
      credits   = LlrFifoDepth;
      sinr_next = 0;
      next_job  = reset_phase_start;
      phase_end = job_count;
      @(posedge clk);
      stall = 1'b0;
    end

    // Run until every expected beat is in, then stay idle for a while
    cycles = 0;
    idle   = 0;
    while (idle < 300 && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
      if (llr_seen == llr_count[phase] && !expect_close && !held_pending
          && sinr_next + (max_dropped > 0 ? sinr_dropped_count : 0) >= sinr_count[phase]
          && next_job == job_count) begin
        idle++;
      end else begin
        idle = 0;
      end
      if (cycles % 2000 == 0) begin
        $display("tb_lgm_back: cycle %0d, %0d LLR beats and %0d SINR beats checked", cycles,
                 llr_seen, sinr_seen);
      end
    end
    if (cycles >= WatchdogCycles) begin
      $display("tb_lgm_back: ERROR watchdog, %0d of %0d LLR beats after %0d cycles", llr_seen,
               llr_count[phase], cycles);
      errors++;
    end

    // Check the counters of a run without reset
    if (check_events) begin
      if (tone_out_count != llr_count[0] || credit_count != llr_count[0]) begin
        $display("tb_lgm_back: ERROR %0d tone events and %0d credits for %0d beats",
                 tone_out_count, credit_count, llr_count[0]);
        errors++;
      end
      for (int r = 0; r < 16; r++) begin
        if (erasure_count[r] != erasure_exp[r]) begin
          $display("tb_lgm_back: ERROR %0d erasure events of reason %0d, expected %0d",
                   erasure_count[r], r, erasure_exp[r]);
          errors++;
        end
      end
    end
    if (reset_after < 0 && eq_seen != job_count) begin
      $display("tb_lgm_back: ERROR %0d equalized tones of %0d", eq_seen, job_count);
      errors++;
    end
    if (eq_sat_exp >= 0 && eq_sat_count != eq_sat_exp) begin
      $display("tb_lgm_back: ERROR %0d equalizer saturation events, expected %0d", eq_sat_count,
               eq_sat_exp);
      errors++;
    end
    if (demap_sat_exp >= 0 && max_dropped == 0 && demap_sat_count != demap_sat_exp) begin
      $display("tb_lgm_back: ERROR %0d demapper saturation events, expected %0d", demap_sat_count,
               demap_sat_exp);
      errors++;
    end
    for (int r = 0; r < 2; r++) begin
      if (ceiling_exp[r] >= 0 && ceiling_count[r] != ceiling_exp[r]) begin
        $display("tb_lgm_back: ERROR %0d streams at the LLR ceiling with reason %0d, expected %0d",
                 ceiling_count[r], r, ceiling_exp[r]);
        errors++;
      end
    end
    if (check_rate != 0) begin
      $display("tb_lgm_back: %0d LLR beats in %0d cycles, first TVALID %0d cycles after admission",
               llr_seen, last_accept - first_accept + 1, first_valid - first_admit);
      if (last_accept - first_accept + 1 != llr_seen) begin
        $display("tb_lgm_back: ERROR the output did not sustain one tone per clock");
        errors++;
      end
    end
    if (sinr_dropped_count > max_dropped) begin
      $display("tb_lgm_back: ERROR %0d SINR beats dropped", sinr_dropped_count);
      errors++;
    end
    if (max_dropped > 0 && sinr_seen + sinr_dropped_count != sinr_count[phase]) begin
      $display("tb_lgm_back: ERROR %0d SINR beats taken and %0d dropped of %0d", sinr_seen,
               sinr_dropped_count, sinr_count[phase]);
      errors++;
    end

    $display("tb_lgm_back: %0d cycles, %0d LLR beats, %0d SINR beats, %0d dropped", cycles,
             llr_seen, sinr_seen, sinr_dropped_count);
    $display("tb_lgm_back: %0d equalized tones, %0d equalizer and %0d demapper saturation events",
             eq_seen, eq_sat_count, demap_sat_count);
    $display("tb_lgm_back: %0d streams at the LLR ceiling with reason 0 and %0d with reason 1",
             ceiling_count[0], ceiling_count[1]);
    if (errors == 0) begin
      $display("tb_lgm_back: PASS");
      $finish;
    end else begin
      $display("tb_lgm_back: FAIL, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
