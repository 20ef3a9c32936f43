// Descriptor snapshots
module lgm_seq_snap
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
(
    input logic clk,
    input logic snap_write_i,
    input logic desc_new_valid_i,
    input logic [SlotW-1:0] tail_slot_i,
    input desc_snap_t snap_new_i,
    input logic [NumMalformed-1:0] desc_malformed_i,
    input logic [ToneW-1:0] desc_new_last_ru_end_i,
    output desc_snap_t [NumContexts-1:0] snap_o
);

  logic desc_new_malformed;
  desc_snap_t [NumContexts-1:0] snap_q;

  assign desc_new_malformed = |desc_malformed_i;

  // Write the snapshot
  // Write the descriptor at acceptance and the validation result when the slot is taken,
  // because the slot stays free in between.
  always_ff @(posedge clk) begin
    for (int s = 0; s < NumContexts; s++) begin
      if (snap_write_i && (tail_slot_i == SlotW'(s))) snap_q[s] <= snap_new_i;
      if (desc_new_valid_i && (tail_slot_i == SlotW'(s))) begin
        snap_q[s].malformed   <= desc_new_malformed;
        snap_q[s].last_ru_end <= desc_new_last_ru_end_i;
      end
    end
  end

  assign snap_o = snap_q;

endmodule
