// Directed test of intake around CTRL.ENABLE

localparam int StrayTag = 15;

function automatic string cycle_name(string base, longint signed offset);
  if (offset < 0) return $sformatf("%s - %0d", base, -offset);
  return $sformatf("%s + %0d", base, offset);
endfunction

// Take the next packet tag, keeping StrayTag for beats of no packet
function automatic int next_tag(ref int tag);
  int value = tag % StrayTag;
  tag++;
  return value;
endfunction

// Fail when a beat of a packet accepted in cycle H is taken before H + 4
function automatic void check_from_intake(lgm_tb_beat beat, longint unsigned accepted, string what);
  note($sformatf("enable: %s presented in %s, taken in %s", what,
                 cycle_name("H", longint'(beat.presented) - longint'(accepted)),
                 cycle_name("H", longint'(beat.stamp) - longint'(accepted))));
  if (beat.stamp < accepted + 4)
    fail($sformatf("enable: %s taken in %s of its descriptor's acceptance", what,
                   cycle_name("H", longint'(beat.stamp) - longint'(accepted))));
endfunction

// Queue the beats of a packet that were not presented yet
task automatic send_unsent(lgm_tb_packet packet);
  foreach (packet.chest[beat]) if (packet.chest[beat].presented == 0) chest_src.push(packet.chest[beat]);
  foreach (packet.data[beat]) if (packet.data[beat].presented == 0) data_src.push(packet.data[beat]);
endtask

// Wait for packets to leave and check that they leave clean
task automatic finish_packets(lgm_tb_collector llr_log, lgm_tb_packet packets[$], int first, string what);
  foreach (packets[i])
    for (int count = 0; count < 4000 && beats_since(llr_log.beats, first, packets[i].tag) < packets[i].data.size();
         count++)
      wait_cycles(10);
  for (int count = 0; count < 20000 && !sources_idle(); count++) @(posedge clk);
  wait_cycles(100);
  check_fresh(llr_log.beats, first, packets, what);
endtask

