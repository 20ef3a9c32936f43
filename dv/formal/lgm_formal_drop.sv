// Unknown tag drop proof
module lgm_formal_drop
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned DROP_BOUND = 4,
    parameter int unsigned VALIDATION_CYCLES = 4
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic flush_i,
    input logic flush_busy,
    input logic desc_valid_i,
    input logic desc_ready_i,
    input logic [DescDataW-1:0] desc_data_i,
    input logic data_valid_i,
    input logic data_ready_i,
    input logic [TagW-1:0] data_tag_i,
    input logic beat_unknown,
    input logic est_valid_i,
    input logic [TagW-1:0] est_tag_i,
    input logic job_valid_i,
    input logic [TagW-1:0] job_tag_i,
    input logic job_busy,
    input logic [TagW-1:0] job_busy_tag,
    input logic [NumTags-1:0] later_tags_i,
    input logic desc_pending
);

  localparam int unsigned WaitW = $clog2(DROP_BOUND + 1) + 1;

  logic [TagW-1:0] desc_tag;
  logic [VALIDATION_CYCLES-2:0] accepted_q;
  logic [VALIDATION_CYCLES-2:0][TagW-1:0] accepted_tag_q;
  logic data_owed;
  logic [WaitW-1:0] data_wait_q;
  logic est_unknown;
  logic est_owed;
  logic [TagW-1:0] est_tag_q;
  logic [WaitW-1:0] est_wait_q;

  assign desc_tag = desc_data_i[DescTagLsb+:TagW];

  // Keep the tags of the descriptors accepted in the last cycles, which are in validation
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q     <= '0;
      accepted_tag_q <= '0;
    end else begin
      accepted_q     <= {accepted_q[VALIDATION_CYCLES-3:0], desc_valid_i && desc_ready_i};
      accepted_tag_q <= {accepted_tag_q[VALIDATION_CYCLES-3:0], desc_tag};
    end
  end

  function automatic logic in_validation(logic [TagW-1:0] tag);
    in_validation = 1'b0;
    for (int i = 0; i < VALIDATION_CYCLES - 1; i++) begin
      if (accepted_q[i] && (accepted_tag_q[i] == tag)) in_validation = 1'b1;
    end
  endfunction

  // Owe the take of an unknown data beat that no waiting descriptor claims
  assign data_owed = data_valid_i && beat_unknown && !soft_reset_i && !flush_i && !flush_busy
      && !(desc_valid_i && (desc_tag == data_tag_i)) && !in_validation(
      data_tag_i
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) data_wait_q <= '0;
    else if (data_owed && !data_ready_i && (data_wait_q != '1))
      data_wait_q <= data_wait_q + WaitW'(1);
    else data_wait_q <= '0;
  end

  // Owe the release of an estimate beat that no waiting descriptor claims
  // Ingest holds an estimate beat of a tag that is neither its job's nor a later one while the
  // pending flag is high, so the flag must fall while the same beat stays presented. The count
  // restarts when the tag changes.
  assign est_unknown = !(job_valid_i && (job_tag_i == est_tag_i))
      && !(job_busy && (job_busy_tag == est_tag_i)) && !later_tags_i[est_tag_i];
  assign est_owed = est_valid_i && est_unknown && !soft_reset_i && !flush_i && !flush_busy
      && !(desc_valid_i && (desc_tag == est_tag_i)) && !in_validation(
      est_tag_i
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      est_tag_q  <= '0;
      est_wait_q <= '0;
    end else begin
      est_tag_q <= est_tag_i;
      if (!(est_owed && desc_pending)) est_wait_q <= '0;
      else if ((est_wait_q == '0) || (est_tag_i != est_tag_q)) est_wait_q <= WaitW'(1);
      else if (est_wait_q != '1) est_wait_q <= est_wait_q + WaitW'(1);
    end
  end

  // Check that the beats are released within the bound
  always @(posedge clk) begin
    if (rst_ni) drop_data : assert (data_wait_q < WaitW'(DROP_BOUND));
    if (rst_ni) drop_chest : assert (est_wait_q < WaitW'(DROP_BOUND));
  end

endmodule

bind lgm_formal_top lgm_formal_drop u_drop (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .soft_reset_i(soft_reset_i),
    .flush_i     (flush_i),
    .flush_busy  (u_seq.flush_busy_q),
    .desc_valid_i(desc_valid_i),
    .desc_ready_i(s_axis_desc_tready),
    .desc_data_i (desc_data_i),
    .data_valid_i(data_valid_i),
    .data_ready_i(s_axis_data_tready),
    .data_tag_i  (data_tag_i),
    .beat_unknown(u_seq.u_data.beat_unknown),
    .est_valid_i (est_later_i),
    .est_tag_i   (est_tag_i),
    .job_valid_i (seq_ingest_job_valid),
    .job_tag_i   (seq_ingest_job.tag),
    .job_busy    (job_busy_q),
    .job_busy_tag(job_q.tag),
    .later_tags_i(seq_ingest_later_tags),
    .desc_pending(seq_ingest_desc_pending)
);
