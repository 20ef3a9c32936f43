// Descriptors timed against the leave cycle

// Cycles that the held sink waits once the packet's last estimate and data beats are taken
localparam int LeaveSettle = 100;

// Longest wait for one step of a timed descriptor
localparam int LeaveWaitLimit = 100000;

int leave_in_cycle = 0;
int leave_before = 0;
int leave_next_cycle = 0;
int leave_later = 0;
int leave_placed = 0;
int leave_planned[2];
int leave_causes[string];

// Step to just past the next edge, where the monitors have seen it
task automatic after_edge();
  @(posedge clk);
  #1;
endtask

// Describe the ports while a timed descriptor waits
function automatic string leave_state(lgm_tb_case test_case, int trial);
  return $sformatf(
      "LLR beats taken %0d (held beat %0d), LLR TVALID %0b TREADY %0b, estimate beat %0d taken %0b, data beat %0d taken %0b, older packets left %0b",
      llr_sink.count, test_case.leave_llr[trial] - 1, llr_if.tvalid, llr_if.tready,
      test_case.leave_chest[trial], test_case.chest[test_case.leave_chest[trial]].stamp != 0,
      test_case.leave_data[trial], test_case.data[test_case.leave_data[trial]].stamp != 0,
      u_invariants.left_before(test_case.leave_packet[trial]));
endfunction

// Drive a timed descriptor from the current cycle until it is taken
task automatic present_timed(lgm_tb_beat beat);
  desc_src.external = 1;
  if (desc_src.pending.size() == 0 || desc_src.pending[0] != beat)
    fail("leave: the timed descriptor is not the next one of the descriptor source");
  else void'(desc_src.pending.pop_front());
  desc_src.started.push_back(beat);
  desc_src.presenting = 1;
  beat.presented = cycle;
  desc_if.tvalid = 1'b1;
  desc_if.tdata = beat.data;
  desc_if.tuser = beat.user;
  desc_if.tlast = beat.last;
  do @(posedge clk); while (!desc_if.tready);
  beat.stamp = cycle;
  desc_if.tvalid <= 1'b0;
  desc_src.accepted.push_back(beat);
  desc_src.last_accept = cycle;
  desc_src.presenting = 0;
  desc_src.external = 0;
endtask

