// Reset synchronizer
module lgm_rst_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

endmodule
