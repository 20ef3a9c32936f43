// Loge-MMSE top-level testbench
module lgm_tb_top
  import lgm_pkg::*;
  import lgm_tb_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8,
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 16,
    parameter int unsigned WBUF_TONES = 4096
);

  // 533 MHz clock
  localparam int unsigned HalfPeriodPs = 938;

  logic clk = 1'b0;
  logic rst_ni;
  logic irq;

  always #(HalfPeriodPs) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  lgm_tb_axis_if desc_if (.clk(clk));
  lgm_tb_axis_if chest_if (.clk(clk));
  lgm_tb_axis_if data_if (.clk(clk));
  lgm_tb_axis_if llr_if (.clk(clk));
  lgm_tb_axis_if sinr_if (.clk(clk));
  lgm_tb_apb_if apb_if (.clk(clk));

  lgm_top #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES)
  ) dut (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .s_axis_desc_tvalid (desc_if.tvalid),
      .s_axis_desc_tready (desc_if.tready),
      .s_axis_desc_tdata  (desc_if.tdata[DescDataW-1:0]),
      .s_axis_chest_tvalid(chest_if.tvalid),
      .s_axis_chest_tready(chest_if.tready),
      .s_axis_chest_tdata (chest_if.tdata[ChestDataW-1:0]),
      .s_axis_chest_tuser (chest_if.tuser[ChestUserW-1:0]),
      .s_axis_chest_tlast (chest_if.tlast),
      .s_axis_data_tvalid (data_if.tvalid),
      .s_axis_data_tready (data_if.tready),
      .s_axis_data_tdata  (data_if.tdata[DataDataW-1:0]),
      .s_axis_data_tuser  (data_if.tuser[DataUserW-1:0]),
      .s_axis_data_tlast  (data_if.tlast),
      .m_axis_llr_tvalid  (llr_if.tvalid),
      .m_axis_llr_tready  (llr_if.tready),
      .m_axis_llr_tdata   (llr_if.tdata[LlrDataW-1:0]),
      .m_axis_llr_tuser   (llr_if.tuser[LlrUserW-1:0]),
      .m_axis_llr_tlast   (llr_if.tlast),
      .m_axis_sinr_tvalid (sinr_if.tvalid),
      .m_axis_sinr_tready (sinr_if.tready),
      .m_axis_sinr_tdata  (sinr_if.tdata[SinrDataW-1:0]),
      .m_axis_sinr_tlast  (sinr_if.tlast),
      .psel               (apb_if.psel),
      .penable            (apb_if.penable),
      .pwrite             (apb_if.pwrite),
      .paddr              (apb_if.paddr),
      .pwdata             (apb_if.pwdata),
      .pstrb              (apb_if.pstrb),
      .pprot              (apb_if.pprot),
      .prdata             (apb_if.prdata),
      .pready             (apb_if.pready),
      .pslverr            (apb_if.pslverr),
      .irq_o              (irq)
  );



  // Tie unused output lanes of the wide interfaces
  assign llr_if.tdata[1023:LlrDataW] = '0;
  assign llr_if.tuser[63:LlrUserW] = '0;
  assign sinr_if.tdata[1023:SinrDataW] = '0;
  assign sinr_if.tuser = '0;

  // Show the block's reset to every component
  assign desc_if.rst_n = dut.rst_n;
  assign chest_if.rst_n = dut.rst_n;
  assign data_if.rst_n = dut.rst_n;
  assign llr_if.rst_n = dut.rst_n;
  assign sinr_if.rst_n = dut.rst_n;
  assign apb_if.rst_n = dut.rst_n;

  lgm_tb_binds u_binds ();

  lgm_tb_monitor u_monitor (
      .clk        (clk),
      .rst_n      (dut.rst_n),
      .chest_valid(dut.s_axis_chest_tvalid),
      .chest_ready(dut.s_axis_chest_tready),
      .chest_last (dut.s_axis_chest_tlast),
      .job_valid  (dut.seq_ingest_job_valid),
      .job_ready  (dut.ingest_seq_job_ready),
      .job        (dut.seq_ingest_job),
      .wr_valid   (dut.wgen_wbuf_wr_valid),
      .wr_bank    (dut.wgen_wbuf_wr_bank),
      .wr_addr    (dut.wgen_wbuf_wr_addr),
      .wr_data    (dut.wgen_wbuf_wr_data),
      .wr_eoj     (dut.wgen_wbuf_wr_eoj),
      .wr_dummy   (dut.wgen_wbuf_wr_dummy),
      .eq_valid   (dut.eq_demap_valid),
      .eq_tone    (dut.eq_demap_tone)
  );

  // Leave out the checks that follow the equalizer tap, which a netlist holds idle
