// Unit checker binds for top-level runs

bind lgm_fifo lgm_fifo_checker #(.DEPTH(DEPTH)) u_fifo_checker (.*);

bind lgm_ingest lgm_ingest_checker #(.WRITE_LATENCY(WRITE_LATENCY)) u_ingest_checker (.*);

bind lgm_gram lgm_gram_checker u_gram_checker (.*);

bind lgm_track lgm_track_checker u_track_checker (.*);

// Bind the residual checker from the verdict, whose reset gates it before the first edge
bind lgm_track_verdict lgm_track_residual_checker u_residual_checker (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .stage_valid_i (u_residual.stage_valid_i),
    .ref_cut_v1    (u_residual.ref_cut_v1),
    .new_cut_v1    (u_residual.new_cut_v1),
    .corr_re_cut_v1(u_residual.corr_re_cut_v1),
    .corr_im_cut_v1(u_residual.corr_im_cut_v1),
    .residual_hi_v6(u_residual.residual_hi_v6),
    .residual_lo_v6(u_residual.residual_lo_v6)
);

// Bind the cell checker from the verdict as well
bind lgm_track_verdict lgm_track_cells_checker #(
    .NUM_STREAMS(NUM_STREAMS)
) u_cells_checker (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .cut_valid_i (u_cells.stage_valid_i[1]),
    .cut_v2      (u_cells.cut_v2),
    .corr_re_i   (corr_re_i),
    .corr_im_i   (corr_im_i),
    .ref_energy_i(ref_energy_i),
    .cell_sums_i (cell_sums_i)
);

bind lgm_inv4 lgm_inv_sub_checks #(.NUM_STREAMS(NUM_STREAMS)) u_sub_checks (.*);

bind lgm_wgen lgm_wgen_checker u_wgen_checker (
    .clk                 (clk),
    .rst_ni              (rst_ni),
    .soft_reset_i        (soft_reset_i),
    .inv_wgen_valid_i    (inv_wgen_valid_i),
    .join_ok             (join_ok),
    .orphan              (orphan),
    .out_blank           (slot_out.blank),
    .out_active          (slot_out.active),
    .wgen_wbuf_wr_valid_o(wgen_wbuf_wr_valid_o),
    .wgen_wbuf_wr_data_o (wgen_wbuf_wr_data_o)
);
