// Leftover beats behind a waiting descriptor

// Longest wait for the setup and for a held-back beat to be taken
localparam int HoldWaitLimit = 20000;
localparam int HoldSteady = 8;

// Count the packets in flight as the invariant checker follows them at the ports
function automatic int packets_in_flight();
  int count = 0;
  for (int number = 0; number < u_invariants.serial; number++)
    if (u_invariants.leave_of(number) == -1) count++;
  return count;
endfunction

function automatic bit fifth_waits();
  return desc_if.tvalid && !desc_if.tready && packets_in_flight() == 4;
endfunction

function automatic string beat_name(lgm_tb_source source, lgm_tb_beat beat);
  return $sformatf(
      "%s beat of tag %0d tone %0d", source.name, beat.user[source.tag_lsb+:4], beat.user[11:0]
  );
endfunction

// Wait until a descriptor waits behind four packets in flight and return it, or null
task automatic wait_fifth(string what, output lgm_tb_beat waiting);
  logic [31:0] status;
  bit error;
  int waited;
  int steady = 0;
  waiting = null;

  // Ask for HoldSteady cycles in a row, so that the descriptor waits for the four-packet limit
  // and not only for the cycles between two handshakes
  after_edge();
  for (waited = 0; waited < HoldWaitLimit && steady < HoldSteady; waited++) begin
    steady = fifth_waits() && (steady == 0 || desc_src.started[$] == waiting) ? steady + 1 : 0;
    if (steady == 1) waiting = desc_src.started[$];
    after_edge();
  end
  if (steady < HoldSteady) begin
    waiting = null;
    fail($sformatf(
         "hold: no descriptor waited behind four packets in flight within %0d cycles, so the %s was never presented in that state",
         HoldWaitLimit, what));
    return;
  end
  apb.read(RegStatus, status, error);
  note($sformatf(
       "hold: descriptor of tag %0d waits behind four packets in flight, STATUS 0x%03h (contexts %0d)",
       waiting.data[126:123], status, status[6:4]));
endtask

// Present a held-back beat while the descriptor waits. A beat of another tag must be dropped before
// that descriptor is taken, and one of its tag must wait until four cycles after it.
task automatic present_held(lgm_tb_source source, lgm_tb_beat beat, lgm_tb_beat waiting);
  int tag = int'(beat.user[source.tag_lsb+:4]);
  int waiting_tag = int'(waiting.data[126:123]);
  logic [31:0] status;
  bit error;
  int waited;

  // Release the source and check the state in the beat's first cycle
  source.limit = -1;
  for (waited = 0; waited < HoldWaitLimit && !(beat.presented != 0 && source.vif.tvalid); waited++)
    after_edge();
  if (waited >= HoldWaitLimit) begin
    fail($sformatf("hold: the %s was not presented within %0d cycles", beat_name(source, beat), HoldWaitLimit));
    return;
  end
  if (!fifth_waits() || desc_src.started[$] != waiting)
    fail($sformatf(
         "hold: the %s was first presented with descriptor TVALID %0b TREADY %0b and %0d packets in flight, not behind the waiting descriptor of tag %0d",
         beat_name(source, beat), desc_if.tvalid, desc_if.tready, packets_in_flight(), waiting_tag));
  else
    note($sformatf("hold: %s presented while the descriptor of tag %0d waits behind four packets in flight",
                   beat_name(source, beat), waiting_tag));

  // Fail at once on a beat that is never taken, because nothing else can move
  for (waited = 0; waited < HoldWaitLimit && beat.stamp == 0; waited++) @(posedge clk);
  if (beat.stamp == 0) begin
    string state = "no descriptor presented";
    if (desc_if.tvalid)
      state = $sformatf("the descriptor of tag %0d waiting", desc_src.started[$].data[126:123]);
    apb.read(RegStatus, status, error);
    fail($sformatf("hold: the %s still waits with TREADY low %0d cycles after it was presented, with %s, STATUS 0x%03h",
                   beat_name(source, beat), HoldWaitLimit, state, status));
    finish_run();
  end
  note($sformatf("hold: %s taken %0d cycles after it was presented, descriptor taken in cycle %0d",
                 beat_name(source, beat), beat.stamp - beat.presented, waiting.stamp));
  if (tag != waiting_tag && waiting.stamp != 0 && waiting.stamp <= beat.stamp)
    fail($sformatf("hold: the %s was held until the descriptor of tag %0d was taken in cycle %0d",
                   beat_name(source, beat), waiting_tag, waiting.stamp));
  if (tag == waiting_tag && (waiting.stamp == 0 || beat.stamp < waiting.stamp + 4))
    fail($sformatf("hold: the %s was taken in cycle %0d, before cycle H + 4 of its descriptor (H %0d)",
                   beat_name(source, beat), beat.stamp, waiting.stamp));
