// Unknown tag drop properties in simulation
module lgm_formal_drop_props
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned DROP_BOUND = 4,
    parameter int unsigned VALIDATION_CYCLES = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic rst_ready_ni,
    input logic soft_reset_i,
    input logic flush_i,
    input logic flush_busy,
    input logic s_axis_desc_tvalid,
    input logic s_axis_desc_tready,
    input logic [DescDataW-1:0] s_axis_desc_tdata,
    input logic s_axis_data_tvalid,
    input logic s_axis_data_tready,
    input logic [DataUserW-1:0] s_axis_data_tuser,
    input logic beat_unknown,
    input logic s_axis_chest_tvalid,
    input logic [ChestUserW-1:0] s_axis_chest_tuser,
    input logic seq_ingest_job_valid_o,
    input logic ingest_seq_job_ready_i,
    input chest_job_t seq_ingest_job_o,
    input logic ingest_seq_done_i,
    input logic [NumTags-1:0] seq_ingest_later_tags_o,
    input logic seq_ingest_desc_pending_o
);

  localparam int unsigned WaitW = 8;

  logic active;
  logic [TagW-1:0] desc_tag;
  logic [TagW-1:0] data_tag;
  logic [TagW-1:0] est_tag;
  logic [VALIDATION_CYCLES-2:0] accepted_q;
  logic [VALIDATION_CYCLES-2:0][TagW-1:0] accepted_tag_q;
  logic intake_free;
  logic data_owed;
  logic job_busy_q;
  logic [TagW-1:0] job_tag_q;
  logic est_unknown;
  logic est_owed;
  logic [TagW-1:0] est_tag_q;
  logic [WaitW-1:0] data_wait_q;
  logic [WaitW-1:0] est_wait_q;

  assign active   = rst_ni && rst_ready_ni && !soft_reset_i;
  assign desc_tag = s_axis_desc_tdata[DescTagLsb+:TagW];
  assign data_tag = s_axis_data_tuser[DataTagLsb+:TagW];
  assign est_tag  = s_axis_chest_tuser[ToneW+:TagW];

  // Keep the tags of the descriptors accepted in the last cycles, which are in validation
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q     <= '0;
      accepted_tag_q <= '0;
    end else begin
      accepted_q <= {accepted_q[VALIDATION_CYCLES-3:0], s_axis_desc_tvalid && s_axis_desc_tready};
      accepted_tag_q <= {accepted_tag_q[VALIDATION_CYCLES-3:0], desc_tag};
    end
  end

  function automatic logic in_validation(logic [TagW-1:0] tag);
    in_validation = 1'b0;
    for (int i = 0; i < VALIDATION_CYCLES - 1; i++) begin
      if (accepted_q[i] && (accepted_tag_q[i] == tag)) in_validation = 1'b1;
    end
  endfunction

  // Follow the estimate job in ingest
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= 1'b0;
      job_tag_q  <= '0;
    end else if (soft_reset_i) begin
      job_busy_q <= 1'b0;
    end else if (seq_ingest_job_valid_o && ingest_seq_job_ready_i) begin
      job_busy_q <= 1'b1;
      job_tag_q  <= seq_ingest_job_o.tag;
    end else if (ingest_seq_done_i) begin
      job_busy_q <= 1'b0;
    end
  end

  assign est_unknown = !(seq_ingest_job_valid_o && (seq_ingest_job_o.tag == est_tag))
      && !(job_busy_q && (job_tag_q == est_tag)) && !seq_ingest_later_tags_o[est_tag];

  // Owe the take of an unknown beat that no waiting descriptor claims
  assign intake_free = active && !flush_i && !flush_busy;
  assign data_owed = intake_free && s_axis_data_tvalid && beat_unknown
      && !(s_axis_desc_tvalid && (desc_tag == data_tag)) && !in_validation(
      data_tag
  );
  assign est_owed = intake_free && s_axis_chest_tvalid && est_unknown
      && !(s_axis_desc_tvalid && (desc_tag == est_tag)) && !in_validation(
      est_tag
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q <= '0;
      est_tag_q   <= '0;
      est_wait_q  <= '0;
    end else begin
      if (data_owed && !s_axis_data_tready && (data_wait_q != '1))
        data_wait_q <= data_wait_q + WaitW'(1);
      else data_wait_q <= '0;
      est_tag_q <= est_tag;
      if (!(est_owed && seq_ingest_desc_pending_o)) est_wait_q <= '0;
      else if ((est_wait_q == '0) || (est_tag != est_tag_q)) est_wait_q <= WaitW'(1);
      else if (est_wait_q != '1) est_wait_q <= est_wait_q + WaitW'(1);
    end
  end

  drop_data :
  assert property (@(posedge clk) disable iff (!rst_ni) data_wait_q < WaitW'(DROP_BOUND))
  else
    $error(
        "lgm_formal_drop_props: unknown data beat tag %0d held %0d cycles", data_tag, data_wait_q
    );

  drop_chest :
  assert property (@(posedge clk) disable iff (!rst_ni) est_wait_q < WaitW'(DROP_BOUND))
  else
    $error("lgm_formal_drop_props: estimate tag %0d held pending %0d cycles", est_tag, est_wait_q);

endmodule

bind lgm_seq lgm_formal_drop_props u_lgm_formal_drop_props (
    .clk                      (clk),
    .rst_ni                   (rst_ni),
    .rst_ready_ni             (rst_ready_ni),
    .soft_reset_i             (soft_reset_i),
    .flush_i                  (flush_i),
    .flush_busy               (flush_busy_q),
    .s_axis_desc_tvalid       (s_axis_desc_tvalid),
    .s_axis_desc_tready       (s_axis_desc_tready),
    .s_axis_desc_tdata        (s_axis_desc_tdata),
    .s_axis_data_tvalid       (s_axis_data_tvalid),
    .s_axis_data_tready       (s_axis_data_tready),
    .s_axis_data_tuser        (s_axis_data_tuser),
    .beat_unknown             (u_data.beat_unknown),
    .s_axis_chest_tvalid      (s_axis_chest_tvalid),
    .s_axis_chest_tuser       (s_axis_chest_tuser),
    .seq_ingest_job_valid_o   (seq_ingest_job_valid_o),
    .ingest_seq_job_ready_i   (ingest_seq_job_ready_i),
    .seq_ingest_job_o         (seq_ingest_job_o),
    .ingest_seq_done_i        (ingest_seq_done_i),
    .seq_ingest_later_tags_o  (seq_ingest_later_tags_o),
    .seq_ingest_desc_pending_o(seq_ingest_desc_pending_o)
);
