// Grant bounds of mo_dba with refill, for one watched LLID
module mo_dba_watch
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_dba_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = 4
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic        [$clog2(NUM_LLIDS)-1:0] watch_i,
  input  time_t                               start_time_i,
  input  cfg_t                                cfg_i,
  input  logic                                report_valid_i,
  output logic                                report_ready_o,
  input  report_t                             report_i,
  input  logic                                completion_valid_i,
  output logic                                completion_ready_o,
  input  completion_t                         completion_i,
  input  logic                                cycle_boundary_i,
  input  logic                                refund_valid_i,
  output logic                                refund_ready_o,
  input  refund_t                             refund_i,
  // registration flips one LLID between active and free
  input  logic                                toggle_valid_i,
  input  llid_t                               toggle_llid_i,
  input  sla_entry_t  [        NUM_LLIDS-1:0] sla_table_i,
  input  llid_entry_t [        NUM_LLIDS-1:0] llid_table_i,
  input  cal_count_t  [        NUM_LLIDS-1:0] cal_count_table_i,
  output logic                                grant_valid_o,
  input  logic                                grant_ready_i,
  output grant_req_t                          grant_o
);

  `include "mo_assert.svh"
  `include "dba_refill_reference.svh"

  localparam int unsigned ADDR_W = $clog2(NUM_LLIDS);
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned BOUND_W = REFERENCE_W + 1;
  localparam int unsigned CAP_BYTES_W = 23;
  localparam logic [BOUND_W-1:0] BOUND_CAP = BOUND_W'(1) << (CAP_BYTES_W + RATE_FRAC_W);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef struct packed {
    grant_head_t head;
    qlens_t      lengths;
  } entry_t;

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

  // Configuration and tables
  // The proof holds them constant from the start, so the induction needs no
  // flop to say when they settled. Only sched_enable follows its input.
  cfg_t                        cfg_held;
  sla_entry_t  [NUM_LLIDS-1:0] sla_held;
  llid_entry_t [NUM_LLIDS-1:0] llid_table;
  cal_count_t  [NUM_LLIDS-1:0] cal_count_table;

`ifdef FORMAL
  // Flops with no reset that hold their value, which the solver picks once
  cfg_t                        cfg_constant;
  sla_entry_t  [NUM_LLIDS-1:0] sla_constant;
  llid_entry_t [NUM_LLIDS-1:0] llid_constant;
  cal_count_t  [NUM_LLIDS-1:0] cal_count_constant;

  always_ff @(posedge clk_i) begin
    cfg_constant       <= cfg_constant;
    sla_constant       <= sla_constant;
    llid_constant      <= llid_constant;
    cal_count_constant <= cal_count_constant;
  end

  assign cfg_held        = cfg_constant;
  assign sla_held        = sla_constant;
  assign llid_table      = llid_constant;
  assign cal_count_table = cal_count_constant;
`else
  assign cfg_held        = cfg_i;
  assign sla_held        = sla_table_i;
  assign llid_table      = llid_table_i;
  assign cal_count_table = cal_count_table_i;
`endif

  // Tables, answered TABLE_READ_LATENCY cycles after the look-up
  logic                           table_req;
  llid_t                          table_llid;
  addr_t [TABLE_READ_LATENCY-1:0] lookup_q;

  always_ff @(posedge clk_i) begin
    lookup_q <= {lookup_q[TABLE_READ_LATENCY-2:0], addr_t'(table_llid)};
  end

  // Inputs as the unit sees them
  // For the solver the proof cuts lengths, sizes, depths and refunds to a few
  // bits, which leaves every bound able to bind. Only the first two queues
  // report bytes there, and rates keep bits 12 to 19 (1/16 to 16 bytes per
  // TQ).
`ifdef FORMAL
  localparam int unsigned LENGTH_W = 8;
  localparam int unsigned SIZE_W = 10;
  localparam int unsigned DEPTH_W = 11;
  localparam int unsigned REPORTED_QUEUES = 2;
  localparam int unsigned RATE_LOW = 12;
  localparam int unsigned RATE_HIGH = 19;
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
    cfg                 = cfg_held;
    sla_table           = sla_held;
    cfg.sched_enable    = cfg_i.sched_enable;
    cfg.min_grant_bytes = QLEN_W'(cfg_held.min_grant_bytes[SIZE_W-1:0]);
    refund.bytes        = bytes_t'(refund_i.bytes[DEPTH_W-1:0]);
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      report.lengths[queue] = (queue < REPORTED_QUEUES) ?
          qlen_t'(report_i.lengths[queue][LENGTH_W-1:0]) : '0;
    end
    for (int unsigned llid = 0; llid < NUM_LLIDS; llid++) begin
`ifdef FORMAL
      sla_table[llid].cir_rate   = RATE_W'(sla_held[llid].cir_rate[RATE_HIGH:RATE_LOW]) << RATE_LOW;
      sla_table[llid].pir_rate   = RATE_W'(sla_held[llid].pir_rate[RATE_HIGH:RATE_LOW]) << RATE_LOW;
`endif
      sla_table[llid].max_window = QLEN_W'(sla_held[llid].max_window[SIZE_W-1:0]);
      sla_table[llid].excess_cap = QLEN_W'(sla_held[llid].excess_cap[SIZE_W-1:0]);
      sla_table[llid].cir_depth  = TOKEN_W'(sla_held[llid].cir_depth[DEPTH_W-1:0]);
      sla_table[llid].pir_depth  = TOKEN_W'(sla_held[llid].pir_depth[DEPTH_W-1:0]);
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
    .table_llid_i      (llid_table[lookup_q[TABLE_READ_LATENCY-1]]),
    .table_cal_count_i (cal_count_table[lookup_q[TABLE_READ_LATENCY-1]]),
    .grant_valid_o     (grant_valid_o),
    .grant_ready_i     (grant_ready_i),
    .grant_o           (grant_o),
    .init_done_o       (init_done),
    .stat_valid_o      (stat_valid),
    .stat_o            (stat_data)
  );

  // Watched LLID and its context word
  // The proof's RAM model picks the LLID and keeps its word. In Verilator the
  // testbench picks it and the word is read from the RAM array.
  addr_t    watch;
  context_t word;
  context_t word_next;

