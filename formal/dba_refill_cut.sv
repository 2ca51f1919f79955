// Cut of mo_dba_refill for the DBA proof: a free output held to the refill
// contract that dba_refill proves on the unit (refill_exact_a)
`ifdef FORMAL
module mo_dba_refill
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input  logic                       clk_i,
  input  refill_time_t               elapsed_i,
  input  logic         [ RATE_W-1:0] rate_i,
  input  tokens_t                    tokens_i,
  input  logic         [TOKEN_W-1:0] depth_i,
  input  bytes_t                     refund_i,
  input  logic                       fill_i,
  output tokens_t                    tokens_o
);

  `include "dba_refill_reference.svh"

  // Left undriven, so the solver chooses it in every cycle
  tokens_t refilled;

  // Inputs of the cycle before, and the product the proof's bound adds
  refill_time_t               elapsed_q;
  logic         [ RATE_W-1:0] rate_q;
  tokens_t                    tokens_q;
  logic         [TOKEN_W-1:0] depth_q;
  bytes_t                     refund_q;
  logic                       fill_q;
  reference_t                 product;

  always_ff @(posedge clk_i) begin
    elapsed_q <= elapsed_i;
    rate_q    <= rate_i;
    tokens_q  <= tokens_i;
    depth_q   <= depth_i;
    refund_q  <= refund_i;
    fill_q    <= fill_i;
  end

  assign product = refill_product(elapsed_q, rate_q);

  always_comb begin
    assume (refilled == refill_expected(tokens_q, product, refund_q, depth_q, fill_q));
  end

  assign tokens_o = refilled;

endmodule
`endif
