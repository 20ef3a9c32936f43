// STATUS.IDLE at the end of weight builds

localparam logic [11:0] RegCntInvInvalid = 12'h280;
localparam int unsigned NumBuildCounters = 9;
localparam int unsigned IdleQuietReads = 64;
localparam int unsigned IdleReadLimit = 6000;

typedef logic [31:0] build_counts_t[NumBuildCounters];

function automatic string build_counter_name(int index);
  if (index == 0) return "CNT_ILL_COND";
  if (index == 1) return "CNT_INV_INVALID";
  return $sformatf("CNT_SAT[%0d]", index - 2);
endfunction

// Read the counters that a weight build moves
task automatic read_build_counts(output build_counts_t counts);
  read_counter(RegCntIllCond, counts[0]);
  read_counter(RegCntInvInvalid, counts[1]);
  for (int unit = 0; unit < 7; unit++) read_counter(RegCntSat + 12'(4 * unit), counts[2+unit]);
endtask

// Draw the packets of one window on one channel
function automatic void idle_packets(lgm_tb_rng rng, ref int tag, input int policy, int count, int tones,
                                     ref lgm_tb_packet packets[$]);
  packets.delete();
  for (int i = 0; i < count; i++) begin
    lgm_tb_packet packet = new(tag, tones);
    tag = tag % (NumTags - 1) + 1;
    packet.policy = policy;
    packet.nw_code = 0;
    packet.chain_mask = all_chains();
    packet.noise_var = 12'h564;
    packet.build(rng);
    if (i > 0) copy_channel(packets[0], packet);
    packets.push_back(packet);
  end
endfunction

// Send packets and wait until every LLR beat has been taken
task automatic idle_send(lgm_tb_packet packets[$], lgm_tb_order_checker order, bit [15:0] extra_reasons = 0);
  foreach (packets[i])
    packets[i].expect_clean(ru_tables[0], NUM_RUS, clean_reasons(packets[i].policy) | extra_reasons,
                            order.expected);
  foreach (packets[i]) send_packet(packets[i]);
  while (!(sources_idle() && order.complete())) @(posedge clk);
endtask

// Read STATUS back to back until IDLE stays set, then check the build counters against the first
// read that showed IDLE
task automatic watch_idle(string what, bit need_build, output build_counts_t at_idle,
                          output logic [31:0] final_status);
  build_counts_t later;
  logic [31:0] status;
  logic [31:0] first_status = '0;
  bit error;
  bit writing;
  int reads = 0;
  int quiet = 0;
  int overlaps = 0;
  int writing_reads = 0;
  int flush_reads = 0;
  longint unsigned started = cycle;
  longint unsigned first_idle = 0;
  longint unsigned last_writing = 0;

  foreach (at_idle[i]) at_idle[i] = '0;
  while (quiet < IdleQuietReads && reads < IdleReadLimit) begin
    apb.read(RegStatus, status, error);
    reads++;
    writing = status[9:8] == BankWriting || status[11:10] == BankWriting;
    if (writing) begin
      writing_reads++;
      last_writing = apb.last_done;
    end
    if (status[1]) flush_reads++;
    if (status[0] && writing) begin
      overlaps++;
      if (overlaps == 1)
        fail($sformatf(
             "%s: STATUS read 0x%03h in cycle %0d has IDLE set while bank %0d is WRITING",
             what,
             status[11:0],
             apb.last_done,
             status[9:8] == BankWriting ? 0 : 1
             ));
    end
    if (status[0] && first_idle == 0) begin
      first_idle = apb.last_done;
      first_status = status;
      read_build_counts(at_idle);
    end
    quiet = status[0] && !writing && !status[1] ? quiet + 1 : 0;
  end
  final_status = status;
  note($sformatf(
       "%s: %0d STATUS reads from cycle %0d, %0d with a bank WRITING (the last in cycle %0d), %0d with FLUSH_BUSY",
       what, reads, started, writing_reads, last_writing, flush_reads));
  note($sformatf(
       "%s: IDLE first set in cycle %0d (STATUS 0x%03h), %0d reads with IDLE set and a bank WRITING", what,
       first_idle, first_status[11:0], overlaps));
  if (quiet < IdleQuietReads) begin
    fail($sformatf("%s: IDLE did not stay set within %0d STATUS reads, the last 0x%03h", what, reads,
                   status[11:0]));
    return;
  end
  if (need_build && writing_reads == 0)
    fail($sformatf("%s: no bank WRITING after the last LLR beat, so no build was watched", what));

  // The counters of the build must have settled by the first read with IDLE set
  wait_cycles(1000);
  read_build_counts(later);
  foreach (later[i])
    if (later[i] != at_idle[i])
      fail($sformatf(
           "%s: %s read %0d after the first STATUS read with IDLE set (cycle %0d) and %0d in cycle %0d",
           what, build_counter_name(i), at_idle[i], first_idle, later[i], cycle));
endtask

// Check that a counter rose by the tones that the trial's builds invert
function automatic void check_inverted(string what, build_counts_t earlier, build_counts_t at_idle, int tones);
  note($sformatf("%s: CNT_ILL_COND rose by %0d at the first read with IDLE set", what, at_idle[0] - earlier[0]));
  if (at_idle[0] - earlier[0] != 32'(tones))
    fail($sformatf(
         "%s: CNT_ILL_COND rose by %0d at the first read with IDLE set, expected %0d with PIVOT_LIMIT 0",
         what, at_idle[0] - earlier[0], tones));
endfunction

// Wait until a bank shows WRITING, or fail
task automatic wait_writing(string what);
  logic [31:0] status;
  bit error;
  bit building = 0;
  for (int count = 0; count < 400 && !building; count++) begin
    apb.read(RegStatus, status, error);
    building = status[9:8] == BankWriting || status[11:10] == BankWriting;
  end
  if (!building) fail($sformatf("%s: no bank WRITING after the window", what));
  else note($sformatf("%s: build running, STATUS 0x%03h", what, status[11:0]));
endtask

// A long-delay window whose build a flush or a soft reset ends halfway
task automatic idle_cut(lgm_tb_rng rng, ref int tag, input int tones, lgm_tb_order_checker order,
                        bit by_reset);
  string what = by_reset ? "soft reset during a long-delay build" : "flush during a long-delay build";
  lgm_tb_packet packets[$];
  build_counts_t at_idle;
  logic [31:0] status;

  idle_packets(rng, tag, PolicyLongDelay, 3, tones, packets);
  idle_send(packets, order);
  wait_writing(what);
  wait_cycles(25 * tones);
  apb.write_ok(RegFlags, 32'(1) << FlagFlushDone);
  note($sformatf("%s: writing CTRL in cycle %0d", what, cycle));
  apb.write_ok(RegCtrl, CtrlEnable | (by_reset ? CtrlSoftReset : CtrlFlush));
  watch_idle(what, 0, at_idle, status);
  if (status[9:8] != BankFree || status[11:10] != BankFree)
    fail($sformatf("%s: banks %0d and %0d at the end, expected both FREE", what, status[9:8], status[11:10]));
  if (!by_reset)
    apb.read_check(RegFlags, 32'(1) << FlagFlushDone, 32'(1) << FlagFlushDone, {what, ": FLAGS.FLUSH_DONE"});
endtask

// IDLE against the end of a compute-now build, a long-delay background build, a discarded short-delay
// build and a long-delay build that a flush or a soft reset ends
task automatic test_idle_build();
  lgm_tb_rng rng = new(seed, "idle_build");
  lgm_tb_order_checker order = new(llr_sink.received);
  int tones = MAX_TONES < 16 ? MAX_TONES : 16;
  int tag = 1;
  ru_mirror_t entries;
  lgm_tb_packet packets[$];
  build_counts_t earlier;
  build_counts_t at_idle;
  logic [31:0] status;

  // One RU of one stream and 2 bits over every tone
  setup_block();
  foreach (entries[ru]) entries[ru] = '0;
  entries[0] = ru_entry(0, tones, 1, 2);
  program_ru_table(0, entries);
  set_backpressure(0, 100);
  fork
    order.run();
  join_none
  apb.write_ok(RegLdInterval, 32'd250);

  // Long delay at the reset thresholds
  note("long delay, Nw 2, LD_INTERVAL 250, reset thresholds");
  idle_packets(rng, tag, PolicyLongDelay, 3, tones, packets);
  idle_send(packets, order);
  watch_idle("long delay", 1, at_idle, status);

  // With PIVOT_LIMIT 0 every inverted tone counts in CNT_ILL_COND
  apb.write_ok(RegPivotLimit, 32'h0);

  // Recompute, which also ends the long-delay window
  note("recompute");
  read_build_counts(earlier);
  idle_packets(rng, tag, PolicyRecompute, 1, tones, packets);
  idle_send(packets, order);
  watch_idle("recompute", 0, at_idle, status);
  check_inverted("recompute", earlier, at_idle, tones);

  // Long delay, with the compute packet and the background build counted
  note("long delay, Nw 2, LD_INTERVAL 250, PIVOT_LIMIT 0");
  read_build_counts(earlier);
  idle_packets(rng, tag, PolicyLongDelay, 3, tones, packets);
  idle_send(packets, order);
  watch_idle("long delay with PIVOT_LIMIT 0", 1, at_idle, status);
  check_inverted("long delay with PIVOT_LIMIT 0", earlier, at_idle, 2 * tones);

  // Short delay, Nw 2, where window packet Nw builds from estimates with an index error
  note("short delay, Nw 2, window packet Nw with tone 3 carrying index 11");
  idle_packets(rng, tag, PolicyShortDelay, 3, tones, packets);
  packets[2].chest[3].user = chest_user(11, packets[2].tag);
  idle_send(packets, order, 16'(1 << ReasonEstIndex));
  watch_idle("short delay with a discarded build", 0, at_idle, status);

  // Long-delay builds cut by a flush and by a soft reset
  idle_cut(rng, tag, tones, order, 0);
  idle_cut(rng, tag, tones, order, 1);

  order.final_check();
  apb.write_ok(RegPivotLimit, 32'h0000_ac00);
  apb.write_ok(RegLdInterval, 32'h0);
endtask
