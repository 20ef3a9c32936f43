// Register writes and data stalls of the random cases

int unsigned late_after[$];
logic [11:0] late_addr[$];
logic [31:0] late_value[$];
int late_beat[$];
bit late_busy = 0;

// Queue a write for once descriptor after is accepted, and estimate beat beat when it is not -1
function automatic void late_write_queue(int unsigned after, int beat, logic [11:0] addr,
                                         logic [31:0] value);
  late_after.push_back(after);
  late_beat.push_back(beat);
  late_addr.push_back(addr);
  late_value.push_back(value);
endfunction

function automatic bit late_writes_done();
  return !late_busy;
endfunction

// Write each group once its descriptor is accepted, holding back the next descriptor
task automatic late_writes_run();
  int index = 0;
  while (index < late_after.size()) begin
    int unsigned after = late_after[index];
    while (desc_src.accepted.size() <= after) @(posedge clk);
    while (index < late_after.size() && late_after[index] == after) begin
      // Wait for the packet to bind, so that the write lands after its first estimate beat
      while (int'(chest_src.accepted.size()) <= late_beat[index]) @(posedge clk);
      apb.write_ok(late_addr[index], late_value[index]);
      index++;
    end
    desc_src.limit = index < late_after.size() ? int'(late_after[index]) + 1 : -1;
  end
  late_busy = 0;
endtask

task automatic late_writes_start();
  if (late_after.size() == 0) return;
  note($sformatf("%0d register writes between descriptors", late_after.size()));
  desc_src.limit = int'(late_after[0]) + 1;
  late_busy = 1;
  fork
    late_writes_run();
  join_none
endtask

// Cycles from the end of a packet's data timeout to its closing LLR beat, with a ready sink
// The sequencer closes and admits the closing tone in 6 cycles, and the LLR FIFO and the output
// register add 2 after the demapper.
localparam int TimeoutCloseCycles = 6 + lgm_back_pkg::EqLatency + lgm_back_pkg::DemapLatency + 2;

// LLR beats taken before the current cycle, and the outcome of every watched stall
int stall_llr_taken = 0;
int stall_exact = 0;
int stall_bounded = 0;
int stall_open = 0;

always @(posedge clk)
  if (!dut.rst_n) stall_llr_taken <= 0;
  else if (llr_if.tvalid && llr_if.tready) stall_llr_taken <= stall_llr_taken + 1;

// Time the LLR beat that closes a packet whose data stalled past its timeout
task automatic watch_stall(lgm_tb_case test_case, int index);
  lgm_tb_beat beat = test_case.data[test_case.stall_beat[index]];
  int timeout = test_case.stall_timeout[index];
  int close = test_case.stall_close[index];
  int tag = int'(beat.user[27:24]);
  longint unsigned taken;
  longint unsigned expiry;
  longint unsigned presented = 0;
  bit ready_high = 1;
  bit earlier_out = 0;
  bit packet_out;

  // Wait for the stalled beat to be taken
  stall_open++;
  while (beat.stamp == 0) @(posedge clk);
  taken = beat.stamp;
  expiry = taken + longint'(timeout);
  packet_out = close > 0 && llr_tag(test_case.llr_expected[close-1].user) == llr_tag(
      test_case.llr_expected[close].user);

  // Follow the LLR port until the closing beat is presented
  while (presented == 0 && cycle < expiry + 200000) begin
    @(posedge clk);
    if (cycle == expiry + 1) earlier_out = stall_llr_taken >= close;
    if (cycle > expiry && cycle <= expiry + TimeoutCloseCycles && !llr_if.tready) ready_high = 0;
    if (llr_if.tvalid && stall_llr_taken == close) presented = cycle;
  end
  stall_open--;
  if (presented == 0) begin
    fail($sformatf("stall: tag %0d not closed %0d cycles after its newest beat, DATA_TIMEOUT %0d", tag,
                   cycle - taken, timeout));
    return;
  end
  if (!llr_if.tlast)
    fail($sformatf("stall: tag %0d closing beat %0d presented without TLAST", tag, close));

  // Check the exact cycle when every condition of the timing holds, else only the expiry
  if (earlier_out && packet_out && ready_high) begin
    stall_exact++;
    if (presented != expiry + TimeoutCloseCycles)
      fail($sformatf(
           "stall: tag %0d closed in cycle T + %0d, expected T + DATA_TIMEOUT + %0d = T + %0d, sink ready and nothing ahead",
           tag, presented - taken, TimeoutCloseCycles, timeout + TimeoutCloseCycles));
  end else begin
    stall_bounded++;
    if (presented <= expiry)
      fail($sformatf("stall: tag %0d closed in cycle T + %0d, before its timeout of %0d expired", tag,
                     presented - taken, timeout));
  end
  if (earlier_out && packet_out && ready_high)
    note($sformatf("stall: tag %0d closed %0d cycles after its newest beat, DATA_TIMEOUT %0d, checked exactly",
                   tag, presented - taken, timeout));
  else
    note($sformatf("stall: tag %0d closed %0d cycles after its newest beat, DATA_TIMEOUT %0d", tag,
                   presented - taken, timeout));
endtask

// Start a watch for every stall that a timeout closes
task automatic watch_stalls(lgm_tb_case test_case);
  if (test_case.stall_beat.size() == 0) return;
  note($sformatf("%0d data stalls", test_case.stall_beat.size()));
  foreach (test_case.stall_beat[i]) begin
    automatic int index = i;
    if (test_case.stall_close[index] >= 0)
      fork
        watch_stall(test_case, index);
      join_none
  end
endtask

// Report the stall timing once the traffic has drained
function automatic void stall_report(lgm_tb_case test_case);
  if (test_case.stall_beat.size() == 0) return;
  if (stall_open > 0) fail($sformatf("stall: %0d watched stalls never closed", stall_open));
  note($sformatf("stall: %0d closes checked at T + DATA_TIMEOUT + %0d, %0d checked after the expiry only",
                 stall_exact, TimeoutCloseCycles, stall_bounded));
endfunction
