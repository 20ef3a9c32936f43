// Interrupt per flag, saturating counters and resets inside reuse windows

localparam logic [11:0] RegDetFloor = 12'h024;
localparam logic [11:0] RegNoiseFloor = 12'h02c;
localparam logic [11:0] RegCntLateBuilds = 12'h274;
localparam int unsigned FlagSaturation = 5;
localparam int unsigned FlagIllCond = 6;
localparam int unsigned FlagInvInvalid = 7;
localparam int unsigned FlagBankReadInvalid = 8;
localparam int unsigned FlagLateBuild = 10;
localparam int unsigned FlagSinrDropped = 11;

function automatic string flag_name(int flag);
  case (flag)
    0: return "DESC_ERROR";
    1: return "CHEST_FRAMING";
    2: return "DATA_FRAMING";
    3: return "BEAT_DROPPED";
    4: return "TRIP";
    5: return "SATURATION";
    6: return "ILL_COND";
    7: return "INV_INVALID";
    8: return "BANK_READ_INVALID";
    9: return "FLUSH_DONE";
    10: return "LATE_BUILD";
    11: return "SINR_DROPPED";
    default: return "COUNTER_SATURATED";
  endcase
endfunction

// Send packets and wait until every one of them has left its last beat
task automatic send_and_wait(lgm_tb_collector llr_log, lgm_tb_packet packets[$], string what);
  lgm_tb_beat closing;
  foreach (packets[i]) send_packet(packets[i]);
  foreach (packets[i]) begin
    wait_tag_last(llr_log, packets[i].tag, 40000, closing);
    if (closing == null) fail($sformatf("%s: tag %0d left no TLAST within 40,000 cycles", what, packets[i].tag));
  end
  while (!sources_idle()) @(posedge clk);
endtask

function automatic lgm_tb_packet flag_packet(lgm_tb_rng rng, ref int tag, input int tones, int policy);
  lgm_tb_packet packet = new(tag, tones);
  tag = tag % (NumTags - 1) + 1;
  packet.chain_mask = all_chains();
  packet.policy = policy;
  packet.symbols = 2;
  packet.build(rng);
  return packet;
endfunction

