// Frame records and member list of the OFDMA allocator. Members sit in a
// ring in allocation order, so each frame owns a contiguous run of it, and
// frame records sit in a ring in placement order, the order in which the
// burst monitor completes them. A frame completion marks its run resolved and
// a walk then completes every member that was not cancelled, one per cycle,
// freeing the run as it goes. Cancels from the GATE builder name a member
// slot, are refused once the member is resolved, and a drop completes its
// member at once. A member is live when it was not cancelled and its epoch is
// still its LLID's. Each live member's result goes to its LLID's counters, and
// a frame's verdict tells the burst monitor whether any member was live.
// Reservation frames keep their members in a second ring, tagged with their
// entry in the monitor's reservation list, and are walked the same way.
module mo_ofdma_members
  import mo_pkg::*;
  import mo_ofdma_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // LLID state
  input  epoch_t              [NUM_LLIDS-1:0] epoch_i,
  // new member in the open frame
  input  logic                                member_valid_i,
  input  ofdma_member_t                       member_i,
  output member_index_t                       member_slot_o,
  output generation_t                         member_generation_o,
  output logic                                member_room_o,
  // frame records
  input  logic                                frame_take_i,
  output frame_index_t                        frame_slot_o,
  output logic                                frame_room_o,
  input  logic                                frame_close_i,
  input  ofdma_frame_record_t                 frame_record_i,
  // cancels from the GATE builder
  input  logic                                cancel_valid_i,
  input  cancel_t                             cancel_i,
  output logic                                cancel_refused_o,
  output logic                                stale_cancel_o,
  // completions from the burst monitor
  input  logic                                monitor_valid_i,
  output logic                                monitor_ready_o,
  input  completion_t                         monitor_i,
  // completions to the DBA
  output logic                                completion_valid_o,
  input  logic                                completion_ready_i,
  output completion_t                         completion_o,
  // frame verdicts to the burst monitor
  output logic                                verdict_valid_o,
  output frame_verdict_t                      verdict_o,
  // member results to statistics
  output logic                                stat_valid_o,
  input  logic                                stat_ready_i,
  output stat_event_t                         stat_o,
  // reservation frame members
  input  logic                                reservation_valid_i,
  output logic                                reservation_ready_o,
  input  reservation_member_t                 reservation_i
);

  `include "mo_assert.svh"

  localparam int unsigned LLID_INDEX_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam int unsigned STAT_DEPTH = 4;
  localparam int unsigned STAT_COUNT_W = $clog2(STAT_DEPTH + 1);

  // Ring pointers carry the generation above the slot. A slot's generation
  // changes each time the ring wraps, so a cancel that names a member whose
  // slot has since been given to another is told apart.
  localparam int unsigned MEMBER_PTR_W = MEMBER_INDEX_W + GENERATION_W;
  localparam int unsigned FRAME_PTR_W = FRAME_INDEX_W + 1;
  localparam int unsigned MEMBER_WORD_W = 64;
  localparam int unsigned RECORD_W = $bits(ofdma_frame_record_t);
  localparam int unsigned DROP_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned DROP_COUNT_W = $clog2(DROP_DEPTH + 1);
  localparam int unsigned RESERVED_MEMBERS = 256;
  localparam int unsigned RESERVED_PTR_W = $clog2(RESERVED_MEMBERS) + 1;
  localparam int unsigned RESERVED_WORD_W = $bits(reservation_member_t);

  typedef logic [MEMBER_PTR_W-1:0] member_ptr_t;
  typedef logic [FRAME_PTR_W-1:0] frame_ptr_t;
  typedef logic [RESERVED_PTR_W-1:0] reserved_ptr_t;

  typedef enum logic [2:0] {
    ISSUE_NONE,
    ISSUE_DROP,
    ISSUE_WALK,
    ISSUE_PASS,
    ISSUE_RESERVED
  } issue_e;

  member_ptr_t member_head_q;
  member_ptr_t member_tail_q;
  member_ptr_t resolved_end_q;
  frame_ptr_t  frame_head_q;
  frame_ptr_t  frame_closed_q;
  frame_ptr_t  frame_tail_q;
  member_ptr_t members_used;
  frame_ptr_t  frames_used;

  assign members_used = member_head_q - member_tail_q;
  assign frames_used = frame_head_q - frame_tail_q;
  assign member_slot_o = member_head_q[MEMBER_INDEX_W-1:0];
  assign member_generation_o = member_head_q[MEMBER_PTR_W-1-:GENERATION_W];
  assign member_room_o = members_used != member_ptr_t'(MEMBERS);
  assign frame_slot_o = frame_head_q[FRAME_INDEX_W-1:0];
  assign frame_room_o = frames_used != frame_ptr_t'(FRAME_RECORDS);

  // Frame record RAM
  // A close writes at once, and the oldest record is read ahead so that its
  // run is known in the cycle its completion is taken.
  logic                               record_read;
  logic                               record_reading_q;
  logic                               head_loaded_q;
  member_index_t                      head_first_q;
  member_ptr_t                        head_end_q;
  logic                [RECORD_W-1:0] record_rdata;
  ofdma_frame_record_t                record_read_data;

  assign record_read_data = ofdma_frame_record_t'(record_rdata);

  assign record_read = !frame_close_i && !head_loaded_q && !record_reading_q &&
                       frame_tail_q != frame_closed_q;

  mo_ram_sp #(
    .DEPTH(FRAME_RECORDS),
    .WIDTH(RECORD_W)
  ) u_records (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (frame_close_i || record_read),
    .we_i   (frame_close_i),
    .addr_i (frame_close_i ? frame_closed_q[FRAME_INDEX_W-1:0] : frame_tail_q[FRAME_INDEX_W-1:0]),
    .wdata_i(frame_record_i),
    .rdata_o(record_rdata)
  );

  // Frame completions
  // The walk of one frame ends before the next frame's completion is taken,
  // because the result is kept once for the whole run.
  logic          frame_completion;
  logic          reserved_completion;
  logic          frame_accept;
  logic          reserved_accept;
  logic          pass_accept;
  logic          walk_active;
  logic          reserved_walk_q;
  burst_result_e walk_result_q;
  member_ptr_t   unresolved_start;

  assign frame_completion = monitor_i.kind == GRANT_FRAME;
  assign reserved_completion = monitor_i.kind == GRANT_FIXED;
  assign walk_active = member_tail_q != resolved_end_q;
  assign frame_accept = monitor_valid_i && frame_completion && head_loaded_q && !walk_active &&
                        !reserved_walk_q;
  assign reserved_accept = monitor_valid_i && reserved_completion && !walk_active &&
                           !reserved_walk_q;
  assign unresolved_start = frame_accept ? head_end_q : resolved_end_q;

  // Cancels
  // A cancel is refused when its member is already resolved, in the cycle of
  // its frame's completion too, or when a drop finds no room to wait for its
  // read. The member then completes with its frame's result. A cancel is
  // stale when its slot has been given to a later member since, which the
  // generation tells. A slot in the ring holds the generation of the pointer
  // that reaches it from the tail, and a free slot the one before. A stale
  // cancel is refused and counted.
  member_index_t                    cancel_slot;
  member_index_t                    cancel_distance;
  member_ptr_t                      cancel_offset;
  member_ptr_t                      cancel_pointer;
  generation_t                      slot_generation;
  member_ptr_t                      resolved_span;
  logic                             cancel_live;
  logic                             cancel_stale;
  logic                             cancel_resolved;
  logic                             cancel_refuse;
  logic                             cancel_take;
  logic                             drop_room;
  logic                             drop_valid;
  logic                             drop_pop;
  member_index_t                    drop_slot;
  logic          [DROP_COUNT_W-1:0] drop_count;
  logic          [     MEMBERS-1:0] cancelled_q;
  logic                             cancel_refused_q;
  logic                             stale_cancel_q;

  assign cancel_slot = MEMBER_INDEX_W'(cancel_i.index);
  assign cancel_distance = cancel_slot - member_tail_q[MEMBER_INDEX_W-1:0];
  assign cancel_offset = member_ptr_t'(cancel_distance);
  assign cancel_pointer = member_tail_q + cancel_offset;
  assign resolved_span = unresolved_start - member_tail_q;
  assign cancel_live = cancel_offset < members_used;
  assign slot_generation = cancel_pointer[MEMBER_PTR_W-1-:GENERATION_W] -
                           generation_t'(!cancel_live);
  assign cancel_stale = slot_generation != cancel_i.generation;
  assign cancel_resolved = cancel_offset < resolved_span;
  assign cancel_refuse   = !cancel_live || cancel_stale || cancel_resolved ||
                           cancelled_q[cancel_slot] ||
                           (cancel_i.drop && !drop_room);
  assign cancel_take = cancel_valid_i && !cancel_refuse;

  mo_fifo #(
    .WIDTH(MEMBER_INDEX_W),
    .DEPTH(DROP_DEPTH)
  ) u_drops (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(cancel_take && cancel_i.drop),
    .push_ready_o(drop_room),
    .push_data_i (cancel_slot),
    .pop_valid_o (drop_valid),
    .pop_ready_i (drop_pop),
    .pop_data_o  (drop_slot),
    .count_o     (drop_count)
  );

  // Member reads
  // One read a cycle for a drop or the walk, when the member RAM is not being
  // written and the output FIFO has room for what is already on its way. A
  // cancelled member is stepped over without a read. The walk waits while a
  // drop waits, because a dropped member it passed could be given to a new
  // grant before the drop's read.
  logic          [  OUT_COUNT_W-1:0] out_count;
  logic                              out_credit;
  logic          [ STAT_COUNT_W-1:0] stat_count;
  logic                              stat_credit;
  logic                              ram_free;
  member_index_t                     walk_slot;
  logic                              walk_skip;
  logic                              walk_read;
  logic                              walk_step;
  logic                              reserved_read;
  issue_e                            issue;
  issue_e                            issue_q;
  burst_result_e                     issue_result_q;
  completion_t                       pass_q;
  logic          [MEMBER_WORD_W-1:0] member_rdata;

  assign out_credit = 32'(out_count) + 32'(issue_q inside {ISSUE_DROP, ISSUE_WALK, ISSUE_PASS}) <
                      OUT_DEPTH;
  assign stat_credit = 32'(stat_count) +
                       32'(issue_q inside {ISSUE_DROP, ISSUE_WALK, ISSUE_RESERVED}) < STAT_DEPTH;
  assign ram_free = !member_valid_i;
  assign walk_slot = member_tail_q[MEMBER_INDEX_W-1:0];
  assign drop_pop = drop_valid && ram_free && out_credit && stat_credit;
  assign walk_skip = !drop_valid && walk_active && cancelled_q[walk_slot];
  assign walk_read = !drop_valid && walk_active && !cancelled_q[walk_slot] && ram_free &&
                     out_credit && stat_credit;
  assign walk_step = walk_skip || walk_read;
  assign pass_accept = monitor_valid_i && !frame_completion && !reserved_completion && !drop_pop &&
                       !walk_read && !reserved_read && out_credit;

  always_comb begin
    if (frame_completion) begin
      monitor_ready_o = frame_accept;
    end else if (reserved_completion) begin
      monitor_ready_o = reserved_accept;
    end else begin
      monitor_ready_o = pass_accept;
    end
  end

  always_comb begin
    if (drop_pop) begin
      issue = ISSUE_DROP;
    end else if (walk_read) begin
      issue = ISSUE_WALK;
    end else if (reserved_read) begin
      issue = ISSUE_RESERVED;
    end else if (pass_accept) begin
      issue = ISSUE_PASS;
    end else begin
      issue = ISSUE_NONE;
    end
  end

  mo_ram_sp #(
    .DEPTH(MEMBERS),
    .WIDTH(MEMBER_WORD_W)
  ) u_members (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (member_valid_i || drop_pop || walk_read),
    .we_i   (member_valid_i),
    .addr_i (member_valid_i ? member_slot_o : (drop_pop ? drop_slot : walk_slot)),
    .wdata_i(MEMBER_WORD_W'(member_i)),
    .rdata_o(member_rdata)
  );

  // Pointers, cancel bits and the frame head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_head_q    <= '0;
      member_tail_q    <= '0;
      resolved_end_q   <= '0;
      frame_head_q     <= '0;
      frame_closed_q   <= '0;
      frame_tail_q     <= '0;
      record_reading_q <= 1'b0;
      head_loaded_q    <= 1'b0;
      head_first_q     <= '0;
      head_end_q       <= '0;
      walk_result_q    <= BURST_ON_TIME;
      cancelled_q      <= '0;
      cancel_refused_q <= 1'b0;
      stale_cancel_q   <= 1'b0;
      issue_q          <= ISSUE_NONE;
      issue_result_q   <= BURST_ON_TIME;
      pass_q           <= '0;
    end else begin
      if (member_valid_i) begin
        member_head_q <= member_head_q + 1'b1;
      end
      if (walk_step) begin
        member_tail_q <= member_tail_q + 1'b1;
      end
      if (frame_take_i) begin
        frame_head_q <= frame_head_q + 1'b1;
      end
      if (frame_close_i) begin
        frame_closed_q <= frame_closed_q + 1'b1;
      end

      record_reading_q <= record_read;
      if (record_reading_q) begin
        head_loaded_q <= 1'b1;
        head_first_q  <= record_read_data.first;
        head_end_q    <= resolved_end_q + member_ptr_t'(record_read_data.count);
      end else if (frame_accept) begin
        head_loaded_q <= 1'b0;
      end

      if (frame_accept) begin
        resolved_end_q <= head_end_q;
        walk_result_q  <= monitor_i.result;
        frame_tail_q   <= frame_tail_q + 1'b1;
      end
      if (reserved_accept) begin
        walk_result_q <= monitor_i.result;
      end

      if (member_valid_i) begin
        cancelled_q[member_slot_o] <= 1'b0;
      end
      if (cancel_take) begin
        cancelled_q[cancel_slot] <= 1'b1;
      end
      cancel_refused_q <= cancel_valid_i && cancel_refuse;
      stale_cancel_q <= cancel_valid_i && cancel_stale;

      issue_q <= issue;
      if (drop_pop) begin
        issue_result_q <= BURST_DROPPED;
      end else begin
        issue_result_q <= walk_result_q;
      end
      if (pass_accept) begin
        pass_q <= monitor_i;
      end
    end
  end

  assign cancel_refused_o = cancel_refused_q;
  assign stale_cancel_o   = stale_cancel_q;

  // Reservation members
  // Members of a reservation frame arrive one after the other with their
  // frame's entry, and frames complete in entry order, so each frame's members
  // are a run at the ring's tail. The walk reads ahead one word a cycle and
  // stops at the first word of another entry, or at the head. It may have
  // read one more word by then, which it ignores, and the next walk reads
  // both again.
  reserved_ptr_t                                 reserved_head_q;
  reserved_ptr_t                                 reserved_tail_q;
  reserved_ptr_t                                 reserved_read_q;
  logic                [RESERVATION_ENTRY_W-1:0] reserved_entry_q;
  logic                                          reserved_matched_q;
  logic                [    RESERVED_WORD_W-1:0] reserved_rdata;
  reservation_member_t                           reserved_word;
  logic                                          reserved_push;
  logic                                          reserved_match;
  logic                                          reserved_end;
  logic                [     RESERVED_PTR_W-2:0] reserved_address;

  assign reserved_word = reservation_member_t'(reserved_rdata);
  assign reserved_push = reservation_valid_i && reservation_ready_o;
  assign reservation_ready_o = reserved_head_q - reserved_tail_q !=
                               reserved_ptr_t'(RESERVED_MEMBERS);
  assign reserved_match = reserved_walk_q && issue_q == ISSUE_RESERVED &&
                          reserved_word.entry == reserved_entry_q;
  assign reserved_end = reserved_walk_q &&
                        (issue_q == ISSUE_RESERVED ? !reserved_match :
                                                     reserved_read_q == reserved_head_q);
  assign reserved_read = reserved_walk_q && reserved_read_q != reserved_head_q && !reserved_push &&
                         !drop_pop && !walk_read && stat_credit;
  assign reserved_address = reserved_push ? reserved_head_q[RESERVED_PTR_W-2:0] :
                                            reserved_read_q[RESERVED_PTR_W-2:0];

  mo_ram_sp #(
    .DEPTH(RESERVED_MEMBERS),
    .WIDTH(RESERVED_WORD_W)
  ) u_reserved (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (reserved_push || reserved_read),
    .we_i   (reserved_push),
    .addr_i (reserved_address),
    .wdata_i(reservation_i),
    .rdata_o(reserved_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_head_q    <= '0;
      reserved_tail_q    <= '0;
      reserved_read_q    <= '0;
      reserved_walk_q    <= 1'b0;
      reserved_entry_q   <= '0;
      reserved_matched_q <= 1'b0;
    end else begin
      if (reserved_push) begin
        reserved_head_q <= reserved_head_q + 1'b1;
      end
      if (reserved_match) begin
        reserved_tail_q <= reserved_tail_q + 1'b1;
      end
      if (reserved_end) begin
        reserved_read_q <= reserved_tail_q;
      end else if (reserved_read) begin
        reserved_read_q <= reserved_read_q + 1'b1;
      end
      if (reserved_accept) begin
        reserved_walk_q    <= 1'b1;
        reserved_entry_q   <= RESERVATION_ENTRY_W'(monitor_i.llid);
        reserved_matched_q <= 1'b0;
      end else if (reserved_end) begin
        reserved_walk_q <= 1'b0;
      end else if (reserved_match) begin
        reserved_matched_q <= 1'b1;
      end
    end
  end

  // Completions out
  // A reservation member sends no completion, because the DBA takes none
  // for a fixed grant.
  ofdma_member_t member_read;
  completion_t   out_data;
  logic          out_ready;

  assign member_read = ofdma_member_t'(member_rdata[$bits(ofdma_member_t)-1:0]);

  always_comb begin
    if (issue_q == ISSUE_PASS) begin
      out_data = pass_q;
    end else begin
      out_data.kind   = member_read.kind;
      out_data.llid   = member_read.llid;
      out_data.epoch  = member_read.epoch;
      out_data.tag    = member_read.tag;
      out_data.result = issue_result_q;
    end
  end

  mo_fifo #(
    .WIDTH($bits(completion_t)),
    .DEPTH(OUT_DEPTH)
  ) u_completions (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(issue_q inside {ISSUE_DROP, ISSUE_WALK, ISSUE_PASS}),
    .push_ready_o(out_ready),
    .push_data_i (out_data),
    .pop_valid_o (completion_valid_o),
    .pop_ready_i (completion_ready_i),
    .pop_data_o  (completion_o),
    .count_o     (out_count)
  );

  // Member results to statistics
  // A read member is live when its epoch is still its LLID's. A live member
  // counts its frame's result, and a live dropped member counts as bad.
  llid_t       read_llid;
  epoch_t      read_epoch;
  logic        member_live;
  logic        stat_push;
  logic        stat_push_ready;
  stat_event_t stat_event;

  assign read_llid = issue_q == ISSUE_RESERVED ? reserved_word.llid : member_read.llid;
  assign read_epoch = issue_q == ISSUE_RESERVED ? reserved_word.epoch : member_read.epoch;
  assign member_live = 32'(read_llid) < NUM_LLIDS &&
                       epoch_i[LLID_INDEX_W'(read_llid)] == read_epoch;
  assign stat_push = (issue_q inside {ISSUE_DROP, ISSUE_WALK} || reserved_match) && member_live;

  always_comb begin
    stat_event.llid    = read_llid;
    stat_event.counter = (issue_result_q == BURST_ON_TIME) ? STAT_BURSTS_OK : STAT_BURSTS_BAD;
    stat_event.amount  = STAT_AMOUNT_W'(1);
  end

  mo_fifo #(
    .WIDTH($bits(stat_event_t)),
    .DEPTH(STAT_DEPTH)
  ) u_stats (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(stat_push),
    .push_ready_o(stat_push_ready),
    .push_data_i (stat_event),
    .pop_valid_o (stat_valid_o),
    .pop_ready_i (stat_ready_i),
    .pop_data_o  (stat_o),
    .count_o     (stat_count)
  );

  // Frame verdicts
  // The verdict goes out in the cycle after the walk's last member is read,
  // when that member's epoch is known. The frame's result is kept from the
  // last step, because the next frame's completion can be taken in the cycle
  // after it. A reservation walk learns it has ended one cycle after its last
  // member is read, and takes no completion before then.
  logic           walk_last;
  logic           walk_end_q;
  logic           live_seen_q;
  logic           live_now;
  burst_result_e  verdict_result_q;
  logic           verdict_valid_q;
  frame_verdict_t verdict_q;

  assign walk_last = walk_step && member_tail_q + 1'b1 == resolved_end_q;
  assign live_now  = (issue_q == ISSUE_WALK || reserved_match) && member_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_end_q       <= 1'b0;
      live_seen_q      <= 1'b0;
      verdict_result_q <= BURST_ON_TIME;
      verdict_valid_q  <= 1'b0;
      verdict_q        <= '0;
    end else begin
      walk_end_q      <= walk_last;
      verdict_valid_q <= walk_end_q || reserved_end;
      if (walk_last) begin
        verdict_result_q <= walk_result_q;
      end
      if (walk_end_q || reserved_end) begin
        live_seen_q           <= 1'b0;
        verdict_q.reservation <= reserved_end;
        verdict_q.live        <= live_seen_q || live_now;
        verdict_q.result      <= reserved_end ? walk_result_q : verdict_result_q;
      end else if (live_now) begin
        live_seen_q <= 1'b1;
      end
    end
  end

  assign verdict_valid_o = verdict_valid_q;
  assign verdict_o       = verdict_q;

  // Assertions
  logic          unused_words;
  member_index_t drop_distance;

  assign drop_distance = drop_slot - member_tail_q[MEMBER_INDEX_W-1:0];

  assign unused_words = ^{member_rdata[MEMBER_WORD_W-1:$bits(
    ofdma_member_t
  )], drop_count, head_first_q, out_ready, drop_distance, cancel_pointer[MEMBER_INDEX_W-1:0]};

  `MO_ASSERT_KNOWN(cancel_valid_known_a, cancel_valid_i)
  `MO_ASSERT_KNOWN(cancel_known_a, cancel_i, cancel_valid_i)
  `MO_ASSERT_KNOWN(monitor_valid_known_a, monitor_valid_i)
  `MO_ASSERT_KNOWN(monitor_known_a, monitor_i, monitor_valid_i)
  `MO_ASSERT_KNOWN(member_known_a, member_read, issue_q inside {ISSUE_DROP, ISSUE_WALK})
  `MO_ASSERT_HANDSHAKE(monitor_handshake_a, monitor_valid_i, monitor_ready_o, monitor_i)
  `MO_ASSERT_HANDSHAKE(completion_handshake_a, completion_valid_o, completion_ready_i, completion_o)
  `MO_ASSERT(member_room_a, member_valid_i |-> member_room_o)
  `MO_ASSERT(frame_room_a, frame_take_i |-> frame_room_o)
  `MO_ASSERT(close_taken_a, frame_close_i |-> frame_closed_q != frame_head_q)
  `MO_ASSERT(close_nonempty_a, frame_close_i |-> frame_record_i.count != '0)
  `MO_ASSERT(
    close_in_ring_a,
    frame_close_i |-> frame_record_i.first + MEMBER_INDEX_W'(frame_record_i.count) == member_slot_o)
  `MO_ASSERT(members_in_range_a, members_used <= member_ptr_t'(MEMBERS))
  `MO_ASSERT(frames_in_range_a, frames_used <= frame_ptr_t'(FRAME_RECORDS))
  `MO_ASSERT(frames_ordered_a, frame_closed_q - frame_tail_q <= frames_used)
  `MO_ASSERT(resolved_ordered_a, resolved_end_q - member_tail_q <= members_used)
  `MO_ASSERT(head_contiguous_a,
             head_loaded_q |-> head_first_q == resolved_end_q[MEMBER_INDEX_W-1:0])
  `MO_ASSERT(
    completion_in_order_a,
    monitor_valid_i && frame_completion |-> frame_tail_q != frame_head_q && monitor_i.llid == frame_tail_q[FRAME_INDEX_W-1:0])
  `MO_ASSERT(
    frame_result_a,
    monitor_valid_i && frame_completion |-> monitor_i.result inside {BURST_ON_TIME, BURST_EARLY, BURST_LATE, BURST_MISSING})
  `MO_ASSERT(
    cancel_once_a,
    cancel_valid_i && cancel_live && !cancel_stale && !cancel_resolved |-> !cancelled_q[cancel_slot])
  `MO_ASSERT(drop_read_live_a, drop_pop |-> member_ptr_t'(drop_distance) < members_used)
  `MO_ASSERT(read_or_write_a, !(member_valid_i && (drop_pop || walk_read)))
  `MO_ASSERT(out_room_a, issue_q inside {ISSUE_DROP, ISSUE_WALK, ISSUE_PASS} |-> out_ready)
  `MO_ASSERT(stat_room_a, stat_push |-> stat_push_ready)
  `MO_ASSERT_HANDSHAKE(stat_handshake_a, stat_valid_o, stat_ready_i, stat_o)
  `MO_ASSERT(walk_in_frame_a, walk_end_q |-> !walk_last)
  `MO_ASSERT(one_walk_a, !(walk_active && reserved_walk_q))
  `MO_ASSERT(one_verdict_a, !(walk_end_q && reserved_end))
  `MO_ASSERT(
    reserved_result_a,
    monitor_valid_i && reserved_completion |-> monitor_i.result inside {BURST_ON_TIME, BURST_EARLY, BURST_LATE, BURST_MISSING})
  // Every reservation frame has at least the member that pushed its entry, so
  // a walk that finds none has lost its place in the ring
  `MO_ASSERT(reserved_member_found_a, reserved_end |-> reserved_matched_q)
  `MO_ASSERT(reserved_in_range_a,
             reserved_head_q - reserved_tail_q <= reserved_ptr_t'(RESERVED_MEMBERS))
  `MO_ASSERT_KNOWN(reservation_valid_known_a, reservation_valid_i)
  `MO_ASSERT_KNOWN(reservation_known_a, reservation_i, reservation_valid_i)
  `MO_COVER(reserved_walk_c, reserved_end && reserved_matched_q)
  `MO_COVER(reserved_full_c, !reservation_ready_o)
  `MO_COVER(drop_refused_c,
            cancel_valid_i && cancel_i.drop && cancel_live && !cancel_resolved && !drop_room)
  `MO_COVER(
    cancel_at_completion_c,
    cancel_valid_i && frame_accept && cancel_live && cancel_offset >= resolved_end_q - member_tail_q && cancel_resolved)
  `MO_COVER(walk_skip_c, walk_skip)
  `MO_COVER(stale_cancel_c, cancel_valid_i && cancel_stale && cancel_live)
  `MO_COVER(frame_without_live_member_c, verdict_valid_o && !verdict_o.live)
  `MO_COVER(stat_wait_c, (drop_valid || walk_active) && !stat_credit)
  `MO_COVER(members_full_c, !member_room_o)
  `MO_COVER(frames_full_c, !frame_room_o)

endmodule
