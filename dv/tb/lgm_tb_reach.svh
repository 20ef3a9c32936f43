// Directed tests of intake, timeout, reuse and reset edge cases

bit output_watch = 0;
bit cut_soft_reset = 0;
bit cut_flush_busy = 0;
bit cut_psel = 0;
bit cut_penable = 0;

// Queue the estimates and data of a packet whose descriptor is driven directly
task automatic send_rest(lgm_tb_packet packet);
  chest_src.push_all(packet.chest);
  data_src.push_all(packet.data);
endtask

// Name a cycle relative to a write
function automatic string from_write(longint signed offset);
  if (offset < 0) return $sformatf("W - %0d", -offset);
  return $sformatf("W + %0d", offset);
endfunction

// Count the accepted beats of one tag on a source
function automatic int taken_of(lgm_tb_source source, int tag);
  int count = 0;
  foreach (source.accepted[i]) if (int'(source.accepted[i].user[source.tag_lsb+:4]) == tag) count++;
  return count;
endfunction

function automatic bit desc_taken(int tag);
  foreach (desc_src.accepted[i]) if (int'(desc_src.accepted[i].data[126:123]) == tag) return 1;
  return 0;
endfunction

// Check the clean packets among the beats from one index on, and no beat of any other tag
function automatic void check_fresh(lgm_tb_beat log[$], int first, lgm_tb_packet packets[$],
                                    string what);
  lgm_tb_beat tail[$];
  for (int i = first; i < log.size(); i++) begin
    bit known = 0;
    foreach (packets[p]) if (int'(llr_tag(log[i].user)) == packets[p].tag) known = 1;
    if (!known)
      fail($sformatf("%s: beat %s of no packet sent since", what, tone_name(log[i].user)));
    tail.push_back(log[i]);
  end
  check_clean(tail, packets, what);
endfunction

// Wait until no bank is WRITING
task automatic wait_banks_settled(string what);
  logic [31:0] status;
  bit error;
  int count = 0;
  do begin
    wait_cycles(20);
    apb.read(RegStatus, status, error);
    count++;
  end while (count < 200 && (status[9:8] == BankWriting || status[11:10] == BankWriting));
  if (count >= 200) fail($sformatf("%s: a bank still WRITING after 4,000 cycles", what));
endtask

// Wait until a tag has left a beat with TLAST, or give up after a number of cycles
task automatic wait_tag_last(lgm_tb_collector log, int tag, int limit, output lgm_tb_beat closing);
  closing = null;
  for (int count = 0; count < limit && closing == null; count++) begin
    @(posedge clk);
    foreach (log.beats[i])
      if (log.beats[i].last && int'(llr_tag(log.beats[i].user)) == tag) closing = log.beats[i];
  end
endtask

// Clear CTRL.ENABLE with estimates, data and LLRs of accepted packets in progress
task automatic test_enable_in_flight();
  lgm_tb_rng rng = new(seed, "enable_in_flight");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_packet streaming;
  lgm_tb_packet estimating;
  lgm_tb_packet waiting;
  lgm_tb_packet late;
  lgm_tb_packet packets[$];
  lgm_tb_beat found[$];
  int data_sent;
  int estimates_sent;
  int data_taken;
  int estimates_taken;
  int llr_out;
  longint unsigned disabled;
  longint unsigned enabled;
  logic [31:0] packets_before;
  logic [31:0] chest_before;
  logic [31:0] data_before;
  logic [31:0] value;
  bit error;
  int tag = 5;

  setup_block();
  set_backpressure(0, 30);
  fork
    llr_log.run();
  join_none
  apb.write_ok(RegFlags, 32'hffff_ffff);
  read_counter(RegCntPackets, packets_before);
  read_counter(RegCntChestDropped, chest_before);
  read_counter(RegCntDataDropped, data_before);

  // Open one packet in its data, one in its estimates and one with only its descriptor
  streaming = short_packet(rng, 1, table_cover(2), 2);
  estimating = short_packet(rng, 2, table_cover(0), 0);
  waiting = short_packet(rng, 3, table_cover(1), 1);
  late = short_packet(rng, 4, table_cover(0), 0);
  streaming.symbols = 4;
  streaming.build(rng);
  data_sent = streaming.data.size() / 2;
  estimates_sent = estimating.chest.size() / 2;
  desc_src.push(streaming.desc_beat());
  desc_src.push(estimating.desc_beat());
  desc_src.push(waiting.desc_beat());
  chest_src.push_all(streaming.chest);
  for (int i = 0; i < estimates_sent; i++) chest_src.push(estimating.chest[i]);
  for (int i = 0; i < data_sent; i++) data_src.push(streaming.data[i]);
  for (int count = 0; count < 20000 && !sources_idle(); count++) @(posedge clk);
  if (!sources_idle()) fail("enable: the first beats were not all taken within 20,000 cycles");
  for (int count = 0; count < 20000 && tag_beats(llr_log.beats, streaming.tag, found) < 8; count++)
    @(posedge clk);
  hold_llr_sink();

  // Show the packets in flight, then clear ENABLE
  data_taken = taken_of(data_src, streaming.tag);
  estimates_taken = taken_of(chest_src, estimating.tag);
  llr_out = tag_beats(llr_log.beats, streaming.tag, found);
  note($sformatf(
       "enable: clearing with tag 1 at %0d of %0d data beats and %0d LLR beats out, tag 2 at %0d of %0d estimates, tag 3 accepted %0b, an LLR beat held %0b",
       data_taken, streaming.data.size(), llr_out, estimates_taken, estimating.chest.size(),
       desc_taken(waiting.tag), llr_if.tvalid && !llr_if.tready));
  if (data_taken == 0 || data_taken >= streaming.data.size() || llr_out == 0 || llr_out >= data_taken)
    fail("enable: tag 1 not in the middle of its data and LLRs when ENABLE clears");
  if (estimates_taken == 0 || estimates_taken >= estimating.chest.size())
    fail("enable: tag 2 not in the middle of its estimates when ENABLE clears");
  if (!desc_taken(waiting.tag)) fail("enable: tag 3 not accepted when ENABLE clears");
  if (!(llr_if.tvalid && !llr_if.tready)) fail("enable: no LLR beat waits when ENABLE clears");
  apb.write_ok(RegCtrl, 32'h0);
  disabled = apb.last_done;
  note($sformatf("enable: CTRL.ENABLE cleared in cycle %0d", disabled));

  // Present a descriptor from the first cycle with ENABLE clear, then finish the open packets
  drive_async(desc_if, late.desc_beat(), disabled + 1);
  for (int i = data_sent; i < streaming.data.size(); i++) data_src.push(streaming.data[i]);
  for (int i = estimates_sent; i < estimating.chest.size(); i++) chest_src.push(estimating.chest[i]);
  data_src.push_all(estimating.data);
  chest_src.push_all(waiting.chest);
  data_src.push_all(waiting.data);
  chest_src.push_all(late.chest);
  data_src.push_all(late.data);
  llr_sink.ready_prob = 70;
  wait_tag_beats(llr_log, streaming.tag, streaming.data.size());
  wait_tag_beats(llr_log, estimating.tag, estimating.data.size());
  wait_tag_beats(llr_log, waiting.tag, waiting.data.size());
  wait_cycles(300);

  // Expect the new descriptor and its beats held, and nothing dropped
  if (async_taken != 0)
    fail($sformatf("enable: descriptor presented from cycle %0d taken in cycle %0d with ENABLE clear",
                   disabled + 1, async_taken));
  if (!(chest_if.tvalid && !chest_if.tready && int'(chest_if.tuser[15:12]) == late.tag))
    fail("enable: the first estimate beat of the held descriptor is not waiting");
  if (!(data_if.tvalid && !data_if.tready && int'(data_if.tuser[27:24]) == late.tag))
    fail("enable: the first data beat of the held descriptor is not waiting");
  apb.read_check(RegCtrl, 32'h0, '1, "CTRL with ENABLE clear");
  apb.read_check(RegStatus, StatusIdle, StatusIdle, "STATUS.IDLE after the open packets drained");
  apb.read_check(RegCntPackets, packets_before + 3, '1, "CNT_PACKETS with ENABLE clear");
  apb.read_check(RegCntChestDropped, chest_before, '1, "CNT_CHEST_DROPPED with ENABLE clear");
  apb.read_check(RegCntDataDropped, data_before, '1, "CNT_DATA_DROPPED with ENABLE clear");

  // Set ENABLE and let the held packet through
  apb.write_ok(RegCtrl, CtrlEnable);
  enabled = apb.last_done;
  wait_async("descriptor held while ENABLE was clear");
  note($sformatf("enable: held descriptor taken %0d cycles after the ENABLE write", async_taken - enabled));
  if (async_taken != enabled + 1)
    fail($sformatf("enable: descriptor taken in cycle %0d, ENABLE set by the write in cycle %0d",
                   async_taken, enabled));
  wait_tag_beats(llr_log, late.tag, late.data.size());
  wait_cycles(300);
  packets.push_back(streaming);
  packets.push_back(estimating);
  packets.push_back(waiting);
  packets.push_back(late);
  check_clean(llr_log.beats, packets, "ENABLE cleared with packets in flight");
  apb.read_check(RegCntPackets, packets_before + 4, '1, "CNT_PACKETS after ENABLE was set");
  apb.read_check(RegCntChestDropped, chest_before, '1, "CNT_CHEST_DROPPED after ENABLE was set");
  apb.read_check(RegCntDataDropped, data_before, '1, "CNT_DATA_DROPPED after ENABLE was set");
  apb.read_check(RegFlags, 32'h0, 32'h0000_011f, "FLAGS after ENABLE was cleared and set");

  // Sweep a descriptor around the write that clears ENABLE
  note("enable: descriptor presented around the write that clears ENABLE");
  set_backpressure(0, 100);
  for (int offset = -1; offset <= 2; offset++) begin
    lgm_tb_packet packet = short_packet(rng, tag, table_cover(0), 0);
    longint unsigned written = cycle + 10;
    longint unsigned taken_disabled;
    int first = llr_log.beats.size();
    packets.delete();
    packets.push_back(packet);
    drive_async(desc_if, packet.desc_beat(), written + longint'(offset));
    write_done_in(RegCtrl, 32'h0, written);
    wait_cycles(40);
    taken_disabled = async_taken;
    apb.write_ok(RegCtrl, CtrlEnable);
    enabled = apb.last_done;
    wait_async("descriptor around the ENABLE write");
    if (taken_disabled != 0)
      note($sformatf("enable: descriptor presented in %s taken in %s, ENABLE cleared by the write in W",
                     from_write(offset), from_write(longint'(async_taken) - longint'(written))));
    else
      note($sformatf("enable: descriptor presented in %s held until %0d cycles after ENABLE was set",
                     from_write(offset), async_taken - enabled));
    if (offset >= 1 && taken_disabled != 0)
      fail($sformatf("enable: descriptor presented in %s taken in %s with ENABLE clear",
                     from_write(offset), from_write(longint'(taken_disabled) - longint'(written))));
    if (taken_disabled == 0 && async_taken != enabled + 1)
      fail("enable: held descriptor not taken in the cycle after the ENABLE write");
    send_rest(packet);
    wait_tag_beats(llr_log, tag, packet.data.size());
    wait_cycles(100);
    check_fresh(llr_log.beats, first, packets,
                $sformatf("descriptor presented in %s", from_write(offset)));
    tag++;
  end
endtask

// One packet cut in its data, with DATA_TIMEOUT written while its newest beat waits
task automatic timeout_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag, int accepted,
                             int written, int idle, int expected, output longint signed delay);
  lgm_tb_packet packet = new(tag, table_cover(0) + 8);
  lgm_tb_beat found[$];
  lgm_tb_beat closing;
  longint unsigned last_taken;
  longint unsigned longest_wait = 0;
  int sent = 12;
  int limit;

  if (accepted >= 0) apb.write_ok(RegDataTimeout, 32'(accepted));
  packet.symbols = 2;
  packet.chain_mask = all_chains();
  packet.build(rng);
  packet.data = packet.data[0:sent-1];

  // Send the estimates first, so that no data beat waits for the bank
  desc_src.push(packet.desc_beat());
  chest_src.push_all(packet.chest);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(400);
  data_src.push_all(packet.data);
  while (!sources_idle()) @(posedge clk);
  last_taken = data_src.last_accept;
  foreach (packet.data[i])
    if (packet.data[i].stamp - packet.data[i].presented > longest_wait)
      longest_wait = packet.data[i].stamp - packet.data[i].presented;
  if (longest_wait > 0)
    note($sformatf("timeout: a data beat of tag %0d waited %0d cycles for TREADY", tag, longest_wait));

  // Write the timeout at a given idle count while the packet is open
  if (written >= 0) begin
    write_done_in(RegDataTimeout, 32'(written), last_taken + longint'(idle));
    void'(tag_beats(llr_log.beats, tag, found));
    note($sformatf(
         "timeout: tag %0d accepted with DATA_TIMEOUT %0d, %0d written at idle count %0d, %0d of %0d data beats out, TLAST out %0b",
         tag, accepted, written, apb.last_done - last_taken, found.size(), sent,
         found.size() > 0 && found[$].last));
    if (found.size() >= sent || (found.size() > 0 && found[$].last))
      fail($sformatf("timeout: tag %0d closed before DATA_TIMEOUT was written", tag));
  end

  // Wait for the packet to close, or show that it stays open
  limit = expected > 0 ? expected + 2000 : 1500;
  wait_tag_last(llr_log, tag, limit, closing);
  void'(tag_beats(llr_log.beats, tag, found));
  if (expected == 0) begin
    delay = -1;
    if (closing != null)
      fail($sformatf("timeout: tag %0d accepted with the timeout off closed %0d cycles after its newest beat",
                     tag, closing.stamp - last_taken));
    else
      note($sformatf("timeout: tag %0d still open %0d cycles after its newest beat, %0d of %0d beats out",
                     tag, cycle - last_taken, found.size(), sent));
    return;
  end
  if (closing == null) begin
    delay = -1;
    fail($sformatf("timeout: tag %0d not closed %0d cycles after its newest beat (timeout %0d)", tag,
                   cycle - last_taken, expected));
    return;
  end
  delay = longint'(closing.stamp - last_taken);
  note($sformatf("timeout: tag %0d closed %0d cycles after its newest beat, its own timeout %0d", tag,
                 delay, expected));
  if (found.size() != sent) fail($sformatf("timeout: tag %0d left %0d of %0d beats", tag, found.size(), sent));
  if (delay != expected + TimeoutCloseCycles)
    fail($sformatf("timeout: tag %0d closed %0d cycles after its newest beat, expected its timeout of %0d plus %0d",
                   tag, delay, expected, TimeoutCloseCycles));
  if (written > expected && delay >= written)
    fail($sformatf("timeout: tag %0d closed %0d cycles after its newest beat, after the written %0d",
                   tag, delay, written));
endtask

// DATA_TIMEOUT written while a packet's newest data beat waits
task automatic test_timeout_write();
  lgm_tb_rng rng = new(seed, "timeout_write");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_packet closer;
  lgm_tb_packet packets[$];
  logic [31:0] timeouts_before;
  logic [31:0] no_last_before;
  longint signed delay;
  longint signed reference;
  int timeouts = 0;
  int first;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  read_counter(reg_malformed(MalDataTimeout), timeouts_before);
  read_counter(reg_malformed(MalDataNoLast), no_last_before);
  apb.write_ok(RegFlags, 32'hffff_ffff);

  // Measure the close without a write
  timeout_trial(rng, llr_log, 1, 300, -1, 0, 300, reference);
  timeouts++;

  // Shorten below the idle count, lengthen, and switch the timeout off
  timeout_trial(rng, llr_log, 2, 300, 120, 150, 300, delay);
  timeouts++;
  timeout_trial(rng, llr_log, 3, -1, -1, 0, 120, delay);
  timeouts++;
  timeout_trial(rng, llr_log, 4, 300, 3000, 150, 300, delay);
  timeouts++;
  timeout_trial(rng, llr_log, 5, 300, 0, 150, 300, delay);
  timeouts++;
  apb.read_check(reg_malformed(MalDataTimeout), timeouts_before + 32'(timeouts), '1,
                 "CNT_MALFORMED data timeout after the timed-out packets");
  apb.read_check(RegFlags, 32'(1) << FlagDataFraming, 32'(1) << FlagDataFraming,
                 "FLAGS.DATA_FRAMING after the timed-out packets");

  // Switch the timeout on while a packet accepted with it off waits
  apb.write_ok(RegFlags, 32'hffff_ffff);
  timeout_trial(rng, llr_log, 6, 0, 100, 150, 0, delay);

  // Close that packet with the next tag, which times out with the written value
  first = llr_log.beats.size();
  timeout_trial(rng, llr_log, 7, -1, -1, 0, 100, delay);
  timeouts++;
  if (delay >= 0 && delay >= reference)
    fail($sformatf("timeout: tag 7 accepted with DATA_TIMEOUT 100 closed %0d cycles after its newest beat, no sooner than with 300",
                   delay));
  apb.read_check(reg_malformed(MalDataTimeout), timeouts_before + 32'(timeouts), '1,
                 "CNT_MALFORMED data timeout after the packet accepted with the timeout off");
  apb.read_check(reg_malformed(MalDataNoLast), no_last_before + 1, '1,
                 "CNT_MALFORMED data TLAST missing for the packet accepted with the timeout off");

  // Send a clean packet with the reset value
  apb.write_ok(RegDataTimeout, 32'h0000_2000);
  closer = short_packet(rng, 8, table_cover(1), 1);
  closer.symbols = 2;
  closer.build(rng);
  packets.push_back(closer);
  first = llr_log.beats.size();
  send_packet(closer);
  wait_tag_beats(llr_log, closer.tag, closer.data.size());
  wait_cycles(200);
  check_fresh(llr_log.beats, first, packets, "clean packet after the timeout writes");
endtask

// Count the beats of one tag in a log from an index on
function automatic int beats_since(lgm_tb_beat log[$], int first, int tag);
  int count = 0;
  for (int i = first; i < log.size(); i++) if (int'(llr_tag(log[i].user)) == tag) count++;
  return count;
endfunction

// Give a packet the estimates of another, with its own masked chains at zero
function automatic void same_channel(lgm_tb_packet from, lgm_tb_packet to);
  foreach (to.chest[i]) begin
    to.chest[i].data = from.chest[i].data;
    for (int word = 0; word < MaxChains * MaxStreams; word++)
      if (!to.chain_mask[word/MaxStreams]) to.chest[i].data[32*word+:32] = '0;
  end
endfunction

// One packet of the fallback sequence, reused or computed as CNT_ILL_COND shows
task automatic fallback_step(lgm_tb_rng rng, lgm_tb_collector llr_log, lgm_tb_packet base,
                             ref int tag, input int policy, int nw_code, int chain_mask, int tones,
                             int ru_table, int ru_tones, int expected, bit mismatch, string what,
                             ref int fallbacks);
  lgm_tb_packet packet = new(tag % NumTags, tones);
  lgm_tb_packet packets[$];
  logic [31:0] before_count;
  logic [31:0] after;
  int first = llr_log.beats.size();
  string outcome;

  packet.policy = policy;
  packet.nw_code = nw_code;
  packet.chain_mask = chain_mask;
  packet.ru_sel = ru_table;
  packet.build(rng);
  same_channel(base, packet);
  read_counter(RegCntIllCond, before_count);
  send_packet(packet);
  for (int count = 0; count < 400 && beats_since(llr_log.beats, first, packet.tag) < packet.data.size(); count++)
    wait_cycles(50);
  wait_banks_settled(what);
  read_counter(RegCntIllCond, after);
  outcome = after - before_count == 32'(ru_tones) ? "computed" : after == before_count ? "reused" : "unclear";
  note($sformatf("fallback: tag %0d policy %0d Nw code %0d mask 0x%02h, %0d tones, table %0d (%s): CNT_ILL_COND +%0d, %s",
                 packet.tag, policy, nw_code, chain_mask, tones, ru_table, what, after - before_count,
                 outcome));
  if (outcome == "unclear")
    fail($sformatf("fallback: CNT_ILL_COND rose by %0d for a packet of %0d RU tones", after - before_count,
                   ru_tones));
  else if (expected >= 0 && (outcome == "computed") != (expected == 1))
    fail($sformatf("fallback: tag %0d (%s) %s, expected %s", packet.tag, what, outcome,
                   expected == 1 ? "computed" : "reused"));
  if (mismatch && outcome == "computed") fallbacks++;
  tag++;
  packets.push_back(packet);
  check_fresh(llr_log.beats, first, packets, what);
endtask

// Reuse packets that fall back to compute-now on a mismatch with their window
task automatic test_reuse_fallback();
  lgm_tb_rng rng = new(seed, "reuse_fallback");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int streams = NUM_STREAMS < NUM_CHAINS - 1 ? NUM_STREAMS : NUM_CHAINS - 1;
  int all = all_chains();
  int fewer = all >> 1;
  int changed = NUM_CHAINS < MaxChains ? all | (1 << NUM_CHAINS) : all & ~2;
  int tones = 8;
  int ru_tones = 6;
  int fallbacks = 0;
  ru_mirror_t entries;
  lgm_tb_packet base;
  logic [31:0] trips_before;
  logic [31:0] value;
  bit error;
  int tag = 1;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  if (streams < 1) streams = 1;
  foreach (entries[ru]) entries[ru] = '0;
  entries[0] = ru_entry(0, ru_tones, streams, 4);
  program_ru_table(0, entries);
  program_ru_table(1, entries);
  apb.write_ok(RegPivotLimit, 32'h0);
  apb.write_ok(RegFlags, 32'hffff_ffff);
  read_counter(RegCntTrips, trips_before);
  base = short_packet(rng, 0, tones, 0);

  // Chain mask: a short-delay window, then a packet with one chain fewer
  note("fallback: chain mask");
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 1, 0,
                "window opens", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0,
                "window packet 1", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, fewer, tones, 0, ru_tones, 1, 1,
                "chain mask mismatch", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 1, 1,
                "old window ended", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0,
                "new window packet 1", fallbacks);

  // Nw: a packet of Nw 4 in the window of Nw 16, which then opens its own window
  note("fallback: Nw");
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones, 0, ru_tones, 1, 1,
                "Nw mismatch", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "window of the fallback", fallbacks);

  // Policy: long delay in a short-delay window, then short delay as long-delay packet 2
  note("fallback: policy");
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 1, 1,
                "policy 2 in a policy 1 window", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "long-delay packet 1", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones, 0, ru_tones, 1, 1,
                "policy 1 in a policy 2 window", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "window of the fallback", fallbacks);

  // Tone count and RU table select
  note("fallback: tone count and table select");
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones - 1, 0, ru_tones, 1, 1,
                "tone count mismatch", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones - 1, 1, ru_tones, 1, 1,
                "table select mismatch", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones - 1, 1, ru_tones, 0, 0,
                "window of the fallback", fallbacks);

  // Recompute packet inside a short-delay window, which ends the window
  note("fallback: recompute packet inside a window");
  fallback_step(rng, llr_log, base, tag, PolicyRecompute, 1, all, tones - 1, 1, ru_tones, 1, 0,
                "recompute in a window", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 1, all, tones - 1, 1, ru_tones, 1, 1,
                "window packet after a recompute packet", fallbacks);

  // Chain mask change in place of the long-delay store, only outside the build where it has such chains
  note($sformatf("fallback: chain mask 0x%02h in a long-delay window of mask 0x%02h", changed, all));
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 1, 0,
                "long-delay window opens", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "long-delay packet 1", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, changed, tones, 0, ru_tones, 1, 1,
                "chain mask change at long-delay packet 2", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 1, 1,
                "old mask after the change", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "window of the fallback", fallbacks);

  // Recompute packet inside a long-delay window, which ends the window
  note("fallback: recompute packet inside a long-delay window");
  fallback_step(rng, llr_log, base, tag, PolicyRecompute, 1, all, tones, 0, ru_tones, 1, 0,
                "recompute in a long-delay window", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 1, 1,
                "long-delay packet after a recompute packet", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "window of the fallback", fallbacks);

  // Expect no trip anywhere
  note($sformatf("fallback: %0d fallbacks to compute-now seen", fallbacks));
  if (fallbacks != 11) fail($sformatf("fallback: %0d fallbacks seen, expected 11", fallbacks));
  apb.read_check(RegCntTrips, trips_before, '1, "CNT_TRIPS after the fallbacks");
  apb.read_check(RegFlags, 32'h0, 32'(1) << FlagTrip, "FLAGS.TRIP after the fallbacks");
  foreach (llr_log.beats[i])
    if (llr_reason(llr_log.beats[i].user) == ReasonChanChanged) begin
      fail($sformatf("fallback: %s erased for a channel change", tone_name(llr_log.beats[i].user)));
      break;
    end
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
endtask

// Fail on any APB response at an edge that ends a cycle in reset
task automatic watch_apb_in_reset(string what);
  fork
    begin
      int edges = 0;
      forever begin
        @(posedge clk);
        if (dut.rst_n) break;
        edges++;
        if (apb_if.pready !== 1'b0 || apb_if.pslverr !== 1'b0 || apb_if.prdata !== 32'h0)
          fail($sformatf("%s: PREADY %b PSLVERR %b PRDATA 0x%08h in reset cycle %0d", what,
                         apb_if.pready, apb_if.pslverr, apb_if.prdata, cycle));
      end
      note($sformatf("%s: PREADY low in all %0d reset cycles", what, edges));
    end
  join_none
endtask

// Assert rst_ni in the middle of a cycle, release it inside a later one and return the first cycle out.
// An APB access under way is dropped after the first edge in reset, or held through it with hold_apb.
task automatic reset_in(longint unsigned fall, string what, output longint unsigned first_out,
                        input bit hold_apb = 0);
  wait_until_ended(fall - 1);
  #(HalfPeriodPs);
  note($sformatf("%s: rst_ni falls inside cycle %0d (soft reset %0b, flush busy %0b, PSEL %0b PENABLE %0b PREADY %0b)",
                 what, cycle, dut.csr_all_soft_reset, dut.seq_csr_status.flush_busy, apb_if.psel,
                 apb_if.penable, apb_if.pready));
  cut_soft_reset = dut.csr_all_soft_reset;
  cut_flush_busy = dut.seq_csr_status.flush_busy;
  cut_psel = apb_if.psel;
  cut_penable = apb_if.penable;
  rst_ni = 1'b0;
  watch_apb_in_reset(what);
  @(posedge clk);
  if (hold_apb) begin
    apb_if.penable <= apb_if.psel;
  end else begin
    apb_if.psel <= 1'b0;
    apb_if.penable <= 1'b0;
  end
  if (dut.rst_n) fail($sformatf("%s: block reset not asserted in the cycle rst_ni fell", what));
  repeat (6) begin
    check_inputs_blocked({what, ": rst_ni low"});
    if (llr_if.tvalid || sinr_if.tvalid) fail({what, ": rst_ni low, output TVALID high"});
    @(posedge clk);
  end
  #(HalfPeriodPs);
  rst_ni = 1'b1;
  first_out = cycle + 2;
  wait_until_ended(first_out - 1);
  check_inputs_blocked({what, ": last cycle of reset"});
  if (llr_if.tvalid || sinr_if.tvalid) fail({what, ": last cycle of reset, output TVALID high"});
  if (dut.rst_n) fail({what, ": block out of reset before the second rising edge"});
  fork
    begin
      @(posedge clk);
      if (!dut.rst_n) fail({what, ": block still in reset after the second rising edge"});
    end
  join_none
endtask

// Fail on any output beat until the watch is stopped
task automatic watch_outputs(string what);
  output_watch = 1;
  fork
    while (output_watch) begin
      @(posedge clk);
      if (output_watch && (llr_if.tvalid || sinr_if.tvalid)) begin
        fail($sformatf("%s: output TVALID high after rst_ni with no packet sent", what));
        output_watch = 0;
      end
    end
  join_none
endtask

// Read every register against its reset value
task automatic check_reset_values(string what);
  apb.read_check(RegCtrl, 32'h0, '1, {what, ": CTRL"});
  apb.read_check(RegStatus, StatusIdle, '1, {what, ": STATUS"});
  apb.read_check(RegFlags, 32'h0, '1, {what, ": FLAGS"});
  for (int index = 0; index < NumRwRegs; index++) begin
    reg_info_t info = rw_reg(index);
    apb.read_check(info.addr, info.reset, '1, {what, ": ", info.name});
  end
  for (int entry = 0; entry < NumRuTables * MaxRus; entry++)
    apb.read_check(RegRuBase + 12'(4 * entry), 32'h0, '1, {what, ": RU entry"});
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4)
    apb.read_check(addr, 32'h0, '1, {what, ": counter"});
endtask

// After a cut: reset values, quiet outputs, then one clean packet
task automatic after_cut(lgm_tb_rng rng, lgm_tb_collector llr_log, ru_mirror_t saved[NumRuTables],
                         longint unsigned first_out, int tag, string what);
  lgm_tb_packet packets[$];
  int first = llr_log.beats.size();
  logic [31:0] value;
  watch_outputs(what);
  read_first_in(RegCtrl, first_out + 1, value);
  if (value != 32'h0)
    fail($sformatf("%s: CTRL read 0x%08h from the first cycle after rst_ni", what, value));
  check_reset_values(what);
  wait_cycles(300);
  apb.read_check(RegFlags, 32'h0, '1, {what, ": FLAGS 300 cycles later"});
  apb.read_check(RegStatus, StatusIdle, '1, {what, ": STATUS 300 cycles later"});
  output_watch = 0;
  for (int ru_table = 0; ru_table < NumRuTables; ru_table++) program_ru_table(ru_table, saved[ru_table]);
  apb.write_ok(RegCtrl, CtrlEnable);
  packets.push_back(random_packet(rng, tag, MAX_TONES < 120 ? MAX_TONES : 120, 2));
  packets[0].policy = PolicyRecompute;
  set_backpressure(10, 70);
  send_packet(packets[0]);
  wait_tag_beats(llr_log, tag, packets[0].data.size());
  wait_cycles(200);
  check_fresh(llr_log.beats, first, packets, {what, ": packet after rst_ni"});
endtask

// Present one APB access up to its setup or first access cycle and return the cycle to cut it in
task automatic apb_present(bit write, logic [11:0] addr, logic [31:0] value, bit access,
                           output longint unsigned fall);
  longint unsigned setup = cycle + 4;
  wait_until_ended(setup - 1);
  apb_if.psel <= 1'b1;
  apb_if.penable <= 1'b0;
  apb_if.pwrite <= write;
  apb_if.paddr <= addr;
  apb_if.pwdata <= write ? value : 32'h0;
  apb_if.pstrb <= write ? 4'hf : 4'h0;
  if (access) begin
    @(posedge clk);
    apb_if.penable <= 1'b1;
  end
  fall = setup + longint'(access);
endtask

function automatic string cut_name(bit write, logic [11:0] addr, bit access);
  string phase = "setup";
  string kind = "read";
  if (access) phase = "access";
  if (write) kind = "write";
  return $sformatf("rst_ni in the %s phase of a %s of 0x%03h", phase, kind, addr);
endfunction

// Run one APB access up to its setup or first access cycle, assert rst_ni inside it and drop it
task automatic apb_cut(bit write, logic [11:0] addr, logic [31:0] value, bit access,
                       output longint unsigned first_out);
  string what = cut_name(write, addr, access);
  longint unsigned fall;
  apb_present(write, addr, value, access, fall);
  reset_in(fall, what, first_out);
  if (!cut_psel || cut_penable != access)
    fail($sformatf("%s: PSEL %0b PENABLE %0b when rst_ni fell", what, cut_psel, cut_penable));
endtask

// Hold one APB access through rst_ni and check that it completes as if it began in the first cycle out
task automatic apb_held_cut(bit write, logic [11:0] addr, logic [31:0] value, bit access,
                            logic [31:0] expected, bit expect_error);
  string what = {cut_name(write, addr, access), ", held"};
  longint unsigned fall;
  longint unsigned first_out;
  longint unsigned planned;
  apb_present(write, addr, value, access, fall);
  reset_in(fall, what, first_out, 1);
  planned = first_out + longint'(!write);

  // Wait for PREADY from the first cycle out of reset
  wait_until_ended(first_out - 1);
  do begin
    @(posedge clk);
  end while (!apb_if.pready && cycle < planned + 4);
  note($sformatf("%s: completes in cycle %0d, first cycle out %0d, PSLVERR %0b PRDATA 0x%08h", what,
                 cycle, first_out, apb_if.pslverr, apb_if.prdata));
  if (!apb_if.pready) fail($sformatf("%s: no PREADY by cycle %0d", what, cycle));
  else if (cycle != planned)
    fail($sformatf("%s: completed in cycle %0d, expected %0d", what, cycle, planned));
  if (apb_if.pslverr !== expect_error)
    fail($sformatf("%s: PSLVERR %b, expected %0b", what, apb_if.pslverr, expect_error));
  if (!write && apb_if.prdata !== expected)
    fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, apb_if.prdata, expected));
  apb_if.psel <= 1'b0;
  apb_if.penable <= 1'b0;
  @(posedge clk);
endtask

// rst_ni during a soft reset, during a flush and inside APB accesses
task automatic test_reset_cuts();
  lgm_tb_rng rng = new(seed, "reset_cuts");
  lgm_tb_collector llr_log = new(llr_sink.received);
  ru_mirror_t saved[NumRuTables];
  longint unsigned written;
  longint unsigned first_out;
  logic [31:0] value;
  bit error;

  setup_block();
  saved = ru_tables;
  set_backpressure(10, 70);
  fork
    llr_log.run();
  join_none

  // Soft reset with an LLR packet open and its beat held
  note("rst_ni during a soft reset");
  open_traffic(rng, llr_log, 0, 4);
  quiet_sources();
  hold_llr_sink();
  for (int count = 0; count < 20 && llr_if.tlast; count++) begin
    llr_sink.ready_prob = 100;
    @(posedge clk);
    hold_llr_sink();
  end
  if (llr_if.tlast) fail("soft reset cut: the held LLR beat carries TLAST, so no closing beat is owed");
  written = cycle + 4;
  write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, written);
  read_first_in(RegStatus, written + 2, value);
  note($sformatf("soft reset cut: STATUS 0x%08h in soft reset cycle 2, LLR beat %s held", value,
                 tone_name(llr_if.tuser)));
  if (!value[2]) fail("soft reset cut: STATUS.SOFT_RESET_BUSY clear in the second soft reset cycle");
  reset_in(written + 4, "rst_ni in the last soft reset cycle", first_out);
  if (!cut_soft_reset) fail("soft reset cut: soft reset not active when rst_ni fell");
  llr_sink.ready_prob = 70;
  after_cut(rng, llr_log, saved, first_out, 12, "soft reset cut");

  // Flush held open by the LLR sink
  note("rst_ni during a flush");
  open_traffic(rng, llr_log, 0, 3);
  quiet_sources();
  hold_llr_sink();
  apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  wait_cycles(100);
  apb.read(RegStatus, value, error);
  note($sformatf("flush cut: STATUS 0x%08h 100 cycles after the FLUSH write", value));
  if (!value[1]) fail("flush cut: STATUS.FLUSH_BUSY clear, so rst_ni meets no flush");
  reset_in(apb.last_done + 3, "rst_ni during a flush", first_out);
  if (!cut_flush_busy) fail("flush cut: flush not busy when rst_ni fell");
  llr_sink.ready_prob = 70;
  after_cut(rng, llr_log, saved, first_out, 13, "flush cut");

  // APB accesses cut in each phase
  note("rst_ni inside APB accesses");
  apb_cut(1, RegLlrScale, 32'h0000_0180, 0, first_out);
  after_cut(rng, llr_log, saved, first_out, 1, "write cut in its setup phase");
  apb_cut(1, RegCtrl, CtrlEnable | CtrlFlush, 1, first_out);
  after_cut(rng, llr_log, saved, first_out, 2, "write cut in its access phase");
  apb_cut(0, RegId, 32'h0, 0, first_out);
  after_cut(rng, llr_log, saved, first_out, 3, "read cut in its setup phase");
  apb_cut(0, RegStatus, 32'h0, 1, first_out);
  after_cut(rng, llr_log, saved, first_out, 4, "read cut in its access phase");

  // APB accesses held through rst_ni
  note("APB accesses held through rst_ni");
  apb.write_ok(RegLlrScale, 32'h0000_0180);
  apb_held_cut(0, RegLlrScale, 32'h0, 1, 32'h0000_0100, 0);
  apb_held_cut(1, RegLlrScale, 32'h0000_0180, 0, 32'h0, 0);
  apb.read_check(RegLlrScale, 32'h0000_0180, '1, "LLR_SCALE written across rst_ni");
  apb_held_cut(1, RegCtrl, CtrlEnable, 1, 32'h0, 0);
  apb.read_check(RegCtrl, CtrlEnable, '1, "CTRL written across rst_ni");
  apb.read_check(RegLlrScale, 32'h0000_0100, '1, "LLR_SCALE after the next rst_ni");
  apb_held_cut(0, RegId, 32'h0, 0, IdValue, 0);
  apb_held_cut(1, 12'hffc, 32'h1, 1, 32'h0, 1);
  apb_held_cut(0, 12'hffc, 32'h0, 0, 32'h0, 1);
  apb.read_check(RegCtrl, 32'h0, '1, "CTRL after the last rst_ni");
endtask

// Read a counter in a given cycle after its port event and compare it with the count before it
task automatic read_after_event(string what, logic [11:0] addr, longint unsigned event_cycle,
                                int offset, int lag, logic [31:0] old_count);
  logic [31:0] value;
  logic [31:0] expected;
  read_first_in(addr, event_cycle + longint'(offset), value);
  expected = offset >= lag ? old_count + 1 : old_count;
  note($sformatf("%s: read from E + %0d returns %0d, %0d before the event", what, offset, value,
                 old_count));
  if (value != expected)
    fail($sformatf("%s: read from E + %0d returned %0d, expected %0d", what, offset, value, expected));
endtask

// Present one beat 6 cycles ahead, read its counter in a planned cycle after the event and check
// that the beat was taken in the cycle planned for it, both given from the first presented cycle
task automatic timed_event(string what, virtual lgm_tb_axis_if vif, lgm_tb_beat beat,
                           int event_delay, int taken_delay, logic [11:0] addr, int offset,
                           int lag);
  logic [31:0] old_count;
  longint unsigned presented;
  read_counter(addr, old_count);
  presented = cycle + 6;
  drive_async(vif, beat, presented);
  read_after_event(what, addr, presented + longint'(event_delay), offset, lag, old_count);
  wait_async(what);
  if (async_taken != presented + longint'(taken_delay))
    fail($sformatf("%s: beat presented in cycle %0d taken in cycle %0d, expected %0d", what,
                   presented, async_taken, presented + longint'(taken_delay)));
endtask

// Cycles from port events to counter reads, and the cycle in which a later tag closes data
task automatic test_port_timing();
  lgm_tb_rng rng = new(seed, "port_timing");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int tones;
  int tag = 1;

  setup_block();
  tones = table_cover(0);
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none

  for (int offset = 0; offset < 2; offset++) begin
    // Time a descriptor handshake and a descriptor error
    for (int bad = 0; bad < 2; bad++) begin
      lgm_tb_packet packet = short_packet(rng, tag, tones, 0);
      string what = bad ? "descriptor error (policy 3)" : "descriptor handshake";
      if (bad) packet.policy = 3;
      packet.build(rng);
      timed_event(what, desc_if, packet.desc_beat(), 0, 0,
                  bad ? reg_malformed(MalPolicy) : RegCntPackets, (bad ? 4 : 1) + offset, bad ? 5 : 2);
      send_rest(packet);
      wait_tag_beats(llr_log, tag, packet.data.size());
      wait_cycles(100);
      tag = tag % (NumTags - 1) + 1;
    end

    // Count a descriptor whose handshake meets a soft reset, which discards it
    begin
      lgm_tb_packet packet = short_packet(rng, tag, tones, 0);
      logic [31:0] old_count;
      logic [31:0] value;
      logic [31:0] status;
      bit error;
      longint unsigned presented;
      read_counter(RegCntPackets, old_count);
      presented = cycle + 6;
      drive_async(desc_if, packet.desc_beat(), presented);
      write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, presented + longint'(offset));
      wait_async("descriptor in a soft reset write");
      if (async_taken != presented)
        fail($sformatf("descriptor presented in cycle %0d taken in cycle %0d", presented, async_taken));
      wait_cycles(20);
      apb.read(RegCntPackets, value, error);
      apb.read(RegStatus, status, error);
      note($sformatf("descriptor taken %0d cycles before a soft reset write: CNT_PACKETS %0d to %0d, STATUS 0x%08h",
                     offset, old_count, value, status));
      if (value != old_count + 1)
        fail($sformatf("descriptor taken %0d cycles before a soft reset write: CNT_PACKETS rose by %0d",
                       offset, value - old_count));
      if (!status[0] || status[6:4] != 0)
        fail($sformatf("descriptor taken %0d cycles before a soft reset write: STATUS 0x%08h, expected idle",
                       offset, status));
      tag = tag % (NumTags - 1) + 1;
    end

    // Time a dropped estimate beat and a dropped data beat
    timed_event("dropped estimate beat", chest_if, stray_beat(1, 15), 0, 0, RegCntChestDropped,
                1 + offset, 2);
    wait_cycles(20);
    timed_event("dropped data beat", data_if, stray_beat(0, 15), 0, 0, RegCntDataDropped,
                1 + offset, 2);
    wait_cycles(20);

    // Time an estimate TLAST on tone 0, taken 8 cycles after it is presented
    begin
      lgm_tb_packet packet = new(tag, tones);
      packet.ru_sel = 0;
      packet.chain_mask = all_chains();
      packet.chest_tones = 1;
      packet.build(rng);
      desc_src.push(packet.desc_beat());
      wait_cycles(40);
      timed_event("estimate TLAST early", chest_if, packet.chest[0], 8, 8,
                  reg_malformed(MalChestEarly), 1 + offset, 2);
      data_src.push_all(packet.data);
      wait_tag_beats(llr_log, tag, packet.data.size());
      wait_cycles(100);
      tag = tag % (NumTags - 1) + 1;
    end

    // Time a data TLAST on tone 0 of a symbol
    begin
      lgm_tb_packet packet = new(tag, tones);
      packet.ru_sel = 0;
      packet.chain_mask = all_chains();
      packet.data_tones = 1;
      packet.build(rng);
      desc_src.push(packet.desc_beat());
      chest_src.push_all(packet.chest);
      while (!sources_idle()) @(posedge clk);
      wait_cycles(40);
      timed_event("data TLAST early", data_if, packet.data[0], 0, 0, reg_malformed(MalDataEarly),
                  1 + offset, 2);
      wait_tag_beats(llr_log, tag, 1);
      wait_cycles(100);
      tag = tag % (NumTags - 1) + 1;
    end

    // Time a data timeout of 50 cycles, which closes the packet in cycle T + 51
    begin
      lgm_tb_packet packet = short_packet(rng, tag, tones, 0);
      lgm_tb_beat newest;
      apb.write_ok(RegDataTimeout, 32'd50);
      packet.data[packet.data.size()-1].last = 1'b0;
      newest = packet.data.pop_back();
      desc_src.push(packet.desc_beat());
      chest_src.push_all(packet.chest);
      data_src.push_all(packet.data);
      while (!sources_idle()) @(posedge clk);
      wait_cycles(20);
      timed_event("data timeout", data_if, newest, 51, 0, reg_malformed(MalDataTimeout), 1 + offset, 2);
      packet.data.push_back(newest);
      wait_tag_beats(llr_log, tag, packet.data.size());
      wait_cycles(100);
      apb.write_ok(RegDataTimeout, 32'h0000_2000);
      tag = tag % (NumTags - 1) + 1;
    end

    // Close a data packet by a later tag, with its newest beat held and with no beat at all
    for (int empty = 0; empty < 2; empty++) begin
      lgm_tb_packet first = short_packet(rng, tag, tones, 0);
      lgm_tb_packet second = short_packet(rng, tag % (NumTags - 1) + 1, tones, 0);
      lgm_tb_beat opening;
      string what = empty ? "data closed by a later tag before any beat" :
          "data closed by a later tag with a held beat";
      first.data[first.data.size()-1].last = 1'b0;
      desc_src.push(first.desc_beat());
      desc_src.push(second.desc_beat());
      chest_src.push_all(first.chest);
      chest_src.push_all(second.chest);
      if (!empty) data_src.push_all(first.data);
      while (!sources_idle()) @(posedge clk);
      wait_cycles(40);
      opening = second.data.pop_front();
      timed_event(what, data_if, opening, 0, 1, reg_malformed(MalDataNoLast), 1 + offset, 2);
      data_src.push_all(second.data);
      second.data.push_front(opening);
      wait_tag_beats(llr_log, second.tag, second.data.size());
      wait_cycles(100);
      tag = second.tag % (NumTags - 1) + 1;
    end
  end
endtask

// A table write that makes a long-delay build stale before the next window's first packet
task automatic test_stale_build();
  lgm_tb_rng rng = new(seed, "stale_build");
  lgm_tb_order_checker order = new(llr_sink.received);
  int tones = MAX_TONES < 32 ? MAX_TONES : 32;
  int tag = 1;
  logic [11:0] reg_late_builds = 12'h274;
  logic [31:0] late_before;
  logic [31:0] late_after;
  logic [31:0] status;
  bit error;
  bit building = 0;

  setup_block();
  set_backpressure(0, 100);
  fork
    order.run();
  join_none
  apb.write_ok(RegLdInterval, 32'd200);

  for (int trial = 0; trial < 2; trial++) begin
    lgm_tb_packet packets[5];
    longint unsigned sent;
    string what = trial == 0 ? "same table" : "table written during the build";

    // Draw a recompute packet that ends any window, a compute packet, the two packets of its
    // window and the next window's first packet
    foreach (packets[i]) begin
      packets[i] = new(tag, tones);
      tag = tag % (NumTags - 1) + 1;
      packets[i].ru_sel = 1;
      packets[i].policy = i == 0 ? PolicyRecompute : PolicyLongDelay;
      packets[i].nw_code = 0;
      packets[i].chain_mask = all_chains();
      packets[i].build(rng);
      if (i > 1) copy_channel(packets[1], packets[i]);
      if (i < 4)
        packets[i].expect_clean(ru_tables[1], NUM_RUS, clean_reasons(packets[i].policy), order.expected);
    end
    for (int i = 0; i < 4; i++) send_packet(packets[i]);
    while (!(sources_idle() && order.complete())) @(posedge clk);

    // Wait until window packet 2's background build runs, then rewrite an entry in place
    building = 0;
    for (int count = 0; count < 200 && !building; count++) begin
      apb.read(RegStatus, status, error);
      building = status[9:8] == BankWriting || status[11:10] == BankWriting;
    end
    if (!building) fail($sformatf("%s: no background build seen", what));
    if (trial == 1) apb.write_ok(reg_ru_entry(1, 0), ru_tables[1][0]);
    read_counter(reg_late_builds, late_before);

    // Send the next window's first packet, which waits for the build only on the same table
    packets[4].expect_clean(ru_tables[1], NUM_RUS, clean_reasons(PolicyLongDelay), order.expected);
    sent = cycle;
    send_packet(packets[4]);
    while (!(sources_idle() && order.complete())) @(posedge clk);
    read_counter(reg_late_builds, late_after);
    note($sformatf("%s: next window's first packet done %0d cycles after it was sent, %0d late builds",
                   what, cycle - sent, late_after - late_before));
    if (trial == 0 && late_after != late_before + 1)
      fail($sformatf("%s: CNT_LATE_BUILDS rose by %0d, expected 1", what, late_after - late_before));
    if (trial == 1 && late_after != late_before)
      fail($sformatf("%s: CNT_LATE_BUILDS rose by %0d for a stale build", what, late_after - late_before));
    if (trial == 1 && cycle - sent > 2000)
      fail($sformatf("%s: the packet waited %0d cycles for a stale build", what, cycle - sent));
    wait_banks_settled(what);
    wait_cycles(200);
    apb.read_check(RegStatus, StatusIdle, 32'h0000_0077, {what, ": STATUS at the end"});
  end
  order.final_check();
  apb.write_ok(RegLdInterval, 32'h0);
endtask

// Descriptor handshake and the first STATUS read whose CONTEXTS counts it
task automatic test_contexts_timing();
  localparam int FirstRead = 4;
  lgm_tb_rng rng = new(seed, "contexts_timing");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int tones;
  int tag = 1;

  setup_block();
  tones = table_cover(0);
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none

  // Read STATUS from E + 0 to E + 7, for a clean descriptor and for one with policy 3
  for (int bad = 0; bad < 2; bad++) begin
    for (int offset = 0; offset < 8; offset++) begin
      lgm_tb_packet packet = short_packet(rng, tag, tones, 0);
      logic [31:0] status;
      longint unsigned presented;
      int want;

      if (bad) packet.policy = 3;
      packet.build(rng);
      presented = cycle + 6;
      drive_async(desc_if, packet.desc_beat(), presented);
      read_first_in(RegStatus, presented + longint'(offset), status);
      wait_async("contexts");
      want = offset >= FirstRead ? 1 : 0;
      note($sformatf("contexts: policy %0d, handshake in E = %0d, read from E + %0d: STATUS 0x%03h, CONTEXTS %0d",
                     packet.policy, async_taken, offset, status[11:0], status[6:4]));
      if (async_taken != presented)
        fail($sformatf("contexts: descriptor presented in %0d to an idle block taken in %0d", presented,
                       async_taken));
      else if (int'(status[6:4]) != want)
        fail($sformatf("contexts: STATUS read from E + %0d shows CONTEXTS %0d, expected %0d from E + %0d on",
                       offset, status[6:4], want, FirstRead));

      // Finish the packet before the next handshake
      send_rest(packet);
      wait_tag_beats(llr_log, tag, packet.data.size());
      wait_cycles(100);
      tag = tag % (NumTags - 1) + 1;
    end
  end
endtask
