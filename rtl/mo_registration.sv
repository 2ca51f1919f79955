// Registration: LLID states and epochs, the registration handshake, the
// watchdog and every deregistration. Decoded MPCPDUs, REGISTER sent pulses
// and drift alarms wait in their own queues, and a walk over the LLIDs finds
// timeouts and software commands. One arbiter applies at most one of these a
// cycle to the state flops, so causes that meet on one LLID are taken one
// after another and only the first finds the LLID registered.
module mo_registration
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  time_t                             now_i,
  input  cfg_t                              cfg_i,
  // from parser
  input  logic                              mpcp_valid_i,
  input  mpcp_rx_t                          mpcp_i,
  // to ranging
  output logic                              range_valid_o,
  input  logic                              range_ready_i,
  output range_event_t                      range_o,
  // from ranging
  input  logic                              drift_valid_i,
  input  drift_alarm_t                      drift_i,
  // to DBA
  output logic                              llid_ctrl_valid_o,
  input  logic                              llid_ctrl_ready_i,
  output llid_ctrl_t                        llid_ctrl_o,
  // discovery windows and REGISTER_ACK grants to timeline
  output logic                              disc_req_valid_o,
  input  logic                              disc_req_ready_i,
  output discovery_req_t                    disc_req_o,
  input  logic                              disc_window_valid_i,
  input  discovery_window_t                 disc_window_i,
  output logic                              ack_grant_valid_o,
  input  logic                              ack_grant_ready_i,
  output grant_req_t                        ack_grant_o,
  // from burst monitor
  input  logic                              disc_result_valid_i,
  input  discovery_result_t                 disc_result_i,
  // REGISTER frames to GATE builder
  output logic                              register_valid_o,
  input  logic                              register_ready_i,
  output register_desc_t                    register_o,
  input  logic                              register_sent_i,
  output logic              [         15:0] disc_random_range_o,
  // software deregistration
  input  logic                              dereg_cmd_valid_i,
  input  llid_t                             dereg_cmd_llid_i,
  // LLID state for every unit
  output logic              [NUM_LLIDS-1:0] active_o,
  output epoch_t            [NUM_LLIDS-1:0] epoch_o,
  // status and events
  output logic              [          3:0] backoff_exponent_o,
  output logic              [     LLID_W:0] free_count_o,
  output logic                              init_done_o,
  output logic                              stat_valid_o,
  output stat_event_t                       stat_o,
  output logic                              unregistered_o,
  output logic                              stale_mpcpdu_o,
  output logic                              req_outside_window_o,
  output logic                              register_refusal_o,
  output logic                              collision_o,
  output logic                              deregistration_o,
  output logic                              registration_o,
  output logic                              config_error_o
);

  `include "mo_assert.svh"

  localparam int unsigned MPCP_DEPTH = 4;
  localparam int unsigned DRIFT_DEPTH = 4;
  localparam int unsigned OUTPUT_DEPTH = 4;
  localparam int unsigned SENT_DEPTH = 4;
  localparam int unsigned MIN_MPCP_GAP = 16;
  localparam int unsigned TABLE_W = 128;
  localparam int unsigned MPCP_COUNT_W = $clog2(MPCP_DEPTH + 1);
  localparam int unsigned OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned SENT_COUNT_W = $clog2(SENT_DEPTH + 1);
  localparam int unsigned DRIFT_COUNT_W = $clog2(DRIFT_DEPTH + 1);
  localparam wire_llid_t LLID_LIMIT = WIRE_LLID_W'(NUM_LLIDS);

  // The fixed-grant term of the pending-grant check needs the calendar, which
  // this unit does not see, so only the one dynamic or poll grant is checked
  localparam logic [7:0] MIN_PENDING_GRANTS = 8'd1;

  `MO_STATIC_ASSERT(NUM_LLIDS >= 1 && NUM_LLIDS <= MAX_LLIDS,
                    "mo_registration: NUM_LLIDS must be 1 to MAX_LLIDS")

  typedef enum logic [1:0] {
    LLID_FREE        = 2'd0,
    LLID_REGISTERING = 2'd1,
    LLID_ACTIVE      = 2'd2
  } llid_state_e;

  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_MPCP,
    SOURCE_SENT,
    SOURCE_DRIFT,
    SOURCE_WALK
  } source_e;

  typedef enum logic [1:0] {
    WALK_READ,
    WALK_ELAPSED,
    WALK_COMPARE,
    WALK_REQUEST
  } walk_step_e;

  typedef enum logic [1:0] {
    EMIT_ACCEPT,
    EMIT_REFUSE,
    EMIT_DEREGISTER
  } emit_kind_e;

  typedef struct packed {
    logic     in_window;
    mpcp_rx_t message;
  } mpcp_entry_t;

  typedef struct packed {
    logic [TABLE_W-MAC_W-8-1:0] reserved;
    logic [7:0]                 pending_grants;
    mac_t                       mac;
  } table_word_t;

  typedef struct packed {
    logic   accept;
    llid_t  llid;
    epoch_t epoch;
  } sent_entry_t;

  typedef struct packed {
    emit_kind_e kind;
    llid_t      llid;
    epoch_t     epoch;
    mac_t       mac;
    logic [7:0] pending_grants;
  } emit_t;

  // Chosen action, driven by the arbiter below
  source_e source;
  llid_t   selected_llid;
  logic    llid_write;
  logic    time_write;
  logic    emit_valid_q;

  // Reset walk over both tables
  logic  init_done_q;
  llid_t init_llid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_llid_q <= '0;
    end else if (!init_done_q) begin
      init_llid_q <= init_llid_q + 1'b1;
      if (init_llid_q == llid_t'(NUM_LLIDS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // Per-LLID state
  llid_state_e [NUM_LLIDS-1:0] state_q;
  epoch_t      [NUM_LLIDS-1:0] epoch_q;
  logic        [NUM_LLIDS-1:0] active_q;
  logic        [NUM_LLIDS-1:0] armed_q;

  // Look-ups see every table widened to MAX_LLIDS, so an 8-bit index is
  // always in range whatever NUM_LLIDS is
  llid_state_e [MAX_LLIDS-1:0] state_wide;
  epoch_t      [MAX_LLIDS-1:0] epoch_wide;
  logic        [MAX_LLIDS-1:0] armed_wide;

  always_comb begin
    state_wide = {MAX_LLIDS{LLID_FREE}};
    epoch_wide = '0;
    armed_wide = '0;
    state_wide[NUM_LLIDS-1:0] = state_q;
    epoch_wide[NUM_LLIDS-1:0] = epoch_q;
    armed_wide[NUM_LLIDS-1:0] = armed_q;
  end

  // Decoded MPCPDUs
  // A REGISTER_REQ is checked against the windows on its way in, so a window
  // placed while it waits here cannot push its own window out.
  logic                           mpcp_push;
  logic                           mpcp_push_ready;
  logic                           mpcp_head_valid;
  logic                           mpcp_pop;
  logic                           in_window;
  mpcp_entry_t                    mpcp_push_data;
  mpcp_entry_t                    mpcp_head;
  logic        [MPCP_COUNT_W-1:0] mpcp_count;

  assign mpcp_push = mpcp_valid_i && init_done_q;
  assign mpcp_push_data.in_window = in_window;
  assign mpcp_push_data.message = mpcp_i;

  mo_fifo #(
    .WIDTH($bits(mpcp_entry_t)),
    .DEPTH(MPCP_DEPTH)
  ) u_mpcp_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(mpcp_push),
    .push_ready_o(mpcp_push_ready),
    .push_data_i (mpcp_push_data),
    .pop_valid_o (mpcp_head_valid),
    .pop_ready_i (mpcp_pop),
    .pop_data_o  (mpcp_head),
    .count_o     (mpcp_count)
  );

  // Software commands
  // A command only leaves a request bit on its LLID, and the walk serves it
  // on its next visit. Back-to-back commands can then never overflow, and a
  // bit is cleared as soon as its LLID is free, so it never outlives the
  // registration it was meant for.
  logic                 command_push;
  logic [NUM_LLIDS-1:0] command_q;
  logic [MAX_LLIDS-1:0] command_wide;
  logic [NUM_LLIDS-1:0] free_next;

  assign command_push = dereg_cmd_valid_i && init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        command_q[l] <= (command_q[l] || (command_push && dereg_cmd_llid_i == llid_t'(l))) &&
                        !free_next[l];
      end
    end
  end

  always_comb begin
    command_wide = '0;
    command_wide[NUM_LLIDS-1:0] = command_q;
  end

  // Drift alarms
  logic                             drift_push;
  logic                             drift_push_ready;
  logic                             drift_head_valid;
  logic                             drift_pop;
  drift_alarm_t                     drift_head;
  logic         [DRIFT_COUNT_W-1:0] drift_count;

  assign drift_push = drift_valid_i && init_done_q;

  mo_fifo #(
    .WIDTH($bits(drift_alarm_t)),
    .DEPTH(DRIFT_DEPTH)
  ) u_drift_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(drift_push),
    .push_ready_o(drift_push_ready),
    .push_data_i (drift_i),
    .pop_valid_o (drift_head_valid),
    .pop_ready_i (drift_pop),
    .pop_data_o  (drift_head),
    .count_o     (drift_count)
  );

  // REGISTERs handed to the builder, in the order it sends them
  logic                           sent_push;
  logic                           sent_push_ready;
  logic                           sent_head_valid;
  logic                           sent_pop;
  sent_entry_t                    sent_push_data;
  sent_entry_t                    sent_head;
  logic        [SENT_COUNT_W-1:0] sent_count;
  logic        [SENT_COUNT_W-1:0] sent_pending_q;

  mo_fifo #(
    .WIDTH($bits(sent_entry_t)),
    .DEPTH(SENT_DEPTH)
  ) u_sent_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(sent_push),
    .push_ready_o(sent_push_ready),
    .push_data_i (sent_push_data),
    .pop_valid_o (sent_head_valid),
    .pop_ready_i (sent_pop),
    .pop_data_o  (sent_head),
    .count_o     (sent_count)
  );

  // Pulses of register_sent_i not yet applied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_pending_q <= '0;
    end else if (register_sent_i && !sent_pop) begin
      sent_pending_q <= sent_pending_q + 1'b1;
    end else if (sent_pop && !register_sent_i) begin
      sent_pending_q <= sent_pending_q - 1'b1;
    end
  end

  // Output queues
  logic                                range_push;
  logic                                range_push_ready;
  range_event_t                        range_push_data;
  logic                                control_push;
  logic                                control_push_ready;
  llid_ctrl_t                          control_push_data;
  logic                                ack_push;
  logic                                ack_push_ready;
  grant_req_t                          ack_push_data;
  logic                                register_push;
  logic                                register_push_ready;
  register_desc_t                      register_push_data;
  logic                                register_head_valid;
  logic           [OUTPUT_COUNT_W-1:0] range_count;
  logic           [OUTPUT_COUNT_W-1:0] control_count;
  logic           [OUTPUT_COUNT_W-1:0] ack_count;
  logic           [OUTPUT_COUNT_W-1:0] register_count;

  mo_fifo #(
    .WIDTH($bits(range_event_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_range_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(range_push),
    .push_ready_o(range_push_ready),
    .push_data_i (range_push_data),
    .pop_valid_o (range_valid_o),
    .pop_ready_i (range_ready_i),
    .pop_data_o  (range_o),
    .count_o     (range_count)
  );

  mo_fifo #(
    .WIDTH($bits(llid_ctrl_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_control_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(control_push),
    .push_ready_o(control_push_ready),
    .push_data_i (control_push_data),
    .pop_valid_o (llid_ctrl_valid_o),
    .pop_ready_i (llid_ctrl_ready_i),
    .pop_data_o  (llid_ctrl_o),
    .count_o     (control_count)
  );

  mo_fifo #(
    .WIDTH($bits(grant_req_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_ack_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(ack_push),
    .push_ready_o(ack_push_ready),
    .push_data_i (ack_push_data),
    .pop_valid_o (ack_grant_valid_o),
    .pop_ready_i (ack_grant_ready_i),
    .pop_data_o  (ack_grant_o),
    .count_o     (ack_count)
  );

  // A REGISTER goes to the builder only while its sent entry has room
  mo_fifo #(
    .WIDTH($bits(register_desc_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_register_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(register_push),
    .push_ready_o(register_push_ready),
    .push_data_i (register_push_data),
    .pop_valid_o (register_head_valid),
    .pop_ready_i (sent_push),
    .pop_data_o  (register_o),
    .count_o     (register_count)
  );

  assign register_valid_o      = register_head_valid && sent_push_ready;
  assign sent_push             = register_valid_o && register_ready_i;
  assign sent_push_data.accept = register_o.flag == REG_FLAG_ACCEPT;
  assign sent_push_data.llid   = register_o.llid_wire[LLID_W-1:0];
  assign sent_push_data.epoch  = register_o.epoch;

  // Discovery window in progress, from its placement to its result
  // The result comes once the close time has passed at the receiver, but a
  // REGISTER_REQ of the window can still be on its way here. The pool's
  // taken bits keep such a late allocation to one per window as well.
  logic window_placed;
  logic window_closed;
  logic window_open_q;

  assign window_placed = disc_window_valid_i && init_done_q;
  assign window_closed = disc_result_valid_i && init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q <= 1'b0;
    end else if (window_closed) begin
      window_open_q <= 1'b0;
    end else if (window_placed) begin
      window_open_q <= 1'b1;
    end
  end

  // LLID pool
  logic                  pool_alloc;
  logic                  pool_free_valid;
  logic                  pool_settled;
  logic                  pool_any;
  llid_t                 pool_lowest;
  logic  [NUM_LLIDS-1:0] pool_free;
  logic  [NUM_LLIDS-1:0] pool_held;

  mo_llid_pool #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_pool (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (pool_alloc),
    .free_valid_i  (pool_free_valid),
    .free_llid_i   (selected_llid),
    .window_open_i (window_open_q),
    .window_close_i(window_closed),
    .settled_o     (pool_settled),
    .any_free_o    (pool_any),
    .lowest_o      (pool_lowest),
    .free_o        (pool_free),
    .held_o        (pool_held),
    .free_count_o  (free_count_o)
  );

  // Discovery
  // No window is asked for while a REGISTER_REQ may still be on its way
  // through here or a REGISTER is waiting or unsent, so every REGISTER of a
  // window is out before the next window's GATE.
  logic register_busy;

  assign register_busy = mpcp_valid_i || mpcp_count != '0 || emit_valid_q ||
                         register_count != '0 || sent_count != '0;

  mo_discovery u_discovery (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .now_i         (now_i),
    .cfg_i         (cfg_i),
    .start_i       (init_done_q),
    .hold_i        (register_busy),
    .req_valid_o   (disc_req_valid_o),
    .req_ready_i   (disc_req_ready_i),
    .req_o         (disc_req_o),
    .window_valid_i(window_placed),
    .window_i      (disc_window_i),
    .result_valid_i(window_closed),
    .result_i      (disc_result_i),
    .arrival_i     (mpcp_i.arrival),
    .in_window_o   (in_window),
    .random_range_o(disc_random_range_o),
    .exponent_o    (backoff_exponent_o),
    .collision_o   (collision_o)
  );

  // Watchdog walk
  // One LLID every four cycles: read its timer word, take the time since,
  // compare with both timeouts, then ask for a deregistration if it has run
  // out or software asked for one. A write to the LLID after the read makes
  // the timeout stale, so a REPORT that lands between the read and the
  // decision keeps its LLID.
  walk_step_e            walk_step_q;
  llid_t                 walk_llid_q;
  logic                  walk_read;
  logic                  walk_taken;
  logic                  walk_valid;
  logic                  walk_stale_q;
  logic                  walk_watchdog_q;
  logic                  walk_ack_q;
  logic                  walk_watchdog_expired_q;
  logic                  walk_ack_expired_q;
  logic                  walk_expired;
  logic                  walk_command;
  tq_t                   walk_elapsed_q;
  logic       [TQ_W-1:0] time_rdata;

  assign walk_expired = (walk_watchdog_q && walk_watchdog_expired_q) ||
                        (walk_ack_q && walk_ack_expired_q);
  assign walk_command = command_wide[walk_llid_q];
  assign walk_valid   = walk_step_q == WALK_REQUEST &&
                        (walk_command || (walk_expired && !walk_stale_q));
  assign walk_read = init_done_q && walk_step_q == WALK_READ && !time_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_step_q  <= WALK_READ;
      walk_llid_q  <= '0;
      walk_stale_q <= 1'b0;
    end else begin
      case (walk_step_q)
        WALK_READ: begin
          if (walk_read) begin
            walk_step_q  <= WALK_ELAPSED;
            walk_stale_q <= 1'b0;
          end
        end
        WALK_ELAPSED: begin
          walk_step_q <= WALK_COMPARE;
        end
        WALK_COMPARE: begin
          walk_step_q <= WALK_REQUEST;
        end
        default: begin
          if (!walk_valid || walk_taken) begin
            walk_step_q <= WALK_READ;
            walk_llid_q <= (walk_llid_q == llid_t'(NUM_LLIDS - 1)) ? '0 : walk_llid_q + 1'b1;
          end
        end
      endcase
      if (walk_step_q != WALK_READ && llid_write && selected_llid == walk_llid_q) begin
        walk_stale_q <= 1'b1;
      end
    end
  end

  // A timer word further back than half the clock range reads as not expired
  always_ff @(posedge clk_i) begin
    if (walk_read) begin
      walk_watchdog_q <= state_wide[walk_llid_q] == LLID_ACTIVE;
      walk_ack_q      <= state_wide[walk_llid_q] == LLID_REGISTERING && armed_wide[walk_llid_q];
    end
    if (walk_step_q == WALK_ELAPSED) begin
      walk_elapsed_q <= now_i.tq - time_rdata;
    end
    if (walk_step_q == WALK_COMPARE) begin
      walk_watchdog_expired_q <= !walk_elapsed_q[TQ_W-1] &&
                                 walk_elapsed_q >= cfg_i.watchdog_timeout_tq;
      walk_ack_expired_q <= !walk_elapsed_q[TQ_W-1] && walk_elapsed_q >= cfg_i.ack_timeout_tq;
    end
  end

  // Resources an action may need, checked before it is chosen
  logic range_room;
  logic control_room;
  logic ack_room;
  logic register_room;

  assign range_room = range_push_ready;
  assign control_room = control_push_ready;
  assign ack_room = ack_push_ready;
  assign register_room = {1'b0, register_count} + (OUTPUT_COUNT_W + 1)'(emit_valid_q) <
                         (OUTPUT_COUNT_W + 1)'(OUTPUT_DEPTH);

  // Head MPCPDU, by kind and flags only
  mpcp_rx_t message;
  logic     head_report;
  logic     head_ack;
  logic     head_register;
  logic     head_allocates;
  logic     head_known;
  logic     head_room;
  logic     head_waits_for_pool;
  llid_t    head_llid;

  assign message = mpcp_head.message;
  assign head_report = message.kind == MPCP_REPORT;
  assign head_ack = message.kind == MPCP_REGISTER_ACK;
  assign head_register  = message.kind == MPCP_REGISTER_REQ &&
                          message.flags == mo_mpcp_pkg::REQ_FLAG_REGISTER;
  assign head_allocates = head_register && mpcp_head.in_window;
  assign head_known = message.llid_wire < LLID_LIMIT;
  assign head_llid = message.llid_wire[LLID_W-1:0];

  always_comb begin
    if (head_report) begin
      head_room = range_room;
    end else if (head_ack) begin
      head_room = range_room && control_room && register_room;
    end else if (head_allocates) begin
      head_room = range_room && register_room && pool_settled;
    end else if (head_register) begin
      head_room = 1'b1;
    end else begin
      head_room = control_room && register_room;
    end
  end

  // An allocation waits for the pool to settle, and nothing else may free
  // an LLID meanwhile, so the REGISTER_REQ gets the lowest free LLID
  assign head_waits_for_pool = mpcp_head_valid && head_allocates && !pool_settled;

  // Arbiter, one action a cycle
  always_comb begin
    source = SOURCE_NONE;
    if (!init_done_q || head_waits_for_pool) begin
      source = SOURCE_NONE;
    end else if (mpcp_head_valid && head_room) begin
      source = SOURCE_MPCP;
    end else if (sent_pending_q != '0 && ack_room) begin
      source = SOURCE_SENT;
    end else if (drift_head_valid && control_room && register_room) begin
      source = SOURCE_DRIFT;
    end else if (walk_valid && control_room && register_room) begin
      source = SOURCE_WALK;
    end
  end

  always_comb begin
    case (source)
      SOURCE_MPCP:  selected_llid = head_register ? pool_lowest : head_llid;
      SOURCE_SENT:  selected_llid = sent_head.llid;
      SOURCE_DRIFT: selected_llid = drift_head.llid;
      default:      selected_llid = walk_llid_q;
    endcase
  end

  assign mpcp_pop   = source == SOURCE_MPCP;
  assign sent_pop   = source == SOURCE_SENT;
  assign drift_pop  = source == SOURCE_DRIFT;
  assign walk_taken = source == SOURCE_WALK;

  // Outcome of the chosen action
  llid_state_e selected_state;
  epoch_t      selected_epoch;
  epoch_t      next_epoch;
  logic        selected_armed;
  logic        do_report;
  logic        do_activate;
  logic        do_allocate;
  logic        do_refuse;
  logic        do_deregister;
  logic        do_arm;
  logic        drop_unregistered;
  logic        drop_stale;
  logic        drop_outside;
  llid_state_e head_expected;

  assign selected_state = state_wide[selected_llid];
  assign selected_epoch = epoch_wide[selected_llid];
  assign selected_armed = armed_wide[selected_llid];
  assign next_epoch     = selected_epoch + 1'b1;
  assign head_expected  = head_ack ? LLID_REGISTERING : LLID_ACTIVE;

  always_comb begin
    do_report         = 1'b0;
    do_activate       = 1'b0;
    do_allocate       = 1'b0;
    do_refuse         = 1'b0;
    do_deregister     = 1'b0;
    do_arm            = 1'b0;
    drop_unregistered = 1'b0;
    drop_stale        = 1'b0;
    drop_outside      = 1'b0;
    case (source)
      SOURCE_MPCP: begin
        if (head_register) begin
          drop_outside = !mpcp_head.in_window;
          do_allocate  = mpcp_head.in_window && pool_any;
          do_refuse    = mpcp_head.in_window && !pool_any;
        end else if (!head_known || selected_state != head_expected) begin
          drop_unregistered = 1'b1;
        end else if (message.epoch != selected_epoch) begin
          drop_stale = 1'b1;
        end else if (head_report) begin
          do_report = 1'b1;
        end else if (head_ack && message.flags == mo_mpcp_pkg::ACK_FLAG_ACK) begin
          do_activate = 1'b1;
        end else begin
          do_deregister = 1'b1;
        end
      end
      SOURCE_SENT: begin
        do_arm = sent_head.accept && selected_state == LLID_REGISTERING &&
                 selected_epoch == sent_head.epoch;
      end
      SOURCE_DRIFT: begin
        do_deregister = selected_state != LLID_FREE && selected_epoch == drift_head.epoch;
      end
      SOURCE_WALK: begin
        do_deregister = walk_command ||
                        (!walk_stale_q && walk_watchdog_q && selected_state == LLID_ACTIVE) ||
                        (!walk_stale_q && walk_ack_q && selected_state == LLID_REGISTERING &&
                         selected_armed);
      end
      default: begin
      end
    endcase
  end

  assign llid_write = do_report || do_activate || do_allocate || do_deregister || do_arm;
  assign time_write = do_report || do_activate || do_arm;

  // State and epoch flops
  // Active and the epoch move in the same cycle at a deregistration.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {NUM_LLIDS{LLID_FREE}};
      epoch_q  <= '0;
      active_q <= '0;
      armed_q  <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        if (selected_llid == llid_t'(l)) begin
          if (do_allocate) begin
            state_q[l] <= LLID_REGISTERING;
            epoch_q[l] <= next_epoch;
            armed_q[l] <= 1'b0;
          end else if (do_deregister) begin
            state_q[l]  <= LLID_FREE;
            epoch_q[l]  <= next_epoch;
            active_q[l] <= 1'b0;
            armed_q[l]  <= 1'b0;
          end else if (do_activate) begin
            state_q[l]  <= LLID_ACTIVE;
            active_q[l] <= 1'b1;
            armed_q[l]  <= 1'b0;
          end else if (do_arm) begin
            armed_q[l] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LLIDS; l++) begin
      free_next[l] = state_q[l] == LLID_FREE;
      if (selected_llid == llid_t'(l) && do_allocate) begin
        free_next[l] = 1'b0;
      end
      if (selected_llid == llid_t'(l) && do_deregister) begin
        free_next[l] = 1'b1;
      end
    end
  end

  assign pool_alloc      = do_allocate;
  assign pool_free_valid = do_deregister;

  // Registration table: MAC and pending grants, written at allocation and
  // read back for the deregistering REGISTER
  logic        table_req;
  logic        table_we;
  llid_t       table_addr;
  table_word_t table_wdata;
  table_word_t table_rdata;

  always_comb begin
    table_req   = do_allocate || do_deregister;
    table_we    = do_allocate;
    table_addr  = selected_llid;
    table_wdata = '0;
    table_wdata.mac = message.source_mac;
    table_wdata.pending_grants = message.pending_grants;
    if (!init_done_q) begin
      table_req   = 1'b1;
      table_we    = 1'b1;
      table_addr  = init_llid_q;
      table_wdata = '0;
    end
  end

  mo_ram_sp #(
    .DEPTH(MAX_LLIDS),
    .WIDTH(TABLE_W)
  ) u_table (
    .clk_i  (clk_i),
    .req_i  (table_req),
    .we_i   (table_we),
    .addr_i (table_addr),
    .wdata_i(table_wdata),
    .rdata_o(table_rdata)
  );

  // Timer table: last accepted MPCPDU of an active LLID, or the time its
  // REGISTER went out while the ACK is awaited
  logic  time_req;
  logic  time_we;
  llid_t time_addr;
  tq_t   time_wdata;

  always_comb begin
    time_req   = time_write || walk_read;
    time_we    = time_write;
    time_addr  = time_write ? selected_llid : walk_llid_q;
    time_wdata = now_i.tq;
    if (!init_done_q) begin
      time_req   = 1'b1;
      time_we    = 1'b1;
      time_addr  = init_llid_q;
      time_wdata = '0;
    end
  end

  mo_ram_sp #(
    .DEPTH(MAX_LLIDS),
    .WIDTH(TQ_W)
  ) u_timer_table (
    .clk_i  (clk_i),
    .req_i  (time_req),
    .we_i   (time_we),
    .addr_i (time_addr),
    .wdata_i(time_wdata),
    .rdata_o(time_rdata)
  );

  // Range events, activations, deregistrations and REGISTER_ACK grants
  always_comb begin
    range_push_data               = '0;
    range_push_data.kind          = message.kind;
    range_push_data.llid          = selected_llid;
    range_push_data.epoch         = do_allocate ? next_epoch : selected_epoch;
    range_push_data.set_reference = do_allocate;
    range_push_data.timestamp     = message.timestamp;
    range_push_data.arrival       = message.arrival;
    if (head_report) begin
      range_push_data.bitmap  = message.bitmap;
      range_push_data.lengths = message.lengths;
    end
  end

  assign range_push              = do_report || do_activate || do_allocate;

  assign control_push            = do_activate || do_deregister;
  assign control_push_data.op    = do_deregister ? LLID_DEREGISTER : LLID_ACTIVATE;
  assign control_push_data.llid  = selected_llid;
  assign control_push_data.epoch = do_deregister ? next_epoch : selected_epoch;

  always_comb begin
    ack_push_data       = '0;
    ack_push_data.kind  = GRANT_REG_ACK;
    ack_push_data.llid  = selected_llid;
    ack_push_data.epoch = selected_epoch;
  end

  assign ack_push = do_arm;

  // REGISTER frames, one cycle after their action so the deregistering one
  // can take the MAC from the table
  emit_t emit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_valid_q <= 1'b0;
    end else begin
      emit_valid_q <= do_allocate || do_refuse || do_deregister;
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_allocate || do_refuse || do_deregister) begin
      emit_q.llid           <= selected_llid;
      emit_q.epoch          <= next_epoch;
      emit_q.mac            <= message.source_mac;
      emit_q.pending_grants <= message.pending_grants;
      if (do_deregister) begin
        emit_q.kind <= EMIT_DEREGISTER;
      end else if (do_allocate) begin
        emit_q.kind <= EMIT_ACCEPT;
      end else begin
        emit_q.kind <= EMIT_REFUSE;
      end
    end
  end

  always_comb begin
    register_push_data.llid_wire       = WIRE_LLID_W'(emit_q.llid);
    register_push_data.destination_mac = emit_q.mac;
    register_push_data.flag            = REG_FLAG_ACCEPT;
    register_push_data.pending_grants  = emit_q.pending_grants;
    register_push_data.epoch           = emit_q.epoch;
    case (emit_q.kind)
      EMIT_REFUSE: begin
        register_push_data.llid_wire = LLID_BROADCAST;
        register_push_data.flag      = REG_FLAG_REFUSE;
        register_push_data.epoch     = '0;
      end
      EMIT_DEREGISTER: begin
        register_push_data.destination_mac = table_rdata.mac;
        register_push_data.flag            = REG_FLAG_DEREGISTER;
        register_push_data.pending_grants  = table_rdata.pending_grants;
      end
      default: begin
      end
    endcase
  end

  assign register_push = emit_valid_q;

  // Event pulses
  logic unregistered_q;
  logic stale_mpcpdu_q;
  logic req_outside_window_q;
  logic register_refusal_q;
  logic deregistration_q;
  logic registration_q;
  logic config_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unregistered_q       <= 1'b0;
      stale_mpcpdu_q       <= 1'b0;
      req_outside_window_q <= 1'b0;
      register_refusal_q   <= 1'b0;
      deregistration_q     <= 1'b0;
      registration_q       <= 1'b0;
      config_error_q       <= 1'b0;
    end else begin
      unregistered_q       <= drop_unregistered;
      stale_mpcpdu_q       <= drop_stale;
      req_outside_window_q <= drop_outside;
      register_refusal_q   <= do_refuse;
      deregistration_q     <= do_deregister;
      registration_q       <= do_activate;
      config_error_q       <= do_allocate && message.pending_grants < MIN_PENDING_GRANTS;
    end
  end

  assign unregistered_o       = unregistered_q;
  assign stale_mpcpdu_o       = stale_mpcpdu_q;
  assign req_outside_window_o = req_outside_window_q;
  assign register_refusal_o   = register_refusal_q;
  assign deregistration_o     = deregistration_q;
  assign registration_o       = registration_q;
  assign config_error_o       = config_error_q;

  // No per-LLID counter is kept for registration's own drops
  assign stat_valid_o         = 1'b0;
  assign stat_o               = '0;

  assign active_o             = active_q;
  assign epoch_o              = epoch_q;
  assign init_done_o          = init_done_q;

  // Inputs and fields not used here
  logic unused_inputs;

  assign unused_inputs = ^{register_push_ready, drift_count, range_count,
                           control_count, ack_count, sent_head_valid, message.echo_llid,
                           message.echo_sync, table_rdata.reserved};

  // Assertions
`ifndef SYNTHESIS
  // Per-LLID invariants as vectors. The previous cycle is kept in flops
  // rather than taken with $past, which Verilator gets wrong in generate loops.
  logic   [NUM_LLIDS-1:0] free_state;
  logic   [NUM_LLIDS-1:0] active_state;
  logic   [NUM_LLIDS-1:0] registering_state;
  logic   [NUM_LLIDS-1:0] epoch_step;
  logic   [NUM_LLIDS-1:0] epoch_step_q;
  logic   [NUM_LLIDS-1:0] epoch_legal;
  logic   [NUM_LLIDS-1:0] active_fall_legal;
  logic   [NUM_LLIDS-1:0] active_before_q;
  epoch_t [NUM_LLIDS-1:0] epoch_before_q;

  always_comb begin
    for (int l = 0; l < NUM_LLIDS; l++) begin
      free_state[l] = state_q[l] == LLID_FREE;
      active_state[l] = state_q[l] == LLID_ACTIVE;
      registering_state[l] = state_q[l] == LLID_REGISTERING;
      epoch_step[l] = (do_allocate || do_deregister) && selected_llid == llid_t'(l);
      epoch_legal[l]       = epoch_step_q[l] ? epoch_q[l] == epoch_before_q[l] + 1'b1 :
                                               epoch_q[l] == epoch_before_q[l];
      active_fall_legal[l] = !(active_before_q[l] && !active_q[l]) ||
                             epoch_q[l] == epoch_before_q[l] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_step_q    <= epoch_step;
    epoch_before_q  <= epoch_q;
    active_before_q <= active_q;
  end

  // LLIDs allocated since the last window closed, and LLIDs freed while the
  // current window is open. An allocation in a close cycle counts for the
  // next window, a free in a close cycle for the closing one.
  logic [NUM_LLIDS-1:0] allocated_q;
  logic [NUM_LLIDS-1:0] freed_in_window_q;
  logic [MAX_LLIDS-1:0] allocated_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q       <= '0;
      freed_in_window_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        allocated_q[l] <= (allocated_q[l] && !window_closed) ||
                          (do_allocate && selected_llid == llid_t'(l));
        freed_in_window_q[l] <= !window_closed && (freed_in_window_q[l] ||
                                (do_deregister && window_open_q && selected_llid == llid_t'(l)));
      end
    end
  end

  always_comb begin
    allocated_wide = '0;
    allocated_wide[NUM_LLIDS-1:0] = allocated_q;
  end

  // Cycles since the last MPCPDU, held at the expected minimum gap
  logic [$clog2(MIN_MPCP_GAP+1)-1:0] mpcp_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpcp_gap_q <= ($clog2(MIN_MPCP_GAP + 1))'(MIN_MPCP_GAP);
    end else if (mpcp_valid_i) begin
      mpcp_gap_q <= ($clog2(MIN_MPCP_GAP + 1))'(1);
    end else if (mpcp_gap_q != ($clog2(MIN_MPCP_GAP + 1))'(MIN_MPCP_GAP)) begin
      mpcp_gap_q <= mpcp_gap_q + 1'b1;
    end
  end
`endif

  `MO_ASSERT_KNOWN(mpcp_valid_known_a, mpcp_valid_i)
  `MO_ASSERT_KNOWN(mpcp_known_a, mpcp_i, mpcp_valid_i)
  `MO_ASSERT_KNOWN(range_ready_known_a, range_ready_i)
  `MO_ASSERT_KNOWN(drift_valid_known_a, drift_valid_i)
  `MO_ASSERT_KNOWN(drift_known_a, drift_i, drift_valid_i)
  `MO_ASSERT_KNOWN(control_ready_known_a, llid_ctrl_ready_i)
  `MO_ASSERT_KNOWN(ack_ready_known_a, ack_grant_ready_i)
  `MO_ASSERT_KNOWN(register_ready_known_a, register_ready_i)
  `MO_ASSERT_KNOWN(register_sent_known_a, register_sent_i)
  `MO_ASSERT_KNOWN(command_valid_known_a, dereg_cmd_valid_i)
  `MO_ASSERT_KNOWN(command_known_a, dereg_cmd_llid_i, dereg_cmd_valid_i)

  `MO_ASSERT_HANDSHAKE(range_handshake_a, range_valid_o, range_ready_i, range_o)
  `MO_ASSERT_HANDSHAKE(control_handshake_a, llid_ctrl_valid_o, llid_ctrl_ready_i, llid_ctrl_o)
  `MO_ASSERT_HANDSHAKE(ack_handshake_a, ack_grant_valid_o, ack_grant_ready_i, ack_grant_o)
  `MO_ASSERT_HANDSHAKE(register_handshake_a, register_valid_o, register_ready_i, register_o)

  // Input queues never overflow at one MPCPDU every 16 cycles
  `MO_ASSERT(mpcp_rate_a, mpcp_valid_i |-> mpcp_gap_q == ($clog2(MIN_MPCP_GAP + 1))'(MIN_MPCP_GAP))
  `MO_ASSERT(mpcp_no_overflow_a, mpcp_push |-> mpcp_push_ready)
  `MO_ASSERT(drift_no_overflow_a, drift_push |-> drift_push_ready)

  // Output queues have room for what an action pushes
  `MO_ASSERT(range_room_a, range_push |-> range_push_ready)
  `MO_ASSERT(control_room_a, control_push |-> control_push_ready)
  `MO_ASSERT(ack_room_a, ack_push |-> ack_push_ready)
  `MO_ASSERT(register_room_a, register_push |-> register_push_ready)

  // Every register_sent_i belongs to a REGISTER the builder holds
  `MO_ASSERT(sent_expected_a, register_sent_i |-> sent_pending_q < sent_count)
  `MO_ASSERT(sent_pending_range_a, sent_pending_q <= sent_count)

  `MO_ASSERT(
    no_work_in_walk_a,
    !init_done_q |-> source == SOURCE_NONE && !range_valid_o && !llid_ctrl_valid_o && !register_valid_o && !ack_grant_valid_o && !disc_req_valid_o)
  `MO_ASSERT(allocate_free_llid_a, do_allocate |-> selected_state == LLID_FREE)
  `MO_ASSERT(ack_grant_registering_a, ack_push |-> selected_state == LLID_REGISTERING)
  `MO_ASSERT(free_not_active_a, (pool_free & active_q) == '0)
  `MO_ASSERT(command_not_free_a, (pool_free & command_q) == '0)
  `MO_ASSERT(pool_matches_state_a, (pool_free | pool_held) == free_state)
  `MO_ASSERT(allocate_once_per_window_a, do_allocate |-> !allocated_wide[selected_llid])
  `MO_ASSERT(freed_in_window_held_a, (pool_free & freed_in_window_q) == '0)
  `MO_ASSERT(active_matches_state_a, active_q == active_state)
  `MO_ASSERT(armed_registering_a, (armed_q & ~registering_state) == '0)
  `MO_ASSERT(epoch_steps_only_a, epoch_legal == '1)
  `MO_ASSERT(active_falls_with_epoch_a, active_fall_legal == '1)

  `MO_COVER(dereg_onu_request_c, source == SOURCE_MPCP && do_deregister && !head_ack)
  `MO_COVER(dereg_nack_c, source == SOURCE_MPCP && do_deregister && head_ack)
  `MO_COVER(dereg_software_c, source == SOURCE_WALK && do_deregister && walk_command)
  `MO_COVER(dereg_drift_c, source == SOURCE_DRIFT && do_deregister)
  `MO_COVER(dereg_watchdog_c,
            source == SOURCE_WALK && do_deregister && !walk_command && walk_watchdog_q)
  `MO_COVER(dereg_ack_timeout_c,
            source == SOURCE_WALK && do_deregister && !walk_command && walk_ack_q)
  `MO_COVER(cause_finds_free_c, source == SOURCE_DRIFT && !do_deregister)
  `MO_COVER(command_meets_timeout_c, walk_valid && walk_command && walk_expired && !walk_stale_q)
  `MO_COVER(causes_meet_c, dereg_cmd_valid_i && (drift_valid_i || mpcp_valid_i || walk_valid))
  `MO_COVER(pool_empty_c, do_refuse)
  `MO_COVER(refuse_while_held_c, do_refuse && pool_held != '0)
  `MO_COVER(window_releases_c, window_closed && pool_held != '0)
  `MO_COVER(last_llid_taken_c, do_allocate && free_count_o == (LLID_W + 1)'(1))
  `MO_COVER(walk_stale_c, walk_step_q == WALK_REQUEST && walk_expired && walk_stale_q)

endmodule
