// Sums of a request's queue lengths over three stages: the running sums that
// the one-stage split needs, the total Q, and Q against the window and the
// minimum grant. Lengths go in at the RAM data stage and the results come out
// registered three cycles later, with the window and minimum taken in the
// cycle before that.
module mo_dba_request
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input  logic                   clk_i,
  input  qlens_t                 lengths_i,
  input  logic      [QLEN_W-1:0] window_i,
  input  logic      [QLEN_W-1:0] minimum_i,
  output bytes_t                 total_o,
  output prefixes_t              prefix_o,
  output bytes_t                 window_part_o,
  output bytes_t                 minimum_part_o,
  output logic      [QLEN_W-1:0] unused_o
);

  `include "mo_assert.svh"

  `MO_STATIC_ASSERT(NUM_QUEUES == 8, "mo_dba_request: the sum tree is written for eight queues")

  qlen_t     [      3:0] even_q;
  bytes_t    [      3:0] pairs_q;
  qlen_t                 queue0_q;
  qlen_t                 queue4_q;
  bytes_t                head2_q;
  bytes_t                head3_q;
  bytes_t                head4_q;
  bytes_t                tail2_q;
  bytes_t                tail3_q;
  bytes_t                tail4_q;
  bytes_t                total;
  prefixes_t             prefix;
  logic      [BYTES_W:0] unused_wide;

  // Pairs
  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < 4; pair++) begin
      even_q[pair]  <= lengths_i[2*pair];
      pairs_q[pair] <= bytes_t'(lengths_i[2*pair]) + bytes_t'(lengths_i[2*pair+1]);
    end
  end

  // Quads and the first running sums
  always_ff @(posedge clk_i) begin
    queue0_q <= even_q[0];
    queue4_q <= even_q[2];
    head2_q  <= pairs_q[0];
    head3_q  <= pairs_q[0] + bytes_t'(even_q[1]);
    head4_q  <= pairs_q[0] + pairs_q[1];
    tail2_q  <= pairs_q[2];
    tail3_q  <= pairs_q[2] + bytes_t'(even_q[3]);
    tail4_q  <= pairs_q[2] + pairs_q[3];
  end

  // Last running sums, the total and the limits
  assign total       = head4_q + tail4_q;
  assign prefix[0]   = bytes_t'(queue0_q);
  assign prefix[1]   = head2_q;
  assign prefix[2]   = head3_q;
  assign prefix[3]   = head4_q;
  assign prefix[4]   = head4_q + bytes_t'(queue4_q);
  assign prefix[5]   = head4_q + tail2_q;
  assign prefix[6]   = head4_q + tail3_q;

  assign unused_wide = {1'b0, bytes_t'(window_i)} - {1'b0, total};

  always_ff @(posedge clk_i) begin
    total_o        <= total;
    prefix_o       <= prefix;
    window_part_o  <= unused_wide[BYTES_W] ? bytes_t'(window_i) : total;
    minimum_part_o <= (total > bytes_t'(minimum_i)) ? bytes_t'(minimum_i) : total;
    unused_o       <= unused_wide[BYTES_W] ? '0 : unused_wide[QLEN_W-1:0];
  end

endmodule
