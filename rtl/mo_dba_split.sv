// Strict-priority split of a grant's bytes over the reported queues, queue 0
// first, two queues per pipeline step. Each queue gets the smaller of its
// report and what is left, and its bitmap bit when that is nonzero.
module mo_dba_split
  import mo_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  // total_bytes is the grant size and lengths the reported queues
  input  logic       valid_i,
  input  grant_req_t request_i,
  output logic       valid_o,
  output grant_req_t grant_o
);

  `include "mo_assert.svh"

  localparam int unsigned QUEUES_PER_STEP = 2;
  localparam int unsigned STEPS = NUM_QUEUES / QUEUES_PER_STEP;

  `MO_STATIC_ASSERT(STEPS * QUEUES_PER_STEP == NUM_QUEUES,
                    "mo_dba_split: the queues must divide evenly into steps")

  typedef struct packed {
    grant_req_t grant;
    bytes_t     remaining;
  } carry_t;

  logic   step_valid[STEPS];
  carry_t step_in   [STEPS];
  carry_t step_out  [STEPS];

  always_comb begin
    step_in[0]              = '0;
    step_in[0].grant        = request_i;
    step_in[0].grant.bitmap = '0;
    step_in[0].remaining    = request_i.total_bytes;
  end

  assign step_valid[0] = valid_i;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    // Two queues, one subtract each, and the borrow picks the length
    always_comb begin
      carry_t carry;
      logic [BYTES_W:0] difference;
      int unsigned queue;

      carry = step_in[step];
      for (int unsigned offset = 0; offset < QUEUES_PER_STEP; offset++) begin
        queue = step * QUEUES_PER_STEP + offset;
        difference = {1'b0, carry.remaining} - (BYTES_W + 1)'(carry.grant.lengths[queue]);
        if (difference[BYTES_W]) begin
          carry.grant.lengths[queue] = qlen_t'(carry.remaining);
          carry.remaining = '0;
        end else begin
          carry.remaining = difference[BYTES_W-1:0];
        end
        carry.grant.bitmap[queue] = carry.grant.lengths[queue] != '0;
      end
      step_out[step] = carry;
    end

    if (step + 1 < STEPS) begin : g_register
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          step_valid[step+1] <= 1'b0;
        end else begin
          step_valid[step+1] <= step_valid[step];
        end
      end

      always_ff @(posedge clk_i) begin
        if (step_valid[step]) begin
          step_in[step+1] <= step_out[step];
        end
      end
    end
  end

  assign valid_o = step_valid[STEPS-1];
  assign grant_o = step_out[STEPS-1].grant;

  // Assertions
  // The size never exceeds the report, so nothing is left over
  `MO_ASSERT(size_within_report_a, valid_o |-> step_out[STEPS-1].remaining == '0)

endmodule
