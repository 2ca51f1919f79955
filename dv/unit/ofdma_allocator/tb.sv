// Random test of mo_ofdma_allocator against a frame and member model
module tb_ofdma_allocator;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_ofdma_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned PHASE_LIMIT = 1_500_000;
  localparam int unsigned MOVE_EXTRA_TQ = 480;
  localparam int unsigned REPORT_BYTES_ON_WIRE = 84;
  localparam int unsigned FRAME_LIMIT = 256;
  localparam int unsigned MEMBER_LIMIT = 512;
  localparam int unsigned STALL_CHECK_CYCLES = 400;
  localparam int unsigned HISTORY = 1024;

  typedef class frame_c;

  // One member GATE as the builder received it
  class member_c;
    gate_desc_t gate;
    frame_c     frame;
    bit         cancelled;
    bit         picked;
  endclass

  // One frame as the timeline placed it
  class frame_c;
    int unsigned     index;
    tq_t             arrival;
    tq_t             close;
    tq_t             close_move;
    time_t           request_now;
    bit              placed;
    bit              completed;
    longint unsigned complete_cycle;
    burst_result_e   result;
    int unsigned     next_block;
    member_c         members[$];
    bit              live;
    bit              reservation;
    int unsigned     entry;
  endclass

  // One request taken by the allocator, with what we expect of it
  class request_c;
    grant_req_t      grant;
    bit              moved;
    tq_t             moved_from;
    grant_req_t      expected;
    int unsigned     blocks;
    bit              trimmed;
    bytes_t          refund;
    longint unsigned accept_cycle;
  endclass

  logic                clk = 1'b0;
  logic                rst_n;
  time_t               now;
  cfg_t                cfg;
  logic                grant_valid;
  logic                grant_ready;
  grant_req_t          grant;
  logic                ack_valid;
  logic                ack_ready;
  grant_req_t          ack;
  logic                move_valid;
  logic                move_ready;
  gate_desc_t          move;
  logic                move_pending;
  logic                cancel_valid;
  cancel_t             cancel;
  logic                cancel_refused;
  logic                lookup_valid;
  logic                lookup_ready;
  llid_t               lookup_llid;
  logic                response_valid;
  rtt_t                response;
  logic                frame_valid;
  logic                frame_ready;
  ofdma_frame_req_t    frame_request;
  logic                placed_valid;
  ofdma_frame_placed_t placed;
  logic                gate_valid;
  logic                gate_ready;
  gate_desc_t          gate;
  logic                gate_waiting;
  logic                refund_valid;
  logic                refund_ready;
  refund_t             refund;
  logic                monitor_valid;
  logic                monitor_ready;
  completion_t         monitor;
  logic                completion_valid;
  logic                completion_ready;
  completion_t         completion;
  epoch_t [MAX_LLIDS-1:0] epochs;
  logic                stale_cancel;
  logic                verdict_valid;
  frame_verdict_t      verdict;
  logic                stat_valid;
  logic                stat_ready;
  stat_event_t         stat;
  logic                reservation_valid;
  logic                reservation_ready;
  reservation_member_t reservation;

  always #1.6 clk = ~clk;

  mo_ofdma_allocator u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .now_i               (now),
    .cfg_i               (cfg),
    .epoch_i             (epochs),
    .grant_valid_i       (grant_valid),
    .grant_ready_o       (grant_ready),
    .grant_i             (grant),
    .ack_grant_valid_i   (ack_valid),
    .ack_grant_ready_o   (ack_ready),
    .ack_grant_i         (ack),
    .move_valid_i        (move_valid),
    .move_ready_o        (move_ready),
    .move_i              (move),
    .move_pending_i      (move_pending),
    .cancel_valid_i      (cancel_valid),
    .cancel_i            (cancel),
    .cancel_refused_o    (cancel_refused),
    .stale_cancel_o      (stale_cancel),
    .rtt_req_valid_o     (lookup_valid),
    .rtt_req_ready_i     (lookup_ready),
    .rtt_req_llid_o      (lookup_llid),
    .rtt_rsp_valid_i     (response_valid),
    .rtt_rsp_i           (response),
    .frame_req_valid_o   (frame_valid),
    .frame_req_ready_i   (frame_ready),
    .frame_req_o         (frame_request),
    .frame_placed_valid_i(placed_valid),
    .frame_placed_i      (placed),
    .gate_valid_o        (gate_valid),
    .gate_ready_i        (gate_ready),
    .gate_o              (gate),
    .gate_waiting_o      (gate_waiting),
    .refund_valid_o      (refund_valid),
    .refund_ready_i      (refund_ready),
    .refund_o            (refund),
    .monitor_valid_i     (monitor_valid),
    .monitor_ready_o     (monitor_ready),
    .monitor_i           (monitor),
    .completion_valid_o  (completion_valid),
    .completion_ready_i  (completion_ready),
    .completion_o        (completion),
    .verdict_valid_o     (verdict_valid),
    .verdict_o           (verdict),
    .stat_valid_o        (stat_valid),
    .stat_ready_i        (stat_ready),
    .stat_o              (stat),
    .reservation_valid_i (reservation_valid),
    .reservation_ready_o (reservation_ready),
    .reservation_i       (reservation)
  );

  string name;
  longint unsigned cycle;

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_range(99) < percent;
  endfunction

  // a is strictly before b, modulo 2^32 TQ
  function automatic bit earlier(tq_t a, tq_t b);
    tq_t difference;
    difference = a - b;
    return difference[TQ_W-1];
  endfunction

  // Reference calculations from the specification

  function automatic tq_t frame_lead();
    return tq_t'(cfg.disc_rtt_range_tq) + 1 + tq_t'(cfg.proc_margin_tq) +
           tq_t'(cfg.eq_margin_tq) + PCS_TX_LATENCY_TQ + tq_t'(cfg.gate_lead_tq);
  endfunction

  function automatic longint unsigned frame_length();
    longint unsigned length;
    length = longint'(cfg.ofdma_frame_symbols) * longint'(cfg.ofdma_symbol_tq);
    return length > 65_535 ? 65_535 : length;
  endfunction

  function automatic longint unsigned blocks_for(longint unsigned bytes);
    longint unsigned product;
    product = (bytes + REPORT_BYTES_ON_WIRE) * longint'(cfg.ofdma_block_recip);
    return (product + 65_535) / 65_536;
  endfunction

  // Nearest TQ to A - RTT, with the RTT in cycles
  function automatic tq_t target_of(tq_t arrival, longint unsigned rtt_cycles);
    longint unsigned cycles;
    cycles = (longint'(arrival) + (64'd1 << 32)) * 5 - rtt_cycles;
    return tq_t'((cycles + 2) / 5);
  endfunction

  function automatic void expect_request(request_c request);
    longint unsigned needed;
    longint signed   kept;
    longint signed   left;
    request.expected = request.grant;
    request.trimmed = 1'b0;
    request.refund = '0;
    needed = blocks_for(longint'(request.grant.total_bytes));
    if (needed <= NUM_BLOCKS) begin
      request.blocks = int'(needed);
      return;
    end
    request.blocks = NUM_BLOCKS;
    kept = longint'(cfg.ofdma_block_bytes) * NUM_BLOCKS - REPORT_BYTES_ON_WIRE;
    if (kept < 0) kept = 0;
    if (blocks_for(longint'(kept)) > NUM_BLOCKS) fail("kept bytes need more than 64 blocks");
    left = kept;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      longint signed length;
      length = longint'(request.grant.lengths[queue]);
      if (length > left) length = left;
      request.expected.lengths[queue] = qlen_t'(length);
      request.expected.bitmap[queue] = length != 0;
      left -= length;
    end
    request.expected.total_bytes = bytes_t'(kept);
    if (longint'(request.grant.total_bytes) > kept) begin
      request.refund  = bytes_t'(longint'(request.grant.total_bytes) - kept);
      request.trimmed = 1'b1;
    end
  endfunction

  // Knobs
  int unsigned grant_percent;
  int unsigned ack_percent;
  int unsigned cancel_percent;
  int unsigned drop_percent;
  int unsigned pass_percent;
  int unsigned missing_percent;
  int unsigned gate_ready_percent;
  int unsigned refund_ready_percent;
  int unsigned completion_ready_percent;
  int unsigned frame_ready_percent;
  int unsigned lookup_ready_percent;
  int unsigned completion_delay_max;
  int unsigned reservation_percent;
  int unsigned grants_to_send;
  bit          hold_completions;
  bit          fixed_arrival_mode;
  tq_t         fixed_arrival;
  int unsigned size_mode;
  rtt_t        rtt_table[MAX_LLIDS];

  typedef enum int {
    SIZE_MIXED,
    SIZE_LARGE,
    SIZE_TINY
  } size_mode_e;

  // Model state
  request_c        requests[$];
  bytes_t          refunds_due[$];
  completion_t     completions_due[$];
  frame_c          frames[$];
  frame_c          frame_history[$];
  member_c         slot_owner[MEMBERS];
  member_c         cancel_pool[$];
  member_c         move_member;
  member_c         cancel_member;
  member_c         forced_cancel;
  member_c         last_member;
  bit              cancel_stale_expected;
  frame_c          verdicts_due[$];
  frame_c          reserved_pushing[$];
  frame_c          reserved_frames[$];
  int unsigned     reserved_next_member;
  int unsigned     reserved_entry;
  longint unsigned reservation_wait_cycle;
  int unsigned     stats_due[int unsigned];
  int unsigned     stats_seen[int unsigned];
  grant_req_t      directed[$];
  tq_t             tail;
  bit              tail_valid;
  int unsigned     frames_requested;
  int unsigned     frames_completed;
  int unsigned     frames_total;
  int unsigned     members_live;
  int unsigned     answer_delay;
  frame_c          answer_frame;
  bit              request_seen;
  time_t           request_rise_now;
  bit              gate_seen;
  time_t           gate_rise_now;
  longint unsigned gate_rise_cycle;
  bit              response_pending;
  llid_t           response_llid;
  int unsigned     cancel_stage;
  longint unsigned cancel_cycle;
  bit              cancel_drop;
  int unsigned     completion_wait;
  longint unsigned last_frame_request_cycle;
  longint unsigned last_gate_cycle;

  // Figures
  int unsigned grants_sent;
  int unsigned acks_sent;
  int unsigned gates;
  int unsigned trims;
  int unsigned moves_taken;
  int unsigned moves_refused;
  int unsigned drops_taken;
  int unsigned drops_refused_resolved;
  int unsigned drops_refused_room;
  int unsigned missing_frames;
  int unsigned passed;
  int unsigned completions_seen;
  int unsigned closed_by_room;
  int unsigned closed_by_time;
  int unsigned left_by_move;
  int unsigned max_frames;
  int unsigned max_members;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned resets_in_traffic;
  int unsigned example_targets;
  int unsigned late_gates;
  int unsigned live_verdicts;
  int unsigned dead_verdicts;
  int unsigned member_stats;
  int unsigned reserved_live_verdicts;
  int unsigned reserved_dead_verdicts;
  int unsigned reserved_first_dead;
  int unsigned reserved_members;
  int unsigned reserved_full_cycles;
  int unsigned stale_cancels;
  int unsigned stale_cancels_refused;
  int unsigned stat_percent;

  function automatic void clear_model();
    requests.delete();
    refunds_due.delete();
    completions_due.delete();
    frames.delete();
    frame_history.delete();
    cancel_pool.delete();
    for (int slot = 0; slot < MEMBERS; slot++) slot_owner[slot] = null;
    move_member = null;
    cancel_member = null;
    forced_cancel = null;
    verdicts_due.delete();
    reserved_pushing.delete();
    reserved_frames.delete();
    reserved_next_member = 0;
    stats_due.delete();
    stats_seen.delete();
    tail = '0;
    tail_valid = 1'b0;
    frames_requested = 0;
    frames_completed = 0;
    members_live = 0;
    answer_frame = null;
    answer_delay = 0;
    request_seen = 1'b0;
    gate_seen = 1'b0;
    response_pending = 1'b0;
    cancel_stage = 0;
    completion_wait = 0;
  endfunction

  function automatic grant_req_t random_grant(bit ack_port);
    grant_req_t result;
    longint unsigned limit;
    longint unsigned sum;
    result = '0;
    result.llid = llid_t'(random_word());
    // Mostly the LLID's epoch, and now and then one from before a
    // deregistration
    result.epoch = chance(85) ? epochs[result.llid] : epochs[result.llid] - 1'b1;
    result.tag = tag_t'(random_word());
    result.force_report = qmask_t'(random_word());
    if (ack_port) begin
      result.kind = GRANT_REG_ACK;
      result.force_report = '0;
      return result;
    end
    if (size_mode != SIZE_LARGE && chance(10)) begin
      result.kind = GRANT_POLL;
      return result;
    end
    result.kind = GRANT_DYNAMIC;
    case (size_mode)
      SIZE_LARGE: begin
        // 34 blocks or more, so no two share a frame
        limit = longint'(cfg.ofdma_block_bytes) * 34 + longint'(random_range(200_000));
      end
      SIZE_TINY: limit = longint'(cfg.ofdma_block_bytes) - REPORT_BYTES_ON_WIRE - 1;
      default: begin
        case (random_range(3))
          0: limit = random_range(300);
          1: limit = random_range(5_000);
          2: limit = longint'(cfg.ofdma_block_bytes) * random_range(1, 70);
          default: limit = random_range(400_000);
        endcase
      end
    endcase
    sum = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      longint unsigned length;
      if ((size_mode == SIZE_LARGE || chance(60)) && sum < limit) begin
        length = limit - sum;
        if (size_mode != SIZE_LARGE && queue != NUM_QUEUES - 1 && chance(70)) begin
          length = random_range(int'(length));
        end
        if (length > 65_535) length = 65_535;
        result.lengths[queue] = qlen_t'(length);
        sum += length;
      end
      result.bitmap[queue] = result.lengths[queue] != '0;
    end
    result.total_bytes = bytes_t'(sum);
    return result;
  endfunction

  function automatic frame_c find_frame(tq_t arrival);
    for (int i = frame_history.size() - 1; i >= 0; i--) begin
      if (frame_history[i].placed && frame_history[i].arrival == arrival) return frame_history[i];
    end
    return null;
  endfunction

  // Frame placement, as the timeline does it in the OFDMA build
  function automatic tq_t place_frame(bit moved);
    tq_t arrival;
    arrival = now.tq + frame_lead() + tq_t'(now.phase != '0) + (moved ? MOVE_EXTRA_TQ : 0);
    if (tail_valid && earlier(arrival, tail)) arrival = tail;
    if (fixed_arrival_mode) arrival = fixed_arrival;
    tail = arrival + tq_t'(frame_length()) + tq_t'(cfg.guard_tq) + 1;
    tail_valid = 1'b1;
    return arrival;
  endfunction

  // Member results as statistics count them: a live member, one whose epoch
  // is still its LLID's, counts its frame's result or its drop
  function automatic bit live_member(gate_desc_t member_gate);
    return member_gate.epoch == epochs[member_gate.llid];
  endfunction

  function automatic int unsigned stat_key(llid_t llid, stat_counter_e counter);
    return {llid, 8'(counter)};
  endfunction

  function automatic void expect_stat(gate_desc_t member_gate, burst_result_e result);
    int unsigned key;
    if (!live_member(member_gate)) return;
    key = stat_key(member_gate.llid, result == BURST_ON_TIME ? STAT_BURSTS_OK : STAT_BURSTS_BAD);
    if (stats_due.exists(key)) stats_due[key]++;
    else stats_due[key] = 1;
  endfunction

  function automatic void check_stats();
    foreach (stats_due[key]) begin
      if (!stats_seen.exists(key) || stats_seen[key] != stats_due[key]) begin
        fail($sformatf("LLID %0d counter %0d: %0d member results, expected %0d", key >> 8,
                       key & 8'hFF, stats_seen.exists(key) ? stats_seen[key] : 0,
                       stats_due[key]));
      end
    end
    foreach (stats_seen[key]) begin
      if (!stats_due.exists(key)) begin
        fail($sformatf("LLID %0d counter %0d: %0d member results, expected none", key >> 8,
                       key & 8'hFF, stats_seen[key]));
      end
    end
  endfunction

  // Checks of one member GATE
  function automatic void check_gate(gate_desc_t received);
    request_c    request;
    frame_c      frame;
    member_c     member;
    tq_t         target;
    int unsigned blocks;

    if (requests.size() == 0) fail("GATE without a request");
    request = requests.pop_front();
    gates++;

    if (received.kind != request.expected.kind || received.llid != request.expected.llid ||
        received.epoch != request.expected.epoch || received.tag != request.expected.tag ||
        received.force_report != request.expected.force_report) begin
      fail($sformatf("GATE for LLID %0d tag %0d, expected LLID %0d tag %0d", received.llid,
                     received.tag, request.expected.llid, request.expected.tag));
    end
    if (received.bitmap != request.expected.bitmap ||
        received.lengths != request.expected.lengths ||
        received.total_bytes != request.expected.total_bytes) begin
      fail($sformatf("LLID %0d: %0d bytes, bitmap %h, expected %0d bytes, bitmap %h",
                     received.llid, received.total_bytes, received.bitmap,
                     request.expected.total_bytes, request.expected.bitmap));
    end
    if (received.moved != request.moved) fail("moved flag differs from the request");

    blocks = int'(received.block_last) - int'(received.block_first) + 1;
    if (received.block_last < received.block_first || blocks != request.blocks) begin
      fail($sformatf("LLID %0d: blocks %0d to %0d, expected %0d blocks", received.llid,
                     received.block_first, received.block_last, request.blocks));
    end

    frame = find_frame(received.arrival.tq);
    if (frame == null || received.arrival.phase != '0) begin
      fail($sformatf("GATE arrival %0d is no placed frame", received.arrival.tq));
    end
    if (frame.members.size() == 0) begin
      frame_c previous;
      if (received.block_first != '0) fail("first member of a frame not at block 0");
      previous = null;
      for (int i = 0; i < frame_history.size(); i++) begin
        if (frame_history[i] == frame && i > 0) previous = frame_history[i-1];
      end
      if (previous != null && previous.members.size() != 0) begin
        bit no_room;
        bit past_close;
        bit same;
        no_room = previous.next_block + request.blocks > NUM_BLOCKS;
        past_close = !earlier(frame.request_now.tq + 2,
                             request.moved ? previous.close_move : previous.close);
        same = request.moved && request.moved_from == previous.arrival;
        if (!no_room && !past_close && !same) begin
          fail($sformatf("new frame for LLID %0d with %0d blocks free and the close %0d TQ ahead",
                         received.llid, NUM_BLOCKS - previous.next_block,
                         previous.close - frame.request_now.tq));
        end
        if (no_room) closed_by_room++;
        else if (same) left_by_move++;
        else closed_by_time++;
      end
    end else begin
      if (int'(received.block_first) != frame.next_block) begin
        fail($sformatf("block %0d follows block %0d in one frame", received.block_first,
                       frame.next_block - 1));
      end
      if (!earlier(gate_rise_now.tq, (request.moved ? frame.close_move : frame.close) + 2)) begin
        fail($sformatf("LLID %0d joined a frame %0d TQ after its close", received.llid,
                       gate_rise_now.tq - frame.close));
      end
    end
    frame.next_block = int'(received.block_last) + 1;

    if (request.moved && !earlier(request.moved_from, frame.arrival)) begin
      fail("a move joined a frame no later than the one it left");
    end

    target = target_of(frame.arrival, longint'(rtt_table[received.llid].tq) * 5 +
                                      longint'(rtt_table[received.llid].phase));
    if (received.start_tq != target) begin
      fail($sformatf("LLID %0d: target %0d, expected %0d", received.llid, received.start_tq,
                     target));
    end
    if (received.latest_egress_tq != target - tq_t'(cfg.proc_margin_tq) - tq_t'(cfg.eq_margin_tq) -
                                     PCS_TX_LATENCY_TQ) begin
      fail($sformatf("LLID %0d: latest egress %0d for target %0d", received.llid,
                     received.latest_egress_tq, target));
    end
    if (longint'(received.length_tq) != frame_length()) fail("grant time");

    if (slot_owner[received.expect_index] != null &&
        !slot_owner[received.expect_index].frame.completed) begin
      fail($sformatf("member slot %0d given twice", received.expect_index));
    end

    member = new();
    member.gate = received;
    member.frame = frame;
    last_member = member;
    frame.members.push_back(member);
    slot_owner[received.expect_index] = member;
    cancel_pool.push_back(member);
    if (cancel_pool.size() > 64) void'(cancel_pool.pop_front());

    // A GATE held back by the builder can leave after its frame completed,
    // and the member then completes with the frame
    if (frame.completed) begin
      completion_t expected;
      expected.kind = received.kind;
      expected.llid = received.llid;
      expected.epoch = received.epoch;
      expected.tag = received.tag;
      expected.result = frame.result;
      completions_due.push_back(expected);
      expect_stat(received, frame.result);
      late_gates++;
      if (live_member(received)) frame.live = 1'b1;
      return;
    end
    members_live++;
    if (members_live > max_members) max_members = members_live;
    if (members_live > MEMBER_LIMIT) fail("more than 512 members");

    if (cycle - request.accept_cycle > latency_max) latency_max = int'(cycle - request.accept_cycle);
    if (cycle - request.accept_cycle < latency_min) latency_min = int'(cycle - request.accept_cycle);
  endfunction

  function automatic void take_request(grant_req_t taken, bit moved, tq_t moved_from);
    request_c request;
    request = new();
    request.grant = taken;
    request.moved = moved;
    request.moved_from = moved_from;
    request.accept_cycle = cycle;
    expect_request(request);
    if (request.trimmed) begin
      refunds_due.push_back(request.refund);
      trims++;
    end
    requests.push_back(request);
  endfunction

  function automatic void complete_frame(frame_c frame, burst_result_e result);
    completion_t expected;
    frame.completed = 1'b1;
    frame.complete_cycle = cycle;
    frame.result = result;
    frames_completed++;
    frame.live = 1'b0;
    verdicts_due.push_back(frame);
    foreach (frame.members[i]) begin
      members_live--;
      if (!frame.members[i].cancelled) begin
        expect_stat(frame.members[i].gate, result);
        if (live_member(frame.members[i].gate)) frame.live = 1'b1;
        expected.kind = frame.members[i].gate.kind;
        expected.llid = frame.members[i].gate.llid;
        expected.epoch = frame.members[i].gate.epoch;
        expected.tag = frame.members[i].gate.tag;
        expected.result = result;
        completions_due.push_back(expected);
      end
    end
  endfunction

  // A reservation frame's completion names its entry. Each live member
  // counts the frame's result, and no member completes to the DBA.
  function automatic void complete_reservation(frame_c frame, burst_result_e result);
    frame.completed = 1'b1;
    frame.complete_cycle = cycle;
    frame.result = result;
    frame.live = 1'b0;
    verdicts_due.push_back(frame);
    foreach (frame.members[i]) begin
      expect_stat(frame.members[i].gate, result);
      if (live_member(frame.members[i].gate)) frame.live = 1'b1;
    end
    if (!live_member(frame.members[0].gate) && frame.live) reserved_first_dead++;
  endfunction

  // A reservation frame of one to six members, each mostly of its LLID's
  // epoch, as the timeline sends them one after the other
  function automatic frame_c new_reservation();
    frame_c frame;
    frame = new();
    frame.reservation = 1'b1;
    frame.entry = reserved_entry % 256;
    reserved_entry++;
    repeat (random_range(1, 6)) begin
      member_c member;
      member = new();
      member.gate = '0;
      member.gate.kind = GRANT_FIXED;
      member.gate.llid = llid_t'(random_word());
      member.gate.epoch = chance(75) ? epochs[member.gate.llid] : epochs[member.gate.llid] + 1'b1;
      member.frame = frame;
      frame.members.push_back(member);
    end
    return frame;
  endfunction

  function automatic void take_completion(completion_t received);
    completions_seen++;
    foreach (completions_due[i]) begin
      if (completions_due[i] == received) begin
        completions_due.delete(i);
        return;
      end
    end
    fail($sformatf("unexpected completion LLID %0d tag %0d result %0d", received.llid,
                   received.tag, received.result));
  endfunction

  // Pick a member for a cancel. Its slot must still be its own, as the
  // builder never holds a GATE past its frame.
  function automatic member_c pick_member(bit for_move);
    for (int tries = 0; tries < 8 && cancel_pool.size() != 0; tries++) begin
      int unsigned index;
      member_c candidate;
      index = random_range(cancel_pool.size() - 1);
      candidate = cancel_pool[index];
      if (candidate.picked || slot_owner[candidate.gate.expect_index] != candidate) continue;
      if (candidate.frame.completed && !chance(10)) continue;
      if (for_move && candidate.gate.moved) continue;
      candidate.picked = 1'b1;
      cancel_pool.delete(index);
      return candidate;
    end
    return null;
  endfunction

  // Model and drivers, one block so that every handshake of a cycle is seen
  // before any decision that depends on it
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      grant_valid <= 1'b0;
      ack_valid <= 1'b0;
      move_valid <= 1'b0;
      move_pending <= 1'b0;
      cancel_valid <= 1'b0;
      response_valid <= 1'b0;
      placed_valid <= 1'b0;
      monitor_valid <= 1'b0;
      reservation_valid <= 1'b0;
      clear_model();
    end else begin
      // Cancel answers, ahead of the frame completions of this cycle
      if (stale_cancel) begin
        if (cancel_stage != 2 || !cancel_stale_expected) begin
          fail("cancel counted stale while its member holds its slot");
        end
        stale_cancels++;
      end else if (cancel_stage == 2 && cancel_stale_expected) begin
        fail("cancel of a member whose slot was given again not counted stale");
      end
      if (cancel_stage == 2) begin
        bit resolved;
        resolved = cancel_member.frame.completed && cancel_member.frame.complete_cycle <= cancel_cycle;
        if (cancel_drop) begin
          if (!cancel_refused) begin
            completion_t expected;
            if (resolved) fail("drop taken for a resolved member");
            cancel_member.cancelled = 1'b1;
            expected.kind = cancel_member.gate.kind;
            expected.llid = cancel_member.gate.llid;
            expected.epoch = cancel_member.gate.epoch;
            expected.tag = cancel_member.gate.tag;
            expected.result = BURST_DROPPED;
            completions_due.push_back(expected);
            expect_stat(cancel_member.gate, BURST_DROPPED);
            drops_taken++;
          end else if (cancel_stale_expected) begin
            stale_cancels_refused++;
          end else if (resolved) begin
            drops_refused_resolved++;
          end else begin
            drops_refused_room++;
          end
          cancel_stage = 0;
        end else if (cancel_refused != resolved) begin
          fail($sformatf("move cancel %s for a member %s", cancel_refused ? "refused" : "taken",
                         resolved ? "resolved" : "not resolved"));
        end else if (cancel_refused) begin
          moves_refused++;
          move_pending <= 1'b0;
          cancel_stage = 0;
        end else begin
          cancel_member.cancelled = 1'b1;
          move_member = cancel_member;
          move <= cancel_member.gate;
          move_valid <= 1'b1;
          cancel_stage = 3;
        end
      end else if (cancel_refused) begin
        fail("cancel refused without a cancel");
      end
      // The slot has gone to a later member once the builder has its GATE,
      // or while the allocator offers it
      if (cancel_stage == 1) begin
        cancel_stale_expected = slot_owner[cancel_member.gate.expect_index] != cancel_member ||
                                (gate_valid && gate.expect_index == cancel_member.gate.expect_index);
        cancel_stage = 2;
      end

      // Requests taken
      if (move_valid && move_ready) begin
        take_request(grant_req_t'{
          kind: move.kind, llid: move.llid, epoch: move.epoch, tag: move.tag, bitmap: move.bitmap,
          force_report: move.force_report, lengths: move.lengths, total_bytes: move.total_bytes
        }, 1'b1, move.arrival.tq);
        move_valid <= 1'b0;
        move_pending <= 1'b0;
        moves_taken++;
        cancel_stage = 0;
      end
      if (grant_valid && grant_ready) begin
        if (move_valid || move_pending) fail("grant taken ahead of a move");
        take_request(grant, 1'b0, '0);
        grant_valid <= 1'b0;
        grants_sent++;
      end
      if (ack_valid && ack_ready) begin
        if (grant_valid || move_valid || move_pending) fail("REGISTER_ACK grant taken out of order");
        take_request(ack, 1'b0, '0);
        ack_valid <= 1'b0;
        acks_sent++;
      end

      // RTT look-up, answered two cycles after it is taken
      response_valid <= response_pending;
      response <= rtt_table[response_llid];
      response_pending = lookup_valid && lookup_ready;
      response_llid = lookup_llid;
      lookup_ready <= chance(lookup_ready_percent);

      // Timeline: frame requests and their answers
      placed_valid <= 1'b0;
      if (frame_valid && !request_seen) begin
        request_seen = 1'b1;
        request_rise_now = now;
      end
      if (frame_valid && frame_ready) begin
        frame_c frame;
        if (answer_frame != null) fail("second frame request before the answer");
        if (int'(frame_request.frame) != frames_requested % FRAME_LIMIT) fail("frame index");
        if (longint'(frame_request.length_tq) != frame_length()) fail("frame length");
        frame = new();
        frame.index = frame_request.frame;
        frame.arrival = place_frame(frame_request.moved);
        frame.close = frame.arrival - frame_lead();
        frame.close_move = frame.close - MOVE_EXTRA_TQ;
        frame.request_now = request_rise_now;
        answer_frame = frame;
        answer_delay = random_range(1, 8);
        request_seen = 1'b0;
        frames_requested++;
        frames_total++;
        last_frame_request_cycle = cycle;
        if (frames_requested - frames_completed > FRAME_LIMIT) fail("more than 256 frames");
        if (frames_requested - frames_completed > max_frames) begin
          max_frames = frames_requested - frames_completed;
        end
      end else if (answer_frame != null) begin
        answer_delay--;
        if (answer_delay == 0) begin
          answer_frame.placed = 1'b1;
          frames.push_back(answer_frame);
          frame_history.push_back(answer_frame);
          if (frame_history.size() > HISTORY) void'(frame_history.pop_front());
          placed_valid <= 1'b1;
          placed.frame <= frame_index_t'(answer_frame.index);
          placed.arrival <= tq_to_time(answer_frame.arrival);
          answer_frame = null;
        end
      end
      frame_ready <= chance(frame_ready_percent);

      // Member GATEs
      if (gate_valid && !gate_seen) begin
        gate_seen = 1'b1;
        gate_rise_now = now;
        gate_rise_cycle = cycle;
      end
      if (gate_valid && gate_ready) begin
        check_gate(gate);
        gate_seen = 1'b0;
        last_gate_cycle = cycle;
      end
      gate_ready <= chance(gate_ready_percent);

      // Refunds
      if (refund_valid && refund_ready) begin
        if (refunds_due.size() == 0) fail("refund without a trimmed grant");
        if (refund.bytes != refunds_due[0]) begin
          fail($sformatf("refund of %0d bytes, expected %0d", refund.bytes, refunds_due[0]));
        end
        void'(refunds_due.pop_front());
      end
      refund_ready <= chance(refund_ready_percent);

      // Burst monitor: frame completions in order, and other completions
      // that pass through
      if (monitor_valid && monitor_ready) begin
        monitor_valid <= 1'b0;
        if (monitor.kind == GRANT_FRAME) begin
          frame_c frame;
          frame = frames.pop_front();
          complete_frame(frame, monitor.result);
          if (monitor.result == BURST_MISSING) missing_frames++;
        end else if (monitor.kind == GRANT_FIXED) begin
          complete_reservation(reserved_frames.pop_front(), monitor.result);
        end else begin
          completions_due.push_back(monitor);
          passed++;
        end
        completion_wait = random_range(completion_delay_max);
      end else if (!monitor_valid) begin
        if (completion_wait != 0) begin
          completion_wait--;
        end else if (!hold_completions && (frames.size() != 0 || reserved_frames.size() != 0)) begin
          burst_result_e result;
          case (random_range(2))
            0: result = BURST_ON_TIME;
            1: result = BURST_EARLY;
            default: result = BURST_LATE;
          endcase
          if (chance(missing_percent)) result = BURST_MISSING;
          monitor_valid <= 1'b1;
          if (reserved_frames.size() != 0 && (frames.size() == 0 || chance(40))) begin
            monitor <= '{
              kind: GRANT_FIXED, llid: llid_t'(reserved_frames[0].entry),
              epoch: reserved_frames[0].members[0].gate.epoch, tag: '0, result: result
            };
          end else begin
            monitor <= '{
              kind: GRANT_FRAME, llid: llid_t'(frames[0].index), epoch: '0, tag: '0, result: result
            };
          end
        end else if (chance(pass_percent)) begin
          grant_kind_e kind;
          case (random_range(2))
            0: kind = GRANT_DYNAMIC;
            1: kind = GRANT_POLL;
            default: kind = GRANT_REG_ACK;
          endcase
          monitor_valid <= 1'b1;
          monitor <= '{
            kind: kind, llid: llid_t'(random_word()), epoch: epoch_t'(random_word()),
            tag: tag_t'(random_word()), result: burst_result_e'(random_range(3))
          };
        end
      end

      // Reservation members from the timeline, one frame after the other.
      // A frame waits for its completion once its last member is in.
      if (reservation_valid && reservation_ready) begin
        reserved_members++;
        reserved_next_member++;
        if (reserved_next_member == reserved_pushing[0].members.size()) begin
          reserved_frames.push_back(reserved_pushing.pop_front());
          reserved_next_member = 0;
        end
      end
      if (reservation_valid && !reservation_ready) begin
        reserved_full_cycles++;
      end else begin
        reservation_valid <= 1'b0;
        if (reserved_pushing.size() == 0 && grants_to_send != 0 && chance(reservation_percent)) begin
          reserved_pushing.push_back(new_reservation());
        end
        if (reserved_pushing.size() != 0 && chance(70)) begin
          member_c member;
          member = reserved_pushing[0].members[reserved_next_member];
          reservation_valid <= 1'b1;
          reservation <= '{
            entry: RESERVATION_ENTRY_W'(reserved_pushing[0].entry), llid: member.gate.llid,
            epoch: member.gate.epoch
          };
        end
      end

      // Frame verdicts in frame order. The member GATE still waiting for the
      // builder may belong to the frame and decide it.
      if (verdict_valid) begin
        frame_c frame;
        bit live;
        if (verdicts_due.size() == 0) fail("verdict without a frame completion");
        frame = verdicts_due.pop_front();
        live = frame.live || (!frame.reservation && gate_valid && !gate_ready &&
                              gate.arrival.tq == frame.arrival && live_member(gate));
        if (verdict.result != frame.result || verdict.live != live ||
            verdict.reservation != frame.reservation) begin
          fail($sformatf("verdict reservation %0b live %0b result %0d for the frame at %0d entry %0d, expected %0b %0b %0d",
                         verdict.reservation, verdict.live, verdict.result, frame.arrival,
                         frame.entry, frame.reservation, live, frame.result));
        end
        if (frame.reservation && verdict.live) reserved_live_verdicts++;
        else if (frame.reservation) reserved_dead_verdicts++;
        else if (verdict.live) live_verdicts++;
        else dead_verdicts++;
      end

      // Member results to statistics
      if (stat_valid && stat_ready) begin
        int unsigned key;
        key = stat_key(stat.llid, stat.counter);
        if (stat.amount != 16'd1) fail("member result amount");
        if (stats_seen.exists(key)) stats_seen[key]++;
        else stats_seen[key] = 1;
        member_stats++;
      end
      stat_ready <= chance(stat_percent);

      // Completions to the DBA
      if (completion_valid && completion_ready) take_completion(completion);
      completion_ready <= chance(completion_ready_percent);

      // Cancels from the builder: a drop, or a cancel and then a move
      cancel_valid <= 1'b0;
      if (cancel_stage == 0 && !move_valid && forced_cancel != null) begin
        cancel_drop = 1'b1;
        cancel_member = forced_cancel;
        forced_cancel = null;
        cancel_valid <= 1'b1;
        cancel <= '{index: cancel_member.gate.expect_index, generation: cancel_member.gate.generation,
                    drop: 1'b1};
        cancel_cycle = cycle + 1;
        cancel_stage = 1;
      end else if (cancel_stage == 0 && !move_valid && chance(cancel_percent)) begin
        cancel_drop = chance(drop_percent);
        cancel_member = pick_member(!cancel_drop);
        if (cancel_member != null) begin
          cancel_valid <= 1'b1;
          cancel <= '{index: cancel_member.gate.expect_index,
                      generation: cancel_member.gate.generation, drop: cancel_drop};
          move_pending <= !cancel_drop;
          cancel_cycle = cycle + 1;
          cancel_stage = 1;
        end
      end

      // Grant sources
      if (!grant_valid || grant_ready) begin
        if (directed.size() != 0) begin
          grant_valid <= 1'b1;
          grant <= directed.pop_front();
        end else if (grants_to_send != 0 && chance(grant_percent)) begin
          grant_valid <= 1'b1;
          grant <= random_grant(1'b0);
          grants_to_send--;
        end
      end
      if ((!ack_valid || ack_ready) && grants_to_send != 0 && chance(ack_percent)) begin
        ack_valid <= 1'b1;
        ack <= random_grant(1'b1);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) now <= time_add(now, '{tq: '0, phase: 3'd1});
  end

  // Phases

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit quiet();
    return requests.size() == 0 && refunds_due.size() == 0 && completions_due.size() == 0 &&
           frames.size() == 0 && answer_frame == null && !grant_valid && !ack_valid &&
           !move_valid && !move_pending && cancel_stage == 0 && !monitor_valid && !gate_valid &&
           !refund_valid && !completion_valid && !frame_valid && !stat_valid &&
           verdicts_due.size() == 0 && reserved_frames.size() == 0 &&
           reserved_pushing.size() == 0 && !reservation_valid;
  endfunction

  // Stop the sources, release every hold and wait until everything is
  // placed, sent and completed
  task automatic drain();
    longint unsigned start;
    grants_to_send = 0;
    hold_completions = 1'b0;
    start = cycle;
    while (!quiet()) begin
      run(1);
      if (cycle - start > PHASE_LIMIT) begin
        fail($sformatf("drain: %0d requests, %0d completions, %0d frames still open",
                       requests.size(), completions_due.size(), frames.size()));
      end
    end
    check_stats();
    cancel_percent = 0;
  endtask

  // Time load between runs. The frames before it are all completed, and
  // the timeline forgets its tail.
  task automatic jump_now(tq_t value);
    if (!quiet()) fail("time load with traffic in flight");
    @(negedge clk);
    now = '{tq: value, phase: 3'(random_range(4))};
    frame_history.delete();
    tail_valid = 1'b0;
  endtask

  task automatic random_config(bit tiny_frames);
    int unsigned block_bytes;
    cfg.proc_margin_tq = 16'(random_range(20, 400));
    cfg.eq_margin_tq = 16'(random_range(0, 200));
    cfg.gate_lead_tq = 16'(random_range(16, 100));
    cfg.disc_rtt_range_tq = 16'(random_range(40, 500));
    cfg.guard_tq = 8'(random_range(1, 4));
    cfg.ofdma_symbol_tq = 16'(random_range(1, 5));
    cfg.ofdma_frame_symbols = 8'(random_range(1, 4));
    block_bytes = tiny_frames ? random_range(200, 3_000) : random_range(16, 3_000);
    cfg.ofdma_block_recip = 16'((65_536 + block_bytes - 1) / block_bytes);
    cfg.ofdma_block_bytes = 16'(65_536 / int'(cfg.ofdma_block_recip));
  endtask

  task automatic random_rtts();
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      int unsigned cycles;
      cycles = random_range(int'(cfg.disc_rtt_range_tq) * 5 + 4);
      rtt_table[llid] = '{tq: RTT_TQ_W'(cycles / 5), phase: phase_t'(cycles % 5)};
    end
  endtask

  task automatic traffic(int unsigned count);
    longint unsigned start;
    grants_to_send = count;
    start = cycle;
    while (grants_to_send != 0) begin
      run(1);
      if (cycle - start > PHASE_LIMIT) fail("traffic did not finish");
    end
  endtask

  task automatic readies(int unsigned percent);
    gate_ready_percent = percent;
    refund_ready_percent = percent;
    completion_ready_percent = percent;
    frame_ready_percent = percent;
    lookup_ready_percent = percent;
    stat_percent = percent;
  endtask

  // A drop cancel that comes after its member's frame has completed and the
  // member's slot has gone to a later member, which must keep it. The cancel
  // is refused and counted stale, and the later member completes with its
  // own frame.
  task automatic stale_cancel_case();
    member_c first;
    longint unsigned start;
    random_config(1'b1);
    random_rtts();
    size_mode = SIZE_TINY;
    grant_percent = 100;
    ack_percent = 0;
    cancel_percent = 0;
    readies(100);
    last_member = null;
    grants_to_send = 4_000;
    start = cycle;
    while (last_member == null) begin
      run(1);
      if (cycle - start > PHASE_LIMIT) fail("no member GATE");
    end
    first = last_member;
    while (slot_owner[first.gate.expect_index] == first ||
           slot_owner[first.gate.expect_index].frame.completed) begin
      run(1);
      if (cycle - start > PHASE_LIMIT) fail("member slot never given again");
    end
    hold_completions = 1'b1;
    forced_cancel = first;
    run(1);
    while (cancel_stage != 0) run(1);
    $display("ofdma_allocator: drop cancel of slot %0d generation %0d after the slot went to generation %0d: %0d stale, %0d refused",
             first.gate.expect_index, first.gate.generation,
             slot_owner[first.gate.expect_index].gate.generation, stale_cancels,
             stale_cancels_refused);
    if (stale_cancels != 1 || stale_cancels_refused != 1) fail("stale cancel not refused and counted");
    drain();
    size_mode = SIZE_MIXED;
  endtask

  // Three ONUs of the worked example and a fourth at ONU 2's RTT, in one
  // frame at A = 15,386 opened just before the TQ wrap
  localparam int unsigned ONUS = 4;

  task automatic worked_example();
    int unsigned rtts[ONUS] = '{6_250, 9_375, 12_500, 9_375};
    tq_t targets[ONUS] = '{9_136, 6_011, 2_886, 6_011};
    int unsigned first_gate;

    reset_dut(2);
    cfg.proc_margin_tq = 16'd2_188;
    cfg.eq_margin_tq = 16'd625;
    cfg.gate_lead_tq = 16'd64;
    cfg.disc_rtt_range_tq = 16'd12_500;
    cfg.guard_tq = 8'd8;
    cfg.ofdma_symbol_tq = 16'd20;
    cfg.ofdma_frame_symbols = 8'd4;
    cfg.ofdma_block_recip = 16'd66;
    cfg.ofdma_block_bytes = 16'd992;
    if (frame_lead() != 15_386) fail($sformatf("frame lead %0d, expected 15,386", frame_lead()));
    now = '{tq: 32'hFFFF_FFFF - 300, phase: 3'd0};
    fixed_arrival_mode = 1'b1;
    fixed_arrival = 15_386;
    for (int onu = 0; onu < ONUS; onu++) begin
      grant_req_t request;
      rtt_table[onu+1] = '{tq: RTT_TQ_W'(rtts[onu]), phase: '0};
      request = '0;
      request.kind = GRANT_DYNAMIC;
      request.llid = llid_t'(onu + 1);
      request.lengths[0] = 16'd1_500;
      request.bitmap = 8'h01;
      request.total_bytes = 20'd1_500;
      directed.push_back(request);
    end
    first_gate = gates;
    while (gates - first_gate < ONUS) begin
      run(1);
      if (cycle > WATCHDOG_CYCLES) fail("worked example GATEs missing");
    end
    for (int onu = 0; onu < ONUS; onu++) begin
      member_c member;
      member = frame_history[frame_history.size()-1].members[onu];
      if (member.gate.start_tq != targets[onu] || member.gate.arrival.tq != 15_386) begin
        fail($sformatf("ONU %0d: target %0d at A = %0d, expected %0d at 15,386", onu + 1,
                       member.gate.start_tq, member.gate.arrival.tq, targets[onu]));
      end
      example_targets++;
    end
    if (frame_history[frame_history.size()-1].members[2].gate.latest_egress_tq != 65) begin
      fail("ONU 3 latest egress is not TQ 65");
    end
    $display("ofdma_allocator: worked example targets 9136 6011 2886 6011 at A = 15386, ONU 3 latest egress 65");
    drain();
    fixed_arrival_mode = 1'b0;
  endtask

  // Fill the frame records or the member list with completions held, check
  // that nothing more is allocated, then release
  task automatic fill(bit frames_full);
    longint unsigned start;
    hold_completions = 1'b1;
    ack_percent = 0;
    cancel_percent = 0;
    size_mode = frames_full ? SIZE_LARGE : SIZE_TINY;
    grants_to_send = frames_full ? FRAME_LIMIT + 40 : MEMBER_LIMIT + 100;
    grant_percent = 100;
    readies(100);
    start = cycle;
    forever begin
      run(1);
      if (cycle - start > PHASE_LIMIT) fail("lists never filled");
      if (frames_full && frames_requested - frames_completed == FRAME_LIMIT) break;
      if (!frames_full && members_live == MEMBER_LIMIT) break;
    end
    run(STALL_CHECK_CYCLES);
    if (frames_full && cycle - last_frame_request_cycle < STALL_CHECK_CYCLES) begin
      fail("frame requested with 256 records in use");
    end
    if (!frames_full && cycle - last_gate_cycle < STALL_CHECK_CYCLES) begin
      fail("member GATE with 512 members in use");
    end
    if (!grant_valid) fail("no grant waiting while the lists are full");
    if (frames_full) begin
      $display("ofdma_allocator: 256 frame records in use, no frame requested for %0d cycles",
               STALL_CHECK_CYCLES);
    end else begin
      $display("ofdma_allocator: 512 members in use, no member allocated for %0d cycles",
               STALL_CHECK_CYCLES);
    end
    drain();
    size_mode = SIZE_MIXED;
  endtask

  // Reservation frames with their completions held until the ring is full
  // and has refused members for a while, then released
  task automatic reservation_ring_full();
    longint unsigned start;
    int unsigned     held;
    int unsigned     full_start;
    hold_completions = 1'b1;
    grant_percent = 0;
    ack_percent = 0;
    cancel_percent = 0;
    reservation_percent = 100;
    readies(100);
    // One grant left to send keeps the reservation source running
    grants_to_send = 1;
    start = cycle;
    full_start = reserved_full_cycles;
    while (reserved_full_cycles - full_start < STALL_CHECK_CYCLES) begin
      run(1);
      if (cycle - start > PHASE_LIMIT) fail("reservation ring never filled");
    end
    held = reserved_next_member;
    foreach (reserved_frames[i]) held += reserved_frames[i].members.size();
    $display("ofdma_allocator: reservation ring full with %0d members waiting", held);
    if (held != 256) fail("reservation ring full at other than 256 members");
    drain();
    reservation_percent = 5;
  endtask

  // Three trimmed grants with the refund port held. A trimmed grant's refund
  // goes out with its GATE, so once the first GATE is out the second grant,
  // placed in a new frame, waits with its GATE until the first refund is
  // taken. Every refund then arrives in grant order with its own bytes.
  task automatic refund_held_case();
    int unsigned first_gates;
    int unsigned first_trims;
    int unsigned held_cycles;
    longint unsigned start;
    random_config(1'b1);
    random_rtts();
    readies(100);
    refund_ready_percent = 0;
    cancel_percent = 0;
    first_gates = gates;
    first_trims = trims;
    for (int i = 0; i < 3; i++) begin
      grant_req_t request;
      request = '0;
      request.kind = GRANT_DYNAMIC;
      request.llid = llid_t'(random_range(MAX_LLIDS - 1));
      request.epoch = epochs[request.llid];
      request.tag = tag_t'(random_word());
      for (int queue = 0; queue < NUM_QUEUES; queue++) request.lengths[queue] = 16'd65_535;
      request.bitmap = '1;
      request.total_bytes = bytes_t'(NUM_QUEUES * 65_535);
      directed.push_back(request);
    end

    start = cycle;
    held_cycles = 0;
    while (held_cycles < 200) begin
      run(1);
      if (u_dut.sized_valid && u_dut.fits && u_dut.sized.trimmed && !u_dut.refund_free) begin
        held_cycles++;
      end
      if (cycle - start > PHASE_LIMIT) fail("no trimmed grant waited for the refund port");
    end
    if (!refund_valid || refund.bytes != refunds_due[0]) fail("first refund not held");
    if (gates - first_gates != 1) begin
      fail($sformatf("%0d GATEs out while the first refund was held, expected 1",
                     gates - first_gates));
    end
    $display("ofdma_allocator: trimmed grant held %0d cycles for the refund port, %0d GATE out",
             held_cycles, gates - first_gates);

    refund_ready_percent = 100;
    drain();
    if (gates - first_gates != 3 || trims - first_trims != 3) fail("trimmed grants lost");
  endtask

  initial begin
    void'($value$plusargs("test_name=%s", name));
    if (name == "") name = "ofdma_allocator";
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    cycle = 0;
    cfg = '0;
    cfg.sched_enable = 1'b1;
    now = '{tq: 32'h0002_0000, phase: 3'd3};
    grant = '0;
    ack = '0;
    move = '0;
    cancel = '0;
    response = '0;
    placed = '0;
    monitor = '0;
    reservation = '0;
    reservation_valid = 1'b0;
    reserved_entry = 0;
    grant_valid = 1'b0;
    ack_valid = 1'b0;
    move_valid = 1'b0;
    move_pending = 1'b0;
    cancel_valid = 1'b0;
    response_valid = 1'b0;
    placed_valid = 1'b0;
    monitor_valid = 1'b0;
    lookup_ready = 1'b1;
    frame_ready = 1'b1;
    gate_ready = 1'b1;
    refund_ready = 1'b1;
    completion_ready = 1'b1;
    stat_ready = 1'b1;
    stat_percent = 100;
    for (int llid = 0; llid < MAX_LLIDS; llid++) epochs[llid] = epoch_t'(random_word());
    grant_percent = 50;
    ack_percent = 5;
    cancel_percent = 0;
    drop_percent = 40;
    pass_percent = 10;
    reservation_percent = 5;
    missing_percent = 15;
    completion_delay_max = 40;
    grants_to_send = 0;
    hold_completions = 1'b0;
    fixed_arrival_mode = 1'b0;
    size_mode = SIZE_MIXED;
    latency_min = '1;
    readies(100);
    clear_model();
    rst_n = 1'b0;
    #1;
    reset_dut(3);

    stale_cancel_case();

    worked_example();

    // Latency and rate with no backpressure, on frames short enough that
    // the upstream keeps up
    random_config(1'b1);
    cfg.ofdma_symbol_tq = 16'd1;
    cfg.ofdma_frame_symbols = 8'd1;
    cfg.guard_tq = 8'd1;
    random_rtts();
    size_mode = SIZE_TINY;
    grant_percent = 100;
    ack_percent = 0;
    begin
      int unsigned mark;
      longint unsigned start;
      grants_to_send = 2_000;
      run(200);
      mark = grants_sent;
      start = cycle;
      run(2_000);
      $display("ofdma_allocator: %0d grants taken in %0d cycles with no backpressure",
               grants_sent - mark, cycle - start);
      if (grants_sent - mark < 900) fail("below 0.45 grants per cycle");
    end
    drain();
    $display("ofdma_allocator: grant to GATE latency %0d to %0d cycles", latency_min, latency_max);
    size_mode = SIZE_MIXED;

    // Random traffic with backpressure, cancels, moves and drops
    for (int round = 0; round < 10; round++) begin
      random_config(1'b0);
      random_rtts();
      if (round % 3 == 2) jump_now(32'hFFFF_FFFF - 32'(random_range(3_000)));
      grant_percent = random_range(10, 100);
      ack_percent = 5;
      cancel_percent = random_range(5, 30);
      readies(round % 2 == 0 ? 100 : random_range(40, 95));
      completion_delay_max = round % 3 == 0 ? 400 : 40;
      traffic(1_000);
      drain();
    end

    // Completions from the DBA side held for long stretches
    random_config(1'b0);
    random_rtts();
    cancel_percent = 20;
    readies(90);
    completion_ready_percent = 3;
    traffic(800);
    drain();
    readies(100);

    // Full lists
    random_config(1'b1);
    random_rtts();
    fill(1'b1);
    random_config(1'b1);
    random_rtts();
    fill(1'b0);
    reservation_ring_full();

    // Resets in mid-traffic
    for (int round = 0; round < 5; round++) begin
      random_config(1'b0);
      random_rtts();
      grant_percent = 80;
      cancel_percent = 20;
      readies(80);
      grants_to_send = 2_000;
      run(random_range(500, 3_000));
      if (requests.size() == 0 && frames.size() == 0) fail("reset found nothing in flight");
      resets_in_traffic++;
      reset_dut(random_range(1, 4));
      traffic(300);
      drain();
    end

    refund_held_case();

    $display("ofdma_allocator: %0d grants, %0d REGISTER_ACK grants, %0d moves, %0d GATEs, %0d frames",
             grants_sent, acks_sent, moves_taken, gates, frames_total);
    $display("ofdma_allocator: %0d trimmed with refund, frames left %0d for room, %0d by time, %0d by a move",
             trims, closed_by_room, closed_by_time, left_by_move);
    $display("ofdma_allocator: %0d drops taken, %0d refused as resolved, %0d refused for room, %0d move cancels refused",
             drops_taken, drops_refused_resolved, drops_refused_room, moves_refused);
    $display("ofdma_allocator: %0d completions, %0d missing frames, %0d passed through, at most %0d frames and %0d members",
             completions_seen, missing_frames, passed, max_frames, max_members);
    $display("ofdma_allocator: %0d resets in traffic, %0d GATEs taken after their frame completed",
             resets_in_traffic, late_gates);
    $display("ofdma_allocator: %0d frame verdicts with a live member, %0d without, %0d member results counted",
             live_verdicts, dead_verdicts, member_stats);
    $display("ofdma_allocator: %0d reservation members, %0d reservation verdicts with a live member (%0d of them with the first member not live), %0d without, %0d cycles with the reservation ring full",
             reserved_members, reserved_live_verdicts, reserved_first_dead, reserved_dead_verdicts,
             reserved_full_cycles);
    if (trims < 50 || moves_taken < 50 || drops_taken < 50 || drops_refused_resolved + moves_refused == 0 ||
        missing_frames < 20 || passed < 20 || closed_by_room < 50 || closed_by_time < 10 ||
        max_frames != FRAME_LIMIT || max_members != MEMBER_LIMIT || acks_sent < 50 ||
        live_verdicts < 50 || dead_verdicts < 10 || member_stats < 100 ||
        reserved_live_verdicts < 50 || reserved_first_dead < 10 || reserved_dead_verdicts < 5 ||
        reserved_full_cycles == 0) begin
      fail("coverage goals not met");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
