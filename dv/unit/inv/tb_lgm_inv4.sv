// Unit testbench for lgm_inv4
module tb_lgm_inv4 #(
    parameter int unsigned NUM_STREAMS = 4
);
  import lgm_pkg::*;

  localparam int unsigned NumFields = 43;
  localparam int unsigned NumValues = 16;
  localparam int unsigned ProgressEvery = 500;
  localparam int unsigned DrainCycles = 200;

  typedef struct {
    string bin;
    byte   ill;
    byte   floored;
    byte   invalid;
    int    check_r;
    real   limit_db;
    real   value[NumValues];
  } expect_t;

  typedef struct {
    int  count;
    int  compared;
    int  fails;
    int  flagged;
    int  floored;
    int  invalid;
    bit  bin_checked;
    real err_energy;
    real ref_energy;
    real worst_db;
  } bin_stat_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        soft_reset = 1'b0;
  cfg_t      [NumCtxSlots-1:0] ctx_cfg;
  logic                        in_valid;
  gram_inv_t                   in_blocks;
  logic                        out_valid;
  inv_out_t                    out_r;
  events_t                     events;

  gram_inv_t                   stimulus          [$];
  expect_t                     expected          [$];
  bin_stat_t                   stats             [string];
  string                       bin_order         [$];
  string                       case_dir;
  int                          gap_prob;
  int                          soft_reset_slot;
  int                          sat_events;
  int                          dropped;
  real                         bin_limit_db;
  int                          errors;
  int                          out_count;
  int                          event_ill;
  int                          event_invalid;
  int                          event_sat;
  int                          dump_fd;
  string                       dump_path;

  always #1 clk = ~clk;

  lgm_inv4 #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk              (clk),
      .rst_ni           (rst_n),
      .soft_reset_i     (soft_reset),
      .seq_all_ctx_cfg_i(ctx_cfg),
      .gram_inv_valid_i (in_valid),
      .gram_inv_blocks_i(in_blocks),
      .inv_wgen_valid_o (out_valid),
      .inv_wgen_r_o     (out_r),
      .inv_events_o     (events)
  );

  // Split a line into blank-separated tokens
  function automatic void split(input string line, ref string tokens[$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[i])};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic logic [63:0] hex_value(input string token);
    logic [63:0] value;
    void'($sscanf(token, "%h", value));
    return value;
  endfunction

  function automatic int dec_value(input string token);
    int value;
    void'($sscanf(token, "%d", value));
    return value;
  endfunction

  // Read the per-slot configuration
  task automatic read_cfg(input string path);
    int    fd;
    int    slot;
    string line;
    string tokens[$];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    slot = 0;
    ctx_cfg = '0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line[0] == "#") continue;
      split(line, tokens);
      if (tokens.size() < 2) continue;
      ctx_cfg[slot].det_floor   = 16'(hex_value(tokens[0]));
      ctx_cfg[slot].pivot_limit = 16'(hex_value(tokens[1]));
      slot++;
    end
    $fclose(fd);
    if (slot != NumCtxSlots) $fatal(1, "%s holds %0d slots", path, slot);
  endtask

  task automatic read_meta(input string path);
    int    fd;
    int    split_at;
    string line;
    string key;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    gap_prob        = 0;
    soft_reset_slot = -1;
    sat_events      = -1;
    bin_limit_db    = -40.0;
    while ($fgets(
        line, fd
    ) > 0) begin
      split_at = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "=" && split_at < 0) split_at = i;
      end
      if (split_at <= 0) continue;
      key   = line.substr(0, split_at - 1);
      value = line.substr(split_at + 1, line.len() - 1);
      case (key)
        "gap_prob": gap_prob = value.atoi();
        "soft_reset_slot": soft_reset_slot = value.atoi();
        "sat_events": sat_events = value.atoi();
        "bin_limit_db": bin_limit_db = value.atoreal();
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // Read the gram_inv_t slots
  task automatic read_stimulus(input string path);
    int                       fd;
    int                       field;
    string                    line;
    string                    tokens [$];
    gram_inv_t                slot;
    logic      [12*CondW-1:0] p0_off;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line[0] == "#") continue;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() != NumFields) $fatal(1, "bad stimulus line: %s", line);
      slot              = '0;
      slot.hdr.dummy    = 1'(dec_value(tokens[0]));
      slot.hdr.eoj      = 1'(dec_value(tokens[1]));
      slot.hdr.ctx      = CtxW'(dec_value(tokens[2]));
      slot.hdr.nstreams = 3'(dec_value(tokens[3]));
      slot.hdr.tone     = ToneW'(hex_value(tokens[4]));
      slot.hdr.tag      = TagW'(hex_value(tokens[5]));
      slot.hdr.reason   = 4'(hex_value(tokens[6]));
      slot.a.exponent   = ExpW'(hex_value(tokens[7]));
      slot.a.d11        = InvW'(hex_value(tokens[8]));
      slot.a.d22        = InvW'(hex_value(tokens[9]));
      slot.a.off12.i    = InvW'(hex_value(tokens[10]));
      slot.a.off12.q    = InvW'(hex_value(tokens[11]));
      slot.b.exponent   = ExpW'(hex_value(tokens[12]));
      for (int k = 0; k < 4; k++) begin
        slot.b.entry[k].i = InvW'(hex_value(tokens[13+2*k]));
        slot.b.entry[k].q = InvW'(hex_value(tokens[14+2*k]));
      end
      slot.d.exponent  = ExpW'(hex_value(tokens[21]));
      slot.d.d11       = InvW'(hex_value(tokens[22]));
      slot.d.d22       = InvW'(hex_value(tokens[23]));
      slot.d.off12.i   = InvW'(hex_value(tokens[24]));
      slot.d.off12.q   = InvW'(hex_value(tokens[25]));
      slot.p0.exponent = ExpW'(hex_value(tokens[26]));
      slot.p0.d11      = CondW'(hex_value(tokens[27]));
      slot.p0.d22      = CondW'(hex_value(tokens[28]));
      slot.p0.d33      = CondW'(hex_value(tokens[29]));
      slot.p0.d44      = CondW'(hex_value(tokens[30]));
      field            = 31;
      for (int j = 0; j < 12; j++) begin
        p0_off[CondW*j+:CondW] = CondW'(hex_value(tokens[field+j]));
      end
      slot.p0.off = p0_off;
      stimulus.push_back(slot);
    end
    $fclose(fd);
  endtask

  // Read the float64 expectations
  task automatic read_expected(input string path);
    int      fd;
    string   line;
    string   tokens[$];
    expect_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line[0] == "#") continue;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() != 6 + NumValues) $fatal(1, "bad expected line: %s", line);
      entry.bin      = tokens[0];
      entry.ill      = tokens[1][0];
      entry.floored  = tokens[2][0];
      entry.invalid  = tokens[3][0];
      entry.check_r  = dec_value(tokens[4]);
      entry.limit_db = real'(dec_value(tokens[5])) / 100.0;
      for (int v = 0; v < NumValues; v++) entry.value[v] = $bitstoreal(hex_value(tokens[6+v]));
      expected.push_back(entry);
      if (!stats.exists(entry.bin)) begin
        stats[entry.bin] = '{default: 0};
        stats[entry.bin].worst_db = -400.0;
        bin_order.push_back(entry.bin);
      end
    end
    $fclose(fd);
  endtask

  function automatic bit flag_ok(input byte want, input logic seen);
    return want == "x" || (want == "1") == seen;
  endfunction

  function automatic real mant_value(input logic signed [InvW-1:0] mant, input int exponent);
    return real'(mant) * (2.0 ** (exponent - 23));
  endfunction

  // Check that R keeps the block-floating rule
  function automatic bit normalized(input inv_out_t r);
    logic signed [InvW-1:0] comps[16];
    logic [4*InvW-1:0] diag_flat;
    bit redundant;
    bit any_full;
    bit any_nonzero;
    diag_flat = r.diag;
    for (int k = 0; k < 4; k++) comps[k] = diag_flat[InvW*k+:InvW];
    for (int k = 0; k < 6; k++) begin
      comps[4+2*k] = r.off[k].i;
      comps[5+2*k] = r.off[k].q;
    end
    redundant   = 1'b1;
    any_full    = 1'b0;
    any_nonzero = 1'b0;
    for (int k = 0; k < 16; k++) begin
      if (comps[k] != 0) any_nonzero = 1'b1;
      if (comps[k][InvW-1] != comps[k][InvW-2]) redundant = 1'b0;
      if (comps[k][InvW-3] != comps[k][InvW-1]) any_full = 1'b1;
    end
    return !any_nonzero || (redundant && any_full);
  endfunction

  // Compare one output slot
  task automatic check_slot(input gram_inv_t sent, input expect_t want, input inv_out_t seen);
    tone_hdr_t hdr_want;
    real hw[NumValues];
    logic [4*InvW-1:0] diag_flat;
    real err_energy;
    real ref_energy;
    real err_db;
    real weight;
    int nstreams;
    int pair_row[6];
    int pair_col[6];
    bit failed;
    pair_row = '{0, 0, 0, 1, 1, 2};
    pair_col = '{1, 2, 3, 2, 3, 3};
    failed   = 1'b0;
    hdr_want = sent.hdr;
    if (seen.invalid) hdr_want.reason = reason_merge(sent.hdr.reason, ReasonInvInvalid);
    if (seen.hdr != hdr_want) begin
      $display("slot %0d: header %h, expected %h", out_count, seen.hdr, hdr_want);
      failed = 1'b1;
    end
    if (!flag_ok(
            want.ill, seen.ill_cond
        ) || !flag_ok(
            want.floored, seen.det_floored
        ) || !flag_ok(
            want.invalid, seen.invalid
        )) begin
      $display("slot %0d (%s): flags ill %b det_floored %b invalid %b, expected %c %c %c",
               out_count, want.bin, seen.ill_cond, seen.det_floored, seen.invalid, want.ill,
               want.floored, want.invalid);
      failed = 1'b1;
    end
    if (sent.hdr.dummy && (seen.diag != '0 || seen.off != '0 || seen.exponent != '0)) begin
      $display("slot %0d: dummy slot carries R", out_count);
      failed = 1'b1;
    end
    if (!normalized(seen)) begin
      $display("slot %0d (%s): R breaks the block-floating rule", out_count, want.bin);
      failed = 1'b1;
    end
    stats[want.bin].count++;
    if (seen.ill_cond) stats[want.bin].flagged++;
    if (seen.det_floored) stats[want.bin].floored++;
    if (seen.invalid) stats[want.bin].invalid++;
    nstreams = int'(sent.hdr.nstreams);
    if (want.check_r != 0 && !seen.invalid && nstreams > 0) begin
      diag_flat = seen.diag;
      for (int k = 0; k < 4; k++) begin
        hw[k] = mant_value(diag_flat[InvW*k+:InvW], int'(seen.exponent));
      end
      for (int k = 0; k < 6; k++) begin
        hw[4+2*k] = mant_value(seen.off[k].i, int'(seen.exponent));
        hw[5+2*k] = mant_value(seen.off[k].q, int'(seen.exponent));
      end
      err_energy = 0.0;
      ref_energy = 0.0;
      for (int k = 0; k < nstreams; k++) begin
        err_energy += (hw[k] - want.value[k]) ** 2;
        ref_energy += want.value[k] ** 2;
      end
      for (int k = 0; k < 6; k++) begin
        if (pair_col[k] < nstreams) begin
          weight = 2.0;
          err_energy += weight * ((hw[4+2*k] - want.value[4+2*k]) ** 2
              + (hw[5+2*k] - want.value[5+2*k]) ** 2);
          ref_energy += weight * (want.value[4+2*k] ** 2 + want.value[5+2*k] ** 2);
        end
      end
      err_db = (err_energy > 0.0) ? 10.0 * $log10(err_energy / ref_energy) : -400.0;
      stats[want.bin].compared++;
      stats[want.bin].err_energy += err_energy / ref_energy;
      stats[want.bin].ref_energy += 1.0;
      if (err_db > stats[want.bin].worst_db) stats[want.bin].worst_db = err_db;
      if (want.check_r == 2) stats[want.bin].bin_checked = 1'b1;
      if (err_db > want.limit_db) begin
        $display("slot %0d (%s): R error %.1f dB above the limit %.1f dB", out_count, want.bin,
                 err_db, want.limit_db);
        failed = 1'b1;
      end
    end
    if (failed) begin
      stats[want.bin].fails++;
      errors++;
    end
  endtask

  // Count the events against the flags
  always @(posedge clk) begin
    if (rst_n) begin
      if (events.ill_cond) event_ill++;
      if (events.inv_invalid) event_invalid++;
      if (events.sat[UnitInv]) event_sat++;
    end
  end

  // Drive one slot per clock, with idle cycles when asked
  initial begin
    int sent;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "give +case=<case folder>");
    if ($value$plusargs("dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");
    $display("inv4 unit test: %s, NUM_STREAMS %0d", case_dir, NUM_STREAMS);
    read_meta({case_dir, "/meta.txt"});
    read_cfg({case_dir, "/cfg.txt"});
    read_stimulus({case_dir, "/stim.txt"});
    read_expected({case_dir, "/expect.txt"});
    if (stimulus.size() != expected.size()) $fatal(1, "stimulus and expectations differ in length");
    // A tone with more streams than the build is a descriptor error, which never reaches the unit
    foreach (stimulus[n]) begin
      if (!stimulus[n].hdr.dummy && int'(stimulus[n].hdr.nstreams) > NUM_STREAMS) begin
        $fatal(1, "slot %0d has %0d streams, more than NUM_STREAMS %0d", n,
               stimulus[n].hdr.nstreams, NUM_STREAMS);
      end
    end
    $display("loaded %0d slots, gap probability %0d%%", stimulus.size(), gap_prob);
    in_valid  = 1'b0;
    in_blocks = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    sent = 0;
    while (sent < stimulus.size()) begin
      if (sent == soft_reset_slot) begin
        soft_reset_pipe(sent);
      end
      if (gap_prob > 0 && $urandom_range(99) < gap_prob) begin
        in_valid  = 1'b0;
        in_blocks = '0;
      end else begin
        in_valid  = 1'b1;
        in_blocks = stimulus[sent];
        sent++;
      end
      @(negedge clk);
    end
    in_valid  = 1'b0;
    in_blocks = '0;
    repeat (DrainCycles) @(negedge clk);
    report();
  end

  // Hold soft reset for SoftResetCycles; slots still in flight are lost
  task automatic soft_reset_pipe(input int sent);
    in_valid   = 1'b0;
    in_blocks  = '0;
    soft_reset = 1'b1;
    @(posedge clk);
    @(negedge clk);
    dropped += sent - out_count;
    $display("soft reset before slot %0d drops %0d slots in flight", sent, sent - out_count);
    out_count = sent;
    repeat (SoftResetCycles - 1) @(negedge clk);
    soft_reset = 1'b0;
  endtask

  // Compare every output slot in order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (out_count >= expected.size()) begin
        $display("unexpected output slot %0d", out_count);
        errors++;
      end else begin
        check_slot(stimulus[out_count], expected[out_count], out_r);
        if (dump_fd != 0) $fdisplay(dump_fd, "%h", out_r);
      end
      out_count++;
      if (out_count % ProgressEvery == 0) begin
        $display("checked %0d of %0d slots, %0d errors", out_count, expected.size(), errors);
      end
    end
  end

  // Print the figures per bin and the verdict
  task automatic report();
    int  flags_expected_ill;
    int  flags_expected_invalid;
    real bin_db;
    if (sat_events >= 0 && event_sat != sat_events) begin
      $display("saturation events: %0d, expected %0d", event_sat, sat_events);
      errors++;
    end
    if (out_count != expected.size()) begin
      $display("received %0d of %0d slots", out_count, expected.size());
      errors++;
    end
    flags_expected_ill = 0;
    flags_expected_invalid = 0;
    foreach (bin_order[n]) begin
      if (bin_order[n] != "dummy") begin
        flags_expected_ill += stats[bin_order[n]].flagged;
        flags_expected_invalid += stats[bin_order[n]].invalid;
      end
    end
    if (event_ill != flags_expected_ill || event_invalid != flags_expected_invalid) begin
      $display("events: ill_cond %0d invalid %0d, flags: %0d %0d", event_ill, event_invalid,
               flags_expected_ill, flags_expected_invalid);
      errors++;
    end
    $display("%-18s %6s %8s %10s %10s %8s %8s %8s %6s", "bin", "slots", "compared", "R err dB",
             "worst dB", "ill", "floored", "invalid", "fails");
    foreach (bin_order[n]) begin
      bin_stat_t s;
      s = stats[bin_order[n]];
      bin_db = (s.compared > 0 && s.err_energy > 0.0) ? 10.0 * $log10(s.err_energy / s.ref_energy) :
          -400.0;
      $display("%-18s %6d %8d %10.1f %10.1f %7.1f%% %7.1f%% %7.1f%% %6d", bin_order[n], s.count,
               s.compared, bin_db, s.worst_db, 100.0 * s.flagged / s.count,
               100.0 * s.floored / s.count, 100.0 * s.invalid / s.count, s.fails);
      if (s.bin_checked && bin_db > bin_limit_db) begin
        $display("bin %s: R error %.1f dB above the bin limit %.1f dB", bin_order[n], bin_db,
                 bin_limit_db);
        errors++;
      end
    end
    $display("events: ill_cond %0d, inv_invalid %0d, sat %0d", event_ill, event_invalid, event_sat);
    if (dump_fd != 0) $fclose(dump_fd);
    if (errors == 0) begin
      $display("PASS %s", case_dir);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", case_dir, errors);
      $fatal(1, "inv4 unit test failed");
    end
  endtask

endmodule

// Check the operand range of every block difference, as in the top-level runs
bind lgm_inv4 lgm_inv_sub_checks #(.NUM_STREAMS(NUM_STREAMS)) u_sub_checks (.*);
