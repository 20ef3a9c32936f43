// Loge-MMSE testbench classes
package lgm_tb_pkg;
  import lgm_pkg::*;

  // Run state shared by every component
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned error_limit = 20;
  string out_dir = ".";

  function automatic void fail(string message);
    errors++;
    if (errors <= error_limit) $display("[%0d] FAIL %s", cycle, message);
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // LLR TUSER fields
  function automatic logic [3:0] llr_ru(logic [63:0] user);
    return user[3:0];
  endfunction

  function automatic logic [3:0] llr_stream_mask(logic [63:0] user);
    return user[7:4];
  endfunction

  function automatic logic [3:0] llr_reason(logic [63:0] user);
    return user[11:8];
  endfunction

  function automatic logic [3:0] llr_bits(logic [63:0] user);
    return user[15:12];
  endfunction

  function automatic logic [3:0] llr_tag(logic [63:0] user);
    return user[19:16];
  endfunction

  function automatic logic [11:0] llr_symbol(logic [63:0] user);
    return user[31:20];
  endfunction

  function automatic logic [11:0] llr_tone(logic [63:0] user);
    return user[43:32];
  endfunction

  // Input TUSER packing
  function automatic logic [63:0] data_user(int tone, int symbol, int tag, int cosine, int sine);
    logic [63:0] user = '0;
    user[11:0]  = tone[11:0];
    user[23:12] = symbol[11:0];
    user[27:24] = tag[3:0];
    user[43:28] = cosine[15:0];
    user[59:44] = sine[15:0];
    return user;
  endfunction

  function automatic logic [63:0] chest_user(int tone, int tag);
    logic [63:0] user = '0;
    user[11:0]  = tone[11:0];
    user[15:12] = tag[3:0];
    return user;
  endfunction

  function automatic string tone_name(logic [63:0] user);
    return
        $sformatf("tag %0d symbol %0d tone %0d", llr_tag(user), llr_symbol(user), llr_tone(user));
  endfunction

  // Format fixed-width hex
  function automatic string hex_digits(logic [1023:0] value, int unsigned bits);
    string text = "";
    for (int digit = int'(bits + 3) / 4 - 1; digit >= 0; digit--) begin
      text = {text, $sformatf("%1h", value[4*digit+:4])};
    end
    return text;
  endfunction

  function automatic string reason_name(logic [3:0] reason);
    case (reason)
      4'd0: return "ok";
      4'd1: return "ill-conditioned";
      4'd2: return "flush";
      4'd3: return "descriptor error";
      4'd4: return "data index";
      4'd5: return "estimate missing";
      4'd6: return "estimate index";
      4'd7: return "no RU";
      4'd8: return "channel changed";
      4'd9: return "inversion invalid";
      default: return $sformatf("reserved %0d", reason);
    endcase
  endfunction

  // Seeded generator per component
  class lgm_tb_rng;
    bit [63:0] state;

    function new(longint unsigned seed, string stream);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      foreach (stream[i]) state = (state ^ 64'(stream[i])) * 64'h0000_0100_0000_01b3;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    // Step xorshift64*
    function bit [31:0] next();
      bit [63:0] product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_f491_4f6c_dd1d;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction
  endclass

  // One stream beat, sized for the widest port
  class lgm_tb_beat;
    logic            [1023:0] data;
    logic            [  63:0] user;
    logic                     last;
    longint unsigned          presented;
    longint unsigned          stamp;
    int unsigned              hold_after = 0;
    bit                       timed = 0;

    function new(logic [1023:0] data = '0, logic [63:0] user = '0, logic last = 1'b0);
      this.data = data;
      this.user = user;
      this.last = last;
    endfunction
  endclass

  typedef lgm_tb_beat beat_queue_t[$];

  // Stream source with random gaps
  class lgm_tb_source;
    string name;
    virtual lgm_tb_axis_if vif;
    lgm_tb_rng rng;
    int unsigned gap_prob = 0;
    lgm_tb_beat pending[$];
    lgm_tb_beat accepted[$];
    bit presenting = 0;
    longint unsigned last_accept = 0;

    // Descriptor source that a packet's first beat waits for, and the tag field
    lgm_tb_source gate = null;
    int unsigned tag_lsb = 0;
    lgm_tb_beat started[$];
    int gate_cursor = 0;

    // Beats that may be presented in all, or -1 for no limit
    int limit = -1;
    bit open_valid = 0;
    logic [3:0] open_tag;

    // Start a new packet after TLAST even when the next beat keeps the tag
    bit split_on_last = 0;
    bit open_ended = 0;

    // Leave the port to another task, which drives a timed beat in a planned cycle
    bit external = 0;

    // Hold a descriptor while its tag is in flight and for tag_wait cycles after, or -1 for never
    int tag_wait = -1;
    int unsigned tag_open[16];
    longint unsigned tag_free[16];

    function new(string name, virtual lgm_tb_axis_if vif, longint unsigned seed);
      this.name = name;
      this.vif = vif;
      rng = new(seed, name);
    endfunction

    function void push(lgm_tb_beat beat);
      pending.push_back(beat);
    endfunction

    function void push_all(beat_queue_t beats);
      foreach (beats[i]) pending.push_back(beats[i]);
    endfunction

    // Drop the queued beats
    function void abandon();
      pending.delete();
      open_valid = 0;
    endfunction

    function bit idle();
      return pending.size() == 0 && !presenting;
    endfunction

    // Count a packet of this tag as fully output
    function void tag_left(logic [3:0] tag);
      if (tag_open[tag] > 0) tag_open[tag]--;
      tag_free[tag] = cycle + longint'(tag_wait);
    endfunction

    function bit tag_held(lgm_tb_beat beat);
      logic [3:0] tag = beat.data[126:123];
      return tag_wait >= 0 && (tag_open[tag] > 0 || cycle < tag_free[tag]);
    endfunction

    // Hold a packet's first beat until its descriptor has been presented
    function bit gated(lgm_tb_beat beat);
      logic [3:0] tag = beat.user[tag_lsb+:4];
      int first = gate_cursor;
      if (gate == null || (open_valid && tag == open_tag && !(split_on_last && open_ended))) return 0;

      // Look past the open packet's own descriptor when the next packet reuses its tag
      if (open_valid && tag == open_tag) first = gate_cursor + 1;
      for (int i = first; i < gate.started.size(); i++) begin
        if (gate.started[i].data[126:123] == tag) begin
          gate_cursor = i;
          return 0;
        end
      end
      foreach (gate.pending[i]) begin
        if (gate.pending[i].data[126:123] == tag) return 1;
      end

      // A tag with no descriptor at all is sent as it is
      return 0;
    endfunction

    task run();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tuser  <= '0;
      vif.tlast  <= 1'b0;
      forever begin
        lgm_tb_beat beat;

        // Keep off the port while another task drives it
        if (external) begin
          @(posedge vif.clk);
          continue;
        end

        // Wait for work, and leave a timed beat to the task that places it
        if (pending.size() == 0 || pending[0].timed) begin
          vif.tvalid <= 1'b0;
          @(posedge vif.clk);
          continue;
        end

        // Insert random idle cycles
        if (rng.chance(gap_prob)) begin
          vif.tvalid <= 1'b0;
          @(posedge vif.clk);
          continue;
        end

        // Wait for the packet's descriptor, its tag to be free, or the limit to rise
        if (gated(pending[0]) || tag_held(pending[0]) || (limit >= 0 && started.size() >= limit)) begin
          vif.tvalid <= 1'b0;
          @(posedge vif.clk);
          continue;
        end

        // Present one beat until it is taken
        beat = pending.pop_front();
        if (gate != null) begin
          open_tag   = beat.user[tag_lsb+:4];
          open_valid = 1;
          open_ended = beat.last;
        end
        started.push_back(beat);
        vif.tvalid <= 1'b1;
        vif.tdata  <= beat.data;
        vif.tuser  <= beat.user;
        vif.tlast  <= beat.last;
        presenting = 1;
        beat.presented = cycle + 1;
        do @(posedge vif.clk); while (!vif.tready);
        beat.stamp = cycle;
        if (tag_wait >= 0) tag_open[beat.data[126:123]]++;
        accepted.push_back(beat);
        last_accept = cycle;
        presenting  = 0;
        vif.tvalid <= 1'b0;

        // Keep the stream idle after a beat that asks for it
        if (beat.hold_after > 0) repeat (beat.hold_after) @(posedge vif.clk);
      end
    endtask
  endclass

  // Stream sink with random TREADY
  class lgm_tb_sink;
    string name;
    virtual lgm_tb_axis_if vif;
    lgm_tb_rng rng;
    int unsigned ready_prob = 100;
    int unsigned max_stall = 0;
    int unsigned stall_run = 0;
    int unsigned data_bits = 1024;
    int unsigned user_bits = 0;
    int dump_file = 0;
    mailbox #(lgm_tb_beat) received;
    int unsigned count = 0;
    longint unsigned last_accept = 0;
    bit stalled_valid = 0;
    lgm_tb_beat stalled;

    // Beat counts at which TREADY stays low until the release cycle
    int hold_at[$];
    longint unsigned release_cycle = 0;

    function new(string name, virtual lgm_tb_axis_if vif, longint unsigned seed,
                 int unsigned data_bits, int unsigned user_bits);
      this.name = name;
      this.vif = vif;
      this.data_bits = data_bits;
      this.user_bits = user_bits;
      rng = new(seed, name);
      received = new();
    endfunction

    // Write every accepted beat in the case file format
    function void open_dump(string path);
      dump_file = $fopen(path, "w");
      if (dump_file == 0) fail($sformatf("%s: cannot write %s", name, path));
    endfunction

    function void close_dump();
      if (dump_file != 0) $fclose(dump_file);
      dump_file = 0;
    endfunction

    function void dump(lgm_tb_beat beat);
      if (user_bits > 0)
        $fdisplay(
            dump_file,
            "%s %0d %s",
            hex_digits(
                1024'(beat.user), user_bits
            ),
            beat.last,
            hex_digits(
                beat.data, data_bits
            )
        );
      else $fdisplay(dump_file, "%0d %s", beat.last, hex_digits(beat.data, data_bits));
    endfunction

    task run();
      vif.tready <= 1'b0;
      forever begin
        @(posedge vif.clk);

        // Check that a stalled beat is held
        if (stalled_valid && vif.rst_n) begin
          if (!vif.tvalid) fail($sformatf("%s: TVALID dropped without a handshake", name));
          else if (vif.tdata != stalled.data || vif.tuser != stalled.user || vif.tlast != stalled.last)
            fail($sformatf("%s: payload changed while stalled", name));
        end
        stalled_valid = 0;

        // Capture a transfer
        if (vif.rst_n && vif.tvalid && vif.tready) begin
          lgm_tb_beat beat = new(vif.tdata, vif.tuser, vif.tlast);
          beat.stamp = cycle;
          count++;
          last_accept = cycle;
          if (dump_file != 0) dump(beat);
          received.put(beat);
        end else if (vif.rst_n && vif.tvalid) begin
          stalled = new(vif.tdata, vif.tuser, vif.tlast);
          stalled_valid = 1;
        end

        // Hold the planned beat until its release, then draw TREADY
        if (hold_at.size() > 0 && int'(count) > hold_at[0]) void'(hold_at.pop_front());
        if (hold_at.size() > 0 && int'(count) == hold_at[0]) begin
          vif.tready <= release_cycle == cycle + 1;
        end else if (max_stall != 0 && stall_run >= max_stall) begin
          vif.tready <= 1'b1;
          stall_run = 0;
        end else if (rng.chance(ready_prob)) begin
          vif.tready <= 1'b1;
          stall_run = 0;
        end else begin
          vif.tready <= 1'b0;
          stall_run++;
        end
      end
    endtask
  endclass

  // APB4 master
  class lgm_tb_apb_master;
    virtual lgm_tb_apb_if vif;
    int unsigned max_waits = 64;
    int unsigned last_waits = 0;
    bit last_error = 0;
    longint unsigned last_done = 0;

    function new(virtual lgm_tb_apb_if vif);
      this.vif = vif;
    endfunction

    task init();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // Run one transfer from the setup phase to PREADY
    task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                  output bit error, input logic [3:0] strobe = 4'hf);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'h0;
      vif.pstrb   <= write ? strobe : 4'h0;
      vif.pprot   <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      last_waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready) break;
        last_waits++;
        if (last_waits > max_waits) begin
          fail($sformatf("apb: no PREADY within %0d cycles at 0x%03h", max_waits, addr));
          break;
        end
      end
      rdata = vif.prdata;
      error = vif.pslverr;
      last_error = error;
      last_done = cycle;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(logic [11:0] addr, logic [31:0] data, output bit error,
               input logic [3:0] strobe = 4'hf);
      logic [31:0] unused;
      transfer(1'b1, addr, data, unused, error, strobe);
    endtask

    task read(logic [11:0] addr, output logic [31:0] data, output bit error);
      transfer(1'b0, addr, '0, data, error);
    endtask

    // Write and expect no error
    task write_ok(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hf);
      bit error;
      write(addr, data, error, strobe);
      if (error) fail($sformatf("apb: PSLVERR on write 0x%08h to 0x%03h", data, addr));
    endtask

    // Read and compare under a mask
    task read_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1,
                    string what = "");
      logic [31:0] data;
      bit error;
      read(addr, data, error);
      if (error) fail($sformatf("apb: PSLVERR on read of 0x%03h %s", addr, what));
      else if ((data & mask) !== (expected & mask))
        fail($sformatf(
             "apb: read 0x%03h %s expected 0x%08h seen 0x%08h (mask 0x%08h)",
             addr,
             what,
             expected,
             data,
             mask
             ));
    endtask

    task read_check_range(logic [11:0] addr, logic [31:0] low, logic [31:0] high, string what = "");
      logic [31:0] data;
      bit error;
      read(addr, data, error);
      if (error) fail($sformatf("apb: PSLVERR on read of 0x%03h %s", addr, what));
      else if ($isunknown(data) || data < low || data > high)
        fail($sformatf("apb: read 0x%03h %s expected 0x%08h to 0x%08h seen 0x%08h", addr, what, low, high,
                       data));
    endtask
  endclass

  // In-order comparison against an expected beat list
  class lgm_tb_scoreboard;
    string name;
    int unsigned data_bits;
    int unsigned user_bits;
    lgm_tb_beat expected[$];
    int unsigned index = 0;
    int unsigned mismatches = 0;
    int unsigned show_limit = 8;
    mailbox #(lgm_tb_beat) source;

    function new(string name, int unsigned data_bits, int unsigned user_bits,
                 mailbox#(lgm_tb_beat) source);
      this.name = name;
      this.data_bits = data_bits;
      this.user_bits = user_bits;
      this.source = source;
    endfunction

    function string show(lgm_tb_beat beat);
      string text = "";
      if (user_bits > 0) text = {hex_digits(1024'(beat.user), user_bits), " "};
      return $sformatf("%s%0d %s", text, beat.last, hex_digits(beat.data, data_bits));
    endfunction

    function void check(lgm_tb_beat seen);
      lgm_tb_beat want;
      logic [1023:0] data_mask = (1024'd1 << data_bits) - 1;
      logic [63:0] user_mask = (64'd1 << user_bits) - 1;
      if (index >= expected.size()) begin
        mismatches++;
        if (mismatches <= show_limit)
          fail($sformatf("%s beat %0d: unexpected extra beat, seen %s", name, index, show(seen)));
        index++;
        return;
      end
      want = expected[index];
      if (((want.data ^ seen.data) & data_mask) != 0 || ((want.user ^ seen.user) & user_mask) != 0
          || want.last != seen.last) begin
        mismatches++;
        if (mismatches <= show_limit) begin
          fail($sformatf("%s beat %0d: mismatch", name, index));
          $display("    expected %s", show(want));
          $display("    seen     %s", show(seen));
        end
      end
      index++;
    endfunction

    task run();
      lgm_tb_beat seen;
      forever begin
        source.get(seen);
        check(seen);
      end
    endtask

    function bit complete();
      return index >= expected.size();
    endfunction

    function void final_check();
      if (index < expected.size())
        fail($sformatf("%s: %0d of %0d beats received", name, index, expected.size()));
      if (mismatches > show_limit)
        note($sformatf("%s: %0d mismatching beats in all", name, mismatches));
    endfunction
  endclass

  // Test case folder
  class lgm_tb_case;
    string path;
    string meta[string];
    string apb_ops[$];
    lgm_tb_beat desc[$];
    lgm_tb_beat chest[$];
    lgm_tb_beat data[$];
    lgm_tb_beat llr_expected[$];
    lgm_tb_beat sinr_expected[$];
    lgm_tb_beat wbuf_expected[$];
    bit has_wbuf = 0;
    logic [11:0] counter_addr[$];
    logic [31:0] counter_value[$];
    logic [31:0] counter_high[$];

    // Data stalls: the beat after which the stream idles, the idle cycles, the packet's own
    // DATA_TIMEOUT and the LLR beat that closes the packet (-1 when no timeout closes it)
    int stall_beat[$];
    int stall_idle[$];
    int stall_timeout[$];
    int stall_close[$];

    // Timed descriptors: the descriptor, the packet whose tag it repeats, the offset from that
    // packet's leave cycle, the placing (0 once the packet has left, 1 with the sink holding its
    // second-to-last LLR beat, 2 at once), and the packet's last LLR, estimate and data beats
    int leave_desc[$];
    int leave_packet[$];
    int leave_offset[$];
    int leave_hold[$];
    int leave_llr[$];
    int leave_chest[$];
    int leave_data[$];

    function new(string path);
      this.path = path;
    endfunction

    function int unsigned meta_int(string key, int unsigned fallback);
      int unsigned value;
      if (!meta.exists(key)) return fallback;
      if ($sscanf(meta[key], "%d", value) != 1) return fallback;
      return value;
    endfunction

    // Read one file into trimmed lines without comments
    function bit read_lines(string name, ref string lines[$], input bit required);
      int fd;
      string line;
      fd = $fopen({path, "/", name}, "r");
      if (fd == 0) begin
        if (required) fail($sformatf("case: cannot open %s/%s", path, name));
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"
                                  || line[line.len()-1] == " "))
        line = line.substr(0, line.len() - 2);
        if (line.len() == 0 || line[0] == "#") continue;
        lines.push_back(line);
      end
      $fclose(fd);
      return 1;
    endfunction

    function void parse_beats(string name, string lines[$], int unsigned fields,
                              ref lgm_tb_beat beats[$]);
      foreach (lines[i]) begin
        lgm_tb_beat beat = new();
        logic [1023:0] data;
        logic [63:0] user;
        int last;
        int got;
        int bank;
        int tone;
        case (fields)
          1: begin
            got  = $sscanf(lines[i], "%h", data) + 2;
            user = '0;
            last = 0;
          end
          2: begin
            got  = $sscanf(lines[i], "%d %h", last, data) + 1;
            user = '0;
          end
          // Keep the bank in TUSER bit 0 and the tone above it, because a bank write has no TUSER.
          4: begin
            got  = $sscanf(lines[i], "%d %h %h", bank, tone, data);
            user = {51'd0, tone[11:0], bank[0]};
            last = 0;
          end
          default: got = $sscanf(lines[i], "%h %d %h", user, last, data);
        endcase
        if (got != 3) fail($sformatf("case: %s line %0d unreadable", name, i + 1));
        beat.data = data;
        beat.user = user;
        beat.last = last[0];
        beats.push_back(beat);
      end
    endfunction

    function bit load();
      string lines[$];

      // Read settings
      if (read_lines("meta.txt", lines, 1)) begin
        foreach (lines[i]) begin
          int equal = -1;
          for (int c = 0; c < lines[i].len() && equal < 0; c++) begin
            if (lines[i][c] == "=") equal = c;
          end
          if (equal > 0)
            meta[lines[i].substr(0, equal-1)] = lines[i].substr(equal + 1, lines[i].len() - 1);
        end
      end

      // Read register accesses
      lines.delete();
      void'(read_lines("apb.txt", apb_ops, 0));

      // Read input streams
      lines.delete();
      if (read_lines("desc.hex", lines, 1)) parse_beats("desc.hex", lines, 1, desc);
      lines.delete();
      if (read_lines("chest.hex", lines, 1)) parse_beats("chest.hex", lines, 3, chest);
      lines.delete();
      if (read_lines("data.hex", lines, 1)) parse_beats("data.hex", lines, 3, data);

      // Read the data stalls
      lines.delete();
      if (read_lines("data_stall.txt", lines, 0)) begin
        foreach (lines[i]) begin
          int beat;
          int idle;
          int timeout;
          int close;
          if ($sscanf(lines[i], "%d %d %d %d", beat, idle, timeout, close) != 4
              || beat < 0 || beat >= data.size())
            fail($sformatf("case: data_stall.txt line %0d unreadable", i + 1));
          else begin
            data[beat].hold_after = idle;
            stall_beat.push_back(beat);
            stall_idle.push_back(idle);
            stall_timeout.push_back(timeout);
            stall_close.push_back(close);
          end
        end
      end

      // Read the timed descriptors
      lines.delete();
      if (read_lines("tag_leave.txt", lines, 0)) begin
        foreach (lines[i]) begin
          int field[7];
          if ($sscanf(lines[i], "%d %d %d %d %d %d %d", field[0], field[1], field[2], field[3], field[4],
                      field[5], field[6]) != 7 || field[0] >= desc.size() || field[1] >= field[0]
              || field[4] < 1 || field[5] >= chest.size() || field[6] >= data.size())
            fail($sformatf("case: tag_leave.txt line %0d unreadable", i + 1));
          else begin
            leave_desc.push_back(field[0]);
            leave_packet.push_back(field[1]);
            leave_offset.push_back(field[2]);
            leave_hold.push_back(field[3]);
            leave_llr.push_back(field[4]);
            leave_chest.push_back(field[5]);
            leave_data.push_back(field[6]);
          end
        end
      end

      // Read expected outputs
      lines.delete();
      if (read_lines("llr_exp.hex", lines, 1)) parse_beats("llr_exp.hex", lines, 3, llr_expected);
      lines.delete();
      if (read_lines("sinr_exp.hex", lines, 1))
        parse_beats("sinr_exp.hex", lines, 2, sinr_expected);
      lines.delete();
      if (read_lines("wbuf_exp.hex", lines, 0)) begin
        has_wbuf = 1;
        parse_beats("wbuf_exp.hex", lines, 4, wbuf_expected);
      end
      lines.delete();
      if (read_lines("counters_exp.txt", lines, 0)) begin
        foreach (lines[i]) begin
          logic [11:0] addr;
          logic [31:0] value;
          logic [31:0] high;

          // Take a third field as the top of a range
          if ($sscanf(lines[i], "%h %h %h", addr, value, high) != 3) begin
            if ($sscanf(lines[i], "%h %h", addr, value) != 2)
              fail($sformatf("case: counters_exp.txt line %0d unreadable", i + 1));
            high = value;
          end
          counter_addr.push_back(addr);
          counter_value.push_back(value);
          counter_high.push_back(high);
        end
      end
      return errors == 0;
    endfunction
  endclass

  // Mirror of one RU table
  typedef ru_entry_t ru_mirror_t[MaxRus];

  function automatic ru_entry_t ru_entry(int start, int length, int streams, int bits);
    ru_entry_t entry = '0;
    entry.valid      = 1'b1;
    entry.start      = start[11:0];
    entry.length_m1  = 12'(length - 1);
    entry.streams_m1 = 2'(streams - 1);
    entry.bits_m1    = 4'(bits - 1);
    return entry;
  endfunction

  // Find the RU that covers a tone, or -1
  function automatic int ru_of_tone(ru_mirror_t ru_table, int num_rus, int tone);
    for (int ru = 0; ru < num_rus; ru++) begin
      if (ru_table[ru].valid && tone >= ru_table[ru].start
          && tone <= ru_table[ru].start + ru_table[ru].length_m1)
        return ru;
    end
    return -1;
  endfunction

  // Expected outcome of one data tone
  class lgm_tb_expect;
    int tag;
    int symbol;
    int tone;
    bit last;
    bit [15:0] reasons;
    bit check_fields = 0;
    int ru;
    int streams;
    int bits;
  endclass

  // One packet of model-free traffic
  class lgm_tb_packet;
    int tag;
    int tone_count;
    int symbols = 1;
    int chain_mask = 8'hff;
    int ru_sel = 0;
    int policy = 0;
    int nw_code = 0;
    int noise_var = 12'h440;
    int data_tones = -1;
    int chest_tones = -1;
    int amplitude = 6000;
    lgm_tb_beat chest[$];
    lgm_tb_beat data[$];

    function new(int tag, int tone_count);
      this.tag = tag;
      this.tone_count = tone_count;
    endfunction

    function logic [127:0] descriptor();
      desc_t desc = '0;
      desc.tone_count = 13'(tone_count);
      desc.chain_mask = 8'(chain_mask);
      for (int r = 0; r < MaxChains; r++) desc.noise_var[r] = noise_var_t'(noise_var[11:0]);
      desc.ru_sel = 2'(ru_sel);
      desc.policy = policy_e'(policy[1:0]);
      desc.nw_code = 2'(nw_code);
      desc.tag = 4'(tag);
      return desc;
    endfunction

    function lgm_tb_beat desc_beat();
      lgm_tb_beat beat = new({896'd0, descriptor()});
      return beat;
    endfunction

    function logic [15:0] draw_sample(lgm_tb_rng rng);
      return 16'(rng.range(-amplitude, amplitude));
    endfunction

    // Draw estimates and data tones
    function void build(lgm_tb_rng rng);
      int estimate_tones = chest_tones < 0 ? tone_count : chest_tones;
      int tones_per_symbol = data_tones < 0 ? tone_count : data_tones;
      chest.delete();
      data.delete();
      for (int tone = 0; tone < estimate_tones; tone++) begin
        lgm_tb_beat beat = new();
        for (int word = 0; word < MaxChains * MaxStreams; word++) begin
          beat.data[32*word+:32] = chain_mask[word/MaxStreams] ?
              {draw_sample(rng), draw_sample(rng)} : 32'd0;
        end
        beat.user = chest_user(tone, tag);
        beat.last = tone == estimate_tones - 1;
        chest.push_back(beat);
      end
      for (int symbol = 0; symbol < symbols; symbol++) begin
        for (int tone = 0; tone < tones_per_symbol; tone++) begin
          lgm_tb_beat beat = new();
          for (int r = 0; r < MaxChains; r++) begin
            beat.data[32*r+:32] = {draw_sample(rng), draw_sample(rng)};
          end
          beat.user = data_user(tone, symbol, tag, 32767, 0);
          beat.last = symbol == symbols - 1 && tone == tones_per_symbol - 1;
          data.push_back(beat);
        end
      end
    endfunction

    // Expected outcome of every data tone for a clean packet
    function void expect_clean(ru_mirror_t ru_table, int num_rus, bit [15:0] in_ru_reasons,
                               ref lgm_tb_expect list[$]);
      foreach (data[i]) begin
        lgm_tb_expect item = new();
        int ru;
        item.tag = tag;
        item.tone = int'(data[i].user[11:0]);
        item.symbol = int'(data[i].user[23:12]);
        item.last = data[i].last;
        ru = ru_of_tone(ru_table, num_rus, item.tone);
        if (ru < 0) begin
          item.reasons = 16'(1 << ReasonNoRu);
          item.check_fields = 1;
          item.ru = 0;
          item.streams = 0;
          item.bits = 0;
        end else begin
          item.reasons = in_ru_reasons;
          item.check_fields = 1;
          item.ru = ru;
          item.streams = ru_table[ru].streams_m1 + 1;
          item.bits = ru_table[ru].bits_m1 + 1;
        end
        list.push_back(item);
      end
    endfunction

    // Expected outcome when the descriptor is malformed
    function void expect_erased(logic [3:0] reason, ref lgm_tb_expect list[$]);
      foreach (data[i]) begin
        lgm_tb_expect item = new();
        item.tag = tag;
        item.tone = int'(data[i].user[11:0]);
        item.symbol = int'(data[i].user[23:12]);
        item.last = data[i].last;
        item.reasons = 16'(1 << reason);
        item.check_fields = 1;
        item.ru = 0;
        item.streams = 0;
        item.bits = 0;
        list.push_back(item);
      end
    endfunction
  endclass

  // Check lanes outside the RU
  function automatic string lane_fault(lgm_tb_beat beat, int streams, int bits, bit erased);
    for (int k = 0; k < MaxStreams; k++) begin
      for (int b = 0; b < MaxBits; b++) begin
        if ((erased || k >= streams || b >= bits) && beat.data[96*k+8*b+:8] != 0)
          return $sformatf(
              "lane stream %0d bit %0d is 0x%02h, expected zero", k, b, beat.data[96*k+8*b+:8]
          );
      end
    end
    if (beat.data[1023:LlrDataW] != 0) return "TDATA above bit 383 set";
    return "";
  endfunction

  // Log of every beat of one output
  class lgm_tb_collector;
    mailbox #(lgm_tb_beat) source;
    lgm_tb_beat beats[$];

    function new(mailbox#(lgm_tb_beat) source);
      this.source = source;
    endfunction

    task run();
      lgm_tb_beat beat;
      forever begin
        source.get(beat);
        beats.push_back(beat);
      end
    endtask
  endclass

  // Tone conservation and order
  class lgm_tb_order_checker;
    lgm_tb_expect expected[$];
    int unsigned index = 0;
    int unsigned mismatches = 0;
    int unsigned show_limit = 8;
    int unsigned reason_count[16];
    mailbox #(lgm_tb_beat) source;
    longint unsigned last_stamp = 0;

    function new(mailbox#(lgm_tb_beat) source);
      this.source = source;
    endfunction

    function void report(string message);
      mismatches++;
      if (mismatches <= show_limit) fail($sformatf("llr beat %0d: %s", index, message));
    endfunction

    function void check(lgm_tb_beat seen);
      lgm_tb_expect want;
      logic [3:0] reason = llr_reason(seen.user);
      string lanes;
      last_stamp = seen.stamp;
      reason_count[reason]++;
      if (index >= expected.size()) begin
        report($sformatf(
               "extra beat tag %0d symbol %0d tone %0d",
               llr_tag(
                   seen.user
               ),
               llr_symbol(
                   seen.user
               ),
               llr_tone(
                   seen.user
               )
               ));
        index++;
        return;
      end
      want = expected[index];
      if (llr_tag(seen.user) != want.tag[3:0])
        report($sformatf("expected tag %0d seen %0d", want.tag, llr_tag(seen.user)));
      else if (llr_symbol(seen.user) != want.symbol[11:0] || llr_tone(seen.user) != want.tone[11:0])
        report($sformatf(
               "tag %0d expected symbol %0d tone %0d, seen symbol %0d tone %0d",
               want.tag,
               want.symbol,
               want.tone,
               llr_symbol(
                   seen.user
               ),
               llr_tone(
                   seen.user
               )
               ));
      else if (seen.last != want.last)
        report($sformatf(
               "tag %0d symbol %0d tone %0d: expected TLAST %0d seen %0d",
               want.tag,
               want.symbol,
               want.tone,
               want.last,
               seen.last
               ));
      else if (!want.reasons[reason])
        report($sformatf(
               "tag %0d symbol %0d tone %0d: reason %0d (%s) not expected (allowed mask 0x%04h)",
               want.tag,
               want.symbol,
               want.tone,
               reason,
               reason_name(
                   reason
               ),
               want.reasons
               ));
      else begin
        if (want.check_fields && (reason <= 1 || reason == ReasonDescError || reason == ReasonNoRu)) begin
          int mask = (1 << want.streams) - 1;
          if (llr_ru(
                  seen.user
              ) != want.ru[3:0] || llr_stream_mask(
                  seen.user
              ) != mask[3:0] || llr_bits(
                  seen.user
              ) != want.bits[3:0])
            report($sformatf(
                   "tag %0d tone %0d: RU %0d mask %0h bits %0d, expected RU %0d mask %0h bits %0d",
                   want.tag,
                   want.tone,
                   llr_ru(
                       seen.user
                   ),
                   llr_stream_mask(
                       seen.user
                   ),
                   llr_bits(
                       seen.user
                   ),
                   want.ru,
                   mask,
                   want.bits
                   ));
        end
        lanes = lane_fault(seen, want.streams, want.bits, reason > 1);
        if (lanes != "")
          report($sformatf(
                 "tag %0d symbol %0d tone %0d reason %0d: %s",
                 want.tag,
                 want.symbol,
                 want.tone,
                 reason,
                 lanes
                 ));
      end
      index++;
    endfunction

    task run();
      lgm_tb_beat seen;
      forever begin
        source.get(seen);
        check(seen);
      end
    endtask

    function bit complete();
      return index >= expected.size();
    endfunction

    function void final_check();
      if (index < expected.size())
        fail($sformatf("llr: %0d of %0d tones received", index, expected.size()));
      for (int reason = 0; reason < 16; reason++) begin
        if (reason_count[reason] != 0)
          note($sformatf(
               "llr: %0d tones with reason %0d (%s)",
               reason_count[reason],
               reason,
               reason_name(
                   reason
               )
               ));
      end
    endfunction
  endclass

endpackage
