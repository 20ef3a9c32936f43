// Equalizer job issue
module lgm_seq_issue
  import lgm_pkg::*;
  import lgm_seq_pkg::*;
#(
    parameter int unsigned NUM_RUS = 16
) (
    input logic clk,
    input logic rst_ni,
    input logic soft_reset_i,
    input logic admit_i,
    input issue_t admit_tone_i,
    input ru_table_t [NumContexts-1:0] ctx_tables_i,
    output logic seq_eq_valid_o,
    output eq_job_t seq_eq_job_o
);

  localparam int unsigned EndW = ToneW + 1;
  localparam int unsigned Stages = 3;

  // Tone stages beside the RU lookup
  logic [Stages-1:0] valid_q;
  issue_t tone_q1;
  issue_t tone_q2;
  issue_t tone_q3;

  // RU lookup results
  ru_table_t lookup_table;
  logic [NUM_RUS-1:0] match;
  logic hit;
  logic [RuW-1:0] ru;
  ru_entry_t entry;
  logic hit_q2;
  logic [RuW-1:0] ru_q2;
  ru_entry_t entry_q2;
  logic hit_q3;
  logic [RuW-1:0] ru_q3;
  // Reserved and valid bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  ru_entry_t entry_q3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Job fields
  logic ru_last;
  logic [StreamCountW-1:0] ru_streams;
  logic no_read;

  // Advance the valids
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (soft_reset_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], admit_i};
    end
  end

  // Carry the tone
  always_ff @(posedge clk) begin
    if (admit_i) tone_q1 <= admit_tone_i;
    if (valid_q[0]) tone_q2 <= tone_q1;
    if (valid_q[1]) tone_q3 <= tone_q2;
  end

  // Look the RU up
  // Read the table in the packet's own slot rather than carry a copy, because the snapshot holds
  // while the packet has tones in flight.
  assign lookup_table = ctx_tables_i[tone_q1.entry.slot];

  always_comb begin
    for (int r = 0; r < NUM_RUS; r++) begin
      match[r] = lookup_table[r].valid
          && ({1'b0, tone_q1.entry.tone} >= {1'b0, lookup_table[r].start})
          && ({1'b0, tone_q1.entry.tone}
              <= {1'b0, lookup_table[r].start} + {1'b0, lookup_table[r].length_m1});
    end
  end

  // Pick the first matching entry
  always_comb begin
    hit   = |match;
    ru    = '0;
    entry = '0;
    for (int r = NUM_RUS - 1; r >= 0; r--) begin
      if (match[r]) begin
        ru    = RuW'(r);
        entry = lookup_table[r];
      end
    end
  end

  // Register the lookup
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      hit_q2   <= hit;
      ru_q2    <= ru;
      entry_q2 <= entry;
    end
    if (valid_q[1]) begin
      hit_q3   <= hit_q2;
      ru_q3    <= ru_q2;
      entry_q3 <= entry_q2;
    end
  end

  // Mark the last tone of the RU
  assign ru_last = hit_q3
      && ((EndW'(entry_q3.start) + EndW'(entry_q3.length_m1)) == EndW'(tone_q3.entry.tone));

  // Count the RU's streams
  assign ru_streams = StreamCountW'(entry_q3.streams_m1) + StreamCountW'(1);

  // Zero the samples and rotation of a tone erased before equalization, so it cannot saturate.
  assign no_read = (tone_q3.reason == ReasonDescError) || (tone_q3.reason == ReasonDataIndex)
      || (tone_q3.reason == ReasonEstMissing);

  // Register the equalizer job
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_eq_valid_o <= 1'b0;
    end else if (soft_reset_i) begin
      seq_eq_valid_o <= 1'b0;
    end else begin
      seq_eq_valid_o <= valid_q[Stages-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[Stages-1]) begin
      seq_eq_job_o.last        <= tone_q3.entry.last;
      seq_eq_job_o.sinr_first  <= tone_q3.entry.symbol == '0;
      seq_eq_job_o.ru_last     <= ru_last;
      seq_eq_job_o.pkt_last_ru <= ru_last && (tone_q3.entry.tone == tone_q3.last_ru_end);
      seq_eq_job_o.reason      <= tone_q3.reason;
      seq_eq_job_o.ctx         <= CtxW'(tone_q3.entry.slot);
      seq_eq_job_o.bank        <= tone_q3.bank;
      seq_eq_job_o.ru          <= hit_q3 ? ru_q3 : '0;
      seq_eq_job_o.nstreams    <= hit_q3 ? ru_streams : '0;
      seq_eq_job_o.bits_m1     <= hit_q3 ? entry_q3.bits_m1 : '0;
      seq_eq_job_o.tag         <= tone_q3.entry.tag;
      seq_eq_job_o.symbol      <= tone_q3.entry.symbol;
      seq_eq_job_o.tone        <= tone_q3.entry.tone;
      seq_eq_job_o.phase       <= no_read ? '0 : tone_q3.entry.phase;
      seq_eq_job_o.corr        <= tone_q3.corr;
      seq_eq_job_o.derate      <= tone_q3.derate;
      seq_eq_job_o.y           <= no_read ? '0 : tone_q3.entry.y;
    end
  end

endmodule
