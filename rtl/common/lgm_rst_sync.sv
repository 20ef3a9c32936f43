// Reset synchronizer
module lgm_rst_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no,
    output logic rst_ready_no
);

  logic [1:0] sync_q;
  logic       ready_sync_q;

  // Assert at once, release after two edges
  (* keep *)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  // Copy the last stage for the ready gates
  // The TREADY and PREADY gates take this copy instead of the reset net of every flop, so
  // their release is a short path. keep on both stages stops synthesis from merging the copy
  // with sync_q[1].
  (* keep *)
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) ready_sync_q <= 1'b0;
    else ready_sync_q <= sync_q[0];
  end

  assign rst_no       = sync_q[1];
  assign rst_ready_no = ready_sync_q;

endmodule
