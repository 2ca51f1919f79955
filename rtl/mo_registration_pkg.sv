// Registration types shared by its submodules
package mo_registration_pkg;

  import mo_pkg::*;

  localparam int unsigned LLID_WORD_W = 128;
  localparam int unsigned WINDOW_COUNT_W = 16;
  localparam int unsigned REPORT_PAYLOAD_W = NUM_QUEUES + NUM_QUEUES * QLEN_W;

  typedef logic [WINDOW_COUNT_W-1:0] window_count_t;

  typedef enum logic [1:0] {
    LLID_FREE        = 2'd0,
    LLID_REGISTERING = 2'd1,
    LLID_ACTIVE      = 2'd2
  } llid_state_e;

  // One LLID's word in the LLID table. The epoch is a copy of the flop that
  // every unit reads. The window count is the number of window closes seen
  // when the LLID was allocated.
  typedef struct packed {
    logic [LLID_WORD_W-WINDOW_COUNT_W-TQ_W-MAC_W-8-EPOCH_W-2-1-1:0] reserved;
    window_count_t                                                  allocated_in;
    tq_t                                                            last_seen;
    mac_t                                                           mac;
    logic [7:0]                                                     pending_grants;
    epoch_t                                                         epoch;
    llid_state_e                                                    state;
    logic                                                           armed;
  } llid_word_t;

  // A decoded MPCPDU as it waits for the arbiter. A REPORT's queue fields and
  // a REGISTER_REQ's MAC and pending grants share one payload field.
  typedef struct packed {
    mpcp_kind_e                  kind;
    logic                        flag_set;
    logic                        known;
    logic                        in_window;
    llid_t                       llid;
    epoch_t                      epoch;
    tq_t                         timestamp;
    time_t                       arrival;
    logic [REPORT_PAYLOAD_W-1:0] payload;
  } mpcp_entry_t;

endpackage
