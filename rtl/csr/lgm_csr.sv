// lgm_csr
module lgm_csr
  import lgm_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 8,
  parameter int unsigned NUM_STREAMS = 4,
  parameter int unsigned MAX_TONES = 4096,
  parameter int unsigned NUM_RUS = 16,
  parameter int unsigned WBUF_TONES = 4096
) (
  input  logic clk,
  input  logic rst_ni,
  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [ApbDataW-1:0] pwdata_i,
  input  logic [3:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [ApbDataW-1:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,
  output cfg_t csr_seq_cfg_o,
  output ru_table_t [NumRuTables-1:0] csr_seq_ru_tables_o,
  output logic [NumRuTables-1:0][7:0] csr_seq_ru_gen_o,
  output logic csr_all_enable_o,
  output logic csr_all_soft_reset_o,
  output logic csr_seq_flush_o,
  input  status_t seq_csr_status_i,
  input  events_t all_csr_events_i,
  output logic irq_o
);

endmodule
