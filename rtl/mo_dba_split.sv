// Strict-priority split of a grant's bytes over the reported queues, queue 0
// first, in one stage. Queue n starts at the sum of the queues ahead of it,
// which the request sums bring along, so every queue compares the grant with
// its own start and end at once. Each queue gets the smaller of its report
// and what is left, and its bitmap bit when that is nonzero.
module mo_dba_split
  import mo_pkg::*;
  import mo_dba_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  // total_bytes is the grant size and lengths the reported queues
  input  logic       valid_i,
  input  grant_req_t request_i,
  input  prefixes_t  prefix_i,
  output logic       valid_o,
  output grant_req_t grant_o
);

  `include "mo_assert.svh"

  `MO_STATIC_ASSERT(SPLIT_PREFIXES + 1 == NUM_QUEUES,
                    "mo_dba_split: one running sum for each queue after the first")

  grant_req_t grant;

  bytes_t [NUM_QUEUES-1:0] start;

  assign start = {prefix_i, BYTES_W'(0)};

  always_comb begin
    bytes_t room;

    grant        = request_i;
    grant.bitmap = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      room = request_i.total_bytes - start[queue];
      if (request_i.total_bytes <= start[queue]) begin
        grant.lengths[queue] = '0;
      end else if (room < bytes_t'(request_i.lengths[queue])) begin
        grant.lengths[queue] = qlen_t'(room);
      end
      grant.bitmap[queue] = grant.lengths[queue] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      grant_o <= grant;
    end
  end

endmodule
