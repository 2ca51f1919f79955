// Upstream control path at one MPCPDU every 16 cycles: parser, registration and ranging
module tb_us_path;
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_mpcp_pkg::*;
  import mo_tb_pkg::*;

  localparam string NAME = "us_path";
  localparam int unsigned SEED = 32'h1616_0AB5;

  // Specification values, typed in rather than taken from the packages
  localparam int unsigned SLOT_CYCLES = 16;
  localparam int unsigned RX_LATENCY_CYCLES = 37;
  localparam int unsigned CYCLES_IN_TQ = 5;
  localparam int unsigned DBA_REPORT_GAP = 16;
  localparam int unsigned LOOKUP_GAP = 2;
  localparam int unsigned THRESHOLD = 10;
  localparam logic [15:0] BROADCAST = 16'h7FFF;

  // Run
  localparam int unsigned NUM_ONUS = 40;
  localparam int unsigned ACTIVE_TO_START = 16;
  localparam int unsigned ACTIVE_FLOOR = 12;
  localparam longint RUN_CYCLES = 480_000;
  localparam longint PHASE_CYCLES = 30_000;
  localparam longint DRAIN_CYCLES = 4_000;
  localparam longint MAX_CYCLES = 1_500_000;
  localparam longint unsigned START_TQ = 64'hFFFF_E000;

  // Discovery, in cycles at the receiver
  localparam int unsigned DISC_PERIOD_TQ = 1_000;
  localparam int unsigned WINDOW_LEAD = 60;
  localparam int unsigned WINDOW_CYCLES = 2_500;
  localparam int unsigned WINDOW_MARGIN = 200;
  localparam int unsigned RESULT_DELAY = 500;
  localparam int unsigned REQS_PER_WINDOW = 4;

  // Paces of the DBA's report_ready: a one-cycle window every 16 cycles on a fixed grid,
  // 16 cycles after each REPORT taken, a random wait below 16, and always ready
  typedef enum int {
    DBA_GRID,
    DBA_PACED,
    DBA_RANDOM,
    DBA_FREE,
    DBA_MODES
  } dba_mode_e;

  typedef enum int {
    ONU_UNREGISTERED,
    ONU_REQUESTED,
    ONU_WAIT_GRANT,
    ONU_ACK_DUE,
    ONU_ACTIVE
  } onu_state_e;

  typedef enum int {
    CTRL_ACK,
    CTRL_NACK,
    CTRL_SOFTWARE
  } ctrl_source_e;

  typedef enum int {
    SENT_REPORT,
    SENT_REQ,
    SENT_ACK,
    SENT_NACK,
    SENT_KINDS
  } sent_kind_e;

  typedef struct {
    bit          valid;
    logic [31:0] data;
    logic [3:0]  keep;
    bit          sof;
    bit          eof;
    wire_llid_t  llid;
    bit          burst_end;
  } beat_t;

  typedef struct {
    mpcp_kind_e kind;
    wire_llid_t llid_wire;
    tq_t        timestamp;
    time_t      arrival;
    epoch_t     epoch;
    logic [7:0] flags;
  } parsed_t;

  typedef struct {
    report_t   report;
    int        id;
    longint    last_edge;
    dba_mode_e mode;
  } report_expect_t;

  typedef struct {
    llid_ctrl_t   ctrl;
    ctrl_source_e source;
    int           onu;
  } ctrl_expect_t;

  typedef struct {
    int          id;
    int unsigned cycles;
  } rtt_write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  time_t now;
  cfg_t cfg;
  beat_t beat;

  // Parser
  logic us_out_valid;
  logic [31:0] us_out_data;
  logic [3:0] us_out_keep;
  logic us_out_sof;
  logic us_out_eof;
  wire_llid_t us_out_llid;
  logic us_out_fcs_err;
  logic mpcp_valid;
  mpcp_rx_t mpcp;
  logic frame_valid;
  rx_frame_t frame;
  logic drop_valid;
  drop_reason_e drop_reason;
  logic parser_stat_valid;
  stat_event_t parser_stat;

  // Registration
  logic range_valid;
  logic range_ready;
  range_event_t range_event;
  logic drift_valid;
  drift_alarm_t drift;
  logic llid_ctrl_valid;
  logic llid_ctrl_ready;
  llid_ctrl_t llid_ctrl;
  logic disc_req_valid;
  logic disc_req_ready;
  discovery_req_t disc_req;
  logic disc_window_valid;
  discovery_window_t disc_window;
  logic ack_grant_valid;
  logic ack_grant_ready;
  grant_req_t ack_grant;
  logic disc_result_valid;
  discovery_result_t disc_result;
  logic register_valid;
  logic register_ready;
  register_desc_t register_desc;
  logic register_sent;
  logic [15:0] disc_random_range;
  logic dereg_cmd_valid;
  llid_t dereg_cmd_llid;
  logic [MAX_LLIDS-1:0] active;
  epoch_t [MAX_LLIDS-1:0] epoch;
  logic [3:0] backoff_exponent;
  logic [LLID_W:0] free_count;
  logic init_done_registration;
  logic registration_stat_valid;
  stat_event_t registration_stat;
  logic unregistered;
  logic stale_mpcpdu;
  logic req_outside_window;
  logic register_refusal;
  logic collision;
  logic deregistration;
  logic registration;
  logic config_error;

  // Ranging
  logic report_valid;
  logic report_ready;
  report_t report;
  logic rtt_req_valid;
  logic rtt_req_ready;
  llid_t rtt_req_llid;
  logic rtt_rsp_valid;
  rtt_t rtt_rsp;
  logic init_done_ranging;
  logic ranging_stat_valid;
  stat_event_t ranging_stat;

  always #1.6ns clk = ~clk;

  mo_us_parser #(
    .NUM_LLIDS(MAX_LLIDS)
  ) u_us_parser (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .now_i           (now),
    .us_in_valid_i   (beat.valid),
    .us_in_data_i    (beat.data),
    .us_in_keep_i    (beat.keep),
    .us_in_sof_i     (beat.sof),
    .us_in_eof_i     (beat.eof),
    .us_in_llid_i    (beat.llid),
    .us_burst_end_i  (beat.burst_end),
    .us_out_valid_o  (us_out_valid),
    .us_out_data_o   (us_out_data),
    .us_out_keep_o   (us_out_keep),
    .us_out_sof_o    (us_out_sof),
    .us_out_eof_o    (us_out_eof),
    .us_out_llid_o   (us_out_llid),
    .us_out_fcs_err_o(us_out_fcs_err),
    .mpcp_valid_o    (mpcp_valid),
    .mpcp_o          (mpcp),
    .frame_valid_o   (frame_valid),
    .frame_o         (frame),
    .drop_valid_o    (drop_valid),
    .drop_reason_o   (drop_reason),
    .stat_valid_o    (parser_stat_valid),
    .stat_o          (parser_stat)
  );

  mo_registration #(
    .NUM_LLIDS(MAX_LLIDS)
  ) u_registration (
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
    .llid_ctrl_valid_o   (llid_ctrl_valid),
    .llid_ctrl_ready_i   (llid_ctrl_ready),
    .llid_ctrl_o         (llid_ctrl),
    .disc_req_valid_o    (disc_req_valid),
    .disc_req_ready_i    (disc_req_ready),
    .disc_req_o          (disc_req),
    .disc_window_valid_i (disc_window_valid),
    .disc_window_i       (disc_window),
    .ack_grant_valid_o   (ack_grant_valid),
    .ack_grant_ready_i   (ack_grant_ready),
    .ack_grant_o         (ack_grant),
    .disc_result_valid_i (disc_result_valid),
    .disc_result_i       (disc_result),
    .register_valid_o    (register_valid),
    .register_ready_i    (register_ready),
    .register_o          (register_desc),
    .register_sent_i     (register_sent),
    .disc_random_range_o (disc_random_range),
    .dereg_cmd_valid_i   (dereg_cmd_valid),
    .dereg_cmd_llid_i    (dereg_cmd_llid),
    .active_o            (active),
    .epoch_o             (epoch),
    .backoff_exponent_o  (backoff_exponent),
    .free_count_o        (free_count),
    .init_done_o         (init_done_registration),
    .stat_valid_o        (registration_stat_valid),
    .stat_o              (registration_stat),
    .unregistered_o      (unregistered),
    .stale_mpcpdu_o      (stale_mpcpdu),
    .req_outside_window_o(req_outside_window),
    .register_refusal_o  (register_refusal),
    .collision_o         (collision),
    .deregistration_o    (deregistration),
    .registration_o      (registration),
    .config_error_o      (config_error)
  );

  mo_ranging u_ranging (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .event_valid_i  (range_valid),
    .event_ready_o  (range_ready),
    .event_i        (range_event),
    .report_valid_o (report_valid),
    .report_ready_i (report_ready),
    .report_o       (report),
    .drift_valid_o  (drift_valid),
    .drift_o        (drift),
    .rtt_req_valid_i(rtt_req_valid),
    .rtt_req_ready_o(rtt_req_ready),
    .rtt_req_llid_i (rtt_req_llid),
    .rtt_rsp_valid_o(rtt_rsp_valid),
    .rtt_rsp_o      (rtt_rsp),
    .init_done_o    (init_done_ranging),
    .stat_valid_o   (ranging_stat_valid),
    .stat_o         (ranging_stat)
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", NAME, reason);
    $fatal(1, reason);
  endfunction

  // Time in cycles since MPCP time zero, modulo the 2^32 TQ wrap
  localparam longint unsigned WRAP_CYCLES = longint'(CYCLES_IN_TQ) << 32;
  localparam longint unsigned START_CYCLES = START_TQ * CYCLES_IN_TQ;

  function automatic time_t time_of(longint unsigned cycles);
    time_t result;
    cycles = cycles % WRAP_CYCLES;
    result.tq = tq_t'(cycles / CYCLES_IN_TQ);
    result.phase = phase_t'(cycles % CYCLES_IN_TQ);
    return result;
  endfunction

  function automatic rtt_t rtt_of(int unsigned cycles);
    rtt_t result;
    result.tq = RTT_TQ_W'(cycles / CYCLES_IN_TQ);
    result.phase = phase_t'(cycles % CYCLES_IN_TQ);
    return result;
  endfunction

  // Population
  onu_state_e onu_state[NUM_ONUS];
  mac_t onu_mac[NUM_ONUS];
  int unsigned onu_rtt[NUM_ONUS];
  int onu_llid[NUM_ONUS];
  epoch_t onu_epoch[NUM_ONUS];
  longint onu_ack_due[NUM_ONUS];
  bit onu_nack[NUM_ONUS];
  logic [7:0] onu_pending[NUM_ONUS];

  // Registration model: epochs, pool, MPCPDUs still in the path per LLID
  epoch_t llid_epoch[MAX_LLIDS];
  bit llid_free[MAX_LLIDS];
  bit llid_held[MAX_LLIDS];
  int llid_onu[MAX_LLIDS];
  int llid_in_path[MAX_LLIDS];
  mac_t llid_mac[MAX_LLIDS];
  logic [7:0] llid_pending[MAX_LLIDS];

  // RTT table model: the value known to be written, and writes still on their way
  int unsigned rtt_written[MAX_LLIDS];
  int unsigned llid_reference[MAX_LLIDS];
  rtt_write_t rtt_on_way[MAX_LLIDS][$];

  // Expected outputs
  parsed_t parsed_expect[$];
  report_expect_t report_expect[$];
  ctrl_expect_t ctrl_expect[MAX_LLIDS][$];
  register_desc_t register_expect[MAX_LLIDS][$];
  grant_req_t ack_expect[$];
  longint sent_due[$];
  bit sent_accept[$];
  register_desc_t sent_desc[$];
  llid_t lookup_llids[$];

  // Stimulus state
  beat_t beats[$];
  longint unsigned cycle;
  longint run_start = -1;
  longint run_end;
  longint run_first;
  bit stimulus_on = 1'b1;
  dba_mode_e dba_mode = DBA_FREE;
  int next_event_id;
  int active_onus;
  int nacks_in_path;
  int commands_in_path;

  // Discovery as the timeline and burst monitor see it
  bit placement_wanted;
  longint placement_due;
  bit window_open;
  longint window_open_cycle;
  longint window_close_cycle;
  longint result_due;
  int reqs_in_window;

  // Handshakes seen at the last edge, for the drivers
  bit report_taken;
  bit ctrl_taken;
  bit lookup_taken;

  // Figures
  int unsigned sent_count[SENT_KINDS];
  int unsigned run_slots;
  int unsigned run_mpcpdus;
  int unsigned parsed_count;
  int unsigned reports_out;
  int unsigned lookups_checked;
  int unsigned lookups_on_way;
  int unsigned lookups_in_doubt;
  int unsigned windows;
  int unsigned software_deregistrations;
  int unsigned registrations_seen;
  int unsigned deregistrations_seen;
  int unsigned registrations_expected;
  int unsigned deregistrations_expected;
  int unsigned backlog_max;
  longint latency_max[DBA_MODES];
  int unsigned reports_by_mode[DBA_MODES];

  // Frame bytes to beats
  byte unsigned bytes[$];

  function automatic void put16(int offset, logic [15:0] value);
    bytes[offset]   = value[15:8];
    bytes[offset+1] = value[7:0];
  endfunction

  function automatic void put32(int offset, logic [31:0] value);
    put16(offset, value[31:16]);
    put16(offset + 2, value[15:0]);
  endfunction

  function automatic void push_frame(wire_llid_t llid);
    logic [31:0] fcs;
    bit burst_end;
    fcs = crc32_of(bytes, FRAME_BYTES - 4);
    for (int lane = 0; lane < 4; lane++) bytes[OFS_FCS+lane] = fcs[8*lane+:8];
    burst_end = chance(50);
    for (int index = 0; index < MPCPDU_BEATS; index++) begin
      beat_t slot;
      slot.valid = 1'b1;
      slot.keep = '1;
      slot.sof = index == 0;
      slot.eof = index == MPCPDU_BEATS - 1;
      slot.llid = llid;
      slot.burst_end = slot.eof && burst_end;
      for (int lane = 0; lane < 4; lane++) slot.data[8*lane+:8] = bytes[4*index+lane];
      beats.push_back(slot);
    end
  endfunction

  function automatic beat_t idle_beat();
    beat_t slot;
    slot.valid = 1'b0;
    slot.data = rand32();
    slot.keep = '1;
    slot.sof = 1'b0;
    slot.eof = 1'b0;
    slot.llid = 16'(rand32());
    slot.burst_end = 1'b0;
    return slot;
  endfunction

  // Header of one MPCPDU whose first beat is on us_in at edge sof_edge. The ONU stamps a TQ
  // edge of its own, and where the LLID has a reference we pick among the TQ edges that keep
  // the RTT below the drift threshold one whose RTT differs from every value the table may
  // hold, so that a look-up tells the writes apart.
  function automatic bit rtt_in_doubt(int llid, int unsigned cycles);
    if (rtt_written[llid] == cycles) return 1'b1;
    for (int index = 0; index < rtt_on_way[llid].size(); index++) begin
      if (rtt_on_way[llid][index].cycles == cycles) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void header(int onu, logic [15:0] opcode, longint unsigned sof_edge,
                                 int llid, output tq_t timestamp, output int unsigned rtt_cycles);
    longint unsigned arrival;
    longint unsigned stamp;
    longint unsigned choices[$];
    arrival = START_CYCLES + sof_edge - RX_LATENCY_CYCLES;
    stamp = (arrival - onu_rtt[onu]) / CYCLES_IN_TQ;
    if (llid >= 0) begin
      for (int step = -2; step <= 2; step++) begin
        int unsigned cycles;
        int difference;
        cycles = int'(arrival - (stamp + step) * CYCLES_IN_TQ);
        difference = int'(cycles) - int'(llid_reference[llid]);
        if (difference < 0) difference = -difference;
        if (difference < THRESHOLD && !rtt_in_doubt(llid, cycles)) choices.push_back(stamp + step);
      end
      if (choices.size() != 0) stamp = choices[rand_range(0, choices.size() - 1)];
      else lookups_in_doubt++;
    end
    timestamp = tq_t'(stamp % (longint'(1) << 32));
    rtt_cycles = int'(arrival - stamp * CYCLES_IN_TQ);
    bytes.delete();
    for (int index = 0; index < FRAME_BYTES; index++) bytes.push_back(8'h00);
    put16(OFS_DA, MAC_CONTROL_DA[47:32]);
    put32(OFS_DA + 2, MAC_CONTROL_DA[31:0]);
    put16(OFS_SA, onu_mac[onu][47:32]);
    put32(OFS_SA + 2, onu_mac[onu][31:0]);
    put16(OFS_ETHERTYPE, ETHERTYPE_MAC_CONTROL);
    put16(OFS_OPCODE, opcode);
    put32(OFS_TIMESTAMP, timestamp);
  endfunction

  function automatic void expect_parsed(mpcp_kind_e kind, wire_llid_t llid, tq_t timestamp,
                                        longint unsigned sof_edge, epoch_t epoch_field,
                                        logic [7:0] flags);
    parsed_t entry;
    entry.kind = kind;
    entry.llid_wire = llid;
    entry.timestamp = timestamp;
    entry.arrival = time_of(START_CYCLES + sof_edge - RX_LATENCY_CYCLES);
    entry.epoch = epoch_field;
    entry.flags = flags;
    parsed_expect.push_back(entry);
  endfunction

  function automatic void expect_rtt(llid_t llid, int unsigned rtt_cycles);
    rtt_on_way[llid].push_back('{id: next_event_id, cycles: rtt_cycles});
  endfunction

  // Pool: the lowest free LLID that is not held for the open window
  function automatic int lowest_free();
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      if (llid_free[llid] && !llid_held[llid]) return llid;
    end
    return -1;
  endfunction

  function automatic void free_llid(llid_t llid);
    llid_epoch[llid]++;
    llid_free[llid] = 1'b1;
    llid_held[llid] = window_open;
    llid_onu[llid]  = -1;
    register_expect[llid].push_back('{
        llid_wire: WIRE_LLID_W'(llid),
        destination_mac: llid_mac[llid],
        flag: REG_FLAG_DEREGISTER,
        pending_grants: llid_pending[llid],
        epoch: llid_epoch[llid]
    });
    deregistrations_expected++;
  endfunction

  // MPCPDU builders, each also updating the model in stream order
  function automatic void send_report(int onu, longint unsigned sof_edge);
    tq_t timestamp;
    int unsigned rtt_cycles;
    report_expect_t entry;
    llid_t llid;
    qmask_t bitmap;
    llid = llid_t'(onu_llid[onu]);
    header(onu, OPCODE_REPORT, sof_edge, int'(llid), timestamp, rtt_cycles);
    bitmap = qmask_t'(rand32());
    bytes[REPORT_OFS_QUEUE_COUNT] = 8'($countones(bitmap));
    bytes[REPORT_OFS_BITMAP] = bitmap;
    bytes[REPORT_OFS_EPOCH] = onu_epoch[onu];
    entry.report = '0;
    entry.report.llid = llid;
    entry.report.epoch = onu_epoch[onu];
    entry.report.bitmap = bitmap;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      qlen_t length;
      length = bitmap[queue] ? qlen_t'(rand32()) : '0;
      put16(REPORT_OFS_QUEUE_LENGTH + 2 * queue, length);
      entry.report.lengths[queue] = length;
    end
    push_frame(WIRE_LLID_W'(llid));
    expect_parsed(MPCP_REPORT, WIRE_LLID_W'(llid), timestamp, sof_edge, onu_epoch[onu], 8'h00);
    expect_rtt(llid, rtt_cycles);
    entry.id = next_event_id++;
    entry.last_edge = longint'(sof_edge) + MPCPDU_BEATS - 1;
    entry.mode = dba_mode;
    report_expect.push_back(entry);
    llid_in_path[llid]++;
    sent_count[SENT_REPORT]++;
  endfunction

  function automatic void send_register_req(int onu, longint unsigned sof_edge);
    tq_t timestamp;
    int unsigned rtt_cycles;
    int llid;
    llid = lowest_free();
    if (llid < 0) fail("the test ran the LLID pool dry");
    header(onu, OPCODE_REGISTER_REQ, sof_edge, -1, timestamp, rtt_cycles);
    onu_pending[onu] = 8'(rand_range(1, 16));
    bytes[REQ_OFS_FLAGS] = REQ_FLAG_REGISTER;
    bytes[REQ_OFS_PENDING_GRANTS] = onu_pending[onu];
    bytes[REQ_OFS_EPOCH] = 8'(rand32());
    push_frame(BROADCAST);
    expect_parsed(MPCP_REGISTER_REQ, BROADCAST, timestamp, sof_edge, bytes[REQ_OFS_EPOCH],
                  REQ_FLAG_REGISTER);

    llid_free[llid] = 1'b0;
    llid_epoch[llid]++;
    llid_onu[llid] = onu;
    llid_mac[llid] = onu_mac[onu];
    llid_pending[llid] = onu_pending[onu];
    register_expect[llid].push_back('{
        llid_wire: WIRE_LLID_W'(llid),
        destination_mac: onu_mac[onu],
        flag: REG_FLAG_ACCEPT,
        pending_grants: onu_pending[onu],
        epoch: llid_epoch[llid]
    });
    expect_rtt(llid_t'(llid), rtt_cycles);
    llid_reference[llid] = rtt_cycles;
    next_event_id++;
    onu_state[onu] = ONU_REQUESTED;
    onu_llid[onu]  = llid;
    onu_epoch[onu] = llid_epoch[llid];
    reqs_in_window++;
    sent_count[SENT_REQ]++;
  endfunction

  function automatic void send_register_ack(int onu, longint unsigned sof_edge);
    tq_t timestamp;
    int unsigned rtt_cycles;
    llid_t llid;
    logic [7:0] flag;
    llid = llid_t'(onu_llid[onu]);
    flag = onu_nack[onu] ? ACK_FLAG_NACK : ACK_FLAG_ACK;
    header(onu, OPCODE_REGISTER_ACK, sof_edge, int'(llid), timestamp, rtt_cycles);
    bytes[ACK_OFS_FLAG] = flag;
    bytes[ACK_OFS_EPOCH] = onu_epoch[onu];
    put16(ACK_OFS_LLID, WIRE_LLID_W'(llid));
    put16(ACK_OFS_SYNC_TIME, 16'(rand32()));
    push_frame(WIRE_LLID_W'(llid));
    expect_parsed(MPCP_REGISTER_ACK, WIRE_LLID_W'(llid), timestamp, sof_edge, onu_epoch[onu], flag);
    if (onu_nack[onu]) begin
      free_llid(llid);
      ctrl_expect[llid].push_back('{
          ctrl: '{op: LLID_DEREGISTER, llid: llid, epoch: llid_epoch[llid]},
          source: CTRL_NACK,
          onu: onu
      });
      onu_state[onu] = ONU_UNREGISTERED;
      nacks_in_path++;
      sent_count[SENT_NACK]++;
    end else begin
      ctrl_expect[llid].push_back('{
          ctrl: '{op: LLID_ACTIVATE, llid: llid, epoch: llid_epoch[llid]},
          source: CTRL_ACK,
          onu: onu
      });
      expect_rtt(llid, rtt_cycles);
      next_event_id++;
      llid_in_path[llid]++;
      onu_state[onu] = ONU_ACTIVE;
      active_onus++;
      registrations_expected++;
      sent_count[SENT_ACK]++;
    end
  endfunction

  // Software deregistration of an ONU with nothing in the path, outside any window
  function automatic bit software_deregistration();
    int candidates[$];
    int onu;
    llid_t llid;
    if (window_open || placement_wanted || active_onus <= ACTIVE_FLOOR) return 1'b0;
    for (int index = 0; index < NUM_ONUS; index++) begin
      if (onu_state[index] == ONU_ACTIVE && llid_in_path[onu_llid[index]] == 0) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return 1'b0;
    onu = candidates[rand_range(0, candidates.size() - 1)];
    llid = llid_t'(onu_llid[onu]);
    free_llid(llid);
    ctrl_expect[llid].push_back('{
        ctrl: '{op: LLID_DEREGISTER, llid: llid, epoch: llid_epoch[llid]},
        source: CTRL_SOFTWARE,
        onu: onu
    });
    onu_state[onu] = ONU_UNREGISTERED;
    active_onus--;
    commands_in_path++;
    software_deregistrations++;
    dereg_cmd_llid = llid;
    return 1'b1;
  endfunction

  // Content of the next 16-cycle slot
  function automatic void next_slot(longint unsigned sof_edge);
    int due_acks[$];
    int joiners[$];
    int active_list[$];
    bit req_allowed;
    bit nack_allowed;
    longint arrival;

    arrival = longint'(sof_edge) - RX_LATENCY_CYCLES;
    req_allowed = window_open && reqs_in_window < REQS_PER_WINDOW &&
        arrival >= window_open_cycle && arrival < window_close_cycle - WINDOW_MARGIN;
    nack_allowed = !placement_wanted && !(window_open && longint'(cycle) > window_close_cycle);
    for (int onu = 0; onu < NUM_ONUS; onu++) begin
      if (onu_state[onu] == ONU_ACK_DUE && onu_ack_due[onu] <= longint'(cycle) &&
          (nack_allowed || !onu_nack[onu])) begin
        due_acks.push_back(onu);
      end
      if (onu_state[onu] == ONU_UNREGISTERED) joiners.push_back(onu);
      if (onu_state[onu] == ONU_ACTIVE) active_list.push_back(onu);
    end

    if (run_start >= 0) run_slots++;
    if (due_acks.size() != 0 && chance(50)) begin
      send_register_ack(due_acks[rand_range(0, due_acks.size() - 1)], sof_edge);
    end else if (req_allowed && joiners.size() != 0 && chance(active_list.size() < 4 ? 60 : 8)) begin
      send_register_req(joiners[rand_range(0, joiners.size() - 1)], sof_edge);
    end else if (active_list.size() != 0) begin
      send_report(active_list[rand_range(0, active_list.size() - 1)], sof_edge);
    end else begin
      for (int index = 0; index < SLOT_CYCLES; index++) beats.push_back(idle_beat());
      return;
    end
    if (run_start >= 0) run_mpcpdus++;
  endfunction

  // Outputs at every edge
  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    report_taken = 1'b0;
    ctrl_taken   = 1'b0;
    lookup_taken = 1'b0;
    if (rst_n) begin
      // Parser
      if (drop_valid) fail($sformatf("parser dropped an MPCPDU, reason %s", drop_reason.name()));
      if (us_out_valid) fail("an MPCPDU beat reached the MAC output");
      if (mpcp_valid) begin
        parsed_t want;
        if (parsed_expect.size() == 0) fail("parser decoded an MPCPDU nobody sent");
        want = parsed_expect.pop_front();
        if (mpcp.kind != want.kind || mpcp.llid_wire != want.llid_wire ||
            mpcp.timestamp != want.timestamp || mpcp.epoch != want.epoch ||
            (want.kind != MPCP_REPORT && mpcp.flags != want.flags)) begin
          fail($sformatf("parser output %s llid %h differs from the frame sent", mpcp.kind.name(),
                         mpcp.llid_wire));
        end
        if (mpcp.arrival != want.arrival) begin
          fail($sformatf("arrival stamp %0d.%0d, expected %0d.%0d (first beat minus %0d cycles)",
                         mpcp.arrival.tq, mpcp.arrival.phase, want.arrival.tq, want.arrival.phase,
                         RX_LATENCY_CYCLES));
        end
        parsed_count++;
      end

      // Registration events that this traffic must never cause
      if (unregistered || stale_mpcpdu || req_outside_window || register_refusal || config_error)
        fail("registration dropped or refused an MPCPDU");
      if (collision) fail("collision pulse without a collision");
      if (registration) registrations_seen++;
      if (deregistration) deregistrations_seen++;

      // REPORTs at the DBA, in arrival order
      if (report_valid && report_ready) begin
        report_expect_t want;
        longint latency;
        if (report_expect.size() == 0) fail("REPORT at the DBA that was never sent");
        want = report_expect.pop_front();
        if (report != want.report) begin
          fail($sformatf("REPORT llid %0d epoch %0d, expected llid %0d epoch %0d or other fields",
                         report.llid, report.epoch, want.report.llid, want.report.epoch));
        end
        while (rtt_on_way[report.llid].size() != 0 && rtt_on_way[report.llid][0].id <= want.id) begin
          rtt_write_t write;
          write = rtt_on_way[report.llid].pop_front();
          rtt_written[report.llid] = write.cycles;
        end
        llid_in_path[report.llid]--;
        latency = longint'(cycle) - want.last_edge;
        if (latency > latency_max[want.mode]) latency_max[want.mode] = latency;
        reports_by_mode[want.mode]++;
        reports_out++;
        report_taken = 1'b1;
      end
      if (report_expect.size() > backlog_max) backlog_max = report_expect.size();

      // Activations and deregistrations, in order per LLID
      if (llid_ctrl_valid && llid_ctrl_ready) begin
        ctrl_expect_t want;
        if (ctrl_expect[llid_ctrl.llid].size() == 0) begin
          fail($sformatf("%s of llid %0d not expected", llid_ctrl.op.name(), llid_ctrl.llid));
        end
        want = ctrl_expect[llid_ctrl.llid].pop_front();
        if (llid_ctrl != want.ctrl) begin
          fail($sformatf("%s llid %0d epoch %0d, expected %s epoch %0d", llid_ctrl.op.name(),
                         llid_ctrl.llid, llid_ctrl.epoch, want.ctrl.op.name(), want.ctrl.epoch));
        end
        case (want.source)
          CTRL_ACK: llid_in_path[llid_ctrl.llid]--;
          CTRL_NACK: nacks_in_path--;
          default: commands_in_path--;
        endcase
        ctrl_taken = 1'b1;
      end

      // REGISTERs, in order per LLID, each sent some cycles after the builder takes it
      if (register_valid && register_ready) begin
        register_desc_t want;
        llid_t llid;
        longint due;
        llid = register_desc.llid_wire[LLID_W-1:0];
        if (register_desc.llid_wire >= WIRE_LLID_W'(MAX_LLIDS) ||
            register_expect[llid].size() == 0) begin
          fail($sformatf("REGISTER %s to llid %h not expected", register_desc.flag.name(),
                         register_desc.llid_wire));
        end
        want = register_expect[llid].pop_front();
        if (register_desc != want) begin
          fail($sformatf("REGISTER %s llid %0d epoch %0d, expected %s epoch %0d",
                         register_desc.flag.name(), llid, register_desc.epoch, want.flag.name(),
                         want.epoch));
        end
        due = longint'(cycle) + rand_range(20, 80);
        if (sent_due.size() != 0 && due <= sent_due[$]) due = sent_due[$] + 1;
        sent_due.push_back(due);
        sent_accept.push_back(register_desc.flag == REG_FLAG_ACCEPT);
        sent_desc.push_back(register_desc);
        if (register_desc.flag == REG_FLAG_ACCEPT) onu_state[llid_onu[llid]] = ONU_WAIT_GRANT;
      end

      // REGISTER_ACK grants, in the order the REGISTERs went out
      if (ack_grant_valid && ack_grant_ready) begin
        grant_req_t want;
        int onu;
        if (ack_expect.size() == 0) fail("REGISTER_ACK grant not expected");
        want = ack_expect.pop_front();
        if (ack_grant.kind != GRANT_REG_ACK || ack_grant.llid != want.llid ||
            ack_grant.epoch != want.epoch) begin
          fail($sformatf("REGISTER_ACK grant llid %0d epoch %0d, expected llid %0d epoch %0d",
                         ack_grant.llid, ack_grant.epoch, want.llid, want.epoch));
        end
        onu = llid_onu[ack_grant.llid];
        onu_state[onu] = ONU_ACK_DUE;
        onu_ack_due[onu] = longint'(cycle) + rand_range(30, 400);
        onu_nack[onu] = chance(15);
      end

      // Discovery window requests
      if (disc_req_valid && disc_req_ready) begin
        if (placement_wanted || window_open) fail("window requested while one is in progress");
        placement_wanted = 1'b1;
        placement_due = longint'(cycle) + rand_range(10, 100);
      end

      // RTT look-ups: the table may hold the last known value or any write on its way, and
      // a hit on a write on its way settles every write before it
      if (rtt_req_valid && rtt_req_ready) begin
        lookup_llids.push_back(rtt_req_llid);
        lookup_taken = 1'b1;
      end
      if (rtt_rsp_valid) begin
        llid_t llid;
        int hit;
        if (lookup_llids.size() == 0) fail("RTT response without a look-up");
        llid = lookup_llids.pop_front();
        hit  = -2;
        if (rtt_rsp == rtt_of(rtt_written[llid])) hit = -1;
        for (int index = 0; index < rtt_on_way[llid].size() && hit == -2; index++) begin
          if (rtt_rsp == rtt_of(rtt_on_way[llid][index].cycles)) hit = index;
        end
        if (hit == -2) begin
          fail($sformatf("llid %0d RTT %0d.%0d, expected %0d cycles or a write on its way", llid,
                         rtt_rsp.tq, rtt_rsp.phase, rtt_written[llid]));
        end
        if (hit >= 0) begin
          lookups_on_way++;
          for (int index = 0; index <= hit; index++) begin
            rtt_write_t write;
            write = rtt_on_way[llid].pop_front();
            rtt_written[llid] = write.cycles;
          end
        end
        lookups_checked++;
      end

      if (drift_valid || ranging_stat_valid) begin
        fail($sformatf("drift alarm on llid %0d, no ONU drifts", drift.llid));
      end
    end
  end

  // Drivers, one cycle at a time
  int unsigned report_hold;
  int unsigned grid_phase;
  int unsigned ctrl_hold;
  int unsigned lookup_wait;

  task automatic drive_cycle();
    longint now_cycle;
    now_cycle = longint'(cycle);

    // DBA: a REPORT taken, then ready again at most 16 cycles later
    if (report_taken) begin
      case (dba_mode)
        DBA_PACED:  report_hold = DBA_REPORT_GAP - 1;
        DBA_RANDOM: report_hold = rand_range(0, DBA_REPORT_GAP - 1);
        default:    report_hold = 0;
      endcase
    end else if (report_hold != 0) begin
      report_hold--;
    end
    report_ready = report_hold == 0;
    if (dba_mode == DBA_GRID) report_ready = (cycle + 1 + grid_phase) % DBA_REPORT_GAP == 0;
    if (ctrl_taken) ctrl_hold = rand_range(0, 3);
    else if (ctrl_hold != 0) ctrl_hold--;
    llid_ctrl_ready = ctrl_hold == 0;

    // Timeline: REGISTER_ACK grants and window requests taken when its input is free
    ack_grant_ready = chance(50);
    disc_req_ready = chance(30);

    // Builder: REGISTERs taken and sent
    register_ready = chance(60);
    register_sent = 1'b0;
    if (sent_due.size() != 0 && sent_due[0] <= now_cycle) begin
      register_desc_t desc;
      void'(sent_due.pop_front());
      desc = sent_desc.pop_front();
      register_sent = 1'b1;
      if (sent_accept.pop_front()) begin
        grant_req_t grant;
        grant = '0;
        grant.kind = GRANT_REG_ACK;
        grant.llid = desc.llid_wire[LLID_W-1:0];
        grant.epoch = desc.epoch;
        ack_expect.push_back(grant);
      end
    end

    // Timeline look-ups at their full rate of one every 2 cycles, with an odd gap now and then
    // so that they meet every step of the event sequence
    rtt_req_valid = 1'b0;
    if (lookup_taken) lookup_wait = chance(2) ? LOOKUP_GAP : LOOKUP_GAP - 1;
    else if (lookup_wait != 0) lookup_wait--;
    if (lookup_wait == 0 && init_done_ranging) begin
      rtt_req_valid = 1'b1;
      if (chance(60) && report_expect.size() != 0) begin
        rtt_req_llid = report_expect[$].report.llid;
      end else if (chance(50)) begin
        rtt_req_llid = llid_t'(rand_range(0, 47));
      end else begin
        rtt_req_llid = llid_t'(rand32());
      end
    end

    // Window placed once no deregistration is on its way, result after its close
    disc_window_valid = 1'b0;
    disc_result_valid = 1'b0;
    if (placement_wanted && now_cycle >= placement_due && nacks_in_path == 0 &&
        commands_in_path == 0) begin
      placement_wanted = 1'b0;
      window_open = 1'b1;
      window_open_cycle = now_cycle + 1 + WINDOW_LEAD;
      window_close_cycle = window_open_cycle + WINDOW_CYCLES;
      result_due = window_close_cycle + RESULT_DELAY;
      reqs_in_window = 0;
      disc_window_valid = 1'b1;
      disc_window.open_time = time_of(START_CYCLES + window_open_cycle);
      disc_window.close_time = time_of(START_CYCLES + window_close_cycle);
      windows++;
    end else if (window_open && now_cycle >= result_due && nacks_in_path == 0) begin
      window_open = 1'b0;
      disc_result_valid = 1'b1;
      disc_result = '{collision: 1'b0, any_burst: reqs_in_window != 0};
      for (int llid = 0; llid < MAX_LLIDS; llid++) llid_held[llid] = 1'b0;
    end

    dereg_cmd_valid = 1'b0;
    if (stimulus_on && run_start >= 0 && !disc_window_valid && !disc_result_valid && chance(1) &&
        chance(20)) begin
      dereg_cmd_valid = software_deregistration();
    end

    // Upstream, one 64-byte MPCPDU every 16 cycles
    if (beats.size() == 0 && stimulus_on && init_done_registration) begin
      next_slot(cycle + 1);
    end
    beat = beats.size() != 0 ? beats.pop_front() : idle_beat();
    now  = time_of(START_CYCLES + cycle + 1);
  endtask

  initial begin
    string mode_names[DBA_MODES];
    mode_names = '{"one cycle in 16", "16 cycles after each", "random below 16", "always ready"};
    rng_state = SEED;

    cfg = '0;
    cfg.sched_enable = 1'b1;
    cfg.discovery_enable = 1'b1;
    cfg.drift_threshold_cycles = 16'(THRESHOLD);
    cfg.disc_period_tq = DISC_PERIOD_TQ;
    cfg.disc_rtt_range_tq = 16'd400;
    cfg.disc_random_base_tq = 16'd64;
    cfg.disc_max_exponent = 4'd4;
    cfg.disc_req_length_tq = 16'd20;
    cfg.watchdog_timeout_tq = 32'h4000_0000;
    cfg.ack_timeout_tq = 32'h4000_0000;

    for (int onu = 0; onu < NUM_ONUS; onu++) begin
      onu_state[onu] = ONU_UNREGISTERED;
      onu_mac[onu] = {24'h02_0A_11, 24'(rand32())} ^ mac_t'(onu);
      onu_rtt[onu] = rand_range(0, 62_000);
      onu_llid[onu] = -1;
    end
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      llid_free[llid] = 1'b1;
      llid_onu[llid] = -1;
      llid_epoch[llid] = '0;
    end

    beat = idle_beat();
    now = time_of(START_CYCLES);
    report_ready = 1'b1;
    llid_ctrl_ready = 1'b1;
    ack_grant_ready = 1'b0;
    disc_req_ready = 1'b0;
    register_ready = 1'b0;
    register_sent = 1'b0;
    disc_window_valid = 1'b0;
    disc_window = '0;
    disc_result_valid = 1'b0;
    disc_result = '0;
    dereg_cmd_valid = 1'b0;
    dereg_cmd_llid = '0;
    rtt_req_valid = 1'b0;
    rtt_req_llid = '0;

    // Reset, and a clock that starts below the 2^32 TQ wrap
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    while (1) begin
      @(posedge clk);
      #1;
      if (cycle > MAX_CYCLES) fail("watchdog");

      // The measured run starts once enough ONUs are active and changes the DBA's pace
      if (run_start < 0 && active_onus >= ACTIVE_TO_START) begin
        run_start = longint'(cycle);
        run_first = run_start;
        run_slots = 0;
        run_mpcpdus = 0;
      end
      if (run_start >= 0) begin
        longint phase;
        phase = (longint'(cycle) - run_start) / PHASE_CYCLES;
        case (phase % 6)
          0, 2, 4: dba_mode = DBA_GRID;
          1:       dba_mode = DBA_PACED;
          3:       dba_mode = DBA_RANDOM;
          default: dba_mode = DBA_FREE;
        endcase
        if ((longint'(cycle) - run_start) % PHASE_CYCLES == 0) begin
          grid_phase = rand_range(0, DBA_REPORT_GAP - 1);
        end
        if (longint'(cycle) - run_start >= RUN_CYCLES) stimulus_on = 1'b0;
      end
      if (!stimulus_on && beats.size() == 0) break;
      drive_cycle();
    end

    // Drain with the DBA at its slowest, then read every RTT
    run_end   = longint'(cycle);
    run_start = -1;
    dba_mode  = DBA_GRID;
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      #1;
      drive_cycle();
    end
    if (report_expect.size() != 0) fail($sformatf("%0d REPORTs lost", report_expect.size()));
    if (parsed_expect.size() != 0) fail($sformatf("%0d MPCPDUs lost in the parser", parsed_expect.size()));
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      if (ctrl_expect[llid].size() != 0) fail($sformatf("llid %0d control request lost", llid));
      if (register_expect[llid].size() != 0) fail($sformatf("llid %0d REGISTER lost", llid));
    end
    if (ack_expect.size() != 0) fail("REGISTER_ACK grant lost");
    if (registrations_seen != registrations_expected ||
        deregistrations_seen != deregistrations_expected) begin
      fail($sformatf("%0d registrations and %0d deregistrations, expected %0d and %0d",
                     registrations_seen, deregistrations_seen, registrations_expected,
                     deregistrations_expected));
    end

    // Final RTTs, each the last one written
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      if (rtt_on_way[llid].size() != 0) begin
        rtt_written[llid] = rtt_on_way[llid][$].cycles;
        rtt_on_way[llid].delete();
      end
    end
    rtt_req_valid = 1'b0;
    @(posedge clk);
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      #1;
      rtt_req_valid = 1'b1;
      rtt_req_llid  = llid_t'(llid);
      @(posedge clk);
      #1;
      rtt_req_valid = 1'b0;
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (lookup_llids.size() != 0) fail("RTT look-ups left unanswered");

    $display("%s: %0d MPCPDUs in %0d slots of 16 cycles from cycle %0d to %0d (%0d REPORTs, %0d REGISTER_REQs, %0d ACKs, %0d nacks), %0d windows, %0d software deregistrations",
             NAME, run_mpcpdus, run_slots, run_first, run_end, sent_count[SENT_REPORT], sent_count[SENT_REQ],
             sent_count[SENT_ACK], sent_count[SENT_NACK], windows, software_deregistrations);
    for (int mode = 0; mode < DBA_MODES; mode++) begin
      $display("%s: DBA ready %s, %0d REPORTs, last beat to DBA at most %0d cycles", NAME,
               mode_names[mode], reports_by_mode[mode], latency_max[mode]);
    end
    $display("%s: %0d RTT look-ups checked, %0d of them caught a write on its way, %0d MPCPDUs with an RTT the table already held, REPORT backlog at most %0d",
             NAME, lookups_checked, lookups_on_way, lookups_in_doubt, backlog_max);
    if (run_mpcpdus != run_slots) fail("a slot of the measured run carried no MPCPDU");
    if (sent_count[SENT_NACK] == 0 || software_deregistrations == 0 || sent_count[SENT_REQ] < 20)
      fail("the run reached too few registrations, nacks or software deregistrations");
    for (int mode = 0; mode < DBA_MODES; mode++) begin
      if (reports_by_mode[mode] == 0) fail($sformatf("DBA pace %s never ran", mode_names[mode]));
    end
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
