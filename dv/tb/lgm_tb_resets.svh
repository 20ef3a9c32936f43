// Resets that meet a reuse verdict or a held beat

localparam int ResetWaitLimit = 40000;
localparam int VerdictRuTones = 6;
localparam int VerdictTones = 8;

lgm_tb_packet verdict_packets[3];
lgm_tb_beat verdict_llr[3][$];
lgm_tb_beat verdict_sinr[3][$];
int verdict_reached = 0;

// Copy a packet under another tag
function automatic lgm_tb_packet retag(lgm_tb_packet from, int tag);
  lgm_tb_packet packet = new(tag, from.tone_count);
  packet.symbols = from.symbols;
  packet.chain_mask = from.chain_mask;
  packet.ru_sel = from.ru_sel;
  packet.policy = from.policy;
  packet.nw_code = from.nw_code;
  packet.noise_var = from.noise_var;
  foreach (from.chest[i]) begin
    lgm_tb_beat beat = new(from.chest[i].data, from.chest[i].user, from.chest[i].last);
    beat.user[15:12] = 4'(tag);
    packet.chest.push_back(beat);
  end
  foreach (from.data[i]) begin
    lgm_tb_beat beat = new(from.data[i].data, from.data[i].user, from.data[i].last);
    beat.user[27:24] = 4'(tag);
    packet.data.push_back(beat);
  end
  return packet;
endfunction

// Scale every estimate, so that the detector measures the gain numerator / denominator
function automatic void scale_channel(lgm_tb_packet packet, int numerator, int denominator);
  foreach (packet.chest[i])
    for (int half = 0; half < 2 * MaxChains * MaxStreams; half++) begin
      int value = int'($signed(packet.chest[i].data[16*half+:16]));
      packet.chest[i].data[16*half+:16] = 16'(value * numerator / denominator);
    end
endfunction

// Collect the beats of one tag from an index of a log on
function automatic void beats_from(lgm_tb_beat log[$], int first, int tag, bit summary,
                                   ref lgm_tb_beat found[$]);
  found.delete();
  for (int i = first; i < log.size(); i++)
    if ((summary ? int'(log[i].data[3:0]) : int'(llr_tag(log[i].user))) == tag) found.push_back(log[i]);
endfunction

