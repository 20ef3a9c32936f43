// Register block unit test
module lgm_csr_tb
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_RUS = 16
);

  localparam int unsigned NumCounters = 40;
  localparam int unsigned SoftResetWatch = 16;
  localparam int unsigned ResetHold = 3;

  logic clk;
  logic rst_ni;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  ru_table_t [NumRuTables-1:0] ru_tables;
  logic [NumRuTables-1:0] ru_written;
  logic enable;
  logic soft_reset;
  logic flush;
  status_t status;
  events_t events;
  logic irq;

  int errors = 0;
  int checks = 0;
  int written_count[NumRuTables];

  // Count the table write pulses, each of which must come with the new table value
  ru_table_t [NumRuTables-1:0] tables_before;
  always @(posedge clk) begin
    for (int t = 0; t < NumRuTables; t++) begin
      if (rst_ni && ru_written[t]) written_count[t]++;
    end
    tables_before <= ru_tables;
  end

  lgm_csr #(
      .NUM_RUS(NUM_RUS)
  ) dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .rst_ready_ni        (rst_ni),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .csr_seq_cfg_o       (cfg),
      .csr_seq_ru_tables_o (ru_tables),
      .csr_seq_ru_written_o(ru_written),
      .csr_all_enable_o    (enable),
      .csr_all_soft_reset_o(soft_reset),
      .csr_seq_flush_o     (flush),
      .seq_csr_status_i    (status),
      .all_csr_events_i    (events),
      .irq_o               (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Compare and count
  task automatic check(input string what, input logic [31:0] seen, input logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) $display("  MISMATCH %s: seen %08h expected %08h", what, seen, expected);
    end
  endtask

  // Write with an optional event in the access cycle
  task automatic apb_write_event(input logic [11:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, input events_t access_events,
                                 input bit expect_error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    events  = access_events;
    #1;
    check($sformatf("write %03h pready", addr), 32'(pready), 32'd1);
    check($sformatf("write %03h pslverr", addr), 32'(pslverr), 32'(expect_error));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    events = '0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    apb_write_event(addr, data, 4'hF, '0, 1'b0);
  endtask

  // Read with the wait state checked
  task automatic apb_read_event(input logic [11:0] addr, input events_t access_events,
                                output logic [31:0] data, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pwdata = $urandom;
    pstrb = 4'($urandom);
    @(negedge clk);
    penable = 1'b1;
    events  = access_events;
    #1;
    check($sformatf("read %03h wait state", addr), 32'(pready), 32'd0);
    @(negedge clk);
    events = '0;
    #1;
    check($sformatf("read %03h pready", addr), 32'(pready), 32'd1);
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Write CTRL and check that ENABLE keeps its old value up to the end of the access cycle
  task automatic ctrl_write_timed(input logic [31:0] data, input logic old_enable);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h008;
    pwdata = data;
    pstrb = 4'hF;
    #1;
    check("enable in the setup cycle of a CTRL write", 32'(enable), 32'(old_enable));
    @(negedge clk);
    penable = 1'b1;
    #1;
    check("enable in the access cycle of a CTRL write", 32'(enable), 32'(old_enable));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    #1;
    check("enable in the cycle after a CTRL write", 32'(enable), 32'(data[0]));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic error;
    apb_read_event(addr, '0, data, error);
    check($sformatf("read %03h data", addr), data, expected);
    check($sformatf("read %03h pslverr", addr), 32'(error), 32'd0);
  endtask

  // Hold an access through the end of a reset and check that it completes only after it
  // The access runs for cycles_before cycles (setup, then first access cycle) before rst_ni falls.
  task automatic apb_across_reset(input logic write, input logic [11:0] addr,
                                  input logic [31:0] data, input logic [31:0] expected,
                                  input logic expect_error, input int cycles_before = 0);
    string what;
    what = $sformatf("%s %03h across reset, %0d cycles before it", write ? "write" : "read", addr,
                     cycles_before);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    for (int count = 0; count < cycles_before; count++) begin
      @(negedge clk);
      penable = 1'b1;
    end
    rst_ni = 1'b0;
    for (int count = 0; count < ResetHold; count++) begin
      #1;
      check({what, " pready in reset"}, 32'(pready), 32'd0);
      check({what, " pslverr in reset"}, 32'(pslverr), 32'd0);
      check({what, " prdata in reset"}, prdata, 32'h0);
      @(negedge clk);
      penable = 1'b1;
    end

    // Release the reset inside the access phase
    rst_ni = 1'b1;
    #1;
    check({what, " pready in the first cycle"}, 32'(pready), 32'(write));
    check({what, " pslverr in the first cycle"}, 32'(pslverr), 32'(write && expect_error));
    if (!write) begin
      @(negedge clk);
      #1;
      check({what, " pready in the second cycle"}, 32'(pready), 32'd1);
      check({what, " pslverr in the second cycle"}, 32'(pslverr), 32'(expect_error));
      check({what, " data"}, prdata, expected);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // One transfer of a back-to-back chain
  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] expected;
    logic        error;
  } transfer_t;

  localparam int MaxChain = 12;

  // Run transfers with PSEL high from the first setup phase to the last access phase
  task automatic apb_chain(input transfer_t chain[MaxChain], input int count);
    @(negedge clk);
    psel = 1'b1;
    for (int i = 0; i < count; i++) begin
      string what;
      what = $sformatf("back-to-back %0d, %s %03h", i, chain[i].write ? "write" : "read",
                       chain[i].addr);
      penable = 1'b0;
      pwrite = chain[i].write;
      paddr = chain[i].addr;
      pwdata = chain[i].write ? chain[i].data : 32'($urandom);
      pstrb = chain[i].write ? 4'hF : 4'($urandom);
      #1;
      check({what, " pready in the setup phase"}, 32'(pready), 32'd0);
      @(negedge clk);
      penable = 1'b1;
      #1;
      if (!chain[i].write) begin
        check({what, " wait state"}, 32'(pready), 32'd0);
        @(negedge clk);
        #1;
      end
      check({what, " pready"}, 32'(pready), 32'd1);
      check({what, " pslverr"}, 32'(pslverr), 32'(chain[i].error));
      if (!chain[i].write) check({what, " data"}, prdata, chain[i].expected);
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic pulse_events(input events_t pulse);
    @(negedge clk);
    events = pulse;
    @(negedge clk);
    events = '0;
  endtask

  // Event that feeds counter n
  function automatic events_t counter_event(input int n);
    events_t result = '0;
    if (n == 0) result.packet = 1'b1;
    else if (n == 1) result.tone_out = 1'b1;
    else if (n < 10) result.erasure[n] = 1'b1;
    else if (n < 24) result.malformed[n-10] = 1'b1;
    else if (n == 24) result.chest_dropped = 1'b1;
    else if (n == 25) result.data_dropped = 1'b1;
    else if (n == 26) result.trip = 1'b1;
    else if (n == 27) result.fifo_stall = 1'b1;
    else if (n == 28) result.ill_cond = 1'b1;
    else if (n == 29) result.late_build = 1'b1;
    else if (n == 30) result.sinr_dropped = 1'b1;
    else if (n == 31) result.bank_read_invalid = 1'b1;
    else if (n == 32) result.inv_invalid = 1'b1;
    else result.sat[n-33] = 1'b1;
    return result;
  endfunction

  // FLAGS bit set by counter n's event
  function automatic int flag_of_counter(input int n);
    if (n < 2) return -1;
    if (n < 10) return -1;
    if (n < 15) return 0;
    if (n < 20) return 1;
    if (n < 24) return 2;
    if (n < 26) return 3;
    if (n == 26) return 4;
    if (n == 27) return -1;
    if (n == 28) return 6;
    if (n == 29) return 10;
    if (n == 30) return 11;
    if (n == 31) return 8;
    if (n == 32) return 7;
    return 5;
  endfunction

  // Threshold registers: offset, implemented bits, reset value
  localparam int NumCfg = 12;
  localparam logic [11:0] CfgOffset[NumCfg] = '{
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h044,
      12'h048,
      12'h04C
  };
  localparam logic [31:0] CfgMask[NumCfg] = '{
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0FFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0FFF_0FFF,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_00FF,
      32'h0000_FFFF
  };
  localparam logic [31:0] CfgReset[NumCfg] = '{
      32'h0000_AC00,
      32'h0000_2000,
      32'h0000_0400,
      32'h0000_0F01,
      32'h0000_E666,
      32'h2000_0800,
      32'h0000_2000,
      32'h0C80_0200,
      32'h0000_0040,
      32'h0000_0100,
      32'h0000_0000,
      32'h0000_2000
  };

  // Expected snapshot fields from threshold words
  task automatic check_cfg(input logic [31:0] word[NumCfg]);
    check("cfg pivot_limit", 32'(cfg.pivot_limit), word[0] & 32'hFFFF);
    check("cfg det_floor", 32'(cfg.det_floor), word[1] & 32'hFFFF);
    check("cfg load_floor", cfg.load_floor, word[2]);
    check("cfg noise_floor", 32'(cfg.noise_floor), word[3] & 32'hFFF);
    check("cfg corr_thresh", 32'(cfg.corr_thresh), word[4] & 32'hFFFF);
    check("cfg gain_min", 32'(cfg.gain_min), word[5] & 32'hFFFF);
    check("cfg gain_max", 32'(cfg.gain_max), word[5] >> 16);
    check("cfg snr_window", 32'(cfg.snr_window), word[6] & 32'hFFFF);
    check("cfg sinr_min", 32'(cfg.sinr_min), word[7] & 32'hFFF);
    check("cfg sinr_max", 32'(cfg.sinr_max), (word[7] >> 16) & 32'hFFF);
    check("cfg ill_derate", 32'(cfg.ill_derate), word[8] & 32'hFF);
    check("cfg llr_scale", 32'(cfg.llr_scale), word[9] & 32'hFFFF);
    check("cfg ld_interval", 32'(cfg.ld_interval), word[10] & 32'hFF);
    check("cfg data_timeout", 32'(cfg.data_timeout), word[11] & 32'hFFFF);
  endtask

  function automatic logic [31:0] ru_expected(input int entry, input logic [31:0] value);
    return (entry % MaxRus < NUM_RUS) ? value & 32'hBFFF_FFFF : 32'h0;
  endfunction

  function automatic logic [31:0] merge_lanes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strobe[b]) result[8*b+:8] = new_value[8*b+:8];
    return result;
  endfunction

  logic [31:0] cfg_shadow[NumCfg];
  logic [31:0] ru_shadow[64];
  logic [31:0] data;
  logic error;
  int soft_reset_cycles;
  int flush_cycles;

  initial begin
    $display("lgm_csr_tb: NUM_RUS=%0d", NUM_RUS);
    rst_ni = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    status = '0;
    events = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    status.idle = 1'b1;

    // Reset values
    $display("lgm_csr_tb: reset values");
    read_expect(12'h000, 32'h4C47_4D31);
    read_expect(12'h004, 32'h0C00_0C48 | (32'(NUM_RUS) << 16));
    read_expect(12'h008, 32'h0);
    read_expect(12'h00C, 32'h1);
    read_expect(12'h010, 32'h0);
    read_expect(12'h014, 32'h0);
    for (int i = 0; i < NumCfg; i++) read_expect(CfgOffset[i], CfgReset[i]);
    for (int e = 0; e < 64; e++) read_expect(12'h100 + 12'(4 * e), 32'h0);
    for (int n = 0; n < NumCounters; n++) read_expect(12'h200 + 12'(4 * n), 32'h0);
    check_cfg(CfgReset);
    check("irq after reset", 32'(irq), 0);
    check("enable after reset", 32'(enable), 0);
    check("soft reset after reset", 32'(soft_reset), 0);
    check("ru_written after reset", 32'(ru_written), 0);

    // Threshold registers
    $display("lgm_csr_tb: threshold read and write");
    for (int i = 0; i < NumCfg; i++) cfg_shadow[i] = CfgReset[i];
    for (int pass = 0; pass < 4; pass++) begin
      for (int i = 0; i < NumCfg; i++) begin
        logic [31:0] value;
        value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : $urandom;
        apb_write(CfgOffset[i], value);
        cfg_shadow[i] = value & CfgMask[i];
        if (i == 10 && cfg_shadow[i] == 32'd1) cfg_shadow[i] = 32'd2;
      end
      for (int i = 0; i < NumCfg; i++) read_expect(CfgOffset[i], cfg_shadow[i]);
      check_cfg(cfg_shadow);
    end

    // Interval of one
    $display("lgm_csr_tb: LD_INTERVAL of one");
    apb_write(12'h048, 32'd1);
    read_expect(12'h048, 32'd2);
    check("cfg ld_interval one", 32'(cfg.ld_interval), 32'd2);
    apb_write(12'h048, 32'd0);
    read_expect(12'h048, 32'd0);
    cfg_shadow[10] = 32'd0;

    // Byte strobes
    $display("lgm_csr_tb: byte strobes");
    for (int i = 0; i < NumCfg; i++) begin
      logic [ 3:0] strobe;
      logic [31:0] value;
      strobe = 4'($urandom);
      value  = $urandom;
      apb_write_event(CfgOffset[i], value, strobe, '0, 1'b0);
      cfg_shadow[i] = merge_lanes(cfg_shadow[i], value, strobe) & CfgMask[i];
      if (i == 10 && cfg_shadow[i] == 32'd1) cfg_shadow[i] = 32'd2;
      read_expect(CfgOffset[i], cfg_shadow[i]);
    end
    check_cfg(cfg_shadow);

    // RU tables
    $display("lgm_csr_tb: RU tables and write pulses");
    for (int e = 0; e < 64; e++) ru_shadow[e] = 0;
    for (int t = 0; t < NumRuTables; t++) begin
      for (int i = 0; i < 16; i++) begin
        logic [31:0] value;
        value = $urandom;
        apb_write(12'h100 + 12'(64 * t + 4 * i), value);
        ru_shadow[16*t+i] = ru_expected(16 * t + i, value);
      end
      @(posedge clk);
      #1;
      for (int u = 0; u < NumRuTables; u++) begin
        check($sformatf("write pulses of table %0d after table %0d", u, t), 32'(written_count[u]),
              (u <= t) ? 16 : 0);
      end
    end
    apb_write_event(12'h100 + 12'(64 * 2 + 4 * 3), 32'h1234_5678, 4'b0010, '0, 1'b0);
    ru_shadow[35] = ru_expected(35, merge_lanes(ru_shadow[35], 32'h1234_5678, 4'b0010));
    @(posedge clk);
    #1;
    check("write pulses of table 2 after a strobed write", 32'(written_count[2]), 17);

    // The pulse comes in the cycle in which the new value reaches the snapshot port
    $display("lgm_csr_tb: RU write pulse timing");
    apb_write(12'h100 + 12'(64 * 1), ru_shadow[16] ^ 32'h0000_0001);
    check("pulse in the cycle after the write", 32'(ru_written), 32'b0010);
    check("new value with the pulse", 32'(ru_tables[1][0]), ru_shadow[16] ^ 32'h0000_0001);
    check("old value in the cycle before the pulse", 32'(tables_before[1][0]), ru_shadow[16]);
    @(posedge clk);
    #1;
    check("pulse lasts one cycle", 32'(ru_written), 0);
    apb_write(12'h100 + 12'(64 * 1), ru_shadow[16]);
    @(posedge clk);
    #1;
    check("write pulses of table 1 after the timing check", 32'(written_count[1]), 18);
    for (int e = 0; e < 64; e++) begin
      read_expect(12'h100 + 12'(4 * e), ru_shadow[e]);
      check($sformatf("ru table port %0d", e), 32'(ru_tables[e/16][e%16]), ru_shadow[e]);
    end
    for (int w = 0; w < 256; w++) apb_write(12'h100, ru_shadow[0]);
    @(posedge clk);
    #1;
    check("one pulse per write over 256 writes", 32'(written_count[0]), 16 + 256);

    // Read-only registers ignore writes
    $display("lgm_csr_tb: read-only writes");
    apb_write(12'h000, 32'h0);
    apb_write(12'h004, 32'h0);
    apb_write(12'h00C, 32'hFFFF_FFFF);
    read_expect(12'h000, 32'h4C47_4D31);
    read_expect(12'h004, 32'h0C00_0C48 | (32'(NUM_RUS) << 16));
    read_expect(12'h00C, 32'h1);

    // Status word
    $display("lgm_csr_tb: status");
    for (int k = 0; k < 8; k++) begin
      status = status_t'($urandom);
      read_expect(12'h00C, {
                  20'b0,
                  2'(status.bank_state[1]),
                  2'(status.bank_state[0]),
                  1'b0,
                  status.contexts,
                  2'b0,
                  status.flush_busy,
                  status.idle
                  });
    end
    status = '0;
    status.idle = 1'b1;

    // Unmapped addresses
    $display("lgm_csr_tb: unmapped addresses");
    begin
      static
      logic [11:0]
      unmapped[] = '{
          12'h018,
          12'h01C,
          12'h050,
          12'h0FC,
          12'h2A0,
          12'h300,
          12'hFFC,
          12'h001,
          12'h022,
          12'h103,
          12'h202
      };
      foreach (unmapped[k]) begin
        apb_write_event(unmapped[k], 32'hFFFF_FFFF, 4'hF, '0, 1'b1);
        apb_read_event(unmapped[k], '0, data, error);
        check($sformatf("unmapped %03h read data", unmapped[k]), data, 32'h0);
        check($sformatf("unmapped %03h read pslverr", unmapped[k]), 32'(error), 32'd1);
      end
    end
    for (int i = 0; i < NumCfg; i++) read_expect(CfgOffset[i], cfg_shadow[i]);
    read_expect(12'h010, 32'h0);
    read_expect(12'h008, 32'h0);

    // Control register
    $display("lgm_csr_tb: control");
    ctrl_write_timed(32'h1, 1'b0);
    check("enable set", 32'(enable), 1);
    read_expect(12'h008, 32'h1);
    apb_write_event(12'h008, 32'h0, 4'b1110, '0, 1'b0);
    check("enable kept by strobe", 32'(enable), 1);
    soft_reset_cycles = 0;
    flush_cycles = 0;
    fork
      apb_write(12'h008, 32'h7);
      begin
        repeat (SoftResetWatch) begin
          @(posedge clk);
          soft_reset_cycles += int'(soft_reset);
          flush_cycles += int'(flush);
        end
      end
    join
    check("soft reset length", soft_reset_cycles, SoftResetCycles);
    check("flush pulse length", flush_cycles, 1);
    read_expect(12'h008, 32'h1);
    for (int i = 0; i < NumCfg; i++) read_expect(CfgOffset[i], cfg_shadow[i]);

    // Status shows the soft reset
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h008;
    pwdata = 32'h3;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    pwrite  = 1'b0;
    penable = 1'b0;
    paddr   = 12'h00C;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    #1;
    check("status soft reset busy", prdata, 32'h5);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (SoftResetCycles) @(negedge clk);
    read_expect(12'h00C, 32'h1);
    ctrl_write_timed(32'h0, 1'b1);
    check("enable cleared", 32'(enable), 0);

    // Counters count their events
    $display("lgm_csr_tb: counters");
    for (int n = 0; n < NumCounters; n++) begin
      int count;
      count = 1 + n % 3;
      for (int k = 0; k < count; k++) pulse_events(counter_event(n));
      for (int m = 0; m < NumCounters; m++) begin
        if (m == n || m % 7 == 0) read_expect(12'h200 + 12'(4 * m), (m <= n) ? 32'(1 + m % 3) : 0);
      end
    end
    apb_write(12'h010, 32'hFFFF_FFFF);

    // Counter writes
    $display("lgm_csr_tb: counter write, event and saturation");
    for (int n = 0; n < NumCounters; n++) begin
      apb_write(12'h200 + 12'(4 * n), 32'h0);
      read_expect(12'h200 + 12'(4 * n), 32'h0);
    end
    apb_write_event(12'h204, 32'h0000_0100, 4'hF, counter_event(1), 1'b0);
    read_expect(12'h204, 32'h0000_0101);
    apb_write_event(12'h204, 32'hAABB_CCDD, 4'b0101, '0, 1'b0);
    read_expect(12'h204, 32'h00BB_01DD);
    apb_read_event(12'h204, counter_event(1), data, error);
    check("read with event returns old value", data, 32'h00BB_01DD);
    read_expect(12'h204, 32'h00BB_01DE);
    apb_write(12'h200, 32'hFFFF_FFFE);
    pulse_events(counter_event(0));
    read_expect(12'h200, 32'hFFFF_FFFF);
    read_expect(12'h010, 32'h0);
    pulse_events(counter_event(0));
    read_expect(12'h200, 32'hFFFF_FFFF);
    read_expect(12'h010, 32'h0000_1000);
    apb_write(12'h010, 32'h0000_1000);
    apb_write_event(12'h200, 32'hFFFF_FFFF, 4'hF, counter_event(0), 1'b0);
    read_expect(12'h200, 32'hFFFF_FFFF);
    read_expect(12'h010, 32'h0000_1000);
    apb_write(12'h010, 32'h0000_1000);

    // Meet an event with a write that changes whether the counter is saturated
    apb_write_event(12'h200, 32'hFFFF_FFFE, 4'hF, counter_event(0), 1'b0);
    read_expect(12'h200, 32'hFFFF_FFFF);
    read_expect(12'h010, 32'h0);
    apb_write(12'h200, 32'h0);
    apb_write_event(12'h200, 32'hFFFF_FFFF, 4'hF, counter_event(0), 1'b0);
    read_expect(12'h200, 32'hFFFF_FFFF);
    read_expect(12'h010, 32'h0000_1000);
    apb_write(12'h010, 32'h0000_1000);
    apb_write(12'h200, 32'h0);

    // Check that counter writes leave the RU block alone
    // CNT_PACKETS is the first word past the last RU entry.
    @(posedge clk);
    #1;
    check("write pulses of table 0 after the counter writes", 32'(written_count[0]), 16 + 256);
    for (int e = 0; e < 64; e++) begin
      read_expect(12'h100 + 12'(4 * e), ru_shadow[e]);
      check($sformatf("ru table port %0d after the counter writes", e),
            32'(ru_tables[e/16][e%16]), ru_shadow[e]);
    end

    // Sticky flags
    $display("lgm_csr_tb: flags and W1C");
    for (int n = 2; n < NumCounters; n++) begin
      int bit_index;
      bit_index = flag_of_counter(n);
      pulse_events(counter_event(n));
      read_expect(12'h010, (bit_index < 0) ? 0 : 32'h1 << bit_index);
      apb_write(12'h010, 32'hFFFF_FFFF);
      read_expect(12'h010, 32'h0);
    end
    begin
      static events_t flush_event = '0;
      flush_event.flush_done = 1'b1;
      pulse_events(flush_event);
      read_expect(12'h010, 32'h0000_0200);
      apb_write_event(12'h010, 32'h0000_0200, 4'hF, flush_event, 1'b0);
      read_expect(12'h010, 32'h0000_0200);
      apb_write_event(12'h010, 32'h0000_0200, 4'b1101, '0, 1'b0);
      read_expect(12'h010, 32'h0000_0200);
      apb_write(12'h010, 32'h0000_0200);
      read_expect(12'h010, 32'h0);
    end

    // Interrupt level
    $display("lgm_csr_tb: interrupt");
    apb_write(12'h014, 32'hFFFF_FFFF);
    read_expect(12'h014, 32'h0000_1FFF);
    check("irq without flags", 32'(irq), 0);
    for (int b = 0; b < 13; b++) begin
      events_t pulse;
      pulse = '0;
      if (b == 12) begin
        apb_write(12'h27C, 32'hFFFF_FFFF);
        pulse.bank_read_invalid = 1'b1;
      end else begin
        pulse = counter_event((b == 0) ? 10 : (b == 1) ? 15 : (b == 2) ? 20 : (b == 3) ? 24 :
                              (b == 4) ? 26 : (b == 5) ? 33 : (b == 6) ? 28 : (b == 7) ? 32 :
                              (b == 8) ? 31 : (b == 10) ? 29 : 30);
        if (b == 9) begin
          pulse = '0;
          pulse.flush_done = 1'b1;
        end
      end
      apb_write(12'h014, 32'h1 << b);
      pulse_events(pulse);
      @(negedge clk);
      check($sformatf("irq from flag %0d", b), 32'(irq), 1);
      apb_write(12'h014, ~(32'h1 << b) & ((b == 12) ? ~32'h100 : 32'hFFFF_FFFF));
      check($sformatf("irq masked flag %0d", b), 32'(irq), 0);
      apb_write(12'h014, 32'h1 << b);
      check($sformatf("irq unmasked flag %0d", b), 32'(irq), 1);
      apb_write(12'h010, 32'hFFFF_FFFF);
      check($sformatf("irq cleared flag %0d", b), 32'(irq), 0);
    end
    apb_write(12'h014, 32'h0);
    apb_write(12'h27C, 32'h0);

    // Back-to-back transfers, each with its own setup phase and no idle cycle between them
    $display("lgm_csr_tb: back-to-back transfers");
    begin
      transfer_t chain[MaxChain];
      logic [31:0] llr_scale;
      llr_scale = cfg_shadow[9];
      chain[0]  = '{1'b1, 12'h044, 32'h0000_0123, 32'h0, 1'b0};
      chain[1]  = '{1'b1, 12'h214, 32'h0000_0042, 32'h0, 1'b0};
      chain[2]  = '{1'b0, 12'h044, 32'h0, 32'h0000_0123, 1'b0};
      chain[3]  = '{1'b0, 12'h214, 32'h0, 32'h0000_0042, 1'b0};
      chain[4]  = '{1'b1, 12'hFFC, 32'h0000_0001, 32'h0, 1'b1};
      chain[5]  = '{1'b1, 12'h100, 32'hC000_0003, 32'h0, 1'b0};
      chain[6]  = '{1'b0, 12'h046, 32'h0, 32'h0, 1'b1};
      chain[7]  = '{1'b0, 12'h100, 32'h0, ru_expected(0, 32'hC000_0003), 1'b0};
      chain[8]  = '{1'b1, 12'h008, 32'h0000_0001, 32'h0, 1'b0};
      chain[9]  = '{1'b0, 12'h008, 32'h0, 32'h0000_0001, 1'b0};
      chain[10] = '{1'b1, 12'h008, 32'h0000_0000, 32'h0, 1'b0};
      chain[11] = '{1'b0, 12'h000, 32'h0, 32'h4C47_4D31, 1'b0};
      apb_chain(chain, MaxChain);
      check("enable after back-to-back CTRL writes", 32'(enable), 0);
      read_expect(12'h044, 32'h0000_0123);
      apb_write(12'h044, llr_scale);
      apb_write(12'h214, 32'h0);
      apb_write(12'h100, 32'h0);
    end

    // Reset clears everything
    $display("lgm_csr_tb: reset after traffic");
    apb_write(12'h008, 32'h1);
    pulse_events(counter_event(5));
    @(negedge clk);
    rst_ni = 1'b0;
    @(negedge clk);
    check("enable in reset", 32'(enable), 0);
    rst_ni = 1'b1;
    check("enable after reset", 32'(enable), 0);

    // Accesses held through a reset complete from the first cycle after it
    $display("lgm_csr_tb: accesses held through a reset");
    apb_across_reset(1'b1, 12'h008, 32'h1, 32'h0, 1'b0);
    check("enable after a write across reset", 32'(enable), 1);
    apb_across_reset(1'b0, 12'h008, 32'h0, 32'h0, 1'b0);
    check("enable after a read across reset", 32'(enable), 0);
    apb_across_reset(1'b1, 12'hFFC, 32'h1, 32'h0, 1'b1);
    apb_across_reset(1'b0, 12'hFFC, 32'h0, 32'h0, 1'b1);
    apb_across_reset(1'b0, 12'h000, 32'h0, 32'h4C47_4D31, 1'b0);

    // Setup phase before rst_ni falls, and a read whose first access cycle is before it
    apb_across_reset(1'b1, 12'h008, 32'h1, 32'h0, 1'b0, 1);
    check("enable after a write set up before reset", 32'(enable), 1);
    apb_across_reset(1'b0, 12'h008, 32'h0, 32'h0, 1'b0, 2);
    check("enable after a read begun before reset", 32'(enable), 0);
    apb_across_reset(1'b1, 12'h044, 32'h0000_0155, 32'h0, 1'b0, 1);
    apb_across_reset(1'b0, 12'h044, 32'h0, 32'h0000_0100, 1'b0, 2);
    apb_across_reset(1'b1, 12'h046, 32'h1, 32'h0, 1'b1, 1);
    apb_across_reset(1'b0, 12'h046, 32'h0, 32'h0, 1'b1, 1);
    read_expect(12'h008, 32'h0);
    read_expect(12'h010, 32'h0);
    read_expect(12'h214, 32'h0);
    read_expect(12'h100, 32'h0);
    for (int i = 0; i < NumCfg; i++) read_expect(CfgOffset[i], CfgReset[i]);
    check("ru_written after second reset", 32'(ru_written), 0);

    $display("lgm_csr_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "lgm_csr_tb failed");
    end
  end

endmodule
