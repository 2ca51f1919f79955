// Lowest LLID with its request bit set, registered
module mo_registration_pick
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic  [NUM_LLIDS-1:0] request_i,
  output logic                  valid_o,
  output llid_t                 llid_o
);

  `include "mo_assert.svh"

  `MO_STATIC_ASSERT(NUM_LLIDS >= 1 && NUM_LLIDS <= MAX_LLIDS,
                    "mo_registration_pick: NUM_LLIDS must be 1 to MAX_LLIDS")

  llid_t                 llid_q;
  llid_t                 lowest;
  logic  [MAX_LLIDS-1:0] request_wide;

  always_comb begin
    lowest = '0;
    for (int l = NUM_LLIDS - 1; l >= 0; l--) begin
      if (request_i[l]) begin
        lowest = llid_t'(l);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llid_q <= '0;
    end else begin
      llid_q <= lowest;
    end
  end

  always_comb begin
    request_wide = '0;
    request_wide[NUM_LLIDS-1:0] = request_i;
  end

  // The pick trails the vector by one cycle, so it is only offered while its
  // bit is still set. A bit served this cycle is picked once more and then
  // skipped, which limits a busy vector to one grant every two cycles.
  assign valid_o = request_wide[llid_q];
  assign llid_o  = llid_q;

  `MO_ASSERT_KNOWN(request_known_a, request_i)

endmodule
