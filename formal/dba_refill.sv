// Refill contract of mo_dba_refill: the bucket after a refill is exactly
// min(depth, tokens + rate x elapsed + refund), or the depth on a fill
module mo_dba_refill_contract
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  refill_time_t               elapsed_i,
  input  logic         [ RATE_W-1:0] rate_i,
  input  tokens_t                    tokens_i,
  input  logic         [TOKEN_W-1:0] depth_i,
  input  bytes_t                     refund_i,
  input  logic                       fill_i,
  output tokens_t                    tokens_o
);

  `include "mo_assert.svh"

  `include "dba_refill_reference.svh"

  // Unit
  mo_dba_refill u_refill (
    .clk_i    (clk_i),
    .elapsed_i(elapsed_i),
    .rate_i   (rate_i),
    .tokens_i (tokens_i),
    .depth_i  (depth_i),
    .refund_i (refund_i),
    .fill_i   (fill_i),
    .tokens_o (tokens_o)
  );

  // Reference on the inputs of the cycle before
  refill_time_t               elapsed_q;
  logic         [ RATE_W-1:0] rate_q;
  tokens_t                    tokens_q;
  logic         [TOKEN_W-1:0] depth_q;
  bytes_t                     refund_q;
  logic                       fill_q;
  logic                       loaded_q;
  reference_t                 exact_sum;
  reference_t                 exact_depth;
  tokens_t                    expected;
  logic                       exact;

  always_ff @(posedge clk_i) begin
    elapsed_q <= elapsed_i;
    rate_q    <= rate_i;
    tokens_q  <= tokens_i;
    depth_q   <= depth_i;
    refund_q  <= refund_i;
    fill_q    <= fill_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  // Sum and limit before the clamp, which the testbench counts
  assign exact_sum = reference_t'(tokens_q) + refill_product(elapsed_q, rate_q) +
      (reference_t'(refund_q) << RATE_FRAC_W);
  assign exact_depth = reference_t'(depth_q) << RATE_FRAC_W;

  assign expected = refill_expected(tokens_q, refill_product(elapsed_q, rate_q), refund_q, depth_q,
                                    fill_q);
  assign exact = !loaded_q || tokens_o == expected;

`ifdef FORMAL
  logic initial_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b1;
  end

  always_comb begin
    if (!initial_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  refill_exact_a :
  assert property (@(posedge clk_i) exact);
`else
  `MO_ASSERT(refill_exact_a, exact)
`endif

endmodule