endtask

// Hold back a case's beats until a descriptor waits behind four packets in flight
task automatic hold_back(lgm_tb_source source, beat_queue_t beats, int first);
  lgm_tb_beat waiting;
  wait_fifth(beat_name(source, beats[first]), waiting);
  if (waiting == null) source.limit = -1;
  else present_held(source, beats[first], waiting);
endtask

task automatic hold_setup(lgm_tb_case test_case);
  if (test_case.meta.exists("hold_chest_beat")) begin
    int first = test_case.meta_int("hold_chest_beat", 0);
    chest_src.limit = first;
    fork
      hold_back(chest_src, test_case.chest, first);
    join_none
  end
  if (test_case.meta.exists("hold_data_beat")) begin
    int first = test_case.meta_int("hold_data_beat", 0);
    data_src.limit = first;
    fork
      hold_back(data_src, test_case.data, first);
    join_none
  end
endtask

// Flush ten queued packets once the first takes an estimate beat, with the upstream still sending
task automatic test_flush_leftover();
  lgm_tb_rng rng = new(seed, "flush_leftover");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_order_checker order = new(llr_sink.received);
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  int flushed_tags = 4;
  ru_mirror_t ru_table;
  lgm_tb_packet packets[$];
  lgm_tb_beat waiting;
  longint unsigned write_cycle = 0;
  longint unsigned busy_clear = 0;
  int tones_left[$];
  int chest_leftover = 0;
  int data_leftover = 0;
  int flushed = 0;
  int waited;
  logic [31:0] erasures_before;
  logic [31:0] chest_dropped_before;
  logic [31:0] data_dropped_before;

  // Enable the block with one RU of 8 tones
  apb.write_ok(RegCtrl, CtrlEnable);
  foreach (ru_table[ru]) ru_table[ru] = '0;
  ru_table[0] = ru_entry(0, 8, streams, 2);
  program_ru_table(0, ru_table);
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  read_counter(reg_erasures(ReasonFlush), erasures_before);
  read_counter(RegCntChestDropped, chest_dropped_before);
  read_counter(RegCntDataDropped, data_dropped_before);

  // Queue ten recompute packets, with only the first estimate beat let through
  for (int tag = 0; tag < 10; tag++) begin
    lgm_tb_packet packet = new(tag, 8);
    packet.chain_mask = all_chains();
    packet.build(rng);
    packets.push_back(packet);
    if (tag >= flushed_tags)
      packet.expect_clean(ru_tables[0], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
  end
  chest_src.limit = chest_src.started.size() + 1;
  foreach (packets[i]) send_packet(packets[i]);
  note("queued ten packets of 8 tones");

  // Flush once packet 0 has taken its first estimate beat
  for (waited = 0; waited < HoldWaitLimit && packets[0].chest[0].stamp == 0; waited++) @(posedge clk);
  if (packets[0].chest[0].stamp == 0) begin
    fail("flush_leftover: the first estimate beat of tag 0 was never taken");
    return;
  end
  fork
    begin
      do
        @(posedge clk);
      while (!(apb_if.psel && apb_if.penable && apb_if.pready && apb_if.pwrite
               && apb_if.paddr == RegCtrl));
      write_cycle = cycle;
      while (!dut.seq_csr_status.flush_busy) @(posedge clk);
      while (dut.seq_csr_status.flush_busy) @(posedge clk);
      busy_clear = cycle;
    end
  join_none
  note($sformatf(
       "writing CTRL.FLUSH with %0d descriptors taken, the first estimate beat taken in cycle %0d",
       desc_src.accepted.size(), packets[0].chest[0].stamp));
  apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  for (waited = 0; waited < HoldWaitLimit && busy_clear == 0; waited++) @(posedge clk);
  if (busy_clear == 0) begin
    fail($sformatf("flush_leftover: STATUS.FLUSH_BUSY still set %0d cycles after the flush", HoldWaitLimit));
    finish_run();
  end
  note($sformatf("flush written in cycle %0d, complete in cycle %0d", write_cycle, busy_clear));

  // Check that exactly the first four packets were flushed
  // Allow one cycle, because the watcher and the source sample the clock edge in either order.
  if (desc_src.accepted.size() < flushed_tags)
    fail($sformatf("flush_leftover: %0d descriptors taken by the flush, expected %0d", desc_src.accepted.size(),
                   flushed_tags));
  else if (desc_src.accepted.size() > flushed_tags && desc_src.accepted[flushed_tags].stamp <= write_cycle + 1)
    fail("flush_leftover: a fifth packet was taken by the flush, so the setup did not arise");
  foreach (desc_src.accepted[i])
    if (desc_src.accepted[i].stamp > write_cycle + 1 && desc_src.accepted[i].stamp + 1 < busy_clear)
      fail($sformatf("flush_leftover: descriptor of tag %0d taken during the flush, in cycle %0d",
                     desc_src.accepted[i].data[126:123], desc_src.accepted[i].stamp));

  // Present the flushed packets' next estimate beats behind four new packets in flight
  wait_fifth("flushed packet's next estimate beat", waiting);
  if (waiting == null) chest_src.limit = -1;
  else begin
    if (int'(waiting.data[126:123]) != flushed_tags + 4)
      fail($sformatf("flush_leftover: descriptor of tag %0d waits, expected tag %0d",
                     waiting.data[126:123], flushed_tags + 4));
    present_held(chest_src, packets[0].chest[1], waiting);
  end

  // Drain the packets after the flush
  for (waited = 0; waited < 100 && !(sources_idle() && packets[9].data[$].stamp != 0
                                     && llr_log.beats.size() > 0 && llr_log.beats[$].last
                                     && int'(llr_tag(llr_log.beats[$].user)) == 9); waited++)
    wait_cycles(200);
  if (waited >= 100) fail("flush_leftover: the packets after the flush did not drain in 20,000 cycles");
  wait_cycles(500);

  // Count the leftover beats, which must all be taken, those of the estimates before the waiting descriptor
  for (int i = 0; i < flushed_tags; i++) begin
    int left = 0;
    foreach (llr_log.beats[j]) if (int'(llr_tag(llr_log.beats[j].user)) == i) left++;
    tones_left.push_back(left);

    // Bound the tones left by the data beats taken up to W + 1, give or take the sampling cycle
    begin
      int low = 0;
      int high = 0;
      foreach (packets[i].data[j]) begin
        longint unsigned stamp = packets[i].data[j].stamp;
        if (stamp != 0 && stamp <= write_cycle) low++;
        if (stamp != 0 && stamp <= write_cycle + 2) high++;
      end
      if (left < low || left > high)
        fail($sformatf("flush_leftover: tag %0d left %0d tones, but %0d to %0d data beats were taken by the flush",
                       i, left, low, high));
    end
    data_leftover += packets[i].data.size() - left;
    foreach (packets[i].chest[j]) begin
      lgm_tb_beat beat = packets[i].chest[j];
      if (i == 0 && j == 0) continue;
      chest_leftover++;
      if (beat.stamp == 0) fail($sformatf("flush_leftover: %s never taken", beat_name(chest_src, beat)));
      else if (waiting != null && waiting.stamp != 0 && beat.stamp >= waiting.stamp)
        fail($sformatf("flush_leftover: %s taken in cycle %0d, after the waiting descriptor in cycle %0d",
                       beat_name(chest_src, beat), beat.stamp, waiting.stamp));
    end
    foreach (packets[i].data[j])
      if (packets[i].data[j].stamp == 0)
        fail($sformatf("flush_leftover: %s never taken", beat_name(data_src, packets[i].data[j])));
  end
  note($sformatf("flush_leftover: flushed packets left %0d, %0d, %0d and %0d tones", tones_left[0],
                 tones_left[1], tones_left[2], tones_left[3]));

  // Check the flushed packets, the later ones and the counters
  for (int i = 0; i < flushed_tags; i++) flushed += check_flushed(llr_log.beats, packets[i], tones_left[i]);
  foreach (llr_log.beats[i])
    if (int'(llr_tag(llr_log.beats[i].user)) >= flushed_tags) order.check(llr_log.beats[i]);
  order.final_check();
  apb.read_check(RegStatus, 32'h0, StatusFlushBusy, "STATUS.FLUSH_BUSY after the flush");
  apb.read_check(RegFlags, 32'(1) << FlagFlushDone, 32'(1) << FlagFlushDone, "FLAGS.FLUSH_DONE");
  apb.read_check(reg_erasures(ReasonFlush), erasures_before + 32'(flushed), '1,
                 "CNT_ERASURES for flush");
  apb.read_check(RegCntChestDropped, chest_dropped_before + 32'(chest_leftover), '1,
                 "CNT_CHEST_DROPPED for the flushed packets' later estimates");
  apb.read_check(RegCntDataDropped, data_dropped_before + 32'(data_leftover), '1,
                 "CNT_DATA_DROPPED for the flushed packets' data beats that left no tone");
endtask
