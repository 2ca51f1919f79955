// Ranging: RTT table, drift alarm and the RTT look-up for the timeline.
// Every accepted MPCPDU gives a measured RTT (arrival minus its timestamp, in
// cycles). One event at a time is read, compared with the LLID's reference and
// written back, then a REPORT goes on to the DBA. Timeline look-ups own the
// RAM port whenever they need it and the event sequence waits for a free cycle.
module mo_ranging
  import mo_pkg::*;
  import mo_reg_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  cfg_t         cfg_i,
  // from registration
  input  logic         event_valid_i,
  output logic         event_ready_o,
  input  range_event_t event_i,
  // REPORTs to DBA
  output logic         report_valid_o,
  input  logic         report_ready_i,
  output report_t      report_o,
  // drift alarms to registration
  output logic         drift_valid_o,
  output drift_alarm_t drift_o,
  // RTT look-up for timeline
  input  logic         rtt_req_valid_i,
  output logic         rtt_req_ready_o,
  input  llid_t        rtt_req_llid_i,
  output logic         rtt_rsp_valid_o,
  output rtt_t         rtt_rsp_o,
  // status
  output logic         init_done_o,
  output logic         stat_valid_o,
  output stat_event_t  stat_o
);

  `include "mo_assert.svh"

  localparam int unsigned RTT_W = $bits(rtt_t);
  localparam int unsigned WORD_W = 2 * RTT_W;
  localparam int unsigned CYCLES_W = RTT_W;
  localparam int unsigned DIFF_W = CYCLES_W + 1;
  localparam rtt_t RTT_MAX = '{tq: '1, phase: LAST_PHASE};

  typedef enum logic [2:0] {
    EVENT_IDLE,
    EVENT_READ,
    EVENT_DATA,
    EVENT_WRITE,
    EVENT_REPORT
  } event_state_e;

  typedef struct packed {
    rtt_t reference_rtt;
    rtt_t current_rtt;
  } table_word_t;

  typedef struct packed {
    mpcp_kind_e kind;
    llid_t      llid;
    epoch_t     epoch;
    logic       set_reference;
    qmask_t     bitmap;
    qlens_t     lengths;
  } held_event_t;

  // RTT in cycles
  function automatic logic [CYCLES_W-1:0] rtt_cycles(rtt_t rtt);
    return (CYCLES_W'(rtt.tq) << 2) + CYCLES_W'(rtt.tq) + CYCLES_W'(rtt.phase);
  endfunction

  // Measured RTT, held at the largest value when it does not fit
  function automatic rtt_t measure(time_t arrival, tq_t timestamp);
    time_t difference;
    rtt_t  result;
    difference = time_sub(arrival, tq_to_time(timestamp));
    if (difference.tq[TQ_W-1:RTT_TQ_W] != '0) begin
      result = RTT_MAX;
    end else begin
      result.tq    = difference.tq[RTT_TQ_W-1:0];
      result.phase = difference.phase;
    end
    return result;
  endfunction

  // Table walk after reset
  logic  init_done_q;
  llid_t walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      walk_q      <= '0;
    end else if (!init_done_q) begin
      walk_q <= walk_q + 1'b1;
      if (walk_q == llid_t'(MAX_LLIDS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // Look-up, answered from the RAM two cycles after acceptance
  logic                     lookup_valid_q;
  llid_t                    lookup_llid_q;
  logic                     response_valid_q;
  logic        [WORD_W-1:0] ram_rdata;
  table_word_t              read_word;

  assign read_word = table_word_t'(ram_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q   <= 1'b0;
      lookup_llid_q    <= '0;
      response_valid_q <= 1'b0;
    end else begin
      lookup_valid_q   <= rtt_req_valid_i && rtt_req_ready_o;
      response_valid_q <= lookup_valid_q;
      if (rtt_req_valid_i && rtt_req_ready_o) begin
        lookup_llid_q <= rtt_req_llid_i;
      end
    end
  end

  assign rtt_req_ready_o = init_done_q;
  assign rtt_rsp_valid_o = response_valid_q;
  assign rtt_rsp_o       = read_word.current_rtt;

  // RAM port
  // The walk comes first, then look-ups, then the event sequence.
  event_state_e state_q;
  held_event_t  event_q;
  rtt_t         measured_q;
  rtt_t         reference_q;
  logic         port_free;
  logic         ram_req;
  logic         ram_we;
  llid_t        ram_addr;
  table_word_t  ram_wdata;

  assign port_free = init_done_q && !lookup_valid_q;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = event_q.llid;
    ram_wdata = '{reference_rtt: reference_q, current_rtt: measured_q};
    if (!init_done_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = walk_q;
      ram_wdata = '0;
    end else if (lookup_valid_q) begin
      ram_req  = 1'b1;
      ram_addr = lookup_llid_q;
    end else if (state_q == EVENT_READ) begin
      ram_req = 1'b1;
    end else if (state_q == EVENT_WRITE) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
    end
  end

  mo_ram_sp #(
    .DEPTH(MAX_LLIDS),
    .WIDTH(WORD_W)
  ) u_rtt_table (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // Event sequence
  event_state_e                state_d;
  logic                        event_accept;
  logic                        table_write;
  logic         [CYCLES_W-1:0] measured_cycles_q;
  logic         [CYCLES_W-1:0] reference_cycles_q;

  assign event_ready_o = init_done_q && state_q == EVENT_IDLE;
  assign event_accept  = event_valid_i && event_ready_o;
  assign table_write   = state_q == EVENT_WRITE && port_free;

  always_comb begin
    state_d = state_q;
    case (state_q)
      EVENT_IDLE: begin
        if (event_accept) begin
          state_d = event_i.set_reference ? EVENT_WRITE : EVENT_READ;
        end
      end
      EVENT_READ: begin
        if (port_free) begin
          state_d = EVENT_DATA;
        end
      end
      EVENT_DATA: begin
        state_d = EVENT_WRITE;
      end
      EVENT_WRITE: begin
        if (port_free) begin
          state_d = event_q.kind == MPCP_REPORT ? EVENT_REPORT : EVENT_IDLE;
        end
      end
      EVENT_REPORT: begin
        if (report_ready_i) begin
          state_d = EVENT_IDLE;
        end
      end
      default: begin
        state_d = EVENT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EVENT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // A new reference is the measured RTT itself
  always_ff @(posedge clk_i) begin
    if (event_accept) begin
      event_q.kind          <= event_i.kind;
      event_q.llid          <= event_i.llid;
      event_q.epoch         <= event_i.epoch;
      event_q.set_reference <= event_i.set_reference;
      event_q.bitmap        <= event_i.bitmap;
      event_q.lengths       <= event_i.lengths;
      measured_q            <= measure(event_i.arrival, event_i.timestamp);
      reference_q           <= measure(event_i.arrival, event_i.timestamp);
    end else if (state_q == EVENT_DATA) begin
      reference_q        <= read_word.reference_rtt;
      measured_cycles_q  <= rtt_cycles(measured_q);
      reference_cycles_q <= rtt_cycles(read_word.reference_rtt);
    end
  end

  // Drift check, applied when the update is written
  // An LLID raises one alarm per reference, because registration takes it
  // down after the first and a new registration sets a new reference.
  logic         [   DIFF_W-1:0] forward_difference;
  logic         [   DIFF_W-1:0] backward_difference;
  logic         [   DIFF_W-1:0] drift_cycles;
  logic                         drift_over;
  logic                         raise_alarm;
  logic         [MAX_LLIDS-1:0] alarmed_q;
  logic                         drift_valid_q;
  drift_alarm_t                 drift_q;

  assign forward_difference = DIFF_W'(measured_cycles_q) - DIFF_W'(reference_cycles_q);
  assign backward_difference = DIFF_W'(reference_cycles_q) - DIFF_W'(measured_cycles_q);
  assign drift_cycles = forward_difference[DIFF_W-1] ? backward_difference : forward_difference;
  assign drift_over = drift_cycles >= DIFF_W'(cfg_i.drift_threshold_cycles);
  assign raise_alarm = table_write && !event_q.set_reference && drift_over &&
                       !alarmed_q[event_q.llid];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarmed_q     <= '0;
      drift_valid_q <= 1'b0;
      drift_q       <= '0;
    end else begin
      drift_valid_q <= raise_alarm;
      if (table_write && event_q.set_reference) begin
        alarmed_q[event_q.llid] <= 1'b0;
      end else if (raise_alarm) begin
        alarmed_q[event_q.llid] <= 1'b1;
      end
      if (raise_alarm) begin
        drift_q.llid  <= event_q.llid;
        drift_q.epoch <= event_q.epoch;
      end
    end
  end

  assign drift_valid_o    = drift_valid_q;
  assign drift_o          = drift_q;

  assign stat_valid_o     = drift_valid_q;
  assign stat_o.llid      = drift_q.llid;
  assign stat_o.counter   = STAT_ERRORS;
  assign stat_o.amount    = STAT_AMOUNT_W'(1);

  // REPORT to DBA
  assign report_valid_o   = state_q == EVENT_REPORT;
  assign report_o.llid    = event_q.llid;
  assign report_o.epoch   = event_q.epoch;
  assign report_o.bitmap  = event_q.bitmap;
  assign report_o.lengths = event_q.lengths;

  assign init_done_o      = init_done_q;

  // Only the drift threshold is read here
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // Assertions
  `MO_ASSERT_KNOWN(event_valid_known_a, event_valid_i)
  `MO_ASSERT_KNOWN(event_known_a, event_i, event_valid_i)
  `MO_ASSERT_KNOWN(report_ready_known_a, report_ready_i)
  `MO_ASSERT_KNOWN(lookup_valid_known_a, rtt_req_valid_i)
  `MO_ASSERT_KNOWN(lookup_llid_known_a, rtt_req_llid_i, rtt_req_valid_i)
  `MO_ASSERT_KNOWN(response_known_a, rtt_rsp_o, rtt_rsp_valid_o)
  `MO_ASSERT_HANDSHAKE(event_handshake_a, event_valid_i, event_ready_o, event_i)
  `MO_ASSERT_HANDSHAKE(report_handshake_a, report_valid_o, report_ready_i, report_o)
  `MO_ASSERT(lookup_latency_a, rtt_req_valid_i && rtt_req_ready_o |-> ##2 rtt_rsp_valid_o)
  `MO_ASSERT(lookup_first_a, lookup_valid_q |-> ram_req && !ram_we && ram_addr == lookup_llid_q)
  `MO_ASSERT(no_access_in_walk_a, !init_done_q |-> !event_ready_o && !rtt_req_ready_o)
  `MO_ASSERT(phase_range_a, table_write |-> measured_q.phase <= LAST_PHASE)
  `MO_COVER(event_waits_c, state_q == EVENT_READ && lookup_valid_q)
  `MO_COVER(alarm_c, drift_valid_q)

endmodule
