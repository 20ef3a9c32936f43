// Recovery after a cut unclean build

// Count the data beats of one tag taken up to a cycle
function automatic int data_taken_by(int tag, longint unsigned last_cycle);
  int count = 0;
  foreach (data_src.accepted[i])
    if (int'(data_src.accepted[i].user[27:24]) == tag && data_src.accepted[i].stamp <= last_cycle) count++;
  return count;
endfunction

// Check the beats of a packet cut by a soft reset: its own tones in order, then at most one closing beat
function automatic int check_cut(lgm_tb_beat log[$], lgm_tb_packet packet, longint unsigned first_after);
  bit [15:0] own = clean_reasons(packet.policy) | 16'(1 << ReasonNoRu);
  int index = 0;
  bit closed = 0;
  foreach (log[i]) begin
    lgm_tb_beat beat = log[i];
    string name = tone_name(beat.user);
    if (int'(llr_tag(beat.user)) != packet.tag) continue;
    if (closed) begin
      fail($sformatf("soft reset: %s after the closing beat of its packet", name));
      continue;
    end
    if (beat.stamp >= first_after && llr_reason(beat.user) == ReasonFlush && beat.last) begin
      if (beat.data[LlrDataW-1:0] != 0) fail($sformatf("soft reset: closing beat %s has nonzero LLRs", name));
      closed = 1;
      continue;
    end
    if (index >= packet.data.size()) begin
      fail($sformatf("soft reset: extra beat %s", name));
      continue;
    end
    if (llr_tone(beat.user) != packet.data[index].user[11:0] || llr_symbol(beat.user) != packet.data[index].user[23:12])
      fail($sformatf("soft reset: beat %0d of tag %0d is %s, expected symbol %0d tone %0d", index, packet.tag, name,
                     packet.data[index].user[23:12], packet.data[index].user[11:0]));
    else if (!own[llr_reason(beat.user)])
      fail($sformatf("soft reset: %s has reason %0d", name, llr_reason(beat.user)));
    if (beat.last && index != packet.data.size() - 1)
      fail($sformatf("soft reset: %s carries TLAST before its last tone", name));
    index++;
  end
  note($sformatf("soft reset: tag %0d left %0d of %0d tones%s", packet.tag, index, packet.data.size(),
                 closed ? " and a closing beat" : ""));
  return index;
endfunction

// Short delay, Nw 2: a flush or soft reset while window packet Nw writes its unclean bank, then a clean packet
task automatic test_recover_unclean(bit by_reset);
  string what = by_reset ? "recover unclean soft reset" : "recover unclean flush";
  lgm_tb_rng rng = new(seed, by_reset ? "recover_unclean_soft_reset" : "recover_unclean_flush");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int tones = MAX_TONES < 16 ? MAX_TONES : 16;
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  int taken[3];
  int untaken = 0;
  int waited = 0;
  ru_mirror_t entries;
  lgm_tb_packet window[$];
  lgm_tb_packet next;
  lgm_tb_packet clean[$];
  lgm_tb_beat found[$];
  lgm_tb_beat desc_beat;
  lgm_tb_beat chest_beat;
  longint unsigned written;
  longint unsigned busy_clear = 0;
  longint unsigned presented;
  logic [31:0] status;
  logic [31:0] dropped_before;
  bit error;

  // Set up one RU over every tone
  if (streams > 2) streams = 2;
  setup_block();
  foreach (entries[ru]) entries[ru] = '0;
  entries[0] = ru_entry(0, tones, streams, 4);
  program_ru_table(0, entries);
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  read_counter(RegCntDataDropped, dropped_before);

  // Draw four short-delay packets on one channel, with tone 3 of window packet Nw carrying index 11
  for (int tag = 0; tag < 4; tag++) begin
    lgm_tb_packet packet = new(tag, tones);
    packet.policy = PolicyShortDelay;
    packet.nw_code = 0;
    packet.chain_mask = all_chains();
    packet.noise_var = 12'h564;
    packet.build(rng);
    if (tag > 0) same_channel(window[0], packet);
    window.push_back(packet);
  end
  next = window.pop_back();
  window[2].chest[3].user = chest_user(11, 2);

  // Send the window and wait for the last estimate beat of window packet Nw
  note($sformatf("%s: short delay, Nw 2, %0d tones, %0d streams, tag 2 tone 3 with index 11", what, tones,
                 streams));
  foreach (window[i]) desc_src.push(window[i].desc_beat());
  foreach (window[i]) chest_src.push_all(window[i].chest);
  foreach (window[i]) data_src.push_all(window[i].data);
  while (!chest_src.idle() && waited < 20000) begin
    waited++;
    @(posedge clk);
  end
  if (!chest_src.idle()) begin
    fail($sformatf("%s: estimates of the window not taken within 20,000 cycles", what));
    return;
  end

  // Cut the build while it is written
  apb.read(RegStatus, status, error);
  note($sformatf("%s: banks %0d and %0d after the last estimate beat of tag 2", what, status[9:8], status[11:10]));
  if (status[9:8] != BankWriting && status[11:10] != BankWriting)
    fail($sformatf("%s: no bank WRITING after the last estimate beat of tag 2, so the cut misses the build", what));
  if (by_reset) begin
    note("writing CTRL.SOFT_RESET");
    apb.write_ok(RegCtrl, CtrlEnable | CtrlSoftReset);
  end else begin
    fork
      begin
        while (!dut.seq_csr_status.flush_busy) @(posedge clk);
        while (dut.seq_csr_status.flush_busy) @(posedge clk);
        busy_clear = cycle;
      end
    join_none
    note("writing CTRL.FLUSH");
    apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  end
  written = apb.last_done;

  // Present the clean packet after cycle W + 1, and count the data beats taken by then
  wait_until_ended(written + 1);
  send_packet(next);
  wait_cycles(4);
  foreach (taken[i]) begin
    taken[i] = data_taken_by(i, written + 1);
    untaken += window[i].data.size() - taken[i];
  end
  note($sformatf("%s: data beats taken by W + 1: %0d, %0d and %0d of %0d each", what, taken[0], taken[1], taken[2],
                 tones));

  // Wait for the flush or the soft reset to end
  if (by_reset) begin
    int count = 0;
    do begin
      apb.read(RegStatus, status, error);
      count++;
    end while (status[2] && count < 20);
    if (status[2]) fail($sformatf("%s: STATUS.SOFT_RESET_BUSY still set after %0d reads", what, count));
  end else begin
    for (int count = 0; count < 400 && busy_clear == 0; count++) wait_cycles(50);
    if (busy_clear == 0) begin
      fail($sformatf("%s: STATUS.FLUSH_BUSY still set 20,000 cycles after the write", what));
      return;
    end
    note($sformatf("%s: FLUSH_BUSY clear in W + %0d", what, busy_clear - written));
  end

  // Drain the clean packet
  for (int count = 0; count < 400 && !(sources_idle() && tag_beats(llr_log.beats, next.tag, found) >= next.data.size());
       count++)
    wait_cycles(50);
  if (!sources_idle()) fail($sformatf("%s: sources still busy 20,000 cycles after the cut", what));
  wait_banks_settled(what);
  wait_cycles(300);

  // Check the cut packets
  if (by_reset) begin
    foreach (window[i]) begin
      void'(check_cut(llr_log.beats, window[i], written));
      foreach (llr_log.beats[b])
        if (int'(llr_tag(llr_log.beats[b].user)) == window[i].tag && found.size() > 0
            && llr_log.beats[b].stamp > found[0].stamp)
          fail($sformatf("%s: %s after the first tone of tag %0d", what, tone_name(llr_log.beats[b].user), next.tag));
    end
  end else begin
    foreach (window[i]) void'(check_flushed(llr_log.beats, window[i], taken[i], PolicyShortDelay));
    apb.read_check(RegCntDataDropped, dropped_before + 32'(untaken), '1,
                   "CNT_DATA_DROPPED for the flushed packets' later data");
    apb.read_check(RegFlags, 32'(1) << FlagFlushDone, 32'(1) << FlagFlushDone, "FLAGS.FLUSH_DONE");
    foreach (desc_src.accepted[i])
      if (int'(desc_src.accepted[i].data[126:123]) == next.tag && desc_src.accepted[i].stamp + 1 < busy_clear)
        fail($sformatf("%s: descriptor of tag %0d taken before STATUS.FLUSH_BUSY cleared", what, next.tag));
  end

  // Check the clean packet and measure its recovery
  clean.push_back(next);
  check_clean(llr_log.beats, clean, {what, ": packet after the cut"});
  foreach (desc_src.accepted[i])
    if (desc_beat == null && int'(desc_src.accepted[i].data[126:123]) == next.tag) desc_beat = desc_src.accepted[i];
  foreach (chest_src.accepted[i])
    if (chest_beat == null && int'(chest_src.accepted[i].user[15:12]) == next.tag) chest_beat = chest_src.accepted[i];
  if (desc_beat != null && chest_beat != null) begin
    presented = desc_beat.presented > chest_beat.presented ? desc_beat.presented : chest_beat.presented;
    note($sformatf("%s: tag %0d presented in W + %0d, first estimate beat taken %0d cycles after it was presented",
                   what, next.tag, presented - written, chest_beat.stamp - presented));
  end
  check_recovery(what, next.tag, busy_clear);
endtask
