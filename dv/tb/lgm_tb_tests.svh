// Directed tests and the case runner

ru_mirror_t ru_tables[NumRuTables];

// Queue one packet on the three sources
task automatic send_packet(lgm_tb_packet packet);
  desc_src.push(packet.desc_beat());
  chest_src.push_all(packet.chest);
  data_src.push_all(packet.data);
endtask

function automatic bit sources_idle();
  return desc_src.idle() && chest_src.idle() && data_src.idle();
endfunction

function automatic void set_backpressure(int unsigned gap_prob, int unsigned ready_prob);
  desc_src.gap_prob = gap_prob;
  chest_src.gap_prob = gap_prob;
  data_src.gap_prob = gap_prob;
  llr_sink.ready_prob = ready_prob;
  sinr_sink.ready_prob = ready_prob;
endfunction

// Write one RU table and keep its mirror
task automatic program_ru_table(int ru_table, ru_mirror_t entries);
  for (int ru = 0; ru < MaxRus; ru++) apb.write_ok(reg_ru_entry(ru_table, ru), entries[ru]);
  ru_tables[ru_table] = entries;
endtask

// Split the first span tones into NUM_RUS RUs
function automatic ru_mirror_t even_table(int span, int streams, int bits);
  ru_mirror_t ru_table;
  int rus = NUM_RUS < span ? NUM_RUS : span;
  int start = 0;
  foreach (ru_table[ru]) ru_table[ru] = '0;
  for (int ru = 0; ru < rus; ru++) begin
    int length = span / rus + (ru < span % rus ? 1 : 0);
    ru_table[ru] =
        ru_entry(start, length, 1 + (streams + ru) % streams, 1 + (bits + 3 * ru) % MaxBits);
    start += length;
  end
  return ru_table;
endfunction

// Enable the block with four RU tables of growing span
task automatic setup_block();
  int spans[NumRuTables] = '{8, 32, 64, 128};
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  apb.write_ok(RegCtrl, CtrlEnable);
  for (int ru_table = 0; ru_table < NumRuTables; ru_table++) begin
    int span = spans[ru_table] < MAX_TONES ? spans[ru_table] : MAX_TONES;
    program_ru_table(ru_table, even_table(span, streams, 2 + 2 * ru_table));
  end
endtask

function automatic int all_chains();
  return (1 << NUM_CHAINS) - 1;
endfunction

function automatic int table_cover(int ru_table);
  int span = 0;
  foreach (ru_tables[ru_table][ru]) begin
    int limit = ru_tables[ru_table][ru].start + ru_tables[ru_table][ru].length_m1 + 1;
    if (ru_tables[ru_table][ru].valid && limit > span) span = limit;
  end
  return span;
endfunction

function automatic bit [15:0] clean_reasons(int policy);
  bit [15:0] reasons = 16'(1 << ReasonOk) | 16'(1 << ReasonIllCond) | 16'(1 << ReasonInvInvalid);
  if (policy != PolicyRecompute) reasons |= 16'(1 << ReasonChanChanged);
  return reasons;
endfunction

// Draw a clean packet that fits its RU table
function automatic lgm_tb_packet random_packet(lgm_tb_rng rng, int tag, int max_tones,
                                               int max_symbols);
  int ru_table = rng.below(NumRuTables);
  int span = table_cover(ru_table);
  lgm_tb_packet packet;
  while (span > max_tones && ru_table > 0) begin
    ru_table--;
    span = table_cover(ru_table);
  end
  packet = new(tag, rng.range(span, max_tones > span ? max_tones : span));
  packet.symbols = rng.range(1, max_symbols);
  packet.ru_sel = ru_table;
  packet.policy = rng.below(3);
  packet.nw_code = rng.below(4);
  packet.chain_mask = all_chains();
  packet.noise_var = {4'(rng.range(2, 6)), 8'(rng.range(16, 255))};
  packet.build(rng);
  return packet;
endfunction

// Wait for every expected tone
task automatic drain(lgm_tb_order_checker order, int unsigned quiet_cycles = 300);
  while (!(order.complete() && sources_idle())) @(posedge clk);
  wait_cycles(quiet_cycles);
endtask

task automatic read_counter(logic [11:0] addr, output logic [31:0] value);
  bit error;
  apb.read(addr, value, error);
  if (error) fail($sformatf("apb: PSLVERR reading counter 0x%03h", addr));
endtask

// Send the next beats of a case and wait until all are taken
task automatic send_step(lgm_tb_case test_case, ref int cursors[3], input int counts[3]);
  for (int i = 0; i < counts[0]; i++) desc_src.push(test_case.desc[cursors[0]+i]);
  for (int i = 0; i < counts[1]; i++) chest_src.push(test_case.chest[cursors[1]+i]);
  for (int i = 0; i < counts[2]; i++) data_src.push(test_case.data[cursors[2]+i]);
  foreach (cursors[i]) cursors[i] += counts[i];
  while (!sources_idle()) @(posedge clk);
  note($sformatf(
       "sent %0d descriptors, %0d estimate and %0d data beats", cursors[0], cursors[1], cursors[2]
       ));
endtask

