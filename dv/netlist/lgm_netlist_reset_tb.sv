// Netlist reset check
`timescale 1ps / 1ps
module lgm_netlist_reset_tb;

  localparam int unsigned HalfPeriodPs = 938;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SyncCycles = 2;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned NumControl = 10;

  // Output widths of lgm_top, repeated here because Icarus reads the netlist without the package
  localparam int unsigned LlrDataW = 384;
  localparam int unsigned LlrUserW = 44;
  localparam int unsigned SinrDataW = 64;
  localparam int unsigned ApbDataW = 32;

  logic clk;
  logic rst_ni;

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
  int unsigned errors;
  int unsigned checked;

  // Gate-level top, every input held at zero except the sink ready inputs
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
      .psel               (1'b0),
      .penable            (1'b0),
      .pwrite             (1'b0),
      .paddr              ('0),
      .pwdata             ('0),
      .pstrb              (4'd0),
      .pprot              (3'd0),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq_o              (irq_o)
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

  // Report every unknown control output of this cycle
  task automatic check_known(input string phase, input int unsigned cycle);
    checked++;
    for (int b = 0; b < NumControl; b++) begin
      if (control[b] !== 1'b0 && control[b] !== 1'b1) begin
        errors++;
        if (errors <= 20) begin
          $display("netlist_reset: %s cycle %0d: %s is %b", phase, cycle, control_name(b),
                   control[b]);
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  initial begin
    errors  = 0;
    checked = 0;

    // Start from X, then assert the reset
    rst_ni  = 1'bx;
    repeat (2) @(negedge clk);
    $display("netlist_reset: control outputs before reset %b", control);
    rst_ni = 1'b0;
    $display("netlist_reset: rst_ni low for %0d cycles", ResetCycles);

    // Check the outputs while the reset is held
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) check_known("in reset", cycle);
    end

    // Release the reset and check the outputs after the synchronizer
    rst_ni = 1'b1;
    $display("netlist_reset: rst_ni released, checking %0d cycles", CheckCycles);
    for (int cycle = 0; cycle < SyncCycles + CheckCycles; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    $display("netlist_reset: control outputs after reset %b", control);
    if (errors == 0) begin
      $display("netlist_reset: PASS, %0d control outputs known in %0d checked cycles", NumControl,
               checked);
    end else begin
      $display("netlist_reset: FAIL, %0d unknown control output samples in %0d checked cycles",
               errors, checked);
    end
    $finish;
  end

endmodule
