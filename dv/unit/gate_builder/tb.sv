// Unit test of mo_gate_builder, with the TDMA and OFDMA builds run side by side
module tb_gate_builder;
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_mpcp_pkg::*;

  localparam int unsigned NUM_LLIDS = MAX_LLIDS;
  localparam int unsigned VARIANTS = 2;
  localparam int unsigned FRAME_BEATS = 15;
  localparam int unsigned FRAME_BODY = 4 * FRAME_BEATS;
  localparam int unsigned URGENCY_TQ = 64;
  localparam int unsigned LATENCY_BUDGET = 8;
  localparam int unsigned OUTCOME_CYCLES = 2;
  localparam int unsigned LAST_PHASE_VALUE = 4;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam longint WATCHDOG_CYCLES = 1000000;
  localparam longint unsigned SEEDS[3] = '{
      64'h1234_5678_9ABC_DEF1,
      64'h0F0F_1E1E_2D2D_3C3C,
      64'h7777_0000_5555_AAAA
  };
  localparam tq_t START_TQ[3] = '{32'h0000_1000, 32'hFFFF_F400, 32'h00FF_FC00};

  string name = "gate_builder";

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  time_t                          now;
  cfg_t                           cfg;
  logic                           gate_valid;
  gate_desc_t                     gate;
  logic                           register_valid;
  register_desc_t                 register_desc;
  logic           [         15:0] random_range;
  logic           [NUM_LLIDS-1:0] active;
  epoch_t         [NUM_LLIDS-1:0] epoch;
  logic                           move_ready;
  logic                           gate_waiting;
  logic                           cancel_refused;
  logic                           ctl_ready;
  logic                           ctl_started;
  logic                           ctl_refused;

  // LLID state and random range as the sequence sets them, applied at the next negedge
  logic           [NUM_LLIDS-1:0] active_next;
  epoch_t         [NUM_LLIDS-1:0] epoch_next;
  logic           [         15:0] random_range_next;

  // Outputs, one element per build
  logic           [ VARIANTS-1:0] gate_ready;
  logic           [ VARIANTS-1:0] register_ready;
  logic           [ VARIANTS-1:0] register_sent;
  logic           [ VARIANTS-1:0] move_valid;
  logic           [ VARIANTS-1:0] move_pending;
  logic           [ VARIANTS-1:0] cancel_valid;
  logic           [ VARIANTS-1:0] member_cancel_valid;
  logic           [ VARIANTS-1:0] member_cancel_last;
  logic           [ VARIANTS-1:0] cancel_seen;
  logic           [ VARIANTS-1:0] ctl_valid;
  logic           [ VARIANTS-1:0] ctl_sof;
  logic           [ VARIANTS-1:0] ctl_eof;
  logic           [ VARIANTS-1:0] ctl_wait_fill;
  logic           [ VARIANTS-1:0] ctl_coming;
  logic           [ VARIANTS-1:0] stat_valid;
  logic           [ VARIANTS-1:0] gate_move;
  logic           [ VARIANTS-1:0] fixed_gate_drop;
  logic           [ VARIANTS-1:0] late_gate_drop;
  gate_desc_t                     move              [VARIANTS];
  cancel_t                        cancel            [VARIANTS];
  logic           [         31:0] ctl_data          [VARIANTS];
  wire_llid_t                     ctl_llid          [VARIANTS];
  tq_t                            ctl_wait_target   [VARIANTS];
  stat_event_t                    stat              [VARIANTS];

  for (genvar v = 0; v < VARIANTS; v++) begin : g_dut
    mo_gate_builder #(
        .NUM_LLIDS(NUM_LLIDS),
        .VARIANT  (variant_e'(v))
    ) u_dut (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .now_i              (now),
        .cfg_i              (cfg),
        .gate_valid_i       (gate_valid),
        .gate_ready_o       (gate_ready[v]),
        .gate_i             (gate),
        .gate_waiting_i     (gate_waiting),
        .member_valid_i     (1'b0),
        .member_ready_o     (),
        .member_i           ('0),
        .member_waiting_i   (1'b0),
        .register_valid_i   (register_valid),
        .register_ready_o   (register_ready[v]),
        .register_i         (register_desc),
        .register_sent_o    (register_sent[v]),
        .disc_random_range_i(random_range),
        .active_i           (active),
        .epoch_i            (epoch),
        .move_valid_o       (move_valid[v]),
        .move_ready_i       (move_ready),
        .move_o             (move[v]),
        .move_pending_o     (move_pending[v]),
        .cancel_valid_o     (cancel_valid[v]),
        .cancel_o           (cancel[v]),
        .cancel_refused_i   (cancel_refused && !member_cancel_last[v]),
        .member_cancel_valid_o  (member_cancel_valid[v]),
        .member_cancel_refused_i(cancel_refused && member_cancel_last[v]),
        .ctl_valid_o        (ctl_valid[v]),
        .ctl_ready_i        (ctl_ready),
        .ctl_data_o         (ctl_data[v]),
        .ctl_sof_o          (ctl_sof[v]),
        .ctl_eof_o          (ctl_eof[v]),
        .ctl_llid_o         (ctl_llid[v]),
        .ctl_wait_fill_o    (ctl_wait_fill[v]),
        .ctl_wait_target_o  (ctl_wait_target[v]),
        .ctl_coming_o       (ctl_coming[v]),
        .ctl_started_i      (ctl_started),
        .ctl_refused_i      (ctl_refused),
        .stat_valid_o       (stat_valid[v]),
        .stat_o             (stat[v]),
        .gate_move_o        (gate_move[v]),
        .fixed_gate_drop_o  (fixed_gate_drop[v]),
        .late_gate_drop_o   (late_gate_drop[v])
    );

    // The OFDMA build sends member cancels to the allocator, which answers
    // them as the monitor would
    assign cancel_seen[v] = cancel_valid[v] || member_cancel_valid[v];

    always_ff @(posedge clk) begin
      member_cancel_last[v] <= member_cancel_valid[v];
    end
  end

  // A third build, OFDMA, that takes member GATEs from an allocator in the
  // directed cases at the end. It is idle until then.
  logic       member_gate_valid;
  gate_desc_t member_gate;
  logic       member_gate_ready;
  logic       member_valid;
  gate_desc_t member;
  logic       member_ready;
  logic       member_ctl_valid;
  logic       member_ctl_ready;
  logic       member_ctl_sof;
  wire_llid_t member_ctl_llid;
  logic       member_ctl_started;
  logic       ofdma_gate_waiting;
  logic       ofdma_member_waiting;
  logic       ofdma_move_valid;
  gate_desc_t ofdma_move;
  logic       ofdma_cancel_valid;
  logic       ofdma_member_cancel_valid;
  cancel_t    ofdma_cancel;
  logic       ofdma_late_drop;

  mo_gate_builder #(
      .NUM_LLIDS(NUM_LLIDS),
      .VARIANT  (VARIANT_OFDMA)
  ) u_member_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .now_i                  (now),
      .cfg_i                  (cfg),
      .gate_valid_i           (member_gate_valid),
      .gate_ready_o           (member_gate_ready),
      .gate_i                 (member_gate),
      .gate_waiting_i         (ofdma_gate_waiting),
      .member_valid_i         (member_valid),
      .member_ready_o         (member_ready),
      .member_i               (member),
      .member_waiting_i       (ofdma_member_waiting),
      .register_valid_i       (1'b0),
      .register_ready_o       (),
      .register_i             ('0),
      .register_sent_o        (),
      .disc_random_range_i    (random_range),
      .active_i               (active),
      .epoch_i                (epoch),
      .move_valid_o           (ofdma_move_valid),
      .move_ready_i           (1'b1),
      .move_o                 (ofdma_move),
      .move_pending_o         (),
      .cancel_valid_o         (ofdma_cancel_valid),
      .cancel_o               (ofdma_cancel),
      .cancel_refused_i       (1'b0),
      .member_cancel_valid_o  (ofdma_member_cancel_valid),
      .member_cancel_refused_i(1'b0),
      .ctl_valid_o            (member_ctl_valid),
      .ctl_ready_i            (member_ctl_ready),
      .ctl_data_o             (),
      .ctl_sof_o              (member_ctl_sof),
      .ctl_eof_o              (),
      .ctl_llid_o             (member_ctl_llid),
      .ctl_wait_fill_o        (),
      .ctl_wait_target_o      (),
      .ctl_coming_o           (),
      .ctl_started_i          (member_ctl_started),
      .ctl_refused_i          (1'b0),
      .stat_valid_o           (),
      .stat_o                 (),
      .gate_move_o            (),
      .fixed_gate_drop_o      (),
      .late_gate_drop_o       (ofdma_late_drop)
  );

  // Failure reporting
  function automatic void fail(string reason);
    dump_model();
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Random numbers, xorshift so every simulator draws the same sequence
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand32() % 100 < percent;
  endfunction

  // Time base model
  longint cycle;
  longint start_cycle;
  tq_t    start_tq;

  // now is start_tq at the start cycle of each seed
  function automatic time_t time_at(longint at);
    time_t value;
    value.tq = start_tq + tq_t'((at - start_cycle) / CYCLES_PER_TQ);
    value.phase = phase_t'((at - start_cycle) % CYCLES_PER_TQ);
    return value;
  endfunction

  function automatic tq_t ceil_tq(time_t value);
    return value.tq + tq_t'(value.phase != 0);
  endfunction

  // signed difference a - b in TQ
  function automatic int tq_diff(tq_t a, tq_t b);
    return int'(a - b);
  endfunction

  // Items: one descriptor each, as the testbench expects it to be handled
  typedef enum int {
    Q_IMMEDIATE = 0,
    Q_TIMED     = 1,
    Q_SMALL     = 2,
    Q_REGISTER  = 3
  } queue_e;

  typedef struct {
    int             id;
    bit             is_register;
    gate_desc_t     desc;
    register_desc_t register_desc;
    longint         visible;
    time_t          release_time;
    logic [15:0]    random_range;
  } item_t;

  item_t queue_immediate[$];
  item_t queue_timed[$];
  item_t queue_small[$];
  item_t queue_register[$];
  item_t pending_gates[$];
  item_t pending_registers[$];
  int    next_id;
  int    next_start;
  int    next_index;
  int    live_llids[int];
  bit    discovery_live;

  // Logs of what happened to each item, in order
  int sent_ids[$];
  int dropped_ids[$];
  int moved_ids[$];
  int gate_frames;
  int register_frames;
  int moves_seen;
  int drops_seen;
  int fixed_drops_seen;
  int late_drops_seen;
  int refusals_seen;
  int attempts[int];
  tq_t first_attempt_tq[int];
  longint first_attempt_cycle[int];

  function automatic queue_e queue_of(item_t item);
    if (item.is_register) return Q_REGISTER;
    case (item.desc.kind)
      GRANT_DYNAMIC: return Q_IMMEDIATE;
      GRANT_FIXED:   return Q_TIMED;
      default:       return Q_SMALL;
    endcase
  endfunction

  function automatic int queue_size(queue_e queue);
    case (queue)
      Q_IMMEDIATE: return queue_immediate.size();
      Q_TIMED:     return queue_timed.size();
      Q_SMALL:     return queue_small.size();
      default:     return queue_register.size();
    endcase
  endfunction

  function automatic item_t queue_head(queue_e queue);
    case (queue)
      Q_IMMEDIATE: return queue_immediate[0];
      Q_TIMED:     return queue_timed[0];
      Q_SMALL:     return queue_small[0];
      default:     return queue_register[0];
    endcase
  endfunction

  function automatic void queue_pop(queue_e queue);
    case (queue)
      Q_IMMEDIATE: void'(queue_immediate.pop_front());
      Q_TIMED:     void'(queue_timed.pop_front());
      Q_SMALL:     void'(queue_small.pop_front());
      default:     void'(queue_register.pop_front());
    endcase
  endfunction

  function automatic void queue_push(item_t item);
    case (queue_of(
        item
    ))
      Q_IMMEDIATE: queue_immediate.push_back(item);
      Q_TIMED:     queue_timed.push_back(item);
      Q_SMALL:     queue_small.push_back(item);
      default:     queue_register.push_back(item);
    endcase
  endfunction

  function automatic int queue_capacity(queue_e queue);
    case (queue)
      Q_IMMEDIATE: return 8;
      Q_TIMED:     return CAL_ENTRIES;
      Q_SMALL:     return 4;
      default:     return 2;
    endcase
  endfunction

  function automatic void clear_model();
    queue_immediate.delete();
    queue_timed.delete();
    queue_small.delete();
    queue_register.delete();
    pending_gates.delete();
    pending_registers.delete();
    live_llids.delete();
    discovery_live = 1'b0;
  endfunction

  function automatic void dump_item(string label, item_t item);
    $display("  %s: id %0d kind %0d llid %0d index %0d latest %0d now %0d.%0d moved %b visible %0d",
             label, item.id, item.desc.kind, item.desc.llid, item.desc.expect_index, tq_diff(
             item.desc.latest_egress_tq, now.tq), now.tq, now.phase, item.desc.moved, item.visible);
  endfunction

  function automatic void dump_model();
    foreach (queue_immediate[i]) dump_item("immediate", queue_immediate[i]);
    foreach (queue_timed[i]) dump_item("timed", queue_timed[i]);
    foreach (queue_small[i]) dump_item("small", queue_small[i]);
  endfunction

  // Selection rules
  function automatic bit movable(gate_desc_t desc);
    return !desc.moved && desc.kind inside {GRANT_DYNAMIC, GRANT_POLL, GRANT_REG_ACK};
  endfunction

  // Discovery GATEs carry no LLID, REGISTER_ACK grants go to registering LLIDs
  function automatic bit is_stale(gate_desc_t desc);
    if (desc.kind == GRANT_DISCOVERY) return 1'b0;
    if (epoch[desc.llid] != desc.epoch) return 1'b1;
    return desc.kind != GRANT_REG_ACK && !active[desc.llid];
  endfunction

  // Chosen in cycle n, a frame is offered in cycle n + 1 at the earliest, and
  // the mux can take it at the next phase-0 cycle from there
  function automatic bit is_late(gate_desc_t desc, longint at);
    return tq_diff(ceil_tq(time_at(at + 1)), desc.latest_egress_tq) > 0;
  endfunction

  function automatic bit is_urgent(gate_desc_t desc, longint at);
    return tq_diff(desc.latest_egress_tq, time_at(at).tq) <= int'(URGENCY_TQ);
  endfunction

  function automatic bit is_released(item_t item, longint at);
    return !time_before(time_at(at), item.release_time);
  endfunction

  typedef enum int {
    ACT_NONE,
    ACT_OFFER,
    ACT_DROP,
    ACT_MOVE
  } action_e;

  typedef struct {
    action_e action;
    queue_e  queue;
    item_t   item;
  } choice_t;

  // Moves as the testbench follows them. move_desc is the move whose cancel
  // is out, and move_entries the move queue, oldest first.
  typedef enum int {
    MOVE_IDLE,
    MOVE_CANCEL,
    MOVE_ANSWER
  } move_state_e;

  move_state_e move_state;
  gate_desc_t  move_desc;
  gate_desc_t  move_entries[$];

  // Held heads and the drop wait
  // A late head that must move is held while the timeline holds a GATE for
  // its full queue. A move is made only while no cancel is out, into an empty
  // move queue, or for a held head into a free second entry. A held head is
  // dropped instead when both entries are taken and the oldest move has been
  // stuck for the drop wait. Only the timeline pushes into these two builds,
  // so a move can wait for any blocked queue.
  //
  // drop_wait is the count as seen in each cycle. With the oldest move stuck
  // from cycle s and a head held throughout, cycles s to s + 31 are counted,
  // the held head is dropped in cycle s + 32 if the move queue is full, and
  // its cancel shows in s + 33.
  localparam int unsigned DROP_WAIT = 32;
  localparam int unsigned MOVE_ENTRIES = 2;

  bit [3:0] blocked;
  bit [3:0] held;
  int       drop_wait;
  bit       drop_held;
  longint   late_drop_cycle;

  function automatic bit move_allowed(queue_e queue);
    if (move_state != MOVE_IDLE) return 1'b0;
    return move_entries.size() == 0 || (held[queue] && move_entries.size() < MOVE_ENTRIES);
  endfunction

  function automatic bit move_dropped(queue_e queue);
    return held[queue] && drop_held;
  endfunction

  function automatic bit head_held(queue_e queue, longint at);
    item_t item;
    if (!blocked[queue] || queue_size(queue) == 0) return 1'b0;
    item = queue_head(queue);
    return item.visible <= at && is_late(item.desc, at) && movable(item.desc);
  endfunction

  function automatic bit eligible(queue_e queue, longint at);
    item_t item;
    if (queue_size(queue) == 0) return 1'b0;
    item = queue_head(queue);
    if (item.visible > at) return 1'b0;
    if (queue == Q_TIMED && !is_released(item, at)) return 1'b0;
    if (is_late(
            item.desc, at
        ) && movable(
            item.desc
        ) && !move_allowed(
            queue
        ) && !move_dropped(
            queue
        )) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic choice_t choose(longint at);
    choice_t choice;
    bit found;
    queue_e order[3];
    order = '{Q_IMMEDIATE, Q_TIMED, Q_SMALL};
    choice.action = ACT_NONE;
    choice.queue = Q_REGISTER;
    found = 1'b0;
    // Urgent heads first, the earliest latest egress TQ first
    foreach (order[i]) begin
      if (eligible(order[i], at) && is_urgent(queue_head(order[i]).desc, at)) begin
        if (!found || tq_diff(
                queue_head(
                    order[i]
                ).desc.latest_egress_tq,
                queue_head(
                    choice.queue).desc.latest_egress_tq
            ) < 0) begin
          found = 1'b1;
          choice.queue = order[i];
        end
      end
    end
    foreach (order[i]) begin
      if (!found && eligible(order[i], at)) begin
        found = 1'b1;
        choice.queue = order[i];
      end
    end
    if (!found) begin
      if (queue_register.size() != 0 && queue_register[0].visible <= at) begin
        choice.action = ACT_OFFER;
        choice.item   = queue_register[0];
      end
      return choice;
    end
    choice.item = queue_head(choice.queue);
    if (is_stale(choice.item.desc)) begin
      choice.action = ACT_DROP;
    end else if (is_late(choice.item.desc, at)) begin
      choice.action = movable(choice.item.desc) && move_allowed(choice.queue) ? ACT_MOVE : ACT_DROP;
    end else begin
      choice.action = ACT_OFFER;
    end
    return choice;
  endfunction

  // Expected frame bytes, built from the field offsets of the house dialect
  typedef logic [7:0] frame_bytes_t[FRAME_BODY];

  function automatic frame_bytes_t expected_frame(item_t item, bit ofdma);
    frame_bytes_t bytes;
    mac_t destination;
    logic [15:0] opcode;
    foreach (bytes[i]) bytes[i] = 8'h00;
    destination = item.is_register ? item.register_desc.destination_mac : MAC_CONTROL_DA;
    opcode = item.is_register ? OPCODE_REGISTER : OPCODE_GATE;
    for (int i = 0; i < 6; i++) begin
      bytes[OFS_DA+i] = destination[47-8*i-:8];
      bytes[OFS_SA+i] = cfg.olt_mac[47-8*i-:8];
    end
    bytes[OFS_ETHERTYPE] = 8'h88;
    bytes[OFS_ETHERTYPE+1] = 8'h08;
    bytes[OFS_OPCODE] = opcode[15:8];
    bytes[OFS_OPCODE+1] = opcode[7:0];
    if (item.is_register) begin
      bytes[REG_OFS_LLID] = item.register_desc.llid_wire[15:8];
      bytes[REG_OFS_LLID+1] = item.register_desc.llid_wire[7:0];
      bytes[REG_OFS_FLAG] = item.register_desc.flag;
      bytes[REG_OFS_PENDING_GRANTS] = item.register_desc.pending_grants;
      bytes[REG_OFS_SYNC_TIME+1] = cfg.sync_tq;
      bytes[REG_OFS_EPOCH] = item.register_desc.epoch;
    end else if (item.desc.kind == GRANT_DISCOVERY) begin
      bytes[GATE_OFS_GRANT_COUNT] = 8'd1;
      bytes[GATE_OFS_FLAGS] = GATE_FLAG_DISCOVERY;
      for (int i = 0; i < 4; i++) bytes[GATE_OFS_START+i] = item.desc.start_tq[31-8*i-:8];
      bytes[GATE_OFS_LENGTH] = item.desc.length_tq[15:8];
      bytes[GATE_OFS_LENGTH+1] = item.desc.length_tq[7:0];
      bytes[DISC_OFS_RANDOM_RANGE] = item.random_range[15:8];
      bytes[DISC_OFS_RANDOM_RANGE+1] = item.random_range[7:0];
      bytes[DISC_OFS_SYNC_TIME+1] = cfg.sync_tq;
    end else begin
      bytes[GATE_OFS_GRANT_COUNT] = 8'($countones(item.desc.bitmap));
      bytes[GATE_OFS_BITMAP] = item.desc.bitmap;
      bytes[GATE_OFS_FORCE_REPORT] = item.desc.force_report;
      for (int i = 0; i < 4; i++) bytes[GATE_OFS_START+i] = item.desc.start_tq[31-8*i-:8];
      bytes[GATE_OFS_LENGTH] = item.desc.length_tq[15:8];
      bytes[GATE_OFS_LENGTH+1] = item.desc.length_tq[7:0];
      bytes[GATE_OFS_EPOCH] = item.desc.epoch;
      // Zero where the bitmap bit is clear
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (item.desc.bitmap[q]) begin
          bytes[GATE_OFS_QUEUE_LENGTH+2*q]   = item.desc.lengths[q][15:8];
          bytes[GATE_OFS_QUEUE_LENGTH+2*q+1] = item.desc.lengths[q][7:0];
        end
      end
      if (ofdma) begin
        bytes[GATE_OFS_SC_INI] = 8'(item.desc.block_first);
        bytes[GATE_OFS_SC_FIN] = 8'(item.desc.block_last);
      end
    end
    return bytes;
  endfunction

  function automatic wire_llid_t expected_sideband(item_t item);
    if (item.is_register || item.desc.kind == GRANT_DISCOVERY) return LLID_BROADCAST;
    return wire_llid_t'(item.desc.llid);
  endfunction

  function automatic bit unicast_gate(item_t item);
    return !item.is_register && item.desc.kind != GRANT_DISCOVERY;
  endfunction

  // Item generation
  function automatic llid_t free_llid();
    llid_t llid;
    do begin
      llid = llid_t'(rand32());
    end while (live_llids.exists(
        int'(llid)
    ));
    return llid;
  endfunction

  function automatic item_t new_gate(grant_kind_e kind, int unsigned latest_ahead_tq);
    item_t item;
    item.id = next_id++;
    item.is_register = 1'b0;
    item.desc.kind = kind;
    item.desc.llid = (kind == GRANT_DISCOVERY) ? llid_t'(rand32()) : free_llid();
    item.desc.epoch = (kind == GRANT_DISCOVERY) ? epoch_t'(rand32()) : epoch_next[item.desc.llid];
    item.desc.tag = tag_t'(rand32());
    item.desc.bitmap = qmask_t'(rand32());
    item.desc.force_report = qmask_t'(rand32());
    foreach (item.desc.lengths[q]) item.desc.lengths[q] = qlen_t'(rand32());
    item.desc.total_bytes = bytes_t'(rand32());
    item.desc.start_tq = tq_t'(next_start++) * 32'h0001_0003;
    item.desc.length_tq = 16'(rand32());
    item.desc.latest_egress_tq = now.tq + tq_t'(latest_ahead_tq);
    item.desc.arrival.tq = item.desc.latest_egress_tq + tq_t'(rand_range(20, 400));
    item.desc.arrival.phase = phase_t'(rand_range(0, 4));
    item.desc.expect_index = exp_index_t'(next_index++);
    // A member slot's generation goes back with its cancel. The timed queue
    // keeps none, because a fixed GATE is never a member of the allocator.
    item.desc.generation = (kind == GRANT_FIXED) ? '0 : generation_t'(rand32());
    item.desc.moved = 1'b0;
    item.desc.block_first = 6'(rand32());
    item.desc.block_last = 6'(rand32());
    item.release_time.tq = item.desc.arrival.tq - tq_t'(cfg.release_lead_tq);
    item.release_time.phase = item.desc.arrival.phase;
    return item;
  endfunction

  // A fixed grant released a given number of TQ from now
  function automatic item_t new_fixed(int release_ahead_tq, int unsigned latest_after_release_tq);
    item_t item;
    item = new_gate(GRANT_FIXED, 0);
    item.desc.arrival.tq = now.tq + tq_t'(cfg.release_lead_tq) + tq_t'(release_ahead_tq);
    item.desc.arrival.phase = phase_t'(rand_range(0, 4));
    item.release_time.tq = item.desc.arrival.tq - tq_t'(cfg.release_lead_tq);
    item.release_time.phase = item.desc.arrival.phase;
    item.desc.latest_egress_tq = item.release_time.tq + tq_t'(latest_after_release_tq);
    return item;
  endfunction

  function automatic item_t new_register();
    item_t item;
    item.id = next_id++;
    item.is_register = 1'b1;
    item.register_desc.llid_wire = chance(20) ? LLID_BROADCAST : wire_llid_t'(rand_range(0, 255));
    item.register_desc.destination_mac = {16'h0200, rand32()} + 48'(next_id);
    item.register_desc.flag = chance(50) ?
        REG_FLAG_ACCEPT : (chance(50) ? REG_FLAG_DEREGISTER : REG_FLAG_REFUSE);
    item.register_desc.pending_grants = 8'(rand32());
    item.register_desc.epoch = epoch_t'(rand32());
    return item;
  endfunction

  function automatic void submit(item_t item);
    if (item.is_register) begin
      pending_registers.push_back(item);
    end else begin
      if (item.desc.kind == GRANT_DISCOVERY) discovery_live = 1'b1;
      else live_llids[int'(item.desc.llid)] = 1;
      pending_gates.push_back(item);
    end
  endfunction

  function automatic void retire(item_t item);
    if (item.is_register) return;
    if (item.desc.kind == GRANT_DISCOVERY) discovery_live = 1'b0;
    else live_llids.delete(int'(item.desc.llid));
  endfunction

  // Per-cycle checking
  // READY_PHASE takes a first beat only in phase 4 cycles, as the mux does
  typedef enum int {
    READY_ALWAYS,
    READY_NEVER,
    READY_RANDOM,
    READY_PHASE
  } ready_mode_e;

  ready_mode_e ctl_mode;
  ready_mode_e move_mode;
  int unsigned ctl_percent;

  // Timeline model and the burst monitor's answers. With timeline_model set,
  // move_ready stands for a timeline whose pipeline the DBA keeps full. Each
  // push frees its input a few cycles later, and that cycle goes to a move
  // only if one is pending or offered by then.
  localparam int unsigned TIMELINE_REFILL = 5;

  bit                 cancel_last;

  // Moved GATEs on their way back, which hold data at the mux for at most
  // RETURN_CYCLES after the last move
  localparam int unsigned RETURN_CYCLES = 255;
  localparam int unsigned RETURN_COUNT_MAX = 15;

  int                 return_timer;
  int                 returns;
  bit                 returned;
  bit                 gap_watch;
  int                 gap_cycles;
  int unsigned        answer_refuse_percent;
  bit                 refuse_next_move;
  bit                 timeline_model;
  int                 timeline_bubbles;
  longint             bubble_at             [       $];
  int                 moves_refused;

  // Mux model: the PCS accepts or refuses each first beat, and the mux reports it a fixed
  // number of cycles after the take, or a random one in random traffic
  bit                 start_wait;
  longint             outcome_cycle;
  bit                 outcome_refused;
  int unsigned        refuse_percent;
  int unsigned        refuse_left;
  bit                 outcome_delay_random;

  // Prediction made in one cycle for the next
  bit                 predicted;
  choice_t            expect_choice;
  bit                 expect_offer;
  bit                 expect_reload;
  bit                 expect_move_valid;
  gate_desc_t         expect_move;
  bit                 expect_stat;
  llid_t              expect_stat_llid;
  bit                 expect_register_sent;
  bit                 expect_late_drop;
  bit                 expect_gate_move;
  move_state_e        expect_move_state;
  bit                 is_stale_at_choice;

  // Frame collection
  bit                 frame_open;
  item_t              frame_item;
  int                 frame_beats;
  logic        [31:0] frame_data            [VARIANTS] [FRAME_BEATS];
  item_t              offered_item;
  bit                 offered_known;
  longint             latency_push_cycle;
  int                 latency_id;
  int                 measured_latency;
  item_t              moved_items           [       $];

  // The item whose frame ends in this cycle
  function automatic item_t frame_item_at_eof();
    return frame_item;
  endfunction

  function automatic void check_quiet(string when);
    for (int v = 0; v < VARIANTS; v++) begin
      if (ctl_valid[v] || move_valid[v] || move_pending[v] || cancel_seen[v] || stat_valid[v] ||
          register_sent[v] || ctl_coming[v] ||
          gate_move[v] || fixed_gate_drop[v] || late_gate_drop[v]) begin
        fail($sformatf("variant %0d: output active %s", v, when));
      end
      if (gate_ready[v] || register_ready[v]) begin
        fail($sformatf("variant %0d: input ready %s", v, when));
      end
    end
  endfunction

  // Compare this cycle's outputs with what the last cycle predicted
  function automatic void check_prediction();
    for (int v = 0; v < VARIANTS; v++) begin
      bit expect_cancel;
      expect_cancel = expect_choice.action inside {ACT_DROP, ACT_MOVE};
      if (member_cancel_valid[v] !== (v == int'(VARIANT_OFDMA) && expect_cancel &&
                                      expect_choice.item.desc.kind inside
                                      {GRANT_DYNAMIC, GRANT_POLL, GRANT_REG_ACK})) begin
        fail($sformatf("cycle %0d variant %0d: cancel sent to the wrong unit", cycle, v));
      end
      if (cancel_seen[v] !== expect_cancel) begin
        fail($sformatf(
             "cycle %0d variant %0d: cancel_valid %b {%0d %b}, expected %b (item %0d action %0d)",
             cycle,
             v,
             cancel_seen[v],
             cancel[v].index,
             cancel[v].drop,
             expect_cancel,
             expect_choice.item.id,
             expect_choice.action
             ));
      end
      if (expect_cancel && (cancel[v].index !== expect_choice.item.desc.expect_index ||
                            cancel[v].generation !== expect_choice.item.desc.generation ||
                            cancel[v].drop !== (expect_choice.action == ACT_DROP))) begin
        fail($sformatf(
             "cycle %0d variant %0d: cancel {%0d, %b}, expected {%0d, %b}",
             cycle,
             v,
             cancel[v].index,
             cancel[v].drop,
             expect_choice.item.desc.expect_index,
             expect_choice.action == ACT_DROP
             ));
      end
      if (gate_move[v] !== expect_gate_move) begin
        fail($sformatf("cycle %0d variant %0d: gate_move %b", cycle, v, gate_move[v]));
      end
      if (move_pending[v] !== (expect_move_state inside {MOVE_CANCEL, MOVE_ANSWER})) begin
        fail($sformatf("cycle %0d variant %0d: move_pending %b", cycle, v, move_pending[v]));
      end
      if (fixed_gate_drop[v] !== (expect_choice.action == ACT_DROP &&
                                  expect_choice.item.desc.kind == GRANT_FIXED &&
                                  !is_stale_at_choice)) begin
        fail($sformatf("cycle %0d variant %0d: fixed_gate_drop %b", cycle, v, fixed_gate_drop[v]));
      end
      if (late_gate_drop[v] !== expect_late_drop) begin
        fail($sformatf(
             "cycle %0d variant %0d: late_gate_drop %b, expected %b (item %0d)",
             cycle,
             v,
             late_gate_drop[v],
             expect_late_drop,
             expect_choice.item.id
             ));
      end
      if (move_valid[v] !== expect_move_valid) begin
        fail($sformatf(
             "cycle %0d variant %0d: move_valid %b, expected %b",
             cycle,
             v,
             move_valid[v],
             expect_move_valid
             ));
      end
      if (expect_move_valid && move[v] !== expect_move) begin
        fail($sformatf("cycle %0d variant %0d: move descriptor differs", cycle, v));
      end
      if (expect_reload) begin
        if (ctl_valid[v] !== expect_offer) begin
          fail($sformatf(
               "cycle %0d variant %0d: ctl_valid %b, expected %b (item %0d)",
               cycle,
               v,
               ctl_valid[v],
               expect_offer,
               expect_choice.item.id
               ));
        end
        if (expect_offer) begin
          frame_bytes_t bytes;
          bytes = expected_frame(expect_choice.item, v == 1);
          if (!ctl_sof[v] || ctl_llid[v] !== expected_sideband(
                  expect_choice.item
              ) || ctl_data[v] !== {bytes[3], bytes[2], bytes[1], bytes[0]}) begin
            fail($sformatf(
                 "cycle %0d variant %0d: offer is not item %0d", cycle, v, expect_choice.item.id));
          end
        end
      end
      if (stat_valid[v] !== expect_stat) begin
        fail($sformatf(
             "cycle %0d variant %0d: stat_valid %b, expected %b",
             cycle,
             v,
             stat_valid[v],
             expect_stat
             ));
      end
      if (expect_stat && (stat[v].llid !== expect_stat_llid || stat[v].counter !== STAT_TX_GATES ||
                          stat[v].amount !== 16'd1)) begin
        fail($sformatf("cycle %0d variant %0d: stat event %p", cycle, v, stat[v]));
      end
      if (register_sent[v] !== expect_register_sent) begin
        fail($sformatf(
             "cycle %0d variant %0d: register_sent %b, expected %b",
             cycle,
             v,
             register_sent[v],
             expect_register_sent
             ));
      end
    end
  endfunction

  // Frame stream: valid held from the first accepted beat, bytes as expected
  function automatic void check_stream();
    bit accept;
    accept = ctl_valid[0] && ctl_ready;
    for (int v = 1; v < VARIANTS; v++) begin
      if (ctl_valid[v] !== ctl_valid[0] || ctl_sof[v] !== ctl_sof[0] ||
          ctl_eof[v] !== ctl_eof[0]) begin
        fail($sformatf("cycle %0d: the builds disagree on framing", cycle));
      end
    end
    if (frame_open && (!ctl_valid[0] || ctl_sof[0])) begin
      fail($sformatf(
           "cycle %0d: frame of item %0d broken after beat %0d", cycle, frame_item.id, frame_beats
           ));
    end
    if (!accept) return;
    if (ctl_sof[0]) begin
      if (!offered_known) fail($sformatf("cycle %0d: first beat of an unknown frame", cycle));
      frame_open  = 1'b1;
      frame_item  = offered_item;
      frame_beats = 0;
      if (!attempts.exists(frame_item.id)) begin
        attempts[frame_item.id] = 0;
        first_attempt_tq[frame_item.id] = ceil_tq(now);
        first_attempt_cycle[frame_item.id] = cycle;
      end
      attempts[frame_item.id]++;
      if (!frame_item.is_register) begin
        if (tq_diff(ceil_tq(now), frame_item.desc.latest_egress_tq) > 0) begin
          fail($sformatf(
               "cycle %0d: item %0d taken after its latest egress TQ", cycle, frame_item.id));
        end
        if (frame_item.desc.kind == GRANT_FIXED && !is_released(frame_item, cycle - 1)) begin
          fail($sformatf("cycle %0d: fixed item %0d sent before release", cycle, frame_item.id));
        end
      end
    end
    for (int v = 0; v < VARIANTS; v++) begin
      frame_data[v][frame_beats] = ctl_data[v];
      if (ctl_llid[v] !== expected_sideband(frame_item)) begin
        fail($sformatf(
             "cycle %0d variant %0d: sideband %h on item %0d", cycle, v, ctl_llid[v], frame_item.id
             ));
      end
      if (ctl_wait_fill[v] !== (v == 1 && unicast_gate(frame_item))) begin
        fail($sformatf("cycle %0d variant %0d: wait fill %b", cycle, v, ctl_wait_fill[v]));
      end
      if (v == 1 && unicast_gate(
              frame_item
          ) && ctl_wait_target[v] !== frame_item.desc.start_tq) begin
        fail($sformatf("cycle %0d: wait target %h", cycle, ctl_wait_target[v]));
      end
    end
    if (ctl_eof[0] != (frame_beats == FRAME_BEATS - 1)) begin
      fail($sformatf("cycle %0d: end of frame on beat %0d", cycle, frame_beats));
    end
    frame_beats++;
    if (ctl_eof[0]) begin
      for (int v = 0; v < VARIANTS; v++) begin
        frame_bytes_t bytes;
        bytes = expected_frame(frame_item, v == 1);
        for (int i = 0; i < FRAME_BODY; i++) begin
          if (frame_data[v][i/4][8*(i%4)+:8] !== bytes[i]) begin
            fail($sformatf(
                 "variant %0d item %0d: byte %0d is %h, expected %h",
                 v,
                 frame_item.id,
                 i,
                 frame_data[v][i/4][8*(i%4)+:8],
                 bytes[i]
                 ));
          end
        end
      end
      if (frame_item.is_register) register_frames++;
      else gate_frames++;
      frame_open = 1'b0;
    end
  endfunction

  // Per-cycle driving, checking and prediction, in one process so the
  // simulator builds this code once
  localparam longint NOT_READ = 64'h7FFF_FFFF_FFFF_FFFF;

  bit gate_push;
  bit register_push;
  bit timed_push;

  // The payload store reads in the cycle after a first beat from the
  // immediate or small queue is taken and in the cycle after a move, and
  // pushes into those queues wait in that cycle
  bit frame_read;
  bit store_busy;

  always @(negedge clk) begin
    drive_inputs();
    #1;
    if (!rst_n) begin
      check_quiet("in reset");
      predicted = 1'b0;
    end else begin
      evaluate_cycle();
    end
  end

  function automatic void drive_inputs();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    now = time_at(cycle);
    active = active_next;
    epoch = epoch_next;
    random_range = random_range_next;
    ctl_started = rst_n && start_wait && cycle == outcome_cycle && !outcome_refused;
    ctl_refused = rst_n && start_wait && cycle == outcome_cycle && outcome_refused;
    case (ctl_mode)
      READY_ALWAYS: ctl_ready = 1'b1;
      READY_NEVER:  ctl_ready = 1'b0;
      READY_PHASE:  ctl_ready = frame_open || now.phase == phase_t'(LAST_PHASE_VALUE);
      default:      ctl_ready = chance(ctl_percent);
    endcase
    // No later beat is taken before the start
    if (start_wait && !ctl_started) ctl_ready = 1'b0;
    case (move_mode)
      READY_ALWAYS: move_ready = 1'b1;
      READY_NEVER:  move_ready = 1'b0;
      default:      move_ready = chance(50);
    endcase
    // A free input cycle goes to a move, held or offered, or else to the DBA
    while (bubble_at.size() != 0 && bubble_at[0] <= cycle) begin
      void'(bubble_at.pop_front());
      if (move_valid[0] || move_pending[0]) timeline_bubbles++;
    end
    if (timeline_model) move_ready = pending_gates.size() == 0 || timeline_bubbles != 0;

    // The monitor answers every cancel in the next cycle. A move is refused
    // when asked for, other cancels at random.
    cancel_refused = 1'b0;
    if (rst_n && cancel_last) begin
      if (move_state == MOVE_ANSWER) begin
        cancel_refused   = refuse_next_move || chance(answer_refuse_percent);
        refuse_next_move = 1'b0;
      end else begin
        cancel_refused = chance(answer_refuse_percent);
      end
    end

    // Pushes, held until taken
    gate_valid   = rst_n && pending_gates.size() != 0;
    gate_waiting = gate_valid;
    if (gate_valid) gate = pending_gates[0].desc;
    register_valid = rst_n && pending_registers.size() != 0;
    if (register_valid) register_desc = pending_registers[0].register_desc;
  endfunction

  function automatic void evaluate_cycle();
    bit sof_accept;
    bit eof_accept;
    bit in_flight;
    bit oldest_stuck;
    bit expect_coming;
    bit moved_push;
    bit blocked_pop;

    if (predicted) check_prediction();
    expect_coming = return_timer != 0 && (move_state != MOVE_IDLE || move_entries.size() != 0 ||
                                          returns != 0 || returned);
    for (int v = 0; v < VARIANTS; v++) begin
      if (ctl_coming[v] !== expect_coming) begin
        fail($sformatf(
             "cycle %0d variant %0d: ctl_coming %b, expected %b (timer %0d, %0d moves out)",
             cycle,
             v,
             ctl_coming[v],
             expect_coming,
             return_timer,
             returns
             ));
      end
      if (gap_watch && !ctl_valid[v] && !ctl_coming[v]) gap_cycles++;
    end
    if (predicted && expect_offer && expect_choice.item.id == latency_id && measured_latency < 0)
    begin
      measured_latency = int'(cycle - latency_push_cycle);
    end
    check_stream();

    // Push acceptance and queue room as the testbench counts it
    for (int v = 1; v < VARIANTS; v++) begin
      if (gate_ready[v] !== gate_ready[0] || register_ready[v] !== register_ready[0]) begin
        fail($sformatf("cycle %0d: the builds disagree on ready", cycle));
      end
    end
    gate_push = gate_valid && gate_ready[0];
    register_push = register_valid && register_ready[0];
    if (gate_valid && predicted) begin
      queue_e target;
      target = queue_of(pending_gates[0]);
      if (gate_ready[0] !== (queue_size(target) < queue_capacity(target) &&
                             !(store_busy && target != Q_TIMED))) begin
        fail($sformatf(
             "cycle %0d: gate_ready %b with %0d in queue %0d",
             cycle,
             gate_ready[0],
             queue_size(
                 target
             ),
             target
             ));
      end
    end
    if (register_valid && predicted) begin
      if (register_ready[0] !== (queue_register.size() < queue_capacity(Q_REGISTER))) begin
        fail($sformatf("cycle %0d: register_ready %b", cycle, register_ready[0]));
      end
    end

    // Prediction for the next cycle
    sof_accept = ctl_valid[0] && ctl_ready && ctl_sof[0];
    eof_accept = ctl_valid[0] && ctl_ready && ctl_eof[0];
    in_flight = ctl_valid[0] && !ctl_sof[0];
    oldest_stuck = move_entries.size() != 0 && !move_ready;
    blocked = '0;
    if (gate_valid) begin
      queue_e target;
      target = queue_of(pending_gates[0]);
      blocked[target] = queue_size(target) >= queue_capacity(target);
    end
    held = '0;
    for (int q = 0; q < 4; q++) held[q] = head_held(queue_e'(q), cycle);
    drop_held = oldest_stuck && move_entries.size() == MOVE_ENTRIES && drop_wait == DROP_WAIT;
    expect_choice = choose(cycle);
    is_stale_at_choice = expect_choice.action != ACT_NONE && !expect_choice.item.is_register &&
                         is_stale(expect_choice.item.desc);
    // From the take of a first beat until its start is refused, the offered head is still
    // queued and nothing may touch the queues
    if (sof_accept || (start_wait && !ctl_refused)) begin
      expect_choice.action = ACT_NONE;
    end
    expect_reload = !in_flight || eof_accept || ctl_refused;
    expect_reload = expect_reload && !sof_accept;
    expect_offer  = expect_reload && expect_choice.action == ACT_OFFER;
    if (expect_choice.action == ACT_OFFER && !expect_offer) begin
      expect_choice.action = ACT_NONE;
    end
    case (move_state)
      MOVE_IDLE:   expect_move_state = expect_choice.action == ACT_MOVE ? MOVE_CANCEL : MOVE_IDLE;
      MOVE_CANCEL: expect_move_state = MOVE_ANSWER;
      default:     expect_move_state = MOVE_IDLE;
    endcase
    expect_gate_move = move_state == MOVE_ANSWER && !cancel_refused;
    expect_stat = eof_accept && unicast_gate(frame_item_at_eof());
    expect_stat_llid = frame_item_at_eof().desc.llid;
    expect_register_sent = eof_accept && frame_item_at_eof().is_register;
    expect_late_drop = expect_choice.action == ACT_DROP && !is_stale_at_choice &&
                       expect_choice.item.desc.kind != GRANT_FIXED;
    predicted = 1'b1;
    if (move_state == MOVE_ANSWER && cancel_refused) moves_refused++;
    if (move_valid[0] && move_ready && timeline_model && pending_gates.size() != 0) begin
      timeline_bubbles--;
    end

    // Moves with a taken cancel count up, moved GATEs pushed back count down,
    // and the count clears when the timer from the last move runs out
    moved_push = gate_push && pending_gates[0].desc.moved;
    if (return_timer == 1 && expect_choice.action != ACT_MOVE) returns = 0;
    if (move_state == MOVE_ANSWER && !cancel_refused && returns != RETURN_COUNT_MAX) returns++;
    if (moved_push && returns != 0) returns--;
    if (expect_choice.action == ACT_MOVE) return_timer = RETURN_CYCLES;
    else if (return_timer != 0) return_timer--;
    returned = moved_push;

    // Drop wait as seen in the next cycle
    blocked_pop = (expect_choice.action inside {ACT_DROP, ACT_MOVE} &&
                   blocked[expect_choice.queue]) ||
                  (ctl_started && blocked[queue_of(frame_item)]);
    if (!oldest_stuck || blocked_pop) drop_wait = 0;
    else if (held != 0 && drop_wait < int'(DROP_WAIT)) drop_wait++;
    if (expect_late_drop) late_drop_cycle = cycle;

    // Move queue as seen in the next cycle
    if (move_entries.size() != 0 && move_ready) void'(move_entries.pop_front());
    if (move_state == MOVE_ANSWER && !cancel_refused) move_entries.push_back(move_desc);
    if (expect_choice.action == ACT_MOVE) begin
      move_desc = expect_choice.item.desc;
      move_desc.moved = 1'b1;
    end
    expect_move_valid = move_entries.size() != 0;
    if (expect_move_valid) expect_move = move_entries[0];

    move_state  = expect_move_state;
    cancel_last = cancel_seen[0];
    frame_read  = sof_accept && !frame_item.is_register && frame_item.desc.kind != GRANT_FIXED;
    store_busy  = frame_read || move_state == MOVE_CANCEL;

    // Model updates, seen from the next cycle on
    if (sof_accept) begin
      start_wait = 1'b1;
      outcome_cycle = cycle + (outcome_delay_random ? rand_range(1, 3) : OUTCOME_CYCLES);
      outcome_refused = refuse_left != 0 || chance(refuse_percent);
      if (refuse_left != 0) refuse_left--;
    end
    if (ctl_started) begin
      case (queue_of(frame_item))
        Q_IMMEDIATE: offered_immediate_c : cover (1'b1);
        Q_TIMED:     offered_timed_c : cover (1'b1);
        Q_SMALL:     offered_small_c : cover (1'b1);
        default:     offered_register_c : cover (1'b1);
      endcase
      queue_pop(queue_of(frame_item));
      sent_ids.push_back(frame_item.id);
      start_wait = 1'b0;
    end
    if (ctl_refused) begin
      start_wait = 1'b0;
      frame_open = 1'b0;
      refusals_seen++;
    end
    if (eof_accept) begin
      retire(frame_item_at_eof());
    end
    if (expect_choice.action inside {ACT_DROP, ACT_MOVE}) begin
      queue_pop(expect_choice.queue);
      if (expect_choice.action == ACT_DROP) begin
        dropped_ids.push_back(expect_choice.item.id);
        drops_seen++;
        if (expect_choice.item.desc.kind == GRANT_FIXED && !is_stale_at_choice) fixed_drops_seen++;
        if (is_stale_at_choice) stale_drop_c : cover (1'b1);
        if (expect_late_drop) late_drops_seen++;
        retire(expect_choice.item);
      end else begin
        moved_ids.push_back(expect_choice.item.id);
        moves_seen++;
        retire(expect_choice.item);
      end
    end
    if (move_valid[0] && move_ready) begin
      item_t item;
      item.id = next_id++;
      item.is_register = 1'b0;
      item.desc = move[0];
      moved_items.push_back(item);
    end
    offered_known = expect_offer;
    if (expect_offer) begin
      // The builder takes the random range along with the offer
      offered_item = expect_choice.item;
      offered_item.random_range = random_range;
    end
    timed_push = 1'b0;
    if (gate_push) begin
      item_t item;
      if (timeline_model) bubble_at.push_back(cycle + TIMELINE_REFILL);
      if (pending_gates[0].id == latency_id) latency_push_cycle = cycle;
      item = pending_gates.pop_front();
      timed_push = queue_of(item) == Q_TIMED;
      item.visible = timed_push ? NOT_READ : cycle + 1;
      queue_push(item);
    end
    // The timed queue reads its next head from RAM in a cycle without a push,
    // once the head is empty or leaves, and shows it in the next cycle
    if (!timed_push && queue_timed.size() != 0 && queue_timed[0].visible == NOT_READ) begin
      queue_timed[0].visible = cycle + 1;
    end
    if (register_push) begin
      item_t item;
      item = pending_registers.pop_front();
      item.visible = cycle + 1;
      queue_push(item);
    end
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (pending_gates.size() != 0 || pending_registers.size() != 0 ||
           queue_immediate.size() != 0 || queue_timed.size() != 0 ||
           queue_small.size() != 0 || queue_register.size() != 0 || frame_open ||
           start_wait || move_state != MOVE_IDLE || move_entries.size() != 0) begin
      @(posedge clk);
      if (++waited > limit) fail("queues did not drain");
    end
    run(4);
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    clear_model();
    frame_open = 1'b0;
    offered_known = 1'b0;
    predicted = 1'b0;
    start_wait = 1'b0;
    refuse_left = 0;
    move_state = MOVE_IDLE;
    move_entries.delete();
    cancel_last = 1'b0;
    frame_read = 1'b0;
    store_busy = 1'b0;
    refuse_next_move = 1'b0;
    timeline_bubbles = 0;
    bubble_at.delete();
    drop_wait = 0;
    return_timer = 0;
    returns = 0;
    returned = 1'b0;
    run(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    cycle++;
    now = time_at(cycle);
    // A push waits from the first cycle after reset
    submit(new_gate(GRANT_DYNAMIC, 2000));
    gate_valid = 1'b1;
    gate_waiting = 1'b1;
    gate = pending_gates[0].desc;
    #1;
    for (int v = 0; v < VARIANTS; v++) begin
      if (ctl_valid[v] || move_valid[v] || cancel_seen[v] || gate_ready[v]) begin
        fail("outputs active in the first cycle after reset");
      end
    end
  endtask

  function automatic void expect_order(string test, int expected[$], int actual[$]);
    if (expected.size() != actual.size()) begin
      fail($sformatf("%s: %0d items, expected %0d", test, actual.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (expected[i] != actual[i]) begin
        fail($sformatf("%s: position %0d is item %0d, expected %0d", test, i, actual[i], expected[i]
             ));
      end
    end
  endfunction

  // Directed tests
  task automatic test_latency();
    item_t item;
    ctl_mode  = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    wait_idle(200);
    item = new_gate(GRANT_DYNAMIC, 2000);
    latency_id = item.id;
    submit(item);
    wait_idle(200);
    if (measured_latency < 0) fail("latency item never sent");
    $display("builder latency: %0d cycles from gate_valid_i to ctl_valid_o", measured_latency);
    if (measured_latency > int'(LATENCY_BUDGET)) fail("latency over budget");
  endtask

  task automatic test_priority();
    item_t items[$];
    int expected[$];
    int first;
    ctl_mode = READY_NEVER;
    items.push_back(new_gate(GRANT_DYNAMIC, 3000));
    items.push_back(new_gate(GRANT_DYNAMIC, 3000));
    items.push_back(new_fixed(-5, 3000));
    items.push_back(new_fixed(-3, 3000));
    items.push_back(new_gate(GRANT_POLL, 3000));
    items.push_back(new_gate(GRANT_REG_ACK, 3000));
    items.push_back(new_register());
    foreach (items[i]) submit(items[i]);
    run(40);
    first = sent_ids.size();
    ctl_mode = READY_ALWAYS;
    wait_idle(2000);
    foreach (items[i]) expected.push_back(items[i].id);
    expect_order("priority", expected, sent_ids[first:$]);
  endtask

  task automatic test_urgency();
    item_t normal;
    item_t urgent;
    item_t later;
    int expected[$];
    int first;

    // The poll turns urgent about six TQ later and takes the offer over
    ctl_mode = READY_NEVER;
    normal   = new_gate(GRANT_DYNAMIC, 3000);
    urgent   = new_gate(GRANT_POLL, URGENCY_TQ + 6);
    submit(normal);
    submit(urgent);
    run(60);
    first = sent_ids.size();
    ctl_mode = READY_ALWAYS;
    wait_idle(2000);
    expected = '{urgent.id, normal.id};
    expect_order("urgency", expected, sent_ids[first:$]);

    // Among urgent heads the earlier deadline wins over queue order
    ctl_mode = READY_NEVER;
    normal = new_gate(GRANT_DYNAMIC, 3000);
    later = new_gate(GRANT_DYNAMIC, URGENCY_TQ + 30);
    urgent = new_gate(GRANT_POLL, URGENCY_TQ + 20);
    submit(later);
    submit(normal);
    submit(urgent);
    run(200);
    first = sent_ids.size();
    ctl_mode = READY_ALWAYS;
    wait_idle(2000);
    expected = '{urgent.id, later.id, normal.id};
    expect_order("earliest deadline", expected, sent_ids[first:$]);
  endtask

  task automatic test_release();
    item_t item;
    int first;
    ctl_mode = READY_ALWAYS;
    item = new_fixed(12, 500);
    submit(item);
    first = sent_ids.size();
    run(40);
    if (sent_ids.size() != first) fail("fixed GATE sent before its release");
    wait_idle(400);
    if (sent_ids.size() != first + 1) fail("fixed GATE not sent after its release");
  endtask

  // The cycle in which now reaches a given time
  function automatic longint cycle_of(time_t value);
    return start_cycle + 5 * longint'(tq_diff(value.tq, start_tq)) + longint'(value.phase);
  endfunction

  // A near ONU's fixed GATE ahead of a far ONU's in the timed queue. The far
  // ONU starts earlier but its burst arrives later, so it is released later
  // and the queue stays in order. Each GATE leaves within the builder's
  // latency of its own release, and the far one never waits for a release
  // keyed on the near one's start time.
  task automatic test_near_far();
    item_t near_gate;
    item_t far_gate;
    int first;
    longint release_cycle;
    ctl_mode = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    wait_idle(400);
    first = sent_ids.size();
    near_gate = new_fixed(20, 300);
    far_gate = new_fixed(45, 40);
    // Near ONU at an RTT of 200 TQ, far ONU at 12,500 TQ
    near_gate.desc.start_tq = near_gate.desc.arrival.tq - 200;
    far_gate.desc.start_tq = far_gate.desc.arrival.tq - 12500;
    if (tq_diff(far_gate.desc.start_tq, near_gate.desc.start_tq) >= 0) begin
      fail("near and far GATEs set up in the wrong order");
    end
    submit(near_gate);
    submit(far_gate);
    wait_idle(2000);
    if (sent_ids.size() != first + 2 || sent_ids[first] != near_gate.id ||
        sent_ids[first+1] != far_gate.id) begin
      fail("near and far fixed GATEs not sent in arrival order");
    end
    for (int i = 0; i < 2; i++) begin
      item_t item;
      item = (i == 0) ? near_gate : far_gate;
      release_cycle = cycle_of(item.release_time);
      if (first_attempt_cycle[item.id] < release_cycle ||
          first_attempt_cycle[item.id] > release_cycle + LATENCY_BUDGET) begin
        fail($sformatf(
             "fixed GATE %0d offered at cycle %0d, released at %0d",
             item.id,
             first_attempt_cycle[item.id],
             release_cycle
             ));
      end
    end
  endtask

  // The mux is held as by a 9,600-byte frame while one fixed GATE per
  // calendar entry is released. The timed queue takes them all and refuses
  // one more, and once the mux is free they go out in arrival order.
  task automatic test_timed_depth();
    item_t items[$];
    item_t extra;
    int first;
    int waited;
    ctl_mode = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    wait_idle(400);
    ctl_mode = READY_NEVER;
    first = sent_ids.size();
    for (int i = 0; i < int'(CAL_ENTRIES); i++) items.push_back(new_fixed(-40 + i, 3000 + i));
    extra = new_fixed(-5, 3100);
    foreach (items[i]) submit(items[i]);
    submit(extra);
    waited = 0;
    while (pending_gates.size() != 1) begin
      @(posedge clk);
      if (++waited > 4 * int'(CAL_ENTRIES)) fail("timed queue did not take one GATE per entry");
    end
    run(40);
    if (queue_timed.size() != int'(CAL_ENTRIES) || pending_gates.size() != 1 || gate_ready[0]) begin
      fail($sformatf(
           "timed queue holds %0d with %0d waiting, expected %0d and 1",
           queue_timed.size(),
           pending_gates.size(),
           CAL_ENTRIES
           ));
    end
    ctl_mode = READY_ALWAYS;
    wait_idle(4000);
    items.push_back(extra);
    if (sent_ids.size() != first + items.size()) fail("fixed GATEs lost after the full timed queue");
    foreach (items[i]) begin
      if (sent_ids[first+i] != items[i].id) fail("fixed GATEs left the timed queue out of order");
    end
  endtask

  // A downstream frame holds the mux past the latest egress of three fixed
  // GATEs and a dynamic one. Each fixed GATE is dropped with a drop cancel and
  // counted, none is moved, and the dynamic GATE moves.
  task automatic test_fixed_late_by_frame();
    item_t fixed_items[$];
    item_t dynamic_item;
    int fixed_drops;
    int moves;
    ctl_mode = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    wait_idle(400);
    moved_items.delete();
    fixed_drops = fixed_drops_seen;
    moves = moved_ids.size();
    ctl_mode = READY_NEVER;
    for (int i = 0; i < 3; i++) fixed_items.push_back(new_fixed(-2 - i, 20 + 10 * i));
    dynamic_item = new_gate(GRANT_DYNAMIC, 30);
    foreach (fixed_items[i]) submit(fixed_items[i]);
    submit(dynamic_item);
    run(5 * 480);
    if (fixed_drops_seen != fixed_drops + 3) begin
      fail($sformatf("%0d fixed GATEs dropped late, expected 3", fixed_drops_seen - fixed_drops));
    end
    foreach (fixed_items[i]) begin
      if (!contains(dropped_ids, fixed_items[i].id) || contains(moved_ids, fixed_items[i].id))
      begin
        fail($sformatf("late fixed GATE %0d was not dropped, or was moved", fixed_items[i].id));
      end
    end
    if (moved_ids.size() != moves + 1 || moved_ids[$] != dynamic_item.id) begin
      fail("late dynamic GATE next to the fixed ones did not move");
    end
    moved_items.delete();
    ctl_mode = READY_ALWAYS;
    wait_idle(400);
  endtask

  task automatic test_late();
    item_t first_try;
    item_t second_try;
    item_t fixed;
    item_t discovery;
    int moves;
    int drops;

    // A late dynamic grant moves once, and is dropped when late again
    ctl_mode  = READY_NEVER;
    move_mode = READY_RANDOM;
    moved_items.delete();
    moves = moved_ids.size();
    drops = dropped_ids.size();
    first_try = new_gate(GRANT_DYNAMIC, 4);
    submit(first_try);
    while (moved_items.size() == 0) @(posedge clk);
    if (moved_ids.size() != moves + 1 || moved_ids[$] != first_try.id) begin
      fail("late dynamic grant was not moved");
    end
    second_try = moved_items.pop_front();
    if (!second_try.desc.moved || second_try.desc.expect_index != first_try.desc.expect_index) begin
      fail("move does not carry the original descriptor");
    end
    second_try.desc.latest_egress_tq = now.tq + 3;
    second_try.desc.expect_index = exp_index_t'(next_index++);
    second_try.desc.start_tq = tq_t'(next_start++) * 32'h0001_0003;
    live_llids[int'(second_try.desc.llid)] = 1;
    submit(second_try);
    run(40);
    if (dropped_ids.size() != drops + 1 || dropped_ids[$] != second_try.id) begin
      fail("moved grant late again was not dropped");
    end

    // A late fixed grant is dropped and counted, a late discovery GATE dropped
    fixed = new_fixed(-2, 3);
    submit(fixed);
    discovery = new_gate(GRANT_DISCOVERY, 6);
    submit(discovery);
    run(80);
    if (dropped_ids.size() != drops + 3) fail("late fixed or discovery GATE was not dropped");
    if (moved_ids.size() != moves + 1) fail("unexpected move");
    move_mode = READY_ALWAYS;
    ctl_mode  = READY_ALWAYS;
    wait_idle(400);
  endtask

  function automatic bit contains(int ids[$], int id);
    foreach (ids[i]) if (ids[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  // The PCS refuses every start, so each GATE comes back at every TQ edge until its latest
  // egress TQ has passed and is then moved or dropped by the rules. A moved GATE that comes
  // back is refused until late again and dropped.
  task automatic test_refused();
    item_t items[$];
    item_t again[$];
    item_t gate_item;
    item_t register_item;
    int late_drops;
    int fixed_drops;
    int expected_late_drops;
    int first;

    ctl_mode = READY_PHASE;
    move_mode = READY_ALWAYS;
    refuse_percent = 100;
    wait_idle(200);
    moved_items.delete();
    late_drops = late_drops_seen;
    fixed_drops = fixed_drops_seen;
    first = sent_ids.size();
    items.push_back(new_gate(GRANT_DYNAMIC, 6));
    items.push_back(new_gate(GRANT_POLL, 9));
    items.push_back(new_gate(GRANT_REG_ACK, 12));
    items.push_back(new_fixed(-2, 15));
    items.push_back(new_gate(GRANT_DISCOVERY, 18));
    foreach (items[i]) submit(items[i]);
    wait_idle(2000);

    expected_late_drops = 0;
    foreach (items[i]) begin
      int id;
      id = items[i].id;
      if (!attempts.exists(id)) fail($sformatf("refused item %0d never offered", id));
      if (attempts[id] != int'(items[i].desc.latest_egress_tq - first_attempt_tq[id]) + 1) begin
        fail($sformatf(
             "refused item %0d had %0d starts from TQ %0d, latest egress TQ %0d",
             id,
             attempts[id],
             first_attempt_tq[id],
             items[i].desc.latest_egress_tq
             ));
      end
      if (movable(
              items[i].desc
          ) != contains(
              moved_ids, id
          ) || movable(
              items[i].desc
          ) == contains(
              dropped_ids, id
          )) begin
        fail($sformatf(
             "refused item %0d kind %0d not moved or dropped by the rules", id, items[i].desc.kind
             ));
      end
      if (items[i].desc.kind == GRANT_DISCOVERY) expected_late_drops++;
    end
    if (fixed_drops_seen != fixed_drops + 1) fail("late fixed GATE not counted after refusals");

    // The moves come back and are late again
    while (moved_items.size() != 0) begin
      item_t item;
      item = moved_items.pop_front();
      item.desc.latest_egress_tq = now.tq + tq_t'(4 + 3 * again.size());
      item.desc.expect_index = exp_index_t'(next_index++);
      item.desc.start_tq = tq_t'(next_start++) * 32'h0001_0003;
      live_llids[int'(item.desc.llid)] = 1;
      again.push_back(item);
      submit(item);
    end
    if (again.size() != 3) fail($sformatf("%0d moves after refusals, expected 3", again.size()));
    wait_idle(2000);
    foreach (again[i]) begin
      if (!contains(dropped_ids, again[i].id) || contains(moved_ids, again[i].id)) begin
        fail($sformatf("moved item %0d refused until late was not dropped", again[i].id));
      end
      expected_late_drops++;
    end
    if (late_drops_seen != late_drops + expected_late_drops) begin
      fail($sformatf(
           "%0d late drops after refusals, expected %0d",
           late_drops_seen - late_drops,
           expected_late_drops
           ));
    end
    if (sent_ids.size() != first) fail("a GATE refused until late was sent");

    // A few refusals within the deadline, then the start is accepted
    refuse_percent = 0;
    gate_item = new_gate(GRANT_DYNAMIC, 8);
    refuse_left = 3;
    submit(gate_item);
    wait_idle(1000);
    register_item = new_register();
    refuse_left   = 5;
    submit(register_item);
    wait_idle(1000);
    if (sent_ids.size() != first + 2 || sent_ids[first] != gate_item.id ||
        sent_ids[first+1] != register_item.id) begin
      fail("GATE or REGISTER refused within its deadline not sent");
    end
    if (attempts[gate_item.id] != 4 || attempts[register_item.id] != 6) begin
      fail("refused GATE or REGISTER not offered again after each refusal");
    end
    ctl_mode = READY_ALWAYS;
  endtask

  // A late head can wait for the move queue for as long as the timeline
  // leaves the move there, so its cancel can reach the monitor after the entry
  // already has its result. The move then waits for the monitor's answer, and
  // a refused cancel ends it without a move.
  task automatic test_move_answer();
    item_t first_try;
    item_t second_try;
    item_t third_try;
    int refused;
    int moves;

    ctl_mode  = READY_NEVER;
    move_mode = READY_NEVER;
    moved_items.delete();
    refused = moves_refused;
    moves = moved_ids.size();
    first_try = new_gate(GRANT_DYNAMIC, 4);
    second_try = new_gate(GRANT_DYNAMIC, 6);
    submit(first_try);
    submit(second_try);
    run(200);
    if (moved_ids.size() != moves + 1 || moved_ids[$] != first_try.id) begin
      fail("first late head did not move");
    end
    if (queue_immediate.size() != 1 || queue_immediate[0].id != second_try.id) begin
      fail("second late head did not wait for the move queue");
    end

    // The move queue empties, the second head moves and its cancel is refused
    refuse_next_move = 1'b1;
    move_mode = READY_ALWAYS;
    run(20);
    if (moved_items.size() != 1 || moved_items[0].desc.expect_index != first_try.desc.expect_index)
    begin
      fail("move with a taken cancel did not reach the timeline");
    end
    if (moves_refused != refused + 1 || queue_immediate.size() != 0) begin
      fail("move with a refused cancel was not dropped");
    end

    // A taken cancel, and the move goes out
    third_try = new_gate(GRANT_REG_ACK, 4);
    submit(third_try);
    run(60);
    if (moved_items.size() != 2 || moved_items[1].desc.expect_index != third_try.desc.expect_index)
    begin
      fail("REGISTER_ACK move with a taken cancel missing");
    end
    moved_items.delete();
    ctl_mode = READY_ALWAYS;
    wait_idle(400);
  endtask

  // The timeline holds a poll for the full small queue, and its pipeline is
  // full, so it takes a move only after that poll is pushed. The late dynamic
  // head moves at once beside the blocked small queue, and its move waits in
  // the move queue. The late poll is held and takes the second entry, the
  // waiting poll goes in, and the timeline takes both moves in order.
  task automatic test_stall_loop();
    item_t dynamic_item;
    item_t polls[$];
    item_t held;
    int moves;
    int waited;

    stop_mux_and_mover();
    timeline_model = 1'b1;
    moved_items.delete();
    moves = moved_ids.size();
    dynamic_item = new_gate(GRANT_DYNAMIC, 10);
    for (int i = 0; i < 4; i++) polls.push_back(new_gate(GRANT_POLL, 40 + i));
    held = new_gate(GRANT_POLL, 3000);
    submit(dynamic_item);
    foreach (polls[i]) submit(polls[i]);
    submit(held);

    waited = 0;
    while (!contains(moved_ids, dynamic_item.id)) begin
      @(posedge clk);
      if (++waited > 400) fail("stall loop: the late dynamic head did not move");
    end
    if (!blocked[Q_SMALL]) fail("stall loop: the small queue was not blocked at the move");
    while (pending_gates.size() != 0) begin
      @(posedge clk);
      if (++waited > 2000)
        fail("stall loop: the timeline's poll for the full small queue is never taken");
    end
    while (moved_items.size() != 5) begin
      @(posedge clk);
      if (++waited > 3000) fail("stall loop: moves stopped");
    end
    if (moved_ids.size() != moves + 5 || moved_ids[moves] != dynamic_item.id ||
        moved_ids[moves+1] != polls[0].id) begin
      fail("stall loop: the late dynamic head and the late poll did not move in that order");
    end
    if (moved_items[0].desc.expect_index != dynamic_item.desc.expect_index ||
        moved_items[1].desc.expect_index != polls[0].desc.expect_index) begin
      fail("stall loop: the timeline did not take the oldest move first");
    end
    release_mover();
  endtask

  // The builder drains, and then the mux and the mover take nothing
  task automatic stop_mux_and_mover();
    ctl_mode  = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    wait_idle(400);
    ctl_mode  = READY_NEVER;
    move_mode = READY_NEVER;
  endtask

  // The mover and the mux take everything again, and the builder drains
  task automatic release_mover();
    timeline_model = 1'b0;
    move_mode = READY_ALWAYS;
    ctl_mode = READY_ALWAYS;
    moved_items.delete();
    wait_idle(1000);
  endtask

  // Cycles from the start of the last unbroken run of held heads to the next
  // late drop
  task automatic held_until_drop(string test, int limit, output int held_cycles);
    longint first_held;
    int drops;
    int waited;
    first_held = -1;
    drops = late_drops_seen;
    waited = 0;
    while (late_drops_seen == drops) begin
      @(posedge clk);
      if (held == 0) first_held = -1;
      else if (first_held < 0) first_held = cycle;
      if (++waited > limit) fail($sformatf("%s: no late drop", test));
    end
    if (first_held < 0) fail($sformatf("%s: late drop without a held head", test));
    held_cycles = int'(late_drop_cycle - first_held);
  endtask

  // The late dynamic head moves while no queue is blocked, and the mover
  // takes no move, as one whose output waits on a full queue. The timeline
  // then holds polls for the full small queue. Its late head is held and
  // moves into the second entry, and the next late poll is held with the
  // move queue full. Once the drop wait is over that poll is dropped and
  // counted, the timeline pushes into the freed slot and then takes the
  // oldest move. The second dynamic head turns late meanwhile and waits for
  // the move queue to empty.
  task automatic test_move_register_loop();
    item_t first_dynamic;
    item_t second_dynamic;
    item_t polls[$];
    item_t waiting[$];
    int late_drops;
    int waited;
    int held_cycles;

    stuck_move_setup("move register loop", 45, first_dynamic, second_dynamic, polls);
    late_drops = late_drops_seen;
    for (int i = 0; i < 2; i++) begin
      waiting.push_back(new_gate(GRANT_POLL, 3000));
      submit(waiting[i]);
    end

    held_until_drop("move register loop", 2000, held_cycles);
    if (!contains(moved_ids, polls[0].id) || moved_items.size() != 0 ||
        move_entries.size() != MOVE_ENTRIES) begin
      fail("move register loop: the first late poll did not move into the second entry");
    end
    if (held_cycles != int'(DROP_WAIT) || dropped_ids[$] != polls[1].id) begin
      fail($sformatf("move register loop: item %0d dropped %0d cycles after it was held",
                     dropped_ids[$], held_cycles));
    end
    if (!is_late(second_dynamic.desc, cycle) || contains(moved_ids, second_dynamic.id)) begin
      fail("move register loop: the second dynamic head did not wait late for the move queue");
    end

    // The timeline pushes into the freed slot and then takes the moves
    timeline_bubbles = 0;
    bubble_at.delete();
    timeline_model = 1'b1;
    waited = 0;
    while (pending_gates.size() != 0) begin
      @(posedge clk);
      if (++waited > 100) begin
        fail("move register loop: the poll for the full small queue is never taken");
      end
    end
    while (moved_items.size() < 2) begin
      @(posedge clk);
      if (++waited > 200) fail("move register loop: the moves in the move queue never went out");
    end
    if (moved_items[0].desc.expect_index != first_dynamic.desc.expect_index ||
        moved_items[1].desc.expect_index != polls[0].desc.expect_index) begin
      fail("move register loop: the moves did not go out oldest first");
    end
    while (!contains(moved_ids, second_dynamic.id)) begin
      @(posedge clk);
      if (++waited > 3000) fail("move register loop: the second dynamic head never moved");
    end
    if (late_drops_seen != late_drops + 1) begin
      fail("move register loop: the late poll was not dropped and counted once");
    end
    release_mover();
  endtask

  // Four polls fill the small queue, and a late dynamic head's move waits in
  // the move queue before the small queue blocks. A second dynamic head
  // follows when its deadline is given.
  task automatic stuck_move_setup(string test, int second_deadline, output item_t first_dynamic,
                                  output item_t second_dynamic, output item_t polls[$]);
    int waited;
    stop_mux_and_mover();
    moved_items.delete();
    polls.delete();
    for (int i = 0; i < 4; i++) polls.push_back(new_gate(GRANT_POLL, 40 + i));
    first_dynamic = new_gate(GRANT_DYNAMIC, 8);
    foreach (polls[i]) submit(polls[i]);
    submit(first_dynamic);
    if (second_deadline >= 0) begin
      second_dynamic = new_gate(GRANT_DYNAMIC, second_deadline);
      submit(second_dynamic);
    end
    waited = 0;
    while (move_entries.size() == 0) begin
      @(posedge clk);
      if (++waited > 500) fail($sformatf("%s: the late dynamic head did not move", test));
    end
    if (moved_ids[$] != first_dynamic.id || blocked != 0) begin
      fail($sformatf("%s: the dynamic head did not move before the small queue blocked", test));
    end
  endtask

  task automatic stuck_move_taken(string test, int stuck_cycles);
    item_t first_dynamic;
    item_t second_dynamic;
    item_t polls[$];
    int late_drops;
    int waited;

    stuck_move_setup(test, -1, first_dynamic, second_dynamic, polls);
    late_drops = late_drops_seen;
    repeat (2) submit(new_gate(GRANT_POLL, 3000));
    waited = 0;
    while (drop_wait != stuck_cycles) begin
      @(posedge clk);
      if (++waited > 2000) fail($sformatf("%s: drop wait never reached %0d", test, stuck_cycles));
    end
    if (!contains(moved_ids, polls[0].id) || move_entries.size() != MOVE_ENTRIES) begin
      fail($sformatf("%s: the first late poll did not move into the second entry", test));
    end
    if (!held[Q_SMALL] || late_drops_seen != late_drops) begin
      fail($sformatf("%s: the next late poll is not held, or was dropped", test));
    end

    // The mover takes the oldest move in the next cycle
    move_mode = READY_ALWAYS;
    waited = 0;
    while (!contains(moved_ids, polls[1].id) || moved_items.size() < 2) begin
      @(posedge clk);
      if (++waited > 20) fail($sformatf("%s: the held poll did not move", test));
    end
    if (late_drops_seen != late_drops || contains(dropped_ids, polls[1].id)) begin
      fail($sformatf("%s: the held poll was dropped", test));
    end
    if (moved_items[0].desc.expect_index != first_dynamic.desc.expect_index ||
        moved_items[1].desc.expect_index != polls[0].desc.expect_index) begin
      fail($sformatf("%s: the stuck moves did not go out oldest first", test));
    end
    ctl_mode = READY_ALWAYS;
    wait_idle(1000);
    if (late_drops_seen != late_drops) fail($sformatf("%s: late drop after the move", test));
    moved_items.delete();
  endtask

  // The timeline holds polls for the full small queue while a move is stuck
  // in the move queue. The first late poll is held and moves into the second
  // entry, and the next one is held with the move queue full. The mover takes
  // the oldest move after 20 counted cycles, and then in the last cycle of
  // the drop wait, because a take after it fails drop_wait_long_enough_a.
  // Both times the held poll stays and moves into the freed entry. Then the
  // moves stay stuck with three polls waiting for the small queue, and each
  // late head held with the move queue full is dropped exactly when the drop
  // wait is over. The wait starts again after the first drop.
  task automatic test_stuck_move_frees();
    item_t first_dynamic;
    item_t second_dynamic;
    item_t polls[$];
    item_t waiting[$];
    int late_drops;
    int waited;
    int held_cycles;

    stuck_move_taken("stuck move taken", 20);
    stuck_move_taken("stuck move taken at the end of the wait", DROP_WAIT - 1);

    // The moves stay stuck
    stuck_move_setup("stuck move", -1, first_dynamic, second_dynamic, polls);
    late_drops = late_drops_seen;
    for (int i = 0; i < 3; i++) begin
      waiting.push_back(new_gate(GRANT_POLL, 3000));
      submit(waiting[i]);
    end
    for (int i = 1; i < 3; i++) begin
      held_until_drop("stuck move", 2000, held_cycles);
      if (held_cycles != int'(DROP_WAIT) || dropped_ids[$] != polls[i].id) begin
        fail($sformatf("stuck move: item %0d dropped %0d cycles after it was held, expected %0d",
                       dropped_ids[$], held_cycles, DROP_WAIT));
      end
    end
    if (!contains(moved_ids, polls[0].id)) begin
      fail("stuck move: the first late poll did not move into the second entry");
    end
    waited = 0;
    while (pending_gates.size() != 0) begin
      @(posedge clk);
      if (++waited > 100) fail("stuck move: a waiting poll did not go into the small queue");
    end
    run(2 * DROP_WAIT);
    if (late_drops_seen != late_drops + 2 || moved_items.size() != 0) begin
      fail("stuck move: a late head was dropped without a blocked queue, or a move went out");
    end

    // The mover takes the moves, and the last late poll moves
    move_mode = READY_ALWAYS;
    waited = 0;
    while (!contains(moved_ids, polls[3].id)) begin
      @(posedge clk);
      if (++waited > 2000) fail("stuck move: the last late poll did not move after the moves left");
    end
    if (late_drops_seen != late_drops + 2) begin
      fail("stuck move: a late poll was dropped after the moves left");
    end
    release_mover();
  endtask

  // A data frame keeps the mux busy while the small queue is full of polls
  // that are not late, and the timeline holds one more poll for it and takes
  // no move before that push. A late dynamic head is cancelled in the cycle
  // after it turns late, and its move waits in the move queue. A second late
  // dynamic head waits without a cancel while that move is stuck. The frame
  // ends, the small queue's head goes out, the timeline pushes its poll and
  // takes the move, and the second head moves. Nothing is dropped.
  task automatic test_late_beside_blocked();
    item_t dynamics[$];
    longint late_cycle;
    longint taken_cycle;
    int moves;
    int drops;
    int waited;

    stop_mux_and_mover();
    timeline_bubbles = 0;
    bubble_at.delete();
    timeline_model = 1'b1;
    moved_items.delete();
    moves = moved_ids.size();
    drops = dropped_ids.size();
    for (int i = 0; i < 2; i++) dynamics.push_back(new_gate(GRANT_DYNAMIC, 20 + 10 * i));
    foreach (dynamics[i]) submit(dynamics[i]);
    repeat (5) submit(new_gate(GRANT_POLL, 3000));

    // The first head is cancelled as it turns late
    late_cycle = -1;
    waited = 0;
    while (!contains(moved_ids, dynamics[0].id)) begin
      @(posedge clk);
      if (late_cycle < 0 && is_late(dynamics[0].desc, cycle)) late_cycle = cycle;
      if (++waited > 400) fail("late beside blocked: the late dynamic head did not move");
    end
    if (late_cycle != cycle || !blocked[Q_SMALL]) begin
      fail($sformatf("late beside blocked: moved at cycle %0d, late from %0d, blocked %b", cycle,
                     late_cycle, blocked));
    end

    // The second head waits while the move is stuck
    while (!is_late(dynamics[1].desc, cycle)) begin
      @(posedge clk);
      if (++waited > 800) fail("late beside blocked: the second dynamic head did not turn late");
    end
    run(40);
    if (contains(moved_ids, dynamics[1].id) || queue_immediate.size() != 1 ||
        queue_immediate[0].id != dynamics[1].id) begin
      fail("late beside blocked: the second late head did not wait for the move queue");
    end
    if (!move_valid[0] || moved_items.size() != 0 || pending_gates.size() != 1) begin
      fail("late beside blocked: the move did not wait for the timeline");
    end

    // The frame ends, and the timeline takes the move after its push
    ctl_mode = READY_ALWAYS;
    taken_cycle = -1;
    waited = 0;
    while (!contains(moved_ids, dynamics[1].id)) begin
      @(posedge clk);
      if (taken_cycle < 0 && moved_items.size() != 0) taken_cycle = cycle;
      if (++waited > 400) fail("late beside blocked: the second late head never moved");
    end
    if (taken_cycle < 0 || taken_cycle >= cycle || pending_gates.size() != 0 ||
        moved_items[0].desc.expect_index != dynamics[0].desc.expect_index) begin
      fail("late beside blocked: the second head moved before the timeline took the first move");
    end
    if (moved_ids.size() != moves + 2 || dropped_ids.size() != drops) begin
      fail("late beside blocked: a head was dropped, or an extra move was made");
    end
    release_mover();
  endtask

  // A GATE offered to a mux that a data frame keeps busy turns late and
  // moves. From the move until the moved GATE is offered again the builder
  // offers a frame or reports one coming in every cycle, so the mux starts
  // no data frame in between. A move whose GATE never comes back holds data
  // for RETURN_CYCLES, and a move whose cancel is refused only until the
  // answer.
  task automatic test_move_return();
    item_t gate_item;
    item_t back;
    int moves;
    int waited;
    int held;

    ctl_mode  = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    wait_idle(400);
    ctl_mode = READY_NEVER;
    moved_items.delete();
    gap_cycles = 0;

    // The GATE comes back 30 cycles after the timeline took it
    moves = moves_seen;
    gate_item = new_gate(GRANT_DYNAMIC, 6);
    submit(gate_item);
    waited = 0;
    while (moves_seen == moves) begin
      @(posedge clk);
      if (++waited > 400) fail("move return: the late GATE did not move");
    end
    gap_watch = 1'b1;
    while (moved_items.size() == 0) @(posedge clk);
    back = moved_items.pop_front();
    back.desc.latest_egress_tq = now.tq + 200;
    back.desc.expect_index = exp_index_t'(next_index++);
    back.desc.start_tq = tq_t'(next_start++) * 32'h0001_0003;
    live_llids[int'(back.desc.llid)] = 1;
    run(30);
    submit(back);
    ctl_mode = READY_ALWAYS;
    waited = 0;
    while (!attempts.exists(back.id)) begin
      @(posedge clk);
      if (++waited > 400) fail("move return: the moved GATE was not offered again");
    end
    gap_watch = 1'b0;
    if (gap_cycles != 0) begin
      fail($sformatf(
           "move return: %0d cycles without an offer or a GATE coming between the move and the moved GATE's offer",
           gap_cycles));
    end
    wait_idle(400);

    // The moved GATE never comes back
    ctl_mode = READY_NEVER;
    moves = moves_seen;
    submit(new_gate(GRANT_DYNAMIC, 6));
    while (moves_seen == moves) @(posedge clk);
    held = 0;
    do begin
      @(posedge clk);
      #2;
      held++;
      if (held > int'(RETURN_CYCLES) + 10) fail("move return: data held for good");
    end while (ctl_coming[0]);
    if (held != int'(RETURN_CYCLES)) begin
      fail($sformatf("move return: data held %0d cycles for a lost move, expected %0d", held,
                     RETURN_CYCLES));
    end
    moved_items.delete();

    // The monitor refuses the cancel, so no GATE comes
    moves = moves_seen;
    refuse_next_move = 1'b1;
    submit(new_gate(GRANT_POLL, 6));
    while (moves_seen == moves) @(posedge clk);
    held = 0;
    do begin
      @(posedge clk);
      #2;
      held++;
      if (held > 10) fail("move return: data held after a refused cancel");
    end while (ctl_coming[0]);
    if (held != 2) begin
      fail($sformatf("move return: data held %0d cycles after a refused cancel, expected 2", held));
    end
    ctl_mode = READY_ALWAYS;
    wait_idle(400);
  endtask

  task automatic test_epoch();
    item_t stale;
    item_t inactive;
    item_t ack;
    int drops;
    int first;
    ctl_mode = READY_NEVER;
    drops = dropped_ids.size();
    first = sent_ids.size();
    stale = new_gate(GRANT_DYNAMIC, 3000);
    stale.desc.epoch = stale.desc.epoch + 1'b1;
    inactive = new_gate(GRANT_POLL, 3000);
    active_next[inactive.desc.llid] = 1'b0;
    ack = new_gate(GRANT_REG_ACK, 3000);
    active_next[ack.desc.llid] = 1'b0;
    submit(stale);
    submit(inactive);
    submit(ack);
    run(20);
    ctl_mode = READY_ALWAYS;
    wait_idle(1000);
    if (dropped_ids.size() != drops + 2) fail("stale or inactive grant not dropped");
    if (sent_ids.size() != first + 1 || sent_ids[$] != ack.id) begin
      fail("REGISTER_ACK grant to a registering LLID not sent");
    end
    active_next[inactive.desc.llid] = 1'b1;
    active_next[ack.desc.llid] = 1'b1;
  endtask

  task automatic test_registers();
    int first;
    ctl_mode = READY_RANDOM;
    ctl_percent = 40;
    first = register_frames;
    repeat (5) submit(new_register());
    wait_idle(2000);
    if (register_frames != first + 5) fail("REGISTER frames missing");
  endtask

  // Random traffic with every kind, backpressure, late heads and LLID changes
  llid_t inactive_llids[$];

  task automatic test_random(int cycles);
    ctl_mode = READY_RANDOM;
    ctl_percent = 70;
    move_mode = READY_RANDOM;
    refuse_percent = 25;
    answer_refuse_percent = 10;
    outcome_delay_random = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (pending_gates.size() < 2 && chance(12)) begin
        int unsigned pick;
        int unsigned ahead;
        pick  = rand_range(0, 99);
        ahead = chance(15) ? rand_range(0, 90) : rand_range(200, 3000);
        if (pick < 40) submit(new_gate(GRANT_DYNAMIC, ahead));
        else if (pick < 55) submit(new_gate(GRANT_POLL, ahead));
        else if (pick < 65) submit(new_gate(GRANT_REG_ACK, ahead));
        else if (pick < 70 && !discovery_live) submit(new_gate(GRANT_DISCOVERY, ahead));
        else submit(new_fixed(int'(rand_range(0, 60)) - 20, rand_range(2, 600)));
      end
      if (pending_registers.size() == 0 && chance(2)) submit(new_register());
      if (moved_items.size() != 0 && chance(20)) begin
        item_t item;
        item = moved_items.pop_front();
        item.desc.latest_egress_tq = now.tq +
            tq_t'(chance(30) ? rand_range(0, 20) : rand_range(100, 2000));
        item.desc.expect_index = exp_index_t'(next_index++);
        item.desc.start_tq = tq_t'(next_start++) * 32'h0001_0003;
        if (!live_llids.exists(int'(item.desc.llid))) submit(item);
      end
      // Deregistrations and LLIDs that are briefly inactive
      if (chance(1)) begin
        llid_t llid;
        llid = llid_t'(rand32());
        if (chance(50)) begin
          epoch_next[llid] = epoch_next[llid] + 1'b1;
        end else begin
          active_next[llid] = 1'b0;
          inactive_llids.push_back(llid);
        end
      end
      if (inactive_llids.size() != 0 && chance(2)) begin
        active_next[inactive_llids.pop_front()] = 1'b1;
      end
      if (chance(1)) random_range_next = 16'(rand32());
      @(posedge clk);
    end
    ctl_mode = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    refuse_percent = 0;
    answer_refuse_percent = 0;
    outcome_delay_random = 1'b0;
    moved_items.delete();
    wait_idle(5000);
  endtask

  // The timeline and the allocator push into one queue in the same cycle.
  // The timeline's GATE goes in, the member waits a cycle, and the two GATEs
  // leave in that order. A mux model takes each first beat and starts the
  // frame two cycles later.
  task automatic test_member_waits(grant_kind_e kind);
    item_t from_timeline;
    item_t from_allocator;
    wire_llid_t sent[$];
    int started_at;
    bit waiting;
    from_timeline = new_gate(kind, 2000);
    from_allocator = new_gate(kind, 2000);
    while (from_allocator.desc.llid == from_timeline.desc.llid) begin
      from_allocator = new_gate(kind, 2000);
    end

    @(negedge clk);
    member_gate_valid = 1'b1;
    member_gate = from_timeline.desc;
    member_valid = 1'b1;
    member = from_allocator.desc;
    #1;
    if (!member_gate_ready || member_ready) begin
      fail($sformatf("%s: timeline ready %b and member ready %b in the shared cycle", kind.name(),
                     member_gate_ready, member_ready));
    end
    @(negedge clk);
    member_gate_valid = 1'b0;
    #1;
    if (!member_ready) fail($sformatf("%s: member not taken in the next cycle", kind.name()));
    @(negedge clk);
    member_valid = 1'b0;

    waiting = 1'b0;
    started_at = -1;
    for (int c = 0; c < 200; c++) begin
      member_ctl_started = waiting && c == started_at;
      member_ctl_ready = !waiting || member_ctl_started;
      #1;
      if (member_ctl_valid && member_ctl_sof && member_ctl_ready) begin
        sent.push_back(member_ctl_llid);
        waiting = 1'b1;
        started_at = c + 2;
      end else if (member_ctl_started) begin
        waiting = 1'b0;
      end
      @(negedge clk);
    end
    member_ctl_started = 1'b0;
    member_ctl_ready = 1'b0;
    if (sent.size() != 2 || sent[0] != wire_llid_t'(from_timeline.desc.llid) ||
        sent[1] != wire_llid_t'(from_allocator.desc.llid)) begin
      fail($sformatf("%s: GATEs to LLIDs %p, expected %0d then %0d", kind.name(), sent,
                     from_timeline.desc.llid, from_allocator.desc.llid));
    end
    #1;
    if (member_ctl_valid) fail($sformatf("%s: a GATE still offered", kind.name()));
    $display("member %s GATE waited a cycle for the timeline's and left after it", kind.name());
  endtask

  // One GATE into the third build, from the timeline or the allocator
  task automatic push_ofdma(bit from_allocator, gate_desc_t desc);
    int waited;
    @(negedge clk);
    if (from_allocator) begin
      member_valid = 1'b1;
      member = desc;
    end else begin
      member_gate_valid = 1'b1;
      member_gate = desc;
    end
    waited = 0;
    #1;
    while (!(from_allocator ? member_ready : member_gate_ready)) begin
      @(negedge clk);
      #1;
      if (++waited > 20) fail("blocked pair: a push into a queue with room waited");
    end
    @(negedge clk);
    member_valid = 1'b0;
    member_gate_valid = 1'b0;
  endtask

  // In the OFDMA build the timeline holds a dynamic GATE for the full
  // immediate queue and the allocator a poll for the full small queue. The
  // small queue's head turns late first and is held. No cancel is out and the
  // move queue is empty, so it moves at once although the immediate queue is
  // blocked too. The immediate head turns late later and moves the same way.
  // Each cancel shows in the cycle after its head turns late and each move
  // two cycles after that, nothing is dropped, and both waiting GATEs go in.
  task automatic test_blocked_pair();
    item_t dynamics[$];
    item_t polls[$];
    item_t dynamic_waiting;
    item_t poll_waiting;
    item_t expected;
    longint poll_late;
    longint dynamic_late;
    longint late_at;
    bit timeline_taken;
    bit allocator_taken;
    int moves;
    int waited;

    for (int i = 0; i < 8; i++) dynamics.push_back(new_gate(GRANT_DYNAMIC, i == 0 ? 60 : 3000));
    for (int i = 0; i < 4; i++) polls.push_back(new_gate(GRANT_POLL, i == 0 ? 30 : 3000));
    dynamic_waiting = new_gate(GRANT_DYNAMIC, 3000);
    poll_waiting = new_gate(GRANT_POLL, 3000);
    foreach (dynamics[i]) push_ofdma(1'b0, dynamics[i].desc);
    foreach (polls[i]) push_ofdma(1'b1, polls[i].desc);

    // Both pushes wait on full queues
    @(negedge clk);
    member_gate_valid = 1'b1;
    member_gate = dynamic_waiting.desc;
    ofdma_gate_waiting = 1'b1;
    member_valid = 1'b1;
    member = poll_waiting.desc;
    ofdma_member_waiting = 1'b1;
    poll_late = -1;
    dynamic_late = -1;
    timeline_taken = 1'b0;
    allocator_taken = 1'b0;
    moves = 0;
    waited = 0;
    forever begin
      #2;
      expected = moves == 0 ? polls[0] : dynamics[0];
      late_at = moves == 0 ? poll_late : dynamic_late;
      if (ofdma_late_drop) fail($sformatf("blocked pair: late drop at cycle %0d", cycle));
      if (ofdma_cancel_valid || ofdma_member_cancel_valid) begin
        if (late_at < 0 || cycle != late_at + 1 || !ofdma_member_cancel_valid ||
            ofdma_cancel.drop || ofdma_cancel.index !== expected.desc.expect_index ||
            ofdma_cancel.generation !== expected.desc.generation) begin
          fail($sformatf("blocked pair: cancel {%0d, %b} at cycle %0d", ofdma_cancel.index,
                         ofdma_cancel.drop, cycle));
        end
      end else if (late_at >= 0 && cycle == late_at + 1) begin
        fail($sformatf("blocked pair: no cancel for item %0d in the cycle after it turned late",
                       expected.id));
      end
      if (ofdma_move_valid) begin
        if (late_at < 0 || cycle != late_at + 3 ||
            ofdma_move.expect_index !== expected.desc.expect_index || !ofdma_move.moved) begin
          fail($sformatf("blocked pair: move of index %0d at cycle %0d", ofdma_move.expect_index,
                         cycle));
        end
        moves++;
      end else if (late_at >= 0 && cycle == late_at + 3) begin
        fail($sformatf("blocked pair: no move for item %0d", expected.id));
      end
      if (member_ready && (poll_late < 0 || cycle <= poll_late)) begin
        fail("blocked pair: the allocator's push went into the full small queue");
      end
      if (member_gate_ready && (dynamic_late < 0 || cycle <= dynamic_late)) begin
        fail("blocked pair: the timeline's push went into the full immediate queue");
      end
      timeline_taken = member_gate_valid && member_gate_ready;
      allocator_taken = member_valid && member_ready;
      if (poll_late < 0 && is_late(polls[0].desc, cycle)) poll_late = cycle;
      if (dynamic_late < 0 && is_late(dynamics[0].desc, cycle)) dynamic_late = cycle;
      if (moves == 2 && !member_gate_valid && !member_valid) break;
      if (++waited > 1000) fail("blocked pair: the late heads did not move");

      @(negedge clk);
      if (timeline_taken) begin
        member_gate_valid  = 1'b0;
        ofdma_gate_waiting = 1'b0;
      end
      if (allocator_taken) begin
        member_valid = 1'b0;
        ofdma_member_waiting = 1'b0;
      end
    end
    if (dynamic_late - poll_late < 50) fail("blocked pair: the poll did not turn late well ahead");

    // Nothing more leaves, because the rest is far from late
    repeat (40) begin
      @(negedge clk);
      #2;
      if (ofdma_cancel_valid || ofdma_member_cancel_valid || ofdma_move_valid || ofdma_late_drop)
      begin
        fail("blocked pair: a cancel, move or drop after both heads moved");
      end
    end
    $display("blocked pair: late poll moved %0d cycles ahead of the late immediate head",
             dynamic_late - poll_late);
  endtask

  task automatic run_seed(int seed_index);
    rng_state = SEEDS[seed_index];
    // Time is loaded while the block is in reset
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    start_cycle = cycle + 1;
    start_tq = START_TQ[seed_index];
    cfg = '0;
    cfg.olt_mac = {16'h00A0, rand32()};
    cfg.sync_tq = 8'(rand_range(1, 255));
    cfg.release_lead_tq = 20'(rand_range(100, 4000));
    for (int l = 0; l < NUM_LLIDS; l++) begin
      active_next[l] = 1'b1;
      epoch_next[l]  = epoch_t'(rand32());
    end
    random_range_next = 16'(rand32());
    gate_valid = 1'b0;
    register_valid = 1'b0;
    gate = '0;
    register_desc = '0;
    ctl_mode = READY_ALWAYS;
    move_mode = READY_ALWAYS;
    ctl_percent = 70;
    refuse_percent = 0;
    outcome_delay_random = 1'b0;
    measured_latency = -1;
    latency_id = -1;
    apply_reset(4);

    test_latency();
    test_priority();
    test_urgency();
    test_release();
    test_near_far();
    test_timed_depth();
    test_fixed_late_by_frame();
    test_late();
    test_refused();
    test_move_answer();
    test_stall_loop();
    test_late_beside_blocked();
    test_move_register_loop();
    test_stuck_move_frees();
    test_move_return();
    test_epoch();
    test_registers();
    test_random(RANDOM_CYCLES / 2);

    // Reset with traffic in flight, then go on
    ctl_mode = READY_RANDOM;
    repeat (8) submit(new_gate(GRANT_DYNAMIC, 2000));
    submit(new_register());
    run(25);
    apply_reset(3);
    test_random(RANDOM_CYCLES / 2);
    $display(
        "after seed %0d: %0d GATEs, %0d REGISTERs, %0d moves, %0d drops (%0d fixed late, %0d other late) and %0d refused starts in all",
        seed_index, gate_frames, register_frames, moves_seen, drops_seen, fixed_drops_seen,
        late_drops_seen, refusals_seen);
  endtask

  initial begin
    cycle = 0;
    start_cycle = 0;
    next_id = 0;
    next_start = 1;
    next_index = 0;
    start_tq = START_TQ[0];
    now = time_at(0);
    ctl_ready = 1'b0;
    move_ready = 1'b0;
    gate_waiting = 1'b0;
    cancel_refused = 1'b0;
    answer_refuse_percent = 0;
    timeline_model = 1'b0;
    move_state = MOVE_IDLE;
    cancel_last = 1'b0;
    frame_read = 1'b0;
    store_busy = 1'b0;
    refuse_next_move = 1'b0;
    timeline_bubbles = 0;
    drop_wait = 0;
    return_timer = 0;
    returns = 0;
    returned = 1'b0;
    gap_watch = 1'b0;
    gap_cycles = 0;
    gate_valid = 1'b0;
    register_valid = 1'b0;
    predicted = 1'b0;
    frame_open = 1'b0;
    start_wait = 1'b0;
    ctl_started = 1'b0;
    ctl_refused = 1'b0;
    refuse_left = 0;
    member_gate_valid = 1'b0;
    member_gate = '0;
    member_valid = 1'b0;
    member = '0;
    member_ctl_ready = 1'b0;
    member_ctl_started = 1'b0;
    ofdma_gate_waiting = 1'b0;
    ofdma_member_waiting = 1'b0;
    for (int s = 0; s < 3; s++) begin
      run_seed(s);
    end
    test_member_waits(GRANT_DYNAMIC);
    test_member_waits(GRANT_POLL);
    test_blocked_pair();
    if (moves_seen == 0 || fixed_drops_seen == 0 || late_drops_seen == 0 || register_frames == 0 ||
        refusals_seen == 0 || moves_refused == 0) begin
      fail("random traffic missed a case");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
