// Placement decisions and limits shared by the timeline's stages
package mo_timeline_pkg;

  // The placement walker starts no period this far or further beyond the
  // later of the tail and now + release_lead_tq. A request's burst and guard
  // (at most 65,791 TQ) placed after a lead of at most about 2^18 TQ end well
  // within it, so a request waiting on the frontier never meets the limit.
  localparam int unsigned AHEAD_LIMIT_TQ = 1 << 19;

  typedef enum logic [2:0] {
    DECIDE_WAIT   = 3'd0,
    DECIDE_PUSH   = 3'd1,
    DECIDE_SILENT = 3'd2,
    DECIDE_TRIM   = 3'd3,
    DECIDE_PASS   = 3'd4
  } decision_e;

endpackage
