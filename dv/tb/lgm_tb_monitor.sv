// Internal-net monitors of the top
module lgm_tb_monitor
  import lgm_pkg::*;
  import lgm_tb_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                chest_valid,
    input logic                                chest_ready,
    input logic                                chest_last,
    input logic                                job_valid,
    input logic                                job_ready,
    input chest_job_t                          job,
    input logic                                wr_valid,
    input logic                    [      0:0] wr_bank,
    input logic                    [ToneW-1:0] wr_addr,
    input wword_t                              wr_data,
    input logic                                wr_eoj,
    input logic                                wr_dummy,
    input logic                                eq_valid,
    input lgm_back_pkg::eq_demap_t             eq_tone
);

  lgm_tb_beat wbuf_expected[$];
  bit trace = 0;
  bit wbuf_check = 0;
  int unsigned wbuf_index = 0;
  int unsigned wbuf_mismatches = 0;
  int unsigned eq_count = 0;
  longint unsigned latency_max = 0;
  int unsigned latency_count = 0;
  int wbuf_file = 0;
  int eq_file = 0;

  // Latency bookkeeping per compute job
  role_e job_roles[$];
  bit chest_in_packet = 0;
  longint unsigned compute_starts[$];

  initial trace = $test$plusargs("trace_monitor");

  function automatic void open_files();
    wbuf_file = $fopen({out_dir, "/wbuf_seen.hex"}, "w");
    eq_file   = $fopen({out_dir, "/eq_seen.hex"}, "w");
    if (wbuf_file == 0 || eq_file == 0)
      fail($sformatf("monitor: cannot write dumps into %s", out_dir));
    $fdisplay(wbuf_file, "# bank tone word");
    $fdisplay(eq_file, "# tag symbol tone eq_demap_t");
  endfunction

  function automatic void close_files();
    if (wbuf_file != 0) $fclose(wbuf_file);
    if (eq_file != 0) $fclose(eq_file);
    wbuf_file = 0;
    eq_file   = 0;
  endfunction

  // Forget open latency measurements after a reset
  function automatic void clear();
    job_roles.delete();
    compute_starts.delete();
    chest_in_packet = 0;
  endfunction

  function automatic void final_check();
    if (wbuf_check && wbuf_index < wbuf_expected.size())
      fail($sformatf("wbuf: %0d of %0d weight writes seen", wbuf_index, wbuf_expected.size()));
    if (wbuf_mismatches > 8)
      note($sformatf("wbuf: %0d mismatching writes in all", wbuf_mismatches));
    note($sformatf("monitor: %0d weight writes, %0d equalized tones", wbuf_index, eq_count));
  endfunction

  // Compare one weight write
  function automatic void check_write();
    lgm_tb_beat want;
    logic [63:0] seen_user = {51'd0, wr_addr, wr_bank};
    if (wbuf_file != 0)
      $fdisplay(wbuf_file, "%0d %03h %s", wr_bank, wr_addr, hex_digits(WordW'(wr_data), WordW));
    if (!wbuf_check) begin
      wbuf_index++;
      return;
    end
    if (wbuf_index >= wbuf_expected.size()) begin
      wbuf_mismatches++;
      if (wbuf_mismatches <= 8)
        fail($sformatf("wbuf write %0d: unexpected, bank %0d tone %0d", wbuf_index, wr_bank, wr_addr
             ));
    end else begin
      want = wbuf_expected[wbuf_index];
      if (want.user[12:0] != seen_user[12:0] || want.data != WordW'(wr_data)) begin
        wbuf_mismatches++;
        if (wbuf_mismatches <= 8) begin
          fail($sformatf("wbuf write %0d: mismatch", wbuf_index));
          $display("    expected %0d %03h %s", want.user[0], want.user[12:1], hex_digits(want.data,
                                                                                         WordW));
          $display("    seen     %0d %03h %s", wr_bank, wr_addr, hex_digits(WordW'(wr_data), WordW
                   ));
        end
      end
    end
    wbuf_index++;
  endfunction

  always @(posedge clk) begin
    role_e role;
    longint unsigned latency;

    if (!rst_n) begin
      clear();
    end else begin
      // Record the role of every estimate job
      if (job_valid && job_ready) begin
        job_roles.push_back(job.role);
        if (trace)
          note($sformatf(
               "monitor: estimate job tag %0d role %0d ctx %0d bank %0d",
               job.tag,
               job.role,
               job.ctx,
               job.bank
               ));
      end

      // Start a latency count on the first beat of a compute job
      if (chest_valid && chest_ready) begin
        if (!chest_in_packet && job_roles.size() > 0) begin
          role = job_roles.pop_front();
          if (role == RoleCompute) compute_starts.push_back(cycle);
          if (trace) note($sformatf("monitor: first estimate beat of a job with role %0d", role));
        end
        chest_in_packet = !chest_last;
      end

      // Check weight writes and stop the latency count
      if (trace && wr_valid && (wr_eoj || wr_dummy))
        note($sformatf(
             "monitor: weight write bank %0d tone %0d eoj %0b dummy %0b",
             wr_bank,
             wr_addr,
             wr_eoj,
             wr_dummy
             ));
      if (wr_valid && !wr_dummy) check_write();
      if (wr_valid && wr_eoj && compute_starts.size() > 0) begin
        latency = cycle - compute_starts.pop_front();
        latency_count++;
        if (latency > latency_max) latency_max = latency;
        note($sformatf(
             "preprocessing latency: %0d cycles from first estimate beat to last weight write",
             latency
             ));
      end

      // Dump equalized tones
      if (eq_valid) begin
        eq_count++;
        if (eq_file != 0)
          $fdisplay(
              eq_file,
              "%01h %03h %03h %s",
              eq_tone.tag,
              eq_tone.symbol,
              eq_tone.tone,
              hex_digits(
                  1024'(eq_tone), $bits(eq_tone)
              )
          );
      end
    end
  end

endmodule
