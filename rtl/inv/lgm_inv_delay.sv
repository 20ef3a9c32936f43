// Pipeline delay line
module lgm_inv_delay #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (DEPTH == 0) begin : g_wire
    assign q_o = d_i;
  end else if (DEPTH == 1) begin : g_single
    always_ff @(posedge clk) begin
      q_o <= d_i;
    end
  end else begin : g_stages
    // Keep the stages in one packed vector, so synthesis never infers a memory
    logic [DEPTH*WIDTH-1:0] stage_q;

    // Shift one stage per clock
    always_ff @(posedge clk) begin
      stage_q <= {stage_q[(DEPTH-1)*WIDTH-1:0], d_i};
    end

    assign q_o = stage_q[DEPTH*WIDTH-1-:WIDTH];
  end

endmodule
