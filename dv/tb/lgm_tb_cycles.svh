// Directed tests of tag release, late binding, counter merges and intake writes

longint unsigned llr_last_shown[NumTags];
int llr_taken[NumTags];
bit llr_fresh = 1'b1;

// Note the first cycle of every TLAST beat on the LLR port and count the beats taken per tag
always @(posedge clk) begin
  if (!dut.rst_n) llr_fresh = 1'b1;
  else begin
    if (llr_if.tvalid && llr_fresh && llr_if.tlast) llr_last_shown[llr_tag(llr_if.tuser)] = cycle;
    if (llr_if.tvalid && llr_if.tready) llr_taken[llr_tag(llr_if.tuser)]++;
    llr_fresh = !llr_if.tvalid || llr_if.tready;
  end
end

// Present a beat from a cycle on and stamp it with the cycle in which it is taken
task automatic present_beat(virtual lgm_tb_axis_if vif, lgm_tb_beat beat, longint unsigned first);
  beat.presented = first;
  beat.stamp = 0;
  fork
    begin
      longint unsigned taken;
      drive_from(vif, beat, first, taken);
      beat.stamp = taken;
    end
  join_none
endtask

task automatic wait_taken(lgm_tb_beat beat, int limit, string what);
  for (int count = 0; count < limit && beat.stamp == 0; count++) @(posedge clk);
  if (beat.stamp == 0) fail($sformatf("%s: not taken within %0d cycles", what, limit));
endtask

// Raise TREADY of the held LLR sink in one cycle
task automatic llr_ready_in(longint unsigned target);
  wait_until_ended(target - 1);
  #1;
  llr_if.tready = 1'b1;
endtask

// Take LLR beats from the held sink until a tag has a number of them taken
task automatic llr_take(int tag, int count);
  int guard = 0;
  @(posedge clk);
  #1;
  while (llr_taken[tag] < count && guard < 20000) begin
    llr_if.tready = 1'b1;
    @(posedge clk);
    #1;
    guard++;
  end
  if (llr_taken[tag] < count) fail($sformatf("tag %0d: %0d of %0d LLR beats taken", tag, llr_taken[tag], count));
endtask

task automatic wait_llr_count(int tag, int count);
  for (int guard = 0; guard < 40000 && llr_taken[tag] < count; guard++) @(posedge clk);
  if (llr_taken[tag] < count)
    fail($sformatf("tag %0d: %0d of %0d LLR beats out after 40,000 cycles", tag, llr_taken[tag], count));

  // Let the collectors take the newest beat
  wait_cycles(2);
endtask

