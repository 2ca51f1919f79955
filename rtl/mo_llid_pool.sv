// LLID pool: one free bit per LLID and the lowest free LLID on offer.
// The offer comes out of a two-stage priority encoder (lowest bit in each
// group of 16, then the lowest group), so it trails the free vector by two
// cycles. Any change marks the offer unsettled until the encoder has caught
// up, and an allocation is only allowed on a settled offer. An LLID freed
// while a discovery window is open, or allocated since the last window
// closed, is held out of the free vector until the window closes, so no
// LLID is allocated twice in one window. The caller tells which freed LLIDs
// were allocated since the close, from its own table.
module mo_llid_pool
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // take the offered LLID, presented on llid_i
  input  logic                  alloc_i,
  // give an LLID back
  input  logic                  free_valid_i,
  input  llid_t                 llid_i,
  input  logic                  free_taken_i,
  // discovery window in progress, and its close
  input  logic                  window_open_i,
  input  logic                  window_close_i,
  // offer
  output logic                  settled_o,
  output logic                  any_free_o,
  output llid_t                 lowest_o,
  // state
  output logic  [NUM_LLIDS-1:0] free_o,
  output logic  [NUM_LLIDS-1:0] held_o,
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

  // Free and held vectors and the counts
  // Within a cycle a free comes first, then the close, then the allocation.
  // A close thus releases an LLID freed in its own cycle, and an allocation
  // in the close cycle counts for the next window.
  logic  [NUM_LLIDS-1:0] free_q;
  logic  [NUM_LLIDS-1:0] held_q;
  logic  [NUM_LLIDS-1:0] free_d;
  logic  [NUM_LLIDS-1:0] held_d;
  logic  [     LLID_W:0] count_q;
  logic  [     LLID_W:0] count_d;
  logic  [     LLID_W:0] held_count_q;
  logic  [     LLID_W:0] held_count_d;
  logic                  free_holds;
  llid_t                 lowest_q;
  logic                  change;

  assign change     = alloc_i || free_valid_i || window_close_i;
  assign free_holds = window_open_i || free_taken_i;

  always_comb begin
    free_d = free_q;
    held_d = held_q;
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (free_valid_i && llid_i == llid_t'(l)) begin
        if (free_holds) begin
          held_d[l] = 1'b1;
        end else begin
          free_d[l] = 1'b1;
        end
      end
    end
    if (window_close_i) begin
      free_d = free_d | held_d;
      held_d = '0;
    end
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (alloc_i && llid_i == llid_t'(l)) begin
        free_d[l] = 1'b0;
      end
    end
  end

  always_comb begin
    count_d      = count_q;
    held_count_d = held_count_q;
    if (free_valid_i && free_holds) begin
      held_count_d = held_count_d + 1'b1;
    end else if (free_valid_i) begin
      count_d = count_d + 1'b1;
    end
    if (window_close_i) begin
      count_d      = count_d + held_count_d;
      held_count_d = '0;
    end
    if (alloc_i) begin
      count_d = count_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      held_q       <= '0;
      count_q      <= ALL_FREE;
      held_count_q <= '0;
    end else begin
      free_q       <= free_d;
      held_q       <= held_d;
      count_q      <= count_d;
      held_count_q <= held_count_d;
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
  assign held_o       = held_q;
  assign free_count_o = count_q;

  // Assertions
  logic [MAX_LLIDS-1:0] free_wide;
  logic [MAX_LLIDS-1:0] below_lowest;

  always_comb begin
    free_wide = '0;
    free_wide[NUM_LLIDS-1:0] = free_q;
  end

  assign below_lowest = (MAX_LLIDS'(1) << lowest_q) - 1'b1;

  // LLIDs allocated since the last close, kept here only to check the
  // caller's answer
`ifndef SYNTHESIS
  logic [MAX_LLIDS-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (window_close_i) begin
        taken_q <= '0;
      end
      if (alloc_i) begin
        taken_q[lowest_q] <= 1'b1;
      end
    end
  end
`endif

  `MO_ASSERT_KNOWN(alloc_known_a, alloc_i)
  `MO_ASSERT_KNOWN(free_known_a, free_valid_i)
  `MO_ASSERT_KNOWN(free_llid_known_a, llid_i, free_valid_i)
  `MO_ASSERT(alloc_settled_a, alloc_i |-> settle_q == '0 && any_q)
  `MO_ASSERT(alloc_is_free_a, alloc_i |-> free_wide[lowest_q])
  `MO_ASSERT(alloc_offered_a, alloc_i |-> llid_i == lowest_q && !free_valid_i)
  `MO_ASSERT(free_was_taken_a, free_valid_i |-> 32'(llid_i) < NUM_LLIDS && !free_wide[llid_i])
  `MO_ASSERT(count_matches_a, 32'(count_q) == $countones(free_q))
  `MO_ASSERT_KNOWN(window_open_known_a, window_open_i)
  `MO_ASSERT_KNOWN(window_close_known_a, window_close_i)
  `MO_ASSERT(held_count_matches_a, 32'(held_count_q) == $countones(held_q))
  `MO_ASSERT(held_not_free_a, (held_q & free_q) == '0)
  `MO_ASSERT(taken_not_free_a, (taken_q & free_wide) == '0)
  `MO_ASSERT(alloc_once_per_window_a, alloc_i |-> !taken_q[lowest_q])
  `MO_ASSERT(free_taken_matches_a, free_valid_i |-> free_taken_i == taken_q[llid_i])
  `MO_ASSERT(close_releases_held_a, window_close_i |=> held_q == '0)
  `MO_ASSERT(
    settled_offer_a,
    settle_q == '0 |-> any_q == (free_q != '0) && (!any_q || (free_wide[lowest_q] && (free_wide & below_lowest) == '0)))
  `MO_COVER(empty_c, settle_q == '0 && !any_q)
  `MO_COVER(free_held_in_window_c, free_valid_i && window_open_i)
  `MO_COVER(free_held_after_alloc_c, free_valid_i && !window_open_i && free_taken_i)
  `MO_COVER(close_releases_c, window_close_i && held_q != '0)

endmodule
