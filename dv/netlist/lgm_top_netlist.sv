// Gate-level top for the top-level testbench
module lgm_top
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 2,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned MAX_TONES = 4096,
    parameter int unsigned NUM_RUS = 1,
    parameter int unsigned WBUF_TONES = 4096
) (
    input logic clk,
    input logic rst_ni,

    input  logic                 s_axis_desc_tvalid,
    output logic                 s_axis_desc_tready,
    input  logic [DescDataW-1:0] s_axis_desc_tdata,

    input  logic                  s_axis_chest_tvalid,
    output logic                  s_axis_chest_tready,
    input  logic [ChestDataW-1:0] s_axis_chest_tdata,
    input  logic [ChestUserW-1:0] s_axis_chest_tuser,
    input  logic                  s_axis_chest_tlast,

    input  logic                 s_axis_data_tvalid,
    output logic                 s_axis_data_tready,
    input  logic [DataDataW-1:0] s_axis_data_tdata,
    input  logic [DataUserW-1:0] s_axis_data_tuser,
    input  logic                 s_axis_data_tlast,

    output logic                m_axis_llr_tvalid,
    input  logic                m_axis_llr_tready,
    output logic [LlrDataW-1:0] m_axis_llr_tdata,
    output logic [LlrUserW-1:0] m_axis_llr_tuser,
    output logic                m_axis_llr_tlast,

    output logic                 m_axis_sinr_tvalid,
    input  logic                 m_axis_sinr_tready,
    output logic [SinrDataW-1:0] m_axis_sinr_tdata,
    output logic                 m_axis_sinr_tlast,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output logic irq_o
);

  // Size of the netlist, defined at the head of the netlist copy
`ifdef LGM_NETLIST_small
  localparam int unsigned GateTones = 16;
  localparam int unsigned GateRus = 2;
`else
  localparam int unsigned GateTones = 4096;
  localparam int unsigned GateRus = 1;
`endif

  // Stop a run whose testbench size differs from the netlist size
  // The testbench is built with -Wno-fatal, so a check at elaboration would only warn.
  if (NUM_CHAINS != 2 || NUM_STREAMS != 2 || MAX_TONES != GateTones || NUM_RUS != GateRus ||
      WBUF_TONES != GateTones) begin : g_bad_size
    initial begin
      $fatal(
          1,
          "lgm_top: the netlist is synthesized at 2 chains, 2 streams, %0d tones and NUM_RUS %0d",
          GateTones, GateRus);
    end
  end

  lgm_top_gates u_gates (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .s_axis_desc_tvalid (s_axis_desc_tvalid),
      .s_axis_desc_tready (s_axis_desc_tready),
      .s_axis_desc_tdata  (s_axis_desc_tdata),
      .s_axis_chest_tvalid(s_axis_chest_tvalid),
      .s_axis_chest_tready(s_axis_chest_tready),
      .s_axis_chest_tdata (s_axis_chest_tdata),
      .s_axis_chest_tuser (s_axis_chest_tuser),
      .s_axis_chest_tlast (s_axis_chest_tlast),
      .s_axis_data_tvalid (s_axis_data_tvalid),
      .s_axis_data_tready (s_axis_data_tready),
      .s_axis_data_tdata  (s_axis_data_tdata),
      .s_axis_data_tuser  (s_axis_data_tuser),
      .s_axis_data_tlast  (s_axis_data_tlast),
      .m_axis_llr_tvalid  (m_axis_llr_tvalid),
      .m_axis_llr_tready  (m_axis_llr_tready),
      .m_axis_llr_tdata   (m_axis_llr_tdata),
      .m_axis_llr_tuser   (m_axis_llr_tuser),
      .m_axis_llr_tlast   (m_axis_llr_tlast),
      .m_axis_sinr_tvalid (m_axis_sinr_tvalid),
      .m_axis_sinr_tready (m_axis_sinr_tready),
      .m_axis_sinr_tdata  (m_axis_sinr_tdata),
      .m_axis_sinr_tlast  (m_axis_sinr_tlast),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq_o              (irq_o)
  );

  // Give the testbench components the block reset through a copy of the synchronizer
  logic rst_n;

  lgm_rst_sync u_rst_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Hold the monitor taps idle, because the netlist has no internal nets by these names
  logic                                seq_ingest_job_valid;
  logic                                ingest_seq_job_ready;
  chest_job_t                          seq_ingest_job;
  logic                                wgen_wbuf_wr_valid;
  logic                    [      0:0] wgen_wbuf_wr_bank;
  logic                    [ToneW-1:0] wgen_wbuf_wr_addr;
  wword_t                              wgen_wbuf_wr_data;
  logic                                wgen_wbuf_wr_eoj;
  logic                                wgen_wbuf_wr_dummy;
  logic                                eq_demap_valid;
  lgm_back_pkg::eq_demap_t             eq_demap_tone;
  logic                                csr_all_soft_reset;
  status_t                             seq_csr_status;

  assign seq_ingest_job_valid = 1'b0;
  assign ingest_seq_job_ready = 1'b0;
  assign seq_ingest_job       = '0;
  assign wgen_wbuf_wr_valid   = 1'b0;
  assign wgen_wbuf_wr_bank    = '0;
  assign wgen_wbuf_wr_addr    = '0;
  assign wgen_wbuf_wr_data    = '0;
  assign wgen_wbuf_wr_eoj     = 1'b0;
  assign wgen_wbuf_wr_dummy   = 1'b0;
  assign eq_demap_valid       = 1'b0;
  assign eq_demap_tone        = '0;
  assign csr_all_soft_reset   = 1'b0;
  assign seq_csr_status       = '0;

endmodule