`ifdef LGM_NETLIST
  localparam bit EqTap = 1'b0;
`else
  localparam bit EqTap = 1'b1;
`endif

  lgm_tb_invariants #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_TONES  (MAX_TONES),
      .NUM_RUS    (NUM_RUS),
      .WBUF_TONES (WBUF_TONES),
      .EQ_TAP     (EqTap)
  ) u_invariants (
      .clk        (clk),
      .rst_n      (dut.rst_n),
      .soft_reset (dut.csr_all_soft_reset),
      .flush_busy (dut.seq_csr_status.flush_busy),
      .desc_valid (desc_if.tvalid),
      .desc_ready (desc_if.tready),
      .desc_data  (desc_if.tdata[DescDataW-1:0]),
      .chest_valid(chest_if.tvalid),
      .chest_ready(chest_if.tready),
      .chest_user (chest_if.tuser[ChestUserW-1:0]),
      .chest_last (chest_if.tlast),
      .data_valid (data_if.tvalid),
      .data_ready (data_if.tready),
      .data_user  (data_if.tuser[DataUserW-1:0]),
      .data_last  (data_if.tlast),
      .llr_valid  (llr_if.tvalid),
      .llr_ready  (llr_if.tready),
      .llr_data   (llr_if.tdata[LlrDataW-1:0]),
      .llr_user   (llr_if.tuser[LlrUserW-1:0]),
      .llr_last   (llr_if.tlast),
      .sinr_valid (sinr_if.tvalid),
      .sinr_ready (sinr_if.tready),
      .sinr_data  (sinr_if.tdata[SinrDataW-1:0]),
      .sinr_last  (sinr_if.tlast),
      .psel       (apb_if.psel),
      .penable    (apb_if.penable),
      .pwrite     (apb_if.pwrite),
      .paddr      (apb_if.paddr),
      .pwdata     (apb_if.pwdata),
      .pstrb      (apb_if.pstrb),
      .prdata     (apb_if.prdata),
      .pready     (apb_if.pready),
      .pslverr    (apb_if.pslverr),
      .irq        (irq),
      .eq_valid   (dut.eq_demap_valid),
      .eq_tone    (dut.eq_demap_tone)
  );

  // Environment
  lgm_tb_source     desc_src;
  lgm_tb_source     chest_src;
  lgm_tb_source     data_src;
  lgm_tb_sink       llr_sink;
  lgm_tb_sink       sinr_sink;
  lgm_tb_apb_master apb;
  longint unsigned  seed = 1;
  longint unsigned  watchdog_limit = 200000;
  longint unsigned  last_progress = 0;
  bit               watchdog_armed = 0;

  // Watch for progress on every port
  always @(posedge clk) begin
    if ((desc_if.tvalid && desc_if.tready) || (chest_if.tvalid && chest_if.tready)
        || (data_if.tvalid && data_if.tready) || (llr_if.tvalid && llr_if.tready)
        || (sinr_if.tvalid && sinr_if.tready) || (apb_if.psel && apb_if.penable && apb_if.pready)
        || !watchdog_armed)
      last_progress = cycle;
    else if (cycle - last_progress > watchdog_limit) begin
      fail($sformatf("watchdog: no transfer on any port for %0d cycles", watchdog_limit));
      finish_run();
    end
  end

  // Free a descriptor tag once its packet's last LLR beat is taken
  always @(posedge clk)
    if (llr_if.tvalid && llr_if.tready && llr_if.tlast && desc_src != null && desc_src.tag_wait >= 0)
      desc_src.tag_left(llr_if.tuser[19:16]);

  `include "lgm_tb_regs.svh"
  `include "lgm_tb_random.svh"
  `include "lgm_tb_tests.svh"
  `include "lgm_tb_boundary.svh"
  `include "lgm_tb_reach.svh"
  `include "lgm_tb_cycles.svh"
  `include "lgm_tb_intake.svh"
  `include "lgm_tb_leave.svh"
  `include "lgm_tb_flags.svh"
  `include "lgm_tb_hold.svh"
  `include "lgm_tb_recover.svh"
  `include "lgm_tb_resets.svh"
  `include "lgm_tb_idle.svh"

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Read FLAGS and every counter once the outputs are quiet, for the invariant checks
  task automatic invariant_reads();
    logic [31:0] value;
    bit error;
    for (int count = 0; count < 2000 && (llr_if.tvalid || sinr_if.tvalid); count++) @(posedge clk);
    u_invariants.settle();
    note("invariants: reading FLAGS and the counters");
    apb.read(RegFlags, value, error);
    for (logic [11:0] addr = CounterFirst; addr <= CounterLast; addr += 4) apb.read(addr, value, error);
  endtask

  function automatic void finish_run();
    u_monitor.final_check();
    u_invariants.final_check();
    u_monitor.close_files();
    llr_sink.close_dump();
    sinr_sink.close_dump();
    if (errors == 0) begin
      note("PASS");
      $finish;
    end else begin
      note($sformatf("FAIL (%0d errors)", errors));
      $fatal(1, "test failed");
    end
  endfunction

  initial begin
    string test_name = "";
    string case_path = "";
    string seed_text = "";

    // Read options
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("case=%s", case_path));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    if ($value$plusargs("seed=%s", seed_text)) begin
      seed = 64'hcbf2_9ce4_8422_2325;
      foreach (seed_text[i]) seed = (seed ^ 64'(seed_text[i])) * 64'h0000_0100_0000_01b3;
    end
    note($sformatf(
         "lgm_tb_top %0dx%0d, %0d tones, %0d RUs, %0d bank tones, seed \"%s\"",
         NUM_CHAINS,
         NUM_STREAMS,
         MAX_TONES,
         NUM_RUS,
         WBUF_TONES,
         seed_text
         ));

    // Build the environment
    desc_src          = new("desc", desc_if, seed);
    chest_src         = new("chest", chest_if, seed);
    data_src          = new("data", data_if, seed);

    // Present a packet's estimates and data only after its descriptor
    chest_src.gate    = desc_src;
    chest_src.tag_lsb = 12;
    data_src.gate     = desc_src;
    data_src.tag_lsb  = 24;
    llr_sink          = new("llr", llr_if, seed, LlrDataW, LlrUserW);
    sinr_sink         = new("sinr", sinr_if, seed, SinrDataW, 0);
    apb               = new(apb_if);
    apb.init();
    u_monitor.open_files();
    llr_sink.open_dump({out_dir, "/llr_seen.hex"});
    sinr_sink.open_dump({out_dir, "/sinr_seen.hex"});

    // Give rst_ni a falling edge before the first clock edge, because the random initial value may
    // already be low and the asynchronous resets would then wait for a clock.
    rst_ni = 1'b1;
    #(HalfPeriodPs / 4);
    rst_ni = 1'b0;
    fork
      desc_src.run();
      chest_src.run();
      data_src.run();
      llr_sink.run();
      sinr_sink.run();
    join_none
    wait_cycles(8);
    rst_ni <= 1'b1;
    @(posedge clk iff dut.rst_n);
    watchdog_armed = 1;

    // Run the selected test
    if (case_path != "") begin
      if (test_name == "") test_name = "case";
      note($sformatf("case %s", case_path));
      run_case(case_path);
    end else begin
      note($sformatf("test %s", test_name));
      case (test_name)
        "csr": test_csr();
        "hard_reset": test_hard_reset();
        "soft_reset": test_soft_reset();
        "soft_reset_held": test_soft_reset(1);
        "flush": test_flush();
        "flush_desc_error": test_flush_desc_error();
        "data_timeout": test_data_timeout();
        "long_delay_discard": test_long_delay_discard();
        "malformed": test_malformed();
        "throughput": test_throughput();
        "conservation": test_conservation();
        "latency": test_latency();
        "reg_collisions": test_reg_collisions();
        "reset_edges": test_reset_edges();
        "flush_boundary": test_flush_boundary();
        "snapshot_boundary": test_snapshot_boundary();
        "enable_in_flight": test_enable_in_flight();
        "timeout_write": test_timeout_write();
        "reuse_fallback": test_reuse_fallback();
        "reset_cuts": test_reset_cuts();
        "tag_release": test_tag_release();
        "late_binding": test_late_binding();
        "counter_merge": test_counter_merge();
        "intake_writes": test_intake_writes();
        "port_timing": test_port_timing();
        "stale_build": test_stale_build();
        "enable_waits": test_enable_waits();
        "irq_flags": test_irq_flags();
        "reset_window": test_reset_window();
        "flush_leftover": test_flush_leftover();
        "contexts_timing": test_contexts_timing();
        "recover_unclean_flush": test_recover_unclean(0);
        "recover_unclean_soft_reset": test_recover_unclean(1);
        "reset_verdict": test_reset_verdict();
        "reset_held": test_reset_held();
        "idle_build": test_idle_build();
        default: fail($sformatf("unknown test \"%s\"", test_name));
      endcase
    end
    invariant_reads();
    finish_run();
  end

endmodule
