// Detector SINR derate
module lgm_track_derate
  import lgm_pkg::*;
  import lgm_track_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 8
) (
    input  logic                                 clk,
    input  logic       [TrackVerdictLatency-3:3] stage_valid_i,
    input  tfloat_t                              corr_sq_v5_i,
    input  tfloat_t                              ref_sq_v5_i,
    input  noise_var_t [          MaxChains-1:0] noise_new_i,
    input  noise_var_t [          MaxChains-1:0] noise_ref_i,
    input  logic       [          MaxChains-1:0] chain_mask_i,
    output derate_t                              derate_v20_o
);

  // Loop format
  // Chain r reaches loop stage n in verdict stage 4 + n + r, one chain per cycle.
  localparam int unsigned Slots = MaxChains;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LoopStages = 9;
  localparam int unsigned RecipStage = 7;
  localparam int unsigned ShiftW = FexpW + 1;
  localparam int unsigned WindowW = PacketDerateW;
  localparam int unsigned AmountW = $clog2(WindowW);
  localparam int unsigned NoiseManW = NoiseMantissaW;
  localparam int unsigned NoiseProdW = ManW + NoiseManW;

  if (TrackVerdictLatency != 4 + LoopStages + Slots) begin : gen_bad_latency
    $error("lgm_track_derate: loop length differs from TrackVerdictLatency");
  end

  // Short noise float
  typedef struct packed {
    logic                    zero;
    logic signed [FexpW-1:0] exponent;
    logic [NoiseManW-1:0]    mantissa;
  } nfloat_t;

  // Convert a noise variance
  function automatic nfloat_t noise_float(input noise_var_t noise);
    nfloat_t result;
    tfloat_t full;
    full = to_float(AccW'(noise.mantissa) << (ManW - NoiseManW),
                    -FexpW'(ManW + 2 * int'(noise.exponent)));
    result.zero = full.zero;
    result.exponent = full.exponent;
    result.mantissa = full.mantissa[ManW-1-:NoiseManW];
    return result;
  endfunction

  // Scale a float by a noise float
  function automatic tprod_t noise_multiply(input tfloat_t a, input nfloat_t b);
    tprod_t result;
    result.zero = a.zero | b.zero;
    result.exponent = a.exponent + b.exponent;
    result.mantissa = {NoiseProdW'(a.mantissa) * NoiseProdW'(b.mantissa), (RawW - NoiseProdW)'(0)};
    return result;
  endfunction

  // Stage enables
  logic [LoopStages:1] loop_valid;
  logic                loop_first;

  for (genvar n = 1; n <= LoopStages; n++) begin : gen_valid
    assign loop_valid[n] = |stage_valid_i[n+Slots+1:n+2];
  end

  assign loop_first = stage_valid_i[LoopStages+2];

  // Pick the chain
  logic [SlotW-1:0] slot;

  always_comb begin
    slot = '0;
    for (int r = 0; r < Slots; r++) begin
      if (stage_valid_i[r+3]) slot = SlotW'(r);
    end
  end

  logic    take_l1;
  nfloat_t noise_new_l1;
  nfloat_t noise_ref_l1;
  logic    slot_built;

  assign slot_built = 32'(slot) < NUM_CHAINS;

  always_ff @(posedge clk) begin
    if (loop_valid[1]) begin
      take_l1      <= slot_built && chain_mask_i[slot];
      noise_new_l1 <= noise_float(noise_new_i[slot]);
      noise_ref_l1 <= noise_float(noise_ref_i[slot]);
    end
  end

  // Scale the variances
  // The 8-bit noise mantissas let each product fit one stage.
  logic   take_l2;
  tprod_t scaled_new_l2;
  tprod_t scaled_ref_l2;

  always_ff @(posedge clk) begin
    if (loop_valid[2]) begin
      take_l2       <= take_l1;
      scaled_new_l2 <= noise_multiply(ref_sq_v5_i, noise_new_l1);
      scaled_ref_l2 <= noise_multiply(corr_sq_v5_i, noise_ref_l1);
    end
  end

  // Normalize t and u
  logic    take_l3;
  tfloat_t scaled_new_l3;
  tfloat_t scaled_ref_l3;

  always_ff @(posedge clk) begin
    if (loop_valid[3]) begin
      take_l3       <= take_l2;
      scaled_new_l3 <= normalize_product(scaled_new_l2);
      scaled_ref_l3 <= normalize_product(scaled_ref_l2);
    end
  end

  // Invert t
  logic [ManW-1:0] recip_l7;

  lgm_recip #(
      .IW   (ManW),
      .OW   (ManW),
      .SEEDW(10)
  ) u_recip (
      .clk(clk),
      .x_i(scaled_new_l3.mantissa),
      .r_o(recip_l7)
  );

  // Carry u and the shift to the reciprocal
  // The excess is s - 27 for the shift s of the ratio, because bits 27 and up are kept.
  logic        [RecipStage:4]             one_q;
  logic        [RecipStage:4]             zero_q;
  logic        [RecipStage:4][  ManW-1:0] ref_man_q;
  logic signed [RecipStage:4][ShiftW-1:0] excess_q;

  always_ff @(posedge clk) begin
    if (loop_valid[4]) begin
      one_q[4]     <= !take_l3 || scaled_new_l3.zero;
      zero_q[4]    <= scaled_ref_l3.zero;
      ref_man_q[4] <= scaled_ref_l3.mantissa;
      excess_q[4]  <= ShiftW'(scaled_new_l3.exponent) - ShiftW'(scaled_ref_l3.exponent);
    end
  end

  for (genvar n = 5; n <= RecipStage; n++) begin : gen_carry
    always_ff @(posedge clk) begin
      if (loop_valid[n]) begin
        one_q[n]     <= one_q[n-1];
        zero_q[n]    <= zero_q[n-1];
        ref_man_q[n] <= ref_man_q[n-1];
        excess_q[n]  <= excess_q[n-1];
      end
    end
  end

  // Form u / t
  logic                      one_l8;
  logic                      zero_l8;
  logic        [WindowW-1:0] window_l8;
  logic        [AmountW-1:0] amount_l8;
  // verilator lint_off UNUSEDSIGNAL
  logic        [   RawW-1:0] ratio;
  logic signed [ ShiftW-1:0] excess;
  // verilator lint_on UNUSEDSIGNAL

  assign ratio  = RawW'(ref_man_q[RecipStage]) * RawW'(recip_l7);
  assign excess = excess_q[RecipStage];

  always_ff @(posedge clk) begin
    if (loop_valid[8]) begin
      one_l8    <= one_q[RecipStage] || (!zero_q[RecipStage] && excess < 0);
      zero_l8   <= !one_q[RecipStage] && (zero_q[RecipStage] || excess >= ShiftW'(WindowW));
      window_l8 <= ratio[RawW-1-:WindowW];
      amount_l8 <= excess[AmountW-1:0];
    end
  end

  // Clip the chain's derate and keep the smallest
  derate_t               chain_derate;
  logic    [WindowW-1:0] shifted;

  assign shifted = window_l8 >> amount_l8;

  always_comb begin
    if (one_l8) chain_derate = PacketDerateOne;
    else if (zero_l8) chain_derate = '0;
    else if (shifted > WindowW'(PacketDerateOne)) chain_derate = PacketDerateOne;
    else chain_derate = derate_t'(shifted);
  end

  always_ff @(posedge clk) begin
    if (loop_valid[9]) begin
      if (loop_first || chain_derate < derate_v20_o) derate_v20_o <= chain_derate;
    end
  end

endmodule
