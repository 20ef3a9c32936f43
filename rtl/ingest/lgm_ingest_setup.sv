// Whitening setup
module lgm_ingest_setup
  import lgm_pkg::*;
  import lgm_front_pkg::*;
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
  localparam int unsigned LowW = NoiseLinW / 2;
  localparam int unsigned Stages = 7;

  // Candidate for the reference chain
  typedef struct packed {
    logic [NoiseLinW-1:0]      lin;
    logic [NoiseExponentW-1:0] exponent;
    logic [RomW-1:0]           sqrt_m;
  } candidate_t;

  // Compare high parts, left < right
  function automatic logic less(input logic [NoiseLinW-LowW-1:0] left_high,
                                input logic [NoiseLinW-LowW-1:0] right_high, input logic low_less);
    return (left_high < right_high) || ((left_high == right_high) && low_less);
  endfunction

  noise_var_t                                      floor_eff;
  logic       [ NoiseLinW-1:0]                     floor_lin;

  logic       [      Stages:1]                     valid_q;

  logic       [NUM_CHAINS-1:0]                     active_q1;
  noise_var_t [NUM_CHAINS-1:0]                     noise_q1;
  logic       [NUM_CHAINS-1:0][     NoiseLinW-1:0] noise_lin_q1;
  noise_var_t                                      floor_eff_q1;
  logic       [ NoiseLinW-1:0]                     floor_lin_q1;

  logic       [NUM_CHAINS-1:0]                     active_q2;
  noise_var_t [NUM_CHAINS-1:0]                     noise_q2;
  logic       [NUM_CHAINS-1:0][     NoiseLinW-1:0] noise_lin_q2;
  logic       [NUM_CHAINS-1:0]                     below_low_q2;
  noise_var_t                                      floor_eff_q2;
  logic       [ NoiseLinW-1:0]                     floor_lin_q2;

  logic       [NUM_CHAINS-1:0]                     active_q3;
  noise_var_t [NUM_CHAINS-1:0]                     eff_q3;
  logic       [NUM_CHAINS-1:0][     NoiseLinW-1:0] lin_q3;
  logic       [ NoiseLinW-1:0]                     floor_lin_q3;

  logic       [NUM_CHAINS-1:0][          RomW-1:0] rom_sqrt;
  logic       [NUM_CHAINS-1:0][          RomW-1:0] rom_rsqrt;
  candidate_t [NUM_CHAINS-1:0]                     leaf;

  candidate_t [NUM_CHAINS-1:0]                     leaf_q4;
  logic       [NUM_CHAINS-1:0][    NUM_CHAINS-1:0] low_less_q4;
  logic       [NUM_CHAINS-1:0]                     active_q4;
  noise_var_t [NUM_CHAINS-1:0]                     eff_q4;
  logic       [NUM_CHAINS-1:0][     NoiseLinW-1:0] lin_q4;
  logic       [NUM_CHAINS-1:0][          RomW-1:0] rsqrt_q4;
  logic       [ NoiseLinW-1:0]                     floor_lin_q4;

  candidate_t                                      ref_pick;
  logic       [      RomW-1:0]                     ref_sqrt_q5;
  logic       [           3:0]                     ref_exp_q5;
  logic       [ NoiseLinW-1:0]                     s_ref_q5;
  logic       [NUM_CHAINS-1:0]                     active_q5;
  noise_var_t [NUM_CHAINS-1:0]                     eff_q5;
  logic       [NUM_CHAINS-1:0][     NoiseLinW-1:0] lin_q5;
  logic       [NUM_CHAINS-1:0][          RomW-1:0] rsqrt_q5;

  logic       [NUM_CHAINS-1:0][      ProductW-1:0] product_q6;
  logic       [NUM_CHAINS-1:0][        ShiftW-1:0] shift_q6;
  logic       [NUM_CHAINS-1:0]                     equal_low_q6;
  logic       [NUM_CHAINS-1:0][NoiseLinW-LowW-1:0] lin_high_q6;
  logic       [NUM_CHAINS-1:0]                     active_q6;
  noise_var_t [NUM_CHAINS-1:0]                     eff_q6;
  logic       [ NoiseLinW-1:0]                     s_ref_q6;

  logic       [NUM_CHAINS-1:0][        ShiftW-1:0] shift_floor;
  logic       [NUM_CHAINS-1:0][      ProductW-1:0] product_half;
  logic       [NUM_CHAINS-1:0][      ProductW-1:0] product_round;
  logic       [NUM_CHAINS-1:0]                     equal;
  logic       [NUM_CHAINS-1:0][        ScaleW-1:0] scale_next;

  logic       [NUM_CHAINS-1:0][        ScaleW-1:0] scale_q7;
  noise_var_t [NUM_CHAINS-1:0]                     eff_q7;
  logic       [ NoiseLinW-1:0]                     s_ref_q7;

  // Raise a zero floor
  always_comb begin
    floor_eff = noise_floor_i;
    if (noise_floor_i.mantissa == '0) begin
      floor_eff.mantissa = NoiseMantissaW'(1);
      floor_eff.exponent = NoiseExponentW'(15);
    end
    floor_lin = noise_lin(floor_eff);
  end

  // Track valid stages
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (soft_reset_i) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], start_i};
  end

  // Convert the variances
  always_ff @(posedge clk) begin
    if (start_i) begin
      floor_eff_q1 <= floor_eff;
      floor_lin_q1 <= floor_lin;
      for (int r = 0; r < NUM_CHAINS; r++) begin
        active_q1[r]    <= chain_mask_i[r];
        noise_q1[r]     <= noise_var_i[r];
        noise_lin_q1[r] <= noise_lin(noise_var_i[r]);
      end
    end
  end

  // Compare low parts with floor
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      floor_eff_q2 <= floor_eff_q1;
      floor_lin_q2 <= floor_lin_q1;
      active_q2    <= active_q1;
      noise_q2     <= noise_q1;
      noise_lin_q2 <= noise_lin_q1;
      for (int r = 0; r < NUM_CHAINS; r++) begin
        below_low_q2[r] <= noise_lin_q1[r][LowW-1:0] < floor_lin_q1[LowW-1:0];
      end
    end
  end

  // Apply the floor per chain
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      floor_lin_q3 <= floor_lin_q2;
      active_q3    <= active_q2;
      for (int r = 0; r < NUM_CHAINS; r++) begin
        if (!less(
                noise_lin_q2[r][NoiseLinW-1:LowW], floor_lin_q2[NoiseLinW-1:LowW], below_low_q2[r]
            )) begin
          eff_q3[r] <= noise_q2[r];
          lin_q3[r] <= noise_lin_q2[r];
        end else begin
          eff_q3[r] <= floor_eff_q2;
          lin_q3[r] <= floor_lin_q2;
        end
      end
    end
  end

  // Look up the scale tables
  for (genvar r = 0; r < NUM_CHAINS; r++) begin : g_rom
    lgm_ingest_scale_rom u_rom (
        .mantissa_i(eff_q3[r].mantissa),
        .sqrt_o    (rom_sqrt[r]),
        .rsqrt_o   (rom_rsqrt[r])
    );

    assign leaf[r].lin      = active_q3[r] ? lin_q3[r] : LinNone;
    assign leaf[r].exponent = eff_q3[r].exponent;
    assign leaf[r].sqrt_m   = rom_sqrt[r];
  end

  // Compare low parts pairwise
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int i = 0; i < NUM_CHAINS; i++) begin
        for (int j = 0; j < NUM_CHAINS; j++) begin
          low_less_q4[i][j] <= (i != j) && (leaf[i].lin[LowW-1:0] < leaf[j].lin[LowW-1:0]);
        end
      end
      leaf_q4      <= leaf;
      active_q4    <= active_q3;
      eff_q4       <= eff_q3;
      lin_q4       <= lin_q3;
      rsqrt_q4     <= rom_rsqrt;
      floor_lin_q4 <= floor_lin_q3;
    end
  end

  // Pick the reference chain
  // Among equal variances the lowest chain wins.
  always_comb begin
    logic [NUM_CHAINS-1:0][NoiseLinW-LowW-1:0] high;
    logic wins;
    logic found;
    for (int r = 0; r < NUM_CHAINS; r++) high[r] = leaf_q4[r].lin[NoiseLinW-1:LowW];
    ref_pick = leaf_q4[0];
    found    = 1'b0;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      wins = 1'b1;
      for (int j = 0; j < NUM_CHAINS; j++) begin
        if (j < i && !less(high[i], high[j], low_less_q4[i][j])) wins = 1'b0;
        if (j > i && less(high[j], high[i], low_less_q4[j][i])) wins = 1'b0;
      end
      if (wins && !found) begin
        ref_pick = leaf_q4[i];
        found    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      ref_sqrt_q5 <= ref_pick.sqrt_m;
      ref_exp_q5  <= ref_pick.exponent;
      s_ref_q5    <= (active_q4 != '0) ? ref_pick.lin : floor_lin_q4;
      active_q5   <= active_q4;
      eff_q5      <= eff_q4;
      lin_q5      <= lin_q4;
      rsqrt_q5    <= rsqrt_q4;
    end
  end

  // Multiply the table values
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int r = 0; r < NUM_CHAINS; r++) begin
        product_q6[r]   <= ProductW'(ref_sqrt_q5) * ProductW'(rsqrt_q5[r]);
        shift_q6[r]     <= ShiftW'(12) + ShiftW'(ref_exp_q5) - ShiftW'(eff_q5[r].exponent);
        equal_low_q6[r] <= lin_q5[r][LowW-1:0] == s_ref_q5[LowW-1:0];
        lin_high_q6[r]  <= lin_q5[r][NoiseLinW-1:LowW];
      end
      active_q6 <= active_q5;
      eff_q6    <= eff_q5;
      s_ref_q6  <= s_ref_q5;
    end
  end

  // Round and clamp to one
  always_comb begin
    for (int r = 0; r < NUM_CHAINS; r++) begin
      shift_floor[r]   = ($signed(shift_q6[r]) < 1) ? ShiftW'(1) : shift_q6[r];
      product_half[r]  = product_q6[r] >> (shift_floor[r] - ShiftW'(1));
      product_round[r] = (product_half[r] + ProductW'(1)) >> 1;
      equal[r]         = equal_low_q6[r] && (lin_high_q6[r] == s_ref_q6[NoiseLinW-1:LowW]);
      if (!active_q6[r]) scale_next[r] = '0;
      else if (equal[r] || product_round[r] >= ProductW'(ScaleOne)) scale_next[r] = ScaleOne;
      else scale_next[r] = ScaleW'(product_round[r]);
    end
  end

  // Register the outputs
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int r = 0; r < NUM_CHAINS; r++) begin
        eff_q7[r] <= active_q6[r] ? eff_q6[r] : '0;
      end
      scale_q7 <= scale_next;
      s_ref_q7 <= s_ref_q6;
    end
  end

  assign done_o  = valid_q[Stages];
  assign s_ref_o = s_ref_q7;

  // Drive the built chains
  for (genvar r = 0; r < MaxChains; r++) begin : g_out
    if (r < NUM_CHAINS) begin : g_built
      assign scale_o[ScaleW*r+:ScaleW] = scale_q7[r];
      assign noise_eff_o[r]            = eff_q7[r];
    end else begin : g_absent
      assign scale_o[ScaleW*r+:ScaleW] = '0;
      assign noise_eff_o[r]            = '0;
    end
  end

  // Sink unbuilt chain inputs
  if (NUM_CHAINS < MaxChains) begin : g_unused
    logic unused_chains;
    assign unused_chains = ^{chain_mask_i[MaxChains-1:NUM_CHAINS],
                             noise_var_i[MaxChains-1:NUM_CHAINS]};
  end

endmodule
