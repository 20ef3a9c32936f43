// Netlist reset check
`timescale 1ps / 1ps
module lgm_netlist_reset_tb;

  import lgm_regs_pkg::*;

  localparam int unsigned HalfPeriodPs = 938;
  localparam int unsigned SamplePs = 200;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SyncCycles = 2;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned ApbTimeout = 16;
  localparam int unsigned IrqTimeout = 64;
  localparam int unsigned NumControl = 10;
  localparam int unsigned MaxReported = 20;

  // Output widths of lgm_top, repeated here because Icarus reads the netlist without the package
  localparam int unsigned LlrDataW = 384;
  localparam int unsigned LlrUserW = 44;
  localparam int unsigned SinrDataW = 64;
  localparam int unsigned ApbDataW = 32;

  // PARAMS of the small build: 2 chains, 2 streams, 16 tones, 2 RUs, 16 bank tones
  localparam logic [31:0] SmallParams = 32'h0402_0422;
  localparam logic [31:0] FlushDone = 32'h0000_0200;
  localparam logic [11:0] Unmapped = 12'hffc;

  logic clk;
  logic rst_ni;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [ApbDataW-1:0] pwdata;

  logic s_axis_desc_tready;
  logic s_axis_chest_tready;
  logic s_axis_data_tready;
  logic m_axis_llr_tvalid;
  logic m_axis_llr_tlast;
  logic m_axis_sinr_tvalid;
  logic m_axis_sinr_tlast;
  logic pready;
  logic pslverr;
  logic irq_o;

  logic [LlrDataW-1:0] m_axis_llr_tdata;
  logic [LlrUserW-1:0] m_axis_llr_tuser;
  logic [SinrDataW-1:0] m_axis_sinr_tdata;
  logic [ApbDataW-1:0] prdata;

  logic [NumControl-1:0] control;
  logic [4:0] handshake;

  // Monitor phases: 0 before reset, 1 in reset, 2 after reset
  int unsigned phase;
  int unsigned errors;
  int unsigned checked;
  int unsigned reads;

  // Gate-level top, the data inputs held at zero and both sinks ready
  lgm_top dut (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .s_axis_desc_tvalid (1'b0),
      .s_axis_desc_tready (s_axis_desc_tready),
      .s_axis_desc_tdata  ('0),
      .s_axis_chest_tvalid(1'b0),
      .s_axis_chest_tready(s_axis_chest_tready),
      .s_axis_chest_tdata ('0),
      .s_axis_chest_tuser ('0),
      .s_axis_chest_tlast (1'b0),
      .s_axis_data_tvalid (1'b0),
      .s_axis_data_tready (s_axis_data_tready),
      .s_axis_data_tdata  ('0),
      .s_axis_data_tuser  ('0),
      .s_axis_data_tlast  (1'b0),
      .m_axis_llr_tvalid  (m_axis_llr_tvalid),
      .m_axis_llr_tready  (1'b1),
      .m_axis_llr_tdata   (m_axis_llr_tdata),
      .m_axis_llr_tuser   (m_axis_llr_tuser),
      .m_axis_llr_tlast   (m_axis_llr_tlast),
      .m_axis_sinr_tvalid (m_axis_sinr_tvalid),
      .m_axis_sinr_tready (1'b1),
      .m_axis_sinr_tdata  (m_axis_sinr_tdata),
      .m_axis_sinr_tlast  (m_axis_sinr_tlast),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (4'hf),
      .pprot              (3'd0),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq_o              (irq_o)
  );

  // Probe cells of the flop and macro kinds in the netlist, to show that the models start from X
  logic probe_dff_q;
  logic probe_dff_reset_qn;
  logic [255:0] probe_ram_rd;
  logic [63:0] probe_regfile_128_rd;
  logic [63:0] probe_regfile_64_rd;

  DFFHQx4_ASAP7_75t_R u_probe_dff (
      .Q  (probe_dff_q),
      .D  (1'b0),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_probe_dff_reset (
      .QN    (probe_dff_reset_qn),
      .D     (1'b0),
      .RESETN(1'b1),
      .SETN  (1'b1),
      .CLK   (clk)
  );

  fakeram7_64x256 u_probe_ram (
      .clk    (clk),
      .ce_in  (1'b0),
      .we_in  (1'b0),
      .addr_in('0),
      .wd_in  ('0),
      .rd_out (probe_ram_rd)
  );

  fakeregfile_128x64 u_probe_regfile_128 (
      .wclk     (clk),
      .wen_in   (1'b0),
      .waddr_in ('0),
      .wdata_in ('0),
      .wmask_in ('0),
      .rclk     (clk),
      .ren_in   (1'b0),
      .raddr_in ('0),
      .rdata_out(probe_regfile_128_rd)
  );

  fakeregfile_64x64 u_probe_regfile_64 (
      .wclk     (clk),
      .wen_in   (1'b0),
      .waddr_in ('0),
      .wdata_in ('0),
      .wmask_in ('0),
      .rclk     (clk),
      .ren_in   (1'b0),
      .raddr_in ('0),
      .rdata_out(probe_regfile_64_rd)
  );

  assign control = {
    s_axis_desc_tready,
    s_axis_chest_tready,
    s_axis_data_tready,
    m_axis_llr_tvalid,
    m_axis_llr_tlast,
    m_axis_sinr_tvalid,
    m_axis_sinr_tlast,
    pready,
    pslverr,
    irq_o
  };
  assign handshake = {
    s_axis_desc_tready, s_axis_chest_tready, s_axis_data_tready, m_axis_llr_tvalid, m_axis_sinr_tvalid
  };

  // Name a control output by its bit
  function automatic string control_name(input int unsigned bit_index);
    case (bit_index)
      9: return "s_axis_desc_tready";
      8: return "s_axis_chest_tready";
      7: return "s_axis_data_tready";
      6: return "m_axis_llr_tvalid";
      5: return "m_axis_llr_tlast";
      4: return "m_axis_sinr_tvalid";
      3: return "m_axis_sinr_tlast";
      2: return "pready";
      1: return "pslverr";
      default: return "irq_o";
    endcase
  endfunction

  // Return the reset value of a register, 0 for the RU entries, counters and unmapped words
  function automatic logic [31:0] reset_value(input logic [11:0] offset);
    case (offset)
      RegId: return 32'h4c47_4d31;
      RegParams: return SmallParams;
      RegStatus: return 32'h0000_0001;
      RegPivotLimit: return 32'h0000_ac00;
      RegDetFloor: return 32'h0000_2000;
      RegLoadFloor: return 32'h0000_0400;
      RegNoiseFloor: return 32'h0000_0f01;
      RegCorrThresh: return 32'h0000_e666;
      RegGainWindow: return 32'h2000_0800;
      RegSnrWindow: return 32'h0000_2000;
      RegSinrClamp: return 32'h0c80_0200;
      RegIllDerate: return 32'h0000_0040;
      RegLlrScale: return 32'h0000_0100;
      RegDataTimeout: return 32'h0000_2000;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // Count one failed check and report the first few
  task automatic fail(input string message);
    errors++;
    if (errors <= MaxReported) $display("netlist_reset: %0t ps: %s", $time, message);
  endtask

  // Check every control output in each cycle, and the handshakes while the block is in reset
  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  always @(negedge clk) begin
    #(SamplePs);
    if (phase > 0) begin
      checked++;
      for (int b = 0; b < NumControl; b++) begin
        if (control[b] !== 1'b0 && control[b] !== 1'b1) begin
          fail($sformatf("%s is %b %s", control_name(b), control[b],
                         phase == 1 ? "in reset" : "after reset"));
        end
      end
      if (phase == 1 && handshake !== 5'b0) begin
        fail($sformatf("TREADY or TVALID high in reset: %b", handshake));
      end
      if (phase == 1 && (pready !== 1'b0 || pslverr !== 1'b0)) begin
        fail($sformatf("PREADY %b PSLVERR %b in reset", pready, pslverr));
      end
    end
  end

  // Run one APB access and return the read data and error
  task automatic apb_access(input logic write, input logic [11:0] offset, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    int unsigned waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = offset;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      #(SamplePs);
      if (pready === 1'b1) break;
      waited++;
      if (waited == ApbTimeout) begin
        fail($sformatf("APB access to 0x%03h never completed", offset));
        break;
      end
      @(negedge clk);
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // Read one register and compare it with its expected value
  task automatic apb_check(input logic [11:0] offset, input logic [31:0] expected);
    logic [31:0] read_data;
    logic error;
    apb_access(1'b0, offset, '0, read_data, error);
    reads++;
    if (^read_data === 1'bx || error === 1'bx) begin
      fail($sformatf("read of 0x%03h returns %h, pslverr %b", offset, read_data, error));
    end else if (read_data !== (error ? 32'h0 : expected)) begin
      fail($sformatf("read of 0x%03h returns %h, expected %h", offset, read_data,
                     error ? 32'h0 : expected));
    end
  endtask

  task automatic apb_write(input logic [11:0] offset, input logic [31:0] data);
    logic [31:0] read_data;
    logic error;
    apb_access(1'b1, offset, data, read_data, error);
    if (error !== 1'b0) fail($sformatf("write of 0x%03h ends with pslverr %b", offset, error));
  endtask

  // Wait for irq_o to reach a level
  task automatic wait_irq(input logic level);
    int unsigned waited;
    waited = 0;
    while (irq_o !== level && waited < IrqTimeout) begin
      @(negedge clk);
      #(SamplePs);
      waited++;
    end
    if (irq_o !== level) fail($sformatf("irq_o is %b, not %b, %0d cycles on", irq_o, level, waited));
  endtask

  initial begin
    logic [NumControl-1:0] start_control;

    phase   = 0;
    errors  = 0;
    checked = 0;
    reads   = 0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;

    // Check that the cell and macro models start from X
    rst_ni  = 1'bx;
    #1;
    if (probe_dff_q !== 1'bx || probe_dff_reset_qn !== 1'bx) begin
      fail($sformatf("flop models start known: DFFHQx4 %b, DFFASRHQNx1 %b", probe_dff_q,
                     probe_dff_reset_qn));
    end
    if (probe_ram_rd !== {256{1'bx}} || probe_regfile_128_rd !== {64{1'bx}} ||
        probe_regfile_64_rd !== {64{1'bx}}) begin
      fail("a macro model starts with a known read output");
    end

    // Show that the netlist starts unknown before reset
    repeat (2) @(negedge clk);
    #(SamplePs);
    start_control = control;
    $display("netlist_reset: control outputs before reset %b", start_control);
    if (^start_control !== 1'bx) fail("every control output is known before reset");

    // Assert the reset between clock edges and hold it, with a write to an unmapped word presented
    @(negedge clk);
    rst_ni = 1'b0;
    phase  = 1;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = Unmapped;
    pwdata = '1;
    $display("netlist_reset: rst_ni low for %0d cycles, a write to 0x%03h held", ResetCycles, Unmapped);
    @(negedge clk);
    penable = 1'b1;
    repeat (ResetCycles - 1) @(negedge clk);

    // Release the reset and wait for the synchronizer
    rst_ni = 1'b1;
    repeat (SyncCycles) @(negedge clk);
    phase = 2;
    $display("netlist_reset: reset released, control outputs %b", control);

    // Expect the held write to complete with PSLVERR in the first cycle out of reset
    #(SamplePs);
    if (pready !== 1'b1 || pslverr !== 1'b1) begin
      fail($sformatf("held write: PREADY %b PSLVERR %b in the first cycle out of reset", pready,
                     pslverr));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;

    // Read every register of the control, counter and RU windows at its reset value
    for (int offset = 0; offset < 'h050; offset += 4) apb_check(12'(offset), reset_value(12'(offset)));
    for (int offset = 'h100; offset < 'h2a0; offset += 4) apb_check(12'(offset), reset_value(12'(offset)));
    apb_check(12'hffc, 32'h0);
    $display("netlist_reset: %0d register reads done", reads);

    // Raise the interrupt through a flush with no packet, then clear it
    apb_write(RegIrqEnable, 32'h0000_1fff);
    apb_write(RegCtrl, 32'h0000_0004);
    wait_irq(1'b1);
    apb_check(RegFlags, FlushDone);
    apb_write(RegFlags, FlushDone);
    wait_irq(1'b0);
    $display("netlist_reset: irq_o raised by FLUSH_DONE and cleared");

    // Enable descriptors, run a soft reset and idle
    apb_write(RegCtrl, 32'h0000_0001);
    apb_write(RegCtrl, 32'h0000_0003);
    repeat (IdleCycles) @(negedge clk);
    apb_check(RegCtrl, 32'h0000_0001);
    apb_check(RegStatus, 32'h0000_0001);
    #(SamplePs + 1);

    $display("netlist_reset: control outputs at the end %b", control);
    if (errors == 0) begin
      $display("netlist_reset: PASS, %0d control outputs known in %0d checked cycles, %0d reads",
               NumControl, checked, reads);
    end else begin
      $display("netlist_reset: FAIL, %0d errors in %0d checked cycles", errors, checked);
    end
    $finish;
  end

endmodule
