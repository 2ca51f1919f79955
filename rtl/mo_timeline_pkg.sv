// Placement decisions shared by the timeline's stages
package mo_timeline_pkg;

  typedef enum logic [2:0] {
    DECIDE_WAIT   = 3'd0,
    DECIDE_PUSH   = 3'd1,
    DECIDE_SILENT = 3'd2,
    DECIDE_TRIM   = 3'd3,
    DECIDE_PASS   = 3'd4
  } decision_e;

endpackage
