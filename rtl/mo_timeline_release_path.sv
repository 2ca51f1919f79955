// Release path of the timeline. A release from the calendar takes its own
// four stages to the output stage, so it never queues behind dynamic
// requests. Stage A looks up the RTT, ahead of the dynamic stage 1 at the
// shared port, while the burst length (or in the OFDMA build the block count)
// is computed beside it. Stage B forms A* - RTT, stage C rounds it to the
// start time S and takes the group's blocks, and stage D offers the finished
// descriptor, which the output stage takes ahead of the placement stage.
module mo_timeline_release_path
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS,
  parameter variant_e    VARIANT   = VARIANT_TDMA
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  cfg_t                       cfg_i,
  input  logic       [NUM_LLIDS-1:0] active_i,
  input  epoch_t     [NUM_LLIDS-1:0] epoch_i,
  input  logic                       walkers_start_i,
  // configuration terms
  input  tq_t                        egress_margin_i,
  input  tq_t                        member_margin_i,
  input  logic       [ DUR_TQ_W-1:0] frame_length_i,
  // releases from the calendar
  input  logic                       release_valid_i,
  output logic                       release_ready_o,
  input  llid_t                      release_llid_i,
  input  logic       [   QLEN_W-1:0] release_bytes_i,
  input  time_t                      release_arrival_i,
  // RTT look-ups of stage 1 and the shared port
  input  logic                       stage_lookup_valid_i,
  output logic                       stage_lookup_ready_o,
  input  llid_t                      stage_lookup_llid_i,
  output logic                       stage_rsp_valid_o,
  output logic                       rtt_req_valid_o,
  input  logic                       rtt_req_ready_i,
  output llid_t                      rtt_req_llid_o,
  input  logic                       rtt_rsp_valid_i,
  input  rtt_t                       rtt_rsp_i,
  // tail
  input  time_t                      tail_i,
  input  logic                       tail_valid_i,
  // placed release to the output stage
  output logic                       valid_o,
  input  logic                       take_i,
  output gate_desc_t                 desc_o,
  output logic                       silent_o,
  output time_t                      tail_o,
  output time_t                      earliest_o
);

  `include "mo_assert.svh"

  localparam int unsigned LLID_INDEX_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam int unsigned RTT_W = $bits(rtt_t);
  localparam int unsigned MULT_W = $bits(cfg_i.coding_mult);
  localparam int unsigned BLOCKS_W = BLOCK_W + 1;
  localparam int unsigned SIDE_DEPTH = 2;
  localparam int unsigned SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int unsigned OWNER_DEPTH = 8;
  localparam int unsigned OWNER_COUNT_W = $clog2(OWNER_DEPTH + 1);
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;
  localparam qmask_t ALL_QUEUES = '1;
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam phase_t ROUND_UP_PHASE = 3'd3;

  function automatic logic llid_active(logic [NUM_LLIDS-1:0] active, llid_t llid);
    if (32'(llid) >= NUM_LLIDS) return 1'b0;
    return active[LLID_INDEX_W'(llid)];
  endfunction

  function automatic epoch_t llid_epoch(epoch_t [NUM_LLIDS-1:0] epoch, llid_t llid);
    if (32'(llid) >= NUM_LLIDS) return '0;
    return epoch[LLID_INDEX_W'(llid)];
  endfunction

  // Stage A, RTT look-up
  // A look-up of stage 1 that the port did not accept stays on the port, so
  // its request never changes before it is taken.
  logic       a_valid_q;
  gate_desc_t a_desc_q;
  logic       a_looked_q;
  logic       a_go;
  logic       own_lookup;
  logic       own_accept;
  logic       hold_q;
  logic       release_take;
  gate_desc_t taken_desc;
  logic       b_valid_q;
  logic       b_go;

  assign release_ready_o = !a_valid_q || a_go;
  assign release_take = release_valid_i && release_ready_o;
  assign own_lookup = a_valid_q && !a_looked_q && !hold_q;
  assign own_accept = own_lookup && rtt_req_ready_i;
  assign a_go = a_valid_q && (a_looked_q || own_accept) && (!b_valid_q || b_go);

  assign rtt_req_valid_o = own_lookup || stage_lookup_valid_i;
  assign rtt_req_llid_o = own_lookup ? a_desc_q.llid : stage_lookup_llid_i;
  assign stage_lookup_ready_o = rtt_req_ready_i && !own_lookup;

  // A fixed grant carries its scheduled arrival A* until stage D. An OFDMA
  // reservation frame keeps A* with its cycle phase as its arrival, because
  // rounding it to a TQ edge would add up to 4 cycles to the members' own
  // 2 cycles of rounding and break the 1 TQ bound.
  always_comb begin
    taken_desc              = '0;
    taken_desc.kind         = GRANT_FIXED;
    taken_desc.llid         = release_llid_i;
    taken_desc.epoch        = llid_epoch(epoch_i, release_llid_i);
    taken_desc.bitmap       = qmask_t'(1);
    taken_desc.force_report = ALL_QUEUES;
    taken_desc.lengths[0]   = release_bytes_i;
    taken_desc.total_bytes  = bytes_t'(release_bytes_i);
    taken_desc.arrival      = release_arrival_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q  <= 1'b0;
      a_looked_q <= 1'b0;
      hold_q     <= 1'b0;
    end else begin
      hold_q <= stage_lookup_valid_i && !own_lookup && !rtt_req_ready_i;
      if (release_take) begin
        a_valid_q  <= 1'b1;
        a_looked_q <= 1'b0;
      end else if (a_go) begin
        a_valid_q <= 1'b0;
      end else if (own_accept) begin
        a_looked_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_take) begin
      a_desc_q <= taken_desc;
    end
  end

  // Response owners, in look-up order
  logic                     owner_ready;
  logic                     owner_valid;
  logic                     owner_own;
  logic [OWNER_COUNT_W-1:0] owner_count;

  mo_fifo #(
    .WIDTH(1),
    .DEPTH(OWNER_DEPTH)
  ) u_owners (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rtt_req_valid_o && rtt_req_ready_i),
    .push_ready_o(owner_ready),
    .push_data_i (own_lookup),
    .pop_valid_o (owner_valid),
    .pop_ready_i (rtt_rsp_valid_i),
    .pop_data_o  (owner_own),
    .count_o     (owner_count)
  );

  assign stage_rsp_valid_o = rtt_rsp_valid_i && !owner_own;

  // Own responses and lengths
  // Both belong to the releases in stages A and B, so two entries always
  // have room. The OFDMA build counts blocks with the block reciprocal and
  // no overheads.
  cfg_t                    length_cfg;
  logic                    length_valid;
  logic [    DUR_TQ_W-1:0] length_tq;
  logic                    length_tag;
  logic                    rtt_ready;
  logic                    rtt_valid;
  logic                    rtt_pop;
  logic [       RTT_W-1:0] rtt_data;
  logic [SIDE_COUNT_W-1:0] rtt_count;
  logic                    held_length_ready;
  logic                    held_length_valid;
  logic [    DUR_TQ_W-1:0] held_length;
  logic [SIDE_COUNT_W-1:0] held_length_count;

  always_comb begin
    length_cfg = cfg_i;
    if (OFDMA) begin
      length_cfg.coding_mult  = MULT_W'(cfg_i.ofdma_block_recip);
      length_cfg.laser_on_tq  = '0;
      length_cfg.sync_tq      = '0;
      length_cfg.laser_off_tq = '0;
    end
  end

  mo_timeline_length u_length (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (length_cfg),
    .valid_i    (release_take),
    .bytes_i    (bytes_t'(release_bytes_i)),
    .tag_i      (1'b0),
    .valid_o    (length_valid),
    .length_tq_o(length_tq),
    .tag_o      (length_tag)
  );

  mo_fifo #(
    .WIDTH(DUR_TQ_W),
    .DEPTH(SIDE_DEPTH)
  ) u_lengths (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(length_valid),
    .push_ready_o(held_length_ready),
    .push_data_i (length_tq),
    .pop_valid_o (held_length_valid),
    .pop_ready_i (b_go),
    .pop_data_o  (held_length),
    .count_o     (held_length_count)
  );

  mo_fifo #(
    .WIDTH(RTT_W),
    .DEPTH(SIDE_DEPTH)
  ) u_responses (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rtt_rsp_valid_i && owner_own),
    .push_ready_o(rtt_ready),
    .push_data_i (rtt_rsp_i),
    .pop_valid_o (rtt_valid),
    .pop_ready_i (rtt_pop),
    .pop_data_o  (rtt_data),
    .count_o     (rtt_count)
  );

  // Stage B, A* - RTT
  gate_desc_t                b_desc_q;
  rtt_t                      response;
  logic                      c_valid_q;
  gate_desc_t                c_desc_q;
  rtt_t                      c_rtt_q;
  time_t                     c_delta_q;
  logic       [BLOCKS_W-1:0] c_blocks_q;
  logic                      c_go;

  assign response = rtt_t'(rtt_data);
  assign b_go = b_valid_q && rtt_valid && held_length_valid && (!c_valid_q || c_go);
  assign rtt_pop = b_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      if (a_go) begin
        b_valid_q <= 1'b1;
      end else if (b_go) begin
        b_valid_q <= 1'b0;
      end

      if (b_go) begin
        c_valid_q <= 1'b1;
      end else if (c_go) begin
        c_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_go) begin
      b_desc_q <= a_desc_q;
    end

    if (b_go) begin
      c_desc_q           <= b_desc_q;
      c_desc_q.length_tq <= OFDMA ? frame_length_i : held_length;
      c_rtt_q            <= response;
      c_delta_q          <= time_sub(b_desc_q.arrival, rtt_to_time(response));
      if (32'(held_length) > NUM_BLOCKS) begin
        c_blocks_q <= BLOCKS_W'(NUM_BLOCKS);
      end else begin
        c_blocks_q <= BLOCKS_W'(held_length);
      end
    end
  end

  // Reservation groups
  // The members of a group share their arrival and come one after the
  // other, so a release with the arrival of the one before it takes the
  // next blocks, and any other starts again at block 0.
  logic [BLOCKS_W-1:0] block_first;
  logic [BLOCKS_W-1:0] block_end;

  assign block_end = block_first + c_blocks_q;

  if (OFDMA) begin : g_groups
    logic                 group_valid_q;
    time_t                group_arrival_q;
    logic  [BLOCKS_W-1:0] group_next_q;

    assign block_first = group_valid_q && c_desc_q.arrival == group_arrival_q ? group_next_q : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_valid_q   <= 1'b0;
        group_arrival_q <= '0;
        group_next_q    <= '0;
      end else if (walkers_start_i) begin
        group_valid_q <= 1'b0;
      end else if (c_go) begin
        group_valid_q   <= 1'b1;
        group_arrival_q <= c_desc_q.arrival;
        group_next_q    <= block_end;
      end
    end
  end else begin : g_no_groups
    logic unused_start;

    assign block_first  = '0;
    assign unused_start = walkers_start_i;
  end

  // Stage C, start time and end of the reservation
  // S = round_nearest(A* - RTT), so a fixed grant, and every member of a
  // reservation frame, arrives within two cycles of A*
  logic       d_valid_q;
  gate_desc_t d_desc_q;
  rtt_t       d_rtt_q;
  tq_t        d_start_q;
  time_t      d_end_q;
  logic       d_silent_q;

  assign c_go = c_valid_q && (!d_valid_q || take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (c_go) begin
      d_valid_q <= 1'b1;
    end else if (take_i) begin
      d_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_go) begin
      d_desc_q <= c_desc_q;
      if (OFDMA) begin
        d_desc_q.block_first <= BLOCK_W'(block_first);
        d_desc_q.block_last  <= BLOCK_W'(block_end - 1'b1);
      end
      d_rtt_q <= c_rtt_q;
      d_start_q <= c_delta_q.tq + TQ_W'(c_delta_q.phase >= ROUND_UP_PHASE);
      d_end_q <= time_add(
        c_desc_q.arrival,
        '{tq: TQ_W'(c_desc_q.length_tq) + TQ_W'(cfg_i.guard_tq), phase: TWO_CYCLES.phase}
      );
      d_silent_q <= !llid_active(active_i, c_desc_q.llid);
    end
  end

  // Stage D, the placed release
  // The arrival is (S, 0) + RTT, and an OFDMA member keeps its frame's
  // arrival. The tail moves past the reservation unless it already is.
  always_comb begin
    desc_o          = d_desc_q;
    desc_o.start_tq = d_start_q;
    if (OFDMA) begin
      desc_o.latest_egress_tq = d_start_q - member_margin_i;
    end else begin
      desc_o.arrival          = time_add(tq_to_time(d_start_q), rtt_to_time(d_rtt_q));
      desc_o.latest_egress_tq = d_start_q - egress_margin_i;
    end
  end

  time_t member_arrival;
  tq_t   member_offset;

  assign member_arrival = time_add(tq_to_time(d_start_q), rtt_to_time(d_rtt_q));
  assign member_offset  = time_sub(time_add(member_arrival, TWO_CYCLES), d_desc_q.arrival).tq;

  assign valid_o        = d_valid_q;
  assign silent_o       = d_silent_q;
  assign tail_o         = !tail_valid_i || time_before(tail_i, d_end_q) ? d_end_q : tail_i;
  assign earliest_o     = d_desc_q.arrival;

  logic unused_inputs;

  assign unused_inputs = ^{
    cfg_i, length_tag, owner_ready, owner_valid, owner_count, rtt_ready, rtt_count,
    held_length_ready, held_length_count
  };

  `MO_ASSERT_KNOWN(release_ready_known_a, rtt_req_ready_i)
  `MO_ASSERT_KNOWN(response_known_a, rtt_rsp_i, rtt_rsp_valid_i)
  `MO_ASSERT_HANDSHAKE(release_handshake_a, release_valid_i, release_ready_o, {
                       release_llid_i, release_bytes_i, release_arrival_i})
  `MO_ASSERT_HANDSHAKE(lookup_handshake_a, rtt_req_valid_o, rtt_req_ready_i, rtt_req_llid_o)
  `MO_ASSERT(owner_room_a, rtt_req_valid_o && rtt_req_ready_i |-> owner_ready)
  `MO_ASSERT(owner_known_a, rtt_rsp_valid_i |-> owner_valid)
  `MO_ASSERT(response_room_a, rtt_rsp_valid_i && owner_own |-> rtt_ready)
  `MO_ASSERT(length_room_a, length_valid |-> held_length_ready)
  `MO_ASSERT(take_offered_a, take_i |-> d_valid_q)
  `MO_ASSERT(start_within_two_a, d_valid_q |-> member_offset == '0)
  if (OFDMA) begin : g_ofdma_checks
    `MO_ASSERT(group_blocks_a, c_go |-> block_end <= BLOCKS_W'(NUM_BLOCKS))
    `MO_ASSERT(member_lookup_only_a, stage_lookup_valid_i == 1'b0)
  end
  `MO_COVER(lookup_held_c, own_lookup == 1'b0 && a_valid_q && !a_looked_q)
  `MO_COVER(release_queued_c, release_valid_i && !release_ready_o)

endmodule