// Compare two output beats with the tag fields left out
function automatic bit same_output(lgm_tb_beat seen, lgm_tb_beat reference, bit summary);
  logic [63:0] mask = ~(64'hf << 16);
  if (summary) return seen.data[SinrDataW-1:4] == reference.data[SinrDataW-1:4] && seen.last == reference.last;
  return seen.data[LlrDataW-1:0] == reference.data[LlrDataW-1:0] && (seen.user & mask) == (reference.user & mask)
      && seen.last == reference.last;
endfunction

// Check that the beats of a packet repeat those of its reference, all of them or a prefix
function automatic void compare_output(lgm_tb_beat seen[$], lgm_tb_beat reference[$], bit summary, bit prefix,
                                       string what);
  int shown = 0;
  string stream = summary ? "summary" : "LLR";
  if (seen.size() > reference.size() || (!prefix && seen.size() != reference.size()))
    fail($sformatf("%s: %0d %s beats, the reference left %0d", what, seen.size(), stream, reference.size()));
  foreach (seen[i])
    if (i < reference.size() && !same_output(seen[i], reference[i], summary) && shown++ < 4)
      fail($sformatf("%s: %s beat %0d (%s) differs from the reference (%s)", what, stream, i,
                     summary ? $sformatf("0x%016h", seen[i].data[63:0]) : tone_name(seen[i].user),
                     summary ? $sformatf("0x%016h", reference[i].data[63:0]) : tone_name(reference[i].user)));
endfunction

// Wait until a tag has left a number of LLR beats since an index of the log
task automatic wait_beats_from(lgm_tb_collector log, int first, int tag, int beats, string what);
  int count;
  for (count = 0; count < ResetWaitLimit / 50 && beats_since(log.beats, first, tag) < beats; count++)
    wait_cycles(50);
  if (beats_since(log.beats, first, tag) < beats)
    fail($sformatf("%s: tag %0d left %0d of %0d LLR beats within %0d cycles", what, tag,
                   beats_since(log.beats, first, tag), beats, ResetWaitLimit));
endtask

// Pull rst_ni low from a cycle on with the upstream still presenting, and return the first cycle out
task automatic reset_running(longint unsigned fall, output longint unsigned first_out);
  wait_until_ended(fall - 1);
  rst_ni <= 1'b0;
  repeat (6) begin
    @(posedge clk);
    check_inputs_blocked("rst_ni low");
    if (llr_if.tvalid || sinr_if.tvalid) fail("rst_ni low: output TVALID high");
  end

  // Release half a cycle after an edge, so that the first and second rising edges are unambiguous
  #(HalfPeriodPs);
  rst_ni = 1'b1;
  first_out = cycle + 2;
  fork
    begin
      wait_until_ended(first_out - 1);
      check_inputs_blocked("last cycle of reset");
      if (dut.rst_n) fail("block out of reset before the second rising edge");
    end
  join_none
endtask

// Value of a 12-bit SINR code
function automatic real sinr_value(logic [11:0] code);
  real value = 1.0 + real'(code[6:0]) / 128.0;
  int exponent = int'(code[11:7]) - 11;
  if (code[11:7] == 0) return 0.0;
  for (int i = 0; i < exponent; i++) value = value * 2.0;
  for (int i = 0; i > exponent; i--) value = value / 2.0;
  return value;
endfunction

// Send the reference packets on a clean block: a window opener, a reuse packet on 0.75 times its
// channel and a recompute packet
task automatic verdict_references(lgm_tb_rng rng, lgm_tb_collector llr_log, lgm_tb_collector sinr_log,
                                  output int lag);
  logic [31:0] before_count;
  logic [31:0] after;
  int first = llr_log.beats.size();
  int sinr_first = sinr_log.beats.size();

  verdict_packets[0] = short_packet(rng, 0, VerdictTones, 0);
  verdict_packets[0].policy = PolicyShortDelay;
  verdict_packets[0].nw_code = 3;
  verdict_packets[0].symbols = 2;
  verdict_packets[0].build(rng);
  verdict_packets[1] = retag(verdict_packets[0], 1);
  scale_channel(verdict_packets[1], 3, 4);
  verdict_packets[2] = short_packet(rng, 2, VerdictTones, 0);
  verdict_packets[2].symbols = 2;
  verdict_packets[2].build(rng);

  // Send them one by one and note what each computed
  for (int i = 0; i < 3; i++) begin
    read_counter(RegCntIllCond, before_count);
    send_packet(verdict_packets[i]);
    wait_beats_from(llr_log, first, i, verdict_packets[i].data.size(), "verdict reference");
    wait_banks_settled("verdict reference");
    read_counter(RegCntIllCond, after);
    if (after - before_count != (i == 1 ? 0 : VerdictRuTones))
      fail($sformatf("verdict reference: tag %0d raised CNT_ILL_COND by %0d, expected %0d", i, after - before_count,
                     i == 1 ? 0 : VerdictRuTones));
  end
  wait_cycles(100);
  for (int i = 0; i < 3; i++) begin
    beats_from(llr_log.beats, first, i, 0, verdict_llr[i]);
    beats_from(sinr_log.beats, sinr_first, i, 1, verdict_sinr[i]);
  end
  begin
    lgm_tb_packet sent[$] = '{verdict_packets[0], verdict_packets[1], verdict_packets[2]};
    check_fresh(llr_log.beats, first, sent, "verdict reference");
  end

  // Expect the reuse packet's summary derated by about |alpha|^2 = 0.5625 from the bank's
  if (verdict_sinr[0].size() == 0 || verdict_sinr[1].size() == 0)
    fail("verdict reference: no summary beat from the opener or the reuse packet");
  else begin
    real ratio = sinr_value(verdict_sinr[1][0].data[19:8]) / sinr_value(verdict_sinr[0][0].data[19:8]);
    note($sformatf("verdict reference: the reuse packet's stream 0 summary is %.4f of the opener's", ratio));
    if (ratio < 0.5 || ratio > 0.6)
      fail($sformatf("verdict reference: the reuse packet's summary is %.4f of the opener's, expected about 0.5625",
                     ratio));
  end

  // Measure from the reuse packet's last estimate beat to its first LLR beat
  lag = int'(verdict_llr[1][0].stamp - verdict_packets[1].chest[$].stamp);
  note($sformatf("verdict reference: the reuse packet's first LLR beat left %0d cycles after its last estimate beat",
                 lag));
endtask

// One reset in a reuse packet's verdict, then a reuse-policy packet, a reuse packet and a compute-now packet
task automatic verdict_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, lgm_tb_collector sinr_log, bit hard,
                             int offset, ref int tag);
  string what = $sformatf("%s %0d cycles after the last estimate", hard ? "rst_ni" : "soft reset", offset);
  lgm_tb_packet opener = retag(verdict_packets[0], tag % NumTags);
  lgm_tb_packet reuse = retag(verdict_packets[1], (tag + 1) % NumTags);
  lgm_tb_packet after[3];
  lgm_tb_packet clean[$];
  lgm_tb_beat seen[$];
  lgm_tb_beat summaries[$];
  longint unsigned estimates_end;
  longint unsigned reset_start;
  longint unsigned first_after;
  logic [31:0] ill_before = 0;
  logic [31:0] trips_before = 0;
  logic [31:0] dropped_before = 0;
  logic [31:0] chest_dropped_before = 0;
  logic [31:0] value;
  int first;
  int sinr_first;
  int left_before = 0;
  int dropped = 0;

  after[0] = retag(verdict_packets[0], (tag + 2) % NumTags);
  after[1] = retag(verdict_packets[1], (tag + 3) % NumTags);
  after[2] = retag(verdict_packets[2], (tag + 4) % NumTags);
  tag += 5;

  // Open a window and wait until the opener has left
  first = llr_log.beats.size();
  sinr_first = sinr_log.beats.size();
  send_packet(opener);
  wait_beats_from(llr_log, first, opener.tag, opener.data.size(), what);
  wait_banks_settled(what);
  if (!hard) begin
    read_counter(RegCntIllCond, ill_before);
    read_counter(RegCntTrips, trips_before);
    read_counter(RegCntDataDropped, dropped_before);
    read_counter(RegCntChestDropped, chest_dropped_before);
  end

  // Send the reuse packet with its data still arriving, and reset once its estimates have ended
  first = llr_log.beats.size();
  sinr_first = sinr_log.beats.size();
  data_src.gap_prob = 60;
  send_packet(reuse);
  for (int count = 0; count < ResetWaitLimit && reuse.chest[$].stamp == 0; count++) @(posedge clk);
  if (reuse.chest[$].stamp == 0) begin
    fail($sformatf("%s: the reuse packet's last estimate beat was never taken", what));
    return;
  end
  estimates_end = reuse.chest[$].stamp;
  if (hard) begin
    reset_start = estimates_end + longint'(offset);
    reset_running(reset_start, first_after);
    send_rest(after[0]);
  end else begin
    soft_cycles.delete();
    reset_start = estimates_end + longint'(offset);
    write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, reset_start - 1);
    first_after = reset_start + longint'(SoftResetCycles);
    send_rest(after[0]);
  end

  // Present the reuse-policy packet's descriptor and an APB read in the first cycle after the reset
  drive_async(desc_if, after[0].desc_beat(), first_after);
  read_first_in(hard ? RegId : RegStatus, first_after + 1, value);
  if (hard && value != IdValue) fail($sformatf("%s: ID read 0x%08h in the first cycle after the reset", what, value));
  if (!hard && value[2]) fail($sformatf("%s: STATUS.SOFT_RESET_BUSY set in the first cycle after", what));
  if (hard) begin
    apb.write_ok(reg_ru_entry(0, 0), ru_tables[0][0]);
    apb.write_ok(RegPivotLimit, 32'h0);
    apb.write_ok(RegCtrl, CtrlEnable);
  end else check_soft_window(reset_start, first_after - 1, what);
  wait_async(what);
  if (!hard && async_taken > first_after + 1)
    fail($sformatf("%s: descriptor presented in the first cycle after the soft reset taken %0d cycles later", what,
                   async_taken - first_after));
  send_packet(after[1]);
  send_packet(after[2]);
  for (int i = 0; i < 3; i++) wait_beats_from(llr_log, first, after[i].tag, after[i].data.size(), what);
  while (!sources_idle()) @(posedge clk);
  wait_banks_settled(what);
  wait_cycles(100);
  data_src.gap_prob = 0;

  // Expect the reuse packet's tones from before the reset to match its reference
  // A beat taken in the first cycle of a soft reset was already presented, so it is the packet's own
  beats_from(llr_log.beats, first, reuse.tag, 0, seen);
  foreach (seen[i])
    if (seen[i].stamp < reset_start + (hard ? 0 : 1)) left_before++;
  if (!hard && seen.size() > left_before) begin
    lgm_tb_beat closing = seen[$];
    if (seen.size() > left_before + 1 || left_before == 0 || seen[left_before-1].last || !closing.last
        || llr_reason(closing.user) != ReasonFlush || closing.data[LlrDataW-1:0] != 0)
      fail($sformatf("%s: the reuse packet left %0d beats after the soft reset, expected one closing beat at most",
                     what, seen.size() - left_before));
    void'(seen.pop_back());
  end else if (seen.size() > left_before)
    fail($sformatf("%s: the reuse packet left %0d beats after rst_ni", what, seen.size() - left_before));
  compare_output(seen, verdict_llr[1], 0, 1, {what, ", reuse packet cut by the reset"});
  beats_from(sinr_log.beats, sinr_first, reuse.tag, 1, summaries);
  compare_output(summaries, verdict_sinr[1], 1, 1, {what, ", reuse packet cut by the reset"});
  if (left_before == 0) verdict_reached++;
  note($sformatf("%s: reset from cycle %0d, the reuse packet left %0d of %0d tones before it", what,
                 reset_start - estimates_end, left_before, reuse.data.size()));

  // Expect the three packets after the reset to repeat their references exactly
  for (int i = 0; i < 3; i++) begin
    string name = $sformatf("%s, %s packet after the reset", what, i == 0 ? "reuse-policy" : i == 1 ? "reuse" :
                            "compute-now");
    beats_from(llr_log.beats, first, after[i].tag, 0, seen);
    compare_output(seen, verdict_llr[i], 0, 0, name);
    beats_from(sinr_log.beats, sinr_first, after[i].tag, 1, summaries);
    compare_output(summaries, verdict_sinr[i], 1, 0, name);
    clean.push_back(after[i]);
  end
  seen.delete();
  for (int i = first; i < llr_log.beats.size(); i++)
    if (int'(llr_tag(llr_log.beats[i].user)) != reuse.tag) seen.push_back(llr_log.beats[i]);
  check_clean(seen, clean, what);
  foreach (seen[i])
    if (llr_reason(seen[i].user) == ReasonChanChanged) begin
      fail($sformatf("%s: %s erased for a channel change", what, tone_name(seen[i].user)));
      break;
    end

  // Expect the reuse-policy packet and the compute-now packet to compute, and the stray beats counted
  foreach (data_src.accepted[i])
    if (int'(data_src.accepted[i].user[27:24]) == reuse.tag && data_src.accepted[i].stamp >= first_after)
      dropped++;
  note($sformatf("%s: %0d data beats of the reuse packet presented after the reset", what, dropped));
  apb.read_check(RegCntIllCond, ill_before + 32'(2 * VerdictRuTones), '1, {what, ": CNT_ILL_COND"});
  apb.read_check(RegCntTrips, trips_before, '1, {what, ": CNT_TRIPS"});
  apb.read_check(RegCntDataDropped, dropped_before + 32'(dropped), '1, {what, ": CNT_DATA_DROPPED"});
  apb.read_check(RegCntChestDropped, chest_dropped_before, '1, {what, ": CNT_CHEST_DROPPED"});
endtask

// Soft reset and rst_ni swept over a reuse packet's verdict, each followed by packets that must
// repeat their references
task automatic test_reset_verdict();
  lgm_tb_rng rng = new(seed, "reset_verdict");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_collector sinr_log = new(sinr_sink.received);
  int lag;
  int tag = 3;
  int trials = 0;

  window_setup(VerdictRuTones);
  set_backpressure(0, 100);
  soft_watch();
  fork
    llr_log.run();
    sinr_log.run();
  join_none
  verdict_references(rng, llr_log, sinr_log, lag);

  // Sweep each reset from just after the last estimate beat to past the first LLR beat
  for (int hard = 0; hard < 2; hard++) begin
    int step = (lag + 8) / 6 > 0 ? (lag + 8) / 6 : 1;
    verdict_reached = 0;
    for (int offset = 5; offset <= lag + 8; offset += step) begin
      verdict_trial(rng, llr_log, sinr_log, hard, offset, tag);
      trials++;
    end
    note($sformatf("%s: %0d trials met the verdict before the reuse packet's first tone left",
                   hard ? "rst_ni" : "soft reset", verdict_reached));
    if (verdict_reached == 0)
      fail($sformatf("%s: no trial reset the block before the reuse packet's first tone left", hard ? "rst_ni" :
                     "soft reset"));
  end
  apb.read_check(RegFlags, 32'h0, 32'(1) << FlagTrip, "FLAGS.TRIP after the resets");
  note($sformatf("reset_verdict: %0d trials", trials));
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
endtask

// Describe the beat on an input port
function automatic string port_beat(lgm_tb_source source);
  if (!source.vif.tvalid) return $sformatf("no %s beat", source.name);
  if (source.gate == null) return $sformatf("descriptor of tag %0d", source.vif.tdata[126:123]);
  return $sformatf("%s beat of tag %0d tone %0d", source.name, source.vif.tuser[source.tag_lsb+:4],
                   source.vif.tuser[11:0]);
endfunction

// Count the beats of some tags that a source handed over from a cycle on
function automatic int taken_since(lgm_tb_source source, int tags[$], longint unsigned from);
  int count = 0;
  foreach (source.accepted[i])
    if (source.accepted[i].stamp >= from)
      foreach (tags[t]) if (int'(source.accepted[i].user[source.tag_lsb+:4]) == tags[t]) count++;
  return count;
endfunction

// One reset while the first beat of a waiting descriptor's packet is held, with the upstream
// still presenting its beats
task automatic held_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, bit hard, bit estimate, int offset,
                          ref int tag);
  string what = $sformatf("%s %0d cycles into a held %s beat", hard ? "rst_ni" : "soft reset", offset,
                          estimate ? "estimate" : "data");
  lgm_tb_source source = estimate ? chest_src : data_src;
  lgm_tb_packet packets[$];
  lgm_tb_packet clean[$];
  lgm_tb_beat waiting;
  lgm_tb_beat held;
  lgm_tb_beat seen[$];
  lgm_tb_beat old[$];
  int old_tags[$];
  int first = llr_log.beats.size();
  longint unsigned reset_start;
  longint unsigned first_after;
  longint unsigned enabled = 0;
  logic [31:0] chest_before = 0;
  logic [31:0] data_before = 0;
  logic [31:0] value;
  bit llr_presented;
  int count;

  if (!hard) begin
    read_counter(RegCntChestDropped, chest_before);
    read_counter(RegCntDataDropped, data_before);
  end

  // Open packet 0 on the held stream without TLAST, and send nothing of packets 1 to 3 on it
  for (int i = 0; i < 6; i++) begin
    lgm_tb_packet packet = new((tag + i) % NumTags, VerdictTones);
    packet.chain_mask = all_chains();
    packet.build(rng);
    packets.push_back(packet);
    if (i < 4) old_tags.push_back(packet.tag);
  end
  tag += 6;
  if (estimate) begin
    repeat (3) void'(packets[0].chest.pop_back());
    packets[0].chest[$].last = 1'b0;
    for (int i = 1; i < 4; i++) packets[i].chest.delete();
  end else begin
    repeat (3) void'(packets[0].data.pop_back());
    packets[0].data[$].last = 1'b0;
    for (int i = 1; i < 4; i++) packets[i].data.delete();
  end

  // Hold the LLR sink, so that the four packets stay in flight, and present packet 4's first beat
  // once its descriptor waits
  llr_sink.ready_prob = 0;
  source.limit = source.started.size() + 5;
  foreach (packets[i]) send_packet(packets[i]);
  wait_fifth(what, waiting);
  if (waiting == null) begin
    source.limit = -1;
    llr_sink.ready_prob = 100;
    return;
  end
  if (int'(waiting.data[126:123]) != packets[4].tag)
    fail($sformatf("%s: descriptor of tag %0d waits, expected tag %0d", what, waiting.data[126:123],
                   packets[4].tag));
  held = estimate ? packets[4].chest[0] : packets[4].data[0];
  source.limit = -1;
  for (count = 0; count < HoldWaitLimit && !(held.presented != 0 && source.vif.tvalid); count++) after_edge();
  if (held.presented == 0) begin
    fail($sformatf("%s: packet 4's first beat was never presented", what));
    llr_sink.ready_prob = 100;
    return;
  end

  // Reset with the beat held, the descriptor waiting and the other stream still sending
  // Look at the ports in the cycle before rst_ni falls, because it clears the outputs at once
  reset_start = held.presented + longint'(offset);
  fork
    begin
      wait_until_ended(reset_start - (hard ? 2 : 1));
      #1;
      llr_presented = llr_if.tvalid;
      note($sformatf("%s: at the reset %s, %s, %s, LLR TVALID %0b", what, port_beat(desc_src), port_beat(chest_src),
                     port_beat(data_src), llr_if.tvalid));
    end
  join_none
  if (hard) reset_running(reset_start, first_after);
  else begin
    soft_cycles.delete();
    write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, reset_start - 1);
    first_after = reset_start + longint'(SoftResetCycles);
  end
  fork
    begin
      wait_until_ended(first_after - 1);
      #1;
      note($sformatf("%s: in the first cycle after %s, %s, %s", what, port_beat(desc_src), port_beat(chest_src),
                     port_beat(data_src)));
      if (!(source.vif.tvalid && source.vif.tuser[source.tag_lsb+:4] == 4'(packets[4].tag)))
        fail($sformatf("%s: the held beat is not presented in the first cycle after the reset", what));
    end
  join_none

  // Read in the first cycle after, then let the sink and the block go on
  read_first_in(hard ? RegId : RegStatus, first_after + 1, value);
  if (hard && value != IdValue) fail($sformatf("%s: ID read 0x%08h in the first cycle after the reset", what, value));
  if (!hard) check_soft_window(reset_start, first_after - 1, what);
  if (held.stamp != 0 && held.stamp < first_after)
    fail($sformatf("%s: the held beat was taken in cycle %0d, before the reset ended in cycle %0d", what, held.stamp,
                   first_after));
  llr_sink.ready_prob = 100;
  if (hard) begin
    wait_cycles(20);
    if (held.stamp != 0 || waiting.stamp != 0)
      fail($sformatf("%s: with CTRL.ENABLE clear, the descriptor of tag %0d was taken %0b and its held beat %0b",
                     what, packets[4].tag, waiting.stamp != 0, held.stamp != 0));
    apb.write_ok(reg_ru_entry(0, 0), ru_tables[0][0]);
    apb.write_ok(RegDataTimeout, 32'h0);
    apb.write_ok(RegCtrl, CtrlEnable);
    enabled = apb.last_done;
  end

  // Wait for packets 4 and 5
  for (int i = 4; i < 6; i++) wait_beats_from(llr_log, first, packets[i].tag, packets[i].data.size(), what);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(200);
  if (waiting.stamp == 0 || held.stamp == 0) begin
    fail($sformatf("%s: descriptor of tag %0d taken %0b, its held beat taken %0b", what, packets[4].tag,
                   waiting.stamp != 0, held.stamp != 0));
    return;
  end
  note($sformatf("%s: descriptor of tag %0d taken %0d cycles after the reset ended, its held beat %0d cycles after it",
                 what, packets[4].tag, waiting.stamp - first_after, held.stamp - waiting.stamp));
  if (hard && waiting.stamp <= enabled)
    fail($sformatf("%s: descriptor taken in cycle %0d, not after the ENABLE write in cycle %0d", what, waiting.stamp,
                   enabled));
  if (!hard && waiting.stamp > first_after + 1)
    fail($sformatf("%s: waiting descriptor taken %0d cycles after the soft reset ended", what,
                   waiting.stamp - first_after));
  if (held.stamp < waiting.stamp + 4)
    fail($sformatf("%s: held beat taken in cycle %0d, before cycle H + 4 of its descriptor (H %0d)", what,
                   held.stamp, waiting.stamp));

  // Expect packets 4 and 5 clean, and nothing of the packets lost in the reset but the soft-reset closing
  for (int i = first; i < llr_log.beats.size(); i++)
    if (int'(llr_tag(llr_log.beats[i].user)) inside {packets[4].tag, packets[5].tag}) seen.push_back(llr_log.beats[i]);
    else if (llr_log.beats[i].stamp >= reset_start) old.push_back(llr_log.beats[i]);
  clean.push_back(packets[4]);
  clean.push_back(packets[5]);
  check_clean(seen, clean, what);
  if (hard && old.size() > 0)
    fail($sformatf("%s: %s left after rst_ni", what, tone_name(old[0].user)));
  if (!hard) begin
    int expected = !llr_presented ? 0 : old.size() > 0 && old[0].last ? 1 : 2;
    bit closing_ok = old.size() < 2 || (old[$].last && llr_reason(old[$].user) == ReasonFlush
                                        && old[$].data[LlrDataW-1:0] == 0);
    if (old.size() != expected || !closing_ok)
      fail($sformatf("%s: %0d beats of the lost packets after the soft reset, expected %0d with the closing beat last",
                     what, old.size(), expected));
  end

  // Expect every beat of the lost packets presented after the reset dropped and counted
  count = taken_since(chest_src, old_tags, first_after);
  apb.read_check(RegCntChestDropped, chest_before + 32'(count), '1, {what, ": CNT_CHEST_DROPPED"});
  note($sformatf("%s: %0d estimate and %0d data beats of the lost packets dropped after the reset", what, count,
                 taken_since(data_src, old_tags, first_after)));
  apb.read_check(RegCntDataDropped, data_before + 32'(taken_since(data_src, old_tags, first_after)), '1,
                 {what, ": CNT_DATA_DROPPED"});
endtask

// Both resets while a beat is held for its waiting descriptor, on either input stream
task automatic test_reset_held();
  lgm_tb_rng rng = new(seed, "reset_held");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  int hard_offsets[$] = '{1, 3, 16, 200};
  int soft_offsets[$] = '{4, 16, 200};
  ru_mirror_t entries;
  int tag = 0;

  // Enable the block with one RU of 8 tones and the data timeout off
  apb.write_ok(RegCtrl, CtrlEnable);
  foreach (entries[ru]) entries[ru] = '0;
  entries[0] = ru_entry(0, VerdictTones, streams, 2);
  program_ru_table(0, entries);
  apb.write_ok(RegDataTimeout, 32'h0);
  set_backpressure(0, 100);
  soft_watch();
  fork
    llr_log.run();
  join_none

  for (int estimate = 1; estimate >= 0; estimate--) begin
    foreach (soft_offsets[i]) held_trial(rng, llr_log, 0, estimate, soft_offsets[i], tag);
    foreach (hard_offsets[i]) held_trial(rng, llr_log, 1, estimate, hard_offsets[i], tag);
  end
endtask
