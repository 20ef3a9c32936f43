// Directed tests of meeting requests and reset edges

longint unsigned async_taken = 0;
longint unsigned soft_cycles[$];
bit soft_watch_on = 0;

// Wait until the edge that ends a cycle has passed
task automatic wait_until_ended(longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

// Present one beat from a cycle on until it is taken, driving the port in place of its source
task automatic drive_from(virtual lgm_tb_axis_if vif, lgm_tb_beat beat, longint unsigned first,
                          output longint unsigned taken);
  wait_until_ended(first - 1);
  forever begin
    // Drive just after the edge, because the idle source clears TVALID at every edge
    #1;
    vif.tvalid = 1'b1;
    vif.tdata  = beat.data;
    vif.tuser  = beat.user;
    vif.tlast  = beat.last;
    @(posedge clk);
    if (vif.tready) break;
  end
  taken = cycle;
endtask

task automatic drive_async(virtual lgm_tb_axis_if vif, lgm_tb_beat beat, longint unsigned first);
  async_taken = 0;
  fork
    begin
      longint unsigned taken;
      drive_from(vif, beat, first, taken);
      async_taken = taken;
    end
  join_none
endtask

task automatic wait_async(string what);
  for (int count = 0; count < 20000 && async_taken == 0; count++) @(posedge clk);
  if (async_taken == 0) fail($sformatf("%s: beat not taken within 20,000 cycles", what));
endtask

// Write so that the access completes in a given cycle
task automatic write_done_in(logic [11:0] addr, logic [31:0] value, longint unsigned target,
                             logic [3:0] strobe = 4'hf);
  wait_until_ended(target - 2);
  apb.write_ok(addr, value, strobe);
  if (apb.last_done != target)
    fail($sformatf(
         "apb: write to 0x%03h completed in cycle %0d, planned %0d", addr, apb.last_done, target));
endtask

// Read with the first access phase in a given cycle
task automatic read_first_in(logic [11:0] addr, longint unsigned target, output logic [31:0] value);
  bit error;
  wait_until_ended(target - 2);
  apb.read(addr, value, error);
  if (error) fail($sformatf("apb: PSLVERR reading 0x%03h", addr));
  if (apb.last_done != target + 1)
    fail($sformatf(
         "apb: read of 0x%03h planned from cycle %0d completed in cycle %0d", addr, target,
         apb.last_done));
endtask

// One data or estimate beat with a tag that no packet has
function automatic lgm_tb_beat stray_beat(bit estimate, int tag);
  lgm_tb_beat beat = new();
  beat.user = estimate ? chest_user(0, tag) : data_user(0, 0, tag, 32767, 0);
  beat.last = 1'b1;
  return beat;
endfunction

// Beats of one tag in a log
function automatic int tag_beats(lgm_tb_beat log[$], int tag, ref lgm_tb_beat found[$]);
  found.delete();
  foreach (log[i]) if (int'(llr_tag(log[i].user)) == tag) found.push_back(log[i]);
  return found.size();
endfunction

// Wait until a tag has left a number of beats
task automatic wait_tag_beats(lgm_tb_collector log, int tag, int beats);
  lgm_tb_beat found[$];
  for (int count = 0; count < 400 && tag_beats(log.beats, tag, found) < beats; count++)
    wait_cycles(50);
endtask

// Check the beats of clean packets against their expected tones
function automatic void check_clean(lgm_tb_beat log[$], lgm_tb_packet packets[$], string what);
  lgm_tb_order_checker order = new(null);
  foreach (packets[i])
    packets[i].expect_clean(ru_tables[packets[i].ru_sel], NUM_RUS,
                            clean_reasons(packets[i].policy), order.expected);
  foreach (log[i])
    foreach (packets[p])
      if (int'(llr_tag(log[i].user)) == packets[p].tag) order.check(log[i]);
  if (order.index < order.expected.size())
    fail($sformatf(
         "%s: %0d of %0d tones of the clean packets left", what, order.index, order.expected.size()
         ));
  else note($sformatf("%s: %0d tones of the clean packets left in order", what, order.index));
endfunction

function automatic lgm_tb_packet short_packet(lgm_tb_rng rng, int tag, int tones, int ru_table);
  lgm_tb_packet packet = new(tag, tones);
  packet.ru_sel = ru_table;
  packet.chain_mask = all_chains();
  packet.build(rng);
  return packet;
endfunction

// Record every cycle of the soft reset and check the inputs in it
task automatic soft_watch();
  if (soft_watch_on) return;
  soft_watch_on = 1;
  fork
    forever begin
      @(posedge clk);
      if (dut.csr_all_soft_reset) begin
        soft_cycles.push_back(cycle);
        check_inputs_blocked("soft reset");
      end
    end
  join_none
endtask

function automatic void check_soft_window(longint unsigned first, longint unsigned final_cycle,
                                          string what);
  bit ok = soft_cycles.size() == int'(final_cycle - first + 1);
  foreach (soft_cycles[i]) if (soft_cycles[i] != first + longint'(i)) ok = 0;
  if (!ok)
    fail($sformatf(
         "%s: soft reset active in %0d cycles from cycle %0d, expected cycles %0d to %0d",
         what,
         soft_cycles.size(),
         soft_cycles.size() > 0 ? soft_cycles[0] : 0,
         first,
         final_cycle
         ));
  else note($sformatf("%s: soft reset active in cycles %0d to %0d", what, first, final_cycle));
endfunction

// Counter, flag and action-bit requests that meet in one cycle
task automatic test_reg_collisions();
  lgm_tb_rng rng = new(seed, "reg_collisions");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_packet held;
  lgm_tb_packet clean[$];
  logic [31:0] value;
  logic [31:0] second;
  bit error;
  int broken = 0;
  int probe_seen[$];
  longint signed probe_offset[$];
  longint signed first_seen = 1000;
  longint signed presented_to_taken = -1;
  bit boundary_hit = 0;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none

  // Hold a data beat with TREADY low behind a descriptor that intake refuses
  note("CNT_FIFO_STALLS stays put while a data beat waits for its descriptor");
  apb.write_ok(RegCtrl, 32'h0);
  held = short_packet(rng, 9, table_cover(0), 0);
  clean.push_back(held);
  send_packet(held);
  for (int count = 0; count < 200 && !(data_if.tvalid && !data_if.tready); count++) @(posedge clk);
  wait_cycles(8);
  begin
    longint unsigned written;
    longint unsigned first_read;
    apb.write_ok(RegCntFifoStalls, 32'h0);
    written = apb.last_done;
    wait_cycles(20);
    if (!(data_if.tvalid && !data_if.tready)) fail("the data beat was taken while intake was off");
    apb.read(RegCntFifoStalls, value, error);
    first_read = apb.last_done - 1;
    note($sformatf("CNT_FIFO_STALLS %0d after %0d cycles of a data beat held for its descriptor",
                   value, first_read - written));
    if (value != 32'h0)
      fail($sformatf(
           "CNT_FIFO_STALLS read %0d after %0d cycles of a beat held with the data FIFO empty",
           value, first_read - written));
  end
  apb.write_ok(RegCtrl, CtrlEnable);
  wait_tag_beats(llr_log, 9, held.data.size());
  while (!sources_idle()) @(posedge clk);

  // Fill the data FIFO behind a held LLR sink
  note("counter write and reads in a continuous data FIFO stall");
  held = short_packet(rng, 11, MAX_TONES < 64 ? MAX_TONES : 64, 0);
  held.symbols = 1024 / held.tone_count;
  held.build(rng);
  clean.push_back(held);
  llr_sink.ready_prob = 0;
  send_packet(held);
  begin
    int run = 0;
    for (int count = 0; count < 40000 && run < 32; count++) begin
      @(posedge clk);
      run = data_if.tvalid && !data_if.tready ? run + 1 : 0;
    end
  end
  fork
    repeat (80) begin
      @(posedge clk);
      if (!(data_if.tvalid && !data_if.tready)) broken++;
    end
    begin
      longint unsigned written;
      longint unsigned first_read;
      longint unsigned second_read;

      // Written value plus the events from the write cycle up to the cycle before the read
      apb.write_ok(RegCntFifoStalls, 32'h0000_1000);
      written = apb.last_done;
      apb.read(RegCntFifoStalls, value, error);
      first_read = apb.last_done - 1;
      apb.read(RegCntFifoStalls, second, error);
      second_read = apb.last_done - 1;
      note($sformatf(
           "CNT_FIFO_STALLS written 0x1000 in cycle %0d, read 0x%08h in %0d and 0x%08h in %0d",
           written,
           value,
           first_read,
           second,
           second_read
           ));
      if (value != 32'h1000 + 32'(first_read - written))
        fail($sformatf(
             "CNT_FIFO_STALLS read 0x%08h, expected 0x%08h (written value plus one stall per cycle)",
             value,
             32'h1000 + 32'(first_read - written)
             ));
      if (second - value != 32'(second_read - first_read))
        fail($sformatf(
             "CNT_FIFO_STALLS rose by %0d between reads %0d cycles apart",
             second - value,
             second_read - first_read
             ));

      // Saturate through a write in a stall cycle
      apb.write_ok(RegFlags, 32'(1) << FlagCounterSaturated);
      apb.write_ok(RegCntFifoStalls, 32'hffff_fffd);
      written = apb.last_done;
      apb.read(RegCntFifoStalls, value, error);
      first_read = apb.last_done - 1;
      if (value != 32'hffff_ffff)
        fail($sformatf(
             "CNT_FIFO_STALLS read 0x%08h %0d cycles after a write of 0xfffffffd, expected 0xffffffff",
             value,
             first_read - written
             ));
      apb.read_check(RegFlags, 32'(1) << FlagCounterSaturated, 32'(1) << FlagCounterSaturated,
                     "FLAGS.COUNTER_SATURATED after stalls at 0xffffffff");
      apb.write_ok(RegCntFifoStalls, 32'hffff_ffff);
      apb.read_check(RegCntFifoStalls, 32'hffff_ffff, '1, "CNT_FIFO_STALLS written 0xffffffff");
      apb.write_ok(RegCntFifoStalls, 32'h0);
    end
  join
  if (broken != 0)
    fail($sformatf("the data stall broke in %0d of 80 cycles, so the counts are not exact", broken));
  apb.write_ok(RegFlags, 32'hffff_ffff);
  llr_sink.ready_prob = 100;
  wait_tag_beats(llr_log, 11, held.data.size());
  while (!sources_idle()) @(posedge clk);
  wait_cycles(400);

  // Find the first read that sees BEAT_DROPPED after one dropped beat
  note("FLAGS W1C in the cycle of a dropped beat");
  for (int offset = 0; offset <= 10; offset++) begin
    longint unsigned start;
    apb.write_ok(RegFlags, 32'(1) << FlagBeatDropped);
    wait_cycles(10);
    start = cycle + 8;
    drive_async(data_if, stray_beat(0, 13), start);
    read_first_in(RegFlags, start + offset, value);
    wait_async("stray data beat");
    if (presented_to_taken < 0) presented_to_taken = longint'(async_taken - start);
    else if (presented_to_taken != longint'(async_taken - start))
      fail("stray data beat taken at a different distance from its presentation");
    probe_offset.push_back(longint'(start + offset) - longint'(async_taken));
    probe_seen.push_back(int'(value[FlagBeatDropped]));
  end
  foreach (probe_offset[i]) if (probe_seen[i] && probe_offset[i] < first_seen) first_seen = probe_offset[i];
  foreach (probe_offset[i])
    if (probe_seen[i] != (probe_offset[i] >= first_seen))
      fail($sformatf("BEAT_DROPPED read %0d with the first access %0d cycles after the beat",
                     probe_seen[i], probe_offset[i]));
  if (first_seen == 1000) fail("BEAT_DROPPED never seen after a dropped data beat");
  else begin
    note($sformatf(
         "BEAT_DROPPED first seen by a read whose first access is %0d cycles after the beat",
         first_seen));

    // Clear the flag around the cycle that the reads place the event in
    for (longint signed offset = first_seen - 3; offset <= first_seen + 1; offset++) begin
      longint unsigned start;
      longint signed distance;
      bit expected;
      apb.write_ok(RegFlags, 32'(1) << FlagBeatDropped);
      wait_cycles(10);
      start = cycle + 10;
      drive_async(data_if, stray_beat(0, 13), start);
      write_done_in(RegFlags, 32'(1) << FlagBeatDropped,
                    longint'(start) + presented_to_taken + offset);
      wait_async("stray data beat");
      distance = longint'(apb.last_done) - longint'(async_taken);
      wait_cycles(10);
      apb.read(RegFlags, value, error);
      expected = distance <= first_seen - 1;
      if (distance == first_seen - 1) boundary_hit = 1;
      note($sformatf(
           "W1C %0d cycles after the beat leaves BEAT_DROPPED %0d", distance, value[FlagBeatDropped]
           ));
      if (value[FlagBeatDropped] != expected)
        fail($sformatf(
             "W1C of BEAT_DROPPED %0d cycles after the dropped beat leaves it %0d, expected %0d",
             distance,
             value[FlagBeatDropped],
             expected
             ));
    end
    if (!boundary_hit) fail("no W1C completed in the cycle of the drop event");
  end

  // Leave the actions alone when byte lane 0 is not strobed
  note("CTRL action bits and LD_INTERVAL");
  apb.write_ok(RegFlags, 32'hffff_ffff);
  apb.write_ok(RegCtrl, CtrlSoftReset | CtrlFlush, 4'b1110);
  apb.read_check(RegStatus, 32'h0, StatusFlushBusy | StatusSoftResetBusy,
                 "STATUS after unstrobed SOFT_RESET and FLUSH");
  apb.read_check(RegCtrl, CtrlEnable, '1, "CTRL after a write without byte lane 0");
  wait_cycles(40);
  apb.read_check(RegFlags, 32'h0, 32'(1) << FlagFlushDone, "FLAGS.FLUSH_DONE after an unstrobed FLUSH");
  apb.write_ok(RegCtrl, CtrlEnable | CtrlSoftReset, 4'b0001);
  apb.read_check(RegStatus, StatusSoftResetBusy, StatusSoftResetBusy,
                 "STATUS.SOFT_RESET_BUSY in the soft reset");
  wait_cycles(8);
  apb.write_ok(RegLdInterval, 32'h1);
  apb.read_check(RegLdInterval, 32'h2, '1, "LD_INTERVAL after a write of 1");
  apb.write_ok(RegLdInterval, 32'h0);

  // Send a clean packet after it all
  clean.push_back(short_packet(rng, 10, table_cover(0), 0));
  send_packet(clean[$]);
  wait_tag_beats(llr_log, 10, clean[$].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, clean, "reg_collisions");
endtask

// Stop the sources and wait until none presents a beat, so that a test can drive the ports
task automatic quiet_sources();
  int count = 0;
  desc_src.abandon();
  chest_src.abandon();
  data_src.abandon();
  while (!sources_idle() && count < 4000) begin
    count++;
    @(posedge clk);
  end
  if (!sources_idle()) fail("a source still presents its beat 4,000 cycles after it was stopped");
endtask

// Release rst_ni inside a cycle after a pulse in mid-traffic, and return the first cycle out of reset
task automatic pulse_reset(output longint unsigned first_out);
  quiet_sources();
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
  note($sformatf("rst_ni released inside cycle %0d, first cycle out of reset %0d", cycle, first_out));
  fork
    begin
      wait_until_ended(first_out - 1);
      check_inputs_blocked("last cycle of reset");
      if (llr_if.tvalid || sinr_if.tvalid) fail("last cycle of reset: output TVALID high");
      if (dut.rst_n) fail("block out of reset before the second rising edge");
      @(posedge clk);
      if (!dut.rst_n) fail("block still in reset after the second rising edge");
    end
  join_none
endtask

// Send recompute packets, then wait for an open LLR packet
task automatic open_traffic(lgm_tb_rng rng, lgm_tb_collector llr_log, int first_tag, int packets);
  int beats_before = llr_log.beats.size();
  for (int index = 0; index < packets; index++) begin
    lgm_tb_packet packet = random_packet(rng, first_tag + index, MAX_TONES < 120 ? MAX_TONES : 120,
                                         2);
    packet.policy = PolicyRecompute;
    send_packet(packet);
  end
  for (int count = 0; count < 20000 && llr_log.beats.size() < beats_before + 10; count++) @(posedge clk);
  if (llr_log.beats.size() < beats_before + 10) fail("traffic: no LLR output within 20,000 cycles");
  else for (int count = 0; count < 2000 && llr_log.beats[$].last; count++) @(posedge clk);
endtask

// Hold the LLR sink until a beat waits
task automatic hold_llr_sink();
  int count = 0;
  llr_sink.ready_prob = 0;
  while (!(llr_if.tvalid && !llr_if.tready) && count < 4000) begin
    count++;
    @(posedge clk);
  end
  if (count >= 4000) fail("no LLR beat waits at the held sink");
endtask

// Both resets with an access in the first cycle after each, and requests that meet a soft reset
task automatic test_reset_edges();
  lgm_tb_rng rng = new(seed, "reset_edges");
  lgm_tb_collector llr_log = new(llr_sink.received);
  ru_mirror_t saved[NumRuTables];
  lgm_tb_packet fresh[$];
  longint unsigned first_out;
  longint unsigned written;
  logic [31:0] value;
  logic [31:0] before_count;
  bit error;

  setup_block();
  saved = ru_tables;
  set_backpressure(10, 70);
  soft_watch();
  fork
    llr_log.run();
  join_none

  // Stray beats and an APB read in the first cycle after rst_ni
  note("rst_ni in mid-traffic, stray beats and a read in the first cycle after");
  open_traffic(rng, llr_log, 0, 4);
  pulse_reset(first_out);
  fork
    begin
      longint unsigned taken;
      drive_from(data_if, stray_beat(0, 14), first_out, taken);
      note($sformatf("stray data beat taken %0d cycles after the reset ended", taken - first_out));
    end
    begin
      longint unsigned taken;
      drive_from(chest_if, stray_beat(1, 14), first_out, taken);
      note($sformatf("stray estimate beat taken %0d cycles after the reset ended",
                     taken - first_out));
    end
    read_first_in(RegId, first_out + 1, value);
  join
  if (value != IdValue) fail($sformatf("ID read 0x%08h in the first cycle after the reset", value));
  wait_cycles(80);
  apb.read_check(RegCntDataDropped, 32'h1, '1, "CNT_DATA_DROPPED after a stray beat in the first cycle");
  apb.read_check(RegCntChestDropped, 32'h1, '1,
                 "CNT_CHEST_DROPPED after a stray beat in the first cycle");
  apb.read_check(RegFlags, 32'(1) << FlagBeatDropped, 32'(1) << FlagBeatDropped,
                 "FLAGS.BEAT_DROPPED after stray beats in the first cycle");

  // A descriptor in the first cycle waits for ENABLE, and its beats wait with it
  note("rst_ni in mid-traffic, a descriptor and a write in the first cycle after");
  ru_tables = saved;
  for (int ru_table = 0; ru_table < NumRuTables; ru_table++) program_ru_table(ru_table, saved[ru_table]);
  apb.write_ok(RegCtrl, CtrlEnable);
  open_traffic(rng, llr_log, 0, 4);
  pulse_reset(first_out);
  fresh.delete();
  fresh.push_back(short_packet(rng, 6, table_cover(0), 0));
  drive_async(desc_if, fresh[0].desc_beat(), first_out);
  write_done_in(reg_ru_entry(0, 0), saved[0][0], first_out + 1);
  chest_src.push_all(fresh[0].chest);
  data_src.push_all(fresh[0].data);
  for (int ru_table = 0; ru_table < NumRuTables; ru_table++) program_ru_table(ru_table, saved[ru_table]);
  wait_cycles(20);
  if (chest_src.accepted.size() > 0 && chest_src.accepted[$].stamp >= first_out)
    fail("estimate beat taken while its descriptor waited for ENABLE");
  if (data_src.accepted.size() > 0 && data_src.accepted[$].stamp >= first_out)
    fail("data beat taken while its descriptor waited for ENABLE");
  apb.write_ok(RegCtrl, CtrlEnable);
  written = apb.last_done;
  wait_async("descriptor presented in the first cycle after the reset");
  note($sformatf("descriptor taken %0d cycles after the ENABLE write", async_taken - written));
  wait_tag_beats(llr_log, 6, fresh[0].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, fresh, "descriptor in the first cycle after rst_ni");
  apb.read_check(RegCntDataDropped, 32'h0, '1, "CNT_DATA_DROPPED after beats held for a descriptor");
  apb.read_check(RegCntChestDropped, 32'h0, '1,
                 "CNT_CHEST_DROPPED after beats held for a descriptor");

  // Restart a soft reset and write during it, then present a descriptor and a read after it
  note("soft reset restarted, writes in it, a descriptor and a read in the first cycle after");
  open_traffic(rng, llr_log, 0, 4);
  quiet_sources();
  soft_cycles.delete();
  written = cycle + 4;
  write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, written);
  write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, written + 2);
  write_done_in(RegLlrScale, 32'h0000_0180, written + 4);
  write_done_in(RegIllDerate, 32'h0000_0050, written + 6);
  fresh.delete();
  fresh.push_back(short_packet(rng, 4, table_cover(0), 0));
  fresh.push_back(short_packet(rng, 5, table_cover(1), 1));
  drive_async(desc_if, fresh[0].desc_beat(), written + 7);
  read_first_in(RegStatus, written + 8, value);
  if (value[2]) fail("STATUS.SOFT_RESET_BUSY set after the soft reset");
  apb.read_check(RegLlrScale, 32'h0000_0180, '1, "LLR_SCALE written during the soft reset");
  apb.read_check(RegIllDerate, 32'h0000_0050, '1, "ILL_DERATE written during the soft reset");
  wait_async("descriptor in the first cycle after the soft reset");
  check_soft_window(written + 1, written + 6, "restarted soft reset");
  note($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                 async_taken - (written + 7)));
  if (async_taken > written + 8)
    fail($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                   async_taken - (written + 7)));
  chest_src.push_all(fresh[0].chest);
  data_src.push_all(fresh[0].data);
  send_packet(fresh[1]);
  wait_tag_beats(llr_log, 5, fresh[1].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, fresh, "restarted soft reset");
  apb.write_ok(RegLlrScale, 32'h0000_0100);
  apb.write_ok(RegIllDerate, 32'h0000_0040);

  // Read during a soft reset, then a read and a descriptor in the first cycle after
  note("reads during a soft reset on an idle block");
  read_counter(RegCntPackets, before_count);
  soft_cycles.delete();
  written = cycle + 4;
  write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, written);
  read_first_in(RegStatus, written + 2, value);
  if (!value[2]) fail("STATUS.SOFT_RESET_BUSY clear during the soft reset");
  fresh.delete();
  fresh.push_back(short_packet(rng, 7, table_cover(0), 0));
  drive_async(desc_if, fresh[0].desc_beat(), written + 5);
  read_first_in(RegCntPackets, written + 5, value);
  if (value != before_count)
    fail($sformatf("CNT_PACKETS read %0d after the soft reset, %0d before", value, before_count));
  wait_async("descriptor in the first cycle after the soft reset");
  check_soft_window(written + 1, written + 4, "soft reset");
  note($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                 async_taken - (written + 5)));
  if (async_taken > written + 6)
    fail($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                   async_taken - (written + 5)));
  chest_src.push_all(fresh[0].chest);
  data_src.push_all(fresh[0].data);
  wait_tag_beats(llr_log, 7, fresh[0].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, fresh, "soft reset on an idle block");

  // Soft reset and flush in one write, with an LLR beat held
  note("SOFT_RESET and FLUSH in one write with the LLR sink held");
  apb.write_ok(RegFlags, 32'hffff_ffff);
  open_traffic(rng, llr_log, 8, 2);
  hold_llr_sink();
  desc_src.abandon();
  chest_src.abandon();
  data_src.abandon();
  while (!desc_src.idle()) @(posedge clk);
  soft_cycles.delete();
  written = cycle + 4;
  write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset | CtrlFlush, written);
  fresh.delete();
  fresh.push_back(short_packet(rng, 10, table_cover(0), 0));
  drive_async(desc_if, fresh[0].desc_beat(), written + 5);
  read_first_in(RegStatus, written + 6, value);
  note($sformatf("STATUS 0x%08h in the second cycle after the soft reset", value));
  if (value[1]) fail("STATUS.FLUSH_BUSY set after a soft reset written with the flush");
  wait_cycles(100);
  llr_sink.ready_prob = 70;
  wait_async("descriptor after the soft reset and flush");
  check_soft_window(written + 1, written + 4, "soft reset with flush");
  note($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                 async_taken - (written + 5)));
  if (async_taken > written + 6)
    fail($sformatf("descriptor presented in the first cycle after the soft reset and flush taken %0d cycles later",
                   async_taken - (written + 5)));
  chest_src.push_all(fresh[0].chest);
  data_src.push_all(fresh[0].data);
  wait_tag_beats(llr_log, 10, fresh[0].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, fresh, "soft reset with flush");
  apb.read(RegFlags, value, error);
  note($sformatf("FLAGS.FLUSH_DONE %0d after a flush written with a soft reset", value[FlagFlushDone]));

  // Soft reset while a flush waits for the held sink
  note("soft reset during a flush that waits for the held LLR sink");
  apb.write_ok(RegFlags, 32'hffff_ffff);
  open_traffic(rng, llr_log, 11, 2);
  hold_llr_sink();
  desc_src.abandon();
  chest_src.abandon();
  data_src.abandon();
  while (!desc_src.idle()) @(posedge clk);
  apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  wait_cycles(100);
  apb.read(RegStatus, value, error);
  if (!value[1]) fail("flush complete with the LLR sink held, so the soft reset meets no flush");
  soft_cycles.delete();
  written = cycle + 4;
  write_done_in(RegCtrl, CtrlEnable | CtrlSoftReset, written);
  fresh.delete();
  fresh.push_back(short_packet(rng, 13, table_cover(0), 0));
  drive_async(desc_if, fresh[0].desc_beat(), written + 5);
  read_first_in(RegStatus, written + 6, value);
  note($sformatf("STATUS 0x%08h in the second cycle after the soft reset", value));
  if (value[1]) fail("STATUS.FLUSH_BUSY still set after a soft reset during the flush");
  wait_cycles(100);
  llr_sink.ready_prob = 70;
  wait_async("descriptor after the soft reset during a flush");
  check_soft_window(written + 1, written + 4, "soft reset during a flush");
  note($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                 async_taken - (written + 5)));
  if (async_taken > written + 6)
    fail($sformatf("descriptor presented in the first cycle after the soft reset taken %0d cycles later",
                   async_taken - (written + 5)));
  chest_src.push_all(fresh[0].chest);
  data_src.push_all(fresh[0].data);
  wait_tag_beats(llr_log, 13, fresh[0].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, fresh, "soft reset during a flush");
  apb.read(RegFlags, value, error);
  note($sformatf("FLAGS.FLUSH_DONE %0d after a soft reset during a flush", value[FlagFlushDone]));
endtask

// One flush with a descriptor presented from a cycle near the write
task automatic flush_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, int offset, int anchor_tag,
                           int late_tag, bit second_write);
  lgm_tb_packet anchor = short_packet(rng, anchor_tag, MAX_TONES < 16 ? MAX_TONES : 16, 0);
  lgm_tb_packet late = short_packet(rng, late_tag, table_cover(0), 0);
  lgm_tb_packet clean[$];
  lgm_tb_beat found[$];
  int taken_data = 10;
  longint unsigned flush_write;
  longint unsigned busy_clear = 0;
  logic [31:0] chest_before;
  logic [31:0] data_before;
  logic [31:0] packets_before;
  bit flushed;

  note($sformatf("flush with a descriptor presented in cycle W + %0d, second FLUSH write %0d", offset,
                 second_write));
  read_counter(RegCntChestDropped, chest_before);
  read_counter(RegCntDataDropped, data_before);
  read_counter(RegCntPackets, packets_before);

  // Open the anchor packet with the LLR sink held
  anchor.symbols = 2;
  anchor.build(rng);
  llr_sink.ready_prob = 0;
  desc_src.push(anchor.desc_beat());
  chest_src.push_all(anchor.chest);
  for (int i = 0; i < taken_data; i++) data_src.push(anchor.data[i]);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(100);

  // Flush, and present the late descriptor from cycle W + offset
  flush_write = cycle + 8;
  drive_async(desc_if, late.desc_beat(), flush_write + longint'(offset));
  fork
    begin
      while (!dut.seq_csr_status.flush_busy) @(posedge clk);
      while (dut.seq_csr_status.flush_busy) @(posedge clk);
      busy_clear = cycle;
    end
  join_none
  write_done_in(RegCtrl, CtrlEnable | CtrlFlush, flush_write);
  if (second_write) write_done_in(RegCtrl, CtrlEnable | CtrlFlush, flush_write + 4);
  wait_until_ended(flush_write + 3);
  chest_src.push_all(late.chest);
  data_src.push_all(late.data);
  wait_cycles(200);
  llr_sink.ready_prob = 100;
  for (int count = 0; count < 400 && busy_clear == 0; count++) wait_cycles(50);
  if (busy_clear == 0) begin
    fail("flush: STATUS.FLUSH_BUSY still set 20,000 cycles after the write");
    return;
  end
  wait_async("late descriptor");
  flushed = async_taken <= flush_write + 1;
  note($sformatf("late descriptor taken in W + %0d, FLUSH_BUSY clear in W + %0d, flushed %0d",
                 longint'(async_taken) - longint'(flush_write), busy_clear - flush_write, flushed));
  if (!flushed) wait_tag_beats(llr_log, late_tag, late.data.size());
  while (!sources_idle()) @(posedge clk);
  wait_cycles(300);

  // Check where the descriptor landed
  if (offset == 1 && async_taken != flush_write + 1)
    fail($sformatf("descriptor presented in W + %0d was taken in W + %0d, so that boundary is not reached",
                   offset, longint'(async_taken) - longint'(flush_write)));
  if (!flushed && async_taken + 1 < busy_clear)
    fail($sformatf("descriptor taken in W + %0d, before FLUSH_BUSY cleared in W + %0d",
                   async_taken - flush_write, busy_clear - flush_write));

  // Check the anchor, the late packet and the counters
  void'(check_flushed(llr_log.beats, anchor, taken_data));
  apb.read_check(RegCntPackets, packets_before + 2, '1, "CNT_PACKETS after the flush");
  if (flushed) begin
    if (tag_beats(llr_log.beats, late_tag, found) != 0)
      fail($sformatf("flush: %0d beats of a flushed packet whose data came after W + 1",
                     found.size()));
    apb.read_check(RegCntChestDropped, chest_before + 32'(late.chest.size()), '1,
                   "CNT_CHEST_DROPPED for the flushed packet's estimates");
    apb.read_check(RegCntDataDropped, data_before + 32'(late.data.size()), '1,
                   "CNT_DATA_DROPPED for the flushed packet's data");
  end else begin
    clean.push_back(late);
    check_clean(llr_log.beats, clean, "packet taken after the flush");
    apb.read_check(RegCntChestDropped, chest_before, '1, "CNT_CHEST_DROPPED");
    apb.read_check(RegCntDataDropped, data_before, '1, "CNT_DATA_DROPPED");
  end
  apb.read_check(RegFlags, 32'(1) << FlagFlushDone, 32'(1) << FlagFlushDone, "FLAGS.FLUSH_DONE");
  apb.write_ok(RegFlags, 32'hffff_ffff);
endtask

// Descriptors at the edges of a flush, a repeated flush and a flush of an idle block
task automatic test_flush_boundary();
  lgm_tb_rng rng = new(seed, "flush_boundary");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_packet clean[$];
  logic [31:0] value;
  bit error;
  int count;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  flush_trial(rng, llr_log, 0, 1, 2, 0);
  flush_trial(rng, llr_log, 1, 3, 4, 0);
  flush_trial(rng, llr_log, 2, 5, 6, 1);

  // Flush with nothing in flight
  note("flush of an idle block");
  apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  value = 0;
  for (count = 0; count < 50 && !value[FlagFlushDone]; count++) apb.read(RegFlags, value, error);
  if (!value[FlagFlushDone]) fail("flush of an idle block: FLAGS.FLUSH_DONE not set");
  apb.read_check(RegStatus, StatusIdle, StatusIdle | StatusFlushBusy, "STATUS after the idle flush");
  clean.push_back(short_packet(rng, 7, table_cover(0), 0));
  send_packet(clean[0]);
  wait_tag_beats(llr_log, 7, clean[0].data.size());
  wait_cycles(200);
  check_clean(llr_log.beats, clean, "packet after the idle flush");
endtask

// Reuse binding against an RU table write, measured with every tone ill-conditioned
task automatic bind_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, int trial, int tones,
                          bit write, longint signed offset, ref longint signed to_taken,
                          output longint signed distance, output longint signed lead,
                          output bit reused);
  int ru_table = trial % 2;
  int tag = (2 * trial) % NumTags;
  lgm_tb_packet compute = short_packet(rng, tag, tones, ru_table);
  lgm_tb_packet reuse = short_packet(rng, tag + 1, tones, ru_table);
  lgm_tb_beat first_beat;
  logic [31:0] before_count;
  logic [31:0] after;
  logic [31:0] status;
  bit error;
  longint unsigned start;
  int count;

  compute.policy = PolicyShortDelay;
  compute.nw_code = 3;
  reuse.policy = PolicyShortDelay;
  reuse.nw_code = 3;
  compute.build(rng);
  reuse.build(rng);
  copy_channel(compute, reuse);
  read_counter(RegCntIllCond, before_count);

  // Compute a bank, then present the reuse packet's first estimate beat on an idle block
  send_packet(compute);
  desc_src.push(reuse.desc_beat());
  while (!sources_idle()) @(posedge clk);
  wait_tag_beats(llr_log, compute.tag, compute.data.size());
  count = 0;
  do begin
    apb.read(RegStatus, status, error);
    count++;
  end while (count < 200 && (status[9:8] == BankWriting || status[11:10] == BankWriting));
  wait_cycles(20);
  first_beat = reuse.chest.pop_front();
  start = cycle + 24;
  drive_async(chest_if, first_beat, start);
  if (write)
    write_done_in(reg_ru_entry(ru_table, 0), ru_tables[ru_table][0],
                  longint'(start) + (to_taken < 0 ? 0 : to_taken) + offset);
  wait_async("first estimate beat of the reuse packet");
  if (to_taken < 0) to_taken = longint'(async_taken - start);
  distance = write ? longint'(async_taken) - longint'(apb.last_done) : 1000;
  lead = write ? longint'(apb.last_done) - longint'(start) : 1000;
  chest_src.push_all(reuse.chest);
  reuse.chest.push_front(first_beat);
  data_src.push_all(reuse.data);
  wait_tag_beats(llr_log, reuse.tag, reuse.data.size());
  count = 0;
  do begin
    wait_cycles(20);
    apb.read(RegStatus, status, error);
    count++;
  end while (count < 200 && (status[9:8] == BankWriting || status[11:10] == BankWriting));
  read_counter(RegCntIllCond, after);
  if (after - before_count == 32'(tones)) reused = 1;
  else if (after - before_count == 32'(2 * tones)) reused = 0;
  else begin
    reused = 0;
    fail($sformatf("CNT_ILL_COND rose by %0d over two packets of %0d tones", after - before_count, tones));
  end
endtask

// Register writes that meet a descriptor handshake or a reuse packet's binding
task automatic test_snapshot_boundary();
  lgm_tb_rng rng = new(seed, "snapshot_boundary");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  int tones = 8;
  ru_mirror_t base;
  ru_mirror_t changed;
  lgm_tb_packet packets[$];
  lgm_tb_beat found[$];
  bit same_cycle[2] = '{0, 0};
  longint signed to_taken = -1;
  longint signed distance;
  bit reused;
  longint signed lead;
  longint signed keep_lead = 1000;
  longint signed leads[$];
  bit outcomes[$];
  bit seen_lose = 0;
  string outcome;
  int tag = 1;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  foreach (base[ru]) base[ru] = '0;
  base[0] = ru_entry(0, tones, streams, 4);
  changed = base;
  changed[0].bits_m1 = 4'd5;
  program_ru_table(0, base);
  program_ru_table(1, base);

  // Write an RU entry or LLR_SCALE around the cycle of a descriptor handshake
  note("RU entry and LLR_SCALE written around a descriptor handshake");
  for (int kind = 0; kind < 2; kind++) begin
    for (int offset = -2; offset <= 1; offset++) begin
      lgm_tb_packet packet;
      lgm_tb_packet clean[$];
      longint unsigned start;
      longint unsigned written;
      bit new_value;
      bit any_nonzero;
      string what;
      string outcome;
      packet = short_packet(rng, tag, tones, 0);
      start = cycle + 8;
      written = start + longint'(offset);
      any_nonzero = 0;
      drive_async(desc_if, packet.desc_beat(), start);
      if (kind == 0) write_done_in(reg_ru_entry(0, 0), changed[0], written);
      else write_done_in(RegLlrScale, 32'h0, written);
      wait_async("descriptor");
      new_value = written < async_taken;
      if (written == async_taken) same_cycle[kind] = 1;
      what = kind == 0 ? "RU entry" : "LLR_SCALE";
      outcome = new_value ? "sees the new value" : "keeps the old value";
      note($sformatf("%s written %0d cycles after the handshake, the packet %s", what,
                     longint'(written) - longint'(async_taken), outcome));
      chest_src.push_all(packet.chest);
      data_src.push_all(packet.data);
      wait_tag_beats(llr_log, tag, packet.data.size());
      wait_cycles(100);
      if (kind == 0) begin
        ru_tables[0] = new_value ? changed : base;
        clean.push_back(packet);
        check_clean(llr_log.beats, clean, $sformatf("RU entry write %0d cycles from the handshake",
                                                    longint'(written) - longint'(async_taken)));
        program_ru_table(0, base);
      end else begin
        void'(tag_beats(llr_log.beats, tag, found));
        foreach (found[i]) if (found[i].data[LlrDataW-1:0] != 0) any_nonzero = 1;
        if (new_value && any_nonzero)
          fail($sformatf("LLR_SCALE 0 written %0d cycles before the handshake, LLRs not zero",
                         longint'(async_taken) - longint'(written)));
        if (!new_value && !any_nonzero)
          fail($sformatf("LLR_SCALE 0 written %0d cycles after the handshake, every LLR zero",
                         longint'(written) - longint'(async_taken)));
        apb.write_ok(RegLlrScale, 32'h0000_0100);
      end
      tag = tag % (NumTags - 1) + 1;
    end
    if (!same_cycle[kind])
      fail($sformatf("no write of kind %0d (0 RU entry, 1 LLR_SCALE) completed in the cycle of the handshake",
                   kind));
  end

  // Write the RU table around the binding of a reuse packet
  note("RU table written around the binding of a reuse packet");
  apb.write_ok(RegPivotLimit, 32'h0);
  bind_trial(rng, llr_log, 0, tones, 0, 0, to_taken, distance, lead, reused);
  outcome = reused ? "reused" : "computed";
  note($sformatf("reuse packet without a write: first estimate beat taken %0d cycles after it was presented, %s",
                 to_taken, outcome));
  if (!reused) fail("reuse packet computed its own weights with no table write");
  for (int trial = 1; trial <= 8; trial++) begin
    longint signed offset;
    longint signed expected;
    offset = -13 + trial;
    bind_trial(rng, llr_log, trial, tones, 1, offset, to_taken, distance, lead, reused);
    outcome = reused ? "reused" : "computed";
    note($sformatf("table write completed %0d cycles after the beat was presented and %0d before it was taken: %s",
                   lead, distance, outcome));
    leads.push_back(lead);
    outcomes.push_back(reused);
    if (distance == 8 && reused) keep_lead = lead;
    if (reused != (distance <= 8))
      fail($sformatf("table write %0d cycles before the first estimate beat: the packet %s, expected the other",
                     distance, outcome));

    // Expect a write in cycles P - 3 to P - 1 to hold the compute job back to cycle W + 4
    expected = lead < 0 && lead > -4 ? lead + 4 + to_taken : to_taken;
    if (lead + distance != expected)
      fail($sformatf("table write from P %0d: first estimate beat taken in P + %0d, expected P + %0d",
                     lead, lead + distance, expected));
  end

  // Require the write in the binding cycle and the write one cycle earlier
  foreach (leads[i]) if (keep_lead != 1000 && leads[i] == keep_lead - 1 && !outcomes[i]) seen_lose = 1;
  if (keep_lead == 1000) fail("no write completed 8 cycles before a reused packet's first estimate beat");
  else if (!seen_lose) fail("no write completed one cycle before the binding of a reuse packet");
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
endtask
