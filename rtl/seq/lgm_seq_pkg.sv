// Sequencer internal types
package lgm_seq_pkg;
  import lgm_pkg::*;

  localparam int unsigned SlotW = 2;
  localparam int unsigned CreditW = $clog2(LlrFifoDepth + 1);

  // Data TUSER fields
  localparam int unsigned DataToneLsb = 0;
  localparam int unsigned DataSymbolLsb = 12;
  localparam int unsigned DataTagLsb = 24;
  localparam int unsigned DataCosLsb = 28;
  localparam int unsigned DataSinLsb = 44;

  // Reuse correction of fresh weights, one in complex Q14
  localparam logic [2*SampleW-1:0] CorrOne = {16'sd0, 16'sd16384};

  // One data tone in the input FIFO
  typedef struct packed {
    logic               last;
    logic [SlotW-1:0]   slot;
    logic [3:0]         reason;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [ToneW-1:0]   tone;
    cplx16_t            phase;
    yvec_t              y;
  } data_entry_t;

  // Packet context as snapshotted at descriptor acceptance
  typedef struct packed {
    logic             malformed;
    desc_t            desc;
    ru_table_t        ru_table;
    logic [ToneW-1:0] last_ru_end;
    cfg_t             cfg;
  } ctx_snap_t;

  // Role and bank choice for the next estimate job
  typedef enum logic [2:0] {
    KindWait,
    KindDrop,
    KindCompute,
    KindComputeNext,
    KindStoreNext,
    KindDetect,
    KindDetectNext
  } bind_kind_e;

  // Run state of one packet context
  typedef struct packed {
    logic                  valid;
    logic                  flushed;
    logic                  ru_stale;
    logic                  taken;
    logic                  est_done;
    logic                  est_cut;
    logic [ToneCountW-1:0] est_mark;
    logic                  bound;
    logic                  reads;
    logic                  opener;
    logic                  next_writer;
    logic                  fills_own;
    logic [0:0]            bank;
    logic [0:0]            job_bank;
    cplx16_t               corr;
    logic                  verdict_wait;
    logic                  building;
    logic                  tripped;
    logic                  data_closed;
    logic                  admit_done;
    logic [CreditW-1:0]    drain;
  } ctx_state_t;

  // Tone handed from admission to the issue pipeline
  typedef struct packed {
    logic [3:0]       reason;
    logic [0:0]       bank;
    cplx16_t          corr;
    logic [ToneW-1:0] last_ru_end;
    data_entry_t      entry;
  } issue_t;

endpackage
