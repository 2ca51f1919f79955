// Unit test of mo_registration against a model of the registration rules
module registration_harness
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned     NUM_LLIDS = 256,
  parameter longint unsigned SEED      = 64'h1,
  parameter string           NAME      = "256"
) (
  input  logic clk,
  output logic done
);

  localparam int unsigned MPCP_GAP = 16;
  localparam int unsigned BUDGET_CYCLES = 4;
  localparam longint unsigned START_TQ = 64'hFFFF_B000;
  localparam int unsigned WALK_CYCLES = 4 * NUM_LLIDS;
  localparam longint LATE_SLACK = longint'(5 * NUM_LLIDS + 200);
  localparam longint CONFLICT_CYCLES = longint'(WALK_CYCLES + 600);
  localparam longint EXPIRY_MARGIN = 1000;
  localparam int unsigned SETTLE_LIMIT = 40_000;
  localparam wire_llid_t BROADCAST = 16'h7FFF;
  localparam logic [31:0] NO_TIMEOUT = 32'h4000_0000;
  localparam int REUSE_WINDOWS = 130;
  localparam int ONU_TIMEOUT_WINDOWS = 100;

  // REGISTERs held during a builder stall: two in the builder model below and
  // the REGISTER queue of registration
  localparam int BUILDER_SLOTS = 2;
  localparam int REGISTER_QUEUE_DEPTH = 4;

  // Software command to its deregistration on llid_ctrl, with the DBA ready
  localparam int COMMAND_BUDGET = 8;

  // Event pulses, counted in this order
  localparam int EV_UNREGISTERED = 0;
  localparam int EV_STALE = 1;
  localparam int EV_OUTSIDE = 2;
  localparam int EV_REFUSAL = 3;
  localparam int EV_COLLISION = 4;
  localparam int EV_DEREGISTRATION = 5;
  localparam int EV_REGISTRATION = 6;
  localparam int EV_CONFIG_ERROR = 7;
  localparam int NUM_EVENTS = 8;

  // DUT ports
  logic                               rst_n;
  time_t                              now;
  cfg_t                               cfg;
  logic                               mpcp_valid;
  mpcp_rx_t                           mpcp;
  logic                               range_valid;
  logic                               range_ready;
  range_event_t                       range_event;
  logic                               drift_valid;
  drift_alarm_t                       drift;
  logic                               ctrl_valid;
  logic                               ctrl_ready;
  llid_ctrl_t                         ctrl;
  logic                               disc_req_valid;
  logic                               disc_req_ready;
  discovery_req_t                     disc_req;
  logic                               disc_window_valid;
  discovery_window_t                  disc_window;
  logic                               ack_valid;
  logic                               ack_ready;
  grant_req_t                         ack_grant;
  logic                               disc_result_valid;
  discovery_result_t                  disc_result;
  logic                               register_valid;
  logic                               register_ready;
  register_desc_t                     register_desc;
  logic                               register_sent;
  logic              [          15:0] random_range;
  logic                               dereg_valid;
  llid_t                              dereg_llid;
  llid_t                              cal_lookup_llid;
  cal_count_t                         cal_lookup_count;
  logic              [ NUM_LLIDS-1:0] active;
  epoch_t            [ NUM_LLIDS-1:0] epoch;
  logic              [           3:0] backoff;
  logic              [      LLID_W:0] free_count;
  logic                               init_done;
  logic                               stat_valid;
  stat_event_t                        stat;
  logic              [NUM_EVENTS-1:0] event_pulse;

  mo_registration #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .now_i               (now),
    .cfg_i               (cfg),
    .mpcp_valid_i        (mpcp_valid),
    .mpcp_i              (mpcp),
    .range_valid_o       (range_valid),
    .range_ready_i       (range_ready),
    .range_o             (range_event),
    .drift_valid_i       (drift_valid),
    .drift_i             (drift),
    .llid_ctrl_valid_o   (ctrl_valid),
    .llid_ctrl_ready_i   (ctrl_ready),
    .llid_ctrl_o         (ctrl),
    .disc_req_valid_o    (disc_req_valid),
    .disc_req_ready_i    (disc_req_ready),
    .disc_req_o          (disc_req),
    .disc_window_valid_i (disc_window_valid),
    .disc_window_i       (disc_window),
    .ack_grant_valid_o   (ack_valid),
    .ack_grant_ready_i   (ack_ready),
    .ack_grant_o         (ack_grant),
    .disc_result_valid_i (disc_result_valid),
    .disc_result_i       (disc_result),
    .register_valid_o    (register_valid),
    .register_ready_i    (register_ready),
    .register_o          (register_desc),
    .register_sent_i     (register_sent),
    .disc_random_range_o (random_range),
    .dereg_cmd_valid_i   (dereg_valid),
    .dereg_cmd_llid_i    (dereg_llid),
    .cal_lookup_llid_o   (cal_lookup_llid),
    .cal_lookup_count_i  (cal_lookup_count),
    .active_o            (active),
    .epoch_o             (epoch),
    .backoff_exponent_o  (backoff),
    .free_count_o        (free_count),
    .init_done_o         (init_done),
    .stat_valid_o        (stat_valid),
    .stat_o              (stat),
    .unregistered_o      (event_pulse[EV_UNREGISTERED]),
    .stale_mpcpdu_o      (event_pulse[EV_STALE]),
    .req_outside_window_o(event_pulse[EV_OUTSIDE]),
    .register_refusal_o  (event_pulse[EV_REFUSAL]),
    .collision_o         (event_pulse[EV_COLLISION]),
    .deregistration_o    (event_pulse[EV_DEREGISTRATION]),
    .registration_o      (event_pulse[EV_REGISTRATION]),
    .config_error_o      (event_pulse[EV_CONFIG_ERROR])
  );

  // Cycle count, the DUT's now in cycles since the start
  longint clock_cycles = 0;

  always @(negedge clk) clock_cycles++;

  function automatic time_t time_of(longint cycles);
    longint unsigned total;
    time_t result;
    total = START_TQ * 5 + longint'(cycles);
    result.tq = tq_t'(total / 5);
    result.phase = phase_t'(total % 5);
    return result;
  endfunction

  bit verbose;

  function automatic void note(string what);
    if (verbose) $display("registration %s LLIDs, cycle %0d: %s", NAME, clock_cycles, what);
  endfunction

  function automatic void fail(string reason);
    $display("FAIL registration: %s LLIDs, cycle %0d: %s", NAME, clock_cycles, reason);
    $fatal(1, reason);
  endfunction

  // Random numbers, xorshift64* on a fixed seed
  longint unsigned rng_state = SEED;

  function automatic int unsigned random32();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic longint pick(longint low, longint high);
    return low + longint'(random32() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return random32() % 1000 < per_mille;
  endfunction

  // Reference model
  typedef enum int {
    M_FREE,
    M_REGISTERING,
    M_ACTIVE
  } model_state_e;

  model_state_e         m_state           [ NUM_LLIDS];
  epoch_t               m_epoch           [ NUM_LLIDS];
  mac_t                 m_mac             [ NUM_LLIDS];
  logic           [7:0] m_pending         [ NUM_LLIDS];
  bit                   m_armed           [ NUM_LLIDS];
  longint               m_timer           [ NUM_LLIDS];
  bit                   m_held            [ NUM_LLIDS];
  bit                   m_taken           [ NUM_LLIDS];
  bit                   m_window_open;
  bit                   accepted_in_window[ NUM_LLIDS];
  int                   accepts_seen      [ NUM_LLIDS];
  int                   m_exponent;
  int                   expected_events   [NUM_EVENTS];
  int                   seen_events       [NUM_EVENTS];
  int                   last_allocated;
  int                   reg_outstanding;
  int                   req_in_flight;

  // ONU side of each LLID
  bit                   onu_silent        [ NUM_LLIDS];
  longint               next_report       [ NUM_LLIDS];
  bit                   ack_granted       [ NUM_LLIDS];
  longint               last_mpcp_for     [ NUM_LLIDS];
  longint               last_cross_for    [ NUM_LLIDS];
  longint               last_cross;
  longint               last_mpcp_cycle;

  // Outputs still to come, each matched by its LLID in order
  range_event_t         expected_range    [         $];
  llid_ctrl_t           expected_ctrl     [         $];
  register_desc_t       expected_registers[         $];
  grant_req_t           expected_acks     [         $];

  // Outputs of an LLID whose outcome is free, kept to be judged afterwards
  int                   capture_llid;
  range_event_t         captured_range    [         $];
  llid_ctrl_t           captured_ctrl     [         $];
  register_desc_t       captured_registers[         $];

  // An LLID freed while a window is open, or allocated since the last window
  // closed, is held out of the pool until the window closes
  function automatic bit in_pool(int l);
    return m_state[l] == M_FREE && !m_held[l];
  endfunction

  function automatic int lowest_free();
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (in_pool(l)) return l;
    end
    return -1;
  endfunction

  function automatic int free_total();
    int total = 0;
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (in_pool(l)) total++;
    end
    return total;
  endfunction

  function automatic int held_total();
    int total = 0;
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (m_held[l]) total++;
    end
    return total;
  endfunction

  function automatic longint watchdog_cycles();
    return 5 * longint'(cfg.watchdog_timeout_tq);
  endfunction

  function automatic longint ack_cycles();
    return 5 * longint'(cfg.ack_timeout_tq);
  endfunction

  // The DUT may deregister this LLID on a timeout at any time from now on
  function automatic bit may_expire(int l, longint margin);
    if (m_state[l] == M_ACTIVE && clock_cycles - m_timer[l] >= watchdog_cycles() - margin) begin
      return 1;
    end
    if (m_state[l] == M_REGISTERING && m_armed[l] &&
        clock_cycles - m_timer[l] >= ack_cycles() - margin) begin
      return 1;
    end
    return 0;
  endfunction

  function automatic bit any_may_expire(longint margin);
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (may_expire(l, margin)) return 1;
    end
    return 0;
  endfunction

  function automatic void model_deregister(int l);
    epoch_t next;
    next = m_epoch[l] + 1'b1;
    expected_ctrl.push_back('{op: LLID_DEREGISTER, llid: llid_t'(l), epoch: next});
    expected_registers.push_back('{llid_wire: wire_llid_t'(l), destination_mac: m_mac[l],
                                 flag: REG_FLAG_DEREGISTER, pending_grants: m_pending[l],
                                 epoch: next});
    m_state[l] = M_FREE;
    m_epoch[l] = next;
    m_armed[l] = 0;
    m_held[l]  = m_window_open || m_taken[l];
    expected_events[EV_DEREGISTRATION]++;
  endfunction

  // A deregistration nobody asked for must be a timeout that has run out
  int timeouts_seen;

  function automatic bit try_timeout(int l);
    if (l < 0 || l >= NUM_LLIDS || !may_expire(l, 5)) return 0;
    timeouts_seen++;
    model_deregister(l);
    return 1;
  endfunction

  function automatic range_event_t range_of(mpcp_rx_t m, int l, epoch_t e, bit set_reference);
    range_event_t result;
    result = '0;
    result.kind = m.kind;
    result.llid = llid_t'(l);
    result.epoch = e;
    result.set_reference = set_reference;
    result.timestamp = m.timestamp;
    result.arrival = m.arrival;
    if (m.kind == MPCP_REPORT) begin
      result.bitmap  = m.bitmap;
      result.lengths = m.lengths;
    end
    return result;
  endfunction

  // Discovery windows as placed, newest first, in cycles. A window counts
  // from the cycle after it is placed, and only the two newest of those do.
  longint window_open   [3];
  longint window_close  [3];
  longint window_placed [3];
  int     windows_known;

  function automatic bit in_window(longint arrival);
    int counted = 0;
    for (int w = 0; w < windows_known; w++) begin
      if (window_placed[w] >= clock_cycles) continue;
      if (arrival >= window_open[w] && arrival < window_close[w]) return 1;
      if (++counted == 2) break;
    end
    return 0;
  endfunction

  // Calendar entries of each LLID in the active bank, as the tables hold them
  typedef enum int {
    GRANTS_BELOW,
    GRANTS_AT,
    GRANTS_ABOVE
  } grant_case_e;

  cal_count_t cal_entries [NUM_LLIDS];
  int         lookup_queue[$];
  bit         lookup_due;
  cal_count_t cal_count_next;
  int         lookups_checked;
  int         grant_cases [3];

  function automatic int grant_bound(int l);
    return int'(cal_entries[l]) * int'(cfg.release_periods) + 1;
  endfunction

  // The tables answer the LLID presented in one cycle with its count in the
  // next. In every other cycle they drive a random count, so a check that
  // takes the count in another cycle gets a wrong bound.
  always @(negedge clk) begin
    cal_count_next = cal_count_t'(random32() % (CAL_ENTRIES + 1));
    if (lookup_due) begin
      int l;
      if (lookup_queue.size() == 0) fail("calendar look-up without an allocation in the model");
      l = lookup_queue.pop_front();
      if (cal_lookup_llid !== llid_t'(l)) begin
        fail($sformatf("calendar look-up for LLID %0d, expected %0d", cal_lookup_llid, l));
      end
      cal_count_next = cal_entries[l];
      lookups_checked++;
    end
    lookup_due = rst_n === 1'b1 && u_dut.do_allocate === 1'b1;
  end

  always @(posedge clk) begin
    #1;
    cal_lookup_count = cal_count_next;
  end

  // An MPCPDU as registration sees it when it is taken
  function automatic void model_mpcp(mpcp_rx_t m, longint arrival);
    int l;
    model_state_e wanted;
    if (!init_done) return;
    l = (m.llid_wire < wire_llid_t'(NUM_LLIDS)) ? int'(m.llid_wire) : -1;
    if (l >= 0) last_mpcp_for[l] = clock_cycles;

    if (m.kind == MPCP_REGISTER_REQ && m.flags == 8'h01) begin
      if (!in_window(arrival)) begin
        expected_events[EV_OUTSIDE]++;
        return;
      end
      req_in_flight++;
      reg_outstanding++;
      l = lowest_free();
      last_allocated = l;
      if (l < 0) begin
        expected_registers.push_back('{llid_wire: BROADCAST, destination_mac: m.source_mac,
                                     flag: REG_FLAG_REFUSE, pending_grants: m.pending_grants,
                                     epoch: '0});
        expected_events[EV_REFUSAL]++;
        return;
      end
      m_state[l] = M_REGISTERING;
      m_epoch[l] = m_epoch[l] + 1'b1;
      m_taken[l] = 1;
      m_mac[l] = m.source_mac;
      m_pending[l] = m.pending_grants;
      m_armed[l] = 0;
      ack_granted[l] = 0;
      last_mpcp_for[l] = clock_cycles;
      expected_range.push_back(range_of(m, l, m_epoch[l], 1'b1));
      expected_registers.push_back('{llid_wire: wire_llid_t'(l), destination_mac: m.source_mac,
                                   flag: REG_FLAG_ACCEPT, pending_grants: m.pending_grants,
                                   epoch: m_epoch[l]});
      if (int'(m.pending_grants) < grant_bound(l)) begin
        expected_events[EV_CONFIG_ERROR]++;
        grant_cases[GRANTS_BELOW]++;
      end else if (int'(m.pending_grants) == grant_bound(l)) begin
        grant_cases[GRANTS_AT]++;
      end else begin
        grant_cases[GRANTS_ABOVE]++;
      end
      lookup_queue.push_back(l);
      return;
    end

    wanted = (m.kind == MPCP_REGISTER_ACK) ? M_REGISTERING : M_ACTIVE;
    if (l < 0 || m_state[l] != wanted) begin
      expected_events[EV_UNREGISTERED]++;
      return;
    end
    if (m.epoch != m_epoch[l]) begin
      expected_events[EV_STALE]++;
      return;
    end

    case (m.kind)
      MPCP_REPORT: begin
        expected_range.push_back(range_of(m, l, m_epoch[l], 1'b0));
        m_timer[l] = clock_cycles;
      end
      MPCP_REGISTER_ACK: begin
        if (m.flags == 8'h01) begin
          m_state[l] = M_ACTIVE;
          m_armed[l] = 0;
          m_timer[l] = clock_cycles;
          next_report[l] = clock_cycles + pick(500, 4000);
          expected_ctrl.push_back('{op: LLID_ACTIVATE, llid: llid_t'(l), epoch: m_epoch[l]});
          expected_range.push_back(range_of(m, l, m_epoch[l], 1'b0));
          expected_events[EV_REGISTRATION]++;
        end else begin
          model_deregister(l);
        end
      end
      default: begin
        model_deregister(l);
      end
    endcase
  endfunction

  function automatic void model_software(int l);
    if (!init_done || l >= NUM_LLIDS) return;
    last_cross = clock_cycles;
    last_cross_for[l] = clock_cycles;
    if (m_state[l] != M_FREE) model_deregister(l);
  endfunction

  function automatic void model_drift(int l, epoch_t e);
    if (!init_done) return;
    last_cross = clock_cycles;
    last_cross_for[l] = clock_cycles;
    if (m_state[l] != M_FREE && m_epoch[l] == e) model_deregister(l);
  endfunction

  // The builder has sent a REGISTER
  function automatic void model_register_sent(register_desc_t d);
    int l;
    if (d.flag == REG_FLAG_ACCEPT || d.flag == REG_FLAG_REFUSE) reg_outstanding--;
    if (d.flag != REG_FLAG_ACCEPT) return;
    l = int'(d.llid_wire);
    if (l == capture_llid) return;
    if (m_state[l] == M_REGISTERING && m_epoch[l] == d.epoch) begin
      expected_acks.push_back('{kind: GRANT_REG_ACK, llid: llid_t'(l), epoch: d.epoch, tag: '0,
                              bitmap: '0, force_report: '0, lengths: '0, total_bytes: '0});
      m_armed[l] = 1;
      m_timer[l] = clock_cycles;
    end
  endfunction

  // Backoff
  function automatic int unsigned expected_random_range(int exponent);
    longint unsigned shifted;
    shifted = longint'(cfg.disc_random_base_tq) << exponent;
    return (shifted > 64'hFFFF) ? 32'hFFFF : 32'(shifted);
  endfunction

  function automatic int unsigned expected_length(int exponent);
    longint unsigned total;
    total = longint'(cfg.disc_rtt_range_tq) + longint'(cfg.disc_req_length_tq) +
            longint'(expected_random_range(exponent));
    return (total > 64'hFFFF) ? 32'hFFFF : 32'(total);
  endfunction

  function automatic void model_window_result(bit collision);
    m_window_open = 0;
    for (int l = 0; l < NUM_LLIDS; l++) begin
      m_held[l] = 0;
      m_taken[l] = 0;
      accepted_in_window[l] = 0;
    end
    if (collision) begin
      expected_events[EV_COLLISION]++;
      if (m_exponent >= int'(cfg.disc_max_exponent)) m_exponent = int'(cfg.disc_max_exponent);
      else m_exponent++;
    end else if (m_exponent > 0) begin
      m_exponent--;
    end
  endfunction

  // Output matching
  function automatic bit pending_for(int l);
    foreach (expected_range[i]) if (int'(expected_range[i].llid) == l) return 1;
    foreach (expected_ctrl[i]) if (int'(expected_ctrl[i].llid) == l) return 1;
    foreach (expected_registers[i]) if (int'(expected_registers[i].llid_wire) == l) return 1;
    foreach (expected_acks[i]) if (int'(expected_acks[i].llid) == l) return 1;
    return 0;
  endfunction

  function automatic bit deregistration_expected();
    foreach (expected_ctrl[i]) if (expected_ctrl[i].op == LLID_DEREGISTER) return 1;
    return 0;
  endfunction

  function automatic string range_text(range_event_t r);
    return $sformatf(
      "{%s LLID %0d epoch %0d reference %0b timestamp %0h arrival %0h.%0d bitmap %0h}",
      r.kind.name(),
      r.llid,
      r.epoch,
      r.set_reference,
      r.timestamp,
      r.arrival.tq,
      r.arrival.phase,
      r.bitmap
    );
  endfunction

  function automatic string register_text(register_desc_t r);
    return $sformatf(
      "{LLID %0h MAC %0h flag %0h pending %0d epoch %0d}",
      r.llid_wire,
      r.destination_mac,
      r.flag,
      r.pending_grants,
      r.epoch
    );
  endfunction

  function automatic string ctrl_text(llid_ctrl_t c);
    return $sformatf("{%s LLID %0d epoch %0d}", c.op.name(), c.llid, c.epoch);
  endfunction

  function automatic void check_range(range_event_t seen);
    int index = -1;
    if (int'(seen.llid) == capture_llid) begin
      captured_range.push_back(seen);
      return;
    end
    foreach (expected_range[i]) begin
      if (expected_range[i].llid == seen.llid) begin
        index = i;
        break;
      end
    end
    if (index < 0) fail($sformatf("unexpected range event %s", range_text(seen)));
    if (expected_range[index] != seen) begin
      fail($sformatf(
           "range event %s, expected %s", range_text(seen), range_text(expected_range[index])));
    end
    expected_range.delete(index);
  endfunction

  function automatic int find_ctrl(llid_t llid);
    foreach (expected_ctrl[i]) if (expected_ctrl[i].llid == llid) return i;
    return -1;
  endfunction

  function automatic void check_ctrl(llid_ctrl_t seen);
    int index;
    if (int'(seen.llid) == capture_llid) begin
      captured_ctrl.push_back(seen);
      return;
    end
    index = find_ctrl(seen.llid);
    if (index < 0 && seen.op == LLID_DEREGISTER && try_timeout(int'(seen.llid))) begin
      index = find_ctrl(seen.llid);
    end
    if (index < 0) fail($sformatf("unexpected llid_ctrl %s", ctrl_text(seen)));
    if (expected_ctrl[index] != seen) begin
      fail($sformatf("llid_ctrl %s, expected %s", ctrl_text(seen), ctrl_text(expected_ctrl[index])
           ));
    end
    expected_ctrl.delete(index);
  endfunction

  function automatic int find_register(wire_llid_t llid);
    foreach (expected_registers[i]) if (expected_registers[i].llid_wire == llid) return i;
    return -1;
  endfunction

  function automatic int accepts_of(int l);
    return accepts_seen[l];
  endfunction

  function automatic void check_register(register_desc_t seen);
    int index;
    if (seen.flag == REG_FLAG_ACCEPT && seen.llid_wire < wire_llid_t'(NUM_LLIDS)) begin
      if (accepted_in_window[int'(seen.llid_wire)]) begin
        fail($sformatf("LLID %0d allocated twice in one discovery window", seen.llid_wire));
      end
      accepted_in_window[int'(seen.llid_wire)] = 1;
      accepts_seen[int'(seen.llid_wire)]++;
    end
    if (int'(seen.llid_wire) == capture_llid) begin
      captured_registers.push_back(seen);
      return;
    end
    index = find_register(seen.llid_wire);
    if (index < 0 && seen.flag == REG_FLAG_DEREGISTER && try_timeout(int'(seen.llid_wire))) begin
      index = find_register(seen.llid_wire);
    end
    if (index < 0) fail($sformatf("unexpected REGISTER %s", register_text(seen)));
    if (expected_registers[index] != seen) begin
      fail($sformatf(
           "REGISTER %s, expected %s", register_text(seen), register_text(expected_registers[index])
           ));
    end
    if (seen.flag != REG_FLAG_DEREGISTER) req_in_flight--;
    expected_registers.delete(index);
  endfunction

  // ONU answers to REGISTER_ACK grants
  typedef enum int {
    ONU_RANDOM,
    ONU_ACK,
    ONU_SILENT
  } onu_policy_e;

  typedef struct {
    longint   due;
    mpcp_rx_t message;
    longint   arrival;
    bit       apply;
  } mpcp_item_t;

  onu_policy_e onu_policy;
  mpcp_item_t  onu_plans  [$];

  function automatic mpcp_rx_t base_message(mpcp_kind_e kind, longint arrival);
    mpcp_rx_t m;
    m = '0;
    m.kind = kind;
    m.arrival = time_of(arrival);
    m.timestamp = tq_t'(m.arrival.tq - tq_t'(pick(0, 2500)));
    m.source_mac = {16'h02AA, random32()};
    return m;
  endfunction

  function automatic mpcp_rx_t make_report(int target, epoch_t e);
    mpcp_rx_t m;
    m = base_message(MPCP_REPORT, clock_cycles - 40);
    m.llid_wire = wire_llid_t'(target);
    m.epoch = e;
    m.bitmap = qmask_t'(random32());
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m.lengths[q] = m.bitmap[q] ? qlen_t'(random32()) : '0;
    end
    return m;
  endfunction

  function automatic mpcp_rx_t make_ack(int target, epoch_t e, bit good);
    mpcp_rx_t m;
    m = base_message(MPCP_REGISTER_ACK, clock_cycles - 40);
    m.llid_wire = wire_llid_t'(target);
    m.echo_llid = wire_llid_t'(target);
    m.epoch = e;
    m.flags = good ? 8'h01 : 8'h00;
    return m;
  endfunction

  function automatic mpcp_rx_t make_request(longint arrival, logic [7:0] pending, mac_t mac = '0);
    mpcp_rx_t m;
    m = base_message(MPCP_REGISTER_REQ, arrival);
    if (mac != '0) m.source_mac = mac;
    m.llid_wire = BROADCAST;
    m.flags = 8'h01;
    m.pending_grants = pending;
    return m;
  endfunction

  function automatic mpcp_rx_t make_leave(int target, epoch_t e);
    mpcp_rx_t m;
    m = base_message(MPCP_REGISTER_REQ, clock_cycles - 40);
    m.llid_wire = wire_llid_t'(target);
    m.flags = 8'h03;
    m.pending_grants = 8'd1;
    m.epoch = e;
    return m;
  endfunction

  function automatic void plan_answer(grant_req_t grant);
    int l;
    int choice;
    mpcp_item_t item;
    l = int'(grant.llid);
    ack_granted[l] = 1;
    if (onu_policy == ONU_SILENT) return;
    choice = (onu_policy == ONU_ACK) ? 0 : int'(random32() % 100);
    if (choice >= 87) return;
    item.due = clock_cycles + pick(20, 400);
    item.message = make_ack(l, grant.epoch, choice < 75);
    item.arrival = 0;
    item.apply = 1;
    onu_silent[l] = chance(150);
    onu_plans.push_back(item);
  endfunction

  function automatic bit planned_for(int l);
    foreach (onu_plans[i]) if (int'(onu_plans[i].message.llid_wire) == l) return 1;
    return 0;
  endfunction

  // Builder model: two REGISTERs queued and one on the wire
  register_desc_t builder_queue [    $];
  int             accepts_to    [mac_t];
  register_desc_t on_wire;
  bit             sending;
  int             send_left;
  int             builder_block;
  bit             builder_stop;
  bit             register_hold;

  function automatic bit builder_holds(int l);
    foreach (builder_queue[i]) if (int'(builder_queue[i].llid_wire) == l) return 1;
    return sending && int'(on_wire.llid_wire) == l;
  endfunction

  // Timeline and burst monitor model for discovery windows
  bit     window_pending;
  longint window_place_at;
  int     window_length;
  bit     window_active;
  bit     window_hold;
  longint window_result_at;
  int     result_delay;
  bit     collision_plan      [$];
  int     collision_per_mille;
  bit     accepted_before;
  longint last_accept;
  longint accept_period;
  int     requests_seen;
  int     results_sent;

  // Stimulus queues
  typedef struct {
    longint due;
    bit     drift;
    int     llid;
    epoch_t epoch;
    bit     apply;
  } command_item_t;

  mpcp_item_t    mpcp_queue            [$];
  command_item_t command_queue         [$];
  bit            random_traffic;
  bit            probe_after_walk;
  bit            force_range_ready;
  int            range_low_run;
  int            range_pace;
  longint        range_last_accept;

  // Software command probe
  bit            command_probe_armed;
  int            command_probe_llid;
  longint        command_probe_start;
  longint        command_probe_latency;

  // Budget probe
  bit            probe_armed;
  longint        probe_start;
  longint        probe_latency;

  function automatic void clear_model();
    lookup_queue.delete();
    lookup_due = 0;
    for (int l = 0; l < NUM_LLIDS; l++) begin
      m_state[l] = M_FREE;
      m_epoch[l] = '0;
      m_mac[l] = '0;
      m_pending[l] = '0;
      m_armed[l] = 0;
      m_timer[l] = 0;
      m_held[l] = 0;
      m_taken[l] = 0;
      accepted_in_window[l] = 0;
      accepts_seen[l] = 0;
      onu_silent[l] = 0;
      next_report[l] = 0;
      ack_granted[l] = 0;
      last_mpcp_for[l] = -CONFLICT_CYCLES;
      last_cross_for[l] = -CONFLICT_CYCLES;
    end
    for (int e = 0; e < NUM_EVENTS; e++) begin
      expected_events[e] = 0;
      seen_events[e] = 0;
    end
    m_exponent = 0;
    m_window_open = 0;
    last_allocated = -1;
    reg_outstanding = 0;
    req_in_flight = 0;
    last_cross = -CONFLICT_CYCLES;
    last_mpcp_cycle = -longint'(MPCP_GAP);
    expected_range.delete();
    expected_ctrl.delete();
    expected_registers.delete();
    expected_acks.delete();
    captured_range.delete();
    captured_ctrl.delete();
    captured_registers.delete();
    capture_llid = -1;
    onu_plans.delete();
    builder_queue.delete();
    sending = 0;
    builder_block = 0;
    builder_stop = 0;
    register_hold = 0;
    windows_known = 0;
    window_pending = 0;
    window_active = 0;
    accepted_before = 0;
    mpcp_queue.delete();
    command_queue.delete();
    probe_armed = 0;
  endfunction

  // Checks on every edge
  logic           [NUM_LLIDS-1:0] active_before;
  epoch_t         [NUM_LLIDS-1:0] epoch_before;
  bit                             request_before;
  bit                             enabled_before;
  int                             outstanding_before;
  int                             idle_due;
  logic                           range_stall;
  range_event_t                   range_held;
  logic                           ctrl_stall;
  llid_ctrl_t                     ctrl_held;
  logic                           ack_stall;
  grant_req_t                     ack_held;
  logic                           register_stall;
  register_desc_t                 register_held;
  logic                           request_stall;
  discovery_req_t                 request_held;

  function automatic void check_handshakes();
    if (range_stall && (!range_valid || range_event != range_held)) fail("range event withdrawn");
    if (ctrl_stall && (!ctrl_valid || ctrl != ctrl_held)) fail("llid_ctrl withdrawn");
    if (ack_stall && (!ack_valid || ack_grant != ack_held)) fail("REGISTER_ACK grant withdrawn");
    if (register_stall && (!register_valid || register_desc != register_held)) begin
      fail("REGISTER withdrawn");
    end
    if (request_stall && (!disc_req_valid || disc_req != request_held)) begin
      fail("discovery request withdrawn");
    end
    range_stall = range_valid && !range_ready;
    range_held = range_event;
    ctrl_stall = ctrl_valid && !ctrl_ready;
    ctrl_held = ctrl;
    ack_stall = ack_valid && !ack_ready;
    ack_held = ack_grant;
    register_stall = register_valid && !register_ready;
    register_held = register_desc;
    request_stall = disc_req_valid && !disc_req_ready;
    request_held = disc_req;
  endfunction

  function automatic void check_request();
    if (!enabled_before) fail("discovery request while discovery is disabled");
    if (window_pending || window_active) fail("discovery request while a window is in the path");
    if (outstanding_before != 0) fail("discovery request while a REGISTER is queued or unsent");
    if (accepted_before && clock_cycles - 1 - last_accept < 5 * accept_period - 4) begin
      fail($sformatf(
           "discovery request %0d cycles after the last one", clock_cycles - 1 - last_accept));
    end
    if (int'(backoff) != m_exponent) begin
      fail($sformatf("backoff exponent %0d, expected %0d", backoff, m_exponent));
    end
    if (32'(random_range) != expected_random_range(m_exponent)) begin
      fail($sformatf(
           "random range %0h, expected %0h", random_range, expected_random_range(m_exponent)));
    end
    if (32'(disc_req.length_tq) != expected_length(m_exponent)) begin
      fail($sformatf(
           "window length %0d, expected %0d", disc_req.length_tq, expected_length(m_exponent)));
    end
    requests_seen++;
  endfunction

  // A request must come once nothing holds it back
  function automatic void check_request_due();
    bit due;
    due = init_done && cfg.sched_enable && cfg.discovery_enable && !window_pending &&
          !window_active && (!accepted_before ||
          clock_cycles - last_accept >= 5 * accept_period + 5) &&
          expected_registers.size() == 0 && builder_queue.size() == 0 && !sending &&
          clock_cycles - last_mpcp_cycle > 8 && mpcp_queue.size() == 0;
    idle_due = (due && !disc_req_valid) ? idle_due + 1 : 0;
    if (idle_due > 100) fail("no discovery request although one is due");
  endfunction

  function automatic void check_vectors();
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (epoch[l] != epoch_before[l] && epoch[l] != epoch_t'(epoch_before[l] + 1'b1)) begin
        fail($sformatf("epoch of LLID %0d went from %0d to %0d", l, epoch_before[l], epoch[l]));
      end
      if (active_before[l] && !active[l] && epoch[l] == epoch_before[l]) begin
        fail($sformatf("active of LLID %0d fell without an epoch step", l));
      end
    end
    active_before = active;
    epoch_before  = epoch;
  endfunction

  function automatic void check_missed_timeouts();
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (l == capture_llid) continue;
      if (m_state[l] == M_ACTIVE && clock_cycles - m_timer[l] > watchdog_cycles() + LATE_SLACK) begin
        fail($sformatf("LLID %0d outlived its watchdog timeout", l));
      end
      if (m_state[l] == M_REGISTERING && m_armed[l] &&
          clock_cycles - m_timer[l] > ack_cycles() + LATE_SLACK) begin
        fail($sformatf("LLID %0d outlived its ACK timeout", l));
      end
    end
  endfunction

  function automatic void observe();
    if (!rst_n) begin
      if (range_valid || ctrl_valid || ack_valid || register_valid || disc_req_valid ||
          init_done || event_pulse != '0) begin
        fail("output active in reset");
      end
      range_stall = 0;
      ctrl_stall = 0;
      ack_stall = 0;
      register_stall = 0;
      request_stall = 0;
      request_before = 0;
      active_before = '0;
      epoch_before = '0;
      return;
    end
    check_handshakes();
    check_vectors();
    if (!init_done && (range_valid || ctrl_valid || ack_valid || register_valid || disc_req_valid)) begin
      fail("output valid during the table walk");
    end
    if (stat_valid) fail("registration has no per-LLID counter to update");

    if (mpcp_valid && probe_armed) probe_start = clock_cycles;
    if (range_valid && probe_armed && probe_start != 0) begin
      probe_latency = clock_cycles - probe_start;
      probe_armed   = 0;
    end
    if (range_valid && range_ready) begin
      range_last_accept = clock_cycles;
      check_range(range_event);
    end
    if (command_probe_armed && command_probe_start >= 0 && ctrl_valid &&
        ctrl.op == LLID_DEREGISTER && int'(ctrl.llid) == command_probe_llid) begin
      command_probe_latency = clock_cycles - command_probe_start;
      command_probe_armed   = 0;
    end
    if (ctrl_valid && ctrl_ready) check_ctrl(ctrl);
    if (ack_valid && ack_ready) begin
      if (int'(ack_grant.llid) == capture_llid) fail("REGISTER_ACK grant for a captured LLID");
      if (expected_acks.size() == 0 || expected_acks[0] != ack_grant) begin
        fail($sformatf(
             "REGISTER_ACK grant for LLID %0d epoch %0d unexpected", ack_grant.llid, ack_grant.epoch
             ));
      end
      void'(expected_acks.pop_front());
      plan_answer(ack_grant);
    end
    if (register_valid && register_ready) begin
      check_register(register_desc);
      builder_queue.push_back(register_desc);
    end
    if (disc_req_valid && !request_before) check_request();
    if (disc_req_valid && disc_req_ready) begin
      accepted_before = 1;
      last_accept = clock_cycles - 1;
      accept_period = longint'(cfg.disc_period_tq);
      window_pending = 1;
      window_place_at = clock_cycles + pick(3, 8);
      window_length = int'(disc_req.length_tq);
    end
    request_before = disc_req_valid;
    enabled_before = init_done && cfg.sched_enable && cfg.discovery_enable;
    // The period starts afresh once discovery is off with no window in the path
    if (!enabled_before && !disc_req_valid && !window_pending && !window_active) begin
      accepted_before = 0;
    end
    outstanding_before = reg_outstanding;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      if (event_pulse[e]) seen_events[e]++;
    end
    check_request_due();
    check_missed_timeouts();
  endfunction

  function automatic bit window_edge_allowed();
    return req_in_flight == 0 && !deregistration_expected() && !any_may_expire(EXPIRY_MARGIN);
  endfunction

  // Neighbour drives
  function automatic void drive_neighbours();
    register_sent = 0;
    disc_window_valid = 0;
    disc_result_valid = 0;
    if (!rst_n) begin
      range_ready = 0;
      ctrl_ready = 0;
      ack_ready = 0;
      disc_req_ready = 0;
      register_ready = 0;
      return;
    end

    range_ready   = force_range_ready || range_low_run >= 3 || chance(750);
    range_low_run = range_ready ? 0 : range_low_run + 1;
    if (range_pace > 0) range_ready = clock_cycles - range_last_accept >= longint'(range_pace - 1);
    ctrl_ready = force_range_ready || chance(700);
    ack_ready = chance(600);
    disc_req_ready = chance(500);

    // Builder
    if (builder_block > 0) begin
      builder_block--;
    end else if (!force_range_ready && !builder_stop && chance(3)) begin
      builder_block = int'(pick(1, 30));
    end
    if (sending) begin
      send_left--;
      if (send_left == 0) begin
        register_sent = 1;
        sending = 0;
        if (on_wire.flag == REG_FLAG_ACCEPT) begin
          accepts_to[on_wire.destination_mac] = accepts_to.exists(on_wire.destination_mac) ?
            accepts_to[on_wire.destination_mac] + 1 : 1;
        end
        model_register_sent(on_wire);
      end
    end else if (builder_queue.size() != 0 && builder_block == 0 && !builder_stop) begin
      on_wire   = builder_queue.pop_front();
      sending   = 1;
      send_left = int'(pick(16, 20));
    end
    register_ready = !register_hold && builder_queue.size() < 2 &&
      (force_range_ready || chance(850));

    // Windows, placed and closed
    // A window edge waits until the DUT has applied every allocation and
    // deregistration the model has, so both see it at the same point.
    if (window_pending && clock_cycles >= window_place_at && window_edge_allowed()) begin
      for (int w = 2; w > 0; w--) begin
        window_open[w]   = window_open[w-1];
        window_close[w]  = window_close[w-1];
        window_placed[w] = window_placed[w-1];
      end
      window_open[0]   = ((clock_cycles + pick(10, 100)) / 5) * 5;
      window_close[0]  = window_open[0] + 5 * longint'(window_length);
      window_placed[0] = clock_cycles;
      if (windows_known < 3) windows_known++;
      disc_window_valid = 1;
      disc_window.open_time = time_of(window_open[0]);
      disc_window.close_time = time_of(window_close[0]);
      window_pending = 0;
      window_active = 1;
      m_window_open = 1;
      window_result_at = clock_cycles + longint'(result_delay);
    end else if (window_active && !window_hold && clock_cycles >= window_result_at &&
                 window_edge_allowed()) begin
      disc_result_valid = 1;
      if (collision_plan.size() != 0) begin
        disc_result.collision = collision_plan.pop_front();
      end else begin
        disc_result.collision = chance(collision_per_mille);
      end
      disc_result.any_burst = disc_result.collision || chance(500);
      model_window_result(disc_result.collision);
      window_active = 0;
      results_sent++;
    end
  endfunction

  always @(posedge clk) begin
    observe();
    #1;
    now = time_of(clock_cycles);
    drive_neighbours();
  end

  // Random traffic
  function automatic bit mpcp_allowed(int l);
    return l != capture_llid && !may_expire(l, EXPIRY_MARGIN) && !pending_for(l) &&
      clock_cycles - last_cross_for[l] >= CONFLICT_CYCLES && !planned_for(l);
  endfunction

  function automatic bit request_allowed();
    return window_active && window_placed[0] < clock_cycles && !any_may_expire(EXPIRY_MARGIN) &&
      !deregistration_expected() && clock_cycles - last_cross >= CONFLICT_CYCLES;
  endfunction

  function automatic bit cross_allowed(int l);
    return l != capture_llid && req_in_flight == 0 && !pending_for(l) && !builder_holds(l) &&
      !planned_for(l) && clock_cycles - last_mpcp_for[l] >= CONFLICT_CYCLES;
  endfunction

  function automatic int find_llid(model_state_e state, bit live);
    int start;
    int l;
    start = int'(random32() % NUM_LLIDS);
    for (int i = 0; i < NUM_LLIDS; i++) begin
      l = (start + i) % NUM_LLIDS;
      if (m_state[l] == state && (!live || !onu_silent[l]) && mpcp_allowed(l)) return l;
    end
    return -1;
  endfunction

  function automatic void queue_mpcp(mpcp_rx_t m, longint arrival);
    mpcp_item_t item;
    item.due = clock_cycles;
    item.message = m;
    item.arrival = arrival;
    item.apply = 1;
    mpcp_queue.push_back(item);
  endfunction

  longint next_gap = MPCP_GAP;

  function automatic void random_mpcp();
    int choice;
    int l;
    longint arrival;
    choice = int'(random32() % 100);
    if (choice < 45) begin
      for (int i = 0; i < NUM_LLIDS; i++) begin
        l = (int'(random32() % NUM_LLIDS));
        if (m_state[l] == M_ACTIVE && !onu_silent[l] && clock_cycles >= next_report[l] &&
            mpcp_allowed(
            l
          )) begin
          queue_mpcp(make_report(l, m_epoch[l]), 0);
          next_report[l] = clock_cycles + pick(2000, 8000);
          return;
        end
        if (i > 16) break;
      end
    end else if (choice < 65) begin
      if (request_allowed()) begin
        arrival = pick(window_open[0], window_close[0] - 1);
        queue_mpcp(make_request(arrival, chance(20) ? 8'd0 : 8'(pick(1, 8))), arrival);
      end
    end else if (choice < 70) begin
      arrival = chance(500) ? window_close[0] + pick(0, 300) : window_open[0] - pick(1, 300);
      if (windows_known == 0) arrival = clock_cycles - 50;
      if (!in_window(arrival) || request_allowed()) begin
        queue_mpcp(make_request(arrival, 8'(pick(1, 8))), arrival);
      end
    end else if (choice < 76) begin
      l = find_llid(M_ACTIVE, 1);
      if (l >= 0) queue_mpcp(make_report(l, m_epoch[l] + epoch_t'(pick(1, 255))), 0);
    end else if (choice < 82) begin
      l = find_llid(M_FREE, 0);
      if (chance(300) || l < 0) l = chance(500) ? int'(BROADCAST) : NUM_LLIDS + int'(pick(0, 40));
      queue_mpcp(make_report(l, epoch_t'(random32())), 0);
    end else if (choice < 84) begin
      l = find_llid(M_ACTIVE, 1);
      if (l >= 0) queue_mpcp(make_leave(l, chance(300) ? m_epoch[l] - 1'b1 : m_epoch[l]), 0);
    end else if (choice < 86) begin
      l = find_llid(M_ACTIVE, 1);
      if (l >= 0) queue_mpcp(make_ack(l, m_epoch[l], 1'b1), 0);
    end
  endfunction

  // Software and drift alarms come between windows, so the REGISTER_REQs of
  // a window find the pool as the model has it
  function automatic void random_commands();
    command_item_t item;
    int l;
    if (window_active || window_pending) return;
    if (random32() % 10000 < 6) begin
      l = int'(random32() % 256);
      if (l >= NUM_LLIDS || cross_allowed(l)) begin
        item = '{due: clock_cycles, drift: 0, llid: l, epoch: '0, apply: 1};
        command_queue.push_back(item);
      end
    end else if (random32() % 10000 < 4) begin
      l = int'(random32() % NUM_LLIDS);
      if (cross_allowed(l)) begin
        item = '{
          due: clock_cycles,
          drift: 1,
          llid: l,
          epoch: chance(600) ? m_epoch[l] : epoch_t'(random32()),
          apply: 1
        };
        command_queue.push_back(item);
      end
    end
  endfunction

  // Stimulus drives
  function automatic void drive_stimulus();
    mpcp_item_t item;
    command_item_t command;
    mpcp_valid  = 0;
    dereg_valid = 0;
    drift_valid = 0;
    if (rst_n !== 1'b1) return;

    if (probe_after_walk && init_done) begin
      probe_after_walk = 0;
      item.due = clock_cycles;
      item.message = make_report(0, '0);
      item.arrival = 0;
      item.apply = 1;
      mpcp_queue.push_front(item);
      command_queue.push_front('{due: clock_cycles, drift: 0, llid: 0, epoch: '0, apply: 1});
    end

    if (random_traffic && mpcp_queue.size() == 0 && clock_cycles - last_mpcp_cycle >= next_gap) begin
      random_mpcp();
      next_gap = pick(MPCP_GAP, 48);
    end
    if (random_traffic && command_queue.size() == 0) random_commands();

    if (clock_cycles - last_mpcp_cycle >= longint'(MPCP_GAP)) begin
      if (onu_plans.size() != 0 && onu_plans[0].due <= clock_cycles &&
          (mpcp_queue.size() == 0 || mpcp_queue[0].due > clock_cycles + 16)) begin
        item = onu_plans.pop_front();
      end else if (mpcp_queue.size() != 0 && mpcp_queue[0].due <= clock_cycles) begin
        item = mpcp_queue.pop_front();
      end else begin
        item.due = -1;
      end
      if (item.due >= 0) begin
        mpcp_valid = 1;
        mpcp = item.message;
        last_mpcp_cycle = clock_cycles;
        if (item.apply) model_mpcp(item.message, item.arrival);
      end
    end

    for (int n = 0; n < 2; n++) begin
      if (command_queue.size() != 0 && command_queue[0].due <= clock_cycles) begin
        command = command_queue[0];
        if (command.drift && !drift_valid) begin
          void'(command_queue.pop_front());
          drift_valid = 1;
          drift = '{llid: llid_t'(command.llid), epoch: command.epoch};
          if (command.apply) model_drift(command.llid, command.epoch);
        end else if (!command.drift && !dereg_valid) begin
          void'(command_queue.pop_front());
          dereg_valid = 1;
          dereg_llid  = llid_t'(command.llid);
          if (command_probe_armed && command.llid == command_probe_llid) begin
            command_probe_start = clock_cycles;
          end
          if (command.apply) model_software(command.llid);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    #2;
    drive_stimulus();
  end

  // Sequencing helpers, all acting three time units after an edge
  task automatic next_cycle();
    @(posedge clk);
    #3;
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  function automatic bit settled();
    return mpcp_queue.size() == 0 && command_queue.size() == 0 && onu_plans.size() == 0 &&
           expected_range.size() == 0 && expected_ctrl.size() == 0 &&
           expected_registers.size() == 0 && expected_acks.size() == 0 &&
           builder_queue.size() == 0 && !sending && !range_valid && !ctrl_valid &&
           !ack_valid && !register_valid && !window_pending;
  endfunction

  task automatic wait_settled(string where);
    int unsigned calm = 0;
    int unsigned cycles = 0;
    while (calm < 60) begin
      next_cycle();
      calm = settled() ? calm + 1 : 0;
      cycles++;
      if (cycles > SETTLE_LIMIT) begin
        fail($sformatf(
             "%s: outputs still outstanding (range %0d, ctrl %0d, REGISTER %0d, ACK %0d)",
             where,
             expected_range.size(),
             expected_ctrl.size(),
             expected_registers.size(),
             expected_acks.size()
             ));
      end
    end
  endtask

  // State and counters against the model, skipping LLIDs a timeout may be taking
  task automatic check_state(string where);
    bit timeouts_open;
    timeouts_open = any_may_expire(5);
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (may_expire(l, 5) || l == capture_llid) continue;
      if (active[l] != (m_state[l] == M_ACTIVE)) begin
        fail($sformatf(
             "%s: LLID %0d active %0b, model state %s", where, l, active[l], m_state[l].name()));
      end
      if (epoch[l] != m_epoch[l]) begin
        fail($sformatf("%s: LLID %0d epoch %0d, expected %0d", where, l, epoch[l], m_epoch[l]));
      end
    end
    if (!timeouts_open) begin
      if (int'(free_count) != free_total()) begin
        fail($sformatf("%s: free count %0d, expected %0d", where, free_count, free_total()));
      end
      for (int e = 0; e < NUM_EVENTS; e++) begin
        if (seen_events[e] != expected_events[e]) begin
          fail($sformatf(
               "%s: event %0d pulsed %0d times, expected %0d",
               where,
               e,
               seen_events[e],
               expected_events[e]
               ));
        end
      end
    end
    if (int'(backoff) != m_exponent) begin
      fail($sformatf("%s: backoff exponent %0d, expected %0d", where, backoff, m_exponent));
    end
  endtask

  task automatic settle_and_check(string where);
    wait_settled(where);
    check_state(where);
  endtask

  task automatic send_mpcp(mpcp_rx_t m, longint arrival, bit apply = 1);
    mpcp_item_t item;
    item.due = clock_cycles;
    item.message = m;
    item.arrival = arrival;
    item.apply = apply;
    mpcp_queue.push_back(item);
    while (mpcp_queue.size() != 0) next_cycle();
  endtask

  task automatic send_command(int l, bit apply = 1);
    command_queue.push_back('{due: clock_cycles, drift: 0, llid: l, epoch: '0, apply: apply});
    while (command_queue.size() != 0) next_cycle();
  endtask

  task automatic send_drift(int l, epoch_t e, bit apply = 1);
    command_queue.push_back('{due: clock_cycles, drift: 1, llid: l, epoch: e, apply: apply});
    while (command_queue.size() != 0) next_cycle();
  endtask

  task automatic open_window();
    int unsigned cycles = 0;
    window_hold = 1;
    while (!window_active) begin
      next_cycle();
      if (++cycles > SETTLE_LIMIT) fail("no discovery window placed");
    end
  endtask

  task automatic close_window(bit collision);
    int results;
    results = results_sent;
    collision_plan.push_back(collision);
    window_hold = 0;
    while (results_sent == results) next_cycle();
  endtask

  function automatic longint window_arrival();
    return pick(window_open[0], window_close[0] - 1);
  endfunction

  // Registers one ONU in the open window and returns its LLID
  task automatic register_onu(output int l, input bit answer = 1, input logic [7:0] pending = 8'd2,
                              input mac_t mac = '0);
    int unsigned cycles = 0;
    longint arrival;
    if (lowest_free() < 0 && held_total() != 0) begin
      release_held();
      open_window();
    end
    arrival = window_arrival();
    send_mpcp(make_request(arrival, pending, mac), arrival);
    l = last_allocated;
    if (l < 0) fail("register_onu: the pool is empty");
    while (!ack_granted[l]) begin
      next_cycle();
      if (++cycles > SETTLE_LIMIT) fail($sformatf("no REGISTER_ACK grant for LLID %0d", l));
    end
    if (answer) begin
      send_mpcp(make_ack(l, m_epoch[l], 1'b1), 0);
      wait_settled("register_onu");
      if (m_state[l] != M_ACTIVE || !active[l])
        fail($sformatf("LLID %0d did not become active", l));
    end
  endtask

  // Closes a window so that every held LLID goes back to the pool
  task automatic release_held();
    if (held_total() == 0) return;
    if (!window_active) open_window();
    close_window(1'b0);
    settle_and_check("held LLIDs back in the pool");
    if (held_total() != 0) fail("LLIDs still held after a window closed");
  endtask

  task automatic deregister_all();
    for (int l = 0; l < NUM_LLIDS; l++) begin
      if (m_state[l] != M_FREE)
        command_queue.push_back('{due: clock_cycles, drift: 0, llid: l, epoch: '0, apply: 1});
    end
    settle_and_check("deregister all");
    release_held();
    if (free_count != (LLID_W + 1)'(NUM_LLIDS)) fail("LLIDs left after deregistering all");
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    random_traffic = 0;
    wait_cycles(3);
    clear_model();
    rst_n = 1'b1;
  endtask

  task automatic set_discovery(bit enable, int unsigned period, int unsigned rtt_range,
                               int unsigned base, int unsigned max_exponent);
    cfg.discovery_enable = enable;
    cfg.disc_period_tq = period;
    cfg.disc_rtt_range_tq = 16'(rtt_range);
    cfg.disc_random_base_tq = 16'(base);
    cfg.disc_max_exponent = 4'(max_exponent);
  endtask

  // Tests

  // Inputs in the walk are ignored, one in its first cycle after is taken
  task automatic test_walk();
    int unregistered;
    note("test_walk");
    rst_n = 1'b0;
    wait_cycles(2);
    clear_model();
    rst_n = 1'b1;
    probe_after_walk = 1;
    next_cycle();
    if (init_done) fail("walk finished at once");
    command_queue.push_back('{due: clock_cycles, drift: 0, llid: 1, epoch: '0, apply: 1});
    command_queue.push_back('{due: clock_cycles, drift: 1, llid: 0, epoch: '0, apply: 1});
    if (NUM_LLIDS > 2 * MPCP_GAP) send_mpcp(make_report(0, '0), 0);
    while (!init_done) next_cycle();
    unregistered = expected_events[EV_UNREGISTERED];
    settle_and_check("walk");
    if (unregistered != 1) fail("REPORT in the first cycle after the walk was not taken");
  endtask

  // Backoff up to the maximum and down to zero, with saturated ranges
  task automatic test_backoff();
    int unsigned requests;
    note("test_backoff");
    set_discovery(1, 100, 16'h7000, 16'h0900, 6);
    cfg.disc_req_length_tq = 16'd20;
    requests = requests_seen;
    for (int i = 0; i < 8; i++) collision_plan.push_back(1'b1);
    for (int i = 0; i < 8; i++) collision_plan.push_back(1'b0);
    collision_plan.push_back(1'b1);
    collision_plan.push_back(1'b0);
    collision_plan.push_back(1'b1);
    collision_plan.push_back(1'b1);
    window_hold = 0;
    while (collision_plan.size() != 0) next_cycle();
    while (window_active || window_pending) next_cycle();
    set_discovery(0, 100, 100, 16, 4);
    settle_and_check("backoff");
    if (m_exponent != 2) fail("backoff sequence did not end at exponent 2");
    if (requests_seen - requests < 20) fail("too few discovery requests in the backoff test");
  endtask

  // One ONU through the handshake, the REPORT budget and the MPCPDU checks
  task automatic test_handshake();
    int l;
    int other;
    note("test_handshake");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    register_onu(l);

    force_range_ready = 1;
    wait_cycles(20);
    probe_armed = 1;
    probe_start = 0;
    send_mpcp(make_report(l, m_epoch[l]), 0);
    wait_settled("budget");
    force_range_ready = 0;
    if (probe_armed) fail("no range event for the budget REPORT");
    $display("registration %s LLIDs: REPORT to range event in %0d cycles (budget %0d)", NAME,
             probe_latency, BUDGET_CYCLES);
    if (probe_latency > BUDGET_CYCLES) fail("REPORT to range event over budget");

    send_mpcp(make_report(l, m_epoch[l] + 1'b1), 0);
    send_mpcp(make_report((l + 1) % NUM_LLIDS, '0), 0);
    send_mpcp(make_report(int'(BROADCAST), '0), 0);
    send_mpcp(make_report(NUM_LLIDS, '0), 0);
    send_mpcp(make_ack(l, m_epoch[l], 1'b1), 0);
    send_mpcp(make_leave(l, m_epoch[l] - 1'b1), 0);
    register_onu(other, 0);
    send_mpcp(make_report(other, m_epoch[other]), 0);
    send_mpcp(make_leave(other, m_epoch[other]), 0);
    send_mpcp(make_ack(other, m_epoch[other] + 1'b1, 1'b1), 0);
    send_mpcp(make_ack(other, m_epoch[other], 1'b1), 0);
    settle_and_check("MPCPDU checks");
    send_mpcp(make_leave(l, m_epoch[l]), 0);
    send_mpcp(make_report(l, m_epoch[l] - 1'b1), 0);
    settle_and_check("ONU deregistration");
    deregister_all();
  endtask

  // The declared pending grants below, at and above the bound of
  // entries x release periods + 1. The LLID is registered in every case.
  typedef struct {
    int entries;
    int periods;
    int pending;
  } grant_trial_t;

  task automatic test_pending_grants();
    grant_trial_t trials[$];
    logic [8:0] periods_before;
    note("test_pending_grants");
    periods_before = cfg.release_periods;
    trials = '{
        '{entries: 0, periods: 3, pending: 0},
        '{entries: 0, periods: 3, pending: 1},
        '{entries: 2, periods: 3, pending: 6},
        '{entries: 2, periods: 3, pending: 7},
        '{entries: 2, periods: 3, pending: 8},
        '{entries: 32, periods: 7, pending: 224},
        '{entries: 32, periods: 7, pending: 225},
        '{entries: 32, periods: 7, pending: 226},
        '{entries: 32, periods: 256, pending: 255},
        '{entries: 1, periods: 1, pending: 2}
    };
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    foreach (trials[t]) begin
      int expected_llid;
      int l;
      int errors;
      if (lowest_free() < 0) begin
        deregister_all();
        open_window();
      end
      expected_llid = lowest_free();
      cfg.release_periods = 9'(trials[t].periods);
      cal_entries[expected_llid] = cal_count_t'(trials[t].entries);
      errors = expected_events[EV_CONFIG_ERROR];
      register_onu(l, 1, 8'(trials[t].pending));
      settle_and_check("pending-grant check");
      if (l != expected_llid) fail($sformatf("pending-grant trial %0d took LLID %0d", t, l));
      if ((expected_events[EV_CONFIG_ERROR] != errors) !=
          (trials[t].pending < trials[t].entries * trials[t].periods + 1)) begin
        fail($sformatf("pending-grant trial %0d: wrong configuration error", t));
      end
    end
    cfg.release_periods = periods_before;
    deregister_all();
  endtask

  // The open time is inside a window, the close time is not, and the last
  // placed window still counts after a new one
  task automatic test_window_edges();
    longint open;
    longint close;
    note("test_window_edges");
    set_discovery(1, 200, 10, 4, 4);
    onu_policy = ONU_ACK;
    open_window();
    close_window(1'b0);
    open_window();
    close_window(1'b0);
    open_window();
    if (window_close[1] >= window_open[0]) fail("window edges: windows overlap");
    next_cycle();
    open  = window_open[0];
    close = window_close[0];
    send_mpcp(make_request(open, 8'd1), open);
    send_mpcp(make_request(close, 8'd1), close);
    send_mpcp(make_request(close - 1, 8'd1), close - 1);
    send_mpcp(make_request(open - 1, 8'd1), open - 1);
    settle_and_check("window edges");
    close_window(1'b0);
    open_window();
    send_mpcp(make_request(open + 7, 8'd1), open + 7);
    send_mpcp(make_request(window_open[0] + 3, 8'd1), window_open[0] + 3);
    send_mpcp(make_request(window_close[0] + 3, 8'd1), window_close[0] + 3);
    settle_and_check("last placed window");
    onu_policy = ONU_SILENT;
    deregister_all();
  endtask

  // Counterexample 3 of the registration model. A REGISTER is held in the
  // builder past the next window's due time. The next window is asked for
  // only once it has gone, so the waiting ONU, which would answer any window,
  // never gets a second accept. The ACK timeout starts when it has gone.
  task automatic reg_window_waits_for_register();
    int l;
    int requests;
    int unsigned cycles;
    longint arrival;
    longint sent_at;
    mac_t mac;
    note("reg_window_waits_for_register");
    set_discovery(1, 40, 100, 16, 4);
    cfg.ack_timeout_tq = 100;
    open_window();
    builder_stop = 1;
    mac = {16'h02BB, random32()};
    arrival = window_arrival();
    send_mpcp(make_request(arrival, 8'd3, mac), arrival);
    l = last_allocated;
    close_window(1'b0);
    requests = requests_seen;
    for (int c = 0; c < 3000; c++) begin
      next_cycle();
      if (window_active && window_placed[0] < clock_cycles && !accepts_to.exists(mac)) begin
        arrival = window_arrival();
        send_mpcp(make_request(arrival, 8'd3, mac), arrival);
        break;
      end
    end
    if (requests_seen != requests) fail("discovery window asked for while a REGISTER was unsent");
    if (epoch[l] != m_epoch[l] || m_state[l] != M_REGISTERING) begin
      fail("ACK timeout started before the REGISTER was sent");
    end
    builder_stop = 0;
    cycles = 0;
    while (!m_armed[l]) next_cycle();
    sent_at = m_timer[l];
    while (requests_seen == requests || m_state[l] != M_FREE) begin
      next_cycle();
      if (++cycles > SETTLE_LIMIT) fail("no window or no ACK timeout after the REGISTER went out");
    end
    if (clock_cycles - sent_at < ack_cycles()) fail("ACK timeout before its time");
    cfg.ack_timeout_tq = NO_TIMEOUT;
    settle_and_check("reg_window_waits_for_register");
    if (accepts_to[mac] != 1) fail("reg_window_waits_for_register: ONU got a second accept");
    $display("registration %s LLIDs: reg_window_waits_for_register passed", NAME);
  endtask

  // Counterexample 1. The deregistering REGISTER is lost, so the ONU still
  // acts on its old pair. Nothing it sends on that pair is taken, and after
  // its own GATE timeout it registers again through a later window.
  task automatic reg_lost_deregister_recovers();
    int l;
    int again;
    epoch_t old_epoch;
    mac_t mac;
    note("reg_lost_deregister_recovers");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    mac = {16'h02CC, random32()};
    register_onu(l, 1, 8'd2, mac);
    old_epoch = m_epoch[l];
    send_command(l);
    settle_and_check("deregistration lost on the fiber");
    for (int i = 0; i < 3; i++) begin
      send_mpcp(make_report(l, old_epoch), 0);
      send_mpcp(make_ack(l, old_epoch, 1'b1), 0);
    end
    settle_and_check("old pair after the lost deregistration");
    if (active[l] || epoch[l] == old_epoch) fail("old pair still live after deregistration");
    close_window(1'b0);
    open_window();
    register_onu(again, 1, 8'd2, mac);
    if (again == l && m_epoch[again] == old_epoch) fail("old pair handed out again");
    if (m_state[again] != M_ACTIVE) fail("ONU did not register again");
    deregister_all();
    $display("registration %s LLIDs: reg_lost_deregister_recovers passed", NAME);
  endtask

  // Counterexample 2. ONU A holds (0, e) with its deregistering REGISTER
  // lost. ONU B registers on LLID 0 in every later window and leaves it in
  // mid-window by a nack or a software command, then asks again in the same
  // window and must get another LLID, which it leaves too. The pair (0, e)
  // comes back only at the 128th allocation of LLID 0, at least 127 periods
  // after A lost it, and A's GATE timeout (100 periods here) has fired by then.
  task automatic reg_epoch_reuse_spacing();
    int l;
    int again;
    int first_reuse;
    int zero_accepts;
    longint lost_at;
    longint reuse_at;
    longint period_cycles;
    longint onu_timeout_cycles;
    epoch_t held;
    mac_t onu_b;
    note("reg_epoch_reuse_spacing");
    set_discovery(1, 40, 100, 16, 4);
    period_cycles = 5 * longint'(cfg.disc_period_tq);
    onu_timeout_cycles = longint'(ONU_TIMEOUT_WINDOWS) * period_cycles;
    open_window();
    register_onu(l);
    if (l != 0) fail("reg_epoch_reuse_spacing: LLID 0 not free");
    held = m_epoch[0];
    send_command(0);
    lost_at = clock_cycles;
    settle_and_check("pair held by ONU A");
    if (!m_held[0]) fail("reg_epoch_reuse_spacing: LLID 0 not held after it was freed");
    onu_b = {16'h02DD, random32()};
    first_reuse = -1;
    reuse_at = -1;
    for (int w = 1; w <= REUSE_WINDOWS; w++) begin
      close_window(1'b0);
      open_window();
      zero_accepts = accepts_of(0);
      register_onu(l, 0, 8'd2, onu_b);
      if (l != 0) fail($sformatf("reg_epoch_reuse_spacing: window %0d gave LLID %0d", w, l));
      if (m_epoch[0] == held && first_reuse < 0) begin
        first_reuse = w;
        reuse_at = clock_cycles;
      end
      if (m_epoch[0] == held && clock_cycles - lost_at < onu_timeout_cycles) begin
        fail($sformatf("pair (0, %0d) handed to ONU B while ONU A still holds it", held));
      end
      if (w % 2 == 0) begin
        send_mpcp(make_ack(0, m_epoch[0], 1'b0), 0);
      end else begin
        send_command(0);
      end
      settle_and_check("LLID 0 left in mid-window");

      // B asks again in the window that freed LLID 0
      register_onu(again, 0, 8'd2, onu_b);
      if (again == 0) begin
        fail($sformatf("reg_epoch_reuse_spacing: LLID 0 reallocated in window %0d", w));
      end
      send_command(again);
      settle_and_check("second LLID left in mid-window");
      zero_accepts = accepts_of(0) - zero_accepts;
      if (zero_accepts != 1) begin
        fail($sformatf(
             "reg_epoch_reuse_spacing: LLID 0 accepted %0d times in window %0d", zero_accepts, w));
      end
    end
    if (first_reuse < 128) begin
      fail($sformatf("pair (0, %0d) came back after %0d windows", held, first_reuse));
    end
    if (reuse_at - lost_at < 127 * (period_cycles - 4)) begin
      fail($sformatf(
           "pair (0, %0d) came back %0d cycles after it was lost", held, reuse_at - lost_at));
    end
    deregister_all();
    $display(
      "registration %s LLIDs: reg_epoch_reuse_spacing passed (pair back after %0d windows, %0d cycles)",
      NAME, first_reuse, reuse_at - lost_at);
  endtask

  // A REGISTER_REQ that arrived in a window but is taken after the window has
  // closed allocates for the next window. We free such LLIDs between windows,
  // by a nack and by a software command, and they must stay out of the pool
  // until the next window closes. Discovery is turned off across each gap so
  // that no new window opens there and holds them for the other reason.
  task automatic reg_taken_after_close();
    int nacked;
    int commanded;
    int next;
    int back;
    note("reg_taken_after_close");
    if (int'(free_count) != NUM_LLIDS) fail("reg_taken_after_close: pool not full at the start");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    cfg.discovery_enable = 0;
    close_window(1'b0);

    // Nack in the gap
    register_onu(nacked, 0);
    if (nacked != 0) fail($sformatf("reg_taken_after_close: first request got LLID %0d", nacked));
    send_mpcp(make_ack(nacked, m_epoch[nacked], 1'b0), 0);
    wait_settled("nack after the close");

    // Software command in the same gap
    register_onu(commanded);
    if (commanded != 1) begin
      fail($sformatf("reg_taken_after_close: LLID %0d after the nack, expected 1", commanded));
    end
    send_command(commanded);
    settle_and_check("LLIDs freed after the close");
    if (int'(free_count) != NUM_LLIDS - 2) fail("reg_taken_after_close: freed LLIDs not held");

    // Neither comes back in the next window
    cfg.discovery_enable = 1;
    open_window();
    register_onu(next);
    if (next != 2) begin
      fail($sformatf("reg_taken_after_close: next window gave LLID %0d, expected 2", next));
    end
    cfg.discovery_enable = 0;
    close_window(1'b0);
    settle_and_check("next window closed");

    // Released by that close
    register_onu(back, 0);
    if (back != 0) fail($sformatf("reg_taken_after_close: LLID %0d after the release", back));
    cfg.discovery_enable = 1;
    deregister_all();
    $display("registration %s LLIDs: reg_taken_after_close passed", NAME);
  endtask

  // The watchdog takes a silent LLID within one walk of its timeout
  task automatic test_watchdog_timing();
    int l;
    longint elapsed;
    int unsigned cycles = 0;
    note("test_watchdog_timing");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    register_onu(l);
    force_range_ready = 1;
    cfg.watchdog_timeout_tq = 200;
    while (m_state[l] != M_FREE) begin
      next_cycle();
      if (++cycles > SETTLE_LIMIT) fail("watchdog never took the silent LLID");
    end
    elapsed = clock_cycles - m_timer[l];
    if (elapsed < watchdog_cycles() || elapsed > watchdog_cycles() + WALK_CYCLES + 30) begin
      fail($sformatf("watchdog took the LLID %0d cycles after its last MPCPDU", elapsed));
    end
    force_range_ready = 0;
    cfg.watchdog_timeout_tq = NO_TIMEOUT;
    settle_and_check("watchdog timing");
  endtask

  // ACK, nack, no answer and a zero pending-grant count
  task automatic test_acks();
    int good;
    int refused;
    int silent;
    int zero;
    int timeouts;
    note("test_acks");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    register_onu(good);
    register_onu(refused, 0);
    send_mpcp(make_ack(refused, m_epoch[refused], 1'b0), 0);
    send_mpcp(make_ack(refused, m_epoch[refused] - 1'b1, 1'b1), 0);
    settle_and_check("nack");
    cfg.ack_timeout_tq = 200;
    timeouts = timeouts_seen;
    register_onu(silent, 0);
    while (m_state[silent] != M_FREE) next_cycle();
    if (timeouts_seen != timeouts + 1) fail("ACK timeout was not taken as one");
    send_mpcp(make_ack(silent, m_epoch[silent] - 1'b1, 1'b1), 0);
    settle_and_check("ACK timeout");
    cfg.ack_timeout_tq = NO_TIMEOUT;
    register_onu(zero, 1, 8'd0);
    settle_and_check("pending grants");
    deregister_all();
  endtask

  // Every LLID taken, then two more requests are refused
  task automatic test_pool();
    int l;
    longint arrival;
    note("test_pool");
    set_discovery(1, 40, 2000, 16, 4);
    onu_policy = ONU_ACK;
    release_held();
    open_window();
    for (int i = 0; i < NUM_LLIDS + 2; i++) begin
      arrival = window_arrival();
      send_mpcp(make_request(arrival, 8'(pick(1, 8))), arrival);
      wait_cycles(int'(pick(8, 24)));
    end
    settle_and_check("pool exhausted");
    if (free_count != '0) fail("pool not empty");
    if (expected_events[EV_REFUSAL] != 2)
      fail($sformatf("%0d refusals, expected 2", expected_events[EV_REFUSAL]));
    for (int i = 0; i < NUM_LLIDS; i++) begin
      l = int'(random32() % NUM_LLIDS);
      command_queue.push_back('{due: clock_cycles, drift: 0, llid: l, epoch: '0, apply: 1});
    end
    settle_and_check("random software deregistrations");
    onu_policy = ONU_SILENT;
    deregister_all();
  endtask

  // Software deregistration in the cycle of a good REGISTER_ACK
  task automatic test_ack_meets_software(int offset, output bit ack_first);
    int l;
    int registrations;
    int deregistrations;
    int unregistered;
    epoch_t e;
    note("test_ack_meets_software");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    register_onu(l, 0);
    e = m_epoch[l];
    registrations = seen_events[EV_REGISTRATION];
    deregistrations = seen_events[EV_DEREGISTRATION];
    unregistered = seen_events[EV_UNREGISTERED];
    capture_llid = l;
    while (clock_cycles - last_mpcp_cycle < MPCP_GAP + 2) next_cycle();
    mpcp_queue.push_back('{due: clock_cycles + 6, message: make_ack(l, e, 1'b1), arrival: 0,
                         apply: 0});
    command_queue.push_back('{due: clock_cycles + 6 + offset, drift: 0, llid: l, epoch: '0,
                            apply: 0});
    wait_cycles(WALK_CYCLES + 200);
    wait_settled("ACK meets software");

    // Either order, and exactly one deregistration
    ack_first = captured_ctrl.size() == 2;
    if (captured_register_count(REG_FLAG_DEREGISTER) != 1 || captured_registers.size() != 1) begin
      fail("ACK meets software: not exactly one deregistering REGISTER");
    end
    if (captured_registers[0] != register_desc_t
'{
        llid_wire: wire_llid_t'(l),
        destination_mac: m_mac[l],
        flag: REG_FLAG_DEREGISTER,
        pending_grants: m_pending[l],
        epoch: e + 1'b1
      }
      ) begin
      fail($sformatf("ACK meets software: REGISTER %p", captured_registers[0]));
    end
    if (ack_first) begin
      if (captured_ctrl[0] != llid_ctrl_t
'{op: LLID_ACTIVATE, llid: llid_t'(l), epoch: e}
        || captured_ctrl[1] != llid_ctrl_t
'{op: LLID_DEREGISTER, llid: llid_t'(l), epoch: e + 1'b1}
        || captured_range.size() != 1 || seen_events[EV_REGISTRATION] != registrations + 1 ||
          seen_events[EV_UNREGISTERED] != unregistered) begin
        fail("ACK meets software: ACK applied first, but the outputs disagree");
      end
      expected_events[EV_REGISTRATION]++;
    end else begin
      if (captured_ctrl.size() != 1 || captured_ctrl[0] != llid_ctrl_t
'{op: LLID_DEREGISTER, llid: llid_t'(l), epoch: e + 1'b1}
        || captured_range.size() != 0 || seen_events[EV_REGISTRATION] != registrations ||
          seen_events[EV_UNREGISTERED] != unregistered + 1) begin
        fail("ACK meets software: command applied first, but the outputs disagree");
      end
      expected_events[EV_UNREGISTERED]++;
    end
    if (seen_events[EV_DEREGISTRATION] != deregistrations + 1) begin
      fail("ACK meets software: not exactly one deregistration event");
    end
    expected_events[EV_DEREGISTRATION]++;
    m_state[l]   = M_FREE;
    m_held[l]    = m_window_open || m_taken[l];
    m_epoch[l]   = e + 1'b1;
    m_armed[l]   = 0;
    capture_llid = -1;
    captured_range.delete();
    captured_ctrl.delete();
    captured_registers.delete();
    check_state("ACK meets software");
  endtask

  function automatic int captured_register_count(register_flag_e flag);
    int count = 0;
    foreach (captured_registers[i]) if (captured_registers[i].flag == flag) count++;
    return count;
  endfunction

  // Software deregistration around the cycle the watchdog takes the LLID
  task automatic test_watchdog_meets_software(int offset);
    int l;
    epoch_t e;
    int deregistrations;
    note("test_watchdog_meets_software");
    set_discovery(1, 40, 100, 16, 4);
    cfg.watchdog_timeout_tq = 60;
    open_window();
    register_onu(l);
    e = m_epoch[l];
    deregistrations = expected_events[EV_DEREGISTRATION];
    while (clock_cycles < m_timer[l] + watchdog_cycles() + offset) next_cycle();
    send_command(l);
    wait_cycles(WALK_CYCLES + 100);
    settle_and_check("watchdog meets software");
    if (m_state[l] != M_FREE || m_epoch[l] != e + 1'b1 ||
        expected_events[EV_DEREGISTRATION] != deregistrations + 1) begin
      fail("watchdog meets software: not exactly one deregistration");
    end
    cfg.watchdog_timeout_tq = NO_TIMEOUT;
  endtask

  // A REPORT around the watchdog check of its LLID: either it refreshes the
  // LLID, which then stays, or the LLID has expired and it is unregistered
  task automatic test_report_meets_watchdog(int offset);
    int l;
    int unregistered;
    int deregistrations;
    epoch_t e;
    longint sent_at;
    note("test_report_meets_watchdog");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    register_onu(l);
    e = m_epoch[l];
    unregistered = seen_events[EV_UNREGISTERED];
    deregistrations = seen_events[EV_DEREGISTRATION];
    capture_llid = l;
    cfg.watchdog_timeout_tq = 60;
    while (clock_cycles < m_timer[l] + watchdog_cycles() + offset) next_cycle();
    if (clock_cycles - last_mpcp_cycle < MPCP_GAP) fail("REPORT meets watchdog: MPCPDU gap");
    send_mpcp(make_report(l, e), 0, 0);
    sent_at = clock_cycles;
    wait_cycles(200);
    cfg.watchdog_timeout_tq = NO_TIMEOUT;
    wait_settled("REPORT meets watchdog");
    if (captured_range.size() == 1) begin
      if (captured_range[0].kind != MPCP_REPORT || captured_range[0].epoch != e ||
          captured_ctrl.size() != 0 || captured_registers.size() != 0 ||
          seen_events[EV_UNREGISTERED] != unregistered) begin
        fail("REPORT meets watchdog: REPORT taken, but the LLID did not stay");
      end
      m_timer[l] = sent_at;
      note($sformatf("REPORT meets watchdog, offset %0d: REPORT taken", offset));
    end else begin
      note($sformatf("REPORT meets watchdog, offset %0d: LLID expired first", offset));
      if (captured_range.size() != 0 || captured_ctrl.size() != 1 || captured_ctrl[0] != llid_ctrl_t
'{op: LLID_DEREGISTER, llid: llid_t'(l), epoch: e + 1'b1}
        || captured_registers.size() != 1 || seen_events[EV_UNREGISTERED] != unregistered + 1 ||
          seen_events[EV_DEREGISTRATION] != deregistrations + 1) begin
        fail("REPORT meets watchdog: LLID expired, but the REPORT was not dropped");
      end
      expected_events[EV_UNREGISTERED]++;
      expected_events[EV_DEREGISTRATION]++;
      m_state[l] = M_FREE;
      m_held[l]  = m_window_open || m_taken[l];
      m_epoch[l] = e + 1'b1;
    end
    capture_llid = -1;
    captured_range.delete();
    captured_ctrl.delete();
    captured_registers.delete();
    check_state("REPORT meets watchdog");
    deregister_all();
  endtask

  // An ONU's deregistering REGISTER_REQ and a second cause in one cycle. If
  // the request is taken second it is dropped as unregistered.
  task automatic meet_leave(bit drift_alarm);
    int l;
    int unregistered;
    int deregistrations;
    epoch_t e;
    note("meet_leave");
    register_onu(l);
    e = m_epoch[l];
    unregistered = seen_events[EV_UNREGISTERED];
    deregistrations = seen_events[EV_DEREGISTRATION];
    capture_llid = l;
    while (clock_cycles - last_mpcp_cycle < MPCP_GAP + 2) next_cycle();
    mpcp_queue.push_back('{due: clock_cycles + 1, message: make_leave(l, e), arrival: 0,
                         apply: 0});
    command_queue.push_back('{due: clock_cycles + 1, drift: drift_alarm, llid: l, epoch: e,
                            apply: 0});
    wait_cycles(WALK_CYCLES + 200);
    wait_settled("second cause and ONU request");
    if (captured_ctrl.size() != 1 || captured_registers.size() != 1 ||
        captured_ctrl[0] != llid_ctrl_t
'{op: LLID_DEREGISTER, llid: llid_t'(l), epoch: e + 1'b1}
      || captured_registers[0].flag != REG_FLAG_DEREGISTER || captured_registers[0].epoch !=
        e + 1'b1 || captured_range.size() != 0 || seen_events[EV_DEREGISTRATION] !=
        deregistrations + 1 || seen_events[EV_UNREGISTERED] - unregistered > 1) begin
      fail("second cause and ONU request: not exactly one deregistration");
    end
    expected_events[EV_UNREGISTERED] += seen_events[EV_UNREGISTERED] - unregistered;
    expected_events[EV_DEREGISTRATION]++;
    m_state[l]   = M_FREE;
    m_held[l]    = m_window_open || m_taken[l];
    m_epoch[l]   = e + 1'b1;
    capture_llid = -1;
    captured_ctrl.delete();
    captured_registers.delete();
    captured_range.delete();
    check_state("second cause and ONU request");
  endtask

  // A software command is served within a few cycles wherever the walk is
  task automatic test_command_latency();
    int l;
    int unsigned cycles;
    longint worst = 0;
    note("test_command_latency");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    for (int trial = 0; trial < 6; trial++) begin
      register_onu(l);
      force_range_ready = 1;
      wait_cycles(int'(pick(0, WALK_CYCLES)));
      command_probe_llid  = l;
      command_probe_start = -1;
      command_probe_armed = 1;
      send_command(l);
      cycles = 0;
      while (command_probe_armed) begin
        next_cycle();
        if (++cycles > SETTLE_LIMIT) fail("software command never deregistered its LLID");
      end
      force_range_ready = 0;
      if (command_probe_latency > COMMAND_BUDGET) begin
        fail($sformatf(
             "software command took %0d cycles (budget %0d)", command_probe_latency, COMMAND_BUDGET
             ));
      end
      if (command_probe_latency > worst) worst = command_probe_latency;
      settle_and_check("software command latency");
    end
    $display("registration %s LLIDs: software command to deregistration in at most %0d cycles",
             NAME, worst);
  endtask

  // The command lands before, in and after the cycle the ACK is applied, so
  // both orders of the interface document come up
  task automatic test_ack_sweep();
    bit ack_first;
    int ack_orders = 0;
    int command_orders = 0;
    for (int offset = -4; offset <= 2; offset++) begin
      test_ack_meets_software(offset, ack_first);
      if (ack_first) ack_orders++;
      else command_orders++;
    end
    if (ack_orders == 0 || command_orders == 0) begin
      fail($sformatf(
           "ACK meets software: %0d ACK-first and %0d command-first outcomes",
           ack_orders,
           command_orders
           ));
    end
  endtask

  // The builder stops while REGISTER_REQs and REPORTs alternate at the full
  // MPCPDU rate and ranging takes one event every 16 cycles. The REPORTs keep
  // flowing, REGISTERs fill the builder and the REGISTER queue, and every
  // REGISTER_REQ after that is refused without a frame and counted. A
  // software deregistration is still served at once, and its REGISTER goes
  // out when the builder resumes.
  task automatic test_register_stall();
    int l;
    int slots = 0;
    int refused = 0;
    int unsigned cycles = 0;
    longint arrival;
    note("test_register_stall");
    set_discovery(1, 40, 2000, 16, 4);
    onu_policy = ONU_SILENT;
    open_window();
    register_onu(l);
    while (builder_queue.size() != 0 || sending) next_cycle();
    builder_stop = 1;
    range_pace   = MPCP_GAP;

    for (int i = 0; i < 2 * (BUILDER_SLOTS + REGISTER_QUEUE_DEPTH); i++) begin
      arrival = window_arrival();
      if (slots < BUILDER_SLOTS + REGISTER_QUEUE_DEPTH) begin
        send_mpcp(make_request(arrival, 8'd2), arrival);
        slots++;
      end else begin
        send_mpcp(make_request(arrival, 8'd2), arrival, 0);
        expected_events[EV_REFUSAL]++;
        refused++;
      end
      send_mpcp(make_report(l, m_epoch[l]), 0);
    end
    wait_cycles(3 * MPCP_GAP);
    if (expected_range.size() != 0) begin
      fail($sformatf("REGISTER stall: %0d range events held back", expected_range.size()));
    end
    if (seen_events[EV_REFUSAL] != expected_events[EV_REFUSAL]) begin
      fail($sformatf(
           "REGISTER stall: %0d refusals, expected %0d",
           seen_events[EV_REFUSAL],
           expected_events[EV_REFUSAL]
           ));
    end

    force_range_ready   = 1;
    command_probe_llid  = l;
    command_probe_start = -1;
    command_probe_armed = 1;
    send_command(l);
    while (command_probe_armed) begin
      next_cycle();
      if (++cycles > SETTLE_LIMIT) fail("REGISTER stall: software command never served");
    end
    force_range_ready = 0;
    if (command_probe_latency > COMMAND_BUDGET) begin
      fail($sformatf("REGISTER stall: software command took %0d cycles", command_probe_latency));
    end
    if (find_register(wire_llid_t'(l)) < 0) fail("REGISTER stall: no deregistering REGISTER owed");

    builder_stop = 0;
    range_pace   = 0;
    settle_and_check("REGISTER stall");
    $display("registration %s LLIDs: REGISTER stall held %0d REGISTERs and refused %0d requests",
             NAME, slots, refused);
    close_window(1'b0);
    deregister_all();
  endtask

  // A REGISTER_REQ reaches the head in the first cycle the REGISTER queue has
  // room again, with two deregistering REGISTERs still owed. Its REGISTER must
  // come after both of them.
  task automatic reg_request_meets_owed();
    int first;
    int second;
    int unsigned cycles = 0;
    longint arrival;
    register_flag_e order[$];
    note("reg_request_meets_owed");
    set_discovery(1, 40, 2000, 16, 4);
    onu_policy = ONU_SILENT;
    open_window();
    register_onu(first);
    register_onu(second);
    force_range_ready = 1;
    register_hold = 1;

    // REGISTER queue filled, then the two deregistrations owed behind it
    for (int i = 0; i < REGISTER_QUEUE_DEPTH; i++) begin
      arrival = window_arrival();
      send_mpcp(make_request(arrival, 8'd2), arrival);
    end
    send_command(first);
    send_command(second);
    wait_cycles(2 * MPCP_GAP);
    if (deregistration_expected()) begin
      fail("request meets owed: deregistration waited for the builder");
    end
    if (!register_valid) fail("request meets owed: no REGISTER waiting for the builder");

    // The builder takes one REGISTER in the cycle the request arrives
    arrival = window_arrival();
    queue_mpcp(make_request(arrival, 8'd2), arrival);
    register_hold = 0;
    while (order.size() < REGISTER_QUEUE_DEPTH + 3) begin
      next_cycle();
      if (register_valid && register_ready) begin
        if (order.size() == 0 && !mpcp_valid) fail("request meets owed: request and room apart");
        order.push_back(register_desc.flag);
      end
      if (++cycles > SETTLE_LIMIT) fail("request meets owed: REGISTERs never went out");
    end
    if (order[REGISTER_QUEUE_DEPTH] != REG_FLAG_DEREGISTER ||
        order[REGISTER_QUEUE_DEPTH+1] != REG_FLAG_DEREGISTER ||
        order[REGISTER_QUEUE_DEPTH+2] == REG_FLAG_DEREGISTER) begin
      fail("request meets owed: its REGISTER did not follow the owed ones");
    end
    force_range_ready = 0;
    settle_and_check("request meets owed REGISTERs");
    close_window(1'b0);
    deregister_all();
  endtask

  // A REGISTER_REQ arrives with the REGISTER and range queues both full. The
  // builder then takes one REGISTER and ranging resumes some cycles later.
  // The slot is free before the request can be picked, so it takes an LLID.
  task automatic reg_slot_frees_before_pick();
    int refusals;
    int unsigned cycles = 0;
    longint arrival;
    note("reg_slot_frees_before_pick");
    set_discovery(1, 40, 2000, 16, 4);
    onu_policy = ONU_SILENT;
    release_held();
    open_window();
    force_range_ready = 1;
    register_hold = 1;
    range_pace = 1 << 30;

    // Four allocations fill both queues
    for (int i = 0; i < REGISTER_QUEUE_DEPTH; i++) begin
      arrival = window_arrival();
      send_mpcp(make_request(arrival, 8'd2), arrival);
    end
    wait_cycles(2 * MPCP_GAP);
    if (!range_valid || !register_valid) fail("slot before pick: queues not filled");
    refusals = seen_events[EV_REFUSAL];
    arrival = window_arrival();
    send_mpcp(make_request(arrival, 8'd2), arrival);
    wait_cycles(2 * MPCP_GAP);

    // One REGISTER leaves, then ranging takes events again
    register_hold = 0;
    do begin
      next_cycle();
      if (++cycles > SETTLE_LIMIT) fail("slot before pick: the builder took no REGISTER");
    end while (!(register_valid && register_ready));
    register_hold = 1;
    wait_cycles(2 * MPCP_GAP);
    range_pace = 0;
    wait_cycles(4 * MPCP_GAP);
    if (seen_events[EV_REFUSAL] != refusals) begin
      fail("slot before pick: REGISTER_REQ refused with a REGISTER slot free before its pick");
    end
    register_hold = 0;
    force_range_ready = 0;
    settle_and_check("REGISTER slot free before the pick");
    $display("registration %s LLIDs: REGISTER_REQ served by a slot freed before its pick", NAME);
    close_window(1'b0);
    deregister_all();
  endtask

  // Watchdog walk bound with one MPCPDU every 16 cycles, as the specification
  // works it out: the largest T with T <= 4 N + 4 + 2 (floor(T / 16) + 1),
  // less the 2 cycles from the walk's read to the earliest expiry
  function automatic longint flood_walk_bound();
    longint walk = 4 * NUM_LLIDS + 4;
    longint next;
    forever begin
      next = 4 * NUM_LLIDS + 4 + 2 * (walk / 16 + 1);
      if (next <= walk) break;
      walk = next;
    end
    return walk - 2;
  endfunction

  // Every LLID but one sends REPORTs in turn, one every 16 cycles, while the
  // silent one runs into its watchdog timeout. Its deregistration must reach
  // llid_ctrl within the timeout and the walk bound, plus 3 cycles from the
  // REPORT on the port to its decision, 1 from the deregistration's decision
  // to llid_ctrl and 1 for sampling here.
  task automatic reg_watchdog_under_flood();
    int silent;
    int next;
    int unsigned cycles = 0;
    longint arrival;
    longint found;
    longint beyond;
    note("reg_watchdog_under_flood");
    set_discovery(1, 40, 2000, 16, 4);
    onu_policy = ONU_ACK;
    release_held();
    open_window();
    for (int i = 0; i < NUM_LLIDS; i++) begin
      arrival = window_arrival();
      send_mpcp(make_request(arrival, 8'd255), arrival);
      wait_cycles(MPCP_GAP);
    end
    settle_and_check("flood: every LLID registered");
    if (free_count != '0) fail("flood: LLIDs left in the pool");
    onu_policy = ONU_SILENT;
    force_range_ready = 1;
    silent = NUM_LLIDS / 2;

    // One REPORT from every LLID, then the timeout, then the flood
    for (int l = 0; l < NUM_LLIDS; l++) send_mpcp(make_report(l, m_epoch[l]), 0);
    cfg.watchdog_timeout_tq = 2000;
    next = 0;
    found = -1;
    while (found < 0) begin
      if (next == silent) next = (next + 1) % NUM_LLIDS;
      queue_mpcp(make_report(next, m_epoch[next]), 0);
      next = (next + 1) % NUM_LLIDS;
      while (mpcp_queue.size() != 0 && found < 0) begin
        next_cycle();
        if (ctrl_valid && ctrl.op == LLID_DEREGISTER && int'(ctrl.llid) == silent) begin
          found = clock_cycles;
        end
        if (++cycles > 4 * SETTLE_LIMIT) fail("flood: the silent LLID never timed out");
      end
    end
    beyond = found - m_timer[silent] - watchdog_cycles();
    while (m_state[silent] != M_FREE) next_cycle();
    cfg.watchdog_timeout_tq = NO_TIMEOUT;
    $display("registration %s LLIDs: silent LLID among REPORTs every %0d cycles deregistered %0d cycles after its timeout from its last REPORT on the port (bound %0d plus 5)",
             NAME, MPCP_GAP, beyond, flood_walk_bound());
    if (beyond > flood_walk_bound() + 5) begin
      fail($sformatf("flood: watchdog took %0d cycles beyond the timeout, bound %0d plus 5", beyond,
                     flood_walk_bound()));
    end
    force_range_ready = 0;
    settle_and_check("watchdog under a REPORT flood");
    deregister_all();
  endtask

  // Two causes for one LLID in one cycle
  task automatic test_two_causes();
    int l;
    note("test_two_causes");
    set_discovery(1, 40, 100, 16, 4);
    open_window();

    // Software and a drift alarm: the second finds the LLID free
    register_onu(l);
    command_queue.push_back('{due: clock_cycles + 1, drift: 0, llid: l, epoch: '0, apply: 1});
    command_queue.push_back('{due: clock_cycles + 1, drift: 1, llid: l, epoch: m_epoch[l],
                            apply: 1});
    settle_and_check("software and drift");

    // Software or a drift alarm and the ONU's deregistering REGISTER_REQ, in
    // either order
    meet_leave(0);
    meet_leave(1);
    deregister_all();
  endtask

  // Drift alarms for the current epoch, an old one and a free LLID
  task automatic test_drift();
    int l;
    note("test_drift");
    set_discovery(1, 40, 100, 16, 4);
    open_window();
    register_onu(l);
    send_drift(l, m_epoch[l] - 1'b1);
    settle_and_check("stale drift alarm");
    send_drift(l, m_epoch[l]);
    settle_and_check("drift alarm");
    send_drift(l, m_epoch[l]);
    send_drift((l + 1) % NUM_LLIDS, m_epoch[(l+1)%NUM_LLIDS]);
    settle_and_check("drift alarm on a free LLID");
  endtask

  task automatic run_random(int unsigned cycles, bit reset_inside);
    int unsigned reset_at;
    note("run_random");
    set_discovery(1, 3000, 300, 32, 5);
    cfg.disc_req_length_tq = 16'd20;
    cfg.watchdog_timeout_tq = 4000;
    cfg.ack_timeout_tq = 1000;
    collision_per_mille = 300;
    result_delay = 3000;
    window_hold = 0;
    onu_policy = ONU_RANDOM;
    random_traffic = 1;
    reset_at = reset_inside ? cycles / 2 + 32'(pick(0, 5000)) : cycles + 1;
    for (int unsigned c = 0; c < cycles; c++) begin
      next_cycle();
      if (c == reset_at) begin
        reset_dut();
        while (!init_done) next_cycle();
        check_state("after reset");
        if (free_count != (LLID_W + 1)'(NUM_LLIDS) || active != '0 || epoch != '0) begin
          fail("state left after reset");
        end
        random_traffic = 1;
      end
    end
    random_traffic = 0;
    onu_policy = ONU_SILENT;
    cfg.discovery_enable = 0;
    wait_settled("random traffic");
    deregister_all();
    cfg.watchdog_timeout_tq = NO_TIMEOUT;
    cfg.ack_timeout_tq = NO_TIMEOUT;
  endtask

  initial begin
    done = 0;
    verbose = $test$plusargs("verbose");
    rst_n = 1'b1;
    now = time_of(0);
    cfg = '0;
    cfg.sched_enable = 1'b1;
    cfg.watchdog_timeout_tq = NO_TIMEOUT;
    cfg.ack_timeout_tq = NO_TIMEOUT;
    cfg.disc_req_length_tq = 16'd20;
    mpcp_valid = 0;
    mpcp = '0;
    drift_valid = 0;
    drift = '0;
    dereg_valid = 0;
    dereg_llid = '0;
    range_ready = 0;
    ctrl_ready = 0;
    ack_ready = 0;
    disc_req_ready = 0;
    register_ready = 0;
    register_sent = 0;
    disc_window_valid = 0;
    disc_window = '0;
    disc_result_valid = 0;
    disc_result = '0;
    random_traffic = 0;
    probe_after_walk = 0;
    force_range_ready = 0;
    range_low_run = 0;
    range_pace = 0;
    range_last_accept = 0;
    command_probe_armed = 0;
    onu_policy = ONU_SILENT;
    collision_per_mille = 0;
    result_delay = 200;
    window_hold = 1;
    requests_seen = 0;
    results_sent = 0;
    timeouts_seen = 0;
    cfg.release_periods = 9'(pick(1, 3));
    for (int l = 0; l < NUM_LLIDS; l++) begin
      cal_entries[l] = chance(400) ? '0 : cal_count_t'(pick(1, 3));
    end
    cal_lookup_count = '0;
    cal_count_next = '0;
    lookups_checked = 0;
    grant_cases = '{default: 0};
    clear_model();
    #2;
    rst_n = 1'b0;
    next_cycle();

    test_walk();
    test_backoff();
    test_handshake();
    test_pending_grants();
    test_window_edges();
    test_acks();
    reg_window_waits_for_register();
    test_watchdog_timing();
    test_pool();
    test_command_latency();
    test_ack_sweep();
    if (NUM_LLIDS <= 16) begin
      for (int offset = -8; offset <= int'(WALK_CYCLES) + 12; offset++) begin
        test_watchdog_meets_software(offset);
      end
    end else begin
      for (int trial = 0; trial < 6; trial++) begin
        test_watchdog_meets_software(int'(pick(-20, WALK_CYCLES + 40)));
      end
    end
    if (NUM_LLIDS <= 16) begin
      for (int offset = -8; offset <= int'(WALK_CYCLES) + 8; offset++) begin
        test_report_meets_watchdog(offset);
      end
    end else begin
      for (int trial = 0; trial < 6; trial++) begin
        test_report_meets_watchdog(int'(pick(-20, WALK_CYCLES + 20)));
      end
    end
    test_two_causes();
    test_drift();
    test_register_stall();
    reg_request_meets_owed();
    reg_slot_frees_before_pick();
    reg_watchdog_under_flood();
    reg_lost_deregister_recovers();
    reg_epoch_reuse_spacing();
    deregister_all();
    reg_taken_after_close();
    run_random(120_000, 1);
    run_random(120_000, 0);
    check_state("end");
    $display("registration %s LLIDs: %0d calendar look-ups, pending grants %0d below, %0d at, %0d above the bound",
             NAME, lookups_checked, grant_cases[GRANTS_BELOW], grant_cases[GRANTS_AT],
             grant_cases[GRANTS_ABOVE]);
    if (lookups_checked == 0 || grant_cases[GRANTS_BELOW] == 0 || grant_cases[GRANTS_AT] == 0 ||
        grant_cases[GRANTS_ABOVE] == 0) begin
      fail("the pending-grant check missed a case");
    end
    if (lookup_queue.size() != 0) fail("allocations without a calendar look-up");
    $display(
      "registration %s LLIDs, since the last reset: %0d registrations, %0d deregistrations (%0d timeouts), %0d refusals, %0d outside a window, %0d unregistered, %0d stale, %0d collisions",
      NAME, seen_events[EV_REGISTRATION], seen_events[EV_DEREGISTRATION], timeouts_seen,
      seen_events[EV_REFUSAL], seen_events[EV_OUTSIDE], seen_events[EV_UNREGISTERED],
      seen_events[EV_STALE], seen_events[EV_COLLISION]);
    done = 1;
  end

endmodule

module tb_registration;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic done_large;
  logic done_small;

  always #5 clk = ~clk;

  registration_harness #(
    .NUM_LLIDS(256),
    .SEED     (64'h5EED_0000_0000_0001),
    .NAME     ("256")
  ) u_large (
    .clk (clk),
    .done(done_large)
  );

  registration_harness #(
    .NUM_LLIDS(5),
    .SEED     (64'h5EED_0000_0000_0002),
    .NAME     ("5")
  ) u_small (
    .clk (clk),
    .done(done_small)
  );

  initial begin
    fork
      wait (done_large === 1'b1 && done_small === 1'b1);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("FAIL registration: cycle watchdog expired");
        $fatal(1, "cycle watchdog");
      end
    join_any
    $display("PASS registration");
    $finish;
  end

endmodule
