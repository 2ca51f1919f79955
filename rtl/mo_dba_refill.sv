// Lazy refill of one token bucket over two stages. The elapsed time times the
// rate is formed as four partial products in the first stage, and the second
// adds them to the bucket and to any refund and clamps the sum at the depth.
// The result leaves unregistered from the second stage. The stage registers
// load every cycle, because the result is taken only in the cycle after an
// operation's multiply.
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
  // the bucket starts full, as at an activation
  input  logic                       fill_i,
  output tokens_t                    tokens_o
);

  `include "mo_assert.svh"

  localparam int unsigned HALF_W = 16;
  localparam int unsigned RATE_HIGH_W = RATE_W - HALF_W;
  localparam int unsigned TIME_HIGH_W = REFILL_TIME_W - HALF_W;
  localparam int unsigned SUM_W = REFILL_TIME_W + RATE_W + 2;

  localparam bit HALVES_FIT = REFILL_TIME_W > HALF_W && REFILL_TIME_W <= 2 * HALF_W &&
      RATE_W > HALF_W && RATE_W <= 2 * HALF_W;

  `MO_STATIC_ASSERT(HALVES_FIT && TOKENS_W < SUM_W,
                    "mo_dba_refill: the partial products must cover the time and the rate")

  typedef logic [SUM_W-1:0] sum_t;

  logic    [               2*HALF_W-1:0] low_low_q;
  logic    [     HALF_W+RATE_HIGH_W-1:0] low_high_q;
  logic    [     TIME_HIGH_W+HALF_W-1:0] high_low_q;
  logic    [TIME_HIGH_W+RATE_HIGH_W-1:0] high_high_q;
  tokens_t                               tokens_q;
  logic    [                TOKEN_W-1:0] depth_q;
  bytes_t                                refund_q;
  logic                                  fill_q;
  sum_t                                  sum;
  sum_t                                  limit;

  // Partial products
  always_ff @(posedge clk_i) begin
    low_low_q   <= elapsed_i[HALF_W-1:0] * rate_i[HALF_W-1:0];
    low_high_q  <= elapsed_i[HALF_W-1:0] * rate_i[RATE_W-1:HALF_W];
    high_low_q  <= elapsed_i[REFILL_TIME_W-1:HALF_W] * rate_i[HALF_W-1:0];
    high_high_q <= elapsed_i[REFILL_TIME_W-1:HALF_W] * rate_i[RATE_W-1:HALF_W];
    tokens_q    <= tokens_i;
    depth_q     <= depth_i;
    refund_q    <= refund_i;
    fill_q      <= fill_i;
  end

  // Sum and clamp
  assign sum = sum_t'(tokens_q) + sum_t'(low_low_q) + (sum_t'(low_high_q) << HALF_W) +
      (sum_t'(high_low_q) << HALF_W) + (sum_t'(high_high_q) << (2 * HALF_W)) +
      (sum_t'(refund_q) << RATE_FRAC_W);
  assign limit = sum_t'({depth_q, RATE_FRAC_W'(0)});
  assign tokens_o = (fill_q || sum > limit) ? limit[TOKENS_W-1:0] : sum[TOKENS_W-1:0];

endmodule
