// Sequencer types
package lgm_seq_pkg;
  import lgm_pkg::*;

  localparam int unsigned SlotW = 2;
  localparam int unsigned SlotCountW = $clog2(NumContexts + 1);
  localparam int unsigned CreditW = $clog2(LlrFifoDepth + 1);

  // Data TUSER fields
  localparam int unsigned DataToneLsb = 0;
  localparam int unsigned DataSymbolLsb = 12;
  localparam int unsigned DataTagLsb = 24;
  localparam int unsigned DataCosLsb = 28;
  localparam int unsigned DataSinLsb = 44;

  // Unit correction, Q14
  localparam logic [2*SampleW-1:0] CorrOne = {16'sd0, 16'sd16384};

  // Data FIFO entry
  typedef struct packed {
    logic                   last;
    logic [SlotW-1:0]       slot;
    logic [ReasonCodeW-1:0] reason;
    logic [TagW-1:0]        tag;
    logic [SymbolW-1:0]     symbol;
    logic [ToneW-1:0]       tone;
    cplx16_t                phase;
    yvec_t                  y;
  } data_entry_t;

  // Packet snapshot at acceptance
  typedef struct packed {
    logic             malformed;
    desc_t            desc;
    ru_table_t        ru_table;
    logic [ToneW-1:0] last_ru_end;
    cfg_t             cfg;
  } ctx_snap_t;

  // Packet snapshot without the RU table
  typedef struct packed {
    logic             malformed;
    desc_t            desc;
    logic [ToneW-1:0] last_ru_end;
    cfg_t             cfg;
  } desc_snap_t;

  // Snapshot fields of the context logic
  typedef struct packed {
    logic                  malformed;
    logic [TagW-1:0]       tag;
    logic [RuSelW-1:0]     ru_sel;
    logic [ToneCountW-1:0] tone_count;
    logic [MaxRus-1:0]     ru_valid;
    logic [ToneW-1:0]      last_ru_end;
    logic [TimeoutW-1:0]   data_timeout;
  } snap_view_t;

  // Binding choice of a job
  typedef enum logic [2:0] {
    KindWait,
    KindDrop,
    KindCompute,
    KindComputeNext,
    KindStoreNext,
    KindDetect,
    KindDetectNext
  } bind_kind_e;

  // Window position width
  localparam int unsigned WinPosW = 5;

  // Window for the bank control
  typedef struct packed {
    logic                open;
    logic [BankW-1:0]    live_bank;
    logic                next_valid;
    logic                next_held;
    logic                next_building;
    logic [BankW-1:0]    next_bank;
    logic [NumBanks-1:0] fill_wait;
  } bind_window_t;

  // Binder requests of the cycle
  typedef struct packed {
    logic               end_window;
    logic               claim;
    logic               store_next;
    bank_tag_t          claim_tag;
    cfg_t               cand_cfg;
    logic               cand_ru_stale;
    logic [WinPosW-1:0] nw_count;
    logic               read_go;
    logic [BankW-1:0]   read_bank;
    logic               unbind;
    logic [BankW-1:0]   unbind_bank;
    logic               orphan;
    logic [BankW-1:0]   orphan_bank;
  } bind_request_t;

  // Bank view for the binder
  typedef struct packed {
    logic                free_valid;
    logic                free_clear;
    logic [BankW-1:0]    free_bank;
    logic                cmd_valid;
    logic                discard_pending;
    logic [NumBanks-1:0] stale;
    logic                bg_busy;
    logic                bg_done_seen;
    logic                busy;
  } bank_view_t;

  // Packet run state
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
    logic [BankW-1:0]      bank;
    logic [BankW-1:0]      job_bank;
    cplx16_t               corr;
    derate_t               derate;
    logic                  verdict_wait;
    logic                  building;
    logic                  tripped;
    logic                  data_closed;
    logic                  admit_done;
    logic [CreditW-1:0]    drain;
  } ctx_state_t;

  // Admitted tone
  typedef struct packed {
    logic [ReasonCodeW-1:0] reason;
    logic [BankW-1:0]       bank;
    cplx16_t                corr;
    derate_t                derate;
    logic [ToneW-1:0]       last_ru_end;
    data_entry_t            entry;
  } issue_t;

endpackage
