// Registration state: FREE, REGISTERING or ACTIVE per LLID, its epoch, the
// active bit every unit reads, and whether its REGISTER_ACK grant has gone
// out. The arbiter applies at most one action a cycle to one LLID, and the
// state of that LLID is looked up here for its decision.
module mo_registration_state
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // chosen action
  input  llid_t                  llid_i,
  input  logic                   allocate_i,
  input  logic                   deregister_i,
  input  logic                   activate_i,
  input  logic                   arm_i,
  // state of the chosen LLID
  output logic                   free_o,
  output logic                   registering_o,
  output logic                   active_o,
  output logic                   armed_o,
  output epoch_t                 epoch_o,
  output epoch_t                 next_epoch_o,
  // every LLID
  output logic   [NUM_LLIDS-1:0] free_vector_o,
  output logic   [NUM_LLIDS-1:0] free_next_o,
  output logic   [NUM_LLIDS-1:0] awaiting_ack_o,
  output logic   [NUM_LLIDS-1:0] active_vector_o,
  output epoch_t [NUM_LLIDS-1:0] epoch_vector_o
);

  `include "mo_assert.svh"

  typedef enum logic [1:0] {
    LLID_FREE        = 2'd0,
    LLID_REGISTERING = 2'd1,
    LLID_ACTIVE      = 2'd2
  } llid_state_e;

  llid_state_e [NUM_LLIDS-1:0] state_q;
  epoch_t      [NUM_LLIDS-1:0] epoch_q;
  logic        [NUM_LLIDS-1:0] active_q;
  logic        [NUM_LLIDS-1:0] armed_q;

  // Look-ups see every vector widened to MAX_LLIDS, so an 8-bit index is
  // always in range whatever NUM_LLIDS is
  llid_state_e [MAX_LLIDS-1:0] state_wide;
  epoch_t      [MAX_LLIDS-1:0] epoch_wide;
  logic        [MAX_LLIDS-1:0] armed_wide;

  always_comb begin
    state_wide = {MAX_LLIDS{LLID_FREE}};
    epoch_wide = '0;
    armed_wide = '0;
    state_wide[NUM_LLIDS-1:0] = state_q;
    epoch_wide[NUM_LLIDS-1:0] = epoch_q;
    armed_wide[NUM_LLIDS-1:0] = armed_q;
  end

  assign free_o        = state_wide[llid_i] == LLID_FREE;
  assign registering_o = state_wide[llid_i] == LLID_REGISTERING;
  assign active_o      = state_wide[llid_i] == LLID_ACTIVE;
  assign armed_o       = armed_wide[llid_i];
  assign epoch_o       = epoch_wide[llid_i];
  assign next_epoch_o  = epoch_o + 1'b1;

  // Active and the epoch move in the same cycle at a deregistration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {NUM_LLIDS{LLID_FREE}};
      epoch_q  <= '0;
      active_q <= '0;
      armed_q  <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        if (llid_i == llid_t'(l)) begin
          if (allocate_i) begin
            state_q[l] <= LLID_REGISTERING;
            epoch_q[l] <= next_epoch_o;
            armed_q[l] <= 1'b0;
          end else if (deregister_i) begin
            state_q[l]  <= LLID_FREE;
            epoch_q[l]  <= next_epoch_o;
            active_q[l] <= 1'b0;
            armed_q[l]  <= 1'b0;
          end else if (activate_i) begin
            state_q[l]  <= LLID_ACTIVE;
            active_q[l] <= 1'b1;
            armed_q[l]  <= 1'b0;
          end else if (arm_i) begin
            armed_q[l] <= 1'b1;
          end
        end
      end
    end
  end

  // Vectors
  logic [NUM_LLIDS-1:0] registering_state;
  logic [NUM_LLIDS-1:0] active_state;

  always_comb begin
    for (int l = 0; l < NUM_LLIDS; l++) begin
      free_vector_o[l]     = state_q[l] == LLID_FREE;
      registering_state[l] = state_q[l] == LLID_REGISTERING;
      active_state[l]      = state_q[l] == LLID_ACTIVE;
      awaiting_ack_o[l]    = registering_state[l] && armed_q[l];
      free_next_o[l]       = free_vector_o[l];
      if (llid_i == llid_t'(l) && allocate_i) begin
        free_next_o[l] = 1'b0;
      end
      if (llid_i == llid_t'(l) && deregister_i) begin
        free_next_o[l] = 1'b1;
      end
    end
  end

  assign active_vector_o = active_q;
  assign epoch_vector_o  = epoch_q;

  // Assertions
`ifndef SYNTHESIS
  // The previous cycle is kept in flops rather than taken with $past, which
  // the simulator gets wrong in generate loops
  logic   [NUM_LLIDS-1:0] epoch_step;
  logic   [NUM_LLIDS-1:0] epoch_step_q;
  logic   [NUM_LLIDS-1:0] epoch_legal;
  logic   [NUM_LLIDS-1:0] active_fall_legal;
  logic   [NUM_LLIDS-1:0] active_before_q;
  epoch_t [NUM_LLIDS-1:0] epoch_before_q;

  always_comb begin
    for (int l = 0; l < NUM_LLIDS; l++) begin
      epoch_step[l] = (allocate_i || deregister_i) && llid_i == llid_t'(l);
      epoch_legal[l]       = epoch_step_q[l] ? epoch_q[l] == epoch_before_q[l] + 1'b1 :
                                               epoch_q[l] == epoch_before_q[l];
      active_fall_legal[l] = !(active_before_q[l] && !active_q[l]) ||
                             epoch_q[l] == epoch_before_q[l] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_step_q    <= epoch_step;
    epoch_before_q  <= epoch_q;
    active_before_q <= active_q;
  end
`endif

  `MO_ASSERT(one_action_a, $onehot0({allocate_i, deregister_i, activate_i, arm_i}))
  `MO_ASSERT(allocate_free_llid_a, allocate_i |-> free_o)
  `MO_ASSERT(deregister_taken_llid_a, deregister_i |-> !free_o)
  `MO_ASSERT(activate_registering_a, activate_i |-> registering_o)
  `MO_ASSERT(arm_registering_a, arm_i |-> registering_o)
  `MO_ASSERT(llid_in_range_a,
             allocate_i || deregister_i || activate_i || arm_i |-> 32'(llid_i) < NUM_LLIDS)
  `MO_ASSERT(active_matches_state_a, active_q == active_state)
  `MO_ASSERT(armed_registering_a, (armed_q & ~registering_state) == '0)
  `MO_ASSERT(epoch_steps_only_a, epoch_legal == '1)
  `MO_ASSERT(active_falls_with_epoch_a, active_fall_legal == '1)

endmodule
