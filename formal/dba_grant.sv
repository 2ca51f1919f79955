// Grant bounds and one grant in service per LLID, around mo_dba
module mo_dba_grant
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = 4
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  time_t                       start_time_i,
  input  cfg_t                        cfg_i,
  input  logic                        report_valid_i,
  output logic                        report_ready_o,
  input  report_t                     report_i,
  input  logic                        completion_valid_i,
  output logic                        completion_ready_o,
  input  completion_t                 completion_i,
  input  logic                        cycle_boundary_i,
  input  logic                        refund_valid_i,
  output logic                        refund_ready_o,
  input  refund_t                     refund_i,
  // registration flips one LLID between active and free
  input  logic                        toggle_valid_i,
  input  llid_t                       toggle_llid_i,
  input  sla_entry_t  [NUM_LLIDS-1:0] sla_table_i,
  input  llid_entry_t [NUM_LLIDS-1:0] llid_table_i,
  input  cal_count_t  [NUM_LLIDS-1:0] cal_count_table_i,
  output logic                        grant_valid_o,
  input  logic                        grant_ready_i,
  output grant_req_t                  grant_o
);

  `include "mo_assert.svh"

  localparam int unsigned ADDR_W = $clog2(NUM_LLIDS);
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};
  localparam int unsigned BOUND_W = 24;

  typedef logic [ADDR_W-1:0] addr_t;

  // Queue total, added in pairs and quads
  function automatic bytes_t queue_total(qlens_t lengths);
    logic [QLEN_W:0] pairs[NUM_QUEUES/2];
    logic [QLEN_W+1:0] quads[2];
    for (int unsigned pair = 0; pair < NUM_QUEUES / 2; pair++) begin
      pairs[pair] = (QLEN_W + 1)'(lengths[2*pair]) + (QLEN_W + 1)'(lengths[2*pair+1]);
    end
    quads[0] = (QLEN_W + 2)'(pairs[0]) + (QLEN_W + 2)'(pairs[1]);
    quads[1] = (QLEN_W + 2)'(pairs[2]) + (QLEN_W + 2)'(pairs[3]);
    return bytes_t'(quads[0]) + bytes_t'(quads[1]);
  endfunction

  // Time
  time_t now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= start_time_i;
    end else begin
      now_q <= time_add(now_q, ONE_CYCLE);
    end
  end

  // Registration
  // A toggle activates a free LLID or deregisters an active one, moves its
  // epoch on and sends the change to the DBA. One change is in flight at a time.
  logic       [NUM_LLIDS-1:0] active_q;
  epoch_t     [NUM_LLIDS-1:0] epoch_q;
  logic                       control_valid_q;
  llid_ctrl_t                 control_q;
  logic                       control_ready;
  logic                       toggle;
  addr_t                      toggle_addr;

  assign toggle_addr = addr_t'(toggle_llid_i);
  assign toggle = toggle_valid_i && !control_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= '0;
      epoch_q         <= '0;
      control_valid_q <= 1'b0;
      control_q       <= '0;
    end else if (control_valid_q) begin
      if (control_ready) begin
        control_valid_q <= 1'b0;
      end
    end else if (toggle) begin
      active_q[toggle_addr] <= !active_q[toggle_addr];
      epoch_q[toggle_addr]  <= epoch_q[toggle_addr] + 1'b1;
      control_valid_q       <= 1'b1;
      control_q.op          <= active_q[toggle_addr] ? LLID_DEREGISTER : LLID_ACTIVATE;
      control_q.llid        <= llid_t'(toggle_addr);
      control_q.epoch       <= epoch_q[toggle_addr] + 1'b1;
    end
  end

  // Tables, answered TABLE_READ_LATENCY cycles after the look-up
  logic                           table_req;
  llid_t                          table_llid;
  addr_t [TABLE_READ_LATENCY-1:0] lookup_q;

  always_ff @(posedge clk_i) begin
    lookup_q <= {lookup_q[TABLE_READ_LATENCY-2:0], addr_t'(table_llid)};
  end

  // Inputs as the unit sees them
  // Refill rates are zero, so the buckets change only by activation, grants
  // and refunds, and the multiplies drop out. For the solver the lengths,
  // sizes and refunds are also cut to a few bits in the proof, which leaves
  // every bound able to bind. Only the first two queues report bytes there.
`ifdef FORMAL
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned SIZE_W = 10;
  localparam int unsigned DEPTH_W = 11;
  localparam int unsigned REPORTED_QUEUES = 2;
