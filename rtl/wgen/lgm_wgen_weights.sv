// Weight product and quantization
module lgm_wgen_weights
  import lgm_pkg::*;
  import lgm_wgen_pkg::*;
#(
    parameter int unsigned NUM_CHAINS  = 8,
    parameter int unsigned NUM_STREAMS = 4
) (
    input  logic                                                   clk,
    input  cplx24_t     [          MaxStreams-1:0][MaxStreams-1:0] r_q1_i,
    input  cplx16_t     [           MaxChains-1:0][MaxStreams-1:0] h_q1_i,
    input  logic signed [               WExpW-1:0]                 exp_base_q1_i,
    output cplxw_t      [MaxStreams*MaxChains-1:0]                 w_q9_o,
    output logic signed [                ExpW-1:0]                 exponent_q9_o,
    output logic                                                   exp_sat_q9_o,
    output logic        [          MaxStreams-1:0][ RowShiftW-1:0] row_shift_q9_o
);

  localparam int unsigned NumParts = 2 * MaxStreams * MaxChains;
  localparam int unsigned NumGroups = 8;
  localparam int unsigned GroupSize = NumParts / NumGroups;
  localparam int unsigned GroupsPerStream = NumGroups / MaxStreams;
  localparam int unsigned ShiftW = WeightW + 1;
  localparam int signed WeightMax = 2 ** (WeightW - 1) - 1;
  localparam int signed ExpMax = 2 ** (ExpW - 1) - 1;
  localparam int signed ExpMin = -(2 ** (ExpW - 1));

  // Scale the largest part of each row to 14 significant bits
  localparam int signed ScaleBase = GSumW - WeightW;
  localparam int unsigned ShiftAmountW = SignCountW + 1;
  localparam int unsigned CompareW = SignCountW + 1;

  // A part just below -1/2 that would round onto -1/2 is rounded down instead.
  localparam int signed HalfBelow = -(2 ** (ShiftW - 2)) - 1;
  localparam int signed HalfBelowWeight = -(2 ** (WeightW - 2)) - 1;

  logic [NumParts-1:0][GSumW-1:0] sum_q6;

  // Sink unbuilt rows
  for (genvar k = 0; k < MaxStreams; k++) begin : g_r_unused
    if (k >= NUM_STREAMS) begin : g_zero
      logic unused_row;

      assign unused_row = ^r_q1_i[k];
    end
  end
  for (genvar r = 0; r < MaxChains; r++) begin : g_h_unused
    if (r >= NUM_CHAINS) begin : g_zero
      logic unused_chain;

      assign unused_chain = ^h_q1_i[r];
    end
  end

  // Form the built weights
  for (genvar k = 0; k < MaxStreams; k++) begin : g_stream
    for (genvar r = 0; r < MaxChains; r++) begin : g_chain
      for (genvar part = 0; part < 2; part++) begin : g_part
        if (k < NUM_STREAMS && r < NUM_CHAINS) begin : g_built
          lgm_wgen_lane #(
              .NUM_STREAMS(NUM_STREAMS),
              .PART       (part)
          ) u_lane (
              .clk     (clk),
              .r_q1_i  (r_q1_i[k]),
              .h_q1_i  (h_q1_i[r]),
              .sum_q6_o(sum_q6[2*(MaxChains*k+r)+part])
          );
        end else begin : g_zero
          assign sum_q6[2*(MaxChains*k+r)+part] = '0;
        end
      end
    end
  end

  logic [NumGroups-1:0][GSumW-2:0] differ_q7;
  logic [NumGroups-1:0]            sign_q7;
  logic [          7:2][WExpW-1:0] exp_base_q;

  // Delay the exponent base
  always_ff @(posedge clk) begin
    exp_base_q[2] <= exp_base_q1_i;
    for (int s = 3; s <= 7; s++) exp_base_q[s] <= exp_base_q[s-1];
  end

  // Merge sign differences by group
  always_ff @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [GSumW-2:0] group_differ;
      logic             group_sign;
      group_differ = '0;
      group_sign   = 1'b0;
      for (int n = GroupSize * g; n < GroupSize * (g + 1); n++) begin
        group_differ |= sum_q6[n][GSumW-2:0] ^ {(GSumW - 1) {sum_q6[n][GSumW-1]}};
        group_sign |= sum_q6[n][GSumW-1];
      end
      differ_q7[g] <= group_differ;
      sign_q7[g]   <= group_sign;
    end
  end

  // Count redundant sign bits
  function automatic logic [SignCountW-1:0] sign_bits(input logic [GSumW-2:0] differ_bits);
    logic [SignCountW-1:0] count;
    count = SignCountW'(GSumW - 1);
    for (int b = 0; b < GSumW - 1; b++) begin
      if (differ_bits[b]) count = SignCountW'(GSumW - 2 - b);
    end
    return count;
  endfunction

  logic [GSumW-2:0] differ;
  logic tone_zero;
  logic [SignCountW-1:0] sign_count;
  logic [MaxStreams-1:0][SignCountW-1:0] stream_count;
  logic [MaxStreams-1:0] stream_far;
  logic [SignCountW-1:0] sign_count_q8;
  logic zero_q8;
  logic [WExpW-1:0] exp_base_q8;
  logic signed [ShiftAmountW-1:0] scale_q8[MaxStreams];
  logic [MaxStreams-1:0][RowShiftW-1:0] row_shift_q8;

  // Merge the groups
  always_comb begin
    differ = '0;
    for (int g = 0; g < NumGroups; g++) differ |= differ_q7[g];
  end

  assign tone_zero  = (differ == '0) && (sign_q7 == '0);
  assign sign_count = sign_bits(differ);

  // Count each stream beside the tone
  // An all-zero stream counts 43, one more than a zero part, as the row shift rule defines it.
  always_comb begin
    for (int k = 0; k < MaxStreams; k++) begin
      logic [GSumW-2:0] stream_differ;
      logic             stream_sign;
      stream_differ = '0;
      stream_sign   = 1'b0;
      for (int g = GroupsPerStream * k; g < GroupsPerStream * (k + 1); g++) begin
        stream_differ |= differ_q7[g];
        stream_sign |= sign_q7[g];
      end
      stream_count[k] = sign_bits(stream_differ);
      if (stream_differ == '0 && !stream_sign) stream_count[k] = SignCountW'(GSumW);
      stream_far[k] = CompareW'(stream_count[k]) >= CompareW'(sign_count) + CompareW'(RowShiftMax);
    end
  end

  // Pick each stream's row shift and scale
  always_ff @(posedge clk) begin
    for (int k = 0; k < MaxStreams; k++) begin
      if (k >= NUM_STREAMS || tone_zero) begin
        row_shift_q8[k] <= '0;
        scale_q8[k]     <= '0;
      end else if (stream_far[k]) begin
        row_shift_q8[k] <= RowShiftW'(RowShiftMax);
        scale_q8[k] <= ShiftAmountW'(ScaleBase - RowShiftMax) - $signed({1'b0, sign_count});
      end else begin
        row_shift_q8[k] <= RowShiftW'(stream_count[k] - sign_count);
        scale_q8[k]     <= ShiftAmountW'(ScaleBase) - $signed({1'b0, stream_count[k]});
      end
    end
  end

  always_ff @(posedge clk) begin
    sign_count_q8 <= sign_count;
    zero_q8       <= tone_zero;
    exp_base_q8   <= exp_base_q[7];
  end

  logic        [MaxStreams-1:0] round_q9;
  logic                         zero_q9;
  logic signed [     WExpW-1:0] exponent;

  assign exponent = $signed(exp_base_q8) - WExpW'($signed({1'b0, sign_count_q8}));

  always_ff @(posedge clk) begin
    for (int k = 0; k < MaxStreams; k++) round_q9[k] <= (scale_q8[k] > 0);
    row_shift_q9_o <= row_shift_q8;
    zero_q9        <= zero_q8;
  end

  // Scale and round
  for (genvar n = 0; n < NumParts; n++) begin : g_scale
    if (n / (2 * MaxChains) < NUM_STREAMS && (n / 2) % MaxChains < NUM_CHAINS) begin : g_built
      localparam int unsigned Stream = n / (2 * MaxChains);

      logic        [  GSumW-1:0] sum_q7;
      logic        [  GSumW-1:0] sum_q8;
      logic        [ ShiftW-1:0] shifted_q9;
      logic signed [   ShiftW:0] rounded;
      logic signed [WeightW-1:0] part;

      // Wait for the scale
      always_ff @(posedge clk) begin
        sum_q7 <= sum_q6[n];
        sum_q8 <= sum_q7;
      end

      // Shift to 15 bits
      always_ff @(posedge clk) begin
        if (scale_q8[Stream] > 0) begin
          shifted_q9 <= ShiftW'($signed(sum_q8) >>> (scale_q8[Stream] - 1));
        end else begin
          shifted_q9 <= ShiftW'($signed(sum_q8) <<< (-scale_q8[Stream]));
        end
      end

      // Round half up
      // A carry to 8192 stays at 8191, and -1/2 is never reached from below.
      always_comb begin
        rounded = ($signed({shifted_q9[ShiftW-1], shifted_q9}) + (ShiftW + 1)'(1)) >>> 1;
        if (zero_q9) part = '0;
        else if (!round_q9[Stream]) part = WeightW'(shifted_q9);
        else if (rounded > (ShiftW + 1)'(WeightMax)) part = WeightW'(WeightMax);
        else if ($signed(shifted_q9) == ShiftW'(HalfBelow)) part = WeightW'(HalfBelowWeight);
        else part = WeightW'(rounded);
      end

      if (n % 2 == 0) begin : g_real
        assign w_q9_o[n/2].i = part;
      end else begin : g_imag
        assign w_q9_o[n/2].q = part;
      end
    end else begin : g_zero
      if (n % 2 == 0) begin : g_real
        assign w_q9_o[n/2].i = '0;
      end else begin : g_imag
        assign w_q9_o[n/2].q = '0;
      end
    end
  end

  // Clip the exponent
  always_ff @(posedge clk) begin
    exp_sat_q9_o <= 1'b0;
    if (zero_q8) begin
      exponent_q9_o <= '0;
    end else if (exponent > WExpW'(ExpMax)) begin
      exponent_q9_o <= ExpW'(ExpMax);
      exp_sat_q9_o  <= 1'b1;
    end else if (exponent < WExpW'(ExpMin)) begin
      exponent_q9_o <= ExpW'(ExpMin);
      exp_sat_q9_o  <= 1'b1;
    end else begin
      exponent_q9_o <= ExpW'(exponent);
    end
  end

endmodule
