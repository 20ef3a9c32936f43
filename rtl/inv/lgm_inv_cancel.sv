// Cancelled pivot test of the Schur complement
module lgm_inv_cancel
  import lgm_inv_pkg::*;
#(
    parameter int unsigned W = 24
) (
    input  logic                      clk,
    input  logic        [    2*W-1:0] e_diag_i,
    input  logic signed [ExpIntW-1:0] e_exp_i,
    input  logic        [    2*W-1:0] d_diag_i,
    input  logic signed [ExpIntW-1:0] d_exp_i,
    output logic                      cancel_o
);

  // Normalized mantissas lie below 2^(W-2) in magnitude, so a positive one fits in MagW bits
  // and a shift of MagW already clears it
  localparam int unsigned MagW = W - 2;
  localparam int unsigned ShiftW = $clog2(MagW + 1);
  localparam int unsigned GapW = ExpIntW + 1;

  logic signed [GapW-1:0] gap;
  logic up;
  logic [ShiftW-1:0] shift;

  logic [MagW-1:0] shifted_q1[2];
  logic [MagW-1:0] fixed_q1[2];
  logic [1:0] e_pos_q1;
  logic [1:0] d_pos_q1;
  logic up_q1;
  logic [ShiftW-1:0] shift_q1;

  logic [MagW-1:0] scaled[2];
  logic [1:0] below;
  logic [1:0] cancel;

  // Scale E up by 2^CancelShift against D
  assign gap = GapW'(e_exp_i) - GapW'(d_exp_i) + GapW'(CancelShift);
  assign up  = !gap[GapW-1];

  always_comb begin
    if (up) shift = (gap > GapW'(MagW)) ? ShiftW'(MagW) : ShiftW'(gap);
    else shift = (gap < -GapW'(MagW)) ? ShiftW'(MagW) : ShiftW'(-gap);
  end

  // Pick the side to shift, d - 1 for a positive gap and e otherwise, so that a right shift
  // keeps the test exact: e 2^gap < d is e <= (d - 1) >> gap, or e >> -gap < d
  always_ff @(posedge clk) begin
    up_q1    <= up;
    shift_q1 <= shift;
    for (int k = 0; k < 2; k++) begin
      e_pos_q1[k]   <= $signed(e_diag_i[k*W+:W]) > 0;
      d_pos_q1[k]   <= $signed(d_diag_i[k*W+:W]) > 0;
      shifted_q1[k] <= up ? d_diag_i[k*W+:MagW] - MagW'(1) : e_diag_i[k*W+:MagW];
      fixed_q1[k]   <= up ? e_diag_i[k*W+:MagW] : d_diag_i[k*W+:MagW];
    end
  end

  // Compare
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      scaled[k] = shifted_q1[k] >> shift_q1;
      below[k]  = up_q1 ? fixed_q1[k] <= scaled[k] : scaled[k] < fixed_q1[k];
      cancel[k] = d_pos_q1[k] && (!e_pos_q1[k] || below[k]);
    end
  end

  always_ff @(posedge clk) begin
    cancel_o <= |cancel;
  end

endmodule
