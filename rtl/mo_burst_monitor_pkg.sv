// Burst monitor types shared by its submodules
package mo_burst_monitor_pkg;

  import mo_pkg::*;

  // Port time in clock cycles, modulo 2^32. Differences stay exact because
  // 2^32 TQ times five is a multiple of 2^32.
  localparam int unsigned CYCLE_W = 32;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // Two lists of 256 entries. Bit 8 of an expected-burst index names the list
  // and bits 7:0 the entry.
  localparam int unsigned LIST_DEPTH = 256;
  localparam int unsigned LIST_INDEX_W = 8;
  localparam logic LIST_MAIN = 1'b0;
  localparam logic LIST_RESERVATION = 1'b1;
  typedef logic [LIST_INDEX_W-1:0] list_index_t;

  // List entry as stored in the RAM. The arrival keeps the low TQ bits only
  // and is rebuilt against now, since every entry lies within 2^23 TQ of it.
  localparam int unsigned STORED_TQ_W = 24;
  localparam int unsigned LIST_WORD_W = 64;

  typedef struct packed {
    grant_kind_e            kind;
    llid_t                  llid;
    epoch_t                 epoch;
    tag_t                   tag;
    logic [STORED_TQ_W-1:0] arrival_tq;
    phase_t                 arrival_phase;
    logic [DUR_TQ_W-1:0]    length_tq;
  } list_word_t;

  // Cancel word as stored in the cancel RAM
  localparam int unsigned CANCEL_WORD_W = 2;

  typedef struct packed {
    logic drop;
    logic cancelled;
  } cancel_word_t;

  // Cancel state of an entry in the read-ahead pipeline
  typedef struct packed {
    list_index_t entry;
    logic        cancelled;
    logic        drop;
  } mark_t;

  // Entry leaving the read-ahead pipeline. Only a discovery entry uses its
  // window close and strobe, so only the main list fills them in.
  typedef struct packed {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tag_t        tag;
    exp_index_t  index;
    cycle_t      arrival;
    cycle_t      window_close;
    cycle_t      strobe;
    logic        cancelled;
    logic        drop;
  } landing_t;

  // Window edges of the current cycle, shared by every slot. Each one is the
  // arrival at which an entry crosses that edge now, so a slot keeps only its
  // arrival and compares it with these.
  typedef struct packed {
    cycle_t early_open;
    cycle_t on_time_open;
    cycle_t on_time_close;
    cycle_t late_close;
    cycle_t strobe;
  } edges_t;

  // Entry in a slot, waiting for its burst, its expiry or its strobe
  typedef struct packed {
    logic          valid;
    grant_kind_e   kind;
    llid_t         llid;
    epoch_t        epoch;
    tag_t          tag;
    list_index_t   entry;
    cycle_t        arrival;
    logic          strobe_done;
    logic          resolved;
    burst_result_e result;
    logic          cancelled;
    logic          drop;
  } slot_t;

  // a is strictly before b
  function automatic logic cycle_before(cycle_t a, cycle_t b);
    cycle_t difference;
    difference = a - b;
    return difference[CYCLE_W-1];
  endfunction

endpackage