`else
  localparam int unsigned LENGTH_W = QLEN_W;
  localparam int unsigned SIZE_W = QLEN_W;
  localparam int unsigned DEPTH_W = TOKEN_W;
  localparam int unsigned REPORTED_QUEUES = NUM_QUEUES;
`endif

  report_t                    report;
  refund_t                    refund;
  cfg_t                       cfg;
  sla_entry_t [NUM_LLIDS-1:0] sla_table;

  always_comb begin
    report              = report_i;
    refund              = refund_i;
    cfg                 = cfg_i;
    sla_table           = sla_table_i;
    cfg.min_grant_bytes = QLEN_W'(cfg_i.min_grant_bytes[SIZE_W-1:0]);
    refund.bytes        = bytes_t'(refund_i.bytes[DEPTH_W-1:0]);
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      report.lengths[queue] = (queue < REPORTED_QUEUES) ?
          qlen_t'(report_i.lengths[queue][LENGTH_W-1:0]) : '0;
    end
    for (int unsigned llid = 0; llid < NUM_LLIDS; llid++) begin
      sla_table[llid].cir_rate   = '0;
      sla_table[llid].pir_rate   = '0;
      sla_table[llid].max_window = QLEN_W'(sla_table_i[llid].max_window[SIZE_W-1:0]);
      sla_table[llid].excess_cap = QLEN_W'(sla_table_i[llid].excess_cap[SIZE_W-1:0]);
      sla_table[llid].cir_depth  = TOKEN_W'(sla_table_i[llid].cir_depth[DEPTH_W-1:0]);
      sla_table[llid].pir_depth  = TOKEN_W'(sla_table_i[llid].pir_depth[DEPTH_W-1:0]);
    end
  end

  // Unit
  logic        init_done;
  logic        stat_valid;
  stat_event_t stat_data;

  mo_dba #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_dba (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .now_i             (now_q),
    .cfg_i             (cfg),
    .cycle_boundary_i  (cycle_boundary_i),
    .report_valid_i    (report_valid_i),
    .report_ready_o    (report_ready_o),
    .report_i          (report),
    .completion_valid_i(completion_valid_i),
    .completion_ready_o(completion_ready_o),
    .completion_i      (completion_i),
    .llid_ctrl_valid_i (control_valid_q),
    .llid_ctrl_ready_o (control_ready),
    .llid_ctrl_i       (control_q),
    .refund_valid_i    (refund_valid_i),
    .refund_ready_o    (refund_ready_o),
    .refund_i          (refund),
    .active_i          (active_q),
    .epoch_i           (epoch_q),
    .table_req_o       (table_req),
    .table_llid_o      (table_llid),
    .table_sla_i       (sla_table[lookup_q[TABLE_READ_LATENCY-1]]),
    .table_llid_i      (llid_table_i[lookup_q[TABLE_READ_LATENCY-1]]),
    .table_cal_count_i (cal_count_table_i[lookup_q[TABLE_READ_LATENCY-1]]),
    .grant_valid_o     (grant_valid_o),
    .grant_ready_i     (grant_ready_i),
    .grant_o           (grant_o),
    .init_done_o       (init_done),
    .stat_valid_o      (stat_valid),
    .stat_o            (stat_data)
  );

  // Largest REPORT taken for each LLID
  bytes_t [NUM_LLIDS-1:0] report_max_q;
  bytes_t                 report_total;
  addr_t                  report_addr;

  assign report_total = queue_total(report.lengths);
  assign report_addr  = addr_t'(report_i.llid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_max_q <= '0;
    end else if (report_valid_i && report_ready_o && report_total > report_max_q[report_addr]) begin
      report_max_q[report_addr] <= report_total;
    end
  end

  // Grants in service
  // A dynamic or poll grant of the current epoch is in service from the
  // timeline taking it until its completion is taken. An epoch change ends
  // service, because the burst monitor gives a stale entry no completion.
  logic  [NUM_LLIDS-1:0] service_q;
  tag_t  [NUM_LLIDS-1:0] service_tag_q;
  logic                  popped;
  addr_t                 grant_addr;
  logic                  grant_counted;
  addr_t                 completion_addr;
  logic                  completion_counted;
  logic                  completion_current;

  assign popped = grant_valid_o && grant_ready_i;
  assign grant_addr = addr_t'(grant_o.llid);
  assign grant_counted = popped && grant_o.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
      grant_o.epoch == epoch_q[grant_addr];
  assign completion_addr = addr_t'(completion_i.llid);
  assign completion_current = completion_i.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
      completion_i.epoch == epoch_q[completion_addr];
  assign completion_counted = completion_valid_i && completion_ready_o && completion_current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_q     <= '0;
      service_tag_q <= '0;
    end else begin
      if (completion_counted) begin
        service_q[completion_addr] <= 1'b0;
      end
      if (grant_counted) begin
        service_q[grant_addr]     <= 1'b1;
        service_tag_q[grant_addr] <= grant_o.tag;
      end
      if (toggle) begin
        service_q[toggle_addr] <= 1'b0;
      end
    end
  end

  // Token bound
  // For each LLID we keep the depth of the bucket that limits its grants
  // (committed for assured, peak for best effort) from its activation, add
  // every refund of its epoch unclamped and take off every dynamic grant the
  // timeline takes. The DBA takes a grant's bytes before the timeline does,
  // and refunds clamp in the DBA only, so the bound is never below what the
  // bucket held when the grant was sized.
  logic [NUM_LLIDS-1:0][BOUND_W-1:0] bound_q;
  addr_t                             refund_addr;
  logic                              refund_counted;

  function automatic logic [BOUND_W-1:0] bucket_depth(sla_entry_t sla);
    if (sla.sla_class == CLASS_ASSURED) begin
      return BOUND_W'(sla.cir_depth);
    end else if (sla.sla_class == CLASS_BEST_EFFORT) begin
      return BOUND_W'(sla.pir_depth);
    end
    return '0;
  endfunction

  assign refund_addr = addr_t'(refund_i.llid);
  assign refund_counted = refund_valid_i && refund_ready_o && active_q[refund_addr] &&
      refund_i.epoch == epoch_q[refund_addr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      for (int unsigned llid = 0; llid < NUM_LLIDS; llid++) begin
        logic [BOUND_W:0] next;
        next = {1'b0, bound_q[llid]};
        if (refund_counted && refund_addr == addr_t'(llid) &&
            sla_table[llid].sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT}) begin
          next = next + (BOUND_W + 1)'(refund.bytes);
        end
        if (grant_counted && grant_addr == addr_t'(llid) && grant_o.kind == GRANT_DYNAMIC) begin
          next = next - (BOUND_W + 1)'(grant_o.total_bytes);
        end
        if (next[BOUND_W]) begin
          next = '1;
        end
        if (toggle && toggle_addr == addr_t'(llid)) begin
          next = active_q[llid] ? '0 : {1'b0, bucket_depth(sla_table[llid])};
        end
        bound_q[llid] <= next[BOUND_W-1:0];
      end
    end
  end

  // Properties on the offered grant
  logic within_window;
  logic within_request;
  logic poll_empty;
  logic grant_llid_legal;
  logic second_in_service;
  logic within_tokens;

  assign within_window = grant_o.total_bytes <= bytes_t'(sla_table[grant_addr].max_window);
  assign within_request = grant_o.kind != GRANT_DYNAMIC ||
      grant_o.total_bytes <= report_max_q[grant_addr];
  assign poll_empty = grant_o.kind != GRANT_POLL ||
      (grant_o.total_bytes == '0 && grant_o.lengths == '0 && grant_o.bitmap == '0);
  assign grant_llid_legal = 32'(grant_o.llid) < NUM_LLIDS &&
      grant_o.kind inside {GRANT_DYNAMIC, GRANT_POLL};
  assign second_in_service = grant_counted && service_q[grant_addr];
  assign within_tokens = !grant_counted || grant_o.kind != GRANT_DYNAMIC ||
      BOUND_W'(grant_o.total_bytes) <= bound_q[grant_addr];

  // Previous cycle, for the assumptions on held inputs
  logic                        started_q;
  cfg_t                        cfg_q;
  sla_entry_t  [NUM_LLIDS-1:0] sla_table_q;
  llid_entry_t [NUM_LLIDS-1:0] llid_table_q;
  cal_count_t  [NUM_LLIDS-1:0] cal_count_table_q;
  logic                        report_waiting_q;
  report_t                     report_q;
  logic                        completion_waiting_q;
  completion_t                 completion_q;
  logic                        refund_waiting_q;
  refund_t                     refund_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q            <= 1'b0;
      report_waiting_q     <= 1'b0;
      completion_waiting_q <= 1'b0;
      refund_waiting_q     <= 1'b0;
    end else begin
      started_q            <= 1'b1;
      report_waiting_q     <= report_valid_i && !report_ready_o;
      completion_waiting_q <= completion_valid_i && !completion_ready_o;
      refund_waiting_q     <= refund_valid_i && !refund_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q        <= cfg_i;
    sla_table_q  <= sla_table_i;
    llid_table_q <= llid_table_i;
    cal_count_table_q <= cal_count_table_i;
    report_q     <= report_i;
    completion_q <= completion_i;
    refund_q     <= refund_i;
  end

  // Legal inputs
  // The scheduler may stop and start at any time, and every other field is
  // locked while it runs. The burst monitor completes only entries the
  // timeline has placed, so a new completion of a dynamic or poll grant
  // answers the grant in service with its epoch and tag. Once offered it is
  // held, and it may meet an epoch change while it waits.
  logic config_legal;
  logic config_steady;
  logic tables_steady;
  logic completion_legal;

  assign config_legal = cfg_i.sweep_step_cycles >= 16'd2 && cfg_i.sweep_step_cycles <= 16'd4096;
  assign config_steady = cfg_i[$bits(cfg_t)-2:0] == cfg_q[$bits(cfg_t)-2:0];
  assign tables_steady = sla_table_i == sla_table_q && llid_table_i == llid_table_q &&
      cal_count_table_i == cal_count_table_q;
  assign completion_legal = 32'(completion_i.llid) < NUM_LLIDS &&
      (!(completion_i.kind inside {GRANT_DYNAMIC, GRANT_POLL}) || (completion_current &&
      service_q[completion_addr] && completion_i.tag == service_tag_q[completion_addr]));

  logic unused_outputs;
  assign unused_outputs = ^{table_req, init_done, stat_valid, stat_data};

`ifdef FORMAL
  logic initial_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b1;
  end

  // Environment
  always_comb begin
    if (!initial_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  start_phase_m :
  assume property (@(posedge clk_i) start_time_i.phase <= LAST_PHASE);
  config_legal_m :
  assume property (@(posedge clk_i) config_legal);
  config_steady_m :
  assume property (@(posedge clk_i) !started_q || config_steady);
  tables_steady_m :
  assume property (@(posedge clk_i) !started_q || tables_steady);
  toggle_legal_m :
  assume property (@(posedge clk_i) 32'(toggle_llid_i) < NUM_LLIDS);
  report_legal_m :
  assume property (@(posedge clk_i) !report_valid_i || 32'(report_i.llid) < NUM_LLIDS);
  refund_legal_m :
  assume property (@(posedge clk_i) !refund_valid_i || 32'(refund_i.llid) < NUM_LLIDS);
  completion_legal_m :
  assume property (@(posedge clk_i) !completion_valid_i || completion_waiting_q || completion_legal);
  report_held_m :
  assume property (@(posedge clk_i) !report_waiting_q || (report_valid_i && report_i == report_q));
  completion_held_m :
  assume property (@(posedge clk_i) !completion_waiting_q ||
      (completion_valid_i && completion_i == completion_q));
  refund_held_m :
  assume property (@(posedge clk_i) !refund_waiting_q || (refund_valid_i && refund_i == refund_q));

  // Properties
  // within_request_a runs in Verilator only. Its bounded check could not get
  // past the first cycle in which a grant can leave the DBA.
  within_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid_o || within_window);
  poll_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid_o || poll_empty);
  grant_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_valid_o || grant_llid_legal);
  one_in_service_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !second_in_service);
  within_tokens_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) within_tokens);

  dynamic_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      popped && grant_o.kind == GRANT_DYNAMIC && grant_o.total_bytes != '0);
  poll_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) popped && grant_o.kind == GRANT_POLL);
  second_dynamic_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_counted && grant_o.kind == GRANT_DYNAMIC && grant_o.tag == 2'd2 &&
      grant_o.total_bytes != '0);
`else
  // Environment
  start_phase_m :
  assume property (@(posedge clk_i) !rst_ni |-> start_time_i.phase <= LAST_PHASE);
  config_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) config_legal);
  config_steady_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> config_steady);
  tables_steady_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> tables_steady);
  toggle_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) toggle_valid_i |->
      32'(toggle_llid_i) < NUM_LLIDS);
  report_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) report_valid_i |->
      32'(report_i.llid) < NUM_LLIDS);
  refund_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) refund_valid_i |->
      32'(refund_i.llid) < NUM_LLIDS);
  completion_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) completion_valid_i && !completion_waiting_q |->
      completion_legal);
  report_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) report_waiting_q |->
      report_valid_i && report_i == report_q);
  completion_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) completion_waiting_q |->
      completion_valid_i && completion_i == completion_q);
  refund_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) refund_waiting_q |->
      refund_valid_i && refund_i == refund_q);

  // Properties
  `MO_ASSERT(within_window_a, grant_valid_o |-> within_window)
  `MO_ASSERT(within_request_a, grant_valid_o && grant_o.kind == GRANT_DYNAMIC |-> within_request)
  `MO_ASSERT(poll_empty_a, grant_valid_o && grant_o.kind == GRANT_POLL |-> poll_empty)
  `MO_ASSERT(grant_legal_a, grant_valid_o |-> grant_llid_legal)
  `MO_ASSERT(one_in_service_a, grant_counted |-> !service_q[grant_addr])
  `MO_ASSERT(within_tokens_a, within_tokens)
  `MO_COVER(dynamic_c, popped && grant_o.kind == GRANT_DYNAMIC && grant_o.total_bytes != '0)
  `MO_COVER(poll_c, popped && grant_o.kind == GRANT_POLL)
  `MO_COVER(stale_grant_c, popped && !grant_counted)
  `MO_COVER(token_limited_c, grant_counted && grant_o.kind == GRANT_DYNAMIC &&
            BOUND_W'(grant_o.total_bytes) == bound_q[grant_addr])
`endif

endmodule