// Hold the LLR sink while the next packet binds its bank
task automatic hold_across_binding(int hold_tag, int chest_tag, int hold_cycles, beat_queue_t held,
                                   int unsigned ready_prob);
  logic [31:0] status;
  bit error;

  // Stop the sink after the first beat of the held packet
  do
    @(posedge clk);
  while (!(llr_if.tvalid && llr_if.tready && int'(llr_tag(
      llr_if.tuser
  )) == hold_tag));
  llr_sink.ready_prob = 0;
  do @(posedge clk); while (!(llr_if.tvalid && !llr_if.tready));
  note($sformatf(
       "llr sink holding a beat of tag %0d, sending the estimates of tag %0d", hold_tag, chest_tag
       ));
  chest_src.push_all(held);

  // Check that a beat is still held when the next packet binds
  do
    @(posedge clk);
  while (!(chest_if.tvalid && chest_if.tready && int'(chest_if.tuser[15:12]) == chest_tag));
  if (!(llr_if.tvalid && !llr_if.tready && int'(llr_tag(llr_if.tuser)) == hold_tag))
    fail($sformatf(
         "hold: first estimate beat of tag %0d taken with no LLR beat of tag %0d held",
         chest_tag,
         hold_tag
         ));
  wait_cycles(8);
  apb.read(RegStatus, status, error);
  note($sformatf("hold: tag %0d bound, banks %0d and %0d", chest_tag, status[9:8], status[11:10]));
  if (status[9:8] == BankFree || status[11:10] == BankFree)
    fail("hold: a bank is FREE after the second packet bound, so no swap happened under the hold");

  // Release the sink once the new bank is written
  wait_cycles(hold_cycles);
  if (!(llr_if.tvalid && !llr_if.tready && int'(llr_tag(llr_if.tuser)) == hold_tag))
    fail($sformatf("hold: no LLR beat of tag %0d held at the end of the hold", hold_tag));
  apb.read(RegStatus, status, error);
  note($sformatf("hold: releasing the sink with banks %0d and %0d", status[9:8], status[11:10]));
  llr_sink.ready_prob = ready_prob;
endtask

// Hold the LLR sink while the next packet's first estimate beat waits for a bank
task automatic hold_without_bank(int hold_tag, int chest_tag, int hold_cycles, beat_queue_t held,
                                 int unsigned ready_prob);
  logic [31:0] status;
  bit error;
  bit taken = 0;
  longint unsigned presented;
  longint unsigned written = 0;

  // Stop the sink after the first beat of the held packet
  do
    @(posedge clk);
  while (!(llr_if.tvalid && llr_if.tready && int'(llr_tag(
      llr_if.tuser
  )) == hold_tag));
  llr_sink.ready_prob = 0;
  do @(posedge clk); while (!(llr_if.tvalid && !llr_if.tready));

  // Send the later estimates once every descriptor and earlier estimate beat is taken
  while (!(desc_src.idle() && chest_src.idle())) @(posedge clk);
  apb.read(RegStatus, status, error);
  note($sformatf(
       "llr sink holding a beat of tag %0d, sending the estimates of tag %0d with banks %0d and %0d",
       hold_tag,
       chest_tag,
       status[9:8],
       status[11:10]
       ));
  chest_src.push_all(held);
  do @(posedge clk); while (!(chest_if.tvalid && int'(chest_if.tuser[15:12]) == chest_tag));
  presented = cycle;

  // Watch the banks while the beat waits, because the packet before it closes on presentation
  while (cycle < presented + hold_cycles && !taken) begin
    apb.read(RegStatus, status, error);
    taken = chest_src.accepted.size() > 0 &&
        int'(chest_src.accepted[$].user[15:12]) == chest_tag;
    if (written == 0 && status[9:8] != BankWriting && status[11:10] != BankWriting) written = cycle;
  end
  if (taken)
    fail($sformatf(
         "hold: first estimate beat of tag %0d taken %0d cycles after it was presented, banks %0d and %0d",
         chest_tag,
         chest_src.accepted[$].stamp - presented,
         status[9:8],
         status[11:10]
         ));
  else if (written == 0)
    fail($sformatf(
         "hold: a bank is still WRITING %0d cycles after tag %0d was presented, banks %0d and %0d",
         hold_cycles,
         chest_tag,
         status[9:8],
         status[11:10]
         ));
  else
    note($sformatf(
         "hold: tag %0d waiting, no bank WRITING %0d cycles after it was presented", chest_tag,
         written - presented
         ));
  if (status[9:8] == BankFree || status[11:10] == BankFree)
    fail($sformatf("hold: a bank is FREE while tag %0d waits for one", chest_tag));
  if (!(llr_if.tvalid && !llr_if.tready && int'(llr_tag(llr_if.tuser)) == hold_tag))
    fail($sformatf("hold: no LLR beat of tag %0d held at the end of the hold", hold_tag));

  // Release the sink and let the waiting packet take the bank it frees
  llr_sink.ready_prob = ready_prob;
  while (!(chest_src.accepted.size() > 0 && int'(chest_src.accepted[$].user[15:12]) == chest_tag))
    @(posedge clk);
  note($sformatf(
       "hold: first estimate beat of tag %0d taken %0d cycles after it was presented",
       chest_tag,
       chest_src.accepted[$].stamp - presented
       ));
endtask

// Recovery of one packet: from the first cycle in which its descriptor and first estimate beat are
// both presented, and not before a given cycle, to that beat taken
task automatic check_recovery(string what, int tag, longint unsigned not_before);
  lgm_tb_beat desc_beat;
  lgm_tb_beat chest_beat;
  longint unsigned start;
  foreach (desc_src.accepted[i])
    if (desc_beat == null && int'(desc_src.accepted[i].data[126:123]) == tag % NumTags)
      desc_beat = desc_src.accepted[i];
  foreach (chest_src.accepted[i])
    if (chest_beat == null && int'(chest_src.accepted[i].user[15:12]) == tag % NumTags)
      chest_beat = chest_src.accepted[i];
  if (desc_beat == null || chest_beat == null) begin
    fail($sformatf("recovery: no descriptor or estimate beat of tag %0d was taken", tag));
    return;
  end
  start = desc_beat.presented > chest_beat.presented ? desc_beat.presented : chest_beat.presented;
  if (not_before > start) start = not_before;
  note($sformatf(
       "recovery: tag %0d first estimate beat taken after %0d cycles (%s)",
       tag % NumTags,
       chest_beat.stamp - start,
       what
       ));
  if (chest_beat.stamp - start > 64)
    fail($sformatf(
         "recovery: tag %0d first estimate beat taken %0d cycles after it could be, target 64",
         tag,
         chest_beat.stamp - start
         ));
endtask

// Model-driven case
task automatic run_case(string path);
  lgm_tb_case test_case = new(path);
  lgm_tb_scoreboard llr_board;
  lgm_tb_scoreboard sinr_board;
  longint unsigned start;
  bit sizes_ok;
  int cursors[3] = '{0, 0, 0};

  // Load the folder
  note("loading case files");
  if (!test_case.load()) return;
  sizes_ok = test_case.meta_int("num_chains", 0) == NUM_CHAINS;
  sizes_ok &= test_case.meta_int("num_streams", 0) == NUM_STREAMS;
  sizes_ok &= test_case.meta_int("max_tones", 0) == MAX_TONES;
  sizes_ok &= test_case.meta_int("num_rus", 0) == NUM_RUS;
  sizes_ok &= test_case.meta_int("wbuf_tones", 0) == WBUF_TONES;
  if (!sizes_ok) fail("case: meta.txt sizes differ from this build");
  note($sformatf(
       "%0d descriptors, %0d estimate beats, %0d data beats, %0d LLR beats, %0d SINR beats",
       test_case.desc.size(),
       test_case.chest.size(),
       test_case.data.size(),
       test_case.llr_expected.size(),
       test_case.sinr_expected.size()
       ));

  // Start the scoreboards
  llr_board = new("llr", LlrDataW, LlrUserW, llr_sink.received);
  sinr_board = new("sinr", SinrDataW, 0, sinr_sink.received);
  llr_board.expected = test_case.llr_expected;
  sinr_board.expected = test_case.sinr_expected;
  u_monitor.wbuf_expected = test_case.wbuf_expected;
  u_monitor.wbuf_check = test_case.has_wbuf;
  fork
    llr_board.run();
    sinr_board.run();
  join_none
  set_backpressure(test_case.meta_int("gap_prob", 0), test_case.meta_int("ready_prob", 100));
  sinr_sink.ready_prob = test_case.meta_int("sinr_ready_prob", 100);
  sinr_sink.max_stall = test_case.meta_int("sinr_max_stall", 0);
  desc_src.gap_prob = test_case.meta_int("desc_gap_prob", desc_src.gap_prob);
  chest_src.gap_prob = test_case.meta_int("chest_gap_prob", chest_src.gap_prob);
  data_src.gap_prob = test_case.meta_int("data_gap_prob", data_src.gap_prob);
  if (test_case.meta.exists("tag_wait")) begin
    desc_src.tag_wait = test_case.meta_int("tag_wait", 0);
    chest_src.split_on_last = 1;
    data_src.split_on_last = 1;
  end
  start = cycle;

  // Apply register accesses and send steps
  foreach (test_case.apb_ops[i]) begin
    string op;
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] after;
    logic [31:0] beat;
    int counts[3];
    void'($sscanf(test_case.apb_ops[i], "%s", op));
    if (op == "S") begin
      if ($sscanf(test_case.apb_ops[i], "%s %d %d %d", op, counts[0], counts[1], counts[2]) != 4)
        fail($sformatf("case: apb.txt line %0d unreadable", i + 1));
      else send_step(test_case, cursors, counts);
    end else if (op == "D") begin
      if ($sscanf(test_case.apb_ops[i], "%s %h %h %h", op, after, addr, value) != 4)
        fail($sformatf("case: apb.txt line %0d unreadable", i + 1));
      else late_write_queue(after, -1, addr, value);
    end else if (op == "B") begin
      if ($sscanf(test_case.apb_ops[i], "%s %h %h %h %h", op, after, beat, addr, value) != 5)
        fail($sformatf("case: apb.txt line %0d unreadable", i + 1));
      else late_write_queue(after, int'(beat), addr, value);
    end else if ($sscanf(test_case.apb_ops[i], "%s %h %h", op, addr, value) != 3)
      fail($sformatf("case: apb.txt line %0d unreadable", i + 1));
    else if (op == "W") apb.write_ok(addr, value);
    else if (op == "R") apb.read_check(addr, value, '1, "from apb.txt");
    else fail($sformatf("case: apb.txt line %0d has operation %s", i + 1, op));
  end

  late_writes_start();
  watch_stalls(test_case);
  leave_setup(test_case);
  hold_setup(test_case);

  // Drive the remaining traffic
  for (int i = cursors[0]; i < test_case.desc.size(); i++) desc_src.push(test_case.desc[i]);
  for (int i = cursors[2]; i < test_case.data.size(); i++) data_src.push(test_case.data[i]);
  if (test_case.meta.exists("llr_hold_tag")) begin
    int hold_tag = test_case.meta_int("llr_hold_tag", 0);
    int chest_tag = test_case.meta_int("chest_hold_tag", 0);
    int hold_cycles = test_case.meta_int("llr_hold_cycles", 0);
    beat_queue_t held;
    if (test_case.meta.exists("chest_wait_tag")) chest_tag = test_case.meta_int("chest_wait_tag", 0);
    for (int i = cursors[1]; i < test_case.chest.size(); i++) begin
      if (held.size() == 0 && int'(test_case.chest[i].user[15:12]) != chest_tag)
        chest_src.push(test_case.chest[i]);
      else held.push_back(test_case.chest[i]);
    end
    fork
      if (test_case.meta.exists("chest_wait_tag"))
        hold_without_bank(hold_tag, chest_tag, hold_cycles, held, test_case.meta_int("ready_prob", 100));
      else
        hold_across_binding(hold_tag, chest_tag, hold_cycles, held, test_case.meta_int(
                            "ready_prob", 100));
    join_none
  end else begin
    for (int i = cursors[1]; i < test_case.chest.size(); i++) chest_src.push(test_case.chest[i]);
  end
  note("traffic started");
  while (!(llr_board.complete() && sinr_board.complete() && sources_idle() && late_writes_done())) begin
    wait_cycles(1000);
    if (!llr_board.complete())
      note($sformatf("%0d of %0d LLR beats", llr_board.index, llr_board.expected.size()));
  end
  note($sformatf("traffic drained after %0d cycles", cycle - start));
  wait_cycles(500);
  stall_report(test_case);
  leave_report(test_case);

  // Wait for a background build that outlives the traffic, because the model counts its tones
  begin
    logic [31:0] status;
    bit error;
    int polls = 0;
    apb.read(RegStatus, status, error);
    while ((status[9:8] == BankWriting || status[11:10] == BankWriting) && polls < 400) begin
      wait_cycles(500);
      apb.read(RegStatus, status, error);
      polls++;
    end
    if (status[9:8] == BankWriting || status[11:10] == BankWriting)
      fail($sformatf(
           "case: a bank is still WRITING %0d cycles after the traffic drained", 500 * polls));
    else if (polls > 0)
      note($sformatf("background build ended %0d cycles after the traffic", 500 * polls));
  end

  // Measure the recovery of the packet after the malformed one
  if (test_case.meta.exists("recovery_tag"))
    check_recovery(test_case.meta["seed"], test_case.meta_int("recovery_tag", 0), 0);

  // Compare counters
  foreach (test_case.counter_addr[i])
    if (test_case.counter_high[i] == test_case.counter_value[i])
      apb.read_check(test_case.counter_addr[i], test_case.counter_value[i], '1,
                     "from counters_exp.txt");
    else
      apb.read_check_range(test_case.counter_addr[i], test_case.counter_value[i], test_case.counter_high[i],
                           "from counters_exp.txt");

  llr_board.final_check();
  sinr_board.final_check();
endtask

// Sustained rate with a sink that is always ready
task automatic test_throughput();
  lgm_tb_rng rng = new(seed, "throughput");
  lgm_tb_order_checker order = new(llr_sink.received);
  int tones = MAX_TONES < 256 ? MAX_TONES : 256;
  lgm_tb_beat beat;
  bit in_packet = 0;
  longint unsigned previous = 0;
  int unsigned gaps = 0;

  setup_block();
  set_backpressure(0, 100);

  // Queue two packets back to back
  for (int tag = 1; tag <= 2; tag++) begin
    lgm_tb_packet packet = new(tag, tones);
    packet.symbols = 4;
    packet.ru_sel = 3;
    packet.chain_mask = all_chains();
    packet.build(rng);
    packet.expect_clean(ru_tables[3], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
    send_packet(packet);
  end

  // Check the spacing of beats inside each packet
  note($sformatf("sending two packets of %0d tones x 4 symbols", tones));
  while (!order.complete()) begin
    llr_sink.received.get(beat);
    if (in_packet && beat.stamp != previous + 1) begin
      gaps++;
      if (gaps <= 8)
        fail(
            $sformatf(
            "throughput: %0d idle cycles before %s", beat.stamp - previous - 1, tone_name(beat.user)
            ));
    end
    previous  = beat.stamp;
    in_packet = !beat.last;
    order.check(beat);
  end
  wait_cycles(300);
  if (llr_sink.received.num() != 0) fail("throughput: extra LLR beats after the last packet");
  order.final_check();
endtask

// Tone conservation and order under random traffic
task automatic test_conservation();
  lgm_tb_rng rng = new(seed, "conservation");
  lgm_tb_order_checker order = new(llr_sink.received);
  int packets = 24;

  setup_block();
  set_backpressure(25, 60);
  fork
    order.run();
  join_none

  // Queue random clean packets
  for (int index = 0; index < packets; index++) begin
    lgm_tb_packet packet = random_packet(
        rng, index % NumTags, MAX_TONES < 200 ? MAX_TONES : 200, 3
    );
    packet.expect_clean(ru_tables[packet.ru_sel], NUM_RUS, clean_reasons(packet.policy),
                        order.expected);
    send_packet(packet);
    note($sformatf(
         "packet tag %0d: %0d tones x %0d symbols, table %0d, policy %0d",
         packet.tag,
         packet.tone_count,
         packet.symbols,
         packet.ru_sel,
         packet.policy
         ));
  end

  drain(order);
  order.final_check();
endtask

// Preprocessing latency at full size
task automatic test_latency();
  lgm_tb_rng rng = new(seed, "latency");
  lgm_tb_order_checker order = new(llr_sink.received);
  lgm_tb_packet packet;
  int tones = MAX_TONES < WBUF_TONES ? MAX_TONES : WBUF_TONES;

  setup_block();
  set_backpressure(0, 100);
  fork
    order.run();
  join_none

  // Send one full packet of one symbol
  packet = new(1, tones);
  packet.ru_sel = 3;
  packet.chain_mask = all_chains();
  packet.build(rng);
  packet.expect_clean(ru_tables[3], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
  send_packet(packet);
  note($sformatf("sending one packet of %0d tones", tones));
  drain(order);
  order.final_check();

  // Compare with the target
  if (u_monitor.latency_count == 0) fail("latency: no weight job completed");
  else if (tones == 4096 && NUM_CHAINS == 8 && NUM_STREAMS == 4 && u_monitor.latency_max > 4500)
    fail($sformatf("latency: %0d cycles, target 4500", u_monitor.latency_max));
  else note($sformatf("latency: %0d cycles for %0d tones", u_monitor.latency_max, tones));
endtask

// Send one data beat that no descriptor claims
task automatic send_stray_data(int tag);
  lgm_tb_beat beat = new();
  beat.user = data_user(0, 0, tag, 32767, 0);
  beat.last = 1'b1;
  data_src.push(beat);
  while (!data_src.idle()) @(posedge clk);
endtask

// Registers through APB at the top
task automatic test_csr();
  lgm_tb_rng rng = new(seed, "csr");
  logic [31:0] params;
  logic [31:0] value;
  bit error;
  logic [11:0] unmapped[10] = '{
      12'h018,
      12'h01c,
      12'h050,
      12'h0fc,
      12'h2a0,
      12'hffc,
      12'h001,
      12'h00a,
      12'h103,
      12'h202
  };
  logic [11:0] read_only[3] = '{RegId, RegParams, RegStatus};

  // Check reset values
  note("reset values");
  params = 32'(NUM_CHAINS) | (32'(NUM_STREAMS) << 4) | (32'($clog2(MAX_TONES)) << 8) |
      (32'(NUM_RUS) << 16) | (32'($clog2(WBUF_TONES)) << 24);
  apb.read_check(RegId, IdValue, '1, "ID");
  apb.read_check(RegParams, params, '1, "PARAMS");
  apb.read_check(RegCtrl, 32'h0, '1, "CTRL");
  apb.read_check(RegStatus, StatusIdle, '1, "STATUS");
  apb.read_check(RegFlags, 32'h0, '1, "FLAGS");
  for (int index = 0; index < NumRwRegs; index++) begin
    reg_info_t info = rw_reg(index);
    apb.read_check(info.addr, info.reset, '1, info.name);
  end
  for (int entry = 0; entry < NumRuTables * MaxRus; entry++)
    apb.read_check(RegRuBase + 12'(4 * entry), 32'h0, '1, "RU_ENTRY");
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4)
    apb.read_check(addr, 32'h0, '1, "counter");

  // Check wait states
  apb.read(RegId, value, error);
  if (apb.last_waits != 1)
    fail($sformatf("csr: read took %0d wait states, expected 1", apb.last_waits));
  apb.write(RegPivotLimit, 32'h0000_b400, error);
  if (apb.last_waits != 0)
    fail($sformatf("csr: write took %0d wait states, expected 0", apb.last_waits));

  // Write and read back every read-write register
  note("read and write");
  for (int index = 0; index < NumRwRegs; index++) begin
    reg_info_t info = rw_reg(index);
    logic [31:0] pattern = rng.next();
    apb.write_ok(info.addr, pattern);
    apb.read_check(info.addr, pattern & info.mask, '1, info.name);
    apb.write_ok(info.addr, ~pattern);
    apb.read_check(info.addr, ~pattern & info.mask, '1, info.name);
    apb.write_ok(info.addr, info.reset);
  end
  for (int entry = 0; entry < NumRuTables * MaxRus; entry++) begin
    logic [31:0] pattern = rng.next();
    apb.write_ok(RegRuBase + 12'(4 * entry), pattern);
    apb.read_check(RegRuBase + 12'(4 * entry),
                   entry % MaxRus < NUM_RUS ? pattern & 32'hbfff_ffff : 32'h0, '1, $sformatf(
                   "RU_ENTRY table %0d entry %0d", entry / MaxRus, entry % MaxRus));
    apb.write_ok(RegRuBase + 12'(4 * entry), 32'h0);
  end
  for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4) begin
    logic [31:0] pattern = rng.next();
    apb.write_ok(addr, pattern);
    apb.read_check(addr, pattern, '1, "counter");
    apb.write_ok(addr, 32'h0);
  end

  // Check byte strobes
  apb.write_ok(RegLoadFloor, 32'hffff_ffff, 4'b0101);
  apb.read_check(RegLoadFloor, 32'h00ff_04ff, '1, "LOAD_FLOOR after a strobed write");
  apb.write_ok(RegLoadFloor, 32'h0000_0400);

  // Check action bits read as zero
  apb.write_ok(RegCtrl, CtrlEnable | CtrlSoftReset);
  apb.read_check(RegCtrl, CtrlEnable, '1, "CTRL after ENABLE and SOFT_RESET");
  apb.write_ok(RegCtrl, 32'h0);

  // Ignore writes to read-only registers
  foreach (read_only[i]) begin
    logic [31:0] original;
    apb.read(read_only[i], original, error);
    apb.write(read_only[i], ~original, error);
    if (error) fail($sformatf("csr: write to read-only 0x%03h gave PSLVERR", read_only[i]));
    apb.read_check(read_only[i], original, '1, "read-only after a write");
  end

  // Check PSLVERR on unmapped and unaligned addresses
  note("unmapped addresses");
  foreach (unmapped[i]) begin
    apb.read(unmapped[i], value, error);
    if (!error) fail($sformatf("csr: read of unmapped 0x%03h gave no PSLVERR", unmapped[i]));
    else if (value != 0)
      fail($sformatf("csr: read of unmapped 0x%03h returned 0x%08h", unmapped[i], value));
    apb.write(unmapped[i], 32'hffff_ffff, error);
    if (!error) fail($sformatf("csr: write to unmapped 0x%03h gave no PSLVERR", unmapped[i]));
  end
  apb.read_check(RegCtrl, 32'h0, '1, "CTRL after unmapped writes");
  apb.read_check(RegPivotLimit, 32'h0000_ac00, '1, "PIVOT_LIMIT after unmapped writes");

  // Raise BEAT_DROPPED with a stray data beat
  note("sticky flags and interrupt");
  setup_block();
  wait_cycles(4);
  if (irq !== 1'b0) fail("csr: irq_o set with no flag");
  send_stray_data(5);
  wait_cycles(8);
  apb.read_check(RegFlags, 32'(1) << FlagBeatDropped, 32'(1) << FlagBeatDropped,
                 "FLAGS.BEAT_DROPPED");
  apb.read_check(RegCntDataDropped, 32'h1, '1, "CNT_DATA_DROPPED");
  if (irq !== 1'b0) fail("csr: irq_o set while IRQ_ENABLE is zero");

  // Check the level interrupt
  apb.write_ok(RegIrqEnable, 32'(1) << FlagBeatDropped);
  wait_cycles(2);
  if (irq !== 1'b1) fail("csr: irq_o low with BEAT_DROPPED set and enabled");

  // Check W1C on FLAGS
  apb.write_ok(RegFlags, ~(32'(1) << FlagBeatDropped));
  apb.read_check(RegFlags, 32'(1) << FlagBeatDropped, 32'(1) << FlagBeatDropped,
                 "FLAGS after W1C of other bits");
  apb.write_ok(RegFlags, 32'(1) << FlagBeatDropped, 4'b1110);
  apb.read_check(RegFlags, 32'(1) << FlagBeatDropped, 32'(1) << FlagBeatDropped,
                 "FLAGS after an unstrobed W1C");
  apb.write_ok(RegFlags, 32'(1) << FlagBeatDropped);
  apb.read_check(RegFlags, 32'h0, 32'(1) << FlagBeatDropped, "FLAGS after W1C");
  wait_cycles(2);
  if (irq !== 1'b0) fail("csr: irq_o still set after the flag was cleared");
  apb.write_ok(RegIrqEnable, 32'h0);

  // Saturate a counter
  note("counter saturation");
  apb.write_ok(RegCntDataDropped, 32'hffff_fffe);
  for (int beat = 0; beat < 3; beat++) send_stray_data(6);
  wait_cycles(8);
  apb.read_check(RegCntDataDropped, 32'hffff_ffff, '1, "CNT_DATA_DROPPED saturated");
  apb.read_check(RegFlags, 32'(1) << FlagCounterSaturated, 32'(1) << FlagCounterSaturated,
                 "FLAGS.COUNTER_SATURATED");
  apb.write_ok(RegFlags, 32'hffff_ffff);
  apb.write_ok(RegCntDataDropped, 32'h0);

  // Change an RU table while a packet holds its snapshot
  note("RU table snapshot");
  begin
    lgm_tb_order_checker order = new(llr_sink.received);
    lgm_tb_packet first = new(1, table_cover(0) + 4);
    lgm_tb_packet second = new(2, table_cover(0) + 4);
    ru_mirror_t changed = ru_tables[0];
    first.chain_mask  = all_chains();
    second.chain_mask = all_chains();
    first.build(rng);
    second.build(rng);
    foreach (changed[ru]) begin
      if (changed[ru].valid) changed[ru].bits_m1 = 4'((changed[ru].bits_m1 + 5) % MaxBits);
    end
    first.expect_clean(ru_tables[0], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
    second.expect_clean(changed, NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
    fork
      order.run();
    join_none
    desc_src.push(first.desc_beat());
    while (!desc_src.idle()) @(posedge clk);
    program_ru_table(0, changed);
    desc_src.push(second.desc_beat());
    chest_src.push_all(first.chest);
    chest_src.push_all(second.chest);
    data_src.push_all(first.data);
    data_src.push_all(second.data);
    drain(order);
    order.final_check();
  end
endtask

// One malformed descriptor followed by a clean packet
task automatic malformed_case(string name, malformed_e kind, lgm_tb_packet bad,
                              lgm_tb_packet leading, lgm_tb_rng rng, int next_tag);
  lgm_tb_order_checker order = new(llr_sink.received);
  lgm_tb_packet good = new(next_tag, table_cover(0) + 8);
  logic [31:0] malformed_before;
  logic [31:0] erasures_before;
  logic [31:0] value;
  process runner;

  note($sformatf("malformed case: %s", name));
  read_counter(reg_malformed(kind), malformed_before);
  read_counter(reg_erasures(ReasonDescError), erasures_before);

  // Queue the packets in stream order
  good.symbols = 2;
  good.chain_mask = all_chains();
  good.build(rng);
  if (leading != null)
    leading.expect_clean(ru_tables[leading.ru_sel], NUM_RUS, clean_reasons(PolicyRecompute),
                         order.expected);
  bad.expect_erased(ReasonDescError, order.expected);
  good.expect_clean(ru_tables[0], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
  if (leading != null) desc_src.push(leading.desc_beat());
  desc_src.push(bad.desc_beat());
  desc_src.push(good.desc_beat());
  if (leading != null) chest_src.push_all(leading.chest);
  chest_src.push_all(bad.chest);
  chest_src.push_all(good.chest);
  if (leading != null) data_src.push_all(leading.data);
  data_src.push_all(bad.data);
  data_src.push_all(good.data);
  fork
    begin
      runner = process::self();
      order.run();
    end
  join_none
  drain(order);
  runner.kill();
  order.final_check();

  // Check the recovery time of the clean packet
  check_recovery(name, next_tag, 0);
  desc_src.accepted.delete();
  chest_src.accepted.delete();

  // Check the flag and the counters
  apb.read_check(RegFlags, 32'(1) << FlagDescError, 32'(1) << FlagDescError, {
                 name, ": FLAGS.DESC_ERROR"});
  apb.write_ok(RegFlags, 32'hffff_ffff);
  apb.read_check(reg_malformed(kind), malformed_before + 1, '1, {name, ": CNT_MALFORMED"});
  apb.read_check(reg_erasures(ReasonDescError), erasures_before + 32'(bad.data.size()), '1, {
                 name, ": CNT_ERASURES for descriptor errors"});
endtask

// Every malformed descriptor case
task automatic test_malformed();
  lgm_tb_rng rng = new(seed, "malformed");
  lgm_tb_packet bad;
  lgm_tb_packet leading;
  ru_mirror_t saved;
  int tag = 1;
  int streams = NUM_STREAMS < NUM_CHAINS ? NUM_STREAMS : NUM_CHAINS;
  int tones = MAX_TONES < 24 ? MAX_TONES : 24;

  setup_block();
  set_backpressure(10, 80);
  saved = ru_tables[3];

  // Tone count zero and oversize
  bad = new(tag, 0);
  bad.data_tones = 16;
  bad.chest_tones = 16;
  bad.build(rng);
  malformed_case("tone count zero", MalToneCount, bad, null, rng, tag + 1);
  tag += 2;

  bad = new(tag, MAX_TONES + 1);
  bad.data_tones = 16;
  bad.chest_tones = 16;
  bad.build(rng);
  malformed_case("tone count above MAX_TONES", MalToneCount, bad, null, rng, tag + 1);
  tag += 2;

  if (WBUF_TONES < MAX_TONES) begin
    bad = new(tag, WBUF_TONES + 1);
    bad.data_tones = 16;
    bad.chest_tones = 16;
    bad.build(rng);
    malformed_case("tone count above WBUF_TONES", MalToneCount, bad, null, rng, tag + 1);
    tag += 2;
  end

  // Chain mask zero within NUM_CHAINS
  bad = new(tag, tones);
  bad.chain_mask = 0;
  bad.build(rng);
  malformed_case("chain mask zero", MalChainMask, bad, null, rng, tag + 1);
  tag += 2;

  if (NUM_CHAINS < MaxChains) begin
    bad = new(tag, tones);
    bad.chain_mask = 8'hff & ~all_chains();
    bad.build(rng);
    malformed_case("chain mask outside NUM_CHAINS", MalChainMask, bad, null, rng, tag + 1);
    tag += 2;
  end

  // Reserved policy
  bad = new(tag, tones);
  bad.policy = 3;
  bad.chain_mask = all_chains();
  bad.build(rng);
  malformed_case("policy 3", MalPolicy, bad, null, rng, tag + 1);
  tag += 2;

  // Tag of a packet in flight
  leading = new(tag, table_cover(0) + 4);
  leading.chain_mask = all_chains();
  leading.build(rng);
  bad = new(tag, tones);
  bad.chain_mask = all_chains();
  bad.build(rng);
  malformed_case("tag in use", MalTagInUse, bad, leading, rng, tag + 1);
  tag += 2;

  // Streams above the active chains
  if (streams >= 2) begin
    ru_mirror_t entries;
    foreach (entries[ru]) entries[ru] = '0;
    entries[0] = ru_entry(0, 16, 2, 4);
    program_ru_table(3, entries);
    bad = new(tag, tones);
    bad.ru_sel = 3;
    bad.chain_mask = 1;
    bad.build(rng);
    malformed_case("RU streams above active chains", MalRuTable, bad, null, rng, tag + 1);
    tag += 2;
  end

  // Streams above NUM_STREAMS
  if (NUM_STREAMS < MaxStreams) begin
    ru_mirror_t entries;
    foreach (entries[ru]) entries[ru] = '0;
    entries[0] = ru_entry(0, 16, NUM_STREAMS + 1, 4);
    program_ru_table(3, entries);
    bad = new(tag, tones);
    bad.ru_sel = 3;
    bad.chain_mask = 8'hff;
    bad.build(rng);
    malformed_case("RU streams above NUM_STREAMS", MalRuTable, bad, null, rng, tag + 1);
    tag += 2;
  end

  // RU range past the tone count
  begin
    ru_mirror_t entries;
    foreach (entries[ru]) entries[ru] = '0;
    entries[0] = ru_entry(0, 32, 1, 2);
    program_ru_table(3, entries);
    bad = new(tag, tones);
    bad.ru_sel = 3;
    bad.chain_mask = all_chains();
    bad.build(rng);
    malformed_case("RU range past the tone count", MalRuTable, bad, null, rng, tag + 1);
    tag += 2;
  end

  // Two valid entries overlapping
  if (NUM_RUS >= 2) begin
    ru_mirror_t entries;
    foreach (entries[ru]) entries[ru] = '0;
    entries[0] = ru_entry(0, 12, 1, 2);
    entries[1] = ru_entry(8, 8, 1, 2);
    program_ru_table(3, entries);
    bad = new(tag, tones);
    bad.ru_sel = 3;
    bad.chain_mask = all_chains();
    bad.build(rng);
    malformed_case("RU entries overlapping", MalRuTable, bad, null, rng, tag + 1);
    tag += 2;
  end

  program_ru_table(3, saved);
endtask

// Check every input TREADY low for one cycle
function automatic void check_inputs_blocked(string what);
  if (desc_if.tready || chest_if.tready || data_if.tready)
    fail($sformatf(
         "%s: input TREADY high (desc %0b, chest %0b, data %0b)",
         what,
         desc_if.tready,
         chest_if.tready,
         data_if.tready
         ));
endfunction

// Queue the old traffic that a reset interrupts
task automatic start_old_traffic(lgm_tb_rng rng, int packets);
  for (int index = 0; index < packets; index++) begin
    lgm_tb_packet packet = random_packet(rng, index, MAX_TONES < 120 ? MAX_TONES : 120, 2);
    packet.policy = PolicyRecompute;
    send_packet(packet);
  end
endtask

// Build the packets sent after a reset
function automatic void fresh_traffic(lgm_tb_rng rng, ref lgm_tb_packet packets[$],
                                      lgm_tb_order_checker order);
  for (int index = 0; index < 3; index++) begin
    lgm_tb_packet packet = random_packet(rng, 8 + index, MAX_TONES < 120 ? MAX_TONES : 120, 2);
    packet.policy = PolicyRecompute;
    packet.expect_clean(ru_tables[packet.ru_sel], NUM_RUS, clean_reasons(PolicyRecompute),
                        order.expected);
    packets.push_back(packet);
  end
endfunction

// Check the LLR beats after a reset against the fresh packets
function automatic void check_after_reset(lgm_tb_beat log[$], int first, lgm_tb_order_checker order,
                                          int orphan_tag);
  for (int i = first; i < log.size(); i++) begin
    int tag = int'(llr_tag(log[i].user));
    if (tag >= 8 && tag < 11) order.check(log[i]);
    else if (tag != orphan_tag)
      fail($sformatf("llr beat after the reset carries tag %0d of a packet lost in the reset", tag
           ));
  end
  order.final_check();
endfunction

// rst_ni alone in mid-traffic
task automatic test_hard_reset();
  lgm_tb_rng rng = new(seed, "hard_reset");
  lgm_tb_order_checker order = new(llr_sink.received);
  lgm_tb_packet fresh[$];
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_collector sinr_log = new(sinr_sink.received);
  ru_mirror_t saved[NumRuTables];
  longint unsigned reset_end;
  int orphan_tag = -1;
  int first_after = 0;

  setup_block();
  saved = ru_tables;
  set_backpressure(10, 70);
  fork
    llr_log.run();
    sinr_log.run();
  join_none
  start_old_traffic(rng, 6);

  // Wait until output has started
  while (llr_sink.count < 20) @(posedge clk);
  wait_cycles(rng.range(0, 200));

  // Assert rst_ni with the upstream still presenting
  note("asserting rst_ni");
  rst_ni <= 1'b0;
  desc_src.abandon();
  chest_src.abandon();
  data_src.abandon();
  @(posedge clk);
  if (desc_src.presenting) orphan_tag = int'(desc_if.tdata[126:123]);
  for (int count = 0; count < 6; count++) begin
    check_inputs_blocked("rst_ni low");
    if (llr_if.tvalid || sinr_if.tvalid) fail("rst_ni low: output TVALID high");
    if (dut.rst_n) fail("rst_ni low: block reset not asserted");
    @(posedge clk);
  end

  // Release rst_ni and queue the fresh packets
  rst_ni <= 1'b1;
  fresh_traffic(rng, fresh, order);
  foreach (fresh[i]) desc_src.push(fresh[i].desc_beat());
  foreach (fresh[i]) chest_src.push_all(fresh[i].chest);
  foreach (fresh[i]) data_src.push_all(fresh[i].data);
  for (int count = 0; count < 2; count++) begin
    @(posedge clk);
    check_inputs_blocked("reset release");
    if (llr_if.tvalid || sinr_if.tvalid) fail("reset release: output TVALID high");
  end

  // Start an APB access in the first cycle out of reset
  reset_end   = cycle;
  first_after = llr_log.beats.size();
  note("reset released, APB write in the first cycle");
  fork
    begin
      @(posedge clk);
      if (!dut.rst_n) fail("block still in reset two cycles after rst_ni rose");
    end
  join_none
  apb.write_ok(reg_ru_entry(0, 0), saved[0][0]);
  apb.read_check(reg_ru_entry(0, 0), saved[0][0], '1, "RU entry written in the first cycle");
  apb.read_check(RegCtrl, 32'h0, '1, "CTRL after rst_ni");
  for (int ru_table = 0; ru_table < NumRuTables; ru_table++)
    program_ru_table(ru_table, saved[ru_table]);
  apb.write_ok(RegCtrl, CtrlEnable);

  // Drain the fresh packets
  while (!sources_idle()) @(posedge clk);
  for (int count = 0; count < 100; count++) begin
    int seen = 0;
    for (int i = first_after; i < llr_log.beats.size(); i++) begin
      if (llr_tag(llr_log.beats[i].user) >= 8 && llr_tag(llr_log.beats[i].user) < 11) seen++;
    end
    if (seen >= order.expected.size()) break;
    wait_cycles(100);
  end
  wait_cycles(300);
  if (orphan_tag >= 0)
    note($sformatf("descriptor of tag %0d was held through the reset", orphan_tag));
  check_after_reset(llr_log.beats, first_after, order, orphan_tag);
endtask

// Soft reset alone in mid-traffic, optionally with the LLR sink holding a beat across it
task automatic test_soft_reset(bit hold_sink = 0);
  lgm_tb_rng rng = new(seed, "soft_reset");
  lgm_tb_order_checker order = new(llr_sink.received);
  lgm_tb_packet fresh[$];
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_collector sinr_log = new(sinr_sink.received);
  longint unsigned soft_start;
  longint unsigned soft_end;
  int active_cycles = 0;
  int orphan_tag = -1;
  bit llr_held;
  bit llr_open;
  int llr_open_tag;
  bit sinr_held;
  bit sinr_open;
  int sinr_open_tag;
  int next;

  setup_block();
  set_backpressure(10, 70);
  fork
    llr_log.run();
    sinr_log.run();
  join_none
  start_old_traffic(rng, 6);

  // Wait for an open output packet
  while (llr_sink.count < 20) @(posedge clk);
  wait_cycles(rng.range(0, 100));
  while (!(llr_log.beats.size() > 0 && !llr_log.beats[$].last)) @(posedge clk);

  // Hold the LLR sink until a beat waits
  if (hold_sink) begin
    int count = 0;
    llr_sink.ready_prob = 0;
    while (!(llr_if.tvalid && !llr_if.tready) && count < 2000) begin
      count++;
      @(posedge clk);
    end
    if (count >= 2000) fail("soft reset: no LLR beat presented to the held sink");
  end

  // Request the soft reset and queue the fresh packets
  note("writing CTRL.SOFT_RESET");
  apb.write_ok(RegCtrl, CtrlEnable | CtrlSoftReset);
  desc_src.abandon();
  chest_src.abandon();
  data_src.abandon();
  fresh_traffic(rng, fresh, order);
  foreach (fresh[i]) desc_src.push(fresh[i].desc_beat());
  foreach (fresh[i]) chest_src.push_all(fresh[i].chest);
  foreach (fresh[i]) data_src.push_all(fresh[i].data);

  // Observe the soft reset window
  for (int count = 0; count < 8 && !dut.csr_all_soft_reset; count++) @(posedge clk);
  if (!dut.csr_all_soft_reset) fail("soft reset did not start within 8 cycles of the CTRL write");
  soft_start = cycle;
  llr_held   = llr_if.tvalid;
  sinr_held  = sinr_if.tvalid;
  if (desc_src.presenting) orphan_tag = int'(desc_if.tdata[126:123]);
  while (dut.csr_all_soft_reset && active_cycles < 64) begin
    check_inputs_blocked("soft reset");
    active_cycles++;
    @(posedge clk);
  end
  soft_end = cycle;
  if (hold_sink) begin
    if (!llr_held) fail("soft reset: began with no LLR beat held");
    if (!(llr_if.tvalid && !llr_if.tready))
      fail("soft reset: held LLR beat gone when the reset ended");
    llr_sink.ready_prob = 70;
  end
  if (active_cycles != SoftResetCycles)
    fail($sformatf("soft reset lasted %0d cycles, expected %0d", active_cycles, SoftResetCycles));

  // Read CTRL right after the reset
  apb.read_check(RegCtrl, CtrlEnable, '1, "CTRL after the soft reset");

  // Drain the fresh packets
  while (!sources_idle()) @(posedge clk);
  wait_cycles(2000);
  if (orphan_tag >= 0)
    note($sformatf("descriptor of tag %0d was held through the soft reset", orphan_tag));

  // Check the first descriptor after the soft reset was taken at once
  foreach (desc_src.accepted[i])
    if (desc_src.accepted[i].stamp >= soft_end) begin
      if (desc_src.accepted[i].stamp > soft_end + 1)
        fail($sformatf(
             "first descriptor after the soft reset taken %0d cycles after it ended",
             desc_src.accepted[i].stamp - soft_end
             ));
      break;
    end

  // Find the output state when the soft reset began
  next = 0;
  while (next < llr_log.beats.size() && llr_log.beats[next].stamp < soft_start) next++;
  llr_open = next > 0 && !llr_log.beats[next-1].last;
  llr_open_tag = next > 0 ? int'(llr_tag(llr_log.beats[next-1].user)) : -1;
  if (llr_held && next < llr_log.beats.size()) begin
    llr_open = !llr_log.beats[next].last;
    llr_open_tag = int'(llr_tag(llr_log.beats[next].user));
    next++;
  end

  // Expect one closing beat for an open LLR packet
  if (llr_open) begin
    if (next >= llr_log.beats.size()) fail("llr: no closing beat after the soft reset");
    else begin
      lgm_tb_beat beat = llr_log.beats[next];
      logic [3:0] reason = llr_reason(beat.user);
      int tag = int'(llr_tag(beat.user));
      if (!beat.last || reason != ReasonFlush || tag != llr_open_tag || beat.data[LlrDataW-1:0] != 0)
        fail($sformatf(
             "llr: closing beat has tag %0d reason %0d TLAST %0d, expected tag %0d reason 2 TLAST 1",
             tag,
             reason,
             beat.last,
             llr_open_tag
             ));
      next++;
    end
  end
  note($sformatf("soft reset with the LLR packet open %0b and a beat held %0b", llr_open, llr_held
       ));
  check_after_reset(llr_log.beats, next, order, orphan_tag);

  // Expect the SINR summary closed in the same way
  next = 0;
  while (next < sinr_log.beats.size() && sinr_log.beats[next].stamp < soft_start) next++;
  sinr_open = next > 0 && !sinr_log.beats[next-1].last;
  sinr_open_tag = next > 0 ? int'(sinr_log.beats[next-1].data[3:0]) : -1;
  if (sinr_held && next < sinr_log.beats.size()) begin
    sinr_open = !sinr_log.beats[next].last;
    sinr_open_tag = int'(sinr_log.beats[next].data[3:0]);
    next++;
  end
  if (sinr_open && (next >= sinr_log.beats.size() || !sinr_log.beats[next].last
                    || int'(sinr_log.beats[next].data[3:0]) != sinr_open_tag))
    fail(
        "sinr: open summary not closed by a beat of the same packet with TLAST after the soft reset");
endtask

// Check the LLR beats of one flushed packet and return its flush erasures
function automatic int check_flushed(lgm_tb_beat log[$], lgm_tb_packet packet, int taken);
  bit [15:0] own = clean_reasons(PolicyRecompute) | 16'(1 << ReasonNoRu);
  int index = 0;
  int flushed = 0;
  foreach (log[i]) begin
    lgm_tb_beat beat = log[i];
    logic [3:0] reason = llr_reason(beat.user);
    string name = tone_name(beat.user);
    if (int'(llr_tag(beat.user)) != packet.tag) continue;
    if (index >= taken) begin
      fail($sformatf("flush: extra beat %s after the %0d tones taken", name, taken));
      index++;
      continue;
    end
    if (llr_tone(
            beat.user
        ) != packet.data[index].user[11:0] || llr_symbol(
            beat.user
        ) != packet.data[index].user[23:12])
      fail($sformatf(
           "flush: beat %0d of tag %0d is %s, expected symbol %0d tone %0d",
           index,
           packet.tag,
           name,
           packet.data[index].user[23:12],
           packet.data[index].user[11:0]
           ));
    if (beat.last != (index == taken - 1))
      fail($sformatf(
           "flush: %s has TLAST %0d, expected it on tone %0d of %0d taken",
           name,
           beat.last,
           index + 1,
           taken
           ));
    if (reason == ReasonFlush) flushed++;
    else if (flushed > 0)
      fail($sformatf("flush: %s has reason %0d after a flush erasure", name, reason));
    else if (!own[reason]) fail($sformatf("flush: %s has reason %0d", name, reason));
    if (reason > 1 && beat.data[LlrDataW-1:0] != 0)
      fail($sformatf("flush: erased %s has nonzero LLRs", name));
    index++;
  end
  if (index < taken)
    fail($sformatf("flush: %0d of the %0d tones taken of tag %0d left", index, taken, packet.tag));
  note($sformatf(
       "flush: tag %0d left %0d tones, the last %0d as flush erasures", packet.tag, index, flushed
       ));
  return flushed;
endfunction

// Flush with packets open at every stage
task automatic test_flush();
  lgm_tb_rng rng = new(seed, "flush");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_order_checker order = new(llr_sink.received);
  int ready_tones = MAX_TONES < 64 ? MAX_TONES : 64;
  lgm_tb_packet ready_packet = new(3, ready_tones);
  lgm_tb_packet cut = new(1, 16);
  lgm_tb_packet waiting = new(2, 16);
  lgm_tb_packet next = new(4, table_cover(0) + 8);
  int ready_taken = 100;
  int cut_estimates = 8;
  int cut_taken = 19;
  int flushed = 0;
  longint unsigned busy_clear = 0;
  logic [31:0] erasures_before;
  logic [31:0] chest_dropped_before;
  logic [31:0] data_dropped_before;

  setup_block();
  set_backpressure(0, 0);
  sinr_sink.ready_prob = 100;
  fork
    llr_log.run();
  join_none
  read_counter(reg_erasures(ReasonFlush), erasures_before);
  read_counter(RegCntChestDropped, chest_dropped_before);
  read_counter(RegCntDataDropped, data_dropped_before);

  // Draw a packet with its bank written, one cut in its estimates and one not started
  ready_packet.symbols = ready_taken / ready_tones + 1;
  ready_packet.ru_sel = 2;
  ready_packet.chain_mask = all_chains();
  ready_packet.build(rng);
  cut.symbols = 2;
  cut.chain_mask = all_chains();
  cut.build(rng);
  waiting.chain_mask = all_chains();
  waiting.build(rng);
  next.symbols = 2;
  next.chain_mask = all_chains();
  next.build(rng);
  next.expect_clean(ru_tables[0], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);

  // Send part of each with the LLR sink held
  desc_src.push(ready_packet.desc_beat());
  desc_src.push(cut.desc_beat());
  desc_src.push(waiting.desc_beat());
  chest_src.push_all(ready_packet.chest);
  for (int i = 0; i < cut_estimates; i++) chest_src.push(cut.chest[i]);
  for (int i = 0; i < ready_taken; i++) data_src.push(ready_packet.data[i]);
  for (int i = 0; i < cut_taken; i++) data_src.push(cut.data[i]);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(300);
  if (llr_log.beats.size() != 0) fail("flush: LLR beats taken while the sink was held");

  // Flush, then offer the rest of the cut packet and a new packet
  apb.read_check(RegStatus, 32'h0, StatusFlushBusy, "STATUS.FLUSH_BUSY before the flush");
  note("writing CTRL.FLUSH");
  apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  fork
    begin
      while (!dut.seq_csr_status.flush_busy) @(posedge clk);
      while (dut.seq_csr_status.flush_busy) @(posedge clk);
      busy_clear = cycle;
    end
  join_none
  wait_cycles(2);
  for (int i = cut_estimates; i < cut.chest.size(); i++) chest_src.push(cut.chest[i]);
  for (int i = cut_taken; i < cut.data.size(); i++) data_src.push(cut.data[i]);
  send_packet(next);
  apb.read_check(RegStatus, StatusFlushBusy, StatusFlushBusy, "STATUS.FLUSH_BUSY during the flush");
  wait_cycles(200);
  llr_sink.ready_prob = 100;

  // Wait for the flush to complete
  for (int count = 0; count < 400 && busy_clear == 0; count++) wait_cycles(50);
  if (busy_clear == 0) begin
    fail("flush: STATUS.FLUSH_BUSY still set 20,000 cycles after the flush was written");
    return;
  end
  note("flush complete");
  apb.read_check(RegStatus, 32'h0, StatusFlushBusy, "STATUS.FLUSH_BUSY after the flush");
  apb.read_check(RegFlags, 32'(1) << FlagFlushDone, 32'(1) << FlagFlushDone, "FLAGS.FLUSH_DONE");

  // Drain the new packet
  for (
      int count = 0;
      count < 400 && !(sources_idle() && llr_log.beats.size() >= ready_taken
       + cut_taken + order.expected.size());
      count++
  )
    wait_cycles(50);
  wait_cycles(500);

  // Check the flushed packets and the new one
  flushed += check_flushed(llr_log.beats, ready_packet, ready_taken);
  flushed += check_flushed(llr_log.beats, cut, cut_taken);
  foreach (llr_log.beats[i]) begin
    int tag = int'(llr_tag(llr_log.beats[i].user));
    if (tag == next.tag) order.check(llr_log.beats[i]);
    else if (tag != ready_packet.tag && tag != cut.tag)
      fail($sformatf(
           "flush: beat %s of a packet that took no data beat", tone_name(llr_log.beats[i].user)));
  end
  order.final_check();
  apb.read_check(reg_erasures(ReasonFlush), erasures_before + 32'(flushed), '1,
                 "CNT_ERASURES for flush");
  apb.read_check(RegCntChestDropped, chest_dropped_before + 32'(cut.chest.size() - cut_estimates),
                 '1, "CNT_CHEST_DROPPED for the cut packet's later estimates");
  apb.read_check(RegCntDataDropped, data_dropped_before + 32'(cut.data.size() - cut_taken), '1,
                 "CNT_DATA_DROPPED for the cut packet's later data");

  // Check the new packet waited for the flush and then recovered
  // Allow one cycle, because the watcher and the source sample the clock edge in either order.
  foreach (desc_src.accepted[i])
    if (int'(desc_src.accepted[i].data[126:123]) == next.tag && desc_src.accepted[i].stamp + 1 < busy_clear)
      fail("flush: descriptor taken before STATUS.FLUSH_BUSY cleared");
  check_recovery("flush", next.tag, busy_clear);
endtask

// Data packets that stop before their TLAST
task automatic test_data_timeout();
  lgm_tb_rng rng = new(seed, "data_timeout");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_order_checker order = new(llr_sink.received);
  lgm_tb_packet packets[4];
  int timeout = 300;
  int sent = 20;
  int seen;
  logic [31:0] timeouts_before;
  logic [31:0] no_last_before;
  longint unsigned last_taken;

  setup_block();
  set_backpressure(10, 80);
  fork
    llr_log.run();
  join_none
  read_counter(reg_malformed(MalDataTimeout), timeouts_before);
  read_counter(reg_malformed(MalDataNoLast), no_last_before);
  apb.write_ok(RegDataTimeout, 32'(timeout));

  // Draw two cut packets, each followed by a clean one
  foreach (packets[i]) begin
    packets[i] = new(i + 1, table_cover(0) + 8);
    packets[i].symbols = 2;
    packets[i].chain_mask = all_chains();
    packets[i].build(rng);
    if (i % 2 == 0) packets[i].data = packets[i].data[0:sent-1];
    packets[i].expect_clean(ru_tables[0], NUM_RUS, clean_reasons(PolicyRecompute), order.expected);
    if (i % 2 == 0) order.expected[$].last = 1'b1;
  end

  // Stop the first packet's data and let the timeout close it
  note($sformatf(
       "DATA_TIMEOUT %0d, data stops after %0d of %0d beats",
       timeout,
       sent,
       2 * packets[0].tone_count
       ));
  send_packet(packets[0]);
  while (!sources_idle()) @(posedge clk);
  last_taken = data_src.last_accept;
  for (
      int count = 0;
      count < 4 * timeout && !(llr_log.beats.size() > 0 && llr_log.beats[$].last);
      count++
  )
    @(posedge clk);
  if (!(llr_log.beats.size() == sent && llr_log.beats[$].last))
    fail($sformatf(
         "timeout: %0d beats and no TLAST %0d cycles after the last data beat",
         llr_log.beats.size(),
         4 * timeout
         ));
  else if (llr_log.beats[$].stamp < last_taken + timeout)
    fail($sformatf(
         "timeout: packet closed %0d cycles after its last data beat, DATA_TIMEOUT %0d",
         llr_log.beats[$].stamp - last_taken,
         timeout
         ));
  else
    note($sformatf(
         "timeout: packet closed %0d cycles after its last data beat",
         llr_log.beats[$].stamp - last_taken
         ));
  apb.read_check(reg_malformed(MalDataTimeout), timeouts_before + 1, '1,
                 "CNT_MALFORMED data timeout");
  apb.read_check(RegFlags, 32'(1) << FlagDataFraming, 32'(1) << FlagDataFraming,
                 "FLAGS.DATA_FRAMING");
  apb.write_ok(RegFlags, 32'hffff_ffff);

  // Send a clean packet
  send_packet(packets[1]);
  while (!sources_idle() || llr_log.beats.size() < sent + packets[1].data.size()) @(posedge clk);
  check_recovery("data timeout", packets[1].tag, 0);

  // Switch the timeout off and leave a packet open for 70,000 cycles
  apb.write_ok(RegDataTimeout, 32'h0);
  send_packet(packets[2]);
  while (!sources_idle()) @(posedge clk);
  note("timeout off, data idle for 70,000 cycles");
  wait_cycles(70000);
  seen = 0;
  foreach (llr_log.beats[i]) begin
    if (int'(llr_tag(llr_log.beats[i].user)) == packets[2].tag) begin
      seen++;
      if (llr_log.beats[i].last) fail("timeout off: the idle packet was closed");
    end
  end
  if (seen >= sent) fail($sformatf("timeout off: %0d beats left, the newest must wait", seen));

  // Close it with the next tag
  send_packet(packets[3]);
  drain_log(llr_log, order.expected.size());
  foreach (llr_log.beats[i]) order.check(llr_log.beats[i]);
  order.final_check();
  apb.read_check(reg_malformed(MalDataTimeout), timeouts_before + 1, '1,
                 "CNT_MALFORMED data timeout after the timeout was off");
  apb.read_check(reg_malformed(MalDataNoLast), no_last_before + 1, '1,
                 "CNT_MALFORMED data TLAST missing");
  apb.write_ok(RegDataTimeout, 32'h0000_2000);
endtask

// Wait until a log holds a number of beats and the sources are idle
task automatic drain_log(lgm_tb_collector log, int beats);
  for (int count = 0; count < 1000 && !(sources_idle() && log.beats.size() >= beats); count++)
    wait_cycles(50);
  wait_cycles(300);
endtask

// Copy the estimates of one packet into another, which then sees the same channel
function automatic void copy_channel(lgm_tb_packet from, lgm_tb_packet to);
  foreach (to.chest[i]) to.chest[i].data = from.chest[i].data;
endfunction

// Flush of a descriptor-error packet whose data wait behind the held LLR sink
task automatic test_flush_desc_error();
  lgm_tb_rng rng = new(seed, "flush_desc_error");
  lgm_tb_collector llr_log = new(llr_sink.received);
  lgm_tb_packet bad;
  logic [31:0] status = StatusFlushBusy;
  bit error;
  int index = 0;
  int flushed = 0;

  setup_block();
  set_backpressure(0, 0);
  sinr_sink.ready_prob = 100;
  fork
    llr_log.run();
  join_none

  // Queue more data tones than the block admits ahead of the sink
  bad = new(5, table_cover(0));
  bad.symbols = 100 / bad.tone_count + 1;
  bad.policy = 3;
  bad.chain_mask = all_chains();
  bad.build(rng);
  send_packet(bad);
  while (!sources_idle()) @(posedge clk);
  wait_cycles(300);
  if (llr_log.beats.size() != 0) fail("flush_desc_error: LLR beats taken while the sink was held");

  // Flush, then release the sink
  note($sformatf("writing CTRL.FLUSH with %0d data beats of tag %0d taken", bad.data.size(), bad.tag));
  apb.write_ok(RegCtrl, CtrlEnable | CtrlFlush);
  wait_cycles(200);
  llr_sink.ready_prob = 100;
  for (int count = 0; count < 400 && (status & StatusFlushBusy) != 0; count++) begin
    wait_cycles(50);
    apb.read(RegStatus, status, error);
  end
  if ((status & StatusFlushBusy) != 0) begin
    fail("flush_desc_error: STATUS.FLUSH_BUSY still set 20,000 cycles after the flush was written");
    return;
  end
  note("flush complete");
  wait_cycles(300);

  // Check a run of reason 3 and a run of reason 2, every tone with zero fields and LLRs
  foreach (llr_log.beats[i]) begin
    lgm_tb_beat beat = llr_log.beats[i];
    logic [3:0] reason = llr_reason(beat.user);
    string name = tone_name(beat.user);
    if (int'(llr_tag(beat.user)) != bad.tag || index >= bad.data.size()) begin
      fail($sformatf("flush_desc_error: extra beat %s", name));
      continue;
    end
    if (llr_tone(beat.user) != bad.data[index].user[11:0]
        || llr_symbol(beat.user) != bad.data[index].user[23:12])
      fail($sformatf("flush_desc_error: beat %0d is %s, expected symbol %0d tone %0d", index, name,
                     bad.data[index].user[23:12], bad.data[index].user[11:0]));
    if (beat.last != (index == bad.data.size() - 1))
      fail($sformatf("flush_desc_error: %s has TLAST %0d", name, beat.last));
    if (reason == ReasonFlush) flushed++;
    else if (reason != ReasonDescError || flushed > 0)
      fail($sformatf("flush_desc_error: %s has reason %0d after %0d flush erasures", name, reason,
                     flushed));
    if (llr_ru(beat.user) != 0 || llr_stream_mask(beat.user) != 0 || llr_bits(beat.user) != 0)
      fail($sformatf("flush_desc_error: %s with reason %0d has RU %0d, stream mask 0x%0h and bits %0d",
                     name, reason, llr_ru(beat.user), llr_stream_mask(beat.user), llr_bits(beat.user)));
    if (beat.data[LlrDataW-1:0] != 0) fail($sformatf("flush_desc_error: erased %s has nonzero LLRs", name));
    index++;
  end
  if (index < bad.data.size())
    fail($sformatf("flush_desc_error: %0d of the %0d data tones left", index, bad.data.size()));
  if (flushed == 0) fail("flush_desc_error: no tone left with reason 2, so the flush met no tone");
  note($sformatf("flush_desc_error: tag %0d left %0d tones, the last %0d as flush erasures", bad.tag, index,
                 flushed));
endtask

// One long-delay window whose last packet sees a new channel
task automatic jump_window(lgm_tb_rng rng, ref int tag, input int delay, input bit wait_ready,
                           lgm_tb_order_checker order);
  lgm_tb_packet packets[4];
  int tones = MAX_TONES < 32 ? MAX_TONES : 32;
  logic [31:0] status;
  bit error;
  bit ready_seen = 0;

  // Draw a compute packet, two reuse packets on its channel and one on a new channel
  foreach (packets[i]) begin
    packets[i] = new(tag, tones);
    tag = (tag + 1) % NumTags;
    packets[i].ru_sel = 1;
    packets[i].policy = PolicyLongDelay;
    packets[i].nw_code = 3;
    packets[i].chain_mask = all_chains();
    packets[i].build(rng);
    if (i > 0 && i < 3) copy_channel(packets[0], packets[i]);
    packets[i].expect_clean(ru_tables[1], NUM_RUS, clean_reasons(PolicyLongDelay), order.expected);
  end
  for (int i = 0; i < 3; i++) send_packet(packets[i]);
  while (!sources_idle()) @(posedge clk);

  // Wait for the next bank's build to finish
  if (wait_ready) begin
    for (int count = 0; count < 500 && !ready_seen; count++) begin
      apb.read(RegStatus, status, error);
      ready_seen = status[9:8] == BankReady || status[11:10] == BankReady;
    end
    if (!ready_seen) fail("long delay: the next bank never became READY");
    else
      note($sformatf("long delay: next bank READY, banks %0d and %0d", status[9:8], status[11:10]));
  end else wait_cycles(delay);
  send_packet(packets[3]);
  while (!(sources_idle() && order.complete())) @(posedge clk);
  wait_cycles(200);
  apb.read_check(RegStatus, StatusIdle, 32'h0000_0ff3, "STATUS after the tripped window");
endtask

// Channel jumps against a finished and a running long-delay build
task automatic test_long_delay_discard();
  lgm_tb_rng rng = new(seed, "long_delay_discard");
  lgm_tb_order_checker order = new(llr_sink.received);
  logic [31:0] trips_before;
  int windows = 0;
  int tag = 1;

  setup_block();
  set_backpressure(0, 100);
  fork
    order.run();
  join_none
  read_counter(RegCntTrips, trips_before);
  apb.write_ok(RegLdInterval, 32'h2);

  // Jump once the next bank is READY
  note("jump with the next bank READY");
  jump_window(rng, tag, 0, 1, order);
  windows++;

  // Sweep the jump across the build
  note("jump swept across the build");
  for (int delay = 0; delay <= 160; delay++) begin
    jump_window(rng, tag, delay, 0, order);
    windows++;
  end
  order.final_check();
  if (order.reason_count[ReasonChanChanged] == 0) fail("long delay: no tone erased for a trip");
  apb.read_check(RegCntTrips, trips_before + 32'(windows), '1, "CNT_TRIPS, one per window");
  apb.write_ok(RegLdInterval, 32'h0);
endtask
