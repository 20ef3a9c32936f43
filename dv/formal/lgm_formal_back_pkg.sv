// Back-end property helpers
package lgm_formal_back_pkg;
  import lgm_pkg::*;

  // LLR TUSER fields
  typedef struct packed {
    logic [ToneW-1:0]   tone;
    logic [SymbolW-1:0] symbol;
    logic [TagW-1:0]    tag;
    logic [3:0]         bits;
    logic [3:0]         reason;
    logic [3:0]         mask;
    logic [RuW-1:0]     ru;
  } user_t;

  // Keep the lowest erasure code, else the ill-conditioned mark, as the reason code table says
  function automatic logic [3:0] combine(input logic [3:0] a, input logic [3:0] b);
    if (a >= 4'd2 && b >= 4'd2) return (a < b) ? a : b;
    if (a >= 4'd2) return a;
    if (b >= 4'd2) return b;
    return (a == 4'd1 || b == 4'd1) ? 4'd1 : 4'd0;
  endfunction

  // Give the reason of a weight word, a missing word being an estimate missing
  function automatic logic [3:0] word_reason(input logic [WordW-1:0] word, input logic invalid);
    wword_t fields;
    logic [3:0] reason;
    fields = wword_t'(word);
    reason = (invalid || !fields.valid) ? 4'(ReasonEstMissing) : fields.reason;
    return fields.ill_cond ? combine(reason, 4'(ReasonIllCond)) : reason;
  endfunction

endpackage
