// LLID pool: one free bit per LLID and the lowest free LLID on offer.
// The offer comes out of a two-stage priority encoder (lowest bit in each
// group of 16, then the lowest group), so it trails the free vector by two
// cycles. Any allocation or free marks the offer unsettled until the encoder
// has caught up, and an allocation is only allowed on a settled offer.
module mo_llid_pool
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // take the offered LLID
  input  logic                  alloc_i,
  // give an LLID back
  input  logic                  free_valid_i,
  input  llid_t                 free_llid_i,
  // offer
  output logic                  settled_o,
  output logic                  any_free_o,
  output llid_t                 lowest_o,
  // state
  output logic  [NUM_LLIDS-1:0] free_o,
  output logic  [     LLID_W:0] free_count_o
);

  `include "mo_assert.svh"

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUP_INDEX_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_SELECT_W = LLID_W - GROUP_INDEX_W;
  localparam int unsigned NUM_GROUPS = (NUM_LLIDS + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PADDED_W = NUM_GROUPS * GROUP_W;
  localparam int unsigned ENCODER_STAGES = 2;
  localparam int unsigned SETTLE_W = $clog2(ENCODER_STAGES + 1);
  localparam logic [LLID_W:0] ALL_FREE = (LLID_W + 1)'(NUM_LLIDS);

  `MO_STATIC_ASSERT(NUM_LLIDS >= 1 && NUM_LLIDS <= MAX_LLIDS,
                    "mo_llid_pool: NUM_LLIDS must be 1 to MAX_LLIDS")

  function automatic logic [GROUP_INDEX_W-1:0] lowest_in_group(logic [GROUP_W-1:0] bits);
    logic [GROUP_INDEX_W-1:0] index;
    index = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = GROUP_INDEX_W'(i);
      end
    end
    return index;
  endfunction

  // Free vector and count
  logic  [NUM_LLIDS-1:0] free_q;
  logic  [     LLID_W:0] count_q;
  llid_t                 lowest_q;
  logic                  change;

  assign change = alloc_i || free_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q  <= '1;
      count_q <= ALL_FREE;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        if (alloc_i && lowest_q == llid_t'(l)) begin
          free_q[l] <= 1'b0;
        end else if (free_valid_i && free_llid_i == llid_t'(l)) begin
          free_q[l] <= 1'b1;
        end
      end
      if (alloc_i && !free_valid_i) begin
        count_q <= count_q - 1'b1;
      end else if (free_valid_i && !alloc_i) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Encoder stage 1, one group each
  logic [  PADDED_W-1:0]                    padded;
  logic [NUM_GROUPS-1:0]                    group_any_q;
  logic [NUM_GROUPS-1:0][GROUP_INDEX_W-1:0] group_index_q;

  always_comb begin
    padded = '0;
    padded[NUM_LLIDS-1:0] = free_q;
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any_q[g]   <= |padded[g*GROUP_W+:GROUP_W];
      group_index_q[g] <= lowest_in_group(padded[g*GROUP_W+:GROUP_W]);
    end
  end

  // Encoder stage 2, lowest group
  logic [GROUP_SELECT_W-1:0] group_select;
  logic [ GROUP_INDEX_W-1:0] group_index;
  logic                      any_q;

  always_comb begin
    group_select = '0;
    group_index  = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (group_any_q[g]) begin
        group_select = GROUP_SELECT_W'(g);
        group_index  = group_index_q[g];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    any_q    <= |group_any_q;
    lowest_q <= {group_select, group_index};
  end

  // Offer settles two cycles after the last change
  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SETTLE_W'(ENCODER_STAGES);
    end else if (change) begin
      settle_q <= SETTLE_W'(ENCODER_STAGES);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign settled_o    = settle_q == '0;
  assign any_free_o   = any_q;
  assign lowest_o     = lowest_q;
  assign free_o       = free_q;
  assign free_count_o = count_q;

  // Assertions
  logic [MAX_LLIDS-1:0] free_wide;
  logic [MAX_LLIDS-1:0] below_lowest;

  always_comb begin
    free_wide = '0;
    free_wide[NUM_LLIDS-1:0] = free_q;
  end

  assign below_lowest = (MAX_LLIDS'(1) << lowest_q) - 1'b1;

  `MO_ASSERT_KNOWN(alloc_known_a, alloc_i)
  `MO_ASSERT_KNOWN(free_known_a, free_valid_i)
  `MO_ASSERT_KNOWN(free_llid_known_a, free_llid_i, free_valid_i)
  `MO_ASSERT(alloc_settled_a, alloc_i |-> settle_q == '0 && any_q)
  `MO_ASSERT(alloc_is_free_a, alloc_i |-> free_wide[lowest_q])
  `MO_ASSERT(free_was_taken_a,
             free_valid_i |-> 32'(free_llid_i) < NUM_LLIDS && !free_wide[free_llid_i])
  `MO_ASSERT(count_matches_a, 32'(count_q) == $countones(free_q))
  `MO_ASSERT(
    settled_offer_a,
    settle_q == '0 |-> any_q == (free_q != '0) && (!any_q || (free_wide[lowest_q] && (free_wide & below_lowest) == '0)))
  `MO_COVER(empty_c, settle_q == '0 && !any_q)
  `MO_COVER(alloc_and_free_c, alloc_i && free_valid_i)

endmodule
