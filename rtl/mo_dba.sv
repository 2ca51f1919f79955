// DBA engine: token buckets, grant sizes, grants in service, pending requests
// and idle polling. Every request is one read-compute-write operation on its
// LLID's context word. It looks up the tables when it issues, reads the RAM two
// cycles later in an even cycle, refills the buckets and sizes the grant as
// the table entries arrive, and writes back in the odd cycle five cycles after
// the read. Requests never wait for room in the output queue. A grant that
// finds no output credit stays in the context as a waiting request, and a
// low-priority issue operation grants it once a credit comes back.
module mo_dba
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  time_t                       now_i,
  input  cfg_t                        cfg_i,
  input  logic                        cycle_boundary_i,
  // requests
  input  logic                        report_valid_i,
  output logic                        report_ready_o,
  input  report_t                     report_i,
  input  logic                        completion_valid_i,
  output logic                        completion_ready_o,
  input  completion_t                 completion_i,
  input  logic                        llid_ctrl_valid_i,
  output logic                        llid_ctrl_ready_o,
  input  llid_ctrl_t                  llid_ctrl_i,
  input  logic                        refund_valid_i,
  output logic                        refund_ready_o,
  input  refund_t                     refund_i,
  // LLID state
  input  logic        [NUM_LLIDS-1:0] active_i,
  input  epoch_t      [NUM_LLIDS-1:0] epoch_i,
  // active table look-up, fixed latency
  output logic                        table_req_o,
  output llid_t                       table_llid_o,
  input  sla_entry_t                  table_sla_i,
  input  llid_entry_t                 table_llid_i,
  input  cal_count_t                  table_cal_count_i,
  // grants to timeline
  output logic                        grant_valid_o,
  input  logic                        grant_ready_i,
  output grant_req_t                  grant_o,
  // status
  output logic                        init_done_o,
  output logic                        stat_valid_o,
  output stat_event_t                 stat_o
);

  import mo_dba_pkg::*;

  `include "mo_assert.svh"

  localparam int unsigned ADDR_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(NUM_LLIDS - 1);
  localparam logic [STAT_AMOUNT_W-1:0] AMOUNT_MAX = '1;

  // The RAM read falls two cycles after the look-up, so the table entries
  // arrive with the refill multiply
  `MO_STATIC_ASSERT(NUM_LLIDS >= 2 && NUM_LLIDS <= MAX_LLIDS && $bits(context_t)
                    == CONTEXT_W && TABLE_READ_LATENCY == 4 && NUM_QUEUES == 8,
                    "mo_dba: NUM_LLIDS, the context word or the table latency does not fit")

  typedef logic [ADDR_W-1:0] addr_t;

  function automatic logic in_range(llid_t llid);
    return 32'(llid) < NUM_LLIDS;
  endfunction

  function automatic addr_t address(llid_t llid);
    return addr_t'(llid);
  endfunction

  // Init walk and RAM slots
  logic                             init_done_q;
  addr_t                            walk_q;
  logic                             write_slot_q;
  logic                             ram_req;
  logic                             ram_we;
  addr_t                            ram_addr;
  context_t                         ram_wdata;
  logic           [  CONTEXT_W-1:0] ram_rdata;

  // Input registers
  logic                             control_held_q;
  llid_ctrl_t                       control_q;
  logic                             report_held_q;
  report_t                          report_q;
  logic                             completion_held_q;
  completion_t                      completion_q;
  logic                             refund_held_q;
  refund_t                          refund_q;
  logic                             report_wanted;
  logic                             completion_kind;
  logic                             completion_wanted;
  logic                             control_keep;
  logic                             report_keep;
  logic                             completion_keep;
  logic                             refund_keep;

  // Issue
  logic                             sweep_valid;
  llid_t                            sweep_llid;
  logic                             sweep_restart;
  logic           [  NUM_LLIDS-1:0] waiting_q;
  logic                             waiting_found;
  llid_t                            waiting_llid;
  logic           [            5:0] claims;
  logic           [            2:0] claim_count;
  logic                             spare_credit;
  logic                             held_valid;
  op_t                              held_op;
  logic                             held_busy;
  op_t                              sweep_op;
  logic                             sweep_wanted;
  logic                             sweep_busy;
  logic                             select_valid;
  op_t                              select_op;
  logic                             select_busy;
  logic                             issue;
  logic                             poll_in_path_q;
  logic           [OUT_COUNT_W-1:0] credits_q;
  logic                             popped;
  logic           [OUT_COUNT_W-1:0] out_count;

  // Look-up, read and RAM data
  logic                             look_valid_q;
  op_t                              look_op_q;
  logic                             read_valid_q;
  logic                             fetch_valid_q;
  op_t                              fetch_op_q;
  qlens_t                           fetch_lengths_q;
  context_t                         read_context;
  logic                             context_match;
  qlens_t                           fetch_request;
  refill_time_t                     fetch_elapsed;
  qlens_t                           request_q;

  // Refill multiply, with the table entries
  logic                             multiply_valid_q;
  refill_time_t                     multiply_elapsed_q;
  logic                             multiply_fill;
  bytes_t                           cir_refund;
  bytes_t                           pir_refund;

  // Refill sum and clamp
  logic                             refill_valid_q;
  op_t                              refill_op_q;
  context_state_t                   refill_state_q;
  sla_entry_t                       refill_sla_q;
  llid_entry_t                      refill_entry_q;
  cal_count_t                       refill_cal_count_q;
  tokens_t                          cir_refilled;
  tokens_t                          pir_refilled;

  // Sizing and decision
  logic                             decide_valid_q;
  qlens_t                           decide_request_q;
  tokens_t                          decide_cir_q;
  tokens_t                          decide_pir_q;
  grant_time_t                      decide_elapsed_q;
  bytes_t                           decide_total;
  prefixes_t                        decide_prefix;
  bytes_t                           decide_window_part;
  bytes_t                           decide_minimum_part;
  logic           [     QLEN_W-1:0] decide_unused;
  addr_t                            decide_addr;
  pool_t                            pool;
  bytes_t                           size_total;
  bytes_t                           size_committed;
  logic                             size_sufficient;
  logic                             live;
  logic                             decide_grant;
  context_state_t                   next_state;
  context_state_t                   ungranted_state;
  logic                             next_waiting;
  grant_head_t                      decide_request;
  charge_t                          decide_charge;

  // Registration's view of the LLID at the decision and the write
  addr_t                            check_addr;
  epoch_t                           check_epoch;
  logic                             check_live;

  // Write, charge and split
  logic                             write_valid_q;
  llid_t                            write_llid_q;
  refill_time_t                     write_now_q;
  context_state_t                   write_state_q;
  context_state_t                   write_ungranted_q;
  charge_t                          write_charge_q;
  context_state_t                   written_state;
  context_t                         write_word;
  addr_t                            write_addr;
  logic                             write_live;
  logic                             pool_update;
  logic                             ungranted_busy;
  logic                             charge_fits;
  logic                             charged_right;
  bytes_t                           charged_total;
  bytes_t                           pool_take;
  logic                             split_valid_q;
  grant_head_t                      split_head_q;
  prefixes_t                        split_prefix_q;
  logic                             split_voided_q;
  logic                             split_done_q;
  logic                             dropped;
  logic                             push;
  logic                             stat_valid_q;
  stat_event_t                      stat_q;

  // Init walk, every context inactive with epoch 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      walk_q <= walk_q + 1'b1;
      if (walk_q == LAST_ADDR) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // Reads in even slots, writes in odd ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= 1'b0;
    end else begin
      write_slot_q <= !write_slot_q;
    end
  end

  // Input registers
  // REPORTs that arrive while the scheduler is stopped and completions of
  // kinds the DBA does not serve are taken and dropped here.
  assign llid_ctrl_ready_o = init_done_q && !control_held_q;
  assign report_ready_o = init_done_q && !report_held_q;
  assign completion_ready_o = init_done_q && !completion_held_q;
  assign refund_ready_o = init_done_q && !refund_held_q;

  assign report_wanted = cfg_i.sched_enable && in_range(report_i.llid);
  assign completion_kind = completion_i.kind inside {GRANT_DYNAMIC, GRANT_POLL};
  assign completion_wanted = completion_kind && in_range(completion_i.llid);

  assign control_keep = llid_ctrl_valid_i && llid_ctrl_ready_o && in_range(llid_ctrl_i.llid);
  assign report_keep = report_valid_i && report_ready_o && report_wanted;
  assign completion_keep = completion_valid_i && completion_ready_o && completion_wanted;
  assign refund_keep = refund_valid_i && refund_ready_o && in_range(refund_i.llid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_held_q    <= 1'b0;
      report_held_q     <= 1'b0;
      completion_held_q <= 1'b0;
      refund_held_q     <= 1'b0;
    end else begin
      if (control_keep) begin
        control_held_q <= 1'b1;
      end else if (issue && select_op.kind inside {OP_ACTIVATE, OP_DEREGISTER}) begin
        control_held_q <= 1'b0;
      end
      if (report_keep) begin
        report_held_q <= 1'b1;
      end else if (issue && select_op.kind == OP_REPORT) begin
        report_held_q <= 1'b0;
      end
      if (completion_keep) begin
        completion_held_q <= 1'b1;
      end else if (issue && select_op.kind == OP_COMPLETION) begin
        completion_held_q <= 1'b0;
      end
      if (refund_keep) begin
        refund_held_q <= 1'b1;
      end else if (issue && select_op.kind == OP_REFUND) begin
        refund_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (control_keep) begin
      control_q <= llid_ctrl_i;
    end
    if (report_keep) begin
      report_q <= report_i;
    end
    if (completion_keep) begin
      completion_q <= completion_i;
    end
    if (refund_keep) begin
      refund_q <= refund_i;
    end
  end

  // Sweep
  mo_dba_sweep #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_sweep (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (init_done_q && cfg_i.sched_enable),
    .step_cycles_i  (cfg_i.sweep_step_cycles),
    .visit_valid_o  (sweep_valid),
    .visit_llid_o   (sweep_llid),
    .visit_restart_o(sweep_restart),
    .visit_taken_i  (issue && select_op.kind == OP_SWEEP)
  );

  // LLIDs waiting for an output credit
  // A decision marks or clears its LLID, and the issue operation clears the
  // mark when it reads the context. No other operation on the LLID can be in
  // flight then, so the two never meet on one bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      if (decide_valid_q) begin
        waiting_q[decide_addr] <= next_waiting;
      end
      if (issue && select_op.kind == OP_ISSUE) begin
        waiting_q[address(select_op.llid)] <= 1'b0;
      end
    end
  end

  mo_dba_finder #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_finder (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .marked_i(waiting_q),
    .found_o (waiting_found),
    .llid_o  (waiting_llid),
    .taken_i (issue && select_op.kind == OP_ISSUE)
  );

  // Output credits
  // A credit is taken at the decision and comes back when the timeline takes
  // the grant, or when the split output drops a grant withdrawn in the write
  // cycle. The issue operation and the sweep start only with a credit for them
  // beyond those that operations in flight may take, so they always find one
  // at their decision.
  assign popped = grant_valid_o && grant_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= OUT_COUNT_W'(OUT_DEPTH);
    end else begin
      credits_q <= credits_q - OUT_COUNT_W'(decide_valid_q && decide_grant) + OUT_COUNT_W'(popped) +
          OUT_COUNT_W'(dropped);
    end
  end

  assign claims[0] = look_valid_q && may_grant(look_op_q.kind);
  assign claims[1] = read_valid_q && may_grant(look_op_q.kind);
  assign claims[2] = fetch_valid_q && may_grant(fetch_op_q.kind);
  assign claims[3] = multiply_valid_q && may_grant(fetch_op_q.kind);
  assign claims[4] = refill_valid_q && may_grant(refill_op_q.kind);
  assign claims[5] = decide_valid_q && may_grant(refill_op_q.kind);
  assign claim_count = 3'($countones(claims));
  assign spare_credit = 32'(credits_q) > 32'(claim_count);

  // Issue by fixed priority
  // The sweep comes last, and its step compare arrives late from the
  // registers, so its same-LLID stall is worked out apart and picked at the
  // end.
  always_comb begin
    held_valid     = 1'b1;
    held_op        = '0;
    held_op.now_tq = now_i.tq[REFILL_TIME_W-1:0];
    if (control_held_q) begin
      held_op.kind  = (control_q.op == LLID_ACTIVATE) ? OP_ACTIVATE : OP_DEREGISTER;
      held_op.llid  = control_q.llid;
      held_op.epoch = control_q.epoch;
    end else if (report_held_q) begin
      held_op.kind  = OP_REPORT;
      held_op.llid  = report_q.llid;
      held_op.epoch = report_q.epoch;
    end else if (completion_held_q) begin
      held_op.kind  = OP_COMPLETION;
      held_op.llid  = completion_q.llid;
      held_op.epoch = completion_q.epoch;
      held_op.tag   = completion_q.tag;
    end else if (refund_held_q) begin
      held_op.kind  = OP_REFUND;
      held_op.llid  = refund_q.llid;
      held_op.epoch = refund_q.epoch;
      held_op.bytes = refund_q.bytes;
    end else if (waiting_found && spare_credit) begin
      held_op.kind = OP_ISSUE;
      held_op.llid = waiting_llid;
    end else begin
      held_valid = 1'b0;
    end
  end

  always_comb begin
    sweep_op              = '0;
    sweep_op.kind         = OP_SWEEP;
    sweep_op.llid         = sweep_llid;
    sweep_op.restart_poll = sweep_restart;
    sweep_op.now_tq       = now_i.tq[REFILL_TIME_W-1:0];
  end

  assign sweep_wanted = sweep_valid && spare_credit && !poll_in_path_q;
  assign select_valid = held_valid || sweep_wanted;
  assign select_op = held_valid ? held_op : sweep_op;

  // Same-LLID stall
  // Operations issue in even cycles only, so then they sit in even stages. An
  // operation in the sizing stage writes before a new one reads, and holds back
  // only an issue operation, whose finder mark the decision may still change.
  assign held_busy = (read_valid_q && look_op_q.llid == held_op.llid) ||
      (multiply_valid_q && fetch_op_q.llid == held_op.llid) ||
      (held_op.kind == OP_ISSUE && decide_valid_q && refill_op_q.llid == held_op.llid);
  assign sweep_busy = (read_valid_q && look_op_q.llid == sweep_llid) ||
      (multiply_valid_q && fetch_op_q.llid == sweep_llid);
  assign select_busy = held_valid ? held_busy : sweep_busy;

  assign issue = init_done_q && !write_slot_q && select_valid && !select_busy;

  assign table_req_o = issue;
  assign table_llid_o = select_op.llid;

  // One poll in the path, from the sweep's issue until the timeline takes it
  // or the split output drops it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_in_path_q <= 1'b0;
    end else if (issue && select_op.kind == OP_SWEEP) begin
      poll_in_path_q <= 1'b1;
    end else if (decide_valid_q && refill_op_q.kind == OP_SWEEP && !decide_grant) begin
      poll_in_path_q <= 1'b0;
    end else if (popped && grant_o.kind == GRANT_POLL) begin
      poll_in_path_q <= 1'b0;
    end else if (dropped && split_head_q.kind == GRANT_POLL) begin
      poll_in_path_q <= 1'b0;
    end
  end

  // Context RAM
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (!init_done_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = walk_q;
    end else if (write_valid_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = write_addr;
      ram_wdata = write_word;
    end else if (read_valid_q) begin
      ram_req  = 1'b1;
      ram_addr = address(look_op_q.llid);
    end
  end

  mo_ram_sp #(
    .DEPTH(NUM_LLIDS),
    .WIDTH(CONTEXT_W)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // The read data holds until the next read, which comes two cycles later at
  // the earliest, so the multiply stage takes the context straight from the
  // RAM.
  assign read_context = context_t'(ram_rdata);

  // Pipeline valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q     <= 1'b0;
      read_valid_q     <= 1'b0;
      fetch_valid_q    <= 1'b0;
      multiply_valid_q <= 1'b0;
      refill_valid_q   <= 1'b0;
      decide_valid_q   <= 1'b0;
      write_valid_q    <= 1'b0;
    end else begin
      look_valid_q     <= issue;
      read_valid_q     <= look_valid_q;
      fetch_valid_q    <= read_valid_q;
      multiply_valid_q <= fetch_valid_q;
      refill_valid_q   <= multiply_valid_q;
      decide_valid_q   <= refill_valid_q;
      write_valid_q    <= decide_valid_q;
    end
  end

  // Operation registers
  // Operations are at least two cycles apart, so a register loaded as an
  // operation leaves one stage holds it through the next two. Each one
  // serves a pair of stages: look_op_q the look-up and read, fetch_op_q the
  // RAM data and multiply, refill_op_q the refill and decision. The REPORT
  // lengths are taken from report_q in the cycle after the issue, the last
  // one before a new REPORT can replace them.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      look_op_q <= select_op;
    end
    if (look_valid_q) begin
      fetch_lengths_q <= report_q.lengths;
    end
    if (read_valid_q) begin
      fetch_op_q <= look_op_q;
    end
  end

  // RAM data
  // A REPORT for the context's epoch brings its own lengths, and every other
  // operation carries the pending ones. The request is also what the write
  // stores as the pending lengths, which keeps them whenever they do not
  // change.
  assign context_match = read_context.active && read_context.epoch == fetch_op_q.epoch;
  assign fetch_request = (fetch_op_q.kind == OP_REPORT && context_match) ? fetch_lengths_q :
      read_context.pending_lengths;
  assign fetch_elapsed = read_context.active ? fetch_op_q.now_tq - read_context.last_refill : '0;

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      request_q <= fetch_request;
    end
  end

  always_ff @(posedge clk_i) begin
    multiply_elapsed_q <= fetch_elapsed;
  end

  // Table entries and refill
  // A refund goes into the refill sum, to the committed bucket of an assured
  // or best-effort LLID and to the peak bucket of a best-effort one.
  assign cir_refund = (fetch_op_q.kind == OP_REFUND && context_match &&
                       table_sla_i.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT}) ?
      fetch_op_q.bytes : '0;
  assign pir_refund = (fetch_op_q.kind == OP_REFUND && context_match &&
                       table_sla_i.sla_class == CLASS_BEST_EFFORT) ? fetch_op_q.bytes : '0;
  assign multiply_fill = fetch_op_q.kind == OP_ACTIVATE;

  mo_dba_refill u_cir_refill (
    .clk_i    (clk_i),
    .elapsed_i(multiply_elapsed_q),
    .rate_i   (table_sla_i.cir_rate),
    .tokens_i (read_context.cir_tokens),
    .depth_i  (table_sla_i.cir_depth),
    .refund_i (cir_refund),
    .fill_i   (multiply_fill),
    .tokens_o (cir_refilled)
  );

  mo_dba_refill u_pir_refill (
    .clk_i    (clk_i),
    .elapsed_i(multiply_elapsed_q),
    .rate_i   (table_sla_i.pir_rate),
    .tokens_i (read_context.pir_tokens),
    .depth_i  (table_sla_i.pir_depth),
    .refund_i (pir_refund),
    .fill_i   (multiply_fill),
    .tokens_o (pir_refilled)
  );

  always_ff @(posedge clk_i) begin
    if (multiply_valid_q) begin
      refill_op_q                  <= fetch_op_q;
      refill_state_q.epoch         <= read_context.epoch;
      refill_state_q.active        <= read_context.active;
      refill_state_q.in_service    <= read_context.in_service;
      refill_state_q.tag           <= read_context.tag;
      refill_state_q.pending_valid <= read_context.pending_valid;
      refill_state_q.poll_due      <= read_context.poll_due;
      refill_state_q.last_grant    <= read_context.last_grant;
      refill_sla_q                 <= table_sla_i;
      refill_entry_q               <= table_llid_i;
      refill_cal_count_q           <= table_cal_count_i;
    end
  end

  // Request sums, from the RAM data stage to the sizing stage
  mo_dba_request u_request (
    .clk_i         (clk_i),
    .lengths_i     (fetch_request),
    .window_i      (refill_sla_q.max_window),
    .minimum_i     (cfg_i.min_grant_bytes),
    .total_o       (decide_total),
    .prefix_o      (decide_prefix),
    .window_part_o (decide_window_part),
    .minimum_part_o(decide_minimum_part),
    .unused_o      (decide_unused)
  );

  // The buckets and the request stay here through the write
  always_ff @(posedge clk_i) begin
    if (refill_valid_q) begin
      decide_request_q <= request_q;
      decide_cir_q     <= cir_refilled;
      decide_pir_q     <= pir_refilled;
    end
  end

  always_ff @(posedge clk_i) begin
    decide_elapsed_q <= refill_op_q.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W] -
        refill_state_q.last_grant;
  end

  // Sizing and decision
  assign decide_addr = address(refill_op_q.llid);

  mo_dba_size u_size (
    .sla_class_i   (refill_sla_q.sla_class),
    .window_part_i (decide_window_part),
    .minimum_part_i(decide_minimum_part),
    .cir_bytes_i   (decide_cir_q[TOKENS_W-1:RATE_FRAC_W]),
    .pir_bytes_i   (decide_pir_q[TOKENS_W-1:RATE_FRAC_W]),
    .excess_cap_i  (refill_sla_q.excess_cap),
    .pool_i        (pool),
    .total_o       (size_total),
    .committed_o   (size_committed),
    .sufficient_o  (size_sufficient)
  );

  mo_dba_decide u_decide (
    .op_i             (refill_op_q),
    .state_i          (refill_state_q),
    .request_total_i  (decide_total),
    .elapsed_i        (decide_elapsed_q),
    .size_total_i     (size_total),
    .size_committed_i (size_committed),
    .size_sufficient_i(size_sufficient),
    .unused_i         (decide_unused),
    .sla_i            (refill_sla_q),
    .entry_i          (refill_entry_q),
    .cal_count_i      (refill_cal_count_q),
    .live_i           (live),
    .enable_i         (cfg_i.sched_enable),
    .credit_i         (credits_q != '0),
    .grant_o          (decide_grant),
    .context_o        (next_state),
    .ungranted_o      (ungranted_state),
    .request_o        (decide_request),
    .charge_o         (decide_charge)
  );

  assign next_waiting = next_state.active && next_state.pending_valid && !next_state.in_service;

  // Registration's view of the LLID
  // Registration can retire the epoch after the decision, so the write looks
  // at its flops again. Decisions fall in even cycles and writes in odd ones,
  // so both share one look-up, addressed by the slot.
  assign check_addr   = write_slot_q ? write_addr : decide_addr;
  assign check_epoch  = write_slot_q ? write_state_q.epoch : refill_state_q.epoch;
  assign check_live   = active_i[check_addr] && epoch_i[check_addr] == check_epoch;
  assign live         = check_live;
  assign write_live   = check_live;

  // Write back, charge and split
  always_ff @(posedge clk_i) begin
    if (decide_valid_q) begin
      write_llid_q      <= refill_op_q.llid;
      write_now_q       <= refill_op_q.now_tq;
      write_state_q     <= next_state;
      write_ungranted_q <= ungranted_state;
    end
    if (decide_valid_q && decide_grant) begin
      write_charge_q <= decide_charge;
      split_head_q   <= decide_request;
      split_prefix_q <= decide_prefix;
    end
  end

  // If the epoch is gone we store the word without the grant and drop the
  // grant at the split output. The Deregister that follows clears the rest.
  // The check only selects the written word, gates the pool and sets a flop,
  // to keep this path to the mux and compare.
  assign write_addr = address(write_llid_q);
  assign written_state = write_live ? write_state_q : write_ungranted_q;

  // Tokens are taken in whole bytes and the fractions stay. An inactive word
  // holds no tokens and no refill time.
  always_comb begin
    write_word                 = '0;
    write_word.epoch           = written_state.epoch;
    write_word.active          = written_state.active;
    write_word.in_service      = written_state.in_service;
    write_word.tag             = written_state.tag;
    write_word.pending_valid   = written_state.pending_valid;
    write_word.pending_lengths = decide_request_q;
    write_word.poll_due        = written_state.poll_due;
    write_word.last_grant      = written_state.last_grant;
    if (write_state_q.active) begin
      write_word.cir_tokens  = decide_cir_q;
      write_word.pir_tokens  = decide_pir_q;
      write_word.last_refill = write_now_q;
      if (split_valid_q && write_live) begin
        write_word.cir_tokens[TOKENS_W-1:RATE_FRAC_W] =
            decide_cir_q[TOKENS_W-1:RATE_FRAC_W] - write_charge_q.cir_take;
        write_word.pir_tokens[TOKENS_W-1:RATE_FRAC_W] =
            decide_pir_q[TOKENS_W-1:RATE_FRAC_W] - write_charge_q.pir_take;
      end
    end
  end

  assign pool_update = split_valid_q && write_live;
  assign ungranted_busy = write_ungranted_q.in_service || write_ungranted_q.pending_valid;
  assign charge_fits = write_charge_q.cir_take <= decide_cir_q[TOKENS_W-1:RATE_FRAC_W] &&
      write_charge_q.pir_take <= decide_pir_q[TOKENS_W-1:RATE_FRAC_W] &&
      (!write_charge_q.pool_draw || write_charge_q.cir_take <= write_charge_q.pir_take);
  assign charged_total = write_charge_q.pool_draw ? write_charge_q.pir_take :
      write_charge_q.cir_take;
  assign charged_right = split_head_q.total_bytes == '0 ||
      split_head_q.total_bytes == charged_total;
  assign pool_take = write_charge_q.pool_draw ? write_charge_q.pir_take - write_charge_q.cir_take :
      '0;

  mo_dba_pool u_pool (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .clear_i (cycle_boundary_i),
    .pool_o  (pool),
    .update_i(pool_update),
    .take_i  (pool_take),
    .give_i  (write_charge_q.pool_give)
  );

  // Split valid, and a grant withdrawn in its write cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q  <= 1'b0;
      split_voided_q <= 1'b0;
      split_done_q   <= 1'b0;
    end else begin
      split_valid_q  <= decide_valid_q && decide_grant;
      split_voided_q <= split_valid_q && !write_live;
      split_done_q   <= split_valid_q;
    end
  end

  // Split and output queue to the timeline. The grant goes into the queue in
  // its write cycle and counts from the next one, where split_head_q still
  // holds it for the credit and statistics.
  mo_dba_output #(
    .DEPTH(OUT_DEPTH)
  ) u_output (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .write_i    (split_valid_q),
    .head_i     (split_head_q),
    .lengths_i  (decide_request_q),
    .prefix_i   (split_prefix_q),
    .commit_i   (push),
    .pop_valid_o(grant_valid_o),
    .pop_ready_i(grant_ready_i),
    .grant_o    (grant_o),
    .count_o    (out_count)
  );

  assign dropped = split_done_q && split_voided_q;
  assign push    = split_done_q && !split_voided_q;

  // Granted bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
    end else begin
      stat_valid_q <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      stat_q.llid <= split_head_q.llid;
      stat_q.counter <= STAT_GRANT_BYTES;
      stat_q.amount  <= (split_head_q.total_bytes > bytes_t'(AMOUNT_MAX)) ? AMOUNT_MAX :
          STAT_AMOUNT_W'(split_head_q.total_bytes);
    end
  end

  assign stat_valid_o = stat_valid_q;
  assign stat_o       = stat_q;
  assign init_done_o  = init_done_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, now_i.phase, now_i.tq[TQ_W-1:REFILL_TIME_W],
                           report_q.bitmap, completion_q.kind, completion_q.result,
                           read_context.spare};

  // Assertions
  `MO_ASSERT_KNOWN(control_valid_known_a, llid_ctrl_valid_i)
  `MO_ASSERT_KNOWN(report_valid_known_a, report_valid_i)
  `MO_ASSERT_KNOWN(completion_valid_known_a, completion_valid_i)
  `MO_ASSERT_KNOWN(refund_valid_known_a, refund_valid_i)
  `MO_ASSERT_KNOWN(grant_ready_known_a, grant_ready_i)
  `MO_ASSERT_KNOWN(control_known_a, llid_ctrl_i, llid_ctrl_valid_i)
  `MO_ASSERT_KNOWN(report_known_a, report_i, report_valid_i)
  `MO_ASSERT_KNOWN(completion_known_a, completion_i, completion_valid_i)
  `MO_ASSERT_KNOWN(refund_known_a, refund_i, refund_valid_i)
  `MO_ASSERT_KNOWN(table_known_a, {table_sla_i, table_llid_i, table_cal_count_i}, multiply_valid_q)
  `MO_ASSERT_KNOWN(grant_known_a, grant_o, grant_valid_o)
  `MO_ASSERT_HANDSHAKE(grant_handshake_a, grant_valid_o, grant_ready_i, grant_o)
  `MO_ASSERT(control_in_range_a, llid_ctrl_valid_i |-> in_range(llid_ctrl_i.llid))
  `MO_ASSERT(report_in_range_a, report_valid_i |-> in_range(report_i.llid))
  `MO_ASSERT(completion_in_range_a, completion_valid_i |-> in_range(completion_i.llid))
  `MO_ASSERT(refund_in_range_a, refund_valid_i |-> in_range(refund_i.llid))
  `MO_ASSERT(no_issue_in_walk_a,
             !init_done_q |-> !issue && !look_valid_q && !read_valid_q && !write_valid_q)
  `MO_ASSERT(init_done_sticky_a, init_done_q |=> init_done_q)
  `MO_ASSERT(issue_in_even_slot_a, issue |-> !write_slot_q)
  `MO_ASSERT(read_in_even_slot_a, read_valid_q |-> !write_slot_q)
  `MO_ASSERT(issue_with_even_stages_a,
             issue |-> !look_valid_q && !fetch_valid_q && !refill_valid_q && !write_valid_q)
  `MO_ASSERT(write_in_odd_slot_a, write_valid_q |-> write_slot_q)
  `MO_ASSERT(decide_in_even_slot_a, decide_valid_q |-> !write_slot_q)
  `MO_ASSERT(split_with_write_a, split_valid_q |-> write_valid_q)
  `MO_ASSERT(output_room_a, push |-> out_count != OUT_COUNT_W'(OUT_DEPTH))
  `MO_ASSERT(sweep_alone_a, issue && select_op.kind == OP_SWEEP |-> !poll_in_path_q)
  `MO_ASSERT(issue_marked_a, issue && select_op.kind == OP_ISSUE |-> waiting_q[address(
                             select_op.llid)])
  `MO_ASSERT(low_priority_credit_a,
             decide_valid_q && refill_op_q.kind inside {OP_ISSUE, OP_SWEEP} |-> credits_q != '0)
  `MO_ASSERT(poll_is_empty_a,
             split_valid_q && split_head_q.kind == GRANT_POLL |-> split_head_q.total_bytes == '0)
  `MO_ASSERT(withdrawn_at_split_output_a, split_voided_q |-> split_done_q)
  `MO_ASSERT(only_grant_withdrawn_a,
             write_valid_q && !split_valid_q |-> write_ungranted_q == write_state_q)
  `MO_ASSERT(withdrawn_leaves_idle_a, split_valid_q && !write_live |-> !ungranted_busy)
  `MO_ASSERT(charge_within_tokens_a, split_valid_q |-> charge_fits)
  `MO_ASSERT(grant_is_charged_a, split_valid_q |-> charged_right)

`ifndef SYNTHESIS
  // Shadow state for the invariants: which LLIDs are between read and write,
  // the last grant issued for each LLID, the polls past their decision and
  // the grants in the split
  logic   [NUM_LLIDS-1:0] busy_q;
  epoch_t [NUM_LLIDS-1:0] issued_epoch_q;
  tag_t   [NUM_LLIDS-1:0] issued_tag_q;
  logic   [          1:0] polls_q;
  logic   [          2:0] splitting_q;
  logic                   granted;
  logic                   kept;
  logic                   poll_granted;
  logic                   poll_popped;
  logic                   poll_dropped;
  addr_t                  split_addr;
  logic                   registered;
  logic                   epoch_current;
  logic                   frees_service;
  addr_t                  multiply_addr;
  logic                   multiply_has_grant;
  logic                   multiply_waiting;
  logic                   marked_right;

  assign granted = decide_valid_q && decide_grant;
  assign poll_granted = granted && decide_request.kind == GRANT_POLL;
  assign poll_popped = popped && grant_o.kind == GRANT_POLL;
  assign poll_dropped = dropped && split_head_q.kind == GRANT_POLL;

  // A grant stands if registration still holds its epoch in the write cycle
  assign split_addr = address(split_head_q.llid);
  assign registered = active_i[split_addr] && epoch_i[split_addr] == split_head_q.epoch;
  assign epoch_current = write_state_q.active && registered;
  assign kept = split_valid_q && epoch_current;
  assign frees_service = refill_op_q.kind == OP_COMPLETION && refill_op_q.tag == refill_state_q.tag;
  assign multiply_addr = address(fetch_op_q.llid);
  assign multiply_waiting = read_context.active && read_context.pending_valid &&
      !read_context.in_service;
  assign marked_right = fetch_op_q.kind == OP_ISSUE || waiting_q[multiply_addr] == multiply_waiting;
  assign multiply_has_grant = issued_epoch_q[multiply_addr] == read_context.epoch &&
      issued_tag_q[multiply_addr] == read_context.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      issued_epoch_q <= '0;
      issued_tag_q   <= '0;
      polls_q        <= '0;
      splitting_q    <= '0;
    end else begin
      if (write_valid_q) begin
        busy_q[address(write_llid_q)] <= 1'b0;
      end
      if (read_valid_q) begin
        busy_q[address(look_op_q.llid)] <= 1'b1;
      end
      if (kept) begin
        issued_epoch_q[split_addr] <= split_head_q.epoch;
        issued_tag_q[split_addr]   <= split_head_q.tag;
      end
      polls_q <= polls_q + 2'(poll_granted) - 2'(poll_popped) - 2'(poll_dropped);
      splitting_q <= splitting_q + 3'(granted) - 3'(split_done_q);
    end
  end

  `MO_ASSERT(one_operation_per_llid_a, read_valid_q |-> !busy_q[address(look_op_q.llid)])
  `MO_ASSERT(write_after_read_a, write_valid_q |-> busy_q[address(write_llid_q)])
  `MO_ASSERT(grant_for_current_epoch_a, split_valid_q |=> split_voided_q == !$past(epoch_current))
  `MO_ASSERT(one_grant_in_service_a, granted |-> !refill_state_q.in_service || frees_service)
  `MO_ASSERT(in_service_has_grant_a,
             multiply_valid_q && read_context.in_service |-> multiply_has_grant)
  `MO_ASSERT(pending_when_active_a,
             multiply_valid_q && read_context.pending_valid |-> read_context.active)
  `MO_ASSERT(waiting_marked_a, multiply_valid_q |-> marked_right)
  `MO_ASSERT(issue_finds_waiting_a,
             multiply_valid_q && fetch_op_q.kind == OP_ISSUE |-> multiply_waiting)
  `MO_ASSERT(credits_counted_a, 32'(credits_q) + 32'(splitting_q) + 32'(out_count) == OUT_DEPTH)
  `MO_ASSERT(one_poll_in_path_a, polls_q <= 2'd1 && (polls_q == '0 || poll_in_path_q))

  logic report_replaces;
  logic refund_clamps;
  logic fixed_listed;
  logic fixed_held;

  assign fixed_listed = refill_sla_q.sla_class == CLASS_FIXED && refill_cal_count_q != '0;
  assign fixed_held = fixed_listed && next_state.poll_due && !decide_grant;

  assign report_replaces = refill_op_q.kind == OP_REPORT && refill_state_q.pending_valid &&
      next_state.pending_valid;
  assign refund_clamps = refill_op_q.kind == OP_REFUND &&
      decide_cir_q == {refill_sla_q.cir_depth, RATE_FRAC_W'(0)};

  `MO_COVER(same_llid_stall_c, init_done_q && !write_slot_q && select_valid && select_busy)
  `MO_COVER(grant_waits_c,
            decide_valid_q && refill_op_q.kind inside {OP_REPORT, OP_COMPLETION} && next_waiting)
  `MO_COVER(waiting_served_c, decide_valid_q && refill_op_q.kind == OP_ISSUE && decide_grant)
  `MO_COVER(waiting_replaced_c, decide_valid_q && report_replaces && !refill_state_q.in_service)
  `MO_COVER(restart_poll_c, decide_valid_q && refill_op_q.restart_poll && decide_grant)
  `MO_COVER(poll_held_back_c, sweep_valid && poll_in_path_q && !select_valid)
  `MO_COVER(pending_replaced_c, decide_valid_q && report_replaces)
  `MO_COVER(pending_served_c, decide_valid_q && refill_op_q.kind == OP_COMPLETION && decide_grant)
  `MO_COVER(refund_clamped_c, decide_valid_q && refund_clamps)
  `MO_COVER(grant_withdrawn_c, dropped && split_head_q.kind == GRANT_DYNAMIC)
  `MO_COVER(poll_withdrawn_c, poll_dropped)
  `MO_COVER(report_only_grant_c,
            granted && decide_request.kind == GRANT_DYNAMIC && !size_sufficient)
  `MO_COVER(pool_drawn_c, pool_update && pool_take != '0)
  `MO_COVER(pool_saturated_c, pool_update && pool == '1)
  // An operation sizing in a boundary cycle finds the pool empty
  `MO_ASSERT(pool_empty_at_boundary_a, cycle_boundary_i |-> pool == '0)
  `MO_COVER(fixed_not_polled_c, decide_valid_q && refill_op_q.kind == OP_SWEEP && fixed_held)

  // Every active LLID is refilled within 2^21 TQ of running time, so the
  // elapsed time never wraps its 22 bits. We count cycles rather than read
  // the MPCP clock, which a load can move, and check one LLID per cycle.
  localparam logic [31:0] VISIT_LIMIT = CYCLES_PER_TQ * 2 ** (REFILL_TIME_W - 1);

  logic  [         31:0]       cycles_q;
  logic  [         31:0]       running_since_q;
  logic  [NUM_LLIDS-1:0][31:0] visited_q;
  logic  [NUM_LLIDS-1:0]       tracked_q;
  logic                        running_q;
  addr_t                       audit_q;
  logic                        audit_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q        <= '0;
      running_since_q <= '0;
      visited_q       <= '0;
      tracked_q       <= '0;
      running_q       <= 1'b0;
      audit_q         <= '0;
    end else begin
      cycles_q  <= cycles_q + 1'b1;
      running_q <= cfg_i.sched_enable;
      if (cfg_i.sched_enable && !running_q) begin
        running_since_q <= cycles_q;
      end
      if (write_valid_q) begin
        visited_q[write_addr] <= cycles_q;
        tracked_q[write_addr] <= write_state_q.active;
      end
      audit_q <= (audit_q == LAST_ADDR) ? '0 : audit_q + 1'b1;
    end
  end

  assign audit_late = tracked_q[audit_q] && running_q &&
      cycles_q - visited_q[audit_q] >= VISIT_LIMIT && cycles_q - running_since_q >= VISIT_LIMIT;

  `MO_ASSERT(active_llid_visited_a, !audit_late)
`endif

endmodule
