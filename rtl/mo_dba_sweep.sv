// DBA sweep: offers the next LLID for a visit once the sweep step has passed
module mo_dba_sweep
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         enable_i,
  input  logic  [15:0] step_cycles_i,
  output logic         visit_valid_o,
  output llid_t        visit_llid_o,
  output logic         visit_restart_o,
  input  logic         visit_taken_i
);

  `include "mo_assert.svh"

  localparam int unsigned STEP_W = 16;
  localparam int unsigned LEFT_W = $clog2(NUM_LLIDS + 1);
  localparam logic [STEP_W-1:0] MIN_STEP = STEP_W'(2);
  localparam llid_t LAST_LLID = llid_t'(NUM_LLIDS - 1);

  logic  [  STEP_W:0] waited_next;
  logic  [STEP_W-1:0] waited_q;
  llid_t              pointer_q;
  logic               due;
  logic               enabled_q;
  logic               started_q;
  logic  [LEFT_W-1:0] restart_left_q;

  // Steps below the legal minimum count as the minimum. The step is compared
  // as it comes from the registers, without the clamp and decrement, because
  // the result runs on to the issue and the table look-up.
  assign waited_next = {1'b0, waited_q} + 1'b1;
  assign due = waited_q >= MIN_STEP - 1'b1 && waited_next >= {1'b0, step_cycles_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q  <= '0;
      pointer_q <= '0;
    end else if (visit_taken_i) begin
      waited_q  <= '0;
      pointer_q <= (pointer_q == LAST_LLID) ? '0 : pointer_q + 1'b1;
    end else if (!due) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Restart pass
  // Every restart of the scheduler begins a pass of NUM_LLIDS visits that
  // poll each idle LLID whatever its poll interval, because REPORTs that
  // arrived while it was stopped were discarded. The first start after reset
  // needs none, since every activation polls at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q      <= 1'b0;
      started_q      <= 1'b0;
      restart_left_q <= '0;
    end else begin
      enabled_q <= enable_i;
      started_q <= started_q || enable_i;
      if (enable_i && !enabled_q && started_q) begin
        restart_left_q <= LEFT_W'(NUM_LLIDS);
      end else if (visit_taken_i && restart_left_q != '0) begin
        restart_left_q <= restart_left_q - 1'b1;
      end
    end
  end

  assign visit_valid_o   = enable_i && enabled_q && due;
  assign visit_llid_o    = pointer_q;
  assign visit_restart_o = restart_left_q != '0;

  // Assertions
  `MO_ASSERT(taken_when_offered_a, visit_taken_i |-> visit_valid_o)
  `MO_ASSERT(restart_pass_bounded_a, restart_left_q <= LEFT_W'(NUM_LLIDS))
  if (NUM_LLIDS < 2 ** LLID_W) begin : g_pointer_range
    `MO_ASSERT(pointer_in_range_a, pointer_q <= LAST_LLID)
  end

endmodule
