// Model-free invariant checks at the top
module lgm_tb_invariants
  import lgm_pkg::*;
  import lgm_tb_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned WBUF_TONES = 4096,
    parameter bit          EQ_TAP = 1'b1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     soft_reset,
    input logic                                     flush_busy,
    input logic                                     desc_valid,
    input logic                                     desc_ready,
    input logic                    [ DescDataW-1:0] desc_data,
    input logic                                     chest_valid,
    input logic                                     chest_ready,
    input logic                    [ChestUserW-1:0] chest_user,
    input logic                                     chest_last,
    input logic                                     data_valid,
    input logic                                     data_ready,
    input logic                    [ DataUserW-1:0] data_user,
    input logic                                     data_last,
    input logic                                     llr_valid,
    input logic                                     llr_ready,
    input logic                    [  LlrDataW-1:0] llr_data,
    input logic                    [  LlrUserW-1:0] llr_user,
    input logic                                     llr_last,
    input logic                                     sinr_valid,
    input logic                                     sinr_ready,
    input logic                    [ SinrDataW-1:0] sinr_data,
    input logic                                     sinr_last,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic                    [           11:0] paddr,
    input logic                    [           31:0] pwdata,
    input logic                    [            3:0] pstrb,
    input logic                    [           31:0] prdata,
    input logic                                     pready,
    input logic                                     pslverr,
    input logic                                     irq,
    input logic                                     eq_valid,
    input lgm_back_pkg::eq_demap_t                  eq_tone
);

  typedef class inv_packet;

  // Register offsets the checks follow
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00c;
  localparam logic [11:0] AddrFlags = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrSinrClamp = 12'h03c;
  localparam logic [11:0] AddrIllDerate = 12'h040;
  localparam logic [11:0] AddrLlrScale = 12'h044;
  localparam logic [11:0] AddrDataTimeout = 12'h04c;
  localparam logic [11:0] AddrRuBase = 12'h100;
  localparam logic [11:0] AddrCounterFirst = 12'h200;
  localparam int unsigned NumCounters = 40;
  localparam int unsigned IdleLag = 4;
  localparam int unsigned NumFlagBits = 13;
  localparam int unsigned FlagDescError = 0;
  localparam int unsigned FlagChestFraming = 1;
  localparam int unsigned FlagDataFraming = 2;
  localparam int unsigned FlagBeatDropped = 3;
  localparam int unsigned FlagTrip = 4;
  localparam int unsigned FlagIllCond = 6;
  localparam int unsigned FlagInvInvalid = 7;
  localparam int unsigned FlagFlushDone = 9;

  // Counters predicted from the ports
  localparam int unsigned CntPackets = 0;
  localparam int unsigned CntTonesOut = 1;
  localparam int unsigned CntErasureFirst = 2;
  localparam int unsigned CntChestDropped = 24;
  localparam int unsigned CntDataDropped = 25;
  localparam int unsigned CntSinrDropped = 30;

  // Largest rho * LLR_SCALE / 256 of an ill-conditioned tone
  localparam real LlrCeiling = 64.0;

  // Exponent of the largest rho * LLR_SCALE / 256 of every tone, by bits per symbol
  localparam int unsigned CeilingExpByBits[12] = '{8, 9, 10, 11, 12, 13, 13, 14, 15, 15, 16, 16};

  // One data tone taken on the data stream
  class inv_tone;
    inv_packet packet;
    int position;
    int symbol;
    int tone;
    bit index_ok;
  endclass

  // One equalized tone entering the demapper
  class inv_equalized;
    int tag;
    int symbol;
    int tone;
    int reason;
    int sinr[MaxStreams];
    int x_i[MaxStreams];
    int x_q[MaxStreams];
  endclass

  // One SINR summary beat that a packet owes
  class inv_summary;
    int tag;
    int ru;
    bit last;
    int count;
    int low[MaxStreams];
    int high[MaxStreams];
    real sum[MaxStreams];
  endclass

  // One accepted descriptor and what the streams did with it
  class inv_packet;
    int serial;
    int tag;
    int tone_count;
    int policy;
    int ru_sel;
    ru_entry_t ru_table[MaxRus];
    int llr_scale;
    int ill_derate;
    int sinr_min;
    int sinr_max;
    int data_timeout;
    int desc_error;
    string desc_reason;
    int data_taken = 0;
    bit data_closed = 0;
    longint unsigned data_stamp = 0;
    bit data_waiting = 0;
    int est_taken = 0;
    bit est_closed = 0;
    bit est_anomaly = 0;
    int eq_count = 0;
    int out_count = 0;
    bit out_done = 0;
    longint unsigned done_stamp = 0;
    bit last_shown = 0;
    longint unsigned last_stamp = 0;
    longint unsigned est_end = 0;
    longint unsigned data_end = 0;
    bit left = 0;
    bit vague = 0;
    longint unsigned leave = 0;
    string cause = "";
    bit flushed = 0;
    bit flush_run = 0;
    bit seen_trip = 0;
    bit seen_live = 0;
    int ru_count[MaxRus];
    int ru_low[MaxRus][MaxStreams];
    int ru_high[MaxRus][MaxStreams];
    real ru_sum[MaxRus][MaxStreams];
    longint unsigned accept_stamp;
  endclass

  // Register mirror
  ru_entry_t ru_tables[NumRuTables][MaxRus];
  logic [31:0] llr_scale_reg;
  logic [31:0] ill_derate_reg;
  logic [31:0] sinr_clamp_reg;
  logic [31:0] data_timeout_reg;
  logic [31:0] irq_enable_reg;
  logic [31:0] flags_known;

  // Stream state
  inv_packet packets[$];
  inv_tone tones[$];
  inv_equalized equalized[$];
  inv_summary summaries[$];
  int serial = 0;
  bit flush_pending = 0;

  // Soft reset bookkeeping per output stream
  bit soft_seen = 0;
  bit llr_soft_open = 0;
  bit llr_keep_head = 0;
  bit sinr_soft_open = 0;
  bit sinr_keep_head = 0;
  bit llr_last_open = 0;
  logic [LlrUserW-1:0] llr_last_user;
  bit sinr_last_open = 0;
  logic [3:0] sinr_last_tag;
  bit llr_closing = 0;
  bit llr_fresh = 1;
  longint unsigned required_since = 0;

  // Counter bookkeeping
  bit counter_known[NumCounters];
  longint unsigned counter_base[NumCounters];
  longint unsigned counter_since[NumCounters];
  bit counter_read_valid[NumCounters];
  logic [31:0] counter_read[NumCounters];
  longint unsigned counter_events[NumCounters][$];

  // Flags that events seen at the ports imply
  longint signed flag_cleared[NumFlagBits];
  longint unsigned flag_due[NumFlagBits];
  longint unsigned reset_edge = 0;
  bit flush_busy_seen = 0;

  // Results
  int unsigned violations[string];
  int unsigned beats_checked = 0;
  int unsigned bounds_checked = 0;
  int unsigned summaries_checked = 0;
  int unsigned reads_checked = 0;
  real bound_ratio = 0.0;
  bit irq_history[2];

  // Report the first violation of each check and count the rest
  function automatic void violation(string check, string message);
    if (!violations.exists(check)) violations[check] = 0;
    violations[check]++;
    if (violations[check] == 1) fail($sformatf("invariant %s: %s", check, message));
  endfunction

  function automatic string where(int tag, int symbol, int tone);
    return $sformatf("tag %0d symbol %0d tone %0d", tag, symbol, tone);
  endfunction

  // Return every mirror and list to its reset state
  function automatic void clear_all();
    foreach (ru_tables[t, r]) ru_tables[t][r] = '0;
    llr_scale_reg = 32'h0000_0100;
    ill_derate_reg = 32'h0000_0040;
    sinr_clamp_reg = 32'h0c80_0200;
    data_timeout_reg = 32'h0000_2000;
    irq_enable_reg = '0;
    flags_known = '0;
    packets.delete();
    tones.delete();
    equalized.delete();
    summaries.delete();
    flush_pending = 0;
    soft_seen = 0;
    llr_soft_open = 0;
    llr_keep_head = 0;
    sinr_soft_open = 0;
    sinr_keep_head = 0;
    llr_last_open = 0;
    sinr_last_open = 0;
    reset_edge = cycle;
    flush_busy_seen = 0;
    llr_fresh = 1;
    for (int flag = 0; flag < NumFlagBits; flag++) begin
      flag_cleared[flag] = -1;
      flag_due[flag] = 0;
    end
    for (int c = 0; c < NumCounters; c++) begin
      counter_known[c] = 1;
      counter_base[c] = 0;
      counter_since[c] = 0;
      counter_read_valid[c] = 0;
      counter_events[c].delete();
    end
  endfunction

  initial clear_all();

  // Expect a flag set from an edge on, unless it was written 1 after the event's cause
  function automatic void imply_flag(int flag, longint unsigned cause, longint unsigned due);
    if (flag_cleared[flag] >= longint'(cause)) return;
    if (flag_due[flag] == 0 || due < flag_due[flag]) flag_due[flag] = due;
  endfunction

  // Field helpers
  function automatic int popcount(int value);
    int count = 0;
    for (int i = 0; i < 32; i++) count += (value >> i) & 1;
    return count;
  endfunction

  function automatic int ru_of(inv_packet packet, int tone);
    for (int ru = 0; ru < int'(NUM_RUS); ru++) begin
      ru_entry_t entry = packet.ru_table[ru];
      if (entry.valid && tone >= int'(entry.start) && tone <= int'(entry.start) + int'(entry.length_m1))
        return ru;
    end
    return -1;
  endfunction

  function automatic int ru_end(inv_packet packet, int ru);
    return int'(packet.ru_table[ru].start) + int'(packet.ru_table[ru].length_m1);
  endfunction

  function automatic int highest_end(inv_packet packet);
    int highest = -1;
    for (int ru = 0; ru < int'(NUM_RUS); ru++)
      if (packet.ru_table[ru].valid && ru_end(packet, ru) > highest) highest = ru_end(packet, ru);
    return highest;
  endfunction

  function automatic real sinr_value(int code);
    int exponent = code >> 7;
    if (exponent == 0) return 0.0;
    return (1.0 + real'(code & 127) / 128.0) * (2.0 ** (exponent - 11));
  endfunction

  // Leave a packet in the latest of its three cycles, and call the cycle vague where no port shows it
  function automatic void update_leaves();
    inv_packet previous = null;
    foreach (packets[i]) begin
      inv_packet packet = packets[i];
      longint unsigned own;
      bit no_beat;
      if (packet.left) begin
        previous = packet;
        continue;
      end
      no_beat = packet.data_closed && packet.data_taken == 0;
      if (!packet.est_closed || !(packet.last_shown || no_beat) || (previous != null && !previous.left))
        break;
      own = packet.est_end + 2;
      packet.cause = "estimate end";
      if (packet.last_shown && packet.last_stamp > own) begin
        own = packet.last_stamp;
        packet.cause = "last LLR beat";
      end
      if (no_beat && packet.data_end + 1 > own) begin
        own = packet.data_end + 1;
        packet.cause = "data closed";
      end
      if (previous != null && previous.leave + 1 > own) begin
        own = previous.leave + 1;
        packet.cause = "packet before";
        packet.vague = packet.vague || previous.vague;
      end
      if (no_beat || packet.flushed) packet.vague = 1;
      if (own > cycle) break;
      packet.left = 1;
      packet.leave = own;
      previous = packet;
    end
  endfunction

  // Leave cycle of the packet with a serial number, -1 while it is in flight or not yet accepted, -2
  // once forgotten
  function automatic longint signed leave_of(int number);
    if (number >= serial) return -1;
    foreach (packets[i]) if (packets[i].serial == number) return packets[i].left ? longint'(packets[i].leave) : -1;
    return -2;
  endfunction

  // Condition that set the leave cycle of a packet that has left
  function automatic string leave_cause(int number);
    foreach (packets[i]) if (packets[i].serial == number) return packets[i].cause;
    return "forgotten";
  endfunction

  function automatic bit left_before(int number);
    foreach (packets[i]) if (packets[i].serial < number && !packets[i].left) return 0;
    return 1;
  endfunction

  // Classify a descriptor as the malformed-input table does
  function automatic void classify(inv_packet packet, logic [127:0] data);
    int chain_mask = int'(data[20:13]) & ((1 << NUM_CHAINS) - 1);
    int active = popcount(chain_mask);
    packet.desc_error = 0;
    packet.desc_reason = "";
    if (packet.tone_count == 0 || packet.tone_count > int'(MAX_TONES)
        || packet.tone_count > int'(WBUF_TONES))
      packet.desc_reason = "tone count";
    else if (chain_mask == 0) packet.desc_reason = "chain mask";
    else if (packet.policy == 3) packet.desc_reason = "policy 3";
    if (packet.desc_reason != "") begin
      packet.desc_error = 1;
      return;
    end
    for (int ru = 0; ru < int'(NUM_RUS); ru++) begin
      ru_entry_t entry = packet.ru_table[ru];
      if (!entry.valid) continue;
      if (int'(entry.streams_m1) + 1 > active || int'(entry.streams_m1) + 1 > int'(NUM_STREAMS))
        packet.desc_reason = "RU streams";
      else if (int'(entry.start) + int'(entry.length_m1) + 1 > packet.tone_count)
        packet.desc_reason = "RU range";
      for (int other = 0; other < ru; other++) begin
        ru_entry_t second = packet.ru_table[other];
        if (second.valid && int'(entry.start) <= int'(second.start) + int'(second.length_m1)
            && int'(second.start) <= int'(entry.start) + int'(entry.length_m1))
          packet.desc_reason = "RU overlap";
      end
    end
    if (packet.desc_reason != "") begin
      packet.desc_error = 1;
      return;
    end

    // Decide the tag in flight from the newest packet of the tag, undecided where no port shows it
    for (int i = packets.size() - 1; i >= 0; i--) begin
      if (packets[i].tag != packet.tag) continue;
      if (packets[i].vague || (packets[i].flushed && !packets[i].left)) begin
        packet.desc_error = 2;
        packet.desc_reason = "tag of a packet whose leaving no port shows";
      end else if (!packets[i].left || packets[i].leave >= cycle) begin
        packet.desc_error = 1;
        packet.desc_reason = "tag in flight";
      end
      break;
    end
  endfunction

  // Take one descriptor
  function automatic void take_descriptor(logic [127:0] data);
    inv_packet packet = new();
    packet.serial = serial++;
    packet.tag = int'(data[126:123]);
    packet.tone_count = int'(data[12:0]);
    packet.policy = int'(data[120:119]);
    packet.ru_sel = int'(data[118:117]);
    foreach (packet.ru_table[ru]) packet.ru_table[ru] = ru_tables[packet.ru_sel][ru];
    packet.llr_scale = int'(llr_scale_reg[15:0]);
    packet.ill_derate = int'(ill_derate_reg[7:0]);
    packet.sinr_min = int'(sinr_clamp_reg[11:0]);
    packet.sinr_max = int'(sinr_clamp_reg[27:16]);
    packet.data_timeout = int'(data_timeout_reg[15:0]);
    packet.accept_stamp = cycle;
    foreach (packet.ru_count[ru]) packet.ru_count[ru] = 0;
    foreach (packet.ru_sum[ru, k]) packet.ru_sum[ru][k] = 0.0;
    classify(packet, data);
    if (packet.desc_error == 1) imply_flag(FlagDescError, cycle, cycle + 16);
    packets.push_back(packet);
    counter_events[CntPackets].push_back(cycle);
  endfunction

  // Find the packet whose estimates a beat of this tag belongs to
  function automatic int estimate_packet(int tag);
    foreach (packets[i]) if (!packets[i].est_closed && packets[i].tag == tag) return i;
    return -1;
  endfunction

  // Tell whether a beat waits for the descriptor of its own tag on the descriptor port
  function automatic bit held_beat(int tag, bit ready);
    return !ready && desc_valid && !desc_ready && int'(desc_data[126:123]) == tag;
  endfunction

  // Close every estimate packet ahead of a later tag's beat
  function automatic void close_estimates(int tag);
    int found = estimate_packet(tag);

    // A beat held for its waiting descriptor closes every open packet
    if (found < 0 && held_beat(tag, chest_ready)) found = packets.size();
    for (int i = 0; i < found; i++) begin
      if (!packets[i].est_closed) begin
        packets[i].est_closed  = 1;
        packets[i].est_anomaly = 1;
        packets[i].est_end     = cycle;
      end
    end
  endfunction

  // Take one estimate beat into the open packet or a later one
  function automatic void take_estimate(int tag, int index, bit last);
    int found = estimate_packet(tag);
    inv_packet packet;
    if (found < 0) begin
      counter_events[CntChestDropped].push_back(cycle);
      imply_flag(FlagBeatDropped, cycle, cycle + 64);
      return;
    end
    close_estimates(tag);
    packet = packets[found];
    if (index != packet.est_taken || packet.est_taken >= packet.tone_count) packet.est_anomaly = 1;
    packet.est_taken++;
    if (last) begin
      packet.est_closed = 1;
      packet.est_end = cycle;
      if (packet.est_taken != packet.tone_count) packet.est_anomaly = 1;
    end
  endfunction

  // Keep a packet open while a further beat of its tag waits, which stops its timeout
  function automatic void data_presented(int tag);
    bit known = 0;

    // Close every open packet ahead of a beat held for its waiting descriptor
    foreach (packets[i]) known |= !packets[i].data_closed && packets[i].tag == tag;
    if (!known && held_beat(tag, data_ready)) begin
      foreach (packets[i]) begin
        if (!packets[i].data_closed) packets[i].data_end = cycle;
        packets[i].data_closed = 1;
      end
      return;
    end

    foreach (packets[i]) begin
      if (!packets[i].data_closed) begin
        if (packets[i].tag == tag && packets[i].data_taken > 0
            && cycle <= packets[i].data_stamp + longint'(packets[i].data_timeout))
          packets[i].data_waiting = 1;
        break;
      end
    end
  endfunction

  // Take one data beat into the open packet or a later one
  function automatic void take_data(int tag, int symbol, int tone, bit last);
    int found = -1;
    inv_packet packet;
    inv_tone item;
    int position;

    // Close a packet whose newest beat has waited past its timeout
    foreach (packets[i]) begin
      if (!packets[i].data_closed) begin
        if (packets[i].data_taken > 0 && packets[i].data_timeout != 0 && !packets[i].data_waiting
            && cycle > packets[i].data_stamp + longint'(packets[i].data_timeout) + 2)
          packets[i].data_closed = 1;
        break;
      end
    end

    foreach (packets[i]) begin
      if (!packets[i].data_closed && packets[i].tag == tag) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      counter_events[CntDataDropped].push_back(cycle);
      imply_flag(FlagBeatDropped, cycle, cycle + 64);
      return;
    end
    for (int i = 0; i < found; i++) begin
      if (!packets[i].data_closed) packets[i].data_end = cycle;
      packets[i].data_closed = 1;
    end
    packet = packets[found];
    position = packet.data_taken;
    item = new();
    item.packet = packet;
    item.position = position;
    item.symbol = symbol;
    item.tone = tone;
    item.index_ok = packet.tone_count > 0 && symbol == position / packet.tone_count
        && tone == position % packet.tone_count;
    tones.push_back(item);
    packet.data_taken++;
    packet.data_stamp = cycle;
    packet.data_waiting = 0;
    if (last) packet.data_closed = 1;
  endfunction

  // Close every packet taken up to this edge for a flush
  function automatic void apply_flush();
    foreach (packets[i]) begin
      if (packets[i].out_done) continue;
      packets[i].flushed = 1;
      packets[i].data_closed = 1;
      if (!packets[i].est_closed) packets[i].est_end = cycle;
      packets[i].est_closed = 1;
    end
  endfunction

  // Keep only what the output registers still hold after a soft reset
  function automatic void apply_soft_reset();
    inv_tone head;
    inv_equalized eq_head;
    inv_summary summary_head;
    if (tones.size() > 0) head = tones[0];
    if (equalized.size() > 0) eq_head = equalized[0];
    if (summaries.size() > 0) summary_head = summaries[0];
    tones.delete();
    equalized.delete();
    summaries.delete();
    if (head != null) tones.push_back(head);
    if (eq_head != null) equalized.push_back(eq_head);
    if (summary_head != null) summaries.push_back(summary_head);
    foreach (packets[i]) begin
      packets[i].data_closed = 1;
      packets[i].est_closed = 1;
      packets[i].out_done = 1;
    end
    packets.delete();
    llr_soft_open = 1;
    llr_keep_head = head != null;
    sinr_soft_open = 1;
    sinr_keep_head = summary_head != null;
  endfunction

  // Record one equalized tone and the summary it closes
  function automatic void take_equalized(lgm_back_pkg::eq_demap_t tone);
    inv_equalized item = new();
    inv_packet packet;
    int ru;
    bit erased = tone.reason > 1;
    item.tag = int'(tone.tag);
    item.symbol = int'(tone.symbol);
    item.tone = int'(tone.tone);
    item.reason = int'(tone.reason);
    for (int k = 0; k < MaxStreams; k++) begin
      item.sinr[k] = int'(tone.sinr[k]);
      item.x_i[k]  = int'(tone.x_hat[k].i);
      item.x_q[k]  = int'(tone.x_hat[k].q);
    end

    // Find the packet on the equalizer stream, and leave out a tone of a packet a soft reset ended
    foreach (packets[i]) begin
      if (packets[i].tag == item.tag
          && !(packets[i].data_closed && packets[i].eq_count >= packets[i].data_taken)) begin
        packet = packets[i];
        break;
      end
    end
    if (packet == null) return;
    equalized.push_back(item);
    packet.eq_count++;
    if (item.symbol != 0 || packet.desc_error == 1 || item.reason == ReasonDescError) return;
    ru = ru_of(packet, item.tone);
    if (ru < 0) return;

    // Follow the SINR range of the RU's symbol-0 tones
    if (!erased) begin
      for (int k = 0; k < MaxStreams; k++) begin
        if (packet.ru_count[ru] == 0 || item.sinr[k] < packet.ru_low[ru][k])
          packet.ru_low[ru][k] = item.sinr[k];
        if (packet.ru_count[ru] == 0 || item.sinr[k] > packet.ru_high[ru][k])
          packet.ru_high[ru][k] = item.sinr[k];
        packet.ru_sum[ru][k] += sinr_value(item.sinr[k]);
      end
      packet.ru_count[ru]++;
    end
    if (item.tone == ru_end(packet, ru)) begin
      inv_summary summary = new();
      summary.tag = packet.tag;
      summary.ru = ru;
      summary.last = item.tone == highest_end(packet);
      summary.count = packet.ru_count[ru];
      for (int k = 0; k < MaxStreams; k++) begin
        summary.low[k]  = packet.ru_low[ru][k];
        summary.high[k] = packet.ru_high[ru][k];
        summary.sum[k]  = packet.ru_sum[ru][k];
        packet.ru_sum[ru][k] = 0.0;
      end
      summaries.push_back(summary);
      packet.ru_count[ru] = 0;
    end
  endfunction

  // Find the equalized tone of an LLR beat
  function automatic inv_equalized pop_equalized(int tag, int symbol, int tone, bit erased);
    int found = -1;
    inv_equalized item;
    foreach (equalized[i]) begin
      if (equalized[i].tag == tag && equalized[i].symbol == symbol && equalized[i].tone == tone) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      if (!erased)
        violation("equalized tone", $sformatf(
                  "%s left with LLRs but never entered the demapper", where(tag, symbol, tone)));
      return null;
    end
    for (int i = 0; i < found; i++) begin
      if (equalized[0].reason <= 1)
        violation("equalized tone", $sformatf(
                  "%s entered the demapper and never left",
                  where(equalized[0].tag, equalized[0].symbol, equalized[0].tone)));
      void'(equalized.pop_front());
    end
    item = equalized.pop_front();
    return item;
  endfunction

  // Axis position in units of a with 10 fraction bits, clipped to the outermost points
  function automatic int axis_position(int x, int bits, int points);
    int inverse_a[12] = '{4096, 5793, 10033, 12953, 20886, 26545, 42171, 53405, 84540, 106968,
                          169180, 214014};
    longint signed product = longint'(x) * longint'(inverse_a[bits-1]);
    longint signed position = (product + 8192) >>> 14;
    longint signed limit = longint'(points - 1) * 1024;
    if (position > limit) position = limit;
    if (position < -limit) position = -limit;
    return int'(position);
  endfunction

  // Scale the SINR for the LLRs, held at the ceiling of the constellation and of a flagged tone
  function automatic real llr_weight(int code, real derate, int llr_scale, int reason, int bits);
    real weight = sinr_value(code) * derate * real'(llr_scale) / 256.0;
    real ceiling = 2.0 ** CeilingExpByBits[(bits > 12 ? 12 : bits)-1];
    if (reason == ReasonIllCond && ceiling > LlrCeiling) ceiling = LlrCeiling;
    if (weight > ceiling) weight = ceiling;
    return weight;
  endfunction

  // Compare every lane with the max-log LLR worked out in real arithmetic from the symbol estimate
  function automatic void check_values(inv_packet packet, inv_equalized item, int ru, int reason,
                                       logic [LlrDataW-1:0] data, string name);
    int streams = int'(packet.ru_table[ru].streams_m1) + 1;
    int bits = int'(packet.ru_table[ru].bits_m1) + 1;
    int axis_bits[2] = '{(bits + 1) / 2, bits / 2};
    int points_i = 1 << axis_bits[0];
    int points_q = bits / 2 == 0 ? 1 : 1 << axis_bits[1];
    real spacing2 = 3.0 / real'(points_i * points_i + points_q * points_q - 2);
    real derate = reason == ReasonIllCond ? real'(packet.ill_derate) / 256.0 : 1.0;
    for (int k = 0; k < streams && k < int'(NUM_STREAMS); k++) begin
      real scale = llr_weight(item.sinr[k], derate, packet.llr_scale, reason, bits) * spacing2;
      int lane = 0;
      for (int axis = 0; axis < 2; axis++) begin
        int m = axis_bits[axis];
        int points = 1 << m;
        int x = axis == 0 ? item.x_i[k] : item.x_q[k];
        real position;
        real nearest[2][12];
        if (m == 0) continue;
        position = real'(axis_position(x, bits, points)) / 1024.0;
        for (int j = 0; j < m; j++) begin
          nearest[0][j] = 1.0e30;
          nearest[1][j] = 1.0e30;
        end

        // Find the nearest point with each value of every bit
        for (int i = 0; i < points; i++) begin
          int label = i ^ (i >> 1);
          real distance = (position - real'(2 * i - points + 1)) ** 2;
          for (int j = 0; j < m; j++) begin
            int bit_value = (label >> (m - 1 - j)) & 1;
            if (distance < nearest[bit_value][j]) nearest[bit_value][j] = distance;
          end
        end

        for (int j = 0; j < m; j++) begin
          real reference = scale * (nearest[1][j] - nearest[0][j]);
          real magnitude = reference < 0.0 ? -reference : reference;
          int cap = reference < 0.0 ? 128 : 127;
          int low = int'($floor(magnitude * (1.0 - 2.0 ** -10)));
          int high = int'($floor(magnitude * (1.0 + 2.0 ** -14) + 1.0e-9));
          int seen = int'($signed(data[96*k+8*lane+:8]));
          int seen_magnitude = seen < 0 ? -seen : seen;
          bit sign_ok = seen == 0 || ((seen < 0) == (reference < 0.0));
          if (low > cap) low = cap;
          if (high > cap) high = cap;

          // Truncation of the scale constant and of the a^2 constant gives the tolerance
          if (!sign_ok || seen_magnitude < low || seen_magnitude > high)
            violation("LLR value", $sformatf(
                      "%s stream %0d bit %0d: LLR %0d, max-log gives %0.3f (x %0d, SINR code 0x%03h, reason %0d, %0d bits)",
                      name, k, lane, seen, reference, x, item.sinr[k], reason, bits));
          lane++;
        end
      end
    end
  endfunction

  // Check the magnitude bound of every lane of one non-erased tone
  function automatic void check_bound(inv_packet packet, inv_equalized item, int ru, int reason,
                                      logic [LlrDataW-1:0] data, string name);
    int streams = int'(packet.ru_table[ru].streams_m1) + 1;
    int bits = int'(packet.ru_table[ru].bits_m1) + 1;
    int bits_i = (bits + 1) / 2;
    int bits_q = bits / 2;
    real points_i = 2.0 ** bits_i;
    real points_q = bits_q == 0 ? 1.0 : 2.0 ** bits_q;
    real spacing2 = 3.0 / (points_i * points_i + points_q * points_q - 2.0);
    real derate = reason == ReasonIllCond ? real'(packet.ill_derate) / 256.0 : 1.0;
    for (int k = 0; k < streams && k < int'(NUM_STREAMS); k++) begin
      int code = item.sinr[k];
      real weight = llr_weight(code, derate, packet.llr_scale, reason, bits);

      // Hold a compute-now packet's SINR inside its clamp
      if (packet.policy == PolicyRecompute) begin
        int clamped = code < packet.sinr_min ? packet.sinr_min : code;
        clamped = clamped > packet.sinr_max ? packet.sinr_max : clamped;
        if (clamped != code)
          violation("SINR clamp", $sformatf(
                    "%s stream %0d SINR code 0x%03h outside SINR_CLAMP 0x%03h to 0x%03h",
                    name, k, code, packet.sinr_min, packet.sinr_max));
      end
      for (int b = 0; b < bits; b++) begin
        int lane = int'($signed(data[96*k+8*b+:8]));
        real points = b < bits_i ? points_i : points_q;
        real bound = weight * spacing2 * points * points;
        int magnitude = lane < 0 ? -lane : lane;
        bounds_checked++;
        if (bound > 0.0 && magnitude < 127 && real'(magnitude) / bound > bound_ratio)
          bound_ratio = real'(magnitude) / bound;

        // Allow the rounding of the a^2 constant, half an LSB of its 16-bit mantissa
        if (real'(magnitude) > bound * (1.0 + 2.0 ** -15))
          violation("LLR bound", $sformatf(
                    "%s stream %0d bit %0d: LLR %0d exceeds %0.3f (SINR code 0x%03h, reason %0d, %0d bits, LLR_SCALE %0d, ILL_DERATE %0d)",
                    name, k, b, lane, bound, code, reason, bits, packet.llr_scale,
                    packet.ill_derate));
      end
    end
  endfunction

  // Match a beat with the index that a data tone owes
  function automatic bit owed(inv_tone item, int tag, int symbol, int tone);
    inv_packet packet = item.packet;
    if (packet.desc_error == 1 || packet.tone_count == 0)
      return tag == packet.tag && symbol == item.symbol && tone == item.tone;
    return tag == packet.tag && symbol == item.position / packet.tone_count
        && tone == item.position % packet.tone_count;
  endfunction

  // Forget the tone kept for the output register when another beat follows the soft reset
  function automatic void drop_held_head();
    inv_tone item = tones.pop_front();
    foreach (equalized[i]) begin
      if (owed(item, equalized[i].tag, equalized[i].symbol, equalized[i].tone)) begin
        equalized.delete(i);
        break;
      end
    end
  endfunction

  // Check the lanes, fields and reason of one LLR beat
  function automatic void check_llr(logic [LlrDataW-1:0] data, logic [LlrUserW-1:0] user, bit last);
    int reason = int'(user[11:8]);
    int tag = int'(user[19:16]);
    int symbol = int'(user[31:20]);
    int tone = int'(user[43:32]);
    int ru_field = int'(user[3:0]);
    int mask_field = int'(user[7:4]);
    int bits_field = int'(user[15:12]);
    string name = where(tag, symbol, tone);
    inv_tone item;
    inv_packet packet;
    inv_equalized eq_item;
    bit known_last;
    bit error_packet;
    int want_symbol;
    int want_tone;
    int ru;
    bit [15:0] allowed;
    beats_checked++;

    // Reason list and erasure
    if (reason > ReasonInvInvalid)
      violation("reason list", $sformatf("%s has reason %0d, not in the list", name, reason));
    if (reason > ReasonIllCond && data != '0)
      violation("erasure", $sformatf("%s erased with reason %0d has nonzero LLRs", name, reason));

    // Expect the soft reset's held beat, then its closing beat
    if (llr_soft_open) begin
      if (llr_keep_head && tones.size() > 0 && owed(tones[0], tag, symbol, tone)) begin
        llr_keep_head = 0;
      end else begin
        if (llr_keep_head) drop_held_head();
        llr_keep_head = 0;
        llr_soft_open = 0;
        if (llr_last_open) begin
          llr_last_open = 0;
          llr_closing = 1;
          if (!(reason == ReasonFlush && last && data == '0 && user[15:0] == {4'd0, 4'(ReasonFlush), 8'd0}
                && user[43:16] == llr_last_user[43:16]))
            violation("soft reset closing", $sformatf(
                      "%s reason %0d TLAST %0d after the soft reset, expected a closing beat of %s",
                      name, reason, last, tone_name(64'(llr_last_user))));
          return;
        end
      end
    end

    // Match the oldest tone still owed
    if (tones.size() == 0) begin
      violation("framing", $sformatf("%s left, but no data tone is owed", name));
      return;
    end
    item = tones.pop_front();
    packet = item.packet;
    if (packet.desc_error == 2) packet.desc_error = reason == ReasonDescError ? 1 : 0;
    error_packet = packet.desc_error == 1;
    want_symbol = error_packet || packet.tone_count == 0 ? item.symbol : item.position / packet.tone_count;
    want_tone = error_packet || packet.tone_count == 0 ? item.tone : item.position % packet.tone_count;
    if (tag != packet.tag || symbol != want_symbol || tone != want_tone) begin
      violation("order", $sformatf(
                "%s left where %s (data beat %0d of the packet) was owed",
                name, where(packet.tag, want_symbol, want_tone), item.position));
      return;
    end

    // Place TLAST on the last tone taken
    known_last = packet.data_closed && item.position == packet.data_taken - 1;
    if (last && !known_last) begin
      if (item.position == packet.data_taken - 1 && packet.data_timeout != 0 && !packet.data_waiting
          && cycle >= packet.data_stamp + longint'(packet.data_timeout))
        packet.data_closed = 1;
      else
        violation("TLAST", $sformatf(
                  "%s carries TLAST but is data beat %0d of %0d taken, the packet still open",
                  name, item.position + 1, packet.data_taken));
    end else if (!last && known_last)
      violation("TLAST", $sformatf("%s is the packet's last tone taken and has no TLAST", name));
    else if (!last && item.position == packet.data_taken - 1)
      violation("TLAST", $sformatf(
                "%s left before the next beat, TLAST or timeout of its packet", name));
    packet.out_count++;
    if (last) begin
      packet.out_done   = 1;
      packet.done_stamp = cycle;
    end

    // Fields and reason of a packet with a descriptor error
    ru = error_packet ? -1 : ru_of(packet, want_tone);
    if (error_packet) begin
      allowed = 16'(1 << ReasonDescError);
    end else begin
      allowed = '0;
      if (ru >= 0) begin
        allowed |= 16'(1 << ReasonOk) | 16'(1 << ReasonIllCond) | 16'(1 << ReasonInvInvalid);
        if (packet.policy != PolicyRecompute) allowed |= 16'(1 << ReasonChanChanged);
      end else allowed |= 16'(1 << ReasonNoRu);
      if (packet.est_anomaly) allowed |= 16'(1 << ReasonEstMissing) | 16'(1 << ReasonEstIndex);
      if (!item.index_ok) allowed = 16'(1 << ReasonDataIndex);
    end
    if (packet.flushed) allowed |= 16'(1 << ReasonFlush);
    if (packet.flush_run) allowed = 16'(1 << ReasonFlush);
    if (reason <= ReasonInvInvalid && !allowed[reason])
      violation("reason", $sformatf(
                "%s has reason %0d (%s), allowed mask 0x%04h (policy %0d, RU %0d, index %s, estimates %s%s%s)",
                name, reason, reason_name(4'(reason)), allowed, packet.policy, ru,
                item.index_ok ? "in order" : "wrong", packet.est_anomaly ? "malformed" : "clean",
                packet.flushed ? ", flushed" : "", error_packet ? ", descriptor error" : ""));
    if (reason == ReasonFlush && packet.flushed) packet.flush_run = 1;

    // Raise the flags that the reason implies
    case (reason)
      ReasonIllCond: imply_flag(FlagIllCond, reset_edge, cycle);
      ReasonInvInvalid: imply_flag(FlagInvInvalid, reset_edge, cycle);
      ReasonChanChanged: imply_flag(FlagTrip, packet.accept_stamp, cycle);
      ReasonDataIndex: imply_flag(FlagDataFraming, packet.accept_stamp, cycle);
      ReasonEstIndex: imply_flag(FlagChestFraming, packet.accept_stamp, cycle);
      default: ;
    endcase

    // Erase a tripped packet whole
    if (reason == ReasonChanChanged) packet.seen_trip = 1;
    if (reason == ReasonOk || reason == ReasonIllCond || reason == ReasonInvInvalid)
      packet.seen_live = 1;
    if (packet.seen_trip && packet.seen_live)
      violation("trip", $sformatf(
                "%s: tag %0d has tones with reason 8 and tones with reason 0, 1 or 9", name, tag));

    // TUSER fields from the packet's RU table
    if (error_packet || ru < 0) begin
      if (ru_field != 0 || mask_field != 0 || bits_field != 0)
        violation("fields", $sformatf(
                  "%s outside every RU: RU %0d mask 0x%0h bits %0d, expected zero",
                  name, ru_field, mask_field, bits_field));
    end else begin
      int streams = int'(packet.ru_table[ru].streams_m1) + 1;
      int mask = (1 << (streams < int'(NUM_STREAMS) ? streams : NUM_STREAMS)) - 1;
      int bits = int'(packet.ru_table[ru].bits_m1) + 1;
      if (ru_field != ru || mask_field != mask || bits_field != bits)
        violation("fields", $sformatf(
                  "%s: RU %0d mask 0x%0h bits %0d, expected RU %0d mask 0x%0h bits %0d",
                  name, ru_field, mask_field, bits_field, ru, mask, bits));
      if (reason <= ReasonIllCond) begin
        string lanes = lane_fault(beat_of(data), streams, bits, 0);
        if (lanes != "") violation("lanes", $sformatf("%s: %s", name, lanes));
      end
    end

    // Bound every LLR by the tone's SINR
    if (!EQ_TAP) return;
    eq_item = pop_equalized(tag, symbol, tone, reason > ReasonIllCond);
    if (eq_item != null && eq_item.reason != reason)
      violation("equalized tone", $sformatf(
                "%s left with reason %0d but entered the demapper with reason %0d",
                name, reason, eq_item.reason));
    if (eq_item != null && !error_packet && ru >= 0 && reason <= ReasonIllCond) begin
      check_bound(packet, eq_item, ru, reason, data, name);
      check_values(packet, eq_item, ru, reason, data, name);
    end
  endfunction

  function automatic lgm_tb_beat beat_of(logic [LlrDataW-1:0] data);
    lgm_tb_beat beat = new();
    beat.data = 1024'(data);
    return beat;
  endfunction

  // Check one SINR summary beat
  function automatic void check_summary(logic [SinrDataW-1:0] data, bit last);
    int tag = int'(data[3:0]);
    int ru = int'(data[7:4]);
    int found = -1;
    inv_summary summary;
    summaries_checked++;

    // Expect the soft reset's held beat, then its closing beat
    if (sinr_soft_open) begin
      if (sinr_keep_head && summaries.size() > 0 && summaries[0].tag == tag && summaries[0].ru == ru)
        sinr_keep_head = 0;
      else begin
        if (sinr_keep_head) void'(summaries.pop_front());
        sinr_keep_head = 0;
        sinr_soft_open = 0;
        if (sinr_last_open) begin
          sinr_last_open = 0;
          if (!(last && data == SinrDataW'(sinr_last_tag)))
            violation("soft reset closing", $sformatf(
                      "summary beat 0x%016h TLAST %0d after the soft reset, expected tag %0d alone with TLAST",
                      data, last, sinr_last_tag));
          return;
        end
      end
    end
    if (data[63:56] != 0)
      violation("summary", $sformatf("tag %0d RU %0d: bits 63:56 are 0x%02h", tag, ru, data[63:56]));

    // Match the beat with its RU only when the equalizer tap shows the tones it averages
    if (!EQ_TAP) return;
    foreach (summaries[i]) begin
      if (summaries[i].tag == tag && summaries[i].ru == ru) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      violation("summary", $sformatf("tag %0d RU %0d: beat that no RU of a packet owes", tag, ru));
      return;
    end

    // Count the beats skipped as dropped
    for (int i = 0; i < found; i++) begin
      void'(summaries.pop_front());
      counter_events[CntSinrDropped].push_back(cycle);
    end
    summary = summaries.pop_front();
    if (last != summary.last)
      violation("summary", $sformatf(
                "tag %0d RU %0d: TLAST %0d, expected %0d", tag, ru, last, summary.last));

    // Keep each mean inside the range of the tones it averages
    for (int k = 0; k < MaxStreams; k++) begin
      int code = int'(data[8+12*k+:12]);
      real mean = sinr_value(code);
      real low = summary.count == 0 ? 0.0 : sinr_value(summary.low[k]);
      real high = summary.count == 0 ? 0.0 : sinr_value(summary.high[k]);
      real average = summary.count == 0 ? 0.0 : summary.sum[k] / real'(summary.count);
      bit ok;
      if (high == 0.0) ok = code == 0;
      else
        ok = (mean >= low * (1.0 - 2.0 ** -6) && mean <= high * (1.0 + 2.0 ** -10))
            || (code == 12'h080 && high < sinr_value(12'h080))
            || (code == 12'hfff && low > sinr_value(12'hfff));
      if (!ok)
        violation("summary", $sformatf(
                  "tag %0d RU %0d stream %0d: mean code 0x%03h outside the tones' range 0x%03h to 0x%03h over %0d tones",
                  tag, ru, k, code, summary.low[k], summary.high[k], summary.count));

      // Allow the truncation of the mean to an 8-bit mantissa and the reciprocal's error
      else if (high != 0.0 && !(mean >= average * (1.0 - 2.0 ** -6) && mean <= average * (1.0 + 2.0 ** -10))
               && !(code == 12'h080 && average < sinr_value(12'h080))
               && !(code == 12'hfff && average > sinr_value(12'hfff)))
        violation("summary mean", $sformatf(
                  "tag %0d RU %0d stream %0d: mean code 0x%03h is %0.5f, the tones average %0.5f over %0d tones",
                  tag, ru, k, code, mean, average, summary.count));
    end
  endfunction

  // Apply one completed APB write to the mirror
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] value, logic [3:0] strobe);
    logic [31:0] result = old;
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) result[8*lane+:8] = value[8*lane+:8];
    return result;
  endfunction

  function automatic void apb_write(logic [11:0] addr, logic [31:0] value, logic [3:0] strobe);
    int index = (int'(addr) - int'(AddrCounterFirst)) / 4;
    case (addr)
      AddrCtrl: begin
        if (strobe[0] && value[2] && !flush_busy) flush_pending = 1;
      end
      AddrFlags: begin
        logic [31:0] cleared = merge('0, value, strobe);
        flags_known &= ~cleared;
        for (int flag = 0; flag < NumFlagBits; flag++) begin
          if (cleared[flag]) begin
            flag_cleared[flag] = longint'(cycle);
            flag_due[flag] = 0;
          end
        end
      end
      AddrIrqEnable: irq_enable_reg = merge(irq_enable_reg, value, strobe) & 32'h1fff;
      AddrSinrClamp: sinr_clamp_reg = merge(sinr_clamp_reg, value, strobe) & 32'h0fff_0fff;
      AddrIllDerate: ill_derate_reg = merge(ill_derate_reg, value, strobe) & 32'hff;
      AddrLlrScale: llr_scale_reg = merge(llr_scale_reg, value, strobe) & 32'hffff;
      AddrDataTimeout: data_timeout_reg = merge(data_timeout_reg, value, strobe) & 32'hffff;
      default: ;
    endcase
    if (addr >= AddrRuBase && addr < AddrRuBase + 12'h100) begin
      int table_index = (int'(addr) - int'(AddrRuBase)) / 64;
      int entry = ((int'(addr) - int'(AddrRuBase)) % 64) / 4;
      if (entry < int'(NUM_RUS))
        ru_tables[table_index][entry] = ru_entry_t'(merge(
            32'(ru_tables[table_index][entry]), value, strobe) & 32'hbfff_ffff);
    end
    if (addr >= AddrCounterFirst && index < int'(NumCounters)) begin
      counter_known[index] = strobe == 4'hf;

      // Leave a counter unchecked until its next write when an event seen at the ports may still be
      // on its way to the counter, because the write and that event then meet in an unknown order
      foreach (counter_events[index][i])
        if (longint'(counter_events[index][i]) > longint'(cycle) - counter_lag(index)) counter_known[index] = 0;
      counter_base[index] = 64'(value);
      counter_since[index] = cycle;
      counter_read_valid[index] = 0;
    end
  endfunction

  // Cycles from an event seen at the ports to its counter
  function automatic int counter_lag(int index);
    if (index == CntChestDropped || index == CntDataDropped) return 64;
    if (index == CntPackets) return 8;
    return 4;
  endfunction

  // Count the events of one counter in a window of edges
  function automatic longint unsigned events_between(int index, longint unsigned first,
                                                     longint signed final_edge);
    longint unsigned count = 0;
    foreach (counter_events[index][i])
      if (counter_events[index][i] >= first && longint'(counter_events[index][i]) <= final_edge)
        count++;
    return count;
  endfunction

  function automatic string counter_name(int index);
    case (index)
      CntPackets: return "CNT_PACKETS";
      CntTonesOut: return "CNT_TONES_OUT";
      CntChestDropped: return "CNT_CHEST_DROPPED";
      CntDataDropped: return "CNT_DATA_DROPPED";
      CntSinrDropped: return "CNT_SINR_DROPPED";
      default:
      if (index >= CntErasureFirst && index < CntErasureFirst + 8)
        return $sformatf("CNT_ERASURES[%0d]", index - CntErasureFirst);
      else return $sformatf("counter 0x%03h", int'(AddrCounterFirst) + 4 * index);
    endcase
  endfunction

  // Check a STATUS read with IDLE set against the banks it shows and the packets in flight
  function automatic void check_idle(logic [31:0] value);
    if (!value[0]) return;
    if (value[9:8] == BankWriting || value[11:10] == BankWriting)
      violation("idle", $sformatf(
                "STATUS read 0x%03h in cycle %0d has IDLE set with a bank WRITING", value[11:0], cycle));

    // Leave out a packet accepted less than four cycles before the first access cycle, which
    // STATUS.CONTEXTS does not count yet either, and a flushed packet, whose leaving no port shows
    foreach (packets[i]) begin
      inv_packet packet = packets[i];
      if (packet.flushed || packet.accept_stamp + IdleLag + 1 > cycle) continue;
      if (!packet.left || packet.leave >= cycle)
        violation("idle", $sformatf(
                  "STATUS read 0x%03h in cycle %0d has IDLE set while tag %0d, accepted in cycle %0d, is in flight",
                  value[11:0], cycle, packet.tag, packet.accept_stamp));
    end
  endfunction

  // Check one completed APB read
  function automatic void apb_read(logic [11:0] addr, logic [31:0] value);
    int index = (int'(addr) - int'(AddrCounterFirst)) / 4;
    reads_checked++;
    if (addr == AddrStatus) check_idle(value);
    if (addr == AddrFlags) begin
      bit level = |(value & irq_enable_reg);
      if ((flags_known & ~value) != 0)
        violation("sticky flag", $sformatf(
                  "FLAGS read 0x%08h after bits 0x%08h were seen set and not written 1",
                  value, flags_known));
      if (irq_history[0] != level)
        violation("interrupt", $sformatf(
                  "irq_o %0b in the cycle FLAGS read 0x%08h with IRQ_ENABLE 0x%08h",
                  irq_history[0], value, irq_enable_reg));
      flags_known = value & 32'h1fff;
      for (int flag = 0; flag < NumFlagBits; flag++) begin
        if (flag_due[flag] != 0 && flag_due[flag] + 2 <= cycle && !value[flag])
          violation("flag event", $sformatf(
                    "FLAGS read 0x%08h has bit %0d clear, set by an event seen at the ports by edge %0d",
                    value, flag, flag_due[flag]));
      end
    end
    if (addr < AddrCounterFirst || index >= int'(NumCounters) || addr[1:0] != 0) return;

    // Never let a counter fall between writes
    if (counter_read_valid[index] && value < counter_read[index])
      violation("counter", $sformatf(
                "%s read 0x%08h after 0x%08h with no write between",
                counter_name(index), value, counter_read[index]));
    counter_read_valid[index] = 1;
    counter_read[index] = value;

    // Compare the counters that the ports show
    if (counter_known[index] && (index <= CntErasureFirst + 7 || index == CntChestDropped
                                 || index == CntDataDropped || (index == CntSinrDropped && EQ_TAP))) begin
      int lag = counter_lag(index);
      longint unsigned extra = index >= CntTonesOut && index <= CntErasureFirst + 7 ? 1 : 0;
      longint unsigned low = counter_base[index] + events_between(
          index, counter_since[index], longint'(cycle) - lag);
      longint unsigned high = counter_base[index] + events_between(
          index, counter_since[index], longint'(cycle)) + extra;
      if (index == CntSinrDropped) high += longint'(summaries.size());
      if (low > 64'hffff_ffff) low = 64'hffff_ffff;
      if (high > 64'hffff_ffff) high = 64'hffff_ffff;
      if (64'(value) < low || 64'(value) > high)
        violation("counter", $sformatf(
                  "%s read %0d, the ports show %0d to %0d since it was last written or reset",
                  counter_name(index), value, low, high));
    end
  endfunction

  // Follow every port at every edge
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_all();
      irq_history = '{0, 0};
    end else begin
      // Note the first cycle of a packet's last LLR beat
      if (llr_valid && llr_fresh && llr_last && !llr_soft_open && tones.size() > 0
          && tones[0].packet.tag == int'(llr_user[19:16]) && !tones[0].packet.last_shown) begin
        tones[0].packet.last_shown = 1;
        tones[0].packet.last_stamp = cycle;
      end
      llr_fresh = !llr_valid || llr_ready;

      // Outputs first, so that a packet that ends at this edge is no longer in flight
      if (llr_valid && llr_ready) begin
        llr_closing = 0;
        check_llr(llr_data, llr_user, llr_last);
        if (!llr_closing) begin
          counter_events[CntTonesOut].push_back(cycle);
          if (llr_user[11:8] >= 2 && llr_user[11:8] <= 9)
            counter_events[CntErasureFirst+int'(llr_user[11:8])-2].push_back(cycle);
        end
        llr_last_open = !llr_last;
        llr_last_user = llr_user;
      end
      if (sinr_valid && sinr_ready) begin
        check_summary(sinr_data, sinr_last);
        sinr_last_open = !sinr_last;
        sinr_last_tag = sinr_data[3:0];
      end

      update_leaves();

      // Inputs
      // Close the open estimate packet as soon as a later tag's beat is presented, because a
      // presented beat is committed and the packet closes while the beat waits for TREADY
      if (chest_valid) close_estimates(int'(chest_user[15:12]));
      if (desc_valid && desc_ready) take_descriptor(desc_data);
      if (chest_valid && chest_ready)
        take_estimate(int'(chest_user[15:12]), int'(chest_user[11:0]), chest_last);
      if (data_valid && !data_ready) data_presented(int'(data_user[27:24]));
      if (data_valid && data_ready)
        take_data(int'(data_user[27:24]), int'(data_user[23:12]), int'(data_user[11:0]), data_last);
      if (flush_pending) begin
        apply_flush();
        flush_pending = 0;
      end
      if (eq_valid && !soft_reset) take_equalized(eq_tone);

      // Forget finished packets
      while (packets.size() > 0 && packets[0].est_closed && packets[0].data_closed
             && (packets[0].out_done || packets[0].data_taken == 0)
             && packets[0].left && cycle > packets[0].leave + 100 && cycle > packets[0].done_stamp + 100)
        void'(packets.pop_front());

      // Registers
      if (psel && penable && pready) begin
        if (pwrite && !pslverr) apb_write(paddr, pwdata, pstrb);
        else if (!pwrite && !pslverr) apb_read(paddr, prdata);
      end

      // Expect FLUSH_DONE one cycle after FLUSH_BUSY clears
      if (flush_busy_seen && !flush_busy) begin
        imply_flag(FlagFlushDone, cycle, cycle + 2);
        foreach (packets[i]) begin
          if (packets[i].left || !packets[i].flushed) continue;
          packets[i].left = 1;
          packets[i].vague = 1;
          packets[i].leave = cycle;
        end
      end
      flush_busy_seen = flush_busy;

      // Soft reset clears the datapath and keeps what the output registers hold
      if (soft_reset && !soft_seen) apply_soft_reset();
      soft_seen = soft_reset;

      // Keep irq_o high while a flag seen set stays enabled
      if (|(flags_known & irq_enable_reg)) begin
        if (required_since == 0) required_since = cycle;
        else if (cycle > required_since + 1 && !irq)
          violation("interrupt", $sformatf(
                    "irq_o low with FLAGS bits 0x%08h seen set and IRQ_ENABLE 0x%08h",
                    flags_known, irq_enable_reg));
      end else required_since = 0;
      irq_history[1] = irq_history[0];
      irq_history[0] = irq;
    end
  end

  // Settle the summary beats that can no longer come
  function automatic void settle();
    if (!sinr_valid) begin
      foreach (summaries[i]) counter_events[CntSinrDropped].push_back(cycle);
      summaries.delete();
    end
  endfunction

  function automatic void final_check();
    int owed = 0;
    foreach (tones[i]) begin
      inv_packet packet = tones[i].packet;
      if (packet.data_closed || tones[i].position != packet.data_taken - 1) owed++;
    end
    if (owed > 0)
      violation("framing", $sformatf(
                "%0d data tones taken never left, the first %s", owed,
                where(tones[0].packet.tag, tones[0].symbol, tones[0].tone)));
    note($sformatf(
         "invariants: %0d LLR beats, %0d LLR bounds, %0d summary beats, %0d register reads checked",
         beats_checked, bounds_checked, summaries_checked, reads_checked));
    note($sformatf("invariants: largest unsaturated LLR is %0.4f of its bound", bound_ratio));
    foreach (violations[check])
      note($sformatf("invariants: %0d violations of %s", violations[check], check));
  endfunction

endmodule
