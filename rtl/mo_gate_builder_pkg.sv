// GATE builder types shared by its submodules
package mo_gate_builder_pkg;

  import mo_pkg::*;

  localparam int unsigned IMMEDIATE_DEPTH = 8;
  // Every calendar entry can have one fixed GATE waiting for the mux
  localparam int unsigned TIMED_DEPTH = CAL_ENTRIES;
  localparam int unsigned SMALL_DEPTH = 4;

  typedef enum logic [1:0] {
    QUEUE_IMMEDIATE = 2'd0,
    QUEUE_TIMED     = 2'd1,
    QUEUE_SMALL     = 2'd2,
    QUEUE_REGISTER  = 2'd3
  } queue_e;
  localparam int unsigned NUM_GATE_QUEUES = 3;

  // Payload store rows, the immediate queue's first and then the small queue's
  localparam int unsigned SLOT_W = $clog2(IMMEDIATE_DEPTH + SMALL_DEPTH);
  typedef logic [SLOT_W-1:0] slot_t;

  // What selection and the checks read from a queued GATE. The start time is
  // the OFDMA wait target, which the mux takes with the first beat, so only
  // the OFDMA build keeps it in flops.
  typedef struct packed {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tq_t         latest_egress_tq;
    exp_index_t  expect_index;
    generation_t generation;
    logic        moved;
    tq_t         start_tq;
  } gate_check_t;

  // The rest of a GATE, read from the payload store for its frame or its move
  typedef struct packed {
    tag_t                tag;
    qmask_t              bitmap;
    qmask_t              force_report;
    qlens_t              lengths;
    bytes_t              total_bytes;
    tq_t                 start_tq;
    logic [DUR_TQ_W-1:0] length_tq;
    time_t               arrival;
    logic [BLOCK_W-1:0]  block_first;
    logic [BLOCK_W-1:0]  block_last;
  } gate_payload_t;

endpackage
