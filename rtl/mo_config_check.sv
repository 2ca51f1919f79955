// Swap checks over one bank of the service-level and LLID tables.
// While run_i is held we read the entry pair at each index in a cycle the owner
// marks free, register it, compare every field against its limit in the next
// stage and fold the results into one refusal flag. Dropping run_i, a restart
// or a new limit sends the walk back to entry 0.
module mo_config_check
  import mo_pkg::*;
#(
  parameter int unsigned ENTRIES = 256
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              run_i,
  input  logic                              restart_i,
  input  logic        [         QLEN_W-1:0] min_grant_bytes_i,
  input  logic        [           TQ_W-1:0] watchdog_timeout_i,
  // read port of the bank under check, data one cycle after the read
  input  logic                              free_i,
  output logic                              read_o,
  output logic        [$clog2(ENTRIES)-1:0] index_o,
  input  sla_entry_t                        sla_i,
  input  llid_entry_t                       llid_i,
  // result, valid while done_o is set
  output logic                              done_o,
  output logic                              pass_o
);

  `include "mo_assert.svh"

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(ENTRIES);
  localparam int unsigned INTERVAL_SHIFT = 6;

  logic                     start;
  logic                     limits_changed;
  logic       [ QLEN_W-1:0] min_grant_q;
  logic       [   TQ_W-1:0] watchdog_q;
  logic       [COUNT_W-1:0] count_q;
  logic                     read_q;
  logic                     entry_valid_q;
  sla_class_e               sla_class_q;
  logic       [TOKEN_W-1:0] cir_depth_q;
  logic       [TOKEN_W-1:0] pir_depth_q;
  logic       [ QLEN_W-1:0] max_window_q;
  logic                     llid_enable_q;
  logic       [       15:0] poll_interval_q;
  logic       [       15:0] service_interval_q;
  logic                     compare_valid_q;
  logic                     sla_bad_q;
  logic                     llid_bad_q;
  logic                     refused_q;
  logic       [   TQ_W-1:0] service_tq;

  assign limits_changed = min_grant_bytes_i != min_grant_q || watchdog_timeout_i != watchdog_q;
  assign start = !run_i || restart_i || limits_changed;
  assign read_o = !start && free_i && count_q != LAST_COUNT;
  assign index_o = count_q[INDEX_W-1:0];

  // Walk and pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      read_q          <= 1'b0;
      entry_valid_q   <= 1'b0;
      compare_valid_q <= 1'b0;
      refused_q       <= 1'b0;
      min_grant_q     <= '0;
      watchdog_q      <= '0;
    end else if (start) begin
      count_q         <= '0;
      read_q          <= 1'b0;
      entry_valid_q   <= 1'b0;
      compare_valid_q <= 1'b0;
      refused_q       <= 1'b0;
      min_grant_q     <= min_grant_bytes_i;
      watchdog_q      <= watchdog_timeout_i;
    end else begin
      if (read_o) begin
        count_q <= count_q + 1'b1;
      end
      read_q          <= read_o;
      entry_valid_q   <= read_q;
      compare_valid_q <= entry_valid_q;
      if (compare_valid_q && (sla_bad_q || llid_bad_q)) begin
        refused_q <= 1'b1;
      end
    end
  end

  // Entry capture
  always_ff @(posedge clk_i) begin
    if (read_q) begin
      sla_class_q        <= sla_i.sla_class;
      cir_depth_q        <= sla_i.cir_depth;
      pir_depth_q        <= sla_i.pir_depth;
      max_window_q       <= sla_i.max_window;
      llid_enable_q      <= llid_i.enable;
      poll_interval_q    <= llid_i.poll_interval;
      service_interval_q <= llid_i.service_interval;
    end
  end

  // Limit compares
  // The service interval counts units of 64 TQ, so it is shifted, not multiplied.
  assign service_tq = TQ_W'({service_interval_q, INTERVAL_SHIFT'(0)});

  always_ff @(posedge clk_i) begin
    if (entry_valid_q) begin
      sla_bad_q <= sla_class_q inside {CLASS_ASSURED, CLASS_BEST_EFFORT} &&
          (cir_depth_q < TOKEN_W'(min_grant_q) || pir_depth_q < TOKEN_W'(min_grant_q) ||
           max_window_q < min_grant_q);
      llid_bad_q <= llid_enable_q &&
          (poll_interval_q >= service_interval_q || service_tq >= watchdog_q);
    end
  end

  assign done_o = !start && count_q == LAST_COUNT && !read_q && !entry_valid_q && !compare_valid_q;
  assign pass_o = !refused_q;

  logic unused_fields;
  assign unused_fields = ^{sla_i.reserved, sla_i.excess_cap, sla_i.pir_rate, sla_i.cir_rate,
                           llid_i.reserved, llid_i.force_report, llid_i.sla_index};

  // Assertions
  `MO_ASSERT(count_in_range_a, count_q <= LAST_COUNT)
  `MO_ASSERT(no_read_when_busy_a, read_o |-> free_i)
  `MO_ASSERT_KNOWN(result_known_a, {sla_bad_q, llid_bad_q}, compare_valid_q)

  `MO_COVER(walk_stalled_c, run_i && !start && !free_i && count_q != LAST_COUNT)
  `MO_COVER(walk_refused_c, done_o && !pass_o)

endmodule