// Check the next beats of one tag from a log index on, as a clean packet or as a descriptor error
function automatic void check_packet(lgm_tb_beat log[$], int first, lgm_tb_packet packet, bit erased,
                                     string what);
  lgm_tb_order_checker order = new(null);
  if (erased) packet.expect_erased(ReasonDescError, order.expected);
  else packet.expect_clean(ru_tables[packet.ru_sel], NUM_RUS, clean_reasons(packet.policy), order.expected);
  for (int i = first; i < log.size() && order.index < order.expected.size(); i++)
    if (int'(llr_tag(log[i].user)) == packet.tag) order.check(log[i]);
  if (order.index < order.expected.size())
    fail($sformatf("%s: %0d of %0d tones of tag %0d left", what, order.index, order.expected.size(), packet.tag));
endfunction

// Whether the first beat of a tag from a log index on is a descriptor error
function automatic bit seen_erased(lgm_tb_beat log[$], int first, int tag);
  for (int i = first; i < log.size(); i++)
    if (int'(llr_tag(log[i].user)) == tag) return llr_reason(log[i].user) == ReasonDescError;
  return 0;
endfunction

function automatic string offset_name(longint signed offset);
  if (offset < 0) return $sformatf("L - %0d", -offset);
  return $sformatf("L + %0d", offset);
endfunction

// Send the rest of a swept descriptor's packet and check it against the leave cycle
task automatic judge_swept(lgm_tb_collector llr_log, lgm_tb_packet swept, longint unsigned accepted,
                           longint unsigned leave, logic [31:0] in_use_before, string condition,
                           ref longint signed offsets[$], input bit probe, output bit erased);
  longint signed offset = longint'(accepted) - longint'(leave);
  bit expected = offset <= 0;
  int first = llr_log.beats.size();
  int base = llr_taken[swept.tag];
  logic [31:0] in_use_after;

  send_rest(swept);
  wait_llr_count(swept.tag, base + swept.data.size());
  wait_cycles(20);
  erased = seen_erased(llr_log.beats, first, swept.tag);
  read_counter(reg_malformed(MalTagInUse), in_use_after);
  note($sformatf("release (%s): tag %0d descriptor accepted in %s, %s, expected %s", condition, swept.tag,
                 offset_name(offset), erased ? "tag in use" : "tag free", expected ? "tag in use" : "tag free"));

  // Probe past a failed boundary with the outcome seen, to find where the tag is free
  if (probe) expected = erased;
  if (erased != expected)
    fail($sformatf("release (%s): descriptor of tag %0d accepted in %s of the leaving packet found the tag %s",
                   condition, swept.tag, offset_name(offset), erased ? "in use" : "free"));
  check_packet(llr_log.beats, first, swept, expected, $sformatf("release (%s) %s", condition,
                                                                offset_name(offset)));
  if (in_use_after - in_use_before != 32'(expected))
    fail($sformatf("release (%s): CNT_MALFORMED tag in use rose by %0d for a descriptor in %s", condition,
                   in_use_after - in_use_before, offset_name(offset)));
  offsets.push_back(offset);
endtask

// Require the sweep to reach the leave cycle and the cycle after it
function automatic void sweep_reached(longint signed offsets[$], string condition);
  bit at_leave = 0;
  bit after = 0;
  foreach (offsets[i]) begin
    if (offsets[i] == 0) at_leave = 1;
    if (offsets[i] == 1) after = 1;
  end
  if (!at_leave || !after)
    fail($sformatf("release (%s): sweep did not reach a descriptor in L (%0b) and in L + 1 (%0b)", condition,
                   at_leave, after));
endfunction

// A packet leaves at the first cycle of its last LLR beat
task automatic release_by_beat(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag, longint signed offset,
                               ref longint signed gap, ref longint signed offsets[$]);
  lgm_tb_packet packet = short_packet(rng, tag, table_cover(0), 0);
  lgm_tb_packet swept = short_packet(rng, tag, table_cover(0), 0);
  lgm_tb_beat desc = swept.desc_beat();
  logic [31:0] in_use_before;
  longint unsigned shown_before = llr_last_shown[tag];
  bit calibrate = offset < -1;
  longint unsigned held;
  longint unsigned leave;
  int base = llr_taken[tag];
  int first = llr_log.beats.size();
  bit erased;

  // Queue the packet behind the held sink and take all but its last two beats
  read_counter(reg_malformed(MalTagInUse), in_use_before);
  packet.symbols = 2;
  packet.build(rng);
  llr_sink.ready_prob = 0;
  send_packet(packet);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(100);
  llr_take(tag, base + packet.data.size() - 2);
  wait_cycles(4);
  if (!(llr_if.tvalid && int'(llr_tag(llr_if.tuser)) == tag && !llr_if.tlast))
    fail("release (last beat): the second-to-last beat does not wait at the held sink");

  // Take the second-to-last beat in a chosen cycle and present the descriptor around the next beat
  held = cycle + 4;
  if (!calibrate) present_beat(desc_if, desc, held + longint'(gap) + offset);
  llr_ready_in(held);
  wait_until_ended(held + 40);
  leave = llr_last_shown[tag];
  if (leave == shown_before || leave <= held) fail("release (last beat): last beat not presented after the held one");
  if (calibrate) begin
    gap = longint'(leave - held);
    note($sformatf("release (last beat): last beat first presented %0d cycles after the one before was taken", gap));
  end
  llr_sink.ready_prob = 100;
  wait_llr_count(tag, base + packet.data.size());
  check_packet(llr_log.beats, first, packet, 0, "release (last beat) leaving packet");
  if (calibrate) return;
  wait_taken(desc, 200, "swept descriptor");
  judge_swept(llr_log, swept, desc.stamp, leave, in_use_before, "last beat", offsets, 0, erased);
endtask

// A packet with a descriptor error leaves two cycles after its estimate TLAST
task automatic release_by_estimates(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag,
                                    longint signed offset, ref longint signed offsets[$]);
  lgm_tb_packet bad = new(tag, table_cover(0));
  lgm_tb_packet swept = short_packet(rng, tag, table_cover(0), 0);
  lgm_tb_beat desc = swept.desc_beat();
  lgm_tb_beat final_beat;
  logic [31:0] in_use_before;
  longint unsigned start;
  longint unsigned leave;
  int base = llr_taken[tag];
  int first = llr_log.beats.size();
  bit erased;

  // Let the erased tones leave before the estimates end
  read_counter(reg_malformed(MalTagInUse), in_use_before);
  bad.chain_mask = 0;
  bad.build(rng);
  final_beat = bad.chest.pop_back();
  llr_sink.ready_prob = 100;
  desc_src.push(bad.desc_beat());
  data_src.push_all(bad.data);
  chest_src.push_all(bad.chest);
  while (!sources_idle()) @(posedge clk);
  wait_llr_count(tag, base + bad.data.size());
  wait_cycles(20);
  check_packet(llr_log.beats, first, bad, 1, "release (estimate end) packet with a descriptor error");

  // Present the estimate TLAST, and the descriptor around two cycles later
  start = cycle + 6;
  present_beat(chest_if, final_beat, start);
  present_beat(desc_if, desc, start + 2 + offset);
  wait_taken(final_beat, 200, "estimate TLAST of the packet with a descriptor error");
  wait_taken(desc, 200, "swept descriptor");
  leave = final_beat.stamp + 2;
  if (llr_last_shown[tag] > leave) leave = llr_last_shown[tag];
  if (final_beat.stamp != start)
    note($sformatf("release (estimate end): TLAST presented in %0d taken in %0d", start, final_beat.stamp));
  judge_swept(llr_log, swept, desc.stamp, leave, in_use_before, "estimate end", offsets, 0, erased);
endtask

// Two packets with descriptor errors closed by a later tag, which leave in consecutive cycles
task automatic release_by_order(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag, bit second,
                                longint signed offset, ref longint signed offsets[$], input bit probe,
                                output bit erased);
  lgm_tb_packet first_bad = new(tag, table_cover(0));
  lgm_tb_packet second_bad = new((tag + 1) % NumTags, table_cover(0));
  lgm_tb_packet closer = short_packet(rng, (tag + 2) % NumTags, table_cover(1), 1);
  lgm_tb_packet swept = short_packet(rng, second ? second_bad.tag : first_bad.tag, table_cover(0), 0);
  lgm_tb_beat desc = swept.desc_beat();
  lgm_tb_beat opener;
  logic [31:0] in_use_before;
  longint unsigned start;
  longint unsigned leave;
  int first = llr_log.beats.size();
  int base[3] = '{llr_taken[first_bad.tag], llr_taken[second_bad.tag], llr_taken[closer.tag]};
  string condition = second ? "packet before" : "closed estimates";
  lgm_tb_packet trio[3] = '{first_bad, second_bad, closer};

  // Send the erased tones of both, with no estimate beat
  read_counter(reg_malformed(MalTagInUse), in_use_before);
  first_bad.chain_mask = 0;
  first_bad.build(rng);
  second_bad.chain_mask = 0;
  second_bad.build(rng);
  llr_sink.ready_prob = 100;
  desc_src.push(first_bad.desc_beat());
  desc_src.push(second_bad.desc_beat());
  desc_src.push(closer.desc_beat());
  data_src.push_all(first_bad.data);
  data_src.push_all(second_bad.data);
  while (!sources_idle()) @(posedge clk);
  wait_llr_count(first_bad.tag, base[0] + first_bad.data.size());
  wait_llr_count(second_bad.tag, base[1] + second_bad.data.size());
  wait_cycles(20);

  // Close both estimate packets with the later tag's first beat in cycle C
  start = cycle + 6;
  opener = closer.chest.pop_front();
  present_beat(chest_if, opener, start);
  leave = start + (second ? 3 : 2);
  present_beat(desc_if, desc, leave + offset);
  wait_taken(desc, 200, "swept descriptor");
  wait_taken(opener, 2000, "first estimate beat of the closing packet");
  if (opener.stamp != start)
    note($sformatf("release (%s): closing beat presented in C = %0d taken in C + %0d", condition, start,
                   opener.stamp - start));
  chest_src.push_all(closer.chest);
  closer.chest.push_front(opener);
  data_src.push_all(closer.data);
  wait_llr_count(closer.tag, base[2] + closer.data.size());
  foreach (trio[i]) check_packet(llr_log.beats, first, trio[i], i < 2, {"release (", condition, ") packets before"});
  judge_swept(llr_log, swept, desc.stamp, leave, in_use_before, condition, offsets, probe, erased);
endtask

// Four packets in flight hold the next descriptor until the oldest leaves
task automatic four_in_flight(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag);
  lgm_tb_packet packets[$];
  lgm_tb_packet fifth = short_packet(rng, tag, table_cover(0), 0);
  lgm_tb_beat desc = fifth.desc_beat();
  longint unsigned shown_before = llr_last_shown[tag];
  longint unsigned leave;
  int base[$];
  int first = llr_log.beats.size();

  note("release: four packets in flight");
  llr_sink.ready_prob = 0;
  for (int i = 0; i < 4; i++) begin
    packets.push_back(short_packet(rng, (tag + i) % NumTags, table_cover(0), 0));
    base.push_back(llr_taken[packets[i].tag]);
    send_packet(packets[i]);
  end
  for (int count = 0; count < 4000 && !desc_src.idle(); count++) @(posedge clk);
  if (!desc_src.idle()) fail("release: four descriptors not accepted with the sink held");
  wait_cycles(300);

  // Present the fifth with the oldest tag, which must wait while four are in flight
  present_beat(desc_if, desc, cycle + 4);
  wait_cycles(100);
  if (desc.stamp != 0) fail($sformatf("release: a fifth descriptor taken in cycle %0d with four in flight", desc.stamp));

  // Let the oldest packet's last beat be presented
  llr_take(packets[0].tag, base[0] + packets[0].data.size() - 1);
  wait_cycles(40);
  leave = llr_last_shown[tag];
  if (leave == shown_before) fail("release: the oldest packet's last beat not presented");
  else if (desc.stamp == 0) fail("release: fifth descriptor not taken 40 cycles after the oldest packet left");
  else begin
    note($sformatf("release: fifth descriptor taken in %s of the oldest packet", offset_name(longint'(desc.stamp) - longint'(leave))));
    if (desc.stamp <= leave)
      fail($sformatf("release: fifth descriptor taken in %s, with four packets in flight",
                     offset_name(longint'(desc.stamp) - longint'(leave))));
  end
  llr_sink.ready_prob = 100;
  send_rest(fifth);
  foreach (packets[i]) wait_llr_count(packets[i].tag, base[i] + packets[i].data.size());
  wait_llr_count(tag, base[0] + packets[0].data.size() + fifth.data.size());
  while (!sources_idle()) @(posedge clk);
  foreach (packets[i]) check_packet(llr_log.beats, first, packets[i], 0, "release: four in flight");
  for (int i = first; i < llr_log.beats.size(); i++)
    if (int'(llr_tag(llr_log.beats[i].user)) == tag && llr_log.beats[i].last) begin
      check_packet(llr_log.beats, i + 1, fifth, 0, "release: fifth packet with the oldest tag");
      break;
    end
endtask

// The background build of a long-delay window holds no descriptor and keeps its own thresholds
task automatic build_wait(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag);
  lgm_tb_packet window[$];
  lgm_tb_beat desc;
  logic [31:0] status;
  logic [31:0] ill_before;
  logic [31:0] ill_after;
  bit error;
  longint unsigned writing_last = 0;
  longint unsigned free_first = 0;
  bit writing_at_start = 0;
  int first = llr_log.beats.size();
  int base[$];

  note("release: descriptor four after a long-delay source packet");
  apb.write_ok(RegLdInterval, 32'd200);
  llr_sink.ready_prob = 100;
  for (int i = 0; i < 7; i++) begin
    lgm_tb_packet packet = short_packet(rng, (tag + i) % NumTags, table_cover(0), 0);
    packet.policy = PolicyLongDelay;
    packet.nw_code = 3;
    packet.build(rng);
    if (i > 0) copy_channel(window[0], packet);
    window.push_back(packet);
    base.push_back(llr_taken[packet.tag]);
  end

  // Open the window and send packets 1 and 2, which starts the background build
  for (int i = 0; i < 3; i++) begin
    send_packet(window[i]);
    while (!sources_idle()) @(posedge clk);
    wait_llr_count(window[i].tag, base[i] + window[i].data.size());
  end
  apb.read(RegStatus, status, error);
  note($sformatf("release: STATUS 0x%08h after window packet 2", status));
  if (status[9:8] != BankWriting && status[11:10] != BankWriting)
    fail("release: no bank WRITING after window packet 2, so no build runs");

  // Send packets 3 to 5, then present packet 6 with a pivot limit that flags every tone it builds
  for (int i = 3; i < 6; i++) send_packet(window[i]);
  while (!desc_src.idle()) @(posedge clk);
  apb.read(RegStatus, status, error);
  if (status[9:8] != BankWriting && status[11:10] != BankWriting)
    fail("release: the build ended before window packets 3 to 5 were accepted");
  read_counter(RegCntIllCond, ill_before);
  apb.write_ok(RegPivotLimit, 32'h0);
  desc = window[6].desc_beat();
  present_beat(desc_if, desc, cycle + 2);
  for (int count = 0; count < 3000 && desc.stamp == 0; count++) begin
    apb.read(RegStatus, status, error);
    if (status[9:8] == BankWriting || status[11:10] == BankWriting) begin
      writing_last = apb.last_done - 1;
      if (count == 0) writing_at_start = 1;
    end else if (free_first == 0) free_first = apb.last_done - 1;
  end
  wait_taken(desc, 200, "descriptor four after the source packet");
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
  apb.read(RegStatus, status, error);
  if (status[9:8] != BankWriting && status[11:10] != BankWriting)
    fail("release: the build ended before packet 6 was accepted, so its thresholds are not checked");
  note($sformatf("release: descriptor presented in %0d, build seen writing until %0d, not writing from %0d, taken in %0d",
                 desc.presented, writing_last, free_first, desc.stamp));
  if (!writing_at_start) fail("release: the build was not running when the descriptor was presented");
  if (free_first != 0)
    fail($sformatf("release: descriptor four after the source packet waited for its background build, taken in %0d after the build ended in %0d",
                   desc.stamp, free_first));
  chest_src.push_all(window[6].chest);
  data_src.push_all(window[6].data);
  for (int i = 3; i < 7; i++) wait_llr_count(window[i].tag, base[i] + window[i].data.size());
  foreach (window[i]) check_packet(llr_log.beats, first, window[i], 0, "release: long-delay window");
  wait_banks_settled("release: long-delay window");

  // Require the build to have used the source packet's thresholds, not those of packet 6 in its slot
  read_counter(RegCntIllCond, ill_after);
  note($sformatf("release: CNT_ILL_COND rose by %0d while the build ran beside packet 6", ill_after - ill_before));
  if (ill_after != ill_before)
    fail($sformatf("release: CNT_ILL_COND rose by %0d, so the background build read the pivot limit of packet 6",
                   ill_after - ill_before));
  apb.write_ok(RegLdInterval, 32'd0);
endtask

// A compute-now packet with no data beat of its own holds the fourth descriptor after it
task automatic build_wait_compute(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag);
  lgm_tb_packet source = new(tag, MAX_TONES < 256 ? MAX_TONES : 256);
  lgm_tb_packet errors[$];
  lgm_tb_packet fourth = short_packet(rng, (tag + 4) % NumTags, table_cover(0), 0);
  lgm_tb_beat desc = fourth.desc_beat();
  logic [31:0] status;
  bit error;
  longint unsigned writing_last = 0;
  longint unsigned estimates_end;
  int first = llr_log.beats.size();
  int base = llr_taken[fourth.tag];

  // Send the source's estimates only, and three packets with descriptor errors whose data closes it
  note("release: descriptor four after a compute-now packet whose data a later tag closes");
  llr_sink.ready_prob = 100;
  source.chain_mask = all_chains();
  source.build(rng);
  desc_src.push(source.desc_beat());
  chest_src.push_all(source.chest);
  for (int i = 1; i <= 3; i++) begin
    lgm_tb_packet packet = new((tag + i) % NumTags, table_cover(0));
    packet.chain_mask = 0;
    packet.build(rng);
    errors.push_back(packet);
    send_packet(packet);
  end
  while (!desc_src.idle()) @(posedge clk);
  present_beat(desc_if, desc, cycle + 2);

  // Read STATUS until the fourth descriptor is taken
  for (int count = 0; count < 4000 && desc.stamp == 0; count++) begin
    apb.read(RegStatus, status, error);
    if (status[9:8] == BankWriting || status[11:10] == BankWriting) writing_last = apb.last_done - 1;
  end
  wait_taken(desc, 200, "descriptor four after the compute-now packet");
  while (!sources_idle()) @(posedge clk);
  estimates_end = source.chest[$].stamp;
  note($sformatf("release: source estimates end in %0d, build seen writing until %0d, fourth descriptor taken in %0d",
                 estimates_end, writing_last, desc.stamp));
  if (writing_last <= estimates_end + 2)
    fail("release: the source packet's build ended before the packet left, so the wait for its weights is not reached");
  if (desc.stamp != 0 && desc.stamp <= writing_last)
    fail($sformatf("release: descriptor taken in %0d while the weights of the packet four before were written in %0d",
                   desc.stamp, writing_last));
  send_rest(fourth);
  wait_llr_count(fourth.tag, base + fourth.data.size());
  errors.push_back(fourth);
  foreach (errors[i]) check_packet(llr_log.beats, first, errors[i], i < 3, "release: packets after the compute-now packet");
  wait_banks_settled("release: compute-now source");
endtask

// The cycle in which a packet leaves flight, for each of its three conditions
task automatic test_tag_release();
  lgm_tb_rng rng = new(seed, "tag_release");
  lgm_tb_collector llr_log = new(llr_sink.received);
  longint signed gap = -1;
  longint signed offsets[$];
  logic [31:0] value;
  bit error;
  bit erased;
  bit late_free = 0;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none

  note("release: descriptor swept across the first cycle of the last LLR beat");
  for (int offset = -2; offset <= 2; offset++) release_by_beat(rng, llr_log, 3 + offset, offset, gap, offsets);
  sweep_reached(offsets, "last beat");

  note("release: descriptor swept across two cycles after the estimate TLAST");
  offsets.delete();
  for (int offset = -1; offset <= 2; offset++) release_by_estimates(rng, llr_log, 6 + offset, offset, offsets);
  sweep_reached(offsets, "estimate end");

  // Sweep with three fresh tags per trial, and probe further when the second packet's tag is still in
  // use in L + 1
  note("release: descriptor swept across two cycles after a later tag closes the estimates");
  offsets.delete();
  for (int step = 0; step < 21; step++) begin
    bit second = step >= 3;
    int offset = step < 3 ? step - 1 : step - 4;
    if (step == 3) begin
      sweep_reached(offsets, "closed estimates");
      note("release: descriptor swept across the cycle after the packet before leaves");
      offsets.delete();
    end
    if (step == 7) sweep_reached(offsets, "packet before");
    if (step >= 7 && !late_free) break;
    release_by_order(rng, llr_log, 1 + (3 * step) % 15, second, offset, offsets, step >= 7, erased);
    if (step == 5) late_free = erased;
    if (step >= 7 && !erased) begin
      note($sformatf("release (packet before): tag first seen free from L + %0d", offset));
      late_free = 0;
    end
  end

  four_in_flight(rng, llr_log, 3);
  build_wait_compute(rng, llr_log, 8);
  build_wait(rng, llr_log, 1);
  apb.read(RegStatus, value, error);
  note($sformatf("release: STATUS 0x%08h at the end", value));
endtask

// Reuse packet whose first estimate beat comes late, with an RU table write near its binding
task automatic late_bind_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, int trial, int tones,
                               bit write, longint signed lead, bit data_first, output bit reused);
  int ru_table = trial % 2;
  int tag = (2 * trial) % NumTags;
  lgm_tb_packet compute = short_packet(rng, tag, tones, ru_table);
  lgm_tb_packet reuse = short_packet(rng, tag + 1, tones, ru_table);
  lgm_tb_beat first_beat;
  logic [31:0] before_count;
  logic [31:0] after;
  longint unsigned start;
  string outcome;
  int base[2];

  compute.policy = PolicyShortDelay;
  compute.nw_code = 3;
  reuse.policy = PolicyShortDelay;
  reuse.nw_code = 3;
  compute.build(rng);
  reuse.build(rng);
  copy_channel(compute, reuse);
  base = '{llr_taken[compute.tag], llr_taken[reuse.tag]};
  read_counter(RegCntIllCond, before_count);

  // Build the bank, then hold the reuse packet's estimates back
  send_packet(compute);
  desc_src.push(reuse.desc_beat());
  if (data_first) data_src.push_all(reuse.data);
  while (!desc_src.idle() || !chest_src.idle()) @(posedge clk);
  wait_llr_count(compute.tag, base[0] + compute.data.size());
  wait_banks_settled("late binding");
  wait_cycles(20);

  // Present the first estimate beat in cycle P and complete the write in P + lead
  first_beat = reuse.chest.pop_front();
  start = cycle + 24 + (lead < 0 ? -lead : 0);
  present_beat(chest_if, first_beat, start);
  if (write) write_done_in(reg_ru_entry(ru_table, 0), ru_tables[ru_table][0], longint'(start) + lead);
  wait_taken(first_beat, 20000, "late first estimate beat");
  chest_src.push_all(reuse.chest);
  reuse.chest.push_front(first_beat);
  if (!data_first) data_src.push_all(reuse.data);
  wait_llr_count(reuse.tag, base[1] + reuse.data.size());
  wait_banks_settled("late binding");
  read_counter(RegCntIllCond, after);
  if (after - before_count == 32'(tones)) reused = 1;
  else if (after - before_count == 32'(2 * tones)) reused = 0;
  else begin
    reused = 0;
    fail($sformatf("late binding: CNT_ILL_COND rose by %0d over two packets of %0d tones", after - before_count, tones));
  end
  outcome = reused ? "reused" : "computed";
  if (write)
    note($sformatf("late binding: beat presented in P = %0d taken in P + %0d, table write in P %s %0d%s: %s",
                   start, first_beat.stamp - start, lead < 0 ? "-" : "+", lead < 0 ? -lead : lead,
                   data_first ? ", data beats first" : "", outcome));
  else
    note($sformatf("late binding: beat presented in P = %0d taken in P + %0d, no write: %s", start,
                   first_beat.stamp - start, outcome));
  // Expect the beat 8 cycles after P when no write comes before P, because the job is then ready
  if ((!write || lead >= 0) && first_beat.stamp != start + 8)
    fail($sformatf("late binding: late first estimate beat taken %0d cycles after it was first presented, expected 8",
                   first_beat.stamp - start));
  if (write && lead < 0 && first_beat.stamp != start + 8)
    note($sformatf("late binding: table write in P - %0d, so the job was ready only in A - 8 = P + %0d", -lead,
                   first_beat.stamp - start - 8));
  if (reused != (!write || lead >= 0))
    fail($sformatf("late binding: table write in P %s %0d (A - %0d) and the packet %s", lead < 0 ? "-" : "+",
                   lead < 0 ? -lead : lead, longint'(first_beat.stamp) - (longint'(start) + lead), outcome));
endtask

// Reuse packet whose estimates a later tag closes before any beat of its own
task automatic closed_bind_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, int trial, int tones,
                                 longint signed lead);
  int tag = (3 * trial) % NumTags;
  lgm_tb_packet compute = short_packet(rng, tag, tones, 0);
  lgm_tb_packet reuse = short_packet(rng, (tag + 1) % NumTags, tones, 0);
  lgm_tb_packet closer = short_packet(rng, (tag + 2) % NumTags, table_cover(1), 1);
  lgm_tb_beat opener;
  lgm_tb_beat found[$];
  longint unsigned start;
  int wrong = 0;

  int base[3] = '{llr_taken[compute.tag], llr_taken[reuse.tag], llr_taken[closer.tag]};
  int first = llr_log.beats.size();

  compute.policy = PolicyShortDelay;
  compute.nw_code = 3;
  reuse.policy = PolicyShortDelay;
  reuse.nw_code = 3;
  compute.build(rng);
  reuse.build(rng);
  send_packet(compute);
  while (!sources_idle()) @(posedge clk);
  wait_llr_count(compute.tag, base[0] + compute.data.size());
  wait_banks_settled("closed binding");

  // Send the reuse packet's data only, then close its estimates with the next tag in cycle C
  desc_src.push(reuse.desc_beat());
  desc_src.push(closer.desc_beat());
  data_src.push_all(reuse.data);
  while (!desc_src.idle()) @(posedge clk);
  wait_cycles(40);
  opener = closer.chest.pop_front();
  start = cycle + 20;
  present_beat(chest_if, opener, start);
  write_done_in(reg_ru_entry(0, 0), ru_tables[0][0], longint'(start) + lead);
  wait_taken(opener, 20000, "closing estimate beat");
  chest_src.push_all(closer.chest);
  closer.chest.push_front(opener);
  data_src.push_all(closer.data);
  wait_llr_count(reuse.tag, base[1] + reuse.data.size());
  wait_llr_count(closer.tag, base[2] + closer.data.size());
  wait_banks_settled("closed binding");
  for (int i = first; i < llr_log.beats.size(); i++)
    if (int'(llr_tag(llr_log.beats[i].user)) == reuse.tag) found.push_back(llr_log.beats[i]);
  check_packet(llr_log.beats, first, closer, 0, "late binding: packet that closes the reuse packet");
  foreach (found[i]) if (llr_reason(found[i].user) != ReasonEstMissing) wrong++;
  note($sformatf("late binding: closed reuse packet, table write in C %s %0d: %0d of %0d tones with another reason than 5",
                 lead < 0 ? "-" : "+", lead < 0 ? -lead : lead, wrong, found.size()));
  if (found.size() != reuse.data.size() || wrong != 0)
    fail($sformatf("late binding: reuse packet closed before any estimate beat left %0d of %0d tones, %0d not reason 5",
                   found.size(), reuse.data.size(), wrong));
endtask

// Write leads from the first presentation of the beat, after a trial without a write
localparam int bind_leads[10] = '{0, -3, -2, -1, 0, 1, 2, -300, -1, 0};

// Binding of reuse packets whose first estimate beat comes late
task automatic test_late_binding();
  lgm_tb_rng rng = new(seed, "late_binding");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  int tones = 8;
  ru_mirror_t base;
  bit reused;
  int trial = 0;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  foreach (base[ru]) base[ru] = '0;
  base[0] = ru_entry(0, tones, streams, 4);
  program_ru_table(0, base);
  program_ru_table(1, base);
  apb.write_ok(RegPivotLimit, 32'h0);

  // Sweep the write across the first cycle in which the late beat is presented
  // Then write long before the beat, and with the data beats waiting first
  foreach (bind_leads[i]) late_bind_trial(rng, llr_log, trial++, tones, i > 0, bind_leads[i], i >= 8, reused);

  // Reuse packet closed before its own estimates
  for (int lead = -1; lead <= 1; lead++) closed_bind_trial(rng, llr_log, trial++, tones, lead);
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
endtask

// Expected counter value and COUNTER_SATURATED after a write meets an event
function automatic void merge_expect(logic [31:0] preset, logic [31:0] value, logic [3:0] strobe,
                                     longint signed offset, output logic [31:0] result, output bit saturated);
  logic [31:0] merged = preset;

  // Apply an event before the write to the preset value, and merge the written lanes into it
  if (offset > 0) begin
    saturated = preset == 32'hffff_ffff;
    merged = saturated ? preset : preset + 1;
  end
  for (int lane = 0; lane < 4; lane++) if (strobe[lane]) merged[8*lane+:8] = value[8*lane+:8];
  if (offset > 0) result = merged;
  else begin
    result = merged == 32'hffff_ffff ? merged : merged + 1;
    saturated = merged == 32'hffff_ffff;
  end
endfunction

int merge_tag = 1;

// Preset, written value, strobe and offset from the event cycle: a full write swept across the event,
// then merges by byte lane
localparam logic [31:0] lane_presets[23] = '{
    32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0,
    32'h0, 32'hffff_ffff, 32'h0000_0010, 32'hffff_ff00, 32'hffff_00ff, 32'hff00_ffff, 32'h00ff_ffff,
    32'h0000_0000, 32'h0000_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_fffe,
    32'h00ff_ffff, 32'h00ff_ffff, 32'h00ff_ffff, 32'hffff_fffe};
localparam logic [31:0] lane_values[23] = '{
    32'h0000_0100, 32'h0000_0100, 32'h0000_0100, 32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffff,
    32'hffff_fffe, 32'hffff_fffe, 32'h0000_00ff, 32'h0000_00ff, 32'h0000_ff00, 32'h00ff_0000, 32'hff00_0000,
    32'hffff_ffff, 32'hffff_0000, 32'h0000_0000, 32'hffff_fffe, 32'h0, 32'hffff_ffff,
    32'hff00_0000, 32'hff00_0000, 32'h0000_0000, 32'h0000_00ff};
localparam logic [3:0] lane_strobes[23] = '{
    4'hf, 4'hf, 4'hf, 4'hf, 4'hf, 4'hf,
    4'hf, 4'hf, 4'b0001, 4'b0001, 4'b0010, 4'b0100, 4'b1000,
    4'b1000, 4'b1100, 4'b0001, 4'b0001, 4'b0000, 4'b0000,
    4'b1000, 4'b1000, 4'b0001, 4'b0001};
localparam int lane_offsets[23] = '{-1, 0, 1, -1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, -1, 1, 1};
longint signed merge_to_taken = -1;
lgm_tb_rng merge_rng;

// Fire one counter event whose port cycle is planned: a descriptor, or a stray data beat
task automatic counter_event(bit drop, longint unsigned first, output lgm_tb_beat beat,
                             output lgm_tb_packet packet);
  packet = null;
  if (drop) beat = stray_beat(0, 14);
  else begin
    packet = short_packet(merge_rng, merge_tag, table_cover(0), 0);
    merge_tag = merge_tag % 12 + 1;
    beat = packet.desc_beat();
  end
  if (drop) present_beat(data_if, beat, first);
  else present_beat(desc_if, beat, first);
endtask

// Require every event beat to be taken at the same distance from its presentation
function automatic void check_to_taken(lgm_tb_beat beat, string name);
  longint signed distance = longint'(beat.stamp) - longint'(beat.presented);
  if (merge_to_taken < 0) begin
    merge_to_taken = distance;
    note($sformatf("%s: event beat taken %0d cycles after it was presented", name, distance));
  end else if (distance != merge_to_taken)
    fail($sformatf("%s: event beat taken %0d cycles after it was presented, before %0d", name, distance,
                   merge_to_taken));
endfunction

// Find the first read after an event that sees it, as a distance from the event's port cycle
task automatic counter_lag(logic [11:0] addr, bit drop, string name, output longint signed lag);
  lag = -1;
  for (int distance = 0; distance <= 6 && lag < 0; distance++) begin
    lgm_tb_beat beat;
    lgm_tb_packet packet;
    logic [31:0] before_count;
    logic [31:0] value;
    longint unsigned start;
    read_counter(addr, before_count);
    start = cycle + 8;
    counter_event(drop, start, beat, packet);
    read_first_in(addr, start + distance, value);
    wait_taken(beat, 200, {name, " event"});
    check_to_taken(beat, name);
    if (value != before_count) lag = distance;
    if (packet != null) begin
      send_rest(packet);
      while (!sources_idle()) @(posedge clk);
    end
    wait_cycles(30);
  end
  if (lag < 0) fail($sformatf("%s: no read within 6 cycles of the event saw it", name));
  else note($sformatf("%s: first read that sees the event has its first access %0d cycles after the handshake", name, lag));
endtask

// One write that completes near a counter event
task automatic merge_trial(logic [11:0] addr, bit drop, string name, longint signed lag, logic [31:0] preset,
                           logic [31:0] value, logic [3:0] strobe, longint signed offset);
  lgm_tb_beat beat;
  lgm_tb_packet packet;
  logic [31:0] expected;
  logic [31:0] seen;
  logic [31:0] flags;
  bit saturated;
  longint unsigned start;
  bit error;

  apb.write_ok(addr, preset);
  apb.write_ok(RegFlags, 32'(1) << FlagCounterSaturated);
  start = cycle + 8;
  counter_event(drop, start, beat, packet);
  write_done_in(addr, value, start + lag - 1 + offset, strobe);
  wait_taken(beat, 200, {name, " event"});
  wait_cycles(4);
  read_counter(addr, seen);
  apb.read(RegFlags, flags, error);
  merge_expect(preset, value, strobe, offset, expected, saturated);
  note($sformatf("%s: 0x%08h, write 0x%08h strobe %04b in E %s %0d: read 0x%08h COUNTER_SATURATED %0d",
                 name, preset, value, strobe, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, seen,
                 flags[FlagCounterSaturated]));
  check_to_taken(beat, name);
  if (seen != expected)
    fail($sformatf("%s at 0x%08h, write 0x%08h strobe %04b in E %s %0d: read 0x%08h, expected 0x%08h", name, preset,
                   value, strobe, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, seen, expected));
  if (flags[FlagCounterSaturated] != saturated)
    fail($sformatf("%s at 0x%08h, write 0x%08h strobe %04b in E %s %0d: COUNTER_SATURATED %0d, expected %0d", name,
                   preset, value, strobe, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
                   flags[FlagCounterSaturated], saturated));
  if (packet != null) begin
    send_rest(packet);
    while (!sources_idle()) @(posedge clk);
  end
  wait_cycles(30);
  apb.write_ok(RegFlags, 32'(1) << FlagCounterSaturated);
endtask

// Counter writes by byte lane in the cycle of one of the counter's events
task automatic merge_counter(logic [11:0] addr, bit drop, string name);
  longint signed lag;
  merge_to_taken = -1;
  counter_lag(addr, drop, name, lag);
  if (lag < 0) return;


  // Merge by byte lane in E, and one lane around E
  foreach (lane_presets[i])
    merge_trial(addr, drop, name, lag, lane_presets[i], lane_values[i], lane_strobes[i], lane_offsets[i]);
  apb.write_ok(addr, 32'h0);
endtask

// Counter writes that meet the counter's own events
task automatic test_counter_merge();
  merge_rng = new(seed, "counter_merge");
  setup_block();
  set_backpressure(0, 100);
  for (int drop = 0; drop < 2; drop++)
    merge_counter(drop ? RegCntDataDropped : RegCntPackets, drop, drop ? "CNT_DATA_DROPPED" : "CNT_PACKETS");
endtask

// One packet whose descriptor handshake meets a DATA_TIMEOUT write
task automatic timeout_snapshot(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag, longint signed offset,
                                int old_value, int new_value);
  lgm_tb_packet packet = new(tag, table_cover(0) + 8);
  lgm_tb_beat desc;
  lgm_tb_beat closing;
  longint unsigned start;
  longint unsigned last_taken;
  longint signed delay;
  int expected;
  int other;
  int sent = 12;

  apb.write_ok(RegDataTimeout, 32'(old_value));
  packet.symbols = 2;
  packet.chain_mask = all_chains();
  packet.build(rng);
  packet.data = packet.data[0:sent-1];
  desc = packet.desc_beat();
  start = cycle + 8;
  present_beat(desc_if, desc, start);
  write_done_in(RegDataTimeout, 32'(new_value), longint'(start) + offset);
  wait_taken(desc, 200, "descriptor");
  expected = apb.last_done < desc.stamp ? new_value : old_value;
  other = expected == new_value ? old_value : new_value;
  chest_src.push_all(packet.chest);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(400);
  data_src.push_all(packet.data);
  while (!sources_idle()) @(posedge clk);
  last_taken = data_src.last_accept;
  wait_tag_last(llr_log, tag, expected + 2000, closing);
  if (closing == null) begin
    fail($sformatf("timeout: tag %0d not closed %0d cycles after its newest beat", tag, cycle - last_taken));
    return;
  end
  delay = longint'(closing.stamp - last_taken);
  note($sformatf("timeout: DATA_TIMEOUT %0d written in handshake %s %0d over %0d, packet closed %0d cycles after its newest beat",
                 new_value, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, old_value, delay));
  if (delay < expected || (other > expected && delay >= other))
    fail($sformatf("timeout: write in handshake %s %0d, packet closed after %0d cycles, expected its timeout %0d",
                   offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, delay, expected));
endtask

// DATA_TIMEOUT written in the cycle in which the packet's newest data beat is taken
task automatic timeout_at_beat(lgm_tb_rng rng, lgm_tb_collector llr_log, int tag);
  lgm_tb_packet packet = new(tag, table_cover(0) + 8);
  lgm_tb_beat newest;
  lgm_tb_beat closing;
  longint unsigned start;
  longint signed delay;
  int sent = 12;

  apb.write_ok(RegDataTimeout, 32'd400);
  packet.symbols = 2;
  packet.chain_mask = all_chains();
  packet.build(rng);
  packet.data = packet.data[0:sent-1];
  newest = packet.data.pop_back();
  send_packet(packet);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(100);
  start = cycle + 8;
  present_beat(data_if, newest, start);
  write_done_in(RegDataTimeout, 32'd40, start);
  wait_taken(newest, 200, "newest data beat");
  wait_tag_last(llr_log, tag, 3000, closing);
  if (closing == null) begin
    fail($sformatf("timeout: tag %0d not closed 3,000 cycles after its newest beat", tag));
    return;
  end
  delay = longint'(closing.stamp - newest.stamp);
  note($sformatf("timeout: 40 written in the cycle %0d after the newest beat was taken, closed %0d cycles after it",
                 longint'(apb.last_done) - longint'(newest.stamp), delay));
  if (apb.last_done != newest.stamp) fail("timeout: write not in the cycle in which the newest beat was taken");
  if (delay < 400) fail($sformatf("timeout: packet with its own timeout of 400 closed after %0d cycles", delay));
endtask

// ENABLE cleared in the cycle of a descriptor handshake, and DATA_TIMEOUT written near one
task automatic test_intake_writes();
  lgm_tb_rng rng = new(seed, "intake_writes");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_packet packets[$];
  longint signed delay;
  logic [31:0] value;
  bit error;
  int tag = 1;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none

  // Clear ENABLE in W with a descriptor presented in W - 1 or W, and one presented in W + 1
  for (int offset = -1; offset <= 0; offset++) begin
    lgm_tb_packet packet = short_packet(rng, tag, table_cover(0), 0);
    lgm_tb_packet waiting = short_packet(rng, tag + 1, table_cover(0), 0);
    lgm_tb_beat desc = packet.desc_beat();
    lgm_tb_beat held = waiting.desc_beat();
    longint unsigned written = cycle + 10;
    longint unsigned enabled;
    int first = llr_log.beats.size();
    packet.symbols = 3;
    packet.build(rng);
    present_beat(desc_if, desc, written + longint'(offset));
    present_beat(desc_if, held, written + 1);
    write_done_in(RegCtrl, 32'h0, written);
    wait_until_ended(written + 1);
    note($sformatf("enable: descriptor presented in W %s %0d taken in W %s %0d", offset < 0 ? "-" : "+",
                   offset < 0 ? -offset : offset, desc.stamp < written ? "-" : "+",
                   desc.stamp < written ? written - desc.stamp : desc.stamp - written));
    if (desc.stamp != written + longint'(offset))
      fail($sformatf("enable: descriptor presented in W %s %0d with intake ready not taken there",
                     offset < 0 ? "-" : "+", offset < 0 ? -offset : offset));

    // Run the accepted packet to its end with ENABLE clear
    send_rest(packet);
    wait_tag_beats(llr_log, packet.tag, packet.data.size());
    wait_cycles(100);
    if (held.stamp != 0) fail($sformatf("enable: descriptor presented in W + 1 taken in %0d with ENABLE clear", held.stamp));
    apb.read_check(RegCtrl, 32'h0, '1, "CTRL with ENABLE clear");
    apb.read_check(RegStatus, StatusIdle, StatusIdle, "STATUS.IDLE after the packet accepted in the write cycle");
    packets.delete();
    packets.push_back(packet);
    check_fresh(llr_log.beats, first, packets, "packet accepted as ENABLE cleared");

    // Set ENABLE again and let the held one through
    apb.write_ok(RegCtrl, CtrlEnable);
    enabled = apb.last_done;
    wait_taken(held, 200, "descriptor held with ENABLE clear");
    if (held.stamp <= enabled) fail("enable: held descriptor taken before the cycle after the ENABLE write");
    first = llr_log.beats.size();
    send_rest(waiting);
    wait_tag_beats(llr_log, waiting.tag, waiting.data.size());
    wait_cycles(100);
    packets.delete();
    packets.push_back(waiting);
    check_fresh(llr_log.beats, first, packets, "packet held while ENABLE was clear");
    tag += 2;
  end

  // DATA_TIMEOUT written around the handshake, and while the data is open
  for (int trial = 0; trial < 6; trial++)
    timeout_snapshot(rng, llr_log, tag++, trial % 3 - 1, trial < 3 ? 400 : 1500, trial < 3 ? 1500 : 400);
  timeout_at_beat(rng, llr_log, tag++);
  for (int trial = 0; trial < 2; trial++) timeout_trial(rng, llr_log, tag++, 400, trial ? 1 : 5000, 399, 400, delay);
  apb.write_ok(RegDataTimeout, 32'h0000_2000);
  apb.read(RegFlags, value, error);
  apb.write_ok(RegFlags, 32'hffff_ffff);
endtask
