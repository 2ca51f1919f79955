// The GATE builder keeps GATE descriptors from the timeline and REGISTER
// descriptors from registration in four small queues and turns the best head
// into a 15-beat control frame for the downstream mux. Every cycle we check
// the chosen head against the LLID state and its latest egress TQ, and a head
// that fails is dropped or handed back to the timeline as a move, with a
// cancel to the burst monitor. Until the mux takes the first beat the offer is
// chosen again every cycle, so it may change or be withdrawn. The head leaves
// its queue only when the mux reports that the PCS accepted the first beat.
// If the PCS refused it, we choose again with the same checks, so a GATE held
// back past its deadline is moved or dropped instead of sent late. A move goes
// to the timeline only once the burst monitor has taken its cancel, because a
// refused cancel means the entry already has its result and the grant has
// completed. Taken moves wait for the timeline in a two-entry queue, whose
// second entry is kept for a late head of a queue the timeline waits on, so
// such a head is moved also while an earlier move waits for the timeline.
// While a moved GATE is on its way back we tell the mux to start
// no data frame, so the GATE does not wait behind one. In the OFDMA build the
// allocator sends the member GATEs, and it takes their cancels and moves in
// place of the monitor and the timeline.
// The flop queues hold only what selection and the checks read, and the rest
// of each GATE waits in a payload RAM that is read after the first beat is
// taken and after a move. Fixed GATEs wait whole in a RAM of their own.
module mo_gate_builder
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_gate_builder_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS,
  parameter variant_e    VARIANT   = VARIANT_TDMA
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  time_t                          now_i,
  input  cfg_t                           cfg_i,
  // GATE descriptors from timeline
  input  logic                           gate_valid_i,
  output logic                           gate_ready_o,
  input  gate_desc_t                     gate_i,
  input  logic                           gate_waiting_i,
  // member GATE descriptors from the OFDMA allocator
  input  logic                           member_valid_i,
  output logic                           member_ready_o,
  input  gate_desc_t                     member_i,
  input  logic                           member_waiting_i,
  // REGISTER frames from registration
  input  logic                           register_valid_i,
  output logic                           register_ready_o,
  input  register_desc_t                 register_i,
  output logic                           register_sent_o,
  input  logic           [         15:0] disc_random_range_i,
  // LLID state
  input  logic           [NUM_LLIDS-1:0] active_i,
  input  epoch_t         [NUM_LLIDS-1:0] epoch_i,
  // moves to timeline, cancels to burst monitor
  output logic                           move_valid_o,
  input  logic                           move_ready_i,
  output gate_desc_t                     move_o,
  output logic                           move_pending_o,
  output logic                           cancel_valid_o,
  output cancel_t                        cancel_o,
  input  logic                           cancel_refused_i,
  output logic                           member_cancel_valid_o,
  input  logic                           member_cancel_refused_i,
  // control frames to downstream mux
  output logic                           ctl_valid_o,
  input  logic                           ctl_ready_i,
  output logic           [         31:0] ctl_data_o,
  output logic                           ctl_sof_o,
  output logic                           ctl_eof_o,
  output wire_llid_t                     ctl_llid_o,
  output logic                           ctl_wait_fill_o,
  output tq_t                            ctl_wait_target_o,
  output logic                           ctl_coming_o,
  input  logic                           ctl_started_i,
  input  logic                           ctl_refused_i,
  // status
  output logic                           stat_valid_o,
  output stat_event_t                    stat_o,
  output logic                           gate_move_o,
  output logic                           fixed_gate_drop_o,
  output logic                           late_gate_drop_o
);

  import mo_mpcp_pkg::*;

  `include "mo_assert.svh"

  localparam int unsigned REGISTER_DEPTH = 2;
  localparam int unsigned LLID_INDEX_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  // Cycles a stuck move waits before a late head of a blocked queue that
  // finds the move queue full is dropped. Either mover fills the gaps in its
  // pipeline ahead of its input well within this.
  localparam int unsigned DROP_WAIT_CYCLES = 32;
  localparam int unsigned DROP_WAIT_W = $clog2(DROP_WAIT_CYCLES + 1);

  // Moves waiting for the mover
  localparam int unsigned MOVE_QUEUE_DEPTH = 2;
  localparam int unsigned MOVE_COUNT_W = $clog2(MOVE_QUEUE_DEPTH + 1);

  // Longest hold on data after a move, and moves counted on their way back
  localparam int unsigned RETURN_CYCLES = 255;
  localparam int unsigned RETURN_TIMER_W = $clog2(RETURN_CYCLES + 1);
  localparam int unsigned RETURN_COUNT_W = 4;

  // Frame body, without the FCS beat that the mux appends
  localparam int unsigned BODY_BYTES = OFS_FCS;
  localparam int unsigned BEAT_W = 4;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(FCS_BEAT - 1);

  typedef enum logic [1:0] {
    FRAME_GATE      = 2'd0,
    FRAME_DISCOVERY = 2'd1,
    FRAME_REGISTER  = 2'd2
  } frame_e;

  typedef enum logic [1:0] {
    ACTION_NONE  = 2'd0,
    ACTION_OFFER = 2'd1,
    ACTION_DROP  = 2'd2,
    ACTION_MOVE  = 2'd3
  } action_e;

  // One move at a time sends its cancel and waits for the answer
  typedef enum logic [1:0] {
    MOVE_IDLE   = 2'd0,
    MOVE_CANCEL = 2'd1,
    MOVE_ANSWER = 2'd2
  } move_state_e;

  // First beat that carries payload fields
  localparam logic [BEAT_W-1:0] PAYLOAD_BEAT = BEAT_W'(GATE_OFS_GRANT_COUNT / 4);

  function automatic logic tq_before(tq_t a, tq_t b);
    tq_t difference;
    difference = a - b;
    return difference[TQ_W-1];
  endfunction

  function automatic logic movable(grant_kind_e kind, logic moved);
    return !moved && (kind == GRANT_DYNAMIC || kind == GRANT_POLL || kind == GRANT_REG_ACK);
  endfunction

  function automatic queue_e queue_of(grant_kind_e kind);
    case (kind)
      GRANT_DYNAMIC: return QUEUE_IMMEDIATE;
      GRANT_FIXED:   return QUEUE_TIMED;
      default:       return QUEUE_SMALL;
    endcase
  endfunction

  // Input queues
  // A member GATE waits while the timeline pushes into the same queue, and
  // while the timeline pushes into the payload store. Member GATEs are never
  // fixed, so only the timeline pushes into the timed queue.
  queue_e                               target;
  queue_e                               member_target;
  logic                                 member_push;
  logic                                 store_busy;
  logic           [NUM_GATE_QUEUES-1:0] push;
  logic           [NUM_GATE_QUEUES-1:0] push_ready;
  logic           [NUM_GATE_QUEUES-1:0] head_valid;
  logic           [NUM_GATE_QUEUES-1:0] pop;
  gate_check_t    [NUM_GATE_QUEUES-1:0] head;
  slot_t          [NUM_GATE_QUEUES-1:0] head_slot;
  time_t                                timed_release;
  gate_payload_t                        timed_payload;
  logic                                 store_read;
  slot_t                                store_slot;
  gate_payload_t                        store_rdata;
  logic                                 register_head_valid;
  logic                                 register_pop;
  register_desc_t                       register_head;

  assign target = queue_of(gate_i.kind);
  assign member_target = queue_of(member_i.kind);

  // The payload store reads in store_busy cycles, which are known a cycle
  // ahead, so a push into the immediate or small queue waits them out
  assign gate_ready_o = push_ready[target] && !(store_busy && target != QUEUE_TIMED);
  assign member_ready_o = OFDMA && push_ready[member_target] && !store_busy &&
                          !(gate_valid_i && target == member_target) &&
                          !(gate_valid_i && gate_ready_o && target != QUEUE_TIMED);
  assign member_push = member_valid_i && member_ready_o;

  always_comb begin
    for (int queue = 0; queue < NUM_GATE_QUEUES; queue++) begin
      push[queue] = (gate_valid_i && gate_ready_o && target == queue_e'(queue)) ||
                    (member_push && member_target == queue_e'(queue));
    end
  end

  mo_gate_builder_store #(
    .VARIANT(VARIANT)
  ) u_store (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .release_lead_i (TQ_W'(cfg_i.release_lead_tq)),
    .push_i         (push),
    .push_ready_o   (push_ready),
    .member_push_i  (member_push),
    .gate_i         (gate_i),
    .member_i       (member_i),
    .head_valid_o   (head_valid),
    .pop_i          (pop),
    .head_o         (head),
    .head_slot_o    (head_slot),
    .timed_release_o(timed_release),
    .timed_payload_o(timed_payload),
    .read_i         (store_read),
    .read_slot_i    (store_slot),
    .read_data_o    (store_rdata)
  );

  logic [$clog2(REGISTER_DEPTH+1)-1:0] register_count;

  mo_fifo #(
    .WIDTH($bits(register_desc_t)),
    .DEPTH(REGISTER_DEPTH)
  ) u_register_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(register_valid_i),
    .push_ready_o(register_ready_o),
    .push_data_i (register_i),
    .pop_valid_o (register_head_valid),
    .pop_ready_i (register_pop),
    .pop_data_o  (register_head),
    .count_o     (register_count)
  );

  // Head checks
  // A head chosen in this cycle is offered in the next one at the earliest,
  // and the next phase-0 cycle after that is (now.tq + 1, 0), so the head is
  // late once now.tq reaches its latest egress TQ.
  logic        [NUM_GATE_QUEUES-1:0] released;
  logic        [NUM_GATE_QUEUES-1:0] urgent;
  logic        [NUM_GATE_QUEUES-1:0] late;
  logic        [NUM_GATE_QUEUES-1:0] must_move;
  logic        [NUM_GATE_QUEUES-1:0] move_allowed;
  logic        [NUM_GATE_QUEUES-1:0] move_dropped;
  logic        [NUM_GATE_QUEUES-1:0] eligible;
  logic        [NUM_GATE_QUEUES-1:0] blocked;
  logic        [NUM_GATE_QUEUES-1:0] member_blocked;
  logic        [NUM_GATE_QUEUES-1:0] mover_blocked;
  logic        [NUM_GATE_QUEUES-1:0] held;
  logic                              timeline_blocked;
  logic                              move_stuck;
  logic        [    DROP_WAIT_W-1:0] drop_wait_q;
  logic                              drop_wait_over;
  move_state_e                       move_state_q;
  logic        [   MOVE_COUNT_W-1:0] move_count;

  // The timeline or the allocator holds a GATE it cannot push because the
  // builder queue for it is full. A push held for a store read is not counted,
  // because the read ends in the same cycle.
  assign timeline_blocked = |blocked;

  always_comb begin
    for (int queue = 0; queue < NUM_GATE_QUEUES; queue++) begin
      member_blocked[queue] = !push_ready[queue] && member_waiting_i &&
                              member_target == queue_e'(queue);
      blocked[queue] = member_blocked[queue] ||
                       (!push_ready[queue] && gate_waiting_i && target == queue_e'(queue));
    end
  end

  // The queues a stuck move can wait for. A mover whose own output is held
  // waits for that queue alone. The allocator may otherwise wait for a frame
  // from the timeline, and so for the queue that holds the timeline up.
  assign mover_blocked = (member_blocked != '0) ? member_blocked : blocked;

  // The oldest waiting move finds the mover's input busy
  assign move_stuck = move_valid_o && !move_ready_i;

  // The urgency threshold comes from the head alone, so only one compare
  // waits for now
  always_comb begin
    for (int queue = 0; queue < NUM_GATE_QUEUES; queue++) begin
      released[queue] = queue_e'(queue) != QUEUE_TIMED || !time_before(now_i, timed_release);
      urgent[queue] = !tq_before(now_i.tq, head[queue].latest_egress_tq - URGENCY_MARGIN_TQ);
      late[queue] = !tq_before(now_i.tq, head[queue].latest_egress_tq);
      must_move[queue] = late[queue] && movable(head[queue].kind, head[queue].moved);
      held[queue] = head_valid[queue] && must_move[queue] && blocked[queue];
    end
  end

  // A late head that must move is cancelled as soon as no other cancel is
  // out and the move queue is empty, also while the mover waits on a blocked
  // queue, so its burst's entry is gone long before the receiver reset. A
  // held head may take the last entry, because the move ahead of it may wait
  // for the very slot it holds. It is dropped only when the queue is full and
  // the oldest move has stayed stuck past the drop wait. Both terms count
  // only for a head that must move, so they read blocked in place of held to
  // keep now off their path.
  always_comb begin
    for (int queue = 0; queue < NUM_GATE_QUEUES; queue++) begin
      move_allowed[queue] = move_state_q == MOVE_IDLE &&
                            (blocked[queue] ? move_count != MOVE_COUNT_W'(MOVE_QUEUE_DEPTH) :
                                              move_count == '0);
      move_dropped[queue] = blocked[queue] && !move_allowed[queue] && mover_blocked[queue] &&
                            move_stuck && drop_wait_over;
      eligible[queue] = head_valid[queue] && released[queue] &&
                        (!must_move[queue] || move_allowed[queue] || move_dropped[queue]);
    end
  end

  // Selection
  // Urgent heads go first, the earliest deadline first and queue order on a
  // tie. The deadline compares do not depend on now, so they run in parallel
  // with the urgency checks.
  logic                         immediate_first;
  logic                         timed_first;
  logic                         small_first;
  logic   [NUM_GATE_QUEUES-1:0] rush;
  queue_e                       selected;
  logic                         selected_valid;

  always_comb begin
    immediate_first =
      !tq_before(head[QUEUE_TIMED].latest_egress_tq, head[QUEUE_IMMEDIATE].latest_egress_tq);
    timed_first =
      !tq_before(head[QUEUE_SMALL].latest_egress_tq, head[QUEUE_TIMED].latest_egress_tq);
    small_first =
      tq_before(head[QUEUE_SMALL].latest_egress_tq, head[QUEUE_IMMEDIATE].latest_egress_tq);
  end

  assign rush = eligible & urgent;

  always_comb begin
    selected = QUEUE_REGISTER;
    selected_valid = 1'b1;
    if (rush[QUEUE_IMMEDIATE] && (!rush[QUEUE_TIMED] || immediate_first) &&
        (!rush[QUEUE_SMALL] || !small_first)) begin
      selected = QUEUE_IMMEDIATE;
    end else if (rush[QUEUE_TIMED] && (!rush[QUEUE_SMALL] || timed_first)) begin
      selected = QUEUE_TIMED;
    end else if (rush[QUEUE_SMALL]) begin
      selected = QUEUE_SMALL;
    end else if (eligible[QUEUE_IMMEDIATE]) begin
      selected = QUEUE_IMMEDIATE;
    end else if (eligible[QUEUE_TIMED]) begin
      selected = QUEUE_TIMED;
    end else if (eligible[QUEUE_SMALL]) begin
      selected = QUEUE_SMALL;
    end else begin
      selected_valid = register_head_valid;
    end
  end

  // Checks on the chosen head
  gate_check_t                    selected_gate;
  slot_t                          selected_slot;
  logic                           selected_late;
  logic                           selected_move_allowed;
  logic                           selected_stale;
  logic                           llid_known;
  logic        [LLID_INDEX_W-1:0] llid_index;
  action_e                        action;

  always_comb begin
    selected_gate = head[QUEUE_IMMEDIATE];
    selected_slot = head_slot[QUEUE_IMMEDIATE];
    selected_late = late[QUEUE_IMMEDIATE];
    selected_move_allowed = move_allowed[QUEUE_IMMEDIATE];
    for (int queue = 1; queue < NUM_GATE_QUEUES; queue++) begin
      if (selected == queue_e'(queue)) begin
        selected_gate = head[queue];
        selected_slot = head_slot[queue];
        selected_late = late[queue];
        selected_move_allowed = move_allowed[queue];
      end
    end
  end

  assign llid_index = LLID_INDEX_W'(selected_gate.llid);
  assign llid_known = 32'(selected_gate.llid) < NUM_LLIDS;

  // Discovery GATEs belong to no LLID, and REGISTER_ACK grants go to an LLID
  // that is still registering
  always_comb begin
    selected_stale = 1'b0;
    if (selected_gate.kind != GRANT_DISCOVERY) begin
      if (!llid_known || epoch_i[llid_index] != selected_gate.epoch) begin
        selected_stale = 1'b1;
      end else if (selected_gate.kind != GRANT_REG_ACK && !active_i[llid_index]) begin
        selected_stale = 1'b1;
      end
    end
  end

  always_comb begin
    if (!selected_valid) begin
      action = ACTION_NONE;
    end else if (selected == QUEUE_REGISTER) begin
      action = ACTION_OFFER;
    end else if (selected_stale) begin
      action = ACTION_DROP;
    end else if (selected_late) begin
      action = movable(selected_gate.kind, selected_gate.moved) && selected_move_allowed ?
        ACTION_MOVE : ACTION_DROP;
    end else begin
      action = ACTION_OFFER;
    end
  end

  // Output frame state
  logic                        out_valid_q;
  logic           [BEAT_W-1:0] beat_q;
  frame_e                      out_frame_q;
  queue_e                      out_queue_q;
  gate_check_t                 out_check_q;
  gate_payload_t               out_payload_q;
  slot_t                       out_slot_q;
  register_desc_t              out_register_q;
  logic           [      15:0] out_random_range_q;
  mac_t                        out_source_q;
  logic           [       7:0] out_sync_q;
  logic                        accept;
  logic                        sof_accept;
  logic                        eof_accept;
  logic                        in_flight;
  logic                        start_wait_q;
  logic                        queues_busy;
  logic                        reload;
  logic                        load;
  logic                        offer;
  logic                        drop;
  logic                        move;

  assign accept = ctl_valid_o && ctl_ready_i;
  assign sof_accept = accept && ctl_sof_o;
  assign eof_accept = accept && ctl_eof_o;
  assign in_flight = out_valid_q && beat_q != '0;
  assign reload = !in_flight || eof_accept || ctl_refused_i;
  assign load = reload && !(accept && !ctl_eof_o);

  // The offered head stays in its queue from the mux taking its first beat
  // until the PCS accepts that beat, and selection may pick it again in the
  // meantime, so no action may touch the queues until the start is refused
  assign queues_busy = sof_accept || (start_wait_q && !ctl_refused_i);
  assign offer = !sof_accept && reload && action == ACTION_OFFER;
  assign drop = !queues_busy && action == ACTION_DROP;
  assign move = !queues_busy && action == ACTION_MOVE;

  always_comb begin
    for (int queue = 0; queue < NUM_GATE_QUEUES; queue++) begin
      pop[queue] = (ctl_started_i && out_queue_q == queue_e'(queue)) ||
                   ((drop || move) && selected == queue_e'(queue));
    end
  end

  assign register_pop = ctl_started_i && out_queue_q == QUEUE_REGISTER;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 1'b0;
    end else if (sof_accept) begin
      start_wait_q <= 1'b1;
    end else if (ctl_started_i || ctl_refused_i) begin
      start_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      beat_q <= '0;
      out_frame_q <= FRAME_GATE;
      out_queue_q <= QUEUE_IMMEDIATE;
    end else if (accept && !ctl_eof_o) begin
      beat_q <= beat_q + 1'b1;
    end else if (load) begin
      out_valid_q <= offer;
      beat_q <= '0;
      out_queue_q <= selected;
      if (selected == QUEUE_REGISTER) begin
        out_frame_q <= FRAME_REGISTER;
      end else if (selected_gate.kind == GRANT_DISCOVERY) begin
        out_frame_q <= FRAME_DISCOVERY;
      end else begin
        out_frame_q <= FRAME_GATE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_check_q <= selected_gate;
      out_slot_q <= selected_slot;
      out_register_q <= register_head;
      out_random_range_q <= disc_random_range_i;
      out_source_q <= cfg_i.olt_mac;
      out_sync_q <= cfg_i.sync_tq;
    end
  end

  // Payload reads
  // The store is read in the cycle after the first beat of a frame from the
  // immediate or small queue is taken, and in the cycle after a move, and
  // pushes wait in those cycles. The frame's payload is taken from the read
  // data a cycle later, well before beat 5 needs it. A fixed GATE's payload
  // comes with its head at the load.
  logic  frame_read_q;
  logic  frame_capture_q;
  logic  move_read;
  slot_t move_slot_q;

  assign move_read = move_state_q == MOVE_CANCEL;
  assign store_busy = frame_read_q || move_read;
  assign store_read = store_busy;
  assign store_slot = frame_read_q ? out_slot_q : move_slot_q;

  // A load in between replaces the frame, and its read is then for nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_read_q    <= 1'b0;
      frame_capture_q <= 1'b0;
    end else begin
      frame_read_q    <= sof_accept && out_queue_q inside {QUEUE_IMMEDIATE, QUEUE_SMALL};
      frame_capture_q <= frame_read_q && !load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_payload_q <= timed_payload;
    end else if (frame_capture_q) begin
      out_payload_q <= store_rdata;
    end
  end

  // Frame bytes
  logic [BODY_BYTES-1:0][7:0] body;
  mac_t                       destination;
  logic [          15:0]      opcode;

  always_comb begin
    body = '0;
    destination = MAC_CONTROL_DA;
    opcode = OPCODE_GATE;
    if (out_frame_q == FRAME_REGISTER) begin
      destination = out_register_q.destination_mac;
      opcode = OPCODE_REGISTER;
    end

    for (int i = 0; i < 6; i++) begin
      body[OFS_DA+i] = destination[8*(5-i)+:8];
      body[OFS_SA+i] = out_source_q[8*(5-i)+:8];
    end
    body[OFS_ETHERTYPE] = ETHERTYPE_MAC_CONTROL[15:8];
    body[OFS_ETHERTYPE+1] = ETHERTYPE_MAC_CONTROL[7:0];
    body[OFS_OPCODE] = opcode[15:8];
    body[OFS_OPCODE+1] = opcode[7:0];

    case (out_frame_q)
      FRAME_GATE: begin
        body[GATE_OFS_GRANT_COUNT] = 8'($countones(out_payload_q.bitmap));
        body[GATE_OFS_BITMAP] = out_payload_q.bitmap;
        body[GATE_OFS_FORCE_REPORT] = out_payload_q.force_report;
        for (int i = 0; i < 4; i++) begin
          body[GATE_OFS_START+i] = out_payload_q.start_tq[8*(3-i)+:8];
        end
        body[GATE_OFS_LENGTH] = out_payload_q.length_tq[15:8];
        body[GATE_OFS_LENGTH+1] = out_payload_q.length_tq[7:0];
        body[GATE_OFS_EPOCH] = out_check_q.epoch;
        // A queue whose bitmap bit is clear goes out with length zero
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          if (out_payload_q.bitmap[queue]) begin
            body[GATE_OFS_QUEUE_LENGTH+2*queue]   = out_payload_q.lengths[queue][15:8];
            body[GATE_OFS_QUEUE_LENGTH+2*queue+1] = out_payload_q.lengths[queue][7:0];
          end
        end
        if (VARIANT == VARIANT_OFDMA) begin
          body[GATE_OFS_SC_INI] = 8'(out_payload_q.block_first);
          body[GATE_OFS_SC_FIN] = 8'(out_payload_q.block_last);
        end
      end
      FRAME_DISCOVERY: begin
        body[GATE_OFS_GRANT_COUNT] = 8'd1;
        body[GATE_OFS_FLAGS] = GATE_FLAG_DISCOVERY;
        for (int i = 0; i < 4; i++) begin
          body[GATE_OFS_START+i] = out_payload_q.start_tq[8*(3-i)+:8];
        end
        body[GATE_OFS_LENGTH] = out_payload_q.length_tq[15:8];
        body[GATE_OFS_LENGTH+1] = out_payload_q.length_tq[7:0];
        body[DISC_OFS_RANDOM_RANGE] = out_random_range_q[15:8];
        body[DISC_OFS_RANDOM_RANGE+1] = out_random_range_q[7:0];
        body[DISC_OFS_SYNC_TIME+1] = out_sync_q;
      end
      default: begin
        body[REG_OFS_LLID] = out_register_q.llid_wire[15:8];
        body[REG_OFS_LLID+1] = out_register_q.llid_wire[7:0];
        body[REG_OFS_FLAG] = out_register_q.flag;
        body[REG_OFS_PENDING_GRANTS] = out_register_q.pending_grants;
        body[REG_OFS_SYNC_TIME+1] = out_sync_q;
        body[REG_OFS_EPOCH] = out_register_q.epoch;
      end
    endcase
  end

  assign ctl_valid_o = out_valid_q;
  assign ctl_data_o = body[{beat_q, 2'b00}+:4];
  assign ctl_sof_o = beat_q == '0;
  assign ctl_eof_o = beat_q == LAST_BEAT;
  assign ctl_llid_o = (out_frame_q == FRAME_GATE) ? WIRE_LLID_W'(out_check_q.llid) : LLID_BROADCAST;
  assign ctl_wait_fill_o = VARIANT == VARIANT_OFDMA && out_frame_q == FRAME_GATE;
  assign ctl_wait_target_o = out_check_q.start_tq;

  // Moves, cancels and events
  gate_check_t   move_check_q;
  gate_desc_t    move_desc;
  logic          move_queue_ready;
  move_state_e   move_state_d;
  logic          move_taken;
  logic          cancel_valid_q;
  logic          cancel_member_q;
  logic          cancel_refused;
  cancel_t       cancel_q;
  logic          gate_move_q;
  logic          fixed_gate_drop_q;
  logic          late_gate_drop_q;
  logic          stat_valid_q;
  llid_t         stat_llid_q;
  logic          register_sent_q;

  // The monitor or the allocator answers a cancel in the cycle after it, and
  // only one cancel goes out per cycle
  assign cancel_refused = cancel_refused_i || member_cancel_refused_i;
  assign move_taken = move_state_q == MOVE_ANSWER && !cancel_refused;

  always_comb begin
    move_state_d = move_state_q;
    case (move_state_q)
      MOVE_IDLE: begin
        if (move) begin
          move_state_d = MOVE_CANCEL;
        end
      end
      MOVE_CANCEL: move_state_d = MOVE_ANSWER;
      default: move_state_d = MOVE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_state_q <= MOVE_IDLE;
      cancel_valid_q <= 1'b0;
      cancel_member_q <= 1'b0;
      gate_move_q <= 1'b0;
      fixed_gate_drop_q <= 1'b0;
      late_gate_drop_q <= 1'b0;
      stat_valid_q <= 1'b0;
      register_sent_q <= 1'b0;
    end else begin
      move_state_q   <= move_state_d;
      cancel_valid_q <= drop || move;
      if (drop || move) begin
        cancel_member_q <= OFDMA && movable(selected_gate.kind, 1'b0);
      end
      gate_move_q <= move_taken;
      fixed_gate_drop_q <= drop && !selected_stale && selected_gate.kind == GRANT_FIXED;
      late_gate_drop_q <= drop && !selected_stale && selected_gate.kind != GRANT_FIXED;
      stat_valid_q <= eof_accept && out_frame_q == FRAME_GATE;
      register_sent_q <= eof_accept && out_frame_q == FRAME_REGISTER;
    end
  end

  // Drop wait
  // It counts the cycles a stuck move spends with a held head in a queue it
  // can wait for, and starts again whenever a blocked queue pops, so the
  // pipeline can move up into the freed slot before the next held head is
  // given up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_wait_q <= '0;
    end else if (!move_stuck || (pop & blocked) != '0) begin
      drop_wait_q <= '0;
    end else if ((held & mover_blocked) != '0 && !drop_wait_over) begin
      drop_wait_q <= drop_wait_q + 1'b1;
    end
  end

  assign drop_wait_over = drop_wait_q == DROP_WAIT_W'(DROP_WAIT_CYCLES);

  always_ff @(posedge clk_i) begin
    if (move) begin
      move_check_q <= selected_gate;
      move_slot_q  <= selected_slot;
    end
    if (drop || move) begin
      cancel_q.index      <= selected_gate.expect_index;
      cancel_q.generation <= selected_gate.generation;
      cancel_q.drop       <= drop;
    end
    if (eof_accept) begin
      stat_llid_q <= out_check_q.llid;
    end
  end

  assign move_pending_o = move_state_q != MOVE_IDLE;

  // The moved GATE's payload is the store's read data in MOVE_ANSWER
  always_comb begin
    move_desc.kind             = move_check_q.kind;
    move_desc.llid             = move_check_q.llid;
    move_desc.epoch            = move_check_q.epoch;
    move_desc.tag              = store_rdata.tag;
    move_desc.bitmap           = store_rdata.bitmap;
    move_desc.force_report     = store_rdata.force_report;
    move_desc.lengths          = store_rdata.lengths;
    move_desc.total_bytes      = store_rdata.total_bytes;
    move_desc.start_tq         = store_rdata.start_tq;
    move_desc.length_tq        = store_rdata.length_tq;
    move_desc.arrival          = store_rdata.arrival;
    move_desc.latest_egress_tq = move_check_q.latest_egress_tq;
    move_desc.expect_index     = move_check_q.expect_index;
    move_desc.generation       = move_check_q.generation;
    move_desc.moved            = 1'b1;
    move_desc.block_first      = store_rdata.block_first;
    move_desc.block_last       = store_rdata.block_last;
  end

  mo_fifo #(
    .WIDTH($bits(gate_desc_t)),
    .DEPTH(MOVE_QUEUE_DEPTH)
  ) u_move_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(move_taken),
    .push_ready_o(move_queue_ready),
    .push_data_i (move_desc),
    .pop_valid_o (move_valid_o),
    .pop_ready_i (move_ready_i),
    .pop_data_o  (move_o),
    .count_o     (move_count)
  );

  // Moved GATEs on their way back
  // We count the moves the timeline or the allocator took and the moved GATEs
  // pushed back. The count goes one cycle past the push, to the cycle the GATE
  // is first chosen. The timer bounds the hold on data if a move never comes
  // back, and clears the count when it runs out.
  logic [RETURN_TIMER_W-1:0] return_timer_q;
  logic [RETURN_COUNT_W-1:0] returns_q;
  logic [RETURN_COUNT_W-1:0] returns_d;
  logic                      returned_q;
  logic                      moved_push;

  assign moved_push = (gate_valid_i && gate_ready_o && gate_i.moved) ||
                      (member_push && member_i.moved);

  always_comb begin
    returns_d = returns_q;
    if (return_timer_q == RETURN_TIMER_W'(1) && !move) begin
      returns_d = '0;
    end
    if (move_taken && returns_d != '1) begin
      returns_d = returns_d + 1'b1;
    end
    if (moved_push && returns_d != '0) begin
      returns_d = returns_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_timer_q <= '0;
      returns_q      <= '0;
      returned_q     <= 1'b0;
    end else begin
      if (move) begin
        return_timer_q <= RETURN_TIMER_W'(RETURN_CYCLES);
      end else if (return_timer_q != '0) begin
        return_timer_q <= return_timer_q - 1'b1;
      end
      returns_q  <= returns_d;
      returned_q <= moved_push;
    end
  end

  assign ctl_coming_o = return_timer_q != '0 &&
                        (move_state_q != MOVE_IDLE || move_valid_o || returns_q != '0 || returned_q);

  assign cancel_valid_o = cancel_valid_q && !cancel_member_q;
  assign member_cancel_valid_o = cancel_valid_q && cancel_member_q;
  assign cancel_o = cancel_q;
  assign gate_move_o = gate_move_q;
  assign fixed_gate_drop_o = fixed_gate_drop_q;
  assign late_gate_drop_o = late_gate_drop_q;
  assign register_sent_o = register_sent_q;
  assign stat_valid_o = stat_valid_q;
  assign stat_o.llid = stat_llid_q;
  assign stat_o.counter = STAT_TX_GATES;
  assign stat_o.amount = STAT_AMOUNT_W'(1);

  // Fields the builder does not use
  logic unused_cfg;
  logic unused_out;
  logic unused_move;
  logic unused_register_count;
  assign unused_cfg = ^cfg_i;
  assign unused_out = ^{out_check_q.kind, out_check_q.latest_egress_tq, out_check_q.expect_index,
                        out_check_q.generation,
                        out_check_q.moved, out_payload_q.tag, out_payload_q.total_bytes,
                        out_payload_q.arrival};
  assign unused_move = ^{move_check_q.moved, move_check_q.start_tq, move_queue_ready};
  assign unused_register_count = ^register_count;

  // Assertions
`ifndef SYNTHESIS
  localparam time_t ONE_CYCLE = '{tq: '0, phase: PHASE_W'(1)};

  time_t now_q;
  logic  payload_valid_q;
  logic  now_stepped;
  logic  gate_kind_legal;
  logic  offer_in_time;
  logic  timed_head_released;
  logic  offered_head_valid;

  // Cycles a late head has kept the timeline waiting on its queue
  localparam int unsigned LATE_WAIT_LIMIT = 256;

  logic        [NUM_GATE_QUEUES-1:0] late_blocked;
  logic        [NUM_GATE_QUEUES-1:0] bounded;
  int unsigned                       late_wait_q;

  assign late_blocked = blocked & head_valid & released & late;

  // A held head can also wait while the oldest move waits for the
  // allocator's own blocked queue, whose head leaves on its own, being sent
  // when the mux takes it or held once it turns late
  always_comb begin
    for (int queue = 0; queue < NUM_GATE_QUEUES; queue++) begin
      bounded[queue] = late_blocked[queue] &&
                       (!held[queue] || move_allowed[queue] || mover_blocked[queue]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_wait_q <= 0;
    end else if (late_blocked == '0 || (late_blocked & pop) != '0) begin
      late_wait_q <= 0;
    end else if (bounded != '0) begin
      late_wait_q <= late_wait_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    now_q <= now_i;
  end

  // The frame's payload is in place once its store read was taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_valid_q <= 1'b0;
    end else if (load) begin
      payload_valid_q <= !(selected inside {QUEUE_IMMEDIATE, QUEUE_SMALL});
    end else if (frame_capture_q) begin
      payload_valid_q <= 1'b1;
    end
  end

  function automatic tq_t ceil_tq(time_t value);
    return value.tq + TQ_W'(value.phase != '0);
  endfunction

  // A time load moves now by more than one cycle
  assign now_stepped = now_i == time_add(now_q, ONE_CYCLE);
  assign gate_kind_legal = gate_i.kind inside {GRANT_DYNAMIC, GRANT_POLL, GRANT_FIXED,
                                               GRANT_DISCOVERY, GRANT_REG_ACK};
  assign offer_in_time = !tq_before(out_check_q.latest_egress_tq, ceil_tq(now_i));
  assign timed_head_released = !time_before(now_q, timed_release);
  assign offered_head_valid = (out_queue_q == QUEUE_REGISTER) ? register_head_valid :
                                                                head_valid[out_queue_q];
`endif

  `MO_ASSERT_KNOWN(gate_valid_known_a, gate_valid_i)
  `MO_ASSERT_KNOWN(gate_known_a, gate_i, gate_valid_i)
  `MO_ASSERT_KNOWN(register_known_a, register_i, register_valid_i)
  `MO_ASSERT_KNOWN(ctl_ready_known_a, ctl_ready_i)
  `MO_ASSERT_KNOWN(ctl_outcome_known_a, {ctl_started_i, ctl_refused_i})
  `MO_ASSERT_KNOWN(move_ready_known_a, move_ready_i)
  `MO_ASSERT_KNOWN(timeline_known_a, {gate_waiting_i, cancel_refused_i})
  `MO_ASSERT_KNOWN(member_valid_known_a, {member_valid_i, member_waiting_i, member_cancel_refused_i
                   })
  `MO_ASSERT_KNOWN(member_known_a, member_i, member_valid_i)
  `MO_ASSERT_HANDSHAKE(member_handshake_a, member_valid_i, member_ready_o, member_i)
  `MO_ASSERT(member_kind_a, member_valid_i |-> movable(member_i.kind, 1'b0))
  if (!OFDMA) begin : g_tdma_checks
    `MO_ASSERT(no_member_a, !member_valid_i && !member_cancel_refused_i)
  end
  `MO_ASSERT(member_answer_a, member_cancel_refused_i |-> $past(member_cancel_valid_o))
  `MO_ASSERT_KNOWN(ctl_known_a, {ctl_data_o, ctl_sof_o, ctl_eof_o, ctl_llid_o}, ctl_valid_o)
  `MO_ASSERT(gate_kind_legal_a, gate_valid_i |-> gate_kind_legal)
  `MO_ASSERT_HANDSHAKE(gate_handshake_a, gate_valid_i, gate_ready_o, gate_i)
  `MO_ASSERT_HANDSHAKE(register_handshake_a, register_valid_i, register_ready_o, register_i)
  `MO_ASSERT_HANDSHAKE(move_handshake_a, move_valid_o, move_ready_i, move_o)

  // Once the first beat is taken the rest follow with valid held, unless the
  // PCS refuses the start
  `MO_ASSERT(frame_held_a, in_flight && !ctl_ready_i && !ctl_refused_i |=> in_flight && $stable
                           ({beat_q, ctl_data_o}))
  `MO_ASSERT(frame_continues_a, accept && !ctl_eof_o |=> in_flight)
  `MO_ASSERT(sideband_stable_a, in_flight |-> $stable({ctl_llid_o, ctl_wait_fill_o,
                                                       ctl_wait_target_o}))

  // A GATE is never offered after its latest egress TQ
  `MO_ASSERT(
    offer_in_time_a,
    ctl_valid_o && ctl_sof_o && out_frame_q != FRAME_REGISTER && now_stepped |-> offer_in_time)

  // A fixed GATE is offered only once it is released, and the offered head is
  // still in its queue
  `MO_ASSERT(timed_released_a,
             ctl_valid_o && ctl_sof_o && out_queue_q == QUEUE_TIMED |-> timed_head_released)
  `MO_ASSERT(offered_head_present_a, ctl_valid_o && ctl_sof_o |-> offered_head_valid)
  `MO_ASSERT(one_pop_a, $onehot0({pop, register_pop}))
  `MO_ASSERT(cancel_matches_action_a,
             cancel_valid_q |-> cancel_o.drop != (move_state_q == MOVE_CANCEL))
  `MO_ASSERT(move_only_when_idle_a, move |-> move_state_q == MOVE_IDLE)

  // A late head of a queue the timeline or the allocator waits for leaves it
  // within a bounded time, so the move register and the movers can never
  // wait on each other for good. Cycles in which it waits for another
  // blocked queue's head to leave on its own are not counted.
  `MO_ASSERT(late_blocked_head_leaves_a, late_wait_q < LATE_WAIT_LIMIT)

  // Only the allocator pushes moved GATEs in the OFDMA build, so the count
  // drops by one at most
  `MO_ASSERT(one_moved_push_a,
             !(gate_valid_i && gate_ready_o && gate_i.moved && member_push && member_i.moved))
  `MO_ASSERT(fixed_never_moved_a, move |-> selected_gate.kind != GRANT_FIXED)

  // A move still stuck after the drop wait can only go out once a blocked
  // queue pops, so the wait is long enough to drop no head needlessly
  `MO_ASSERT(drop_wait_long_enough_a,
             move_valid_o && move_ready_i |-> !drop_wait_over)

  // A move reaches the timeline only after the monitor took its cancel, and
  // the monitor answers only cancels
  `MO_ASSERT(move_after_answer_a, $rose(move_valid_o) |-> $past(move_taken))
  `MO_ASSERT(move_queue_room_a, move_taken |-> move_queue_ready)
  `MO_ASSERT(answer_for_cancel_a, cancel_refused_i |-> $past(cancel_valid_o))
  `MO_ASSERT(one_answer_a, !(cancel_refused_i && member_cancel_refused_i))
  `MO_ASSERT(gate_move_on_offer_a, gate_move_o |-> move_valid_o)
  `MO_ASSERT(late_drop_is_drop_a,
             late_gate_drop_o || fixed_gate_drop_o |-> cancel_valid_q && cancel_o.drop)

  // The mux reports one outcome for each first beat it took, and takes no
  // later beat before the start
  `MO_ASSERT(outcome_expected_a, ctl_started_i || ctl_refused_i |-> start_wait_q)
  `MO_ASSERT(one_outcome_a, !(ctl_started_i && ctl_refused_i))
  `MO_ASSERT(no_beat_before_start_a, start_wait_q && !ctl_started_i |-> !accept)
  `MO_ASSERT(waiting_head_present_a, start_wait_q |-> offered_head_valid)

  // A frame's payload is in place before the first beat that carries it
  `MO_ASSERT(store_reads_apart_a, !(frame_read_q && move_read))
  `MO_ASSERT(payload_in_place_a, ctl_valid_o && beat_q >= PAYLOAD_BEAT |-> payload_valid_q)
  `MO_COVER(push_waits_for_store_c,
            gate_valid_i && target != QUEUE_TIMED && push_ready[target] && store_busy)
  `MO_COVER(move_read_in_frame_c, move_read && in_flight)

  `MO_COVER(move_c, move)
  `MO_COVER(move_refused_c, move_state_q == MOVE_ANSWER && cancel_refused)
  `MO_COVER(member_push_c, member_push)
  `MO_COVER(member_waits_for_timeline_c,
            member_valid_i && gate_valid_i && target == member_target && push_ready[target])
  `MO_COVER(move_while_blocked_c, move && timeline_blocked && !held[selected[1:0]])
  `MO_COVER(late_head_waits_for_move_queue_c,
            move_state_q == MOVE_IDLE && move_stuck && |(must_move & head_valid & ~eligible))
  `MO_COVER(move_queue_full_c, move_count == MOVE_COUNT_W'(MOVE_QUEUE_DEPTH))
  `MO_COVER(refused_then_moved_c, ctl_refused_i && move)
  `MO_COVER(late_head_dropped_for_timeline_c,
            drop && selected != QUEUE_REGISTER && held[selected[1:0]] &&
            move_dropped[selected[1:0]])
  `MO_COVER(stuck_move_freed_for_held_head_c,
            move_valid_o && move_ready_i && held != '0 && drop_wait_q != '0)
  `MO_COVER(held_head_moved_c, move && held[selected[1:0]])
  `MO_COVER(held_head_moved_behind_stuck_c, move && held[selected[1:0]] && move_stuck)
  `MO_COVER(data_held_for_return_c, ctl_coming_o && !ctl_valid_o && move_state_q == MOVE_IDLE)
  `MO_COVER(late_gate_drop_c, late_gate_drop_o)
  `MO_COVER(fixed_gate_drop_c, fixed_gate_drop_o)
  `MO_COVER(timed_queue_full_c, gate_valid_i && target == QUEUE_TIMED && !push_ready[QUEUE_TIMED])
  `MO_COVER(withdraw_c, ctl_valid_o && ctl_sof_o && !ctl_ready_i ##1 !ctl_valid_o)
  `MO_COVER(urgent_small_first_c,
            selected == QUEUE_SMALL && eligible[QUEUE_IMMEDIATE] && action == ACTION_OFFER)

endmodule
