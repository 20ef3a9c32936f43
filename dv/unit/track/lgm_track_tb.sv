// Detector unit test
module lgm_track_tb
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
);

  localparam int unsigned VerdictLatency = lgm_pkg::TrackLatency;
  localparam int unsigned WatchdogCycles = 2000;

  logic                         clk;
  logic                         rst_ni;
  logic                         soft_reset;
  cfg_t       [NumCtxSlots-1:0] ctx_cfg;
  logic                         tap_valid;
  track_tap_t                   tap;
  bank_tag_t  [   NumBanks-1:0] bank_tag;
  logic                         verdict_valid;
  verdict_t                     verdict;
  events_t                      events;

  lgm_track #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk                      (clk),
      .rst_ni                   (rst_ni),
      .soft_reset_i             (soft_reset),
      .seq_all_ctx_cfg_i        (ctx_cfg),
      .ingest_track_valid_i     (tap_valid),
      .ingest_track_tap_i       (tap),
      .wbuf_track_tag_i         (bank_tag),
      .track_seq_verdict_valid_o(verdict_valid),
      .track_seq_verdict_o      (verdict),
      .track_events_o           (events)
  );

  bind lgm_track lgm_track_checker u_track_checker (.*);
  bind lgm_track_verdict lgm_track_residual_checker u_residual_checker (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .stage_valid_i (u_residual.stage_valid_i),
      .ref_cut_v1    (u_residual.ref_cut_v1),
      .new_cut_v1    (u_residual.new_cut_v1),
      .corr_re_cut_v1(u_residual.corr_re_cut_v1),
      .corr_im_cut_v1(u_residual.corr_im_cut_v1),
      .residual_hi_v6(u_residual.residual_hi_v6),
      .residual_lo_v6(u_residual.residual_lo_v6)
  );
  bind lgm_track_verdict lgm_track_cells_checker #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_cells_checker (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .cut_valid_i (u_cells.stage_valid_i[1]),
      .cut_v2      (u_cells.u_cut.cut_v2),
      .corr_re_i   (corr_re_i),
      .corr_im_i   (corr_im_i),
      .ref_energy_i(ref_energy_i),
      .cell_sums_i (cell_sums_i)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int    cycle;
  int    errors;
  int    verdicts_seen;
  int    verdicts_sent;
  int    eoj_cycles[$];
  string expected_lines[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Compare every verdict with the next expected line
  initial
    forever begin
      events_t other_events;
      @(negedge clk);
      if (rst_ni && verdict_valid) begin
        int    trip;
        int    tag;
        int    corr_i;
        int    corr_q;
        int    sat;
        int    derate;
        string name;
        int    latency;
        verdicts_seen++;
        if (expected_lines.size() == 0) begin
          errors++;
          $display("  MISMATCH unexpected verdict trip %0d tag %0h", verdict.trip, verdict.tag);
        end else begin
          void'($sscanf(
              expected_lines.pop_front(),
              "%h %h %h %h %h %h %s",
              trip,
              tag,
              corr_i,
              corr_q,
              sat,
              derate,
              name
          ));
          latency = cycle - eoj_cycles.pop_front();
          if (verdict.trip !== 1'(trip) || verdict.tag !== 4'(tag) || verdict.corr.i !== 16'(corr_i)
            || verdict.corr.q !== 16'(corr_q) || verdict.derate !== derate_t'(derate)
            || events.sat[UnitTrack] !== 1'(sat)
            || events.trip !== 1'(trip) || latency != VerdictLatency) begin
            errors++;
            $display(
                "  MISMATCH %s: seen trip %0d tag %0h corr %h %h sat %0d derate %0d latency %0d",
                name, verdict.trip, verdict.tag, verdict.corr.i, verdict.corr.q,
                events.sat[UnitTrack], verdict.derate, latency);
            $display(
                "           expected trip %0d tag %0h corr %h %h sat %0d derate %0d latency %0d",
                trip, tag, corr_i, corr_q, sat, derate, VerdictLatency);
          end else begin
            $display("lgm_track_tb: %s trip %0d corr %h %h derate %0d latency %0d", name, trip,
                     verdict.corr.i, verdict.corr.q, verdict.derate, latency);
          end
        end
      end
      if (rst_ni && !verdict_valid && (events.trip || events.sat != '0)) begin
        errors++;
        $display("  MISMATCH event without a verdict at cycle %0d", cycle);
      end
      other_events = events;
      other_events.trip = 1'b0;
      other_events.sat[UnitTrack] = 1'b0;
      if (other_events != '0) begin
        errors++;
        $display("  MISMATCH event field of another unit driven at cycle %0d", cycle);
      end
    end

  // Drive one tap beat from a case line
  task automatic drive_beat(input string line, inout bit in_job);
    int gap;
    int eoj;
    int dummy;
    int role;
    int bank;
    int detect;
    int detect_bank;
    bit detect_job;
    int ctx;
    int tag;
    int tone;
    int tone_count;
    logic [95:0] noise;
    int chain_mask;
    logic [95:0] ref_noise;
    int corr_thresh;
    int gain_min;
    int gain_max;
    int snr_window;
    logic [1023:0] h;
    int waited;
    void'($sscanf(
        line,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        gap,
        eoj,
        dummy,
        role,
        bank,
        detect,
        detect_bank,
        ctx,
        tag,
        tone,
        tone_count,
        noise,
        chain_mask,
        ref_noise,
        corr_thresh,
        gain_min,
        gain_max,
        snr_window,
        h
    ));
    detect_job = role != int'(RoleDrop) && (detect != 0 || role == int'(RoleDetect));
    repeat (gap) @(negedge clk);

    // Hold a detection job until the previous verdict is out, as the sequencer does
    waited = 0;
    if (!in_job && detect_job) begin
      while (verdicts_seen != verdicts_sent && waited < WatchdogCycles) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= WatchdogCycles) begin
        errors++;
        $display("  MISMATCH verdict missing, watchdog expired");
        verdicts_seen = verdicts_sent;
      end
    end

    ctx_cfg[ctx].corr_thresh = 16'(corr_thresh);
    ctx_cfg[ctx].gain_min = 16'(gain_min);
    ctx_cfg[ctx].gain_max = 16'(gain_max);
    ctx_cfg[ctx].snr_window = 16'(snr_window);
    bank_tag[detect!=0?detect_bank : bank].chain_mask = 8'(chain_mask);
    bank_tag[detect!=0?detect_bank : bank].noise_eff = ref_noise;
    tap = '0;
    tap.eoj = 1'(eoj);
    tap.dummy = 1'(dummy);
    tap.role = role_e'(role);
    tap.bank = 1'(bank);
    tap.detect = 1'(detect);
    tap.detect_bank = 1'(detect_bank);
    tap.ctx = CtxW'(ctx);
    tap.tag = TagW'(tag);
    tap.tone = ToneW'(tone);
    tap.tone_count = ToneCountW'(tone_count);
    tap.noise_eff = noise;
    tap.h = h;
    tap_valid = 1'b1;
    if (eoj != 0 && detect_job) begin
      eoj_cycles.push_back(cycle);
      verdicts_sent++;
    end
    in_job = eoj == 0;
    @(negedge clk);
    tap_valid = 1'b0;
    for (int b = 0; b < $bits(track_tap_t); b += 32) tap[b+:32] = $urandom;
  endtask

  initial begin
    string case_dir;
    string line;
    string expected_name;
    int    file;
    bit    in_job;
    int    beats;
    cycle = 0;
    errors = 0;
    verdicts_seen = 0;
    verdicts_sent = 0;
    rst_ni = 1'b0;
    soft_reset = 1'b0;
    tap_valid = 1'b0;
    tap = '0;
    ctx_cfg = '0;
    bank_tag = '0;
    in_job = 1'b0;
    beats = 0;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "build/track/case_8x4";
    $display("lgm_track_tb: NUM_CHAINS=%0d NUM_STREAMS=%0d case %s", NUM_CHAINS, NUM_STREAMS,
             case_dir);

    // Load the expected verdicts
    if (!$value$plusargs("expected=%s", expected_name)) expected_name = "verdict_exp.txt";
    file = $fopen({case_dir, "/", expected_name}, "r");
    if (file == 0) $fatal(1, "lgm_track_tb: cannot open %s/%s", case_dir, expected_name);
    while ($fgets(line, file) > 0) if (line.len() > 1) expected_lines.push_back(line);
    $fclose(file);
    $display("lgm_track_tb: %0d verdicts expected", expected_lines.size());

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    @(negedge clk);

    // Play the tap stream
    file = $fopen({case_dir, "/tap.txt"}, "r");
    if (file == 0) $fatal(1, "lgm_track_tb: cannot open %s/tap.txt", case_dir);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() <= 1) continue;
      if (line.substr(0, 4) == "reset") begin
        $display("lgm_track_tb: soft reset after %0d beats", beats);
        soft_reset = 1'b1;
        repeat (SoftResetCycles) @(negedge clk);
        soft_reset = 1'b0;
        verdicts_sent = verdicts_seen;
        eoj_cycles.delete();
        in_job = 1'b0;
      end else begin
        drive_beat(line, in_job);
        beats++;
      end
    end
    $fclose(file);
    repeat (VerdictLatency + 10) @(negedge clk);

    $display("lgm_track_tb: %0d beats, %0d verdicts seen", beats, verdicts_seen);
    if (expected_lines.size() != 0) begin
      errors++;
      $display("  MISMATCH %0d expected verdicts missing", expected_lines.size());
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1, "lgm_track_tb failed");
    end
  end

endmodule