// Stray beats with ENABLE clear, dropped alone and beside a waiting descriptor
task automatic enable_stray(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag);
  lgm_tb_packet packet = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet packets[$];
  lgm_tb_beat desc = packet.desc_beat();
  lgm_tb_beat stray_chest = stray_beat(1, StrayTag);
  lgm_tb_beat stray_data = stray_beat(0, StrayTag);
  lgm_tb_beat late_data = stray_beat(0, StrayTag);
  logic [31:0] chest_before;
  logic [31:0] data_before;
  longint unsigned enabled;
  int first = llr_log.beats.size();

  note("enable: stray beats with ENABLE clear");
  apb.write_ok(RegCtrl, 32'h0);
  read_counter(RegCntChestDropped, chest_before);
  read_counter(RegCntDataDropped, data_before);

  // Expect a stray beat dropped while no descriptor waits
  present_beat(chest_if, stray_chest, cycle + 2);
  present_beat(data_if, stray_data, cycle + 2);
  wait_taken(stray_chest, 200, "enable: stray estimate beat with no descriptor waiting");
  wait_taken(stray_data, 200, "enable: stray data beat with no descriptor waiting");
  wait_cycles(10);
  apb.read_check(RegCntChestDropped, chest_before + 1, '1, "CNT_CHEST_DROPPED, stray beat with ENABLE clear");
  apb.read_check(RegCntDataDropped, data_before + 1, '1, "CNT_DATA_DROPPED, stray beat with ENABLE clear");

  // Present a descriptor, its first estimate beat and a stray data beat. The estimate beat must
  // wait with its descriptor, and the stray beat, whose tag no descriptor carries, is dropped.
  present_beat(desc_if, desc, cycle + 2);
  present_beat(chest_if, packet.chest[0], cycle + 4);
  present_beat(data_if, late_data, cycle + 4);
  wait_cycles(300);
  if (desc.stamp != 0) fail($sformatf("enable: descriptor taken in cycle %0d with ENABLE clear", desc.stamp));
  if (packet.chest[0].stamp != 0)
    fail($sformatf("enable: estimate beat of a waiting descriptor taken in cycle %0d", packet.chest[0].stamp));
  if (late_data.stamp == 0) fail("enable: stray data beat held behind a descriptor of another tag");
  apb.read_check(RegCntChestDropped, chest_before + 1, '1, "CNT_CHEST_DROPPED, beat held with its descriptor");
  apb.read_check(RegCntDataDropped, data_before + 2, '1, "CNT_DATA_DROPPED, stray beat beside a descriptor");

  // Set ENABLE, so that the descriptor is taken in W + 1
  apb.write_ok(RegCtrl, CtrlEnable);
  enabled = apb.last_done;
  wait_taken(desc, 200, "enable: waiting descriptor after ENABLE was set");
  note($sformatf("enable: waiting descriptor taken in %s", cycle_name("W", longint'(desc.stamp) - longint'(enabled))));
  if (desc.stamp != enabled + 1)
    fail($sformatf("enable: waiting descriptor taken in %s of the write that sets ENABLE",
                   cycle_name("W", longint'(desc.stamp) - longint'(enabled))));

  // Send the rest
  present_beat(data_if, packet.data[0], cycle + 1);
  wait_taken(packet.data[0], 200, "enable: first data beat");
  wait_taken(packet.chest[0], 200, "enable: first estimate beat");
  check_from_intake(packet.chest[0], desc.stamp, "first estimate beat");
  check_from_intake(packet.data[0], desc.stamp, "first data beat");
  send_unsent(packet);
  packets.push_back(packet);
  finish_packets(llr_log, packets, first, "packet whose descriptor waited with stray beats");
  apb.read_check(RegCntChestDropped, chest_before + 1, '1, "CNT_CHEST_DROPPED after the stray beats");
  apb.read_check(RegCntDataDropped, data_before + 2, '1, "CNT_DATA_DROPPED after the stray beats");
endtask

// Clear ENABLE in the cycle of a packet boundary, then check what drains and what waits
task automatic enable_boundary(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag, input int where);
  string names[3] = '{"estimate TLAST", "data TLAST", "last LLR beat"};
  lgm_tb_packet running = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet next = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet packets[$];
  lgm_tb_beat desc = next.desc_beat();
  lgm_tb_beat boundary;
  logic [31:0] chest_before;
  logic [31:0] data_before;
  longint unsigned written;
  longint unsigned enabled;
  int base = llr_taken[running.tag];
  int first = llr_log.beats.size();
  int next_first;

  note($sformatf("enable: cleared in the cycle of the %s of tag %0d", names[where], running.tag));
  read_counter(RegCntChestDropped, chest_before);
  read_counter(RegCntDataDropped, data_before);
  running.symbols = 2;
  running.build(rng);

  // Send the running packet up to its boundary
  desc_src.push(running.desc_beat());
  for (int i = 0; i < running.chest.size() - (where == 0); i++) chest_src.push(running.chest[i]);
  for (int i = 0; i < running.data.size() - (where == 1); i++) data_src.push(running.data[i]);
  if (where == 2) llr_sink.ready_prob = 0;
  for (int count = 0; count < 20000 && !sources_idle(); count++) @(posedge clk);
  if (!sources_idle()) fail("enable: the running packet's beats not all taken within 20,000 cycles");
  if (where == 2) begin
    wait_cycles(200);
    llr_take(running.tag, base + running.data.size() - 1);
    llr_sink.ready_prob = 0;
    wait_cycles(20);
  end else wait_cycles(20);

  // Plan the boundary handshake and the write in one cycle
  written = cycle + 6;
  if (where == 0) begin
    boundary = running.chest[$];
    present_beat(chest_if, boundary, written);
  end else if (where == 1) begin
    boundary = running.data[$];
    present_beat(data_if, boundary, written);
  end
  if (where == 2) fork llr_ready_in(written); join_none
  write_done_in(RegCtrl, 32'h0, written);
  present_beat(desc_if, desc, written + 1);
  if (where == 2) begin
    wait_cycles(2);
    llr_sink.ready_prob = 100;
    note($sformatf("enable: last LLR beat of tag %0d presented from %s, taken in %s", running.tag,
                   cycle_name("W", longint'(llr_last_shown[running.tag]) - longint'(written)),
                   cycle_name("W", longint'(llr_log.beats[$].stamp) - longint'(written))));
  end else begin
    wait_taken(boundary, 200, {"enable: ", names[where]});
    note($sformatf("enable: %s of tag %0d taken in %s", names[where], running.tag,
                   cycle_name("W", longint'(boundary.stamp) - longint'(written))));
  end

  // Present the next packet's first beats as soon as both streams are free
  for (int count = 0; count < 20000 && !sources_idle(); count++) @(posedge clk);
  if (!sources_idle()) fail("enable: the running packet's beats not all taken within 20,000 cycles");
  present_beat(chest_if, next.chest[0], cycle + 1);
  present_beat(data_if, next.data[0], cycle + 1);

  // Expect the running packet to drain and the next one to wait with its beats
  wait_llr_count(running.tag, base + running.data.size());
  wait_cycles(300);
  packets.push_back(running);
  check_fresh(llr_log.beats, first, packets, $sformatf("packet drained after ENABLE cleared at its %s", names[where]));
  if (desc.stamp != 0) fail($sformatf("enable: descriptor taken in %s with ENABLE clear", cycle_name("W", longint'(desc.stamp) - longint'(written))));
  if (next.chest[0].stamp != 0 || next.data[0].stamp != 0)
    fail("enable: a beat of the waiting descriptor taken with ENABLE clear");
  if (!(chest_if.tvalid && !chest_if.tready) || !(data_if.tvalid && !data_if.tready))
    fail("enable: the first beats of the waiting descriptor are not held");
  apb.read_check(RegStatus, StatusIdle, StatusIdle, "STATUS.IDLE after the packet drained");
  apb.read_check(RegCntChestDropped, chest_before, '1, "CNT_CHEST_DROPPED with ENABLE clear");
  apb.read_check(RegCntDataDropped, data_before, '1, "CNT_DATA_DROPPED with ENABLE clear");

  // Set ENABLE and let the next packet through
  next_first = llr_log.beats.size();
  apb.write_ok(RegCtrl, CtrlEnable);
  enabled = apb.last_done;
  wait_taken(desc, 200, "enable: descriptor held at the boundary");
  if (desc.stamp != enabled + 1)
    fail($sformatf("enable: held descriptor taken in %s of the write that sets ENABLE",
                   cycle_name("W", longint'(desc.stamp) - longint'(enabled))));
  wait_taken(next.chest[0], 200, "enable: first estimate beat of the held packet");
  wait_taken(next.data[0], 200, "enable: first data beat of the held packet");
  check_from_intake(next.chest[0], desc.stamp, "first estimate beat");
  check_from_intake(next.data[0], desc.stamp, "first data beat");
  send_unsent(next);
  packets.delete();
  packets.push_back(next);
  finish_packets(llr_log, packets, next_first, $sformatf("packet held at the %s", names[where]));
endtask

// Set ENABLE again a few cycles after the write that cleared it took a descriptor
task automatic enable_regap(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag, input int gap);
  lgm_tb_packet taken = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet held = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet packets[$];
  lgm_tb_beat taken_desc = taken.desc_beat();
  lgm_tb_beat held_desc = held.desc_beat();
  longint unsigned cleared = cycle + 10;
  longint unsigned enabled = cleared + longint'(gap);
  bit exempt;
  int first = llr_log.beats.size();

  // Clear in Wc with a descriptor presented there, and set in Wc + gap with the next one waiting
  present_beat(desc_if, taken_desc, cleared);
  present_beat(desc_if, held_desc, cleared + 1);
  write_done_in(RegCtrl, 32'h0, cleared);
  write_done_in(RegCtrl, CtrlEnable, enabled);
  wait_taken(held_desc, 200, "enable: descriptor waiting across a short ENABLE gap");
  if (taken_desc.stamp != cleared)
    fail($sformatf("enable: descriptor presented in the cycle of the clearing write taken in %s",
                   cycle_name("W", longint'(taken_desc.stamp) - longint'(cleared))));
  exempt = taken_desc.stamp + 2 >= enabled;
  note($sformatf("enable: ENABLE clear for %0d cycles after a descriptor taken in %s, the next taken in %s",
                 gap, cycle_name("W", longint'(taken_desc.stamp) - longint'(enabled)),
                 cycle_name("W", longint'(held_desc.stamp) - longint'(enabled))));
  if (held_desc.stamp <= enabled)
    fail($sformatf("enable: descriptor taken in %s of the write that sets ENABLE",
                   cycle_name("W", longint'(held_desc.stamp) - longint'(enabled))));
  else if (!exempt && held_desc.stamp != enabled + 1)
    fail($sformatf("enable: descriptor taken in %s of the write that sets ENABLE, three or more cycles after the last intake",
                   cycle_name("W", longint'(held_desc.stamp) - longint'(enabled))));
  send_unsent(taken);
  send_unsent(held);
  packets.push_back(taken);
  packets.push_back(held);
  finish_packets(llr_log, packets, first, $sformatf("packets around an ENABLE gap of %0d cycles", gap));
endtask

// Set ENABLE while four packets are in flight
task automatic enable_four_in_flight(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag);
  lgm_tb_packet packets[$];
  lgm_tb_packet fifth;
  lgm_tb_beat desc;
  longint unsigned enabled;
  longint unsigned leave;
  longint unsigned shown_before;
  int base[$];
  int first = llr_log.beats.size();

  note("enable: set with four packets in flight");
  llr_sink.ready_prob = 0;
  for (int i = 0; i < 4; i++) begin
    packets.push_back(short_packet(rng, next_tag(tag), table_cover(0), 0));
    base.push_back(llr_taken[packets[i].tag]);
    send_packet(packets[i]);
  end
  fifth = short_packet(rng, next_tag(tag), table_cover(0), 0);
  desc = fifth.desc_beat();
  for (int count = 0; count < 4000 && !desc_src.idle(); count++) @(posedge clk);
  if (!desc_src.idle()) fail("enable: four descriptors not accepted with the sink held");
  wait_cycles(300);

  // Present the fifth with ENABLE clear, then set ENABLE
  apb.write_ok(RegCtrl, 32'h0);
  present_beat(desc_if, desc, cycle + 2);
  wait_cycles(20);
  apb.write_ok(RegCtrl, CtrlEnable);
  enabled = apb.last_done;
  wait_cycles(100);
  if (desc.stamp != 0)
    fail($sformatf("enable: descriptor taken in %s of the ENABLE write with four packets in flight",
                   cycle_name("W", longint'(desc.stamp) - longint'(enabled))));

  // Let the oldest packet's last beat be presented
  shown_before = llr_last_shown[packets[0].tag];
  llr_take(packets[0].tag, base[0] + packets[0].data.size() - 1);
  llr_sink.ready_prob = 0;
  wait_cycles(40);
  leave = llr_last_shown[packets[0].tag];
  if (leave == shown_before) fail("enable: the oldest packet's last beat not presented");
  else if (desc.stamp == 0) fail("enable: fifth descriptor not taken 40 cycles after the oldest packet left");
  else begin
    note($sformatf("enable: fifth descriptor taken in %s of the oldest packet",
                   offset_name(longint'(desc.stamp) - longint'(leave))));
    if (desc.stamp <= leave)
      fail($sformatf("enable: fifth descriptor taken in %s, with four packets in flight",
                     offset_name(longint'(desc.stamp) - longint'(leave))));
  end
  llr_sink.ready_prob = 100;
  send_unsent(fifth);
  packets.push_back(fifth);
  finish_packets(llr_log, packets, first, "four packets in flight and the fifth");
endtask

// Set ENABLE while a flush waits for the held LLR sink
task automatic enable_during_flush(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag);
  lgm_tb_packet anchor = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet late = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet packets[$];
  lgm_tb_beat desc = late.desc_beat();
  longint unsigned flushed;
  longint unsigned enabled;
  longint unsigned busy_clear = 0;
  lgm_tb_beat anchor_beats[$];
  int anchor_first = llr_log.beats.size();
  int first;

  note("enable: set during a flush");
  anchor.symbols = 3;
  anchor.build(rng);
  llr_sink.ready_prob = 0;
  send_packet(anchor);
  while (!sources_idle()) @(posedge clk);
  hold_llr_sink();
  apb.write_ok(RegFlags, 32'hffff_ffff);

  // Flush with ENABLE clear and a descriptor waiting, then set ENABLE while the flush is busy
  apb.write_ok(RegCtrl, 32'h0);
  present_beat(desc_if, desc, cycle + 2);
  fork
    begin
      while (!dut.seq_csr_status.flush_busy) @(posedge clk);
      while (dut.seq_csr_status.flush_busy) @(posedge clk);
      busy_clear = cycle;
    end
  join_none
  apb.write_ok(RegCtrl, CtrlFlush);
  flushed = apb.last_done;
  wait_cycles(4);
  apb.write_ok(RegCtrl, CtrlEnable);
  enabled = apb.last_done;
  if (!dut.seq_csr_status.flush_busy) fail("enable: the flush ended before ENABLE was set");
  wait_cycles(100);
  if (desc.stamp != 0)
    fail($sformatf("enable: descriptor taken in %s of the ENABLE write during a flush",
                   cycle_name("W", longint'(desc.stamp) - longint'(enabled))));

  // Release the sink and expect the descriptor once FLUSH_BUSY clears
  llr_sink.ready_prob = 100;
  for (int count = 0; count < 400 && busy_clear == 0; count++) wait_cycles(50);
  if (busy_clear == 0) fail("enable: STATUS.FLUSH_BUSY still set 20,000 cycles after the flush");
  wait_taken(desc, 200, "enable: descriptor waiting for the flush");
  note($sformatf("enable: flush written in %s, FLUSH_BUSY clear in %s, descriptor taken in %s",
                 cycle_name("W", longint'(flushed) - longint'(enabled)),
                 cycle_name("W", longint'(busy_clear) - longint'(enabled)),
                 cycle_name("W", longint'(desc.stamp) - longint'(enabled))));
  if (desc.stamp + 1 < busy_clear)
    fail($sformatf("enable: descriptor taken in %s, before FLUSH_BUSY cleared in %s",
                   cycle_name("W", longint'(desc.stamp) - longint'(enabled)),
                   cycle_name("W", longint'(busy_clear) - longint'(enabled))));
  wait_cycles(100);
  anchor_beats = llr_log.beats[anchor_first:$];
  void'(check_flushed(anchor_beats, anchor, anchor.data.size()));
  apb.read_check(RegFlags, 32'(1) << FlagFlushDone, 32'(1) << FlagFlushDone, "FLAGS.FLUSH_DONE");
  apb.write_ok(RegFlags, 32'hffff_ffff);
  first = llr_log.beats.size();
  send_unsent(late);
  packets.push_back(late);
  finish_packets(llr_log, packets, first, "packet that waited for the flush");
endtask

// Set ENABLE in the write that starts a soft reset
task automatic enable_soft_reset(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag);
  lgm_tb_packet packet = short_packet(rng, next_tag(tag), table_cover(0), 0);
  lgm_tb_packet packets[$];
  lgm_tb_beat desc = packet.desc_beat();
  longint unsigned written;
  int first = llr_log.beats.size();

  note("enable: set with a soft reset");
  apb.write_ok(RegCtrl, 32'h0);
  present_beat(desc_if, desc, cycle + 2);
  wait_cycles(20);
  if (desc.stamp != 0) fail("enable: descriptor taken with ENABLE clear");
  apb.write_ok(RegCtrl, CtrlEnable | CtrlSoftReset);
  written = apb.last_done;
  wait_taken(desc, 200, "enable: descriptor waiting for the soft reset");
  note($sformatf("enable: ENABLE and SOFT_RESET written in W, descriptor taken in %s",
                 cycle_name("W", longint'(desc.stamp) - longint'(written))));
  if (desc.stamp <= written + 4)
    fail($sformatf("enable: descriptor taken in %s, inside the soft reset of cycles W + 1 to W + 4",
                   cycle_name("W", longint'(desc.stamp) - longint'(written))));
  send_unsent(packet);
  packets.push_back(packet);
  finish_packets(llr_log, packets, first, "packet that waited for the soft reset");
endtask

// What waits and what drains when CTRL.ENABLE is cleared and set
task automatic test_enable_waits();
  lgm_tb_rng rng = new(seed, "enable_waits");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int tag = 1;

  setup_block();
  set_backpressure(0, 100);
  soft_watch();
  fork
    llr_log.run();
  join_none
  apb.write_ok(RegFlags, 32'hffff_ffff);

  enable_stray(rng, llr_log, tag);
  for (int where = 0; where < 3; where++) enable_boundary(rng, llr_log, tag, where);
  for (int gap = 2; gap <= 4; gap++) enable_regap(rng, llr_log, tag, gap);
  enable_four_in_flight(rng, llr_log, tag);
  enable_during_flush(rng, llr_log, tag);
  enable_soft_reset(rng, llr_log, tag);
endtask
