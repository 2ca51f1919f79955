// Registration requests: one bit per LLID for a software deregistration
// command or an owed deregistering REGISTER. A command is only taken for an
// LLID in use and a REGISTER is only owed for a free one, so the LLID's
// state tells which of the two a bit stands for. The lowest bit whose output
// has room is picked and registered for the arbiter.
module mo_registration_requests
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // LLIDs not in use
  input  logic  [NUM_LLIDS-1:0] free_i,
  // software command
  input  logic                  command_valid_i,
  input  llid_t                 command_llid_i,
  // a deregistration owes a REGISTER, which clears the bit once queued
  input  logic                  deregister_i,
  input  logic                  served_i,
  input  llid_t                 llid_i,
  // room for each kind
  input  logic                  command_room_i,
  input  logic                  owed_room_i,
  // lowest request
  output logic                  valid_o,
  output llid_t                 llid_o,
  output logic                  owed_any_o,
  output logic  [NUM_LLIDS-1:0] command_o,
  output logic  [NUM_LLIDS-1:0] owed_o
);

  `include "mo_assert.svh"

  `MO_STATIC_ASSERT(NUM_LLIDS >= 1 && NUM_LLIDS <= MAX_LLIDS,
                    "mo_registration_requests: NUM_LLIDS must be 1 to MAX_LLIDS")

  // Request bits
  // A command for an LLID that is free now is dropped. A commanded LLID that
  // is freed by any cause keeps its bit, which then stands for the REGISTER.
  logic [NUM_LLIDS-1:0] request_q;
  logic [     LLID_W:0] owed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        if ((command_valid_i && command_llid_i == llid_t'(l) && !free_i[l]) ||
            (deregister_i && llid_i == llid_t'(l))) begin
          request_q[l] <= 1'b1;
        end else if (served_i && llid_i == llid_t'(l)) begin
          request_q[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_count_q <= '0;
    end else if (deregister_i) begin
      owed_count_q <= owed_count_q + 1'b1;
    end else if (served_i) begin
      owed_count_q <= owed_count_q - 1'b1;
    end
  end

  // Pick
  // The pick trails the bits by one cycle. A bit cleared in one cycle can
  // still be picked in the next, so no pick is offered in the cycle after a
  // REGISTER was queued. A pick whose room has gone meanwhile is left to
  // the arbiter, which then does nothing with it.
  logic  [NUM_LLIDS-1:0] eligible;
  logic                  any_q;
  logic                  served_q;
  llid_t                 lowest;
  llid_t                 lowest_q;

  assign eligible = request_q & ((free_i & {NUM_LLIDS{owed_room_i}}) |
                                 (~free_i & {NUM_LLIDS{command_room_i}}));

  always_comb begin
    lowest = '0;
    for (int l = NUM_LLIDS - 1; l >= 0; l--) begin
      if (eligible[l]) begin
        lowest = llid_t'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q    <= 1'b0;
      served_q <= 1'b0;
      lowest_q <= '0;
    end else begin
      any_q    <= eligible != '0;
      served_q <= served_i;
      lowest_q <= lowest;
    end
  end

  assign valid_o    = any_q && !served_q;
  assign llid_o     = lowest_q;
  assign owed_any_o = owed_count_q != '0;
  assign command_o  = request_q & ~free_i;
  assign owed_o     = request_q & free_i;

  // Assertions
  logic [MAX_LLIDS-1:0] request_wide;
  logic [MAX_LLIDS-1:0] free_wide;

  always_comb begin
    request_wide = '0;
    free_wide    = '0;
    request_wide[NUM_LLIDS-1:0] = request_q;
    free_wide[NUM_LLIDS-1:0]    = free_i;
  end

  `MO_ASSERT_KNOWN(command_valid_known_a, command_valid_i)
  `MO_ASSERT_KNOWN(command_known_a, command_llid_i, command_valid_i)
  `MO_ASSERT(one_change_a, !(deregister_i && served_i))
  `MO_ASSERT(owed_once_a, deregister_i |-> !(request_wide[llid_i] && free_wide[llid_i]))
  `MO_ASSERT(served_owed_a, served_i |-> request_wide[llid_i] && free_wide[llid_i])
  `MO_ASSERT(owed_count_matches_a, 32'(owed_count_q) == $countones(request_q & free_i))
  `MO_ASSERT(pick_requested_a, valid_o |-> request_wide[lowest_q])

  `MO_COVER(commands_wait_c, $countones(request_q & ~free_i) > 1)
  `MO_COVER(command_and_owed_c, (request_q & free_i) != '0 && (request_q & ~free_i) != '0)
  `MO_COVER(owed_waits_c, owed_any_o && !owed_room_i)

endmodule
