// DBA context word and pipeline types shared by its submodules
package mo_dba_pkg;

  import mo_pkg::*;

  localparam int unsigned CONTEXT_W = 256;
  localparam int unsigned TOKENS_W = TOKEN_W + RATE_FRAC_W;
  localparam int unsigned LAST_GRANT_W = 16;
  localparam int unsigned LAST_GRANT_LSB = 6;
  localparam int unsigned REFILL_TIME_W = 22;
  localparam int unsigned SPARE_W = 4;
  localparam int unsigned POOL_W = 24;
  localparam int unsigned SPLIT_PREFIXES = NUM_QUEUES - 1;

  typedef logic [TOKENS_W-1:0] tokens_t;
  typedef logic [TOKENS_W:0] token_sum_t;
  typedef logic [LAST_GRANT_W-1:0] grant_time_t;
  typedef logic [REFILL_TIME_W-1:0] refill_time_t;
  typedef logic [POOL_W-1:0] pool_t;

  // Queue n of a grant starts at prefix[n-1] bytes, the sum of the queues
  // ahead of it. Queue 0 starts at zero and needs no entry.
  typedef bytes_t [SPLIT_PREFIXES-1:0] prefixes_t;

  // One word per LLID in the context RAM. Buckets hold 20.16 fixed-point
  // bytes, and the two times keep only the TQ bits the DBA compares.
  typedef struct packed {
    epoch_t             epoch;
    logic               active;
    logic               in_service;
    tag_t               tag;
    logic               pending_valid;
    qlens_t             pending_lengths;
    logic               poll_due;
    grant_time_t        last_grant;
    tokens_t            cir_tokens;
    tokens_t            pir_tokens;
    refill_time_t       last_refill;
    logic [SPARE_W-1:0] spare;
  } context_t;

  // Fields of the context word that the decision reads and changes. The
  // buckets, the last refill and the pending lengths travel apart from it.
  typedef struct packed {
    epoch_t      epoch;
    logic        active;
    logic        in_service;
    tag_t        tag;
    logic        pending_valid;
    logic        poll_due;
    grant_time_t last_grant;
  } context_state_t;

  // A grant before the split, without its queue lengths
  typedef struct packed {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tag_t        tag;
    qmask_t      force_report;
    bytes_t      total_bytes;
  } grant_head_t;

  typedef enum logic [2:0] {
    OP_ACTIVATE   = 3'd0,
    OP_DEREGISTER = 3'd1,
    OP_REPORT     = 3'd2,
    OP_COMPLETION = 3'd3,
    OP_REFUND     = 3'd4,
    OP_ISSUE      = 3'd5,
    OP_SWEEP      = 3'd6
  } op_kind_e;

  // Operation in the pipeline. The time is taken at issue, and restart_poll
  // marks a sweep visit in the first pass after the scheduler starts.
  typedef struct packed {
    op_kind_e     kind;
    llid_t        llid;
    epoch_t       epoch;
    tag_t         tag;
    bytes_t       bytes;
    logic         restart_poll;
    refill_time_t now_tq;
  } op_t;

  // Bytes an operation takes from the buckets and gives to the pool. A
  // best-effort grant draws pir_take - cir_take from the pool.
  typedef struct packed {
    bytes_t            cir_take;
    bytes_t            pir_take;
    logic              pool_draw;
    logic [QLEN_W-1:0] pool_give;
  } charge_t;

  // Operations that may issue a grant, and so may take an output credit
  function automatic logic may_grant(op_kind_e kind);
    return kind inside {OP_REPORT, OP_COMPLETION, OP_ISSUE, OP_SWEEP};
  endfunction

endpackage
