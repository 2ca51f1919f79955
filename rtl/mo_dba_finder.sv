// Round-robin pick among the LLIDs waiting for an output credit
module mo_dba_finder
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic  [NUM_LLIDS-1:0] marked_i,
  output logic                  found_o,
  output llid_t                 llid_o,
  input  logic                  taken_i
);

  `include "mo_assert.svh"

  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned GROUP_W = 2 ** OFFSET_W;
  localparam int unsigned GROUPS = (NUM_LLIDS + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_INDEX_W = LLID_W - OFFSET_W;
  localparam llid_t LAST_LLID = llid_t'(NUM_LLIDS - 1);

  `MO_STATIC_ASSERT(NUM_LLIDS >= 2 && NUM_LLIDS <= 2 ** LLID_W && LLID_W > OFFSET_W,
                    "mo_dba_finder: NUM_LLIDS does not fit the LLID width")

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [GROUP_INDEX_W-1:0] group_index_t;

  function automatic offset_t first_in_group(group_t bits);
    offset_t index;
    index = '0;
    for (int bit_index = GROUP_W - 1; bit_index >= 0; bit_index--) begin
      if (bits[bit_index]) begin
        index = offset_t'(bit_index);
      end
    end
    return index;
  endfunction

  logic         [GROUPS*GROUP_W-1:0] marked;
  llid_t                             start_q;
  group_index_t                      start_group;
  offset_t                           start_offset;
  group_t                            start_bits;

  logic         [        GROUPS-1:0] any_q;
  logic         [        GROUPS-1:0] any_upper_q;
  offset_t      [        GROUPS-1:0] first_q;
  group_index_t                      start_group_q;
  offset_t                           start_first_q;

  logic                              use_upper;
  logic         [        GROUPS-1:0] groups_found;
  group_index_t                      group_pick;
  offset_t                           offset_pick;

  always_comb begin
    marked                = '0;
    marked[NUM_LLIDS-1:0] = marked_i;
  end
  assign start_group  = start_q[LLID_W-1:OFFSET_W];
  assign start_offset = start_q[OFFSET_W-1:0];

  // Next LLID after the last one taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (taken_i) begin
      start_q <= (llid_o == LAST_LLID) ? '0 : llid_o + 1'b1;
    end
  end

  // Stage 1: each group's first marked LLID, and the first at or after start.
  // Only the start group is cut at the start offset, so it alone needs a
  // second search.
  assign start_bits = marked[start_group*GROUP_W+:GROUP_W] & ('1 << start_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q         <= '0;
      any_upper_q   <= '0;
      first_q       <= '0;
      start_group_q <= '0;
      start_first_q <= '0;
    end else begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_t bits;
        bits = marked[group*GROUP_W+:GROUP_W];
        any_q[group]   <= |bits;
        first_q[group] <= first_in_group(bits);
        if (group_index_t'(group) > start_group) begin
          any_upper_q[group] <= |bits;
        end else if (group_index_t'(group) == start_group) begin
          any_upper_q[group] <= |start_bits;
        end else begin
          any_upper_q[group] <= 1'b0;
        end
      end
      start_group_q <= start_group;
      start_first_q <= first_in_group(start_bits);
    end
  end

  // Stage 2: first group, wrapping to the lowest LLIDs when nothing lies
  // at or after start
  assign use_upper = |any_upper_q;
  assign groups_found = use_upper ? any_upper_q : any_q;

  always_comb begin
    group_pick = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (groups_found[group]) begin
        group_pick = group_index_t'(group);
      end
    end
  end

  assign offset_pick = (use_upper && group_pick == start_group_q) ? start_first_q :
      first_q[group_pick];

  assign found_o = |groups_found;
  assign llid_o = {group_pick, offset_pick};

  // Assertions
  `MO_ASSERT(taken_when_found_a, taken_i |-> found_o)
  if (NUM_LLIDS < 2 ** LLID_W) begin : g_found_range
    `MO_ASSERT(found_in_range_a, found_o |-> llid_o <= LAST_LLID)
  end

endmodule
