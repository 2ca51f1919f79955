// Refill reference, shared by the refill proof and the cut of the DBA proof
localparam int unsigned REFERENCE_W = REFILL_TIME_W + RATE_W + 2;
localparam int unsigned REFERENCE_HALF_W = 16;

typedef logic [REFERENCE_W-1:0] reference_t;

// Rate x elapsed, written as (eh 2^16 + el)(rh 2^16 + rl) over the halves
function automatic reference_t refill_product(refill_time_t elapsed, logic [RATE_W-1:0] rate);
  logic [  REFERENCE_HALF_W-1:0] elapsed_low;
  logic [  REFERENCE_HALF_W-1:0] rate_low;
  logic [REFILL_TIME_W-REFERENCE_HALF_W-1:0] elapsed_high;
  logic [RATE_W-REFERENCE_HALF_W-1:0] rate_high;
  logic [2*REFERENCE_HALF_W-1:0] low_low;
  logic [RATE_W-1:0] low_high;
  logic [REFILL_TIME_W-1:0] high_low;
  logic [REFILL_TIME_W+RATE_W-2*REFERENCE_HALF_W-1:0] high_high;
  elapsed_low = elapsed[REFERENCE_HALF_W-1:0];
  elapsed_high = elapsed[REFILL_TIME_W-1:REFERENCE_HALF_W];
  rate_low = rate[REFERENCE_HALF_W-1:0];
  rate_high = rate[RATE_W-1:REFERENCE_HALF_W];
  low_low = elapsed_low * rate_low;
  low_high = elapsed_low * rate_high;
  high_low = elapsed_high * rate_low;
  high_high = elapsed_high * rate_high;
  return reference_t'(low_low) + (reference_t'(low_high) << REFERENCE_HALF_W) +
      (reference_t'(high_low) << REFERENCE_HALF_W) +
      (reference_t'(high_high) << (2 * REFERENCE_HALF_W));
endfunction

// min(depth, tokens + product + refund) in the buckets' fixed point, or the
// depth on a fill
function automatic tokens_t refill_expected(tokens_t tokens, reference_t product, bytes_t refund,
                                            logic [TOKEN_W-1:0] depth, logic fill);
  reference_t sum;
  reference_t limit;
  sum = reference_t'(tokens) + product + (reference_t'(refund) << RATE_FRAC_W);
  limit = reference_t'(depth) << RATE_FRAC_W;
  return (fill || sum > limit) ? TOKENS_W'(limit) : TOKENS_W'(sum);
endfunction