`ifdef FORMAL
  assign watch = u_dba.u_ram.watch;
  assign word  = context_t'(u_dba.u_ram.word_q);
`else
  assign watch = watch_i;
  assign word  = context_t'(u_dba.u_ram.g_array.mem_q[watch_i]);
`endif

  // The word as it will be after this cycle's write
  assign word_next = (u_dba.ram_req && u_dba.ram_we && u_dba.ram_addr == watch) ?
      context_t'(u_dba.ram_wdata) : word;

  logic   watched_active;
  epoch_t watched_epoch;
  logic   assured;
  logic   best_effort;
  logic   current;

  assign watched_active = active_q[watch];
  assign watched_epoch  = epoch_q[watch];
  assign assured        = sla_table[watch].sla_class == CLASS_ASSURED;
  assign best_effort    = sla_table[watch].sla_class == CLASS_BEST_EFFORT;

  // The word holds the epoch registration gave the watched LLID last
  assign current = u_dba.init_done_q && watched_active && word_next.active && word_next.epoch == watched_epoch;

  function automatic logic watched(llid_t llid);
    return llid == llid_t'(watch);
  endfunction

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

  // Refill of the watched LLID
  // The refill contract adds rate x elapsed to the bucket that limits the
  // watched LLID's grants. The bound takes the same product in the cycle the
  // refill leaves the cut, and the elapsed times are checked against the
  // time since the activation below.
  logic         refill_watched;
  reference_t   product;
  refill_time_t refill_elapsed;
  tokens_t      refilled;

  assign refill_watched = u_dba.refill_valid_q && watched(u_dba.refill_op_q.llid) &&
      u_dba.refill_state_q.active && u_dba.refill_state_q.epoch == watched_epoch &&
      watched_active;

`ifdef FORMAL
  assign product = best_effort ? u_dba.u_pir_refill.product : u_dba.u_cir_refill.product;
  assign refill_elapsed = u_dba.u_cir_refill.elapsed_q;