// Make the event that sets one flag
task automatic raise_flag(lgm_tb_rng rng, lgm_tb_collector llr_log, int flag, ref int tag,
                          output bit reached);
  lgm_tb_packet packets[$];
  lgm_tb_packet source;
  int tones = 8;
  logic [31:0] status;
  bit error;

  reached = 1;
  case (flag)
    FlagDescError: packets.push_back(flag_packet(rng, tag, tones, PolicyReserved));
    FlagChestFraming: begin
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
      packets[0].chest_tones = tones - 3;
      packets[0].build(rng);
    end
    FlagDataFraming: begin
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
      while (packets[0].data.size() > tones + 3) void'(packets[0].data.pop_back());
      packets[0].data[$].last = 1;
    end
    FlagBeatDropped: send_stray_data(tag);
    FlagTrip: begin
      // Two short-delay packets on independent channels, after a recompute packet ends any window
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
      packets.push_back(flag_packet(rng, tag, tones, PolicyShortDelay));
      packets.push_back(flag_packet(rng, tag, tones, PolicyShortDelay));
    end
    FlagSaturation: begin
      // Weak estimates, the smallest noise and full-scale samples
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
      packets[0].amplitude = 40;
      packets[0].noise_var = 12'hf01;
      packets[0].build(rng);
      foreach (packets[0].data[i])
        for (int r = 0; r < MaxChains; r++)
          packets[0].data[i].data[32*r+:32] = {rng.chance(50) ? 16'h7fff : 16'h8000,
                                               rng.chance(50) ? 16'h7fff : 16'h8000};
    end
    FlagIllCond: begin
      apb.write_ok(RegPivotLimit, 32'h0);
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
    end
    FlagInvInvalid: begin
      // Zero estimates with every floor at zero
      apb.write_ok(RegLoadFloor, 32'h0);
      apb.write_ok(RegDetFloor, 32'h0);
      apb.write_ok(RegNoiseFloor, 32'h0);
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
      packets[0].amplitude = 0;
      packets[0].noise_var = 0;
      packets[0].build(rng);
    end
    FlagFlushDone: apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
    FlagLateBuild: begin
      // Long delay, Nw = 2, and the next window's first packet sent while the build runs
      apb.write_ok(RegLdInterval, 32'd200);
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
      for (int i = 0; i < 3; i++) begin
        packets.push_back(flag_packet(rng, tag, tones, PolicyLongDelay));
        copy_channel(packets[1], packets[$]);
      end
      send_and_wait(llr_log, packets, "LATE_BUILD");
      source = packets[1];
      packets.delete();
      status = '0;
      for (int count = 0; count < 200 && status[9:8] != BankWriting && status[11:10] != BankWriting; count++)
        apb.read(RegStatus, status, error);
      packets.push_back(flag_packet(rng, tag, tones, PolicyLongDelay));
      copy_channel(source, packets[0]);
    end
    FlagSinrDropped: begin
      sinr_sink.ready_prob = 0;
      for (int i = 0; i < 8; i++) packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
    end
    FlagCounterSaturated: begin
      apb.write_ok(RegCntPackets, 32'hffff_ffff);
      packets.push_back(flag_packet(rng, tag, tones, PolicyRecompute));
    end
    default: reached = 0;
  endcase
  if (packets.size() > 0) send_and_wait(llr_log, packets, flag_name(flag));
  wait_cycles(100);

  // Put back what the event needed
  case (flag)
    FlagIllCond: apb.write_ok(RegPivotLimit, 32'h0000_ac00);
    FlagInvInvalid: begin
      apb.write_ok(RegLoadFloor, 32'h0000_0400);
      apb.write_ok(RegDetFloor, 32'h0000_2000);
      apb.write_ok(RegNoiseFloor, 32'h0000_0f01);
    end
    FlagLateBuild: begin
      wait_banks_settled("LATE_BUILD");
      apb.write_ok(RegLdInterval, 32'h0);
    end
    FlagSinrDropped: begin
      sinr_sink.ready_prob = 100;
      wait_cycles(100);
    end
    FlagCounterSaturated: apb.write_ok(RegCntPackets, 32'h0);
    default: ;
  endcase
endtask

// One flag: irq_o must follow it with only its enable set, and follow IRQ_ENABLE and W1C after
task automatic irq_trial(lgm_tb_rng rng, lgm_tb_collector llr_log, int flag, ref int tag);
  logic [31:0] flags;
  logic [31:0] bit_mask = 32'(1) << flag;
  logic [3:0] other_lanes = ~(4'(1) << (flag / 8));
  longint unsigned rose = 0;
  bit reached;
  bit error;
  bit watching = 1;

  note($sformatf("irq: %s (bit %0d)", flag_name(flag), flag));
  apb.write_ok(RegFlags, 32'hffff_ffff);
  apb.write_ok(RegIrqEnable, bit_mask);
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("irq: irq_o high before the %s event with FLAGS cleared", flag_name(flag)));

  // Note the first cycle of irq_o while the event runs
  fork
    while (watching) begin
      @(posedge clk);
      if (irq === 1'b1 && rose == 0) rose = cycle;
    end
  join_none
  raise_flag(rng, llr_log, flag, tag, reached);
  watching = 0;
  if (!reached) begin
    note($sformatf("irq: no event at the ports sets %s, so this bit is not checked", flag_name(flag)));
    apb.write_ok(RegIrqEnable, 32'h0);
    return;
  end
  apb.read(RegFlags, flags, error);
  if (!flags[flag]) fail($sformatf("irq: FLAGS 0x%08h after the %s event", flags, flag_name(flag)));
  if (rose == 0) fail($sformatf("irq: irq_o never rose for %s", flag_name(flag)));
  else note($sformatf("irq: irq_o rose in cycle %0d, FLAGS 0x%08h", rose, flags));

  // Enable every other flag seen, then this one alone
  apb.write_ok(RegIrqEnable, 32'h1fff & ~flags);
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("irq: irq_o high with IRQ_ENABLE 0x%08h and FLAGS 0x%08h", 32'h1fff & ~flags, flags));
  apb.write_ok(RegIrqEnable, bit_mask);
  wait_cycles(2);
  if (irq !== 1'b1) fail($sformatf("irq: irq_o low with %s set and enabled again", flag_name(flag)));

  // Clear the other bits, then this bit without its lane, then with it
  apb.write_ok(RegFlags, ~bit_mask);
  apb.read_check(RegFlags, bit_mask, 32'h1fff, {"FLAGS after W1C of every other bit, ", flag_name(flag)});
  apb.write_ok(RegFlags, bit_mask, other_lanes);
  wait_cycles(2);
  if (irq !== 1'b1) fail($sformatf("irq: irq_o fell after a W1C of %s without its byte lane", flag_name(flag)));
  apb.write_ok(RegFlags, bit_mask);
  wait_cycles(2);
  if (irq !== 1'b0) fail($sformatf("irq: irq_o high after %s was cleared", flag_name(flag)));
  apb.read_check(RegFlags, 32'h0, 32'h1fff, {"FLAGS after W1C of ", flag_name(flag)});
  apb.write_ok(RegIrqEnable, 32'h0);
endtask

// Every counter preset next to saturation, then a mix of events
task automatic saturate_all(lgm_tb_rng rng, lgm_tb_collector llr_log, ref int tag);
  lgm_tb_packet packets[$];
  logic [31:0] value;
  int saturated = 0;
  logic [11:0] busy[4] = '{RegCntPackets, RegCntTonesOut, RegCntErasures + 12'h4, RegCntIllCond};

  note("counters: every counter preset to 0xfffffffe");
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4) apb.write_ok(addr, 32'hffff_fffe);
  apb.write_ok(RegFlags, 32'hffff_ffff);

  // One dropped beat reaches the top without the flag, and the second sets it
  send_stray_data(tag);
  wait_cycles(80);
  apb.read_check(RegCntDataDropped, 32'hffff_ffff, '1, "CNT_DATA_DROPPED after one event from 0xfffffffe");
  apb.read_check(RegFlags, 32'h0, 32'(1) << FlagCounterSaturated, "COUNTER_SATURATED after one event");
  send_stray_data(tag);
  wait_cycles(80);
  apb.read_check(RegCntDataDropped, 32'hffff_ffff, '1, "CNT_DATA_DROPPED after a lost event");
  apb.read_check(RegFlags, 32'(1) << FlagCounterSaturated, 32'(1) << FlagCounterSaturated,
                 "COUNTER_SATURATED after a lost event");

  // Clean, malformed and ill-conditioned packets behind a slow sink
  apb.write_ok(RegPivotLimit, 32'h0);
  for (int i = 0; i < 4; i++) packets.push_back(flag_packet(rng, tag, 64 < MAX_TONES ? 64 : MAX_TONES, PolicyRecompute));
  packets.push_back(flag_packet(rng, tag, 8, PolicyReserved));
  packets.push_back(flag_packet(rng, tag, 8, PolicyRecompute));
  packets[$].chest_tones = 5;
  packets[$].build(rng);
  packets.push_back(flag_packet(rng, tag, 8, PolicyRecompute));
  void'(packets[$].data.pop_back());
  packets[$].data[$].last = 1;
  packets[$].data[3].user[11:0] = 12'd6;
  llr_sink.ready_prob = 10;
  send_and_wait(llr_log, packets, "counters");
  llr_sink.ready_prob = 100;
  send_stray_data(tag);
  begin
    lgm_tb_beat beat = stray_beat(1, tag);
    chest_src.push(beat);
  end
  while (!sources_idle()) @(posedge clk);
  wait_cycles(200);
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);

  // No counter may leave the top or fall
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4) begin
    read_counter(addr, value);
    if (value == 32'hffff_ffff) saturated++;
    else if (value != 32'hffff_fffe) fail($sformatf("counters: 0x%03h read 0x%08h after a preset of 0xfffffffe", addr, value));
  end
  note($sformatf("counters: %0d counters at 0xffffffff, the rest at 0xfffffffe", saturated));
  foreach (busy[i]) apb.read_check(busy[i], 32'hffff_ffff, '1, "counter with many events from 0xfffffffe");
  apb.read_check(RegFlags, 32'(1) << FlagCounterSaturated, 32'(1) << FlagCounterSaturated,
                 "COUNTER_SATURATED after the mix");

  // Clear them again
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4) apb.write_ok(addr, 32'h0);
  apb.read_check(RegCntTonesOut, 32'h0, '1, "CNT_TONES_OUT after a write of 0");
  apb.write_ok(RegFlags, 32'hffff_ffff);
endtask

task automatic test_irq_flags();
  lgm_tb_rng rng = new(seed, "irq_flags");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int tag = 1;

  setup_block();
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  for (int flag = 0; flag < int'(NumFlags); flag++) irq_trial(rng, llr_log, flag, tag);
  saturate_all(rng, llr_log, tag);
endtask

// Soft reset between reuse packets: registers kept, banks FREE, and the next reuse packet computes
task automatic soft_reset_idle(string what);
  logic [31:0] kept[$];
  logic [31:0] value;
  logic [31:0] status;
  bit error;
  int count = 0;

  for (int index = 0; index < NumRwRegs; index++) begin
    apb.read(rw_reg(index).addr, value, error);
    kept.push_back(value);
  end
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4) begin
    apb.read(addr, value, error);
    kept.push_back(value);
  end
  apb.read(RegFlags, value, error);
  kept.push_back(value);
  apb.read(reg_ru_entry(0, 0), value, error);
  kept.push_back(value);

  apb.write_ok(RegCtrl, CtrlEnable | CtrlSoftReset);
  do begin
    apb.read(RegStatus, status, error);
    count++;
  end while (status[2] && count < 20);
  if (status[2]) fail($sformatf("%s: STATUS.SOFT_RESET_BUSY still set after %0d reads", what, count));
  apb.read_check(RegStatus, StatusIdle, 32'h0000_0f77, {what, ": STATUS after the soft reset"});
  apb.read_check(RegCtrl, CtrlEnable, '1, {what, ": CTRL after the soft reset"});

  // Every register, counter and flag keeps its value
  for (int index = 0; index < NumRwRegs; index++)
    apb.read_check(rw_reg(index).addr, kept.pop_front(), '1, {what, ": ", rw_reg(index).name, " after the soft reset"});
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4)
    apb.read_check(addr, kept.pop_front(), '1, {what, ": counter after the soft reset"});
  apb.read_check(RegFlags, kept.pop_front(), '1, {what, ": FLAGS after the soft reset"});
  apb.read_check(reg_ru_entry(0, 0), kept.pop_front(), '1, {what, ": RU entry after the soft reset"});
endtask

// Set up the reuse tables and thresholds that fallback_step measures with
task automatic window_setup(int ru_tones);
  ru_mirror_t entries;
  int streams = NUM_STREAMS < NUM_CHAINS - 1 ? NUM_STREAMS : NUM_CHAINS - 1;
  if (streams < 1) streams = 1;
  setup_block();
  foreach (entries[ru]) entries[ru] = '0;
  entries[0] = ru_entry(0, ru_tones, streams, 4);
  program_ru_table(0, entries);
  apb.write_ok(RegPivotLimit, 32'h0);
  apb.write_ok(RegFlags, 32'hffff_ffff);
endtask

task automatic test_reset_window();
  lgm_tb_rng rng = new(seed, "reset_window");
  lgm_tb_collector llr_log = new(llr_sink.received);
  int all = all_chains();
  int tones = 8;
  int ru_tones = 6;
  int fallbacks = 0;
  int tag = 1;
  lgm_tb_packet base;
  lgm_tb_packet store;
  lgm_tb_beat closing;
  logic [31:0] trips_before;
  logic [31:0] late_before;
  logic [31:0] ill_after;
  logic [31:0] status;
  longint unsigned first_out;
  bit error;
  bit building = 0;

  window_setup(ru_tones);
  set_backpressure(0, 100);
  fork
    llr_log.run();
  join_none
  read_counter(RegCntTrips, trips_before);
  base = short_packet(rng, 0, tones, 0);

  // Soft reset with a short-delay bank LIVE
  note("reset window: soft reset inside a short-delay window of Nw 16");
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 1, 0, "window opens",
                fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0, "window packet 1",
                fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0, "window packet 2",
                fallbacks);
  soft_reset_idle("short-delay window");
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 1, 0,
                "window packet 3 after the soft reset", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0,
                "window of the packet after the soft reset", fallbacks);

  // Soft reset while a long-delay background build runs
  note("reset window: soft reset during a long-delay build");
  apb.write_ok(RegLdInterval, 32'd200);
  read_counter(RegCntLateBuilds, late_before);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 1, 0,
                "long-delay window opens", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "long-delay packet 1", fallbacks);
  store = new(tag % NumTags, tones);
  tag++;
  store.policy = PolicyLongDelay;
  store.nw_code = 1;
  store.chain_mask = all;
  store.build(rng);
  same_channel(base, store);
  send_packet(store);
  wait_tag_last(llr_log, store.tag, 40000, closing);
  if (closing == null) fail("reset window: the storing packet left no TLAST");
  for (int count = 0; count < 200 && !building; count++) begin
    apb.read(RegStatus, status, error);
    building = status[9:8] == BankWriting || status[11:10] == BankWriting;
  end
  if (!building) fail("reset window: no background build seen after window packet 2");
  soft_reset_idle("long-delay build");
  read_counter(RegCntIllCond, ill_after);
  wait_cycles(200 * tones + 400);
  apb.read_check(RegCntIllCond, ill_after, '1, "CNT_ILL_COND after the build was cut by the soft reset");
  apb.read_check(RegStatus, StatusIdle, 32'h0000_0f77, "STATUS long after the cut build");
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 1, 0,
                "long-delay packet 3 after the soft reset", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyLongDelay, 1, all, tones, 0, ru_tones, 0, 0,
                "window of the packet after the soft reset", fallbacks);
  apb.read_check(RegCntLateBuilds, late_before, '1, "CNT_LATE_BUILDS after the cut build");
  apb.read_check(RegCntTrips, trips_before, '1, "CNT_TRIPS after the soft resets");
  apb.write_ok(RegLdInterval, 32'h0);

  // rst_ni with a short-delay bank LIVE
  note("reset window: rst_ni inside a short-delay window of Nw 16");
  fallback_step(rng, llr_log, base, tag, PolicyRecompute, 3, all, tones, 0, ru_tones, 1, 0, "recompute", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 1, 0, "window opens",
                fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0, "window packet 1",
                fallbacks);
  pulse_reset(first_out);
  wait_until_ended(first_out);
  apb.read_check(RegStatus, StatusIdle, '1, "STATUS after rst_ni");
  apb.read_check(RegPivotLimit, 32'h0000_ac00, '1, "PIVOT_LIMIT after rst_ni");
  apb.read_check(RegCntIllCond, 32'h0, '1, "CNT_ILL_COND after rst_ni");
  window_setup(ru_tones);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 1, 0,
                "window packet 2 after rst_ni", fallbacks);
  fallback_step(rng, llr_log, base, tag, PolicyShortDelay, 3, all, tones, 0, ru_tones, 0, 0,
                "window of the packet after rst_ni", fallbacks);
  apb.read_check(RegCntTrips, 32'h0, '1, "CNT_TRIPS after rst_ni");
  apb.read_check(RegFlags, 32'h0, 32'(1) << FlagTrip, "FLAGS.TRIP after the resets");
  foreach (llr_log.beats[i])
    if (llr_reason(llr_log.beats[i].user) == ReasonChanChanged) begin
      fail($sformatf("reset window: %s erased for a channel change", tone_name(llr_log.beats[i].user)));
      break;
    end
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
endtask
