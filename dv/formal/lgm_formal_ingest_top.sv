// Ingest drop proof harness
module lgm_formal_ingest_top
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 2,
    parameter int unsigned NUM_STREAMS = 2,
    parameter int unsigned MAX_TONES = 16,
    parameter int unsigned NUM_RUS = 2,
    parameter int unsigned WRITE_LATENCY = 6,
    parameter int unsigned DROP_BOUND = 4
) (
    input logic clk,
    input logic soft_reset_i,
    input logic chest_valid_i,
    input logic [ChestDataW-1:0] chest_data_i,
    input logic [ToneW-1:0] chest_tone_i,
    input logic [TagW-1:0] chest_tag_i,
    input logic chest_last_i,
    input cfg_t [NumCtxSlots-1:0] ctx_cfg_i,
    input logic job_valid_i,
    input chest_job_t job_i,
    input logic [NumTags-1:0] later_tags_i,
    input logic desc_pending_i,
    input logic flush_i,
    input logic bg_valid_i,
    input bg_job_t bg_job_i,
    input logic bg_abort_i,
    input logic [WordW-1:0] wbuf_rd_data_i,
    input bank_tag_t [NumBanks-1:0] wbuf_tag_i
);

  localparam int unsigned WaitW = $clog2(DROP_BOUND + 1) + 1;

  // Reset for the first cycle only
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Leave every output but the handshakes open
  /* verilator lint_off UNUSEDSIGNAL */
  logic chest_ready;
  logic job_ready;
  logic done;
  chest_status_t status;
  logic bg_ready;
  logic bg_done;
  logic gram_valid;
  lgm_front_pkg::ingest_gram_t gram_tone;
  logic track_valid;
  track_tap_t track_tap;
  logic wr_valid;
  logic [0:0] wr_bank;
  logic [ToneW-1:0] wr_addr;
  hword_t wr_data;
  logic wr_eoj;
  logic rd_valid;
  logic [0:0] rd_bank;
  logic [ToneW-1:0] rd_addr;
  logic tag_valid;
  logic [0:0] tag_bank;
  logic [MaxChains-1:0][ScaleW-1:0] tag_scale;
  noise_var_t [MaxChains-1:0] tag_noise;
  events_t events;
  /* verilator lint_on UNUSEDSIGNAL */

  lgm_ingest #(
      .NUM_CHAINS   (NUM_CHAINS),
      .NUM_STREAMS  (NUM_STREAMS),
      .MAX_TONES    (MAX_TONES),
      .NUM_RUS      (NUM_RUS),
      .WRITE_LATENCY(WRITE_LATENCY)
  ) u_ingest (
      .clk                      (clk),
      .rst_ni                   (rst_ni),
      .rst_ready_ni             (rst_ni),
      .soft_reset_i             (soft_reset_i),
      .s_axis_chest_tvalid      (chest_valid_i),
      .s_axis_chest_tready      (chest_ready),
      .s_axis_chest_tdata       (chest_data_i),
      .s_axis_chest_tuser       ({chest_tag_i, chest_tone_i}),
      .s_axis_chest_tlast       (chest_last_i),
      .seq_all_ctx_cfg_i        (ctx_cfg_i),
      .seq_ingest_job_valid_i   (job_valid_i),
      .ingest_seq_job_ready_o   (job_ready),
      .seq_ingest_job_i         (job_i),
      .seq_ingest_later_tags_i  (later_tags_i),
      .seq_ingest_desc_pending_i(desc_pending_i),
      .seq_ingest_flush_i       (flush_i),
      .ingest_seq_done_o        (done),
      .ingest_seq_status_o      (status),
      .seq_ingest_bg_valid_i    (bg_valid_i),
      .ingest_seq_bg_ready_o    (bg_ready),
      .seq_ingest_bg_job_i      (bg_job_i),
      .seq_ingest_bg_abort_i    (bg_abort_i),
      .ingest_seq_bg_done_o     (bg_done),
      .ingest_gram_valid_o      (gram_valid),
      .ingest_gram_tone_o       (gram_tone),
      .ingest_track_valid_o     (track_valid),
      .ingest_track_tap_o       (track_tap),
      .ingest_wbuf_wr_valid_o   (wr_valid),
      .ingest_wbuf_wr_bank_o    (wr_bank),
      .ingest_wbuf_wr_addr_o    (wr_addr),
      .ingest_wbuf_wr_data_o    (wr_data),
      .ingest_wbuf_wr_eoj_o     (wr_eoj),
      .ingest_wbuf_rd_valid_o   (rd_valid),
      .ingest_wbuf_rd_bank_o    (rd_bank),
      .ingest_wbuf_rd_addr_o    (rd_addr),
      .wbuf_ingest_rd_data_i    (wbuf_rd_data_i),
      .wbuf_ingest_tag_i        (wbuf_tag_i),
      .ingest_wbuf_tag_valid_o  (tag_valid),
      .ingest_wbuf_tag_bank_o   (tag_bank),
      .ingest_wbuf_tag_scale_o  (tag_scale),
      .ingest_wbuf_tag_noise_o  (tag_noise),
      .ingest_events_o          (events)
  );

  // Hold presented beats and jobs until they are taken
  logic chest_wait_q;
  logic [ToneW-1:0] chest_tone_q;
  logic [TagW-1:0] chest_tag_q;
  logic chest_last_q;
  logic job_wait_q;
  chest_job_t job_q;
  logic bg_wait_q;
  bg_job_t bg_job_q;

  always_ff @(posedge clk) begin
    chest_wait_q <= rst_ni && chest_valid_i && !chest_ready;
    chest_tone_q <= chest_tone_i;
    chest_tag_q  <= chest_tag_i;
    chest_last_q <= chest_last_i;
    job_wait_q   <= rst_ni && job_valid_i && !job_ready;
    job_q        <= job_i;
    bg_wait_q    <= rst_ni && bg_valid_i && !bg_ready;
    bg_job_q     <= bg_job_i;
  end

  always @(posedge clk) begin
    if (chest_wait_q) begin
      assume (chest_valid_i && (chest_tone_i == chest_tone_q) && (chest_tag_i == chest_tag_q)
              && (chest_last_i == chest_last_q));
    end
    if (job_wait_q) assume (job_valid_i && (job_i == job_q));
    if (bg_wait_q) assume (bg_valid_i && (bg_job_i == bg_job_q));
  end

  // Follow the job that ingest holds
  logic job_busy_q;
  logic [TagW-1:0] job_tag_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= 1'b0;
      job_tag_q  <= '0;
    end else if (soft_reset_i) begin
      job_busy_q <= 1'b0;
    end else if (job_valid_i && job_ready) begin
      job_busy_q <= 1'b1;
      job_tag_q  <= job_i.tag;
    end else if (done) begin
      job_busy_q <= 1'b0;
    end
  end

  // Owe the take of a beat whose tag ingest does not know while no descriptor is pending
  logic unknown;
  logic owed;
  logic [WaitW-1:0] wait_q;

  assign unknown = !(job_valid_i && (job_i.tag == chest_tag_i))
      && !(job_busy_q && (job_tag_q == chest_tag_i)) && !later_tags_i[chest_tag_i];
  assign owed = chest_valid_i && unknown && !desc_pending_i && !flush_i && !soft_reset_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (owed && !chest_ready && (wait_q != '1)) wait_q <= wait_q + WaitW'(1);
    else wait_q <= '0;
  end

  // Check that the beat is taken within the bound
  always @(posedge clk) begin
    if (rst_ni) drop_ingest : assert (wait_q < WaitW'(DROP_BOUND));
  end

endmodule