`else
  refill_time_t         elapsed_q;
  logic    [RATE_W-1:0] rate_q;

  always_ff @(posedge clk_i) begin
    elapsed_q <= u_dba.multiply_elapsed_q;
    rate_q    <= best_effort ? u_dba.table_sla_i.pir_rate : u_dba.table_sla_i.cir_rate;
  end

  assign product = refill_product(elapsed_q, rate_q);
  assign refill_elapsed = elapsed_q;
`endif

  assign refilled = best_effort ? u_dba.pir_refilled : u_dba.cir_refilled;

  // Token bound
  // We keep the depth of the bucket that limits the watched LLID's grants
  // (committed for assured, peak for best effort) from its activation, add
  // every refund of its epoch unclamped and every refill product, and take
  // off every dynamic grant the timeline takes. The DBA takes a grant's bytes
  // before the timeline does, and clamps at the depth, so the bound is never
  // below what the bucket held when the grant was sized. The bound is kept
  // to 2^23 bytes, above any depth plus what can be in flight, so the cap
  // never makes it tighter than the bucket.
  bound_t bound_q;
  bound_t depth;
  logic   refund_counted;
  logic   grant_watched;

  assign depth = assured ? bound_t'(sla_table[watch].cir_depth) << RATE_FRAC_W :
      best_effort ? bound_t'(sla_table[watch].pir_depth) << RATE_FRAC_W : '0;
  assign refund_counted = refund_valid_i && refund_ready_o && watched(refund_i.llid) &&
      watched_active && refund_i.epoch == watched_epoch && (assured || best_effort);
  assign grant_watched = grant_counted && grant_addr == watch && grant_o.kind == GRANT_DYNAMIC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else begin
      logic [BOUND_W:0] next;
      next = {1'b0, bound_q};
      if (refill_watched) begin
        next = next + (BOUND_W + 1)'(product);
      end
      if (refund_counted) begin
        next = next + ((BOUND_W + 1)'(refund.bytes) << RATE_FRAC_W);
      end
      if (grant_watched) begin
        next = next - ((BOUND_W + 1)'(grant_o.total_bytes) << RATE_FRAC_W);
      end
      if (next[BOUND_W]) begin
        next = '0;
      end
      if (next > (BOUND_W + 1)'(BOUND_CAP)) begin
        next = (BOUND_W + 1)'(BOUND_CAP);
      end
      if (toggle && toggle_addr == watch) begin
        next = watched_active ? '0 : {1'b0, depth};
      end
      bound_q <= next[BOUND_W-1:0];
    end
  end

  // Refilled time
  // Within 2^21 TQ of an activation the elapsed times the refills of the
  // watched LLID take add up to no more than the time since the activation.
  localparam int unsigned SINCE_W = REFILL_TIME_W - 1;

  logic [SINCE_W:0] since_q;
  logic [SINCE_W:0] accrued_q;
  logic             ticked;

  assign ticked = now_q.phase == LAST_PHASE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q   <= '0;
      accrued_q <= '0;
    end else if (toggle && toggle_addr == watch) begin
      since_q   <= '0;
      accrued_q <= '0;
    end else if (!since_q[SINCE_W]) begin
      since_q <= since_q + (SINCE_W + 1)'(ticked);
      if (refill_watched) begin
        accrued_q <= accrued_q + (SINCE_W + 1)'(refill_elapsed);
      end
    end
  end

  // Previous cycle, for the assumptions on held inputs
  logic        report_waiting_q;
  report_t     report_q;
  logic        completion_waiting_q;
  completion_t completion_q;
  logic        refund_waiting_q;
  refund_t     refund_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_waiting_q     <= 1'b0;
      completion_waiting_q <= 1'b0;
      refund_waiting_q     <= 1'b0;
    end else begin
      report_waiting_q     <= report_valid_i && !report_ready_o;
      completion_waiting_q <= completion_valid_i && !completion_ready_o;
      refund_waiting_q     <= refund_valid_i && !refund_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    report_q     <= report_i;
    completion_q <= completion_i;
    refund_q     <= refund_i;
  end

  // Sites that can hold the watched LLID
  // Grants: the split in its write cycle, the entry committed in the next
  // one, and the occupied entries of the output queue.
  localparam int unsigned GRANT_SITES = OUT_DEPTH + 2;

  entry_t [OUT_DEPTH-1:0]   queue;
  logic   [PTR_W-1:0]       read_ptr;
  logic   [PTR_W-1:0]       write_ptr;
  logic   [PTR_W:0]         count;
  logic   [OUT_DEPTH-1:0]   occupied;
  grant_head_t [GRANT_SITES-1:0] grant_head;
  logic   [GRANT_SITES-1:0] grant_held;
  logic   [GRANT_SITES-1:0] grant_current;
  bound_t                   grant_bytes;

  assign queue     = u_dba.u_output.data_q;
  assign read_ptr  = u_dba.u_output.read_ptr_q;
  assign write_ptr = u_dba.u_output.write_ptr_q;
  assign count     = u_dba.u_output.count_q;

  always_comb begin
    for (int unsigned index = 0; index < OUT_DEPTH; index++) begin
      occupied[index] = 32'(PTR_W'(index - 32'(read_ptr))) < 32'(count);
      grant_head[index] = queue[index].head;
      grant_held[index] = occupied[index];
    end
    grant_head[OUT_DEPTH]     = queue[write_ptr].head;
    grant_held[OUT_DEPTH]     = u_dba.split_done_q && !u_dba.split_voided_q;
    grant_head[OUT_DEPTH+1]   = u_dba.split_head_q;
    grant_held[OUT_DEPTH+1]   = u_dba.split_valid_q && u_dba.write_live;
    grant_bytes = '0;
    for (int unsigned site = 0; site < GRANT_SITES; site++) begin
      grant_current[site] = grant_held[site] && watched(grant_head[site].llid) &&
          grant_head[site].kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
          grant_head[site].epoch == watched_epoch;
      if (grant_current[site] && grant_head[site].kind == GRANT_DYNAMIC) begin
        grant_bytes = grant_bytes + bound_t'(grant_head[site].total_bytes);
      end
    end
  end

  // Completions of the current epoch taken by the DBA: the input register
  // and the operation before its decision
  localparam int unsigned COMPLETION_SITES = 4;

  logic [COMPLETION_SITES-1:0] completion_site;
  tag_t [COMPLETION_SITES-1:0] completion_tag;
  logic                        look_op_valid;
  logic                        fetch_op_valid;
  logic                        refill_op_valid;

  assign look_op_valid   = u_dba.look_valid_q || u_dba.read_valid_q;
  assign fetch_op_valid  = u_dba.fetch_valid_q || u_dba.multiply_valid_q;
  assign refill_op_valid = u_dba.refill_valid_q || u_dba.decide_valid_q;

  function automatic logic op_current(op_t op, op_kind_e kind);
    return op.kind == kind && watched(op.llid) && op.epoch == watched_epoch;
  endfunction

  assign completion_site[0] = u_dba.completion_held_q && watched(u_dba.completion_q.llid) &&
      u_dba.completion_q.epoch == watched_epoch;
  assign completion_tag[0] = u_dba.completion_q.tag;
  assign completion_site[1] = look_op_valid && op_current(u_dba.look_op_q, OP_COMPLETION);
  assign completion_tag[1] = u_dba.look_op_q.tag;
  assign completion_site[2] = fetch_op_valid && op_current(u_dba.fetch_op_q, OP_COMPLETION);
  assign completion_tag[2] = u_dba.fetch_op_q.tag;
  assign completion_site[3] = refill_op_valid && op_current(u_dba.refill_op_q, OP_COMPLETION);
  assign completion_tag[3] = u_dba.refill_op_q.tag;

  // Refunds of the current epoch taken by the DBA and not yet in a bucket
  logic   refund_held_current;
  logic   refund_look_current;
  logic   refund_fetch_current;
  bound_t refund_pending;

  assign refund_held_current = u_dba.refund_held_q && watched(u_dba.refund_q.llid) &&
      u_dba.refund_q.epoch == watched_epoch;
  assign refund_look_current = look_op_valid && op_current(u_dba.look_op_q, OP_REFUND);
  assign refund_fetch_current = fetch_op_valid && op_current(u_dba.fetch_op_q, OP_REFUND);
  assign refund_pending = (refill_watched && u_dba.refill_op_q.kind == OP_REFUND &&
                           u_dba.refill_op_q.epoch == watched_epoch ?
                           bound_t'(u_dba.refill_op_q.bytes) : '0) +
      (refund_held_current ? bound_t'(u_dba.refund_q.bytes) : '0) +
      (refund_look_current ? bound_t'(u_dba.look_op_q.bytes) : '0) +
      (refund_fetch_current ? bound_t'(u_dba.fetch_op_q.bytes) : '0);

  // Bucket of the watched LLID as the pipeline holds it: the refill output
  // and the decision's copy while its operation is there, else the word
  logic   refill_at_cut;
  logic   refill_at_decide;
  bound_t bucket;
  bound_t bound_now;

  assign refill_at_cut = refill_watched;
  assign refill_at_decide = u_dba.decide_valid_q && watched(u_dba.refill_op_q.llid) &&
      u_dba.refill_state_q.active && u_dba.refill_state_q.epoch == watched_epoch;

  always_comb begin
    if (refill_at_decide) begin
      bucket = bound_t'(best_effort ? u_dba.decide_pir_q : u_dba.decide_cir_q);
    end else begin
      bucket = bound_t'(best_effort ? word_next.pir_tokens : word_next.cir_tokens);
    end
  end

  assign bound_now = bound_q;

  // Operations on the watched LLID between its read and its write
  logic [5:0] watched_stage;

  assign watched_stage[0] = u_dba.read_valid_q && watched(u_dba.look_op_q.llid);
  assign watched_stage[1] = u_dba.fetch_valid_q && watched(u_dba.fetch_op_q.llid);
  assign watched_stage[2] = u_dba.multiply_valid_q && watched(u_dba.fetch_op_q.llid);
  assign watched_stage[3] = u_dba.refill_valid_q && watched(u_dba.refill_op_q.llid);
  assign watched_stage[4] = u_dba.decide_valid_q && watched(u_dba.refill_op_q.llid);
  assign watched_stage[5] = u_dba.write_valid_q && watched(u_dba.write_llid_q);

  function automatic logic at_most_one(logic [15:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  function automatic logic entry_legal(entry_t entry, sla_entry_t [NUM_LLIDS-1:0] table_now);
    return 32'(entry.head.llid) < NUM_LLIDS &&
        entry.head.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
        entry.head.total_bytes <= bytes_t'(table_now[addr_t'(entry.head.llid)].max_window) &&
        (entry.head.kind != GRANT_POLL || (entry.head.total_bytes == '0 && entry.lengths == '0));
  endfunction

  function automatic logic op_in_range(logic valid, op_t op);
    return !valid || 32'(op.llid) < NUM_LLIDS;
  endfunction

  // Properties on the offered grant
  logic within_window;
  logic poll_empty;
  logic grant_llid_legal;
  logic second_in_service;
  logic within_tokens;
  logic refill_in_time;

  assign within_window = grant_o.total_bytes <= bytes_t'(sla_table[grant_addr].max_window);
  assign poll_empty = grant_o.kind != GRANT_POLL ||
      (grant_o.total_bytes == '0 && grant_o.lengths == '0 && grant_o.bitmap == '0);
  assign grant_llid_legal = 32'(grant_o.llid) < NUM_LLIDS &&
      grant_o.kind inside {GRANT_DYNAMIC, GRANT_POLL};
  assign second_in_service = grant_counted && grant_addr == watch && service_q[watch];
  assign within_tokens = !grant_watched ||
      (bound_t'(grant_o.total_bytes) << RATE_FRAC_W) <= bound_q;
  assign refill_in_time = since_q[SINCE_W] || accrued_q <= since_q;

  // Invariants
  // Pipeline: each operation register serves two stages, operations issue
  // in even cycles, and every LLID in flight is one of the four.
  logic pipeline_shape;
  logic pipeline_in_range;
  logic watched_alone;
  logic watched_read;
  logic elapsed_held;
  logic watched_state;
  logic tables_aligned;

  assign pipeline_shape = !(u_dba.look_valid_q && u_dba.read_valid_q) &&
      !(u_dba.fetch_valid_q && u_dba.multiply_valid_q) &&
      !(u_dba.refill_valid_q && u_dba.decide_valid_q) &&
      (!u_dba.look_valid_q || u_dba.write_slot_q) && (!u_dba.read_valid_q || !u_dba.write_slot_q) &&
      (!u_dba.fetch_valid_q || u_dba.write_slot_q) &&
      (!u_dba.multiply_valid_q || !u_dba.write_slot_q) &&
      (!u_dba.refill_valid_q || u_dba.write_slot_q) &&
      (!u_dba.decide_valid_q || !u_dba.write_slot_q) &&
      (!u_dba.write_valid_q || u_dba.write_slot_q) &&
      (u_dba.init_done_q || !(look_op_valid || fetch_op_valid || refill_op_valid ||
                              u_dba.write_valid_q || u_dba.split_valid_q || u_dba.split_done_q)) &&
      (!u_dba.split_valid_q || u_dba.write_valid_q) &&
      (!u_dba.split_voided_q || u_dba.split_done_q) &&
      u_dba.u_output.written_q == u_dba.split_done_q;
  assign pipeline_in_range = op_in_range(look_op_valid, u_dba.look_op_q) &&
      op_in_range(fetch_op_valid, u_dba.fetch_op_q) &&
      op_in_range(refill_op_valid, u_dba.refill_op_q) &&
      (!u_dba.write_valid_q || 32'(u_dba.write_llid_q) < NUM_LLIDS) &&
      (!u_dba.split_valid_q || 32'(u_dba.split_head_q.llid) < NUM_LLIDS) &&
      (!u_dba.control_held_q || 32'(u_dba.control_q.llid) < NUM_LLIDS) &&
      (!u_dba.report_held_q || 32'(u_dba.report_q.llid) < NUM_LLIDS) &&
      (!u_dba.completion_held_q || 32'(u_dba.completion_q.llid) < NUM_LLIDS) &&
      (!u_dba.refund_held_q || 32'(u_dba.refund_q.llid) < NUM_LLIDS) &&
      32'(u_dba.u_sweep.pointer_q) < NUM_LLIDS && (!control_valid_q ||
      32'(control_q.llid) < NUM_LLIDS);
  // One operation on the watched LLID between read and write, and none at
  // the read or multiply stages when another one is looked up
  assign watched_alone = at_most_one(16'(watched_stage)) &&
      !(u_dba.look_valid_q && watched(u_dba.look_op_q.llid) &&
        (watched_stage[1] || watched_stage[3]));
  function automatic refill_time_t elapsed_since(refill_time_t now_tq);
    return word.active ? now_tq - word.last_refill : '0;
  endfunction

  assign watched_read = !(fetch_op_valid && watched(u_dba.fetch_op_q.llid)) ||
      context_t'(u_dba.ram_rdata) == word;
  assign elapsed_held = (!(u_dba.multiply_valid_q && watched(u_dba.fetch_op_q.llid)) ||
                         u_dba.multiply_elapsed_q == elapsed_since(u_dba.fetch_op_q.now_tq)) &&
      (!(u_dba.refill_valid_q && watched(u_dba.refill_op_q.llid)) ||
       refill_elapsed == elapsed_since(u_dba.refill_op_q.now_tq));
  assign watched_state = !(refill_op_valid && watched(u_dba.refill_op_q.llid)) || (
      u_dba.refill_state_q.epoch == word.epoch && u_dba.refill_state_q.active == word.active &&
      u_dba.refill_state_q.in_service == word.in_service && u_dba.refill_state_q.tag == word.tag &&
      u_dba.refill_state_q.pending_valid == word.pending_valid);
  assign tables_aligned = (!u_dba.look_valid_q || lookup_q[0] == addr_t'(u_dba.look_op_q.llid)) &&
      (!u_dba.read_valid_q || lookup_q[1] == addr_t'(u_dba.look_op_q.llid)) &&
      (!u_dba.fetch_valid_q || lookup_q[2] == addr_t'(u_dba.fetch_op_q.llid)) &&
      (!u_dba.multiply_valid_q || lookup_q[3] == addr_t'(u_dba.fetch_op_q.llid)) &&
      (!refill_op_valid || (u_dba.refill_sla_q == sla_table[addr_t'(u_dba.refill_op_q.llid)] &&
                            u_dba.refill_entry_q == llid_table[addr_t'(u_dba.refill_op_q.llid)] &&
                            u_dba.refill_cal_count_q ==
                            cal_count_table[addr_t'(u_dba.refill_op_q.llid)]));

  // Request sums: the running sums that travel beside the request match it
  // in every stage, so a poll, which grants nothing, splits into nothing
  function automatic logic prefix_matches(prefixes_t prefix, qlens_t lengths);
    bytes_t sum;
    logic   match;
    sum   = '0;
    match = 1'b1;
    for (int unsigned queue = 0; queue < SPLIT_PREFIXES; queue++) begin
      sum = sum + bytes_t'(lengths[queue]);
      if (prefix[queue] != sum) begin
        match = 1'b0;
      end
    end
    return match;
  endfunction

  logic   request_sums;
  qlens_t request;

  assign request = u_dba.request_q;

  always_comb begin
    request_sums = 1'b1;
    if (u_dba.multiply_valid_q) begin
      for (int unsigned pair = 0; pair < NUM_QUEUES / 2; pair++) begin
        if (u_dba.u_request.even_q[pair] != request[2*pair] ||
            u_dba.u_request.pairs_q[pair] !=
            bytes_t'(request[2*pair]) + bytes_t'(request[2*pair+1])) begin
          request_sums = 1'b0;
        end
      end
    end
    if (u_dba.refill_valid_q && !(u_dba.u_request.queue0_q == request[0] &&
                                  u_dba.u_request.queue4_q == request[4] &&
                                  u_dba.u_request.head2_q == bytes_t'(request[0]) +
                                  bytes_t'(request[1]) &&
                                  u_dba.u_request.head3_q == bytes_t'(request[0]) +
                                  bytes_t'(request[1]) + bytes_t'(request[2]) &&
                                  u_dba.u_request.head4_q == bytes_t'(request[0]) +
                                  bytes_t'(request[1]) + bytes_t'(request[2]) +
                                  bytes_t'(request[3]) &&
                                  u_dba.u_request.tail2_q == bytes_t'(request[4]) +
                                  bytes_t'(request[5]) &&
                                  u_dba.u_request.tail3_q == bytes_t'(request[4]) +
                                  bytes_t'(request[5]) + bytes_t'(request[6]) &&
                                  u_dba.u_request.tail4_q == bytes_t'(request[4]) +
                                  bytes_t'(request[5]) + bytes_t'(request[6]) +
                                  bytes_t'(request[7]))) begin
      request_sums = 1'b0;
    end
    if (u_dba.decide_valid_q && !(prefix_matches(u_dba.decide_prefix, u_dba.decide_request_q) &&
                                  u_dba.decide_window_part <=
                                  bytes_t'(u_dba.refill_sla_q.max_window))) begin
      request_sums = 1'b0;
    end
    if (u_dba.split_valid_q && !prefix_matches(u_dba.split_prefix_q, u_dba.decide_request_q)) begin
      request_sums = 1'b0;
    end
  end

  // Output queue: the count matches the pointers, every credit is counted,
  // and every entry that can leave is a legal grant
  logic queue_shape;
  logic queue_legal;

  assign queue_shape = count <= (PTR_W + 1)'(OUT_DEPTH) && write_ptr == read_ptr + PTR_W'(count) &&
      u_dba.u_output.pop_valid_q == (count != '0) &&
      32'(u_dba.credits_q) + 32'(u_dba.split_valid_q) + 32'(u_dba.split_done_q) + 32'(count) ==
      OUT_DEPTH && (!u_dba.split_done_q || queue[write_ptr].head == u_dba.split_head_q);

  always_comb begin
    queue_legal = 1'b1;
    for (int unsigned index = 0; index < OUT_DEPTH; index++) begin
      if ((occupied[index] || (u_dba.split_done_q && PTR_W'(index) == write_ptr)) &&
          !entry_legal(queue[index], sla_table)) begin
        queue_legal = 1'b0;
      end
    end
  end

  // Epochs of the watched LLID never run ahead of registration's, and a
  // registration change of the current epoch goes the way registration went
  logic epochs_behind;
  logic [16:0] stale;

  // A change of the current epoch goes the way registration went
  function automatic logic control_behind(epoch_t epoch, logic activate);
    return epoch < watched_epoch || (epoch == watched_epoch && activate == watched_active);
  endfunction

  // Changes in flight, oldest first, carry rising epochs above the word's
  logic   [4:0] control_site;
  epoch_t [4:0] control_epoch;
  logic         controls_rise;

  function automatic logic control_op(logic valid, op_t op);
    return valid && watched(op.llid) && op.kind inside {OP_ACTIVATE, OP_DEREGISTER};
  endfunction

  assign control_site[0]  = control_op(refill_op_valid, u_dba.refill_op_q);
  assign control_epoch[0] = u_dba.refill_op_q.epoch;
  assign control_site[1]  = control_op(fetch_op_valid, u_dba.fetch_op_q);
  assign control_epoch[1] = u_dba.fetch_op_q.epoch;
  assign control_site[2]  = control_op(look_op_valid, u_dba.look_op_q);
  assign control_epoch[2] = u_dba.look_op_q.epoch;
  assign control_site[3]  = u_dba.control_held_q && watched(u_dba.control_q.llid);
  assign control_epoch[3] = u_dba.control_q.epoch;
  assign control_site[4]  = control_valid_q && watched(control_q.llid);
  assign control_epoch[4] = control_q.epoch;

  always_comb begin
    epoch_t last;
    last          = u_dba.init_done_q ? word.epoch : '0;
    controls_rise = 1'b1;
    for (int unsigned site = 0; site < 5; site++) begin
      if (control_site[site]) begin
        if (control_epoch[site] <= last) begin
          controls_rise = 1'b0;
        end
        last = control_epoch[site];
      end
    end
  end

  always_comb begin
    stale    = '0;
    stale[16] = watched_active && watched_epoch == '0;
    stale[0] = u_dba.init_done_q &&
        !(word_next.epoch <= watched_epoch && word.epoch <= watched_epoch);
    for (int unsigned site = 0; site < GRANT_SITES; site++) begin
      if (grant_held[site] && watched(grant_head[site].llid) &&
          grant_head[site].epoch > watched_epoch) begin
        stale[1] = 1'b1;
      end
    end
    if (u_dba.completion_held_q && watched(u_dba.completion_q.llid) &&
        u_dba.completion_q.epoch > watched_epoch) begin
      stale[2] = 1'b1;
    end
    if (u_dba.refund_held_q && watched(u_dba.refund_q.llid) &&
        u_dba.refund_q.epoch > watched_epoch) begin
      stale[3] = 1'b1;
    end
    if (look_op_valid && watched(u_dba.look_op_q.llid) &&
        u_dba.look_op_q.kind inside {OP_COMPLETION, OP_REFUND} &&
        u_dba.look_op_q.epoch > watched_epoch) begin
      stale[4] = 1'b1;
    end
    if (fetch_op_valid && watched(u_dba.fetch_op_q.llid) &&
        u_dba.fetch_op_q.kind inside {OP_COMPLETION, OP_REFUND} &&
        u_dba.fetch_op_q.epoch > watched_epoch) begin
      stale[5] = 1'b1;
    end
    if (refill_op_valid && watched(u_dba.refill_op_q.llid) &&
        u_dba.refill_op_q.kind == OP_COMPLETION && u_dba.refill_op_q.epoch > watched_epoch) begin
      stale[6] = 1'b1;
    end
    if (control_valid_q && watched(control_q.llid) && control_q.epoch != watched_epoch) begin
      stale[7] = 1'b1;
    end
    if (completion_waiting_q && watched(completion_q.llid) &&
        completion_q.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
        completion_q.epoch > watched_epoch) begin
      stale[8] = 1'b1;
    end
    if (refund_waiting_q && watched(refund_q.llid) && refund_q.epoch > watched_epoch) begin
      stale[9] = 1'b1;
    end
    if (control_valid_q && watched(control_q.llid) &&
        !control_behind(control_q.epoch, control_q.op == LLID_ACTIVATE)) begin
      stale[10] = 1'b1;
    end
    if (u_dba.control_held_q && watched(u_dba.control_q.llid) &&
        !control_behind(u_dba.control_q.epoch, u_dba.control_q.op == LLID_ACTIVATE)) begin
      stale[11] = 1'b1;
    end
    if (look_op_valid && watched(u_dba.look_op_q.llid) &&
        u_dba.look_op_q.kind inside {OP_ACTIVATE, OP_DEREGISTER} &&
        !control_behind(u_dba.look_op_q.epoch, u_dba.look_op_q.kind == OP_ACTIVATE)) begin
      stale[12] = 1'b1;
    end
    if (fetch_op_valid && watched(u_dba.fetch_op_q.llid) &&
        u_dba.fetch_op_q.kind inside {OP_ACTIVATE, OP_DEREGISTER} &&
        !control_behind(u_dba.fetch_op_q.epoch, u_dba.fetch_op_q.kind == OP_ACTIVATE)) begin
      stale[13] = 1'b1;
    end
    if (refill_op_valid && watched(u_dba.refill_op_q.llid) &&
        u_dba.refill_op_q.kind inside {OP_ACTIVATE, OP_DEREGISTER} &&
        !control_behind(u_dba.refill_op_q.epoch, u_dba.refill_op_q.kind == OP_ACTIVATE)) begin
      stale[14] = 1'b1;
    end
    if (u_dba.init_done_q && word_next.epoch == watched_epoch &&
        word_next.active != watched_active) begin
      stale[15] = 1'b1;
    end

  end

  // A completion offered to the DBA and not yet taken answers the grant in
  // service
  logic completion_waits_now;
  logic completion_waits;

  assign completion_waits_now = completion_waiting_q && watched(completion_q.llid) &&
      completion_q.kind inside {GRANT_DYNAMIC, GRANT_POLL} && completion_q.epoch == watched_epoch;
  assign completion_waits = !completion_waits_now ||
      (service_q[watch] && service_tag_q[watch] == completion_q.tag);

  // Service: a grant of the current epoch is in one place at a time, the
  // queue, the wrapper's in-service flag or a completion on its way, and the
  // word carries it as in service with its tag
  logic service_held;
  logic grants_held;
  logic completions_held;
  logic inactive_clear;

  assign service_held = !service_q[watch] || (current && word_next.in_service &&
      word_next.tag == service_tag_q[watch] && grant_current == '0 && completion_site == '0);

  always_comb begin
    grants_held = at_most_one(16'(grant_current));
    for (int unsigned site = 0; site < GRANT_SITES; site++) begin
      if (grant_current[site] && !(current && word_next.in_service &&
                                   word_next.tag == grant_head[site].tag &&
                                   completion_site == '0 && !completion_waits_now &&
                                   (grant_head[site].kind == GRANT_POLL || assured ||
                                    best_effort))) begin
        grants_held = 1'b0;
      end
    end
  end

  assign epochs_behind = stale == '0 && controls_rise;

  always_comb begin
    completions_held = at_most_one(16'(completion_site));
    for (int unsigned site = 0; site < COMPLETION_SITES; site++) begin
      if (completion_site[site] && !(current && word_next.in_service &&
                                     word_next.tag == completion_tag[site] &&
                                     !completion_waits_now)) begin
        completions_held = 1'b0;
      end
    end
  end

  // An inactive word holds nothing. The init walk clears the word, and
  // nothing else runs before it ends.
  logic init_clear;

  assign init_clear = u_dba.init_done_q || ((u_dba.walk_q <= watch || word == '0) && count == '0 &&
      !u_dba.control_held_q && !u_dba.report_held_q && !u_dba.completion_held_q &&
      !u_dba.refund_held_q && !service_q[watch] && !u_dba.split_valid_q && !u_dba.split_done_q);
  assign inactive_clear = !u_dba.init_done_q || word.active || (!word.in_service && !word.pending_valid &&
                                          word.cir_tokens == '0 && word.pir_tokens == '0 &&
                                          word.last_refill == '0);

  // Tokens: the bucket, the grant of the current epoch on its way and the
  // refunds not yet added stay within the bound. Before the activation
  // reaches the word, the depth takes the bucket's place.
  logic tokens_held;
  logic bucket_within_depth;

`ifdef FORMAL
  logic   cut_held;
  tokens_t cut_tokens;
  bytes_t  cut_refund;
  logic    cut_fill;

  assign cut_tokens = best_effort ? u_dba.u_pir_refill.tokens_q : u_dba.u_cir_refill.tokens_q;
  assign cut_refund = best_effort ? u_dba.u_pir_refill.refund_q : u_dba.u_cir_refill.refund_q;
  assign cut_fill   = best_effort ? u_dba.u_pir_refill.fill_q : u_dba.u_cir_refill.fill_q;
  assign cut_held = !refill_watched || !(assured || best_effort) || (cut_tokens == (best_effort ? word.pir_tokens :
      word.cir_tokens) && !cut_fill && cut_refund == (u_dba.refill_op_q.kind == OP_REFUND &&
      u_dba.refill_op_q.epoch == watched_epoch ? u_dba.refill_op_q.bytes : '0));
`else
  logic cut_held;
  assign cut_held = 1'b1;
`endif

  assign tokens_held = cut_held && bound_q <= BOUND_CAP && (!watched_active || !(assured || best_effort) || ((current ? bucket : depth) +
      (grant_bytes << RATE_FRAC_W) + (refund_pending << RATE_FRAC_W) <=
      bound_now));
  function automatic bound_t tracked(tokens_t cir, tokens_t pir);
    return bound_t'(best_effort ? pir : cir);
  endfunction

  assign bucket_within_depth = !(assured || best_effort) ||
      ((!u_dba.init_done_q || (tracked(word.cir_tokens, word.pir_tokens) <= depth &&
                                tracked(word_next.cir_tokens, word_next.pir_tokens) <= depth)) &&
       (!(u_dba.refill_valid_q && watched(u_dba.refill_op_q.llid)) || bound_t'(refilled) <= depth) &&
       (!(u_dba.decide_valid_q && watched(u_dba.refill_op_q.llid)) ||
        tracked(u_dba.decide_cir_q, u_dba.decide_pir_q) <= depth));

  // Refill time: the refills since the activation and the time since the
  // last one fit in the time since the activation
  logic time_held;
  refill_time_t last_refill;

  assign last_refill = refill_at_decide ? u_dba.refill_op_q.now_tq : word_next.last_refill;
  function automatic logic issued_since(logic valid, op_t op);
    return !(valid && op.kind == OP_ACTIVATE && watched(op.llid) && op.epoch == watched_epoch) ||
        (SINCE_W + 1)'(refill_time_t'(now_q.tq[REFILL_TIME_W-1:0] - op.now_tq)) <= since_q;
  endfunction

  // Operations on the watched LLID took the time at issue, a given number
  // of cycles ago, and after the word's last refill
  function automatic refill_time_t ago(refill_time_t then);
    return now_q.tq[REFILL_TIME_W-1:0] - then;
  endfunction

  // The order against the word's time is kept within 2^21 TQ of the
  // activation only, because the refill time wraps at 2^22 TQ.
  logic timed;

  assign timed = u_dba.init_done_q && watched_active && word.active &&
      word.epoch == watched_epoch && !since_q[SINCE_W];

  function automatic logic issued_recently(logic valid, llid_t llid, refill_time_t then,
                                           int unsigned cycles);
    return !(valid && watched(llid)) ||
        (32'(ago(then)) * CYCLES_PER_TQ + 32'(now_q.phase) >= cycles &&
         32'(ago(then)) * CYCLES_PER_TQ + 32'(now_q.phase) <= cycles + 32'(LAST_PHASE) &&
         (!timed || ago(then) <= ago(word.last_refill)));
  endfunction

  logic [6:0] recent;
  logic       times_recent;

  assign recent[0] = issued_recently(u_dba.look_valid_q, u_dba.look_op_q.llid,
                                     u_dba.look_op_q.now_tq, 1);
  assign recent[1] = issued_recently(u_dba.read_valid_q, u_dba.look_op_q.llid,
                                     u_dba.look_op_q.now_tq, 2);
  assign recent[2] = issued_recently(u_dba.fetch_valid_q, u_dba.fetch_op_q.llid,
                                     u_dba.fetch_op_q.now_tq, 3);
  assign recent[3] = issued_recently(u_dba.multiply_valid_q, u_dba.fetch_op_q.llid,
                                     u_dba.fetch_op_q.now_tq, 4);
  assign recent[4] = issued_recently(u_dba.refill_valid_q, u_dba.refill_op_q.llid,
                                     u_dba.refill_op_q.now_tq, 5);
  assign recent[5] = issued_recently(u_dba.decide_valid_q, u_dba.refill_op_q.llid,
                                     u_dba.refill_op_q.now_tq, 6);
  assign recent[6] = !(u_dba.write_valid_q && watched(u_dba.write_llid_q)) ||
      (32'(ago(u_dba.write_now_q)) * CYCLES_PER_TQ + 32'(now_q.phase) >= 7 &&
       32'(ago(u_dba.write_now_q)) * CYCLES_PER_TQ + 32'(now_q.phase) <= 7 + 32'(LAST_PHASE) &&
       (!(u_dba.look_valid_q && watched(u_dba.look_op_q.llid)) ||
        ago(u_dba.look_op_q.now_tq) <= ago(u_dba.write_now_q)));
  assign times_recent = &recent && (!timed ||
      32'(ago(word.last_refill)) * CYCLES_PER_TQ + 32'(now_q.phase) >= 8);

  assign time_held = times_recent && (since_q[SINCE_W] || accrued_q <= since_q && (current ?
      32'(accrued_q) + 32'(ago(last_refill)) <= 32'(since_q) : (!watched_active ||
      (accrued_q == '0 && issued_since(look_op_valid, u_dba.look_op_q) &&
       issued_since(fetch_op_valid, u_dba.fetch_op_q) &&
       issued_since(refill_op_valid, u_dba.refill_op_q)))));

  // Legal inputs
  // The burst monitor completes only entries the timeline has placed, so a
  // new completion of a dynamic or poll grant answers the grant in service
  // with its epoch and tag. A refund answers a grant, so its epoch is never
  // ahead of registration's. Registration moves each epoch on at most 255
  // times, so an epoch value is never used twice.
  logic config_legal;
  logic completion_legal;
  logic refund_epoch_legal;
  logic toggle_legal;

  assign config_legal = cfg.sweep_step_cycles >= 16'd2 && cfg.sweep_step_cycles <= 16'd4096;
  assign completion_legal = 32'(completion_i.llid) < NUM_LLIDS &&
      (!(completion_i.kind inside {GRANT_DYNAMIC, GRANT_POLL}) || (completion_current &&
      service_q[completion_addr] && completion_i.tag == service_tag_q[completion_addr]));
  assign refund_epoch_legal = 32'(refund_i.llid) < NUM_LLIDS &&
      refund_i.epoch <= epoch_q[addr_t'(refund_i.llid)];
  assign toggle_legal = 32'(toggle_llid_i) < NUM_LLIDS &&
      (!toggle_valid_i || epoch_q[toggle_addr] != '1);

  logic unused_outputs;
  assign unused_outputs = ^{table_req, init_done, stat_valid, stat_data, watch_i, sla_table_i,
                            llid_table_i, cal_count_table_i, cfg_i};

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
  toggle_legal_m :
  assume property (@(posedge clk_i) toggle_legal);
  report_legal_m :
  assume property (@(posedge clk_i) !report_valid_i || 32'(report_i.llid) < NUM_LLIDS);
  refund_legal_m :
  assume property (@(posedge clk_i) !refund_valid_i || refund_waiting_q || refund_epoch_legal);
  completion_legal_m :
  assume property (@(posedge clk_i) !completion_valid_i || completion_waiting_q || completion_legal);
  report_held_m :
  assume property (@(posedge clk_i) !report_waiting_q || (report_valid_i && report_i == report_q));
  completion_held_m :
  assume property (@(posedge clk_i) !completion_waiting_q ||
      (completion_valid_i && completion_i == completion_q));
  refund_held_m :
  assume property (@(posedge clk_i) !refund_waiting_q || (refund_valid_i && refund_i == refund_q));

  // Proof stages
  // Each proof task asserts one group and assumes the groups before it,
  // which the earlier tasks prove: 1 the pipeline and output queue, 2 the
  // watched LLID's service, 3 its refill time and 4 its tokens.
  localparam int unsigned STAGE = `DBA_STAGE;

`define DBA_CHECK(group, name, expr) \
  if (STAGE == group) begin : g_``name \
    name : assert property (@(posedge clk_i) disable iff (!rst_ni) expr); \
  end else if (STAGE > group) begin : g_``name``_proved \
    name : assume property (@(posedge clk_i) disable iff (!rst_ni) expr); \
  end

  `DBA_CHECK(1, within_window_a, !grant_valid_o || within_window)
  `DBA_CHECK(1, poll_empty_a, !grant_valid_o || poll_empty)
  `DBA_CHECK(1, grant_legal_a, !grant_valid_o || grant_llid_legal)
  `DBA_CHECK(1, pipeline_shape_a, pipeline_shape)
  `DBA_CHECK(1, pipeline_in_range_a, pipeline_in_range)
  `DBA_CHECK(1, tables_aligned_a, tables_aligned)
  `DBA_CHECK(1, request_sums_a, request_sums)
  `DBA_CHECK(1, queue_shape_a, queue_shape)
  `DBA_CHECK(1, queue_legal_a, queue_legal)

  `DBA_CHECK(2, one_in_service_a, !second_in_service)
  `DBA_CHECK(2, init_clear_a, init_clear)
  `DBA_CHECK(2, inactive_clear_a, inactive_clear)
  `DBA_CHECK(2, watched_alone_a, watched_alone)
  `DBA_CHECK(2, watched_read_a, watched_read)
  `DBA_CHECK(2, watched_state_a, watched_state)
  `DBA_CHECK(2, epochs_behind_a, epochs_behind)
  `DBA_CHECK(2, service_held_a, service_held)
  `DBA_CHECK(2, grants_held_a, grants_held)
  `DBA_CHECK(2, completions_held_a, completions_held)
  `DBA_CHECK(2, completion_waits_a, completion_waits)

  `DBA_CHECK(3, refill_in_time_a, refill_in_time)
  `DBA_CHECK(3, elapsed_held_a, elapsed_held)
  `DBA_CHECK(3, time_held_a, time_held)

  `DBA_CHECK(4, within_tokens_a, within_tokens)
  `DBA_CHECK(4, tokens_held_a, tokens_held)
  `DBA_CHECK(4, bucket_within_depth_a, bucket_within_depth)

`undef DBA_CHECK
`else
  // Environment
  start_phase_m :
  assume property (@(posedge clk_i) !rst_ni |-> start_time_i.phase <= LAST_PHASE);
  config_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) config_legal);
  toggle_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) toggle_legal);
  report_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) report_valid_i |->
      32'(report_i.llid) < NUM_LLIDS);
  refund_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) refund_valid_i && !refund_waiting_q |->
      refund_epoch_legal);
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
  `MO_ASSERT(poll_empty_a, grant_valid_o |-> poll_empty)
  `MO_ASSERT(grant_legal_a, grant_valid_o |-> grant_llid_legal)
  `MO_ASSERT(one_in_service_a, !second_in_service)
  `MO_ASSERT(within_tokens_a, within_tokens)
  `MO_ASSERT(refill_in_time_a, refill_in_time)

  // Invariants
  `MO_ASSERT(pipeline_shape_a, pipeline_shape)
  `MO_ASSERT(pipeline_in_range_a, pipeline_in_range)
  `MO_ASSERT(watched_alone_a, watched_alone)
  `MO_ASSERT(watched_read_a, watched_read)
  `MO_ASSERT(elapsed_held_a, elapsed_held)
  `MO_ASSERT(watched_state_a, watched_state)
  `MO_ASSERT(tables_aligned_a, tables_aligned)
  `MO_ASSERT(request_sums_a, request_sums)
  `MO_ASSERT(queue_shape_a, queue_shape)
  `MO_ASSERT(queue_legal_a, queue_legal)
  `MO_ASSERT(epochs_behind_a, epochs_behind)
  `MO_ASSERT(service_held_a, service_held)
  `MO_ASSERT(grants_held_a, grants_held)
  `MO_ASSERT(completions_held_a, completions_held)
  `MO_ASSERT(completion_waits_a, completion_waits)
  `MO_ASSERT(init_clear_a, init_clear)
  `MO_ASSERT(inactive_clear_a, inactive_clear)
  `MO_ASSERT(tokens_held_a, tokens_held)
  `MO_ASSERT(bucket_within_depth_a, bucket_within_depth)
  `MO_ASSERT(time_held_a, time_held)

  `MO_COVER(watched_dynamic_c, grant_watched && grant_o.total_bytes != '0)
  `MO_COVER(watched_refill_c, refill_watched && product != '0)
  `MO_COVER(token_limited_c, grant_watched &&
            (bound_t'(grant_o.total_bytes + 1'b1) << RATE_FRAC_W) > bound_q)
`endif

endmodule
