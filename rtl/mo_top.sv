// Mellen-OLT top level: one PON port's upstream scheduling and control plane
module mo_top
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS,
  // The OFDMA file list defines MO_VARIANT_OFDMA, because Verilator and slang
  // spell an enum override on the command line differently
`ifdef MO_VARIANT_OFDMA
  parameter variant_e    VARIANT   = VARIANT_OFDMA
`else
  parameter variant_e    VARIANT   = VARIANT_TDMA
`endif
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // downstream from MAC
  input  logic                    ds_in_valid_i,
  output logic                    ds_in_ready_o,
  input  logic [            31:0] ds_in_data_i,
  input  logic [             3:0] ds_in_keep_i,
  input  logic                    ds_in_sof_i,
  input  logic                    ds_in_eof_i,
  input  logic [            15:0] ds_in_llid_i,
  // downstream to PCS
  output logic                    ds_out_valid_o,
  input  logic                    ds_out_ready_i,
  output logic [            31:0] ds_out_data_o,
  output logic [             3:0] ds_out_keep_o,
  output logic                    ds_out_sof_o,
  output logic                    ds_out_eof_o,
  output logic [            15:0] ds_out_llid_o,
  // upstream from PCS
  input  logic                    us_in_valid_i,
  input  logic [            31:0] us_in_data_i,
  input  logic [             3:0] us_in_keep_i,
  input  logic                    us_in_sof_i,
  input  logic                    us_in_eof_i,
  input  logic [            15:0] us_in_llid_i,
  input  logic                    us_burst_start_i,
  input  logic                    us_burst_end_i,
  // upstream to MAC
  output logic                    us_out_valid_o,
  output logic [            31:0] us_out_data_o,
  output logic [             3:0] us_out_keep_o,
  output logic                    us_out_sof_o,
  output logic                    us_out_eof_o,
  output logic [            15:0] us_out_llid_o,
  output logic                    us_out_fcs_err_o,
  // burst receiver
  output logic                    brx_reset_o,
  // AXI4-Lite configuration
  input  logic                    s_axil_awvalid_i,
  output logic                    s_axil_awready_o,
  input  logic [  AXI_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [             2:0] s_axil_awprot_i,
  input  logic                    s_axil_wvalid_i,
  output logic                    s_axil_wready_o,
  input  logic [  AXI_DATA_W-1:0] s_axil_wdata_i,
  input  logic [AXI_DATA_W/8-1:0] s_axil_wstrb_i,
  output logic                    s_axil_bvalid_o,
  input  logic                    s_axil_bready_i,
  output logic [             1:0] s_axil_bresp_o,
  input  logic                    s_axil_arvalid_i,
  output logic                    s_axil_arready_o,
  input  logic [  AXI_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [             2:0] s_axil_arprot_i,
  output logic                    s_axil_rvalid_o,
  input  logic                    s_axil_rready_i,
  output logic [  AXI_DATA_W-1:0] s_axil_rdata_o,
  output logic [             1:0] s_axil_rresp_o,
  // interrupt
  output logic                    irq_o
);

  `include "mo_assert.svh"

  // The RAM wrapper maps 256 LLIDs or small proof sizes whose tables fit in
  // flops
  `MO_STATIC_ASSERT(NUM_LLIDS >= 2 && (NUM_LLIDS <= 16 || NUM_LLIDS == MAX_LLIDS),
                    "mo_top: NUM_LLIDS must be 2 to 16 or 256")

  // Reset
  logic rst_n;

  mo_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Configuration and time
  cfg_t                                   cfg;
  time_t                                  now;
  logic                                   cycle_boundary;
  logic              [TQ_W+BOUNDARY_FRACTION_W-1:0] last_boundary;
  logic                                   time_load;
  tq_t                                    time_load_value;

  // LLID state
  logic              [     NUM_LLIDS-1:0] active;
  epoch_t            [     NUM_LLIDS-1:0] epoch;

  // Parser outputs
  logic                                   mpcp_valid;
  mpcp_rx_t                               mpcp;
  logic                                   frame_valid;
  rx_frame_t                              frame;
  logic                                   drop_valid;
  drop_reason_e                           drop_reason;

  // Registration to ranging, DBA, timeline and builder
  logic                                   range_valid;
  logic                                   range_ready;
  range_event_t                           range_event;
  logic                                   drift_valid;
  drift_alarm_t                           drift;
  logic                                   llid_ctrl_valid;
  logic                                   llid_ctrl_ready;
  llid_ctrl_t                             llid_ctrl;
  logic                                   disc_req_valid;
  logic                                   disc_req_ready;
  discovery_req_t                         disc_req;
  logic                                   disc_window_valid;
  discovery_window_t                      disc_window;
  logic                                   ack_grant_valid;
  logic                                   ack_grant_ready;
  grant_req_t                             ack_grant;
  logic                                   disc_result_valid;
  discovery_result_t                      disc_result;
  logic                                   register_valid;
  logic                                   register_ready;
  register_desc_t                         register_desc;
  logic                                   register_sent;
  logic              [              15:0] disc_random_range;
  logic                                   dereg_cmd_valid;
  llid_t                                  dereg_cmd_llid;
  logic              [               3:0] backoff_exponent;
  logic              [          LLID_W:0] free_count;

  // Ranging to DBA and timeline
  logic                                   report_valid;
  logic                                   report_ready;
  report_t                                report;
  logic                                   rtt_req_valid;
  logic                                   rtt_req_ready;
  llid_t                                  rtt_req_llid;
  logic                                   rtt_rsp_valid;
  rtt_t                                   rtt_rsp;

  // DBA
  logic                                   completion_valid;
  logic                                   completion_ready;
  completion_t                            completion;
  logic                                   refund_valid;
  logic                                   refund_ready;
  refund_t                                refund;
  logic                                   table_req;
  llid_t                                  table_llid;
  sla_entry_t                             table_sla;
  llid_entry_t                            table_llid_entry;
  logic                                   grant_valid;
  logic                                   grant_ready;
  grant_req_t                             grant;

  // Timeline, builder and burst monitor
  logic                                   expect_valid;
  logic                                   expect_ready;
  expect_t                                expect_entry;
  exp_index_t                             expect_index;
  logic                                   gate_valid;
  logic                                   gate_ready;
  logic                                   builder_gate_ready;
  gate_desc_t                             gate;
  logic                                   move_valid;
  logic                                   move_ready;
  gate_desc_t                             move;
  logic                                   move_pending;
  logic                                   cancel_valid;
  cancel_t                                cancel;
  logic                                   cancel_refused;
  logic                                   gate_waiting;
  logic                                   monitor_completion_valid;
  logic                                   monitor_completion_ready;
  completion_t                            monitor_completion;

  // Timeline inputs, which the OFDMA allocator takes over in that build
  logic                                   timeline_grant_valid;
  logic                                   timeline_grant_ready;
  logic                                   timeline_ack_valid;
  logic                                   timeline_ack_ready;
  logic                                   timeline_move_valid;
  logic                                   timeline_move_ready;
  logic                                   timeline_move_pending;
  logic                                   timeline_rtt_req_valid;
  logic                                   timeline_rtt_req_ready;
  llid_t                                  timeline_rtt_req_llid;
  logic                                   timeline_rtt_rsp_valid;
  logic                                   timeline_refund_valid;
  refund_t                                timeline_refund;

  // OFDMA frames and member GATEs
  logic                                   frame_req_valid;
  logic                                   frame_req_ready;
  ofdma_frame_req_t                       frame_req;
  logic                                   frame_placed_valid;
  ofdma_frame_placed_t                    frame_placed;
  logic                                   member_valid;
  logic                                   member_ready;
  gate_desc_t                             member;
  logic                                   member_waiting;
  logic                                   member_cancel_valid;
  logic                                   member_cancel_refused;
  logic                                   verdict_valid;
  frame_verdict_t                         verdict;

  // Control frames to the mux
  logic                                   ctl_valid;
  logic                                   ctl_ready;
  logic              [              31:0] ctl_data;
  logic                                   ctl_sof;
  logic                                   ctl_eof;
  wire_llid_t                             ctl_llid;
  logic                                   ctl_wait_fill;
  tq_t                                    ctl_wait_target;
  logic                                   ctl_coming;
  logic                                   ctl_started;
  logic                                   ctl_refused;

  // Registers and tables
  logic                                   swap_request;
  logic                                   swap_pending;
  logic                                   swap_refused;
  events_t                                register_events;
  logic                                   active_check_request;
  logic                                   active_check_done;
  logic                                   active_check_pass;
  cal_count_t                             active_cal_count;
  logic                                   table_req_valid;
  logic                                   table_req_ready;
  table_select_e                          table_select;
  logic              [               7:0] table_index;
  logic                                   table_write;
  logic              [             127:0] table_wdata;
  logic                                   table_rsp_valid;
  logic              [             127:0] table_rdata;
  logic                                   stat_read_valid;
  llid_t                                  stat_read_llid;
  stat_counter_e                          stat_read_counter;
  logic                                   stat_read_done;
  logic              [STAT_COUNTER_W-1:0] stat_read_data;

  // Calendar
  calendar_bank_t    [               1:0] cal_banks;
  cal_count_t        [               1:0] cal_counts;
  cal_starts_t       [               1:0] cal_block_starts;
  logic                                   cal_active_bank;
  logic                                   cal_release_bank;
  cal_count_t                             table_cal_count;
  llid_t                                  cal_lookup_llid;
  cal_count_t                             cal_lookup_count;

  // Statistics sources
  typedef enum int unsigned {
    SOURCE_PARSER       = 0,
    SOURCE_REGISTRATION = 1,
    SOURCE_RANGING      = 2,
    SOURCE_DBA          = 3,
    SOURCE_BUILDER      = 4,
    SOURCE_MONITOR      = 5,
    SOURCE_MEMBERS      = 6
  } stat_source_e;

  logic        [NUM_STAT_SOURCES-1:0] stat_valid;
  logic        [NUM_STAT_SOURCES-1:0] stat_ready;
  stat_event_t [NUM_STAT_SOURCES-1:0] stat;

  // Status and events
  events_t                            events;
  logic                               init_done_registration;
  logic                               init_done_ranging;
  logic                               init_done_dba;
  logic                               init_done_statistics;
  logic                               init_done_tables;
  logic                               statistics_overflow;

  mo_time_base u_time_base (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .time_load_i      (time_load),
    .time_load_value_i(time_load_value),
    .now_o            (now),
    .cycle_boundary_o (cycle_boundary),
    .last_boundary_o  (last_boundary)
  );

  mo_us_parser #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_us_parser (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .now_i           (now),
    .us_in_valid_i   (us_in_valid_i),
    .us_in_data_i    (us_in_data_i),
    .us_in_keep_i    (us_in_keep_i),
    .us_in_sof_i     (us_in_sof_i),
    .us_in_eof_i     (us_in_eof_i),
    .us_in_llid_i    (us_in_llid_i),
    .us_burst_end_i  (us_burst_end_i),
    .us_out_valid_o  (us_out_valid_o),
    .us_out_data_o   (us_out_data_o),
    .us_out_keep_o   (us_out_keep_o),
    .us_out_sof_o    (us_out_sof_o),
    .us_out_eof_o    (us_out_eof_o),
    .us_out_llid_o   (us_out_llid_o),
    .us_out_fcs_err_o(us_out_fcs_err_o),
    .mpcp_valid_o    (mpcp_valid),
    .mpcp_o          (mpcp),
    .frame_valid_o   (frame_valid),
    .frame_o         (frame),
    .drop_valid_o    (drop_valid),
    .drop_reason_o   (drop_reason),
    .stat_valid_o    (stat_valid[SOURCE_PARSER]),
    .stat_o          (stat[SOURCE_PARSER])
  );

  mo_registration #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_registration (
    .clk_i               (clk_i),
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
    .cal_lookup_llid_o   (cal_lookup_llid),
    .cal_lookup_count_i  (cal_lookup_count),
    .active_o            (active),
    .epoch_o             (epoch),
    .backoff_exponent_o  (backoff_exponent),
    .free_count_o        (free_count),
    .init_done_o         (init_done_registration),
    .stat_valid_o        (stat_valid[SOURCE_REGISTRATION]),
    .stat_o              (stat[SOURCE_REGISTRATION]),
    .unregistered_o      (events.unregistered),
    .stale_mpcpdu_o      (events.stale_mpcpdu),
    .req_outside_window_o(events.req_outside_window),
    .register_refusal_o  (events.register_refusal),
    .collision_o         (events.collision),
    .deregistration_o    (events.deregistration),
    .registration_o      (events.registration),
    .config_error_o      (events.config_error)
  );

  mo_ranging u_ranging (
    .clk_i          (clk_i),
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
    .stat_valid_o   (stat_valid[SOURCE_RANGING]),
    .stat_o         (stat[SOURCE_RANGING])
  );

  mo_dba #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_dba (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .now_i             (now),
    .cfg_i             (cfg),
    .cycle_boundary_i  (cycle_boundary),
    .report_valid_i    (report_valid),
    .report_ready_o    (report_ready),
    .report_i          (report),
    .completion_valid_i(completion_valid),
    .completion_ready_o(completion_ready),
    .completion_i      (completion),
    .llid_ctrl_valid_i (llid_ctrl_valid),
    .llid_ctrl_ready_o (llid_ctrl_ready),
    .llid_ctrl_i       (llid_ctrl),
    .refund_valid_i    (refund_valid),
    .refund_ready_o    (refund_ready),
    .refund_i          (refund),
    .active_i          (active),
    .epoch_i           (epoch),
    .table_req_o       (table_req),
    .table_llid_o      (table_llid),
    .table_sla_i       (table_sla),
    .table_llid_i      (table_llid_entry),
    .table_cal_count_i (table_cal_count),
    .grant_valid_o     (grant_valid),
    .grant_ready_i     (grant_ready),
    .grant_o           (grant),
    .init_done_o       (init_done_dba),
    .stat_valid_o      (stat_valid[SOURCE_DBA]),
    .stat_o            (stat[SOURCE_DBA])
  );

  // Grant path
  // The TDMA build feeds the timeline straight from the DBA, registration and
  // the builder. In the OFDMA build the allocator sits in between, shares the
  // RTT look-up with the timeline's releases and carries every completion
  // from the monitor to the DBA.
  if (VARIANT == VARIANT_OFDMA) begin : g_ofdma
    logic  allocator_rtt_req_valid;
    logic  allocator_rtt_req_ready;
    llid_t allocator_rtt_req_llid;
    logic                allocator_rtt_rsp_valid;
    logic                allocator_stat_valid;
    logic                reservation_valid;
    logic                reservation_ready;
    logic                reservation_member;
    reservation_member_t reservation;

    // Reservation members
    // Each reservation GATE from the timeline also enters the allocator's
    // reservation ring, so the timeline pushes it only when both can take it.
    assign reservation_member = gate.kind == GRANT_FIXED;
    assign reservation_valid  = gate_valid && reservation_member;
    assign reservation.entry  = RESERVATION_ENTRY_W'(gate.expect_index);
    assign reservation.llid   = gate.llid;
    assign reservation.epoch  = gate.epoch;
    assign gate_ready         = builder_gate_ready && (reservation_ready || !reservation_member);

    mo_ofdma_allocator #(
      .NUM_LLIDS(NUM_LLIDS)
    ) u_ofdma_allocator (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .now_i               (now),
      .cfg_i               (cfg),
      .epoch_i             (epoch),
      .grant_valid_i       (grant_valid),
      .grant_ready_o       (grant_ready),
      .grant_i             (grant),
      .ack_grant_valid_i   (ack_grant_valid),
      .ack_grant_ready_o   (ack_grant_ready),
      .ack_grant_i         (ack_grant),
      .move_valid_i        (move_valid),
      .move_ready_o        (move_ready),
      .move_i              (move),
      .move_pending_i      (move_pending),
      .cancel_valid_i      (member_cancel_valid),
      .cancel_i            (cancel),
      .cancel_refused_o    (member_cancel_refused),
      .stale_cancel_o      (events.stale_cancel),
      .rtt_req_valid_o     (allocator_rtt_req_valid),
      .rtt_req_ready_i     (allocator_rtt_req_ready),
      .rtt_req_llid_o      (allocator_rtt_req_llid),
      .rtt_rsp_valid_i     (allocator_rtt_rsp_valid),
      .rtt_rsp_i           (rtt_rsp),
      .frame_req_valid_o   (frame_req_valid),
      .frame_req_ready_i   (frame_req_ready),
      .frame_req_o         (frame_req),
      .frame_placed_valid_i(frame_placed_valid),
      .frame_placed_i      (frame_placed),
      .gate_valid_o        (member_valid),
      .gate_ready_i        (member_ready),
      .gate_o              (member),
      .gate_waiting_o      (member_waiting),
      .refund_valid_o      (refund_valid),
      .refund_ready_i      (refund_ready),
      .refund_o            (refund),
      .monitor_valid_i     (monitor_completion_valid),
      .monitor_ready_o     (monitor_completion_ready),
      .monitor_i           (monitor_completion),
      .completion_valid_o  (completion_valid),
      .completion_ready_i  (completion_ready),
      .completion_o        (completion),
      .verdict_valid_o     (verdict_valid),
      .verdict_o           (verdict),
      .stat_valid_o        (allocator_stat_valid),
      .stat_ready_i        (stat_ready[SOURCE_MEMBERS]),
      .stat_o              (stat[SOURCE_MEMBERS]),
      .reservation_valid_i (reservation_valid),
      .reservation_ready_o (reservation_ready),
      .reservation_i       (reservation)
    );

    mo_ofdma_rtt_arbiter u_rtt_arbiter (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .allocator_req_valid_i(allocator_rtt_req_valid),
      .allocator_req_ready_o(allocator_rtt_req_ready),
      .allocator_req_llid_i (allocator_rtt_req_llid),
      .allocator_rsp_valid_o(allocator_rtt_rsp_valid),
      .timeline_req_valid_i (timeline_rtt_req_valid),
      .timeline_req_ready_o (timeline_rtt_req_ready),
      .timeline_req_llid_i  (timeline_rtt_req_llid),
      .timeline_rsp_valid_o (timeline_rtt_rsp_valid),
      .rtt_req_valid_o      (rtt_req_valid),
      .rtt_req_ready_i      (rtt_req_ready),
      .rtt_req_llid_o       (rtt_req_llid),
      .rtt_rsp_valid_i      (rtt_rsp_valid)
    );

    // Statistics take an event in every cycle its valid is high, so the
    // allocator's result is offered only in the cycle it is popped
    assign stat_valid[SOURCE_MEMBERS] = allocator_stat_valid && stat_ready[SOURCE_MEMBERS];

    assign timeline_grant_valid  = 1'b0;
    assign timeline_ack_valid    = 1'b0;
    assign timeline_move_valid   = 1'b0;
    assign timeline_move_pending = 1'b0;

    // The timeline trims nothing in this build
    logic unused_timeline;
    assign unused_timeline = ^{timeline_grant_ready, timeline_ack_ready, timeline_move_ready,
                               timeline_refund_valid, timeline_refund};
  end else begin : g_tdma
    assign timeline_grant_valid     = grant_valid;
    assign grant_ready              = timeline_grant_ready;
    assign timeline_ack_valid       = ack_grant_valid;
    assign ack_grant_ready          = timeline_ack_ready;
    assign timeline_move_valid      = move_valid;
    assign move_ready               = timeline_move_ready;
    assign timeline_move_pending    = move_pending;
    assign rtt_req_valid            = timeline_rtt_req_valid;
    assign timeline_rtt_req_ready   = rtt_req_ready;
    assign rtt_req_llid             = timeline_rtt_req_llid;
    assign timeline_rtt_rsp_valid   = rtt_rsp_valid;
    assign refund_valid             = timeline_refund_valid;
    assign refund                   = timeline_refund;
    assign completion_valid         = monitor_completion_valid;
    assign monitor_completion_ready = completion_ready;
    assign completion               = monitor_completion;
    assign frame_req_valid          = 1'b0;
    assign frame_req                = '0;
    assign member_valid             = 1'b0;
    assign member                   = '0;
    assign member_waiting           = 1'b0;
    assign member_cancel_refused    = 1'b0;
    assign events.stale_cancel      = 1'b0;
    assign verdict_valid            = 1'b0;
    assign verdict                  = '0;
    assign stat_valid[SOURCE_MEMBERS] = 1'b0;
    assign stat[SOURCE_MEMBERS]     = '0;
    assign gate_ready               = builder_gate_ready;

    logic unused_ofdma;
    assign unused_ofdma = ^{frame_req_ready, frame_placed_valid, frame_placed, member_ready,
                            stat_ready[SOURCE_MEMBERS],
                            member_cancel_valid};
  end

  mo_timeline #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT)
  ) u_timeline (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .now_i              (now),
    .cfg_i              (cfg),
    .last_boundary_i    (last_boundary),
    .cycle_boundary_i   (cycle_boundary),
    .active_i           (active),
    .epoch_i            (epoch),
    .cal_banks_i        (cal_banks),
    .cal_counts_i       (cal_counts),
    .cal_block_starts_i (cal_block_starts),
    .cal_active_bank_i  (cal_active_bank),
    .cal_release_bank_o (cal_release_bank),
    .grant_valid_i      (timeline_grant_valid),
    .grant_ready_o      (timeline_grant_ready),
    .grant_i            (grant),
    .ack_grant_valid_i  (timeline_ack_valid),
    .ack_grant_ready_o  (timeline_ack_ready),
    .ack_grant_i        (ack_grant),
    .disc_req_valid_i   (disc_req_valid),
    .disc_req_ready_o   (disc_req_ready),
    .disc_req_i         (disc_req),
    .move_valid_i       (timeline_move_valid),
    .move_ready_o       (timeline_move_ready),
    .move_i             (move),
    .move_pending_i     (timeline_move_pending),
    .frame_req_valid_i   (frame_req_valid),
    .frame_req_ready_o   (frame_req_ready),
    .frame_req_i         (frame_req),
    .frame_placed_valid_o(frame_placed_valid),
    .frame_placed_o      (frame_placed),
    .disc_window_valid_o(disc_window_valid),
    .disc_window_o      (disc_window),
    .rtt_req_valid_o    (timeline_rtt_req_valid),
    .rtt_req_ready_i    (timeline_rtt_req_ready),
    .rtt_req_llid_o     (timeline_rtt_req_llid),
    .rtt_rsp_valid_i    (timeline_rtt_rsp_valid),
    .rtt_rsp_i          (rtt_rsp),
    .expect_valid_o     (expect_valid),
    .expect_ready_i     (expect_ready),
    .expect_o           (expect_entry),
    .expect_index_i     (expect_index),
    .gate_valid_o       (gate_valid),
    .gate_ready_i       (gate_ready),
    .gate_o             (gate),
    .gate_waiting_o     (gate_waiting),
    .refund_valid_o     (timeline_refund_valid),
    .refund_ready_i     (refund_ready),
    .refund_o           (timeline_refund)
  );

  mo_gate_builder #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT)
  ) u_gate_builder (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .now_i              (now),
    .cfg_i              (cfg),
    .gate_valid_i       (gate_valid),
    .gate_ready_o       (builder_gate_ready),
    .gate_i             (gate),
    .gate_waiting_i     (gate_waiting),
    .member_valid_i     (member_valid),
    .member_ready_o     (member_ready),
    .member_i           (member),
    .member_waiting_i   (member_waiting),
    .register_valid_i   (register_valid),
    .register_ready_o   (register_ready),
    .register_i         (register_desc),
    .register_sent_o    (register_sent),
    .disc_random_range_i(disc_random_range),
    .active_i           (active),
    .epoch_i            (epoch),
    .move_valid_o       (move_valid),
    .move_ready_i       (move_ready),
    .move_o             (move),
    .move_pending_o     (move_pending),
    .cancel_valid_o     (cancel_valid),
    .cancel_o           (cancel),
    .cancel_refused_i   (cancel_refused),
    .member_cancel_valid_o  (member_cancel_valid),
    .member_cancel_refused_i(member_cancel_refused),
    .ctl_valid_o        (ctl_valid),
    .ctl_ready_i        (ctl_ready),
    .ctl_data_o         (ctl_data),
    .ctl_sof_o          (ctl_sof),
    .ctl_eof_o          (ctl_eof),
    .ctl_llid_o         (ctl_llid),
    .ctl_wait_fill_o    (ctl_wait_fill),
    .ctl_wait_target_o  (ctl_wait_target),
    .ctl_coming_o       (ctl_coming),
    .ctl_started_i      (ctl_started),
    .ctl_refused_i      (ctl_refused),
    .stat_valid_o       (stat_valid[SOURCE_BUILDER]),
    .stat_o             (stat[SOURCE_BUILDER]),
    .gate_move_o        (events.gate_move),
    .fixed_gate_drop_o  (events.fixed_gate_drop),
    .late_gate_drop_o   (events.late_gate_drop)
  );

  mo_ds_mux u_ds_mux (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .now_i            (now),
    .ds_in_valid_i    (ds_in_valid_i),
    .ds_in_ready_o    (ds_in_ready_o),
    .ds_in_data_i     (ds_in_data_i),
    .ds_in_keep_i     (ds_in_keep_i),
    .ds_in_sof_i      (ds_in_sof_i),
    .ds_in_eof_i      (ds_in_eof_i),
    .ds_in_llid_i     (ds_in_llid_i),
    .ctl_valid_i      (ctl_valid),
    .ctl_ready_o      (ctl_ready),
    .ctl_data_i       (ctl_data),
    .ctl_sof_i        (ctl_sof),
    .ctl_eof_i        (ctl_eof),
    .ctl_llid_i       (ctl_llid),
    .ctl_wait_fill_i  (ctl_wait_fill),
    .ctl_wait_target_i(ctl_wait_target),
    .ctl_coming_i     (ctl_coming),
    .ctl_started_o    (ctl_started),
    .ctl_refused_o    (ctl_refused),
    .ds_out_valid_o   (ds_out_valid_o),
    .ds_out_ready_i   (ds_out_ready_i),
    .ds_out_data_o    (ds_out_data_o),
    .ds_out_keep_o    (ds_out_keep_o),
    .ds_out_sof_o     (ds_out_sof_o),
    .ds_out_eof_o     (ds_out_eof_o),
    .ds_out_llid_o    (ds_out_llid_o)
  );

  mo_burst_monitor #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT)
  ) u_burst_monitor (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .now_i              (now),
    .cfg_i              (cfg),
    .us_burst_start_i   (us_burst_start_i),
    .us_burst_end_i     (us_burst_end_i),
    .frame_valid_i      (frame_valid),
    .frame_i            (frame),
    .expect_valid_i     (expect_valid),
    .expect_ready_o     (expect_ready),
    .expect_i           (expect_entry),
    .expect_index_o     (expect_index),
    .cancel_valid_i     (cancel_valid),
    .cancel_i           (cancel),
    .cancel_refused_o   (cancel_refused),
    .active_i           (active),
    .epoch_i            (epoch),
    .completion_valid_o (monitor_completion_valid),
    .completion_ready_i (monitor_completion_ready),
    .completion_o       (monitor_completion),
    .verdict_valid_i    (verdict_valid),
    .verdict_i          (verdict),
    .disc_result_valid_o(disc_result_valid),
    .disc_result_o      (disc_result),
    .brx_reset_o        (brx_reset_o),
    .stat_valid_o       (stat_valid[SOURCE_MONITOR]),
    .stat_o             (stat[SOURCE_MONITOR]),
    .rogue_burst_o      (events.rogue_burst),
    .stale_burst_o      (events.stale_burst),
    .missing_burst_o    (events.missing_burst),
    .early_late_burst_o (events.early_late_burst),
    .damaged_fixed_o    (events.damaged_fixed)
  );

  mo_statistics #(
    .NUM_LLIDS      (NUM_LLIDS),
    .NUM_SOURCES    (NUM_STAT_SOURCES),
    .WAITING_SOURCES(NUM_STAT_SOURCES'(1) << SOURCE_MEMBERS)
  ) u_statistics (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .stat_valid_i  (stat_valid),
    .stat_i        (stat),
    .stat_ready_o  (stat_ready),
    .read_valid_i  (stat_read_valid),
    .read_llid_i   (stat_read_llid),
    .read_counter_i(stat_read_counter),
    .read_done_o   (stat_read_done),
    .read_data_o   (stat_read_data),
    .init_done_o   (init_done_statistics),
    .overflow_o    (statistics_overflow)
  );

  // Only the allocator's member results wait for room
  logic unused_stat_ready;
  assign unused_stat_ready = ^stat_ready[SOURCE_MONITOR:SOURCE_PARSER];

  mo_config_tables #(
    .VARIANT(VARIANT)
  ) u_config_tables (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .cfg_i                 (cfg),
    .cycle_boundary_i      (cycle_boundary),
    .table_req_valid_i     (table_req_valid),
    .table_req_ready_o     (table_req_ready),
    .table_select_i        (table_select),
    .table_index_i         (table_index),
    .table_write_i         (table_write),
    .table_wdata_i         (table_wdata),
    .table_rsp_valid_o     (table_rsp_valid),
    .table_rdata_o         (table_rdata),
    .swap_request_i        (swap_request),
    .swap_pending_o        (swap_pending),
    .swap_refused_o        (swap_refused),
    .active_check_request_i(active_check_request),
    .active_check_done_o   (active_check_done),
    .active_check_pass_o   (active_check_pass),
    .dba_req_i             (table_req),
    .dba_llid_i            (table_llid),
    .dba_sla_o             (table_sla),
    .dba_llid_o            (table_llid_entry),
    .dba_cal_count_o       (table_cal_count),
    .cal_banks_o           (cal_banks),
    .cal_counts_o          (cal_counts),
    .cal_block_starts_o    (cal_block_starts),
    .cal_active_bank_o     (cal_active_bank),
    .cal_release_bank_i    (cal_release_bank),
    .cal_lookup_llid_i     (cal_lookup_llid),
    .cal_lookup_count_o    (cal_lookup_count),
    .active_cal_count_o    (active_cal_count),
    .init_done_o           (init_done_tables)
  );

  // Drop reasons and drift alarms as event pulses
  always_comb begin
    events.drop = '0;
    if (drop_valid) begin
      events.drop[drop_reason] = 1'b1;
    end
  end

  assign events.drift_alarm = drift_valid;

  // A refused swap is a configuration error
  always_comb begin
    register_events              = events;
    register_events.config_error = events.config_error || swap_refused;
  end

  mo_registers #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT)
  ) u_registers (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i(s_axil_awaddr_i),
    .s_axil_awprot_i(s_axil_awprot_i),
    .s_axil_wvalid_i(s_axil_wvalid_i),
    .s_axil_wready_o(s_axil_wready_o),
    .s_axil_wdata_i(s_axil_wdata_i),
    .s_axil_wstrb_i(s_axil_wstrb_i),
    .s_axil_bvalid_o(s_axil_bvalid_o),
    .s_axil_bready_i(s_axil_bready_i),
    .s_axil_bresp_o(s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i(s_axil_araddr_i),
    .s_axil_arprot_i(s_axil_arprot_i),
    .s_axil_rvalid_o(s_axil_rvalid_o),
    .s_axil_rready_i(s_axil_rready_i),
    .s_axil_rdata_o(s_axil_rdata_o),
    .s_axil_rresp_o(s_axil_rresp_o),
    .cfg_o(cfg),
    .time_load_o(time_load),
    .time_load_value_o(time_load_value),
    .swap_request_o(swap_request),
    .dereg_cmd_valid_o(dereg_cmd_valid),
    .dereg_cmd_llid_o(dereg_cmd_llid),
    .table_req_valid_o(table_req_valid),
    .table_req_ready_i(table_req_ready),
    .table_select_o(table_select),
    .table_index_o(table_index),
    .table_write_o(table_write),
    .table_wdata_o(table_wdata),
    .table_rsp_valid_i(table_rsp_valid),
    .table_rdata_i(table_rdata),
    .stat_read_valid_o(stat_read_valid),
    .stat_read_llid_o(stat_read_llid),
    .stat_read_counter_o(stat_read_counter),
    .stat_read_done_i(stat_read_done),
    .stat_read_data_i(stat_read_data),
    .active_check_request_o(active_check_request),
    .active_check_done_i(active_check_done),
    .active_check_pass_i(active_check_pass),
    .active_cal_count_i(active_cal_count),
    .now_i(now),
    .events_i(register_events),
    .init_done_i           (init_done_registration && init_done_ranging && init_done_dba &&
                            init_done_statistics && init_done_tables),
    .swap_pending_i(swap_pending),
    .stat_overflow_i(statistics_overflow),
    .backoff_exponent_i(backoff_exponent),
    .free_count_i(free_count),
    .irq_o(irq_o)
  );

  // Assertions
  `MO_ASSERT_ALWAYS(
    no_accept_in_reset_a,
    !rst_n |-> !ds_in_ready_o && !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)
  `MO_ASSERT_KNOWN(irq_known_a, irq_o, 1'b1, clk_i, rst_n)
  `MO_ASSERT_KNOWN(ds_out_known_a, {ds_out_sof_o, ds_out_eof_o, ds_out_data_o}, ds_out_valid_o,
                   clk_i, rst_n)

endmodule
