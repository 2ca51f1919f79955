// Registration: LLID states and epochs, the registration handshake, the
// watchdog and every deregistration. MPCPDUs, REGISTER sent pulses, drift
// alarms, software commands and owed REGISTERs, and the watchdog walk each
// offer work to one arbiter. An action takes two cycles: the arbiter picks
// it and reads the LLID's word from the LLID table, then decides on the word
// and writes it back, so causes that meet on one LLID are taken one after
// another.
module mo_registration
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_registration_pkg::*;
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
  // calendar entries of an LLID in the active bank, for the pending-grant check
  output llid_t                             cal_lookup_llid_o,
  input  cal_count_t                        cal_lookup_count_i,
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

  // Fixed grants an ONU can hold at once, at most 32 entries times 256 periods,
  // plus its one dynamic or poll grant
  localparam int unsigned GRANT_BOUND_W = CAL_COUNT_W + $bits(cfg_i.release_periods) + 1;

  `MO_STATIC_ASSERT(NUM_LLIDS >= 1 && NUM_LLIDS <= MAX_LLIDS,
                    "mo_registration: NUM_LLIDS must be 1 to MAX_LLIDS")

  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_MPCP,
    SOURCE_SENT,
    SOURCE_DRIFT,
    SOURCE_REQUEST,
    SOURCE_WALK
  } source_e;

  // Reset walk over the table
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

  // Chosen action, picked by the arbiter and decided a cycle later
  source_e    source;
  llid_t      selected_llid;
  logic       deciding_q;
  source_e    decide_source_q;
  llid_t      decide_llid_q;
  logic       llid_write;
  llid_word_t word;
  llid_word_t write_word;  // LLID table and vectors
  logic       table_read;
  mo_registration_state #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_state (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_q),
    .init_llid_i    (init_llid_q),
    .read_i         (table_read),
    .read_llid_i    (selected_llid),
    .write_i        (llid_write),
    .write_llid_i   (decide_llid_q),
    .write_word_i   (write_word),
    .word_o         (word),
    .active_vector_o(active_o),
    .epoch_vector_o (epoch_o)
  );

  // Inputs
  // A REGISTER_REQ is checked against the windows on its way in, so a window
  // placed while it waits cannot push its own window out.
  logic         in_window;
  logic         mpcp_head_valid;
  mpcp_entry_t  message;
  logic         mpcp_pop;
  logic         mpcp_busy;
  logic         drift_head_valid;
  drift_alarm_t drift_head;
  logic         drift_pop;

  mo_registration_inputs #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_inputs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .enable_i          (init_done_q),
    .mpcp_valid_i      (mpcp_valid_i),
    .mpcp_i            (mpcp_i),
    .mpcp_in_window_i  (in_window),
    .mpcp_head_valid_o (mpcp_head_valid),
    .mpcp_head_o       (message),
    .mpcp_pop_i        (mpcp_pop),
    .mpcp_busy_o       (mpcp_busy),
    .drift_valid_i     (drift_valid_i),
    .drift_i           (drift_i),
    .drift_head_valid_o(drift_head_valid),
    .drift_head_o      (drift_head),
    .drift_pop_i       (drift_pop)
  );

  // Outputs
  logic                 range_push;
  range_event_t         range_push_data;
  logic                 range_room;
  logic                 control_push;
  llid_ctrl_t           control_push_data;
  logic                 control_room;
  logic                 ack_push;
  logic                 ack_room;
  logic                 emit;
  register_flag_e       emit_flag;
  epoch_t               emit_epoch;
  mac_t                 emit_mac;
  logic           [7:0] emit_pending;
  logic                 register_room;
  logic                 sent_valid;
  logic                 sent_accept;
  llid_t                sent_llid;
  epoch_t               sent_epoch;
  logic                 sent_pop;
  logic                 register_busy;

  // Discovery window in progress, from its placement to its result
  // The result comes once the close time has passed at the receiver, but a
  // REGISTER_REQ of the window can still be on its way here. The pool's
  // held bits keep such a late allocation to one per window as well.
  logic                 window_placed;
  logic                 window_closed;
  logic                 window_open_q;
  window_count_t        window_count_q;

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

  // Window closes, for the allocated-since-close check of a freed LLID. The
  // count wraps, so an LLID that stays allocated across a multiple of 2^16
  // closes is held once more than needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else if (window_closed) begin
      window_count_q <= window_count_q + 1'b1;
    end
  end

  // LLID pool
  logic                  pool_alloc;
  logic                  pool_free_valid;
  logic                  pool_free_taken;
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
    .llid_i        (decide_llid_q),
    .free_taken_i  (pool_free_taken),
    .window_open_i (window_open_q),
    .window_close_i(window_closed),
    .settled_o     (pool_settled),
    .any_free_o    (pool_any),
    .lowest_o      (pool_lowest),
    .free_o        (pool_free),
    .held_o        (pool_held),
    .free_count_o  (free_count_o)
  );

  // Commands and owed REGISTERs
  // While an allocation waits for the owed REGISTERs, commands are held back.
  logic                  head_waits;
  logic                  request_valid;
  llid_t                 request_llid;
  logic                  owed_any;
  logic  [NUM_LLIDS-1:0] free_state;
  logic  [NUM_LLIDS-1:0] command_pending;
  logic  [NUM_LLIDS-1:0] owed;
  logic                  do_deregister;
  logic                  do_owed;

  assign free_state = pool_free | pool_held;

  mo_registration_requests #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_requests (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_i         (free_state),
    .command_valid_i(dereg_cmd_valid_i && init_done_q),
    .command_llid_i (dereg_cmd_llid_i),
    .deregister_i   (do_deregister),
    .served_i       (do_owed),
    .llid_i         (decide_llid_q),
    .command_room_i (control_room && !head_waits),
    .owed_room_i    (register_room),
    .valid_o        (request_valid),
    .llid_o         (request_llid),
    .owed_any_o     (owed_any),
    .command_o      (command_pending),
    .owed_o         (owed)
  );

  // Discovery
  // No window is asked for while a REGISTER_REQ may still be on its way
  // through here, a REGISTER is owed, waiting or unsent, so every REGISTER of
  // a window is out before the next window's GATE.
  mo_discovery u_discovery (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .now_i         (now_i),
    .cfg_i         (cfg_i),
    .start_i       (init_done_q),
    .hold_i        (mpcp_busy || register_busy || owed_any),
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
  logic  walk_read_request;
  logic  walk_read_grant;
  logic  walk_valid;
  llid_t walk_llid;
  logic  walk_watchdog;
  logic  walk_ack_timeout;
  logic  walk_taken;

  mo_registration_walk #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_walk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .now_i             (now_i.tq),
    .watchdog_timeout_i(cfg_i.watchdog_timeout_tq),
    .ack_timeout_i     (cfg_i.ack_timeout_tq),
    .read_request_o    (walk_read_request),
    .read_grant_i      (walk_read_grant),
    .word_i            (word),
    .llid_write_i      (llid_write),
    .write_llid_i      (decide_llid_q),
    .valid_o           (walk_valid),
    .llid_o            (walk_llid),
    .watchdog_o        (walk_watchdog),
    .ack_timeout_o     (walk_ack_timeout),
    .taken_i           (walk_taken)
  );

  // Head MPCPDU, by kind and flags only
  logic head_report;
  logic head_ack;
  logic head_nack;
  logic head_register;
  logic head_allocates;
  logic head_room;
  mac_t head_mac;
  logic [7:0] head_pending;

  assign head_report = message.kind == MPCP_REPORT;
  assign head_ack = message.kind == MPCP_REGISTER_ACK && message.flag_set;
  assign head_nack = message.kind == MPCP_REGISTER_ACK && !message.flag_set;
  assign head_register = message.kind == MPCP_REGISTER_REQ && message.flag_set;
  assign head_allocates = head_register && message.in_window;
  assign {head_pending, head_mac} = message.payload[MAC_W+7:0];

  // A REGISTER_REQ that could take an LLID waits for range room as a REPORT
  // does, and its REGISTER slot is counted only at the decision, so a slot
  // that frees up to the pick cycle still serves it. With the slots still
  // full at the decision it is refused on the spot rather than held, so it
  // never blocks the MPCPDUs behind it.
  always_comb begin
    if (head_report) begin
      head_room = range_room;
    end else if (head_ack) begin
      head_room = range_room && control_room;
    end else if (head_allocates) begin
      head_room = !pool_any || range_room;
    end else if (head_register) begin
      head_room = 1'b1;
    end else begin
      head_room = control_room;
    end
  end

  // An allocation waits for the pool to settle, with nothing else freeing an
  // LLID meanwhile, so the REGISTER_REQ gets the lowest free LLID. It also
  // waits for every owed deregistering REGISTER to be queued, because the
  // owed REGISTER still needs its LLID's MAC and epoch.
  assign head_waits = mpcp_head_valid && head_allocates &&
                      (!pool_settled || (owed_any && register_room));

  // Arbiter, one action every two cycles
  // The walk's table read goes ahead of every source but an MPCPDU, which
  // keeps its visits close to one every 4 cycles.
  logic    pick_allowed;
  source_e source_wanted;

  assign pick_allowed = init_done_q && !deciding_q;

  always_comb begin
    source_wanted = SOURCE_NONE;
    if (head_waits) begin
      if (request_valid && register_room) begin
        source_wanted = SOURCE_REQUEST;
      end
    end else if (mpcp_head_valid && head_room) begin
      source_wanted = SOURCE_MPCP;
    end else if (sent_valid && ack_room) begin
      source_wanted = SOURCE_SENT;
    end else if (drift_head_valid && control_room) begin
      source_wanted = SOURCE_DRIFT;
    end else if (request_valid) begin
      source_wanted = SOURCE_REQUEST;
    end else if (walk_valid && control_room) begin
      source_wanted = SOURCE_WALK;
    end
  end

  always_comb begin
    source          = SOURCE_NONE;
    walk_read_grant = 1'b0;
    if (pick_allowed) begin
      if (walk_read_request && source_wanted != SOURCE_MPCP) begin
        walk_read_grant = 1'b1;
      end else begin
        source = source_wanted;
      end
    end
  end

  always_comb begin
    case (source)
      SOURCE_MPCP:    selected_llid = head_register ? pool_lowest : message.llid;
      SOURCE_SENT:    selected_llid = sent_llid;
      SOURCE_DRIFT:   selected_llid = drift_head.llid;
      SOURCE_REQUEST: selected_llid = request_llid;
      default:        selected_llid = walk_llid;  // the walk's own read as well
    endcase
  end
  assign table_read = source != SOURCE_NONE || walk_read_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deciding_q      <= 1'b0;
      decide_source_q <= SOURCE_NONE;
      decide_llid_q   <= '0;
    end else begin
      deciding_q      <= source != SOURCE_NONE;
      decide_source_q <= source;
      if (source != SOURCE_NONE) begin
        decide_llid_q <= selected_llid;
      end
    end
  end

  // Nothing but the decision moves a head between the two cycles, so each
  // input is taken from its head in the decision cycle
  assign mpcp_pop   = deciding_q && decide_source_q == SOURCE_MPCP;
  assign sent_pop   = deciding_q && decide_source_q == SOURCE_SENT;
  assign drift_pop  = deciding_q && decide_source_q == SOURCE_DRIFT;
  assign walk_taken = deciding_q && decide_source_q == SOURCE_WALK;

  // Outcome of the chosen action, from the LLID's word
  logic   word_free;
  logic   word_registering;
  logic   word_active;
  epoch_t next_epoch;
  logic   do_report;
  logic   do_activate;
  logic   do_allocate;
  logic   do_refuse;
  logic   do_refuse_full;
  logic   do_arm;
  logic   drop_unregistered;
  logic   drop_stale;
  logic   drop_outside;
  logic   head_state_right;

  assign word_free        = word.state == LLID_FREE;
  assign word_registering = word.state == LLID_REGISTERING;
  assign word_active      = word.state == LLID_ACTIVE;
  assign next_epoch       = word.epoch + 1'b1;
  assign head_state_right = message.kind == MPCP_REGISTER_ACK ? word_registering : word_active;

  always_comb begin
    do_report         = 1'b0;
    do_activate       = 1'b0;
    do_allocate       = 1'b0;
    do_refuse         = 1'b0;
    do_refuse_full    = 1'b0;
    do_deregister     = 1'b0;
    do_arm            = 1'b0;
    do_owed           = 1'b0;
    drop_unregistered = 1'b0;
    drop_stale        = 1'b0;
    drop_outside      = 1'b0;
    if (deciding_q) begin
      case (decide_source_q)
        SOURCE_MPCP: begin
          if (head_register) begin
            drop_outside   = !message.in_window;
            do_refuse_full = message.in_window && (!register_room || (pool_any && !range_room));
            do_allocate    = message.in_window && register_room && pool_any && range_room;
            do_refuse      = message.in_window && register_room && !pool_any;
          end else if (!message.known || !head_state_right) begin
            drop_unregistered = 1'b1;
          end else if (message.epoch != word.epoch) begin
            drop_stale = 1'b1;
          end else if (head_report) begin
            do_report = 1'b1;
          end else if (head_ack) begin
            do_activate = 1'b1;
          end else begin
            do_deregister = 1'b1;
          end
        end
        SOURCE_SENT: begin
          do_arm = sent_accept && word_registering && word.epoch == sent_epoch;
        end
        SOURCE_DRIFT: begin
          do_deregister = !word_free && word.epoch == drift_head.epoch;
        end
        SOURCE_REQUEST: begin
          do_owed       = word_free && register_room;
          do_deregister = !word_free && control_room;
        end
        SOURCE_WALK: begin
          do_deregister = (walk_watchdog && word_active) ||
                          (walk_ack_timeout && word_registering && word.armed);
        end
        default: begin
        end
      endcase
    end
  end

  assign llid_write      = do_report || do_activate || do_allocate || do_deregister || do_arm;

  assign pool_alloc      = do_allocate;
  assign pool_free_valid = do_deregister;
  assign pool_free_taken = word.allocated_in == window_count_q;

  // Word written back
  // An allocation in a close cycle counts for the next window.
  always_comb begin
    write_word = word;
    if (do_report || do_activate || do_arm || do_allocate) begin
      write_word.last_seen = now_i.tq;
    end
    if (do_activate) begin
      write_word.state = LLID_ACTIVE;
      write_word.armed = 1'b0;
    end
    if (do_arm) begin
      write_word.armed = 1'b1;
    end
    if (do_allocate) begin
      write_word.state          = LLID_REGISTERING;
      write_word.epoch          = next_epoch;
      write_word.armed          = 1'b0;
      write_word.mac            = head_mac;
      write_word.pending_grants = head_pending;
      write_word.allocated_in   = window_closed ? window_count_q + 1'b1 : window_count_q;
    end
    if (do_deregister) begin
      write_word.state = LLID_FREE;
      write_word.epoch = next_epoch;
      write_word.armed = 1'b0;
    end
  end

  // Range events, activations, deregistrations and REGISTER_ACK grants
  always_comb begin
    range_push_data               = '0;
    range_push_data.kind          = message.kind;
    range_push_data.llid          = decide_llid_q;
    range_push_data.epoch         = do_allocate ? next_epoch : word.epoch;
    range_push_data.set_reference = do_allocate;
    range_push_data.timestamp     = message.timestamp;
    range_push_data.arrival       = message.arrival;
    if (head_report) begin
      {range_push_data.bitmap, range_push_data.lengths} = message.payload;
    end
  end

  assign range_push              = do_report || do_activate || do_allocate;

  assign control_push            = do_activate || do_deregister;
  assign control_push_data.op    = do_deregister ? LLID_DEREGISTER : LLID_ACTIVATE;
  assign control_push_data.llid  = decide_llid_q;
  assign control_push_data.epoch = do_deregister ? next_epoch : word.epoch;

  assign ack_push                = do_arm;

  // REGISTERs: an accept or a refusal straight from its REGISTER_REQ, and a
  // deregistering one from its owed bit with the LLID's word as it was left
  assign emit                    = do_allocate || do_refuse || do_owed;

  always_comb begin
    emit_flag    = REG_FLAG_ACCEPT;
    emit_epoch   = next_epoch;
    emit_mac     = head_mac;
    emit_pending = head_pending;
    if (do_refuse) begin
      emit_flag = REG_FLAG_REFUSE;
    end else if (do_owed) begin
      emit_flag    = REG_FLAG_DEREGISTER;
      emit_epoch   = word.epoch;
      emit_mac     = word.mac;
      emit_pending = word.pending_grants;
    end
  end

  mo_registration_outputs u_outputs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .range_push_i     (range_push),
    .range_i          (range_push_data),
    .range_room_o     (range_room),
    .range_valid_o    (range_valid_o),
    .range_ready_i    (range_ready_i),
    .range_o          (range_o),
    .control_push_i   (control_push),
    .control_i        (control_push_data),
    .control_room_o   (control_room),
    .llid_ctrl_valid_o(llid_ctrl_valid_o),
    .llid_ctrl_ready_i(llid_ctrl_ready_i),
    .llid_ctrl_o      (llid_ctrl_o),
    .ack_push_i       (ack_push),
    .ack_llid_i       (decide_llid_q),
    .ack_epoch_i      (word.epoch),
    .ack_room_o       (ack_room),
    .ack_grant_valid_o(ack_grant_valid_o),
    .ack_grant_ready_i(ack_grant_ready_i),
    .ack_grant_o      (ack_grant_o),
    .emit_i           (emit),
    .emit_flag_i      (emit_flag),
    .emit_llid_i      (decide_llid_q),
    .emit_epoch_i     (emit_epoch),
    .emit_mac_i       (emit_mac),
    .emit_pending_i   (emit_pending),
    .register_room_o  (register_room),
    .register_valid_o (register_valid_o),
    .register_ready_i (register_ready_i),
    .register_o       (register_o),
    .register_sent_i  (register_sent_i),
    .sent_valid_o     (sent_valid),
    .sent_accept_o    (sent_accept),
    .sent_llid_o      (sent_llid),
    .sent_epoch_o     (sent_epoch),
    .sent_pop_i       (sent_pop),
    .register_busy_o  (register_busy)
  );

  // Pending-grant check
  // The new LLID goes to the tables from a flop in the cycle after its
  // allocation, its calendar count comes back one cycle later, and the error
  // is raised in the cycle after that.
  logic                      lookup_valid_q;
  llid_t                     lookup_llid_q;
  logic  [              7:0] lookup_pending_q;
  logic                      compare_valid_q;
  logic  [              7:0] compare_pending_q;
  logic  [GRANT_BOUND_W-1:0] grant_bound;
  logic                      too_few_grants;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q    <= 1'b0;
      lookup_llid_q     <= '0;
      lookup_pending_q  <= '0;
      compare_valid_q   <= 1'b0;
      compare_pending_q <= '0;
    end else begin
      lookup_valid_q  <= do_allocate;
      compare_valid_q <= lookup_valid_q;
      if (do_allocate) begin
        lookup_llid_q    <= decide_llid_q;
        lookup_pending_q <= head_pending;
      end
      if (lookup_valid_q) begin
        compare_pending_q <= lookup_pending_q;
      end
    end
  end

  assign cal_lookup_llid_o = lookup_llid_q;
  assign grant_bound = GRANT_BOUND_W'(cal_lookup_count_i) * GRANT_BOUND_W'(cfg_i.release_periods) +
                       1'b1;
  assign too_few_grants = compare_valid_q && GRANT_BOUND_W'(compare_pending_q) < grant_bound;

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
      register_refusal_q   <= do_refuse || do_refuse_full;
      deregistration_q     <= do_deregister;
      registration_q       <= do_activate;
      config_error_q       <= too_few_grants;
    end
  end

  assign unregistered_o       = unregistered_q;
  assign stale_mpcpdu_o       = stale_mpcpdu_q;
  assign req_outside_window_o = req_outside_window_q;
  assign register_refusal_o   = register_refusal_q;
  assign deregistration_o     = deregistration_q;
  assign registration_o       = registration_q;
  assign config_error_o       = config_error_q;

  // Ranging sends the STAT_ERRORS of a drift alarm and the parser counts
  // every good MPCPDU, so no per-LLID counter is left to this unit
  assign stat_valid_o         = 1'b0;
  assign stat_o               = '0;

  assign init_done_o          = init_done_q;

  // Fields not used here
  logic unused_fields;

  assign unused_fields = ^word.reserved;

  // Assertions
`ifndef SYNTHESIS
  // LLIDs allocated since the last window closed, and LLIDs freed while the
  // current window is open. An allocation in a close cycle counts for the
  // next window, a free in a close cycle for the closing one.
  logic [NUM_LLIDS-1:0] allocated_q;
  logic [NUM_LLIDS-1:0] freed_in_window_q;
  logic [MAX_LLIDS-1:0] allocated_wide;
  logic [MAX_LLIDS-1:0] active_wide;
  logic [MAX_LLIDS-1:0] free_wide;
  epoch_t [MAX_LLIDS-1:0] epoch_wide;
  logic word_matches;
  logic [MAX_LLIDS-1:0] owed_wide;
  logic [MAX_LLIDS-1:0] command_wide;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q       <= '0;
      freed_in_window_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        allocated_q[l] <= (allocated_q[l] && !window_closed) ||
                          (do_allocate && decide_llid_q == llid_t'(l));
        freed_in_window_q[l] <= !window_closed && (freed_in_window_q[l] ||
                                (do_deregister && window_open_q && decide_llid_q == llid_t'(l)));
      end
    end
  end

  always_comb begin
    allocated_wide                = '0;
    active_wide                   = '0;
    free_wide                     = '0;
    epoch_wide                    = '0;
    owed_wide                     = '0;
    command_wide                  = '0;
    owed_wide[NUM_LLIDS-1:0]      = owed;
    command_wide[NUM_LLIDS-1:0]   = command_pending;
    allocated_wide[NUM_LLIDS-1:0] = allocated_q;
    active_wide[NUM_LLIDS-1:0]    = active_o;
    free_wide[NUM_LLIDS-1:0]      = free_state;
    epoch_wide[NUM_LLIDS-1:0]     = epoch_o;
  end

  // The word read for a decision agrees with the vectors, for every LLID in
  // range
  assign word_matches = 32'(decide_llid_q) >= NUM_LLIDS ||
                        (word.epoch == epoch_wide[decide_llid_q] &&
                         word_active == active_wide[decide_llid_q] &&
                         word_free == free_wide[decide_llid_q]);
`endif

  `MO_ASSERT(
    no_work_in_walk_a,
    !init_done_q |-> source == SOURCE_NONE && !range_valid_o && !llid_ctrl_valid_o && !register_valid_o && !ack_grant_valid_o && !disc_req_valid_o)
  `MO_ASSERT(allocate_nothing_owed_a, do_allocate |-> !owed_any)
  `MO_ASSERT(free_not_active_a, (pool_free & active_o) == '0)
  `MO_ASSERT(allocate_once_per_window_a, do_allocate |-> !allocated_wide[decide_llid_q])
  `MO_ASSERT(freed_in_window_held_a, (pool_free & freed_in_window_q) == '0)
  `MO_ASSERT(word_matches_vectors_a, deciding_q |-> word_matches)
  `MO_ASSERT(owed_word_free_a, do_owed |-> owed_wide[decide_llid_q])
  `MO_ASSERT(
    command_word_in_use_a,
    deciding_q && decide_source_q == SOURCE_REQUEST && !word_free |-> command_wide[decide_llid_q])
  `MO_ASSERT_KNOWN(cal_lookup_count_known_a, cal_lookup_count_i, compare_valid_q)
  `MO_ASSERT(cal_lookup_count_range_a,
             compare_valid_q |-> cal_lookup_count_i <= CAL_COUNT_W'(CAL_ENTRIES))

  `MO_COVER(dereg_onu_request_c, decide_source_q == SOURCE_MPCP && do_deregister && !head_nack)
  `MO_COVER(dereg_nack_c, decide_source_q == SOURCE_MPCP && do_deregister && head_nack)
  `MO_COVER(dereg_software_c, decide_source_q == SOURCE_REQUEST && do_deregister)
  `MO_COVER(request_without_room_c,
            deciding_q && decide_source_q == SOURCE_REQUEST && !do_deregister && !do_owed)
  `MO_COVER(dereg_drift_c, decide_source_q == SOURCE_DRIFT && do_deregister)
  `MO_COVER(dereg_watchdog_c, decide_source_q == SOURCE_WALK && do_deregister && walk_watchdog)
  `MO_COVER(dereg_ack_timeout_c,
            decide_source_q == SOURCE_WALK && do_deregister && walk_ack_timeout)
  `MO_COVER(cause_finds_free_c, deciding_q && decide_source_q == SOURCE_DRIFT && !do_deregister)
  `MO_COVER(command_meets_timeout_c,
            request_valid && walk_valid && request_llid == walk_llid && command_wide[walk_llid])
  `MO_COVER(causes_meet_c, dereg_cmd_valid_i && (drift_valid_i || mpcp_valid_i || walk_valid))
  `MO_COVER(pool_empty_c, do_refuse)
  `MO_COVER(register_queue_full_refusal_c, do_refuse_full)
  `MO_COVER(allocation_waits_for_owed_c, head_waits && pool_settled)
  `MO_COVER(refuse_while_held_c, do_refuse && pool_held != '0)
  `MO_COVER(window_releases_c, window_closed && pool_held != '0)
  `MO_COVER(walk_goes_ahead_c, walk_read_grant && source_wanted != SOURCE_NONE)
  `MO_COVER(last_llid_taken_c, do_allocate && free_count_o == (LLID_W + 1)'(1))
  `MO_COVER(too_few_grants_c, too_few_grants && cal_lookup_count_i != '0)
  `MO_COVER(enough_grants_at_bound_c,
            compare_valid_q && !too_few_grants && GRANT_BOUND_W'(compare_pending_q) == grant_bound)

endmodule
