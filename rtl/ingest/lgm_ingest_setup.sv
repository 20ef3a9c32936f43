// Whitening setup
module lgm_ingest_setup
  import lgm_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              soft_reset_i,
    input  logic                              start_i,
    input  logic       [       MaxChains-1:0] chain_mask_i,
    input  noise_var_t [       MaxChains-1:0] noise_var_i,
    input  noise_var_t                        noise_floor_i,
    output logic                              done_o,
    output logic       [       NoiseLinW-1:0] s_ref_o,
    output logic       [MaxChains*ScaleW-1:0] scale_o,
    output noise_var_t [       MaxChains-1:0] noise_eff_o
);

  localparam int unsigned RomW = 16;
  localparam int unsigned ProductW = 2 * RomW;
  localparam int unsigned ShiftW = 7;
  localparam logic [ScaleW-1:0] ScaleOne = ScaleW'(1) << (ScaleW - 1);
  localparam logic [NoiseLinW-1:0] LinNone = '1;

  // Candidate for the reference chain
  typedef struct packed {
    logic [NoiseLinW-1:0] lin;
    logic [3:0]           exponent;
    logic [RomW-1:0]      sqrt_m;
  } candidate_t;

  // Convert a noise variance to its linear value
  function automatic logic [NoiseLinW-1:0] noise_lin(input noise_var_t noise);
    return NoiseLinW'(noise.mantissa) << (6'd30 - {1'b0, noise.exponent, 1'b0});
  endfunction

  // Keep the lower candidate, the left one on a tie
  function automatic candidate_t pick_lower(input candidate_t left, input candidate_t right);
    return (right.lin < left.lin) ? right : left;
  endfunction

  noise_var_t                                  floor_eff;
  logic       [  NoiseLinW-1:0]                floor_lin;

  logic                                        valid_q1;
  logic       [  MaxChains-1:0]                active_q1;
  noise_var_t [  MaxChains-1:0]                noise_q1;
  logic       [  MaxChains-1:0][NoiseLinW-1:0] noise_lin_q1;
  noise_var_t                                  floor_eff_q1;
  logic       [  NoiseLinW-1:0]                floor_lin_q1;

  logic                                        valid_q2;
  logic       [  MaxChains-1:0]                active_q2;
  noise_var_t [  MaxChains-1:0]                eff_q2;
  logic       [  MaxChains-1:0][NoiseLinW-1:0] lin_q2;
  logic       [  NoiseLinW-1:0]                floor_lin_q2;

  logic       [  MaxChains-1:0][     RomW-1:0] rom_sqrt;
  logic       [  MaxChains-1:0][     RomW-1:0] rom_rsqrt;
  candidate_t [  MaxChains-1:0]                leaf;

  logic                                        valid_q3;
  candidate_t [MaxChains/2-1:0]                node_q3;
  logic       [  MaxChains-1:0]                active_q3;
  noise_var_t [  MaxChains-1:0]                eff_q3;
  logic       [  MaxChains-1:0][NoiseLinW-1:0] lin_q3;
  logic       [  MaxChains-1:0][     RomW-1:0] rsqrt_q3;
  logic       [  NoiseLinW-1:0]                floor_lin_q3;

  logic                                        valid_q4;
  candidate_t [MaxChains/4-1:0]                node_q4;
  logic       [  MaxChains-1:0]                active_q4;
  noise_var_t [  MaxChains-1:0]                eff_q4;
  logic       [  MaxChains-1:0][NoiseLinW-1:0] lin_q4;
  logic       [  MaxChains-1:0][     RomW-1:0] rsqrt_q4;
  logic       [  NoiseLinW-1:0]                floor_lin_q4;

  logic                                        valid_q5;
  candidate_t                                  ref_pick;
  logic       [       RomW-1:0]                ref_sqrt_q5;
  logic       [            3:0]                ref_exp_q5;
  logic       [  NoiseLinW-1:0]                s_ref_q5;
  logic       [  MaxChains-1:0]                active_q5;
  noise_var_t [  MaxChains-1:0]                eff_q5;
  logic       [  MaxChains-1:0][NoiseLinW-1:0] lin_q5;
  logic       [  MaxChains-1:0][     RomW-1:0] rsqrt_q5;

  logic                                        valid_q6;
  logic       [  MaxChains-1:0][ ProductW-1:0] product_q6;
  logic       [  MaxChains-1:0][   ShiftW-1:0] shift_q6;
  logic       [  MaxChains-1:0]                equal_q6;
  logic       [  MaxChains-1:0]                active_q6;
  noise_var_t [  MaxChains-1:0]                eff_q6;
  logic       [  NoiseLinW-1:0]                s_ref_q6;

  logic       [  MaxChains-1:0][   ShiftW-1:0] shift_floor;
  logic       [  MaxChains-1:0][ ProductW-1:0] product_half;
  logic       [  MaxChains-1:0][ ProductW-1:0] product_round;
  logic       [  MaxChains-1:0][   ScaleW-1:0] scale_next;

  logic                                        valid_q7;
  logic       [  MaxChains-1:0][   ScaleW-1:0] scale_q7;
  noise_var_t [  MaxChains-1:0]                eff_q7;
  logic       [  NoiseLinW-1:0]                s_ref_q7;

  // Raise a zero floor to the smallest nonzero variance
  always_comb begin
    floor_eff = noise_floor_i;
    if (noise_floor_i.mantissa == '0) begin
      floor_eff.mantissa = 8'd1;
      floor_eff.exponent = 4'd15;
    end
    floor_lin = noise_lin(floor_eff);
  end

  // Track valid stages
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
      valid_q6 <= 1'b0;
      valid_q7 <= 1'b0;
    end else if (soft_reset_i) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      valid_q5 <= 1'b0;
      valid_q6 <= 1'b0;
      valid_q7 <= 1'b0;
    end else begin
      valid_q1 <= start_i;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
      valid_q4 <= valid_q3;
      valid_q5 <= valid_q4;
      valid_q6 <= valid_q5;
      valid_q7 <= valid_q6;
    end
  end

  // Convert the variances and the floor
  always_ff @(posedge clk) begin
    if (start_i) begin
      floor_eff_q1 <= floor_eff;
      floor_lin_q1 <= floor_lin;
      for (int r = 0; r < MaxChains; r++) begin
        active_q1[r]    <= chain_mask_i[r] && (r < NUM_CHAINS);
        noise_q1[r]     <= noise_var_i[r];
        noise_lin_q1[r] <= noise_lin(noise_var_i[r]);
      end
    end
  end

  // Apply the floor per chain
  always_ff @(posedge clk) begin
    if (valid_q1) begin
      floor_lin_q2 <= floor_lin_q1;
      active_q2    <= active_q1;
      for (int r = 0; r < MaxChains; r++) begin
        if (noise_lin_q1[r] >= floor_lin_q1) begin
          eff_q2[r] <= noise_q1[r];
          lin_q2[r] <= noise_lin_q1[r];
        end else begin
          eff_q2[r] <= floor_eff_q1;
          lin_q2[r] <= floor_lin_q1;
        end
      end
    end
  end

  // Look up the tables per chain
  for (genvar r = 0; r < MaxChains; r++) begin : g_rom
    lgm_ingest_scale_rom u_rom (
        .mantissa_i(eff_q2[r].mantissa),
        .sqrt_o    (rom_sqrt[r]),
        .rsqrt_o   (rom_rsqrt[r])
    );

    assign leaf[r].lin      = active_q2[r] ? lin_q2[r] : LinNone;
    assign leaf[r].exponent = eff_q2[r].exponent;
    assign leaf[r].sqrt_m   = rom_sqrt[r];
  end

  // Reduce the first level
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      for (int j = 0; j < MaxChains / 2; j++) begin
        node_q3[j] <= pick_lower(leaf[2*j], leaf[2*j+1]);
      end
      active_q3    <= active_q2;
      eff_q3       <= eff_q2;
      lin_q3       <= lin_q2;
      rsqrt_q3     <= rom_rsqrt;
      floor_lin_q3 <= floor_lin_q2;
    end
  end

  // Reduce the second level
  always_ff @(posedge clk) begin
    if (valid_q3) begin
      for (int j = 0; j < MaxChains / 4; j++) begin
        node_q4[j] <= pick_lower(node_q3[2*j], node_q3[2*j+1]);
      end
      active_q4    <= active_q3;
      eff_q4       <= eff_q3;
      lin_q4       <= lin_q3;
      rsqrt_q4     <= rsqrt_q3;
      floor_lin_q4 <= floor_lin_q3;
    end
  end

  // Pick the reference chain
  assign ref_pick = pick_lower(node_q4[0], node_q4[1]);

  always_ff @(posedge clk) begin
    if (valid_q4) begin
      ref_sqrt_q5 <= ref_pick.sqrt_m;
      ref_exp_q5  <= ref_pick.exponent;
      s_ref_q5    <= (active_q4 != '0) ? ref_pick.lin : floor_lin_q4;
      active_q5 <= active_q4;
      eff_q5    <= eff_q4;
      lin_q5    <= lin_q4;
      rsqrt_q5  <= rsqrt_q4;
    end
  end

  // Multiply the table values
  always_ff @(posedge clk) begin
    if (valid_q5) begin
      for (int r = 0; r < MaxChains; r++) begin
        product_q6[r] <= ProductW'(ref_sqrt_q5) * ProductW'(rsqrt_q5[r]);
        shift_q6[r]   <= ShiftW'(12) + ShiftW'(ref_exp_q5) - ShiftW'(eff_q5[r].exponent);
        equal_q6[r]   <= lin_q5[r] == s_ref_q5;
      end
      active_q6 <= active_q5;
      eff_q6    <= eff_q5;
      s_ref_q6  <= s_ref_q5;
    end
  end

  // Round and clamp to one
  always_comb begin
    for (int r = 0; r < MaxChains; r++) begin
      shift_floor[r]   = ($signed(shift_q6[r]) < 1) ? ShiftW'(1) : shift_q6[r];
      product_half[r]  = product_q6[r] >> (shift_floor[r] - ShiftW'(1));
      product_round[r] = (product_half[r] + ProductW'(1)) >> 1;
      if (!active_q6[r]) scale_next[r] = '0;
      else if (equal_q6[r] || product_round[r] >= ProductW'(ScaleOne)) scale_next[r] = ScaleOne;
      else scale_next[r] = ScaleW'(product_round[r]);
    end
  end

  // Register the outputs
  always_ff @(posedge clk) begin
    if (valid_q6) begin
      for (int r = 0; r < MaxChains; r++) begin
        eff_q7[r] <= active_q6[r] ? eff_q6[r] : '0;
      end
      scale_q7 <= scale_next;
      s_ref_q7 <= s_ref_q6;
    end
  end

  assign done_o      = valid_q7;
  assign s_ref_o     = s_ref_q7;
  assign scale_o     = scale_q7;
  assign noise_eff_o = eff_q7;

endmodule
