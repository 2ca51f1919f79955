// Grant size from the refilled buckets, the window and the excess pool. Every
// bound is compared in parallel, so the pool is read and the size settled in
// one stage.
module mo_dba_size
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input  sla_class_e               sla_class_i,
  // Gw = min(Q, W) and min(Q, min_grant_bytes)
  input  bytes_t                   window_part_i,
  input  bytes_t                   minimum_part_i,
  // whole bytes of the refilled buckets
  input  logic       [TOKEN_W-1:0] cir_bytes_i,
  input  logic       [TOKEN_W-1:0] pir_bytes_i,
  input  logic       [ QLEN_W-1:0] excess_cap_i,
  input  pool_t                    pool_i,
  output bytes_t                   total_o,
  output bytes_t                   committed_o,
  output logic                     sufficient_o
);

  `include "mo_assert.svh"

  localparam int unsigned WIDE_W = POOL_W + 1;

  // C + E must not wrap, and every bound must fit a grant
  `MO_STATIC_ASSERT(POOL_W >= TOKEN_W && TOKEN_W <= BYTES_W && QLEN_W <= BYTES_W,
                    "mo_dba_size: the sums are sized for a 24-bit pool and 20-bit buckets")

  typedef logic [WIDE_W-1:0] wide_t;

  wide_t  committed_bytes;
  wide_t  peak_bytes;
  wide_t  window_part;
  wide_t  minimum_part;
  wide_t  with_cap;
  wide_t  with_pool;
  wide_t  peak_bound;
  wide_t  excess_bound;
  bytes_t best_total;
  bytes_t best_committed;
  bytes_t assured_total;

  assign committed_bytes = wide_t'(cir_bytes_i);
  assign peak_bytes = wide_t'(pir_bytes_i);
  assign window_part = wide_t'(window_part_i);
  assign minimum_part = wide_t'(minimum_part_i);

  // Assured: min(Gw, C)
  assign assured_total = bytes_t'((committed_bytes < window_part) ? committed_bytes : window_part);

  // Best effort
  // G = Gc + Ge folds into min(Gw, P, C + min(X, E)), and Gc = min(Gw, P, C).
  // The two sums with C are formed beside the X and E compare, not after it.
  assign with_cap = committed_bytes + wide_t'(excess_cap_i);
  assign with_pool = committed_bytes + wide_t'(pool_i);
  assign peak_bound = (peak_bytes < window_part) ? peak_bytes : window_part;
  assign excess_bound = (wide_t'(excess_cap_i) < wide_t'(pool_i)) ? with_cap : with_pool;
  assign best_total = bytes_t'((excess_bound < peak_bound) ? excess_bound : peak_bound);
  assign best_committed = bytes_t'((committed_bytes < peak_bound) ? committed_bytes : peak_bound);

  always_comb begin
    total_o      = '0;
    committed_o  = '0;
    sufficient_o = 1'b0;
    if (sla_class_i == CLASS_ASSURED) begin
      total_o      = assured_total;
      committed_o  = assured_total;
      sufficient_o = assured_total >= minimum_part_i;
    end else if (sla_class_i == CLASS_BEST_EFFORT) begin
      total_o      = best_total;
      committed_o  = best_committed;
      sufficient_o = peak_bound >= minimum_part && excess_bound >= minimum_part;
    end
  end

endmodule
