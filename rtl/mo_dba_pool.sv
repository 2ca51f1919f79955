// Excess pool shared by every LLID in a service cycle. An operation reads it
// in its sizing stage and changes it in its write stage, and operations are
// at least two cycles apart, so the next one always reads the new value.
module mo_dba_pool
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                clear_i,
  // value for the operation in its sizing stage
  output pool_t               pool_o,
  // change from the operation in its write stage
  input  logic                update_i,
  input  bytes_t              take_i,
  input  logic   [QLEN_W-1:0] give_i
);

  `include "mo_assert.svh"

  localparam pool_t POOL_MAX = '1;

  pool_t            pool_q;
  logic  [POOL_W:0] sum;

  // A boundary lands between two operations. The one sizing in the
  // boundary cycle reads an empty pool, and the one writing in it loses
  // its change with the rest of the old cycle's pool.
  assign pool_o = clear_i ? '0 : pool_q;

  assign sum = {1'b0, pool_q} - (POOL_W + 1)'(take_i) + (POOL_W + 1)'(give_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q <= '0;
    end else if (clear_i) begin
      pool_q <= '0;
    end else if (update_i) begin
      pool_q <= sum[POOL_W] ? POOL_MAX : sum[POOL_W-1:0];
    end
  end

  `MO_ASSERT(take_within_pool_a, update_i && !clear_i |-> 32'(take_i) <= 32'(pool_q))

  `MO_COVER(pool_cleared_c, clear_i && pool_q != '0)

endmodule