// Place one descriptor in the leave cycle of the packet whose tag it repeats, or in the cycle after
task automatic leave_trial(lgm_tb_case test_case, int trial);
  int index = test_case.leave_desc[trial];
  int packet = test_case.leave_packet[trial];
  int offset = test_case.leave_offset[trial];
  int held = test_case.leave_llr[trial] - 1;
  lgm_tb_beat desc = test_case.desc[index];
  lgm_tb_beat chest_last = test_case.chest[test_case.leave_chest[trial]];
  lgm_tb_beat data_last = test_case.data[test_case.leave_data[trial]];
  int tag = int'(desc.data[126:123]);
  longint signed leave;
  longint signed seen;
  longint unsigned release_in;
  string cause;
  int waited;

  // Wait for the descriptors before it
  after_edge();
  for (waited = 0; waited < LeaveWaitLimit && desc_src.accepted.size() < index; waited++) after_edge();
  if (waited >= LeaveWaitLimit)
    fail($sformatf("leave: descriptor %0d (tag %0d) still waits for descriptor %0d after %0d cycles", index, tag,
                   desc_src.accepted.size(), LeaveWaitLimit));

  // Present a descriptor that repeats the tag of the one just taken at once
  if (test_case.leave_hold[trial] == 2) present_timed(desc);

  if (test_case.leave_hold[trial] == 1) begin
    // Wait for the held beat, the packet's last estimate and data beats and every older packet gone
    for (waited = 0; waited < LeaveWaitLimit; waited++) begin
      if (int'(llr_sink.count) == held && llr_if.tvalid && !llr_if.tready && int'(llr_tag(llr_if.tuser)) == tag
          && chest_last.stamp != 0 && data_last.stamp != 0 && u_invariants.left_before(packet))
        break;
      after_edge();
    end
    if (waited >= LeaveWaitLimit)
      fail($sformatf("leave: descriptor %0d (tag %0d) waited %0d cycles for packet %0d to settle: %s", index, tag,
                     LeaveWaitLimit, packet, leave_state(test_case, trial)));
    repeat (LeaveSettle) after_edge();
    if (!(llr_if.tvalid && !llr_if.tready && int'(llr_sink.count) == held))
      fail($sformatf("leave: LLR beat %0d is not held for descriptor %0d", held, index));

    // Let the sink take the held beat in cycle X, so that the last beat comes from X + 1
    release_in = cycle + 2;
    llr_sink.release_cycle = release_in;
    if (offset == 0) begin
      while (cycle < release_in + 1) after_edge();
      present_timed(desc);
    end
  end

  // Present the descriptor in the cycle after the packet is seen to leave
  if (desc.stamp == 0) begin
    for (waited = 0; waited < LeaveWaitLimit && u_invariants.leave_of(packet) == -1; waited++) after_edge();
    if (waited >= LeaveWaitLimit)
      fail($sformatf("leave: packet %0d (tag %0d) still in flight after %0d cycles: %s", packet, tag,
                     LeaveWaitLimit, leave_state(test_case, trial)));
    present_timed(desc);
  end

  // Judge the cycle of the handshake against the leave cycle seen at the ports
  for (waited = 0; waited < LeaveWaitLimit && u_invariants.leave_of(packet) == -1; waited++) @(posedge clk);
  leave = u_invariants.leave_of(packet);
  if (leave == -1) begin
    fail($sformatf("leave: no leave cycle of packet %0d (tag %0d) for descriptor %0d", packet, tag, index));
    return;
  end

  // A packet that the monitors have forgotten left more than 100 cycles before
  seen = leave == -2 ? 101 : longint'(desc.stamp) - leave;
  cause = u_invariants.leave_cause(packet);
  leave_placed++;
  leave_planned[offset]++;
  if (seen == 0) leave_in_cycle++;
  else if (seen < 0) leave_before++;
  else if (seen == 1) leave_next_cycle++;
  else leave_later++;
  if (seen == 0 || seen == 1) leave_causes[cause] = leave_causes.exists(cause) ? leave_causes[cause] + 1 : 1;
  note($sformatf("leave: descriptor %0d with the tag %0d of packet %0d taken in cycle %0d, %s (L set by %s), %s",
                 index, tag, packet, desc.stamp, offset_name(seen), cause, seen <= 0 ? "tag in use" : "tag free"));
  if ((seen <= 0) != (offset == 0))
    fail($sformatf("leave: descriptor %0d planned in %s of packet %0d was taken in %s", index,
                   offset_name(offset), packet, offset_name(seen)));
endtask

task automatic leave_trials(lgm_tb_case test_case);
  foreach (test_case.leave_desc[trial]) leave_trial(test_case, trial);
endtask

// Mark the timed descriptors and hold the sink at the beats they wait for
task automatic leave_setup(lgm_tb_case test_case);
  int previous = -1;
  if (test_case.leave_desc.size() == 0) return;
  note($sformatf("%0d descriptors timed against the leave cycle", test_case.leave_desc.size()));
  foreach (test_case.leave_desc[trial]) begin
    test_case.desc[test_case.leave_desc[trial]].timed = 1;
    if (test_case.leave_hold[trial] == 1) begin
      if (test_case.leave_llr[trial] - 1 <= previous) fail("case: tag_leave.txt holds LLR beats out of order");
      previous = test_case.leave_llr[trial] - 1;
      llr_sink.hold_at.push_back(previous);
    end
  end

  // A packet may repeat the tag of the packet just before it on the estimate and data streams
  chest_src.split_on_last = 1;
  data_src.split_on_last = 1;
  fork
    leave_trials(test_case);
  join_none
endtask

// Count where the timed descriptors landed, and require both sides of the leave cycle
function automatic void leave_report(lgm_tb_case test_case);
  if (test_case.leave_desc.size() == 0) return;
  note($sformatf("leave: %0d of %0d timed descriptors taken: %0d in L, %0d before L, %0d in L + 1, %0d later",
                 leave_placed, test_case.leave_desc.size(), leave_in_cycle, leave_before, leave_next_cycle,
                 leave_later));
  foreach (leave_causes[cause]) note($sformatf("leave: %0d taken in L or L + 1 with L set by %s", leave_causes[cause], cause));
  if (leave_placed != test_case.leave_desc.size()) fail("leave: not every timed descriptor was taken");
  if (leave_planned[0] > 0 && leave_in_cycle == 0) fail("leave: no descriptor was taken in the leave cycle");
  if (leave_planned[1] > 0 && leave_next_cycle == 0)
    fail("leave: no descriptor was taken in the cycle after the leave cycle");
endfunction
