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

  localparam int unsigned EXACT_W = REFILL_TIME_W + RATE_W + 2;
  localparam int unsigned HALF_W = 16;

  typedef logic [EXACT_W-1:0] exact_t;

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

  // Reference on the inputs of the cycle before. The product is written as the
  // expansion of (eh 2^16 + el)(rh 2^16 + rl) over the 16-bit halves and
  // summed in the unit's order, because neither bitwuzla nor yices showed a
  // single 22 x 24 multiply equal to the unit's partial products in the time
  // they were given (formal/README.rst).
  refill_time_t                                     elapsed_q;
  logic         [                       RATE_W-1:0] rate_q;
  tokens_t                                          tokens_q;
  logic         [                      TOKEN_W-1:0] depth_q;
  bytes_t                                           refund_q;
  logic                                             fill_q;
  logic                                             loaded_q;
  logic         [                       HALF_W-1:0] elapsed_low;
  logic         [                       HALF_W-1:0] rate_low;
  logic         [         REFILL_TIME_W-HALF_W-1:0] elapsed_high;
  logic         [                RATE_W-HALF_W-1:0] rate_high;
  logic         [                     2*HALF_W-1:0] low_low;
  logic         [                       RATE_W-1:0] low_high;
  logic         [                REFILL_TIME_W-1:0] high_low;
  logic         [REFILL_TIME_W+RATE_W-2*HALF_W-1:0] high_high;
  exact_t                                           exact_sum;
  exact_t                                           exact_depth;
  tokens_t                                          expected;
  logic                                             exact;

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

  assign elapsed_low = elapsed_q[HALF_W-1:0];
  assign elapsed_high = elapsed_q[REFILL_TIME_W-1:HALF_W];
  assign rate_low = rate_q[HALF_W-1:0];
  assign rate_high = rate_q[RATE_W-1:HALF_W];
  assign low_low = elapsed_low * rate_low;
  assign low_high = elapsed_low * rate_high;
  assign high_low = elapsed_high * rate_low;
  assign high_high = elapsed_high * rate_high;
  assign exact_sum = EXACT_W'(tokens_q) + EXACT_W'(low_low) + (EXACT_W'(low_high) << HALF_W) +
      (EXACT_W'(high_low) << HALF_W) + (EXACT_W'(high_high) << (2 * HALF_W)) +
      (EXACT_W'(refund_q) << RATE_FRAC_W);
  assign exact_depth = EXACT_W'(depth_q) << RATE_FRAC_W;
  assign expected = (fill_q || exact_sum > exact_depth) ? TOKENS_W'(exact_depth) :
      TOKENS_W'(exact_sum);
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
