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
  localparam int unsigned GRANT_W = $bits(grant_req_t);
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
  logic                           init_done_q;
  addr_t                          walk_q;
  logic                           write_slot_q;
  logic                           ram_req;
  logic                           ram_we;
  addr_t                          ram_addr;
  context_t                       ram_wdata;
  logic         [  CONTEXT_W-1:0] ram_rdata;

  // Input registers
  logic                           control_held_q;
  llid_ctrl_t                     control_q;
  logic                           report_held_q;
  report_t                        report_q;
  logic                           completion_held_q;
  completion_t                    completion_q;
  logic                           refund_held_q;
  refund_t                        refund_q;
  logic                           report_wanted;
  logic                           completion_kind;
  logic                           completion_wanted;
  logic                           control_keep;
  logic                           report_keep;
  logic                           completion_keep;
  logic                           refund_keep;

  // Issue
  logic                           sweep_valid;
  llid_t                          sweep_llid;
  logic                           sweep_restart;
  logic         [  NUM_LLIDS-1:0] waiting_q;
  logic                           waiting_found;
  llid_t                          waiting_llid;
  logic         [            5:0] claims;
  logic         [            2:0] claim_count;
  logic                           spare_credit;
  logic                           select_valid;
  op_t                            select_op;
  logic                           select_busy;
  logic                           issue;
  logic                           poll_in_path_q;
  logic         [OUT_COUNT_W-1:0] credits_q;
  logic                           popped;
  logic         [OUT_COUNT_W-1:0] out_count;

  // Look-up, read and RAM data
  logic                           look_valid_q;
  op_t                            look_op_q;
  qlens_t                         look_lengths_q;
  logic                           read_valid_q;
  op_t                            read_op_q;
  qlens_t                         read_lengths_q;
  logic                           fetch_valid_q;
  op_t                            fetch_op_q;
  qlens_t                         fetch_lengths_q;
  context_t                       read_context;
  qlens_t                         fetch_request;
  refill_time_t                   fetch_elapsed;

  // Refill multiply, with the table entries
  logic                           multiply_valid_q;
  op_t                            multiply_op_q;
  context_t                       multiply_context_q;
  qlens_t                         multiply_request_q;
  refill_time_t                   multiply_elapsed_q;
  logic                           multiply_epoch_match;
  logic                           multiply_fill;
  bytes_t                         cir_refund;
  bytes_t                         pir_refund;

  // Refill sum and clamp
  logic                           refill_valid_q;
  op_t                            refill_op_q;
  context_t                       refill_context_q;
  qlens_t                         refill_request_q;
  sla_entry_t                     refill_sla_q;
  llid_entry_t                    refill_entry_q;
  cal_count_t                     refill_cal_count_q;
  tokens_t                        cir_refilled;
  tokens_t                        pir_refilled;

  // Sizing and decision
  logic                           decide_valid_q;
  op_t                            decide_op_q;
  context_t                       decide_context_q;
  qlens_t                         decide_request_q;
  sla_entry_t                     decide_sla_q;
  llid_entry_t                    decide_entry_q;
  cal_count_t                     decide_cal_count_q;
  tokens_t                        decide_cir_q;
  tokens_t                        decide_pir_q;
  grant_time_t                    decide_elapsed_q;
  bytes_t                         decide_total;
  prefixes_t                      decide_prefix;
  bytes_t                         decide_window_part;
  bytes_t                         decide_minimum_part;
  logic         [     QLEN_W-1:0] decide_unused;
  addr_t                          decide_addr;
  pool_t                          pool;
  bytes_t                         size_total;
  bytes_t                         size_committed;
  logic                           size_sufficient;
  logic                           live;
  logic                           decide_grant;
  context_t                       next_context;
  context_t                       ungranted_context;
  logic                           next_waiting;
  grant_req_t                     decide_request;
  charge_t                        decide_charge;

  // Write, charge and split
  logic                           write_valid_q;
  llid_t                          write_llid_q;
  context_t                       write_context_q;
  context_t                       write_ungranted_q;
  charge_t                        write_charge_q;
  context_t                       charged_context;
  addr_t                          write_addr;
  logic                           write_live;
  logic                           pool_update;
  logic                           ungranted_busy;
  logic                           charge_fits;
  logic                           charged_right;
  bytes_t                         charged_total;
  bytes_t                         pool_take;
  logic                           split_valid_q;
  grant_req_t                     split_request_q;
  prefixes_t                      split_prefix_q;
  logic                           split_voided_q;
  logic                           split_done;
  logic                           dropped;
  logic                           push;
  grant_req_t                     push_grant;
  logic                           out_push_ready;
  logic         [    GRANT_W-1:0] out_data;
  logic                           stat_valid_q;
  stat_event_t                    stat_q;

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
  assign claims[1] = read_valid_q && may_grant(read_op_q.kind);
  assign claims[2] = fetch_valid_q && may_grant(fetch_op_q.kind);
  assign claims[3] = multiply_valid_q && may_grant(multiply_op_q.kind);
  assign claims[4] = refill_valid_q && may_grant(refill_op_q.kind);
  assign claims[5] = decide_valid_q && may_grant(decide_op_q.kind);
  assign claim_count = 3'($countones(claims));
  assign spare_credit = 32'(credits_q) > 32'(claim_count);

  // Issue by fixed priority
  always_comb begin
    select_valid     = 1'b1;
    select_op        = '0;
    select_op.now_tq = now_i.tq[REFILL_TIME_W-1:0];
    if (control_held_q) begin
      select_op.kind  = (control_q.op == LLID_ACTIVATE) ? OP_ACTIVATE : OP_DEREGISTER;
      select_op.llid  = control_q.llid;
      select_op.epoch = control_q.epoch;
    end else if (report_held_q) begin
      select_op.kind  = OP_REPORT;
      select_op.llid  = report_q.llid;
      select_op.epoch = report_q.epoch;
    end else if (completion_held_q) begin
      select_op.kind  = OP_COMPLETION;
      select_op.llid  = completion_q.llid;
      select_op.epoch = completion_q.epoch;
      select_op.tag   = completion_q.tag;
    end else if (refund_held_q) begin
      select_op.kind  = OP_REFUND;
      select_op.llid  = refund_q.llid;
      select_op.epoch = refund_q.epoch;
      select_op.bytes = refund_q.bytes;
    end else if (waiting_found && spare_credit) begin
      select_op.kind = OP_ISSUE;
      select_op.llid = waiting_llid;
    end else if (sweep_valid && spare_credit && !poll_in_path_q) begin
      select_op.kind         = OP_SWEEP;
      select_op.llid         = sweep_llid;
      select_op.restart_poll = sweep_restart;
    end else begin
      select_valid = 1'b0;
    end
  end

  // Same-LLID stall
  // Operations issue in even cycles only, so then they sit in even stages. An
  // operation in the sizing stage writes before a new one reads, and holds back
  // only an issue operation, whose finder mark the decision may still change.
  always_comb begin
    select_busy = 1'b0;
    if (read_valid_q && read_op_q.llid == select_op.llid) begin
      select_busy = 1'b1;
    end
    if (multiply_valid_q && multiply_op_q.llid == select_op.llid) begin
      select_busy = 1'b1;
    end
    if (select_op.kind == OP_ISSUE && decide_valid_q && decide_op_q.llid == select_op.llid) begin
      select_busy = 1'b1;
    end
  end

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
    end else if (decide_valid_q && decide_op_q.kind == OP_SWEEP && !decide_grant) begin
      poll_in_path_q <= 1'b0;
    end else if (popped && grant_o.kind == GRANT_POLL) begin
      poll_in_path_q <= 1'b0;
    end else if (dropped && push_grant.kind == GRANT_POLL) begin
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
      ram_wdata = write_live ? charged_context : write_ungranted_q;
    end else if (read_valid_q) begin
      ram_req  = 1'b1;
      ram_addr = address(read_op_q.llid);
    end
  end

  mo_ram_sp #(
    .DEPTH(NUM_LLIDS),
    .WIDTH(CONTEXT_W)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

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

  // Look-up and read. The REPORT brings its own lengths, every other request
  // the pending ones.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      look_op_q      <= select_op;
      look_lengths_q <= report_q.lengths;
    end
    if (look_valid_q) begin
      read_op_q      <= look_op_q;
      read_lengths_q <= look_lengths_q;
    end
    if (read_valid_q) begin
      fetch_op_q      <= read_op_q;
      fetch_lengths_q <= read_lengths_q;
    end
  end

  // RAM data
  assign fetch_request = (fetch_op_q.kind == OP_REPORT) ? fetch_lengths_q :
      read_context.pending_lengths;
  assign fetch_elapsed = read_context.active ? fetch_op_q.now_tq - read_context.last_refill : '0;

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      multiply_op_q      <= fetch_op_q;
      multiply_context_q <= read_context;
      multiply_request_q <= fetch_request;
      multiply_elapsed_q <= fetch_elapsed;
    end
  end

  // Table entries and refill
  // A refund goes into the refill sum, to the committed bucket of an assured
  // or best-effort LLID and to the peak bucket of a best-effort one.
  assign multiply_epoch_match = multiply_context_q.active &&
      multiply_context_q.epoch == multiply_op_q.epoch;
  assign cir_refund = (multiply_op_q.kind == OP_REFUND && multiply_epoch_match &&
                       table_sla_i.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT}) ?
      multiply_op_q.bytes : '0;
  assign pir_refund = (multiply_op_q.kind == OP_REFUND && multiply_epoch_match &&
                       table_sla_i.sla_class == CLASS_BEST_EFFORT) ? multiply_op_q.bytes : '0;
  assign multiply_fill = multiply_op_q.kind == OP_ACTIVATE;

  mo_dba_refill u_cir_refill (
    .clk_i    (clk_i),
    .valid_i  (multiply_valid_q),
    .elapsed_i(multiply_elapsed_q),
    .rate_i   (table_sla_i.cir_rate),
    .tokens_i (multiply_context_q.cir_tokens),
    .depth_i  (table_sla_i.cir_depth),
    .refund_i (cir_refund),
    .fill_i   (multiply_fill),
    .tokens_o (cir_refilled)
  );

  mo_dba_refill u_pir_refill (
    .clk_i    (clk_i),
    .valid_i  (multiply_valid_q),
    .elapsed_i(multiply_elapsed_q),
    .rate_i   (table_sla_i.pir_rate),
    .tokens_i (multiply_context_q.pir_tokens),
    .depth_i  (table_sla_i.pir_depth),
    .refund_i (pir_refund),
    .fill_i   (multiply_fill),
    .tokens_o (pir_refilled)
  );

  always_ff @(posedge clk_i) begin
    if (multiply_valid_q) begin
      refill_op_q        <= multiply_op_q;
      refill_context_q   <= multiply_context_q;
      refill_request_q   <= multiply_request_q;
      refill_sla_q       <= table_sla_i;
      refill_entry_q     <= table_llid_i;
      refill_cal_count_q <= table_cal_count_i;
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

  always_ff @(posedge clk_i) begin
    if (refill_valid_q) begin
      decide_op_q <= refill_op_q;
      decide_context_q <= refill_context_q;
      decide_request_q <= refill_request_q;
      decide_sla_q <= refill_sla_q;
      decide_entry_q <= refill_entry_q;
      decide_cal_count_q <= refill_cal_count_q;
      decide_cir_q <= cir_refilled;
      decide_pir_q <= pir_refilled;
      decide_elapsed_q   <= refill_op_q.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W] -
          refill_context_q.last_grant;
    end
  end

  // Sizing and decision
  assign decide_addr = address(decide_op_q.llid);
  // Early epoch check, repeated in the write cycle
  assign live = active_i[decide_addr] && epoch_i[decide_addr] == decide_context_q.epoch;

  mo_dba_size u_size (
    .sla_class_i   (decide_sla_q.sla_class),
    .window_part_i (decide_window_part),
    .minimum_part_i(decide_minimum_part),
    .cir_bytes_i   (decide_cir_q[TOKENS_W-1:RATE_FRAC_W]),
    .pir_bytes_i   (decide_pir_q[TOKENS_W-1:RATE_FRAC_W]),
    .excess_cap_i  (decide_sla_q.excess_cap),
    .pool_i        (pool),
    .total_o       (size_total),
    .committed_o   (size_committed),
    .sufficient_o  (size_sufficient)
  );

  mo_dba_decide u_decide (
    .op_i             (decide_op_q),
    .context_i        (decide_context_q),
    .request_i        (decide_request_q),
    .request_total_i  (decide_total),
    .elapsed_i        (decide_elapsed_q),
    .cir_tokens_i     (decide_cir_q),
    .pir_tokens_i     (decide_pir_q),
    .size_total_i     (size_total),
    .size_committed_i (size_committed),
    .size_sufficient_i(size_sufficient),
    .unused_i         (decide_unused),
    .sla_i            (decide_sla_q),
    .entry_i          (decide_entry_q),
    .cal_count_i      (decide_cal_count_q),
    .live_i           (live),
    .enable_i         (cfg_i.sched_enable),
    .credit_i         (credits_q != '0),
    .grant_o          (decide_grant),
    .context_o        (next_context),
    .ungranted_o      (ungranted_context),
    .request_o        (decide_request),
    .charge_o         (decide_charge)
  );

  assign next_waiting = next_context.active && next_context.pending_valid &&
      !next_context.in_service;

  // Write back, charge and split
  always_ff @(posedge clk_i) begin
    if (decide_valid_q) begin
      write_llid_q      <= decide_op_q.llid;
      write_context_q   <= next_context;
      write_ungranted_q <= ungranted_context;
    end
    if (decide_valid_q && decide_grant) begin
      write_charge_q  <= decide_charge;
      split_request_q <= decide_request;
      split_prefix_q  <= decide_prefix;
    end
  end

  // Registration can retire the epoch after the decision. We look at its
  // flops again here, and if the epoch is gone we store the word without the
  // grant and drop the grant at the split output. The Deregister that follows
  // clears the rest. The check only selects the written word, gates the pool
  // and sets a flop, to keep this path to the mux and compare.
  assign write_addr = address(write_llid_q);
  assign write_live = active_i[write_addr] && epoch_i[write_addr] == write_context_q.epoch;

  // Tokens are taken in whole bytes and the fractions stay
  always_comb begin
    charged_context = write_context_q;
    if (split_valid_q) begin
      charged_context.cir_tokens[TOKENS_W-1:RATE_FRAC_W] =
          write_context_q.cir_tokens[TOKENS_W-1:RATE_FRAC_W] - write_charge_q.cir_take;
      charged_context.pir_tokens[TOKENS_W-1:RATE_FRAC_W] =
          write_context_q.pir_tokens[TOKENS_W-1:RATE_FRAC_W] - write_charge_q.pir_take;
    end
  end

  assign pool_update = split_valid_q && write_live;
  assign ungranted_busy = write_ungranted_q.in_service || write_ungranted_q.pending_valid;
  assign charge_fits = write_charge_q.cir_take <= write_context_q.cir_tokens[TOKENS_W-1:RATE_FRAC_W]
      && write_charge_q.pir_take <= write_context_q.pir_tokens[TOKENS_W-1:RATE_FRAC_W] &&
      (!write_charge_q.pool_draw || write_charge_q.cir_take <= write_charge_q.pir_take);
  assign charged_total = write_charge_q.pool_draw ? write_charge_q.pir_take :
      write_charge_q.cir_take;
  assign charged_right = split_request_q.total_bytes == '0 ||
      split_request_q.total_bytes == charged_total;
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
    end else begin
      split_valid_q  <= decide_valid_q && decide_grant;
      split_voided_q <= split_valid_q && !write_live;
    end
  end

  mo_dba_split u_split (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (split_valid_q),
    .request_i(split_request_q),
    .prefix_i (split_prefix_q),
    .valid_o  (split_done),
    .grant_o  (push_grant)
  );

  assign dropped = split_done && split_voided_q;
  assign push    = split_done && !split_voided_q;

  // Output queue to the timeline
  mo_fifo #(
    .WIDTH(GRANT_W),
    .DEPTH(OUT_DEPTH)
  ) u_output (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push),
    .push_ready_o(out_push_ready),
    .push_data_i (push_grant),
    .pop_valid_o (grant_valid_o),
    .pop_ready_i (grant_ready_i),
    .pop_data_o  (out_data),
    .count_o     (out_count)
  );

  assign grant_o = grant_req_t'(out_data);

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
      stat_q.llid <= push_grant.llid;
      stat_q.counter <= STAT_GRANT_BYTES;
      stat_q.amount  <= (push_grant.total_bytes > bytes_t'(AMOUNT_MAX)) ? AMOUNT_MAX :
          STAT_AMOUNT_W'(push_grant.total_bytes);
    end
  end

  assign stat_valid_o = stat_valid_q;
  assign stat_o       = stat_q;
  assign init_done_o  = init_done_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, now_i.phase, now_i.tq[TQ_W-1:REFILL_TIME_W],
                           report_q.bitmap, completion_q.kind, completion_q.result};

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
  `MO_ASSERT(output_room_a, push |-> out_push_ready)
  `MO_ASSERT(sweep_alone_a, issue && select_op.kind == OP_SWEEP |-> !poll_in_path_q)
  `MO_ASSERT(issue_marked_a, issue && select_op.kind == OP_ISSUE |-> waiting_q[address(
                             select_op.llid)])
  `MO_ASSERT(low_priority_credit_a,
             decide_valid_q && decide_op_q.kind inside {OP_ISSUE, OP_SWEEP} |-> credits_q != '0)
  `MO_ASSERT(
    poll_is_empty_a,
    split_valid_q && split_request_q.kind == GRANT_POLL |-> split_request_q.total_bytes == '0)
  `MO_ASSERT(withdrawn_at_split_output_a, split_voided_q |-> split_done)
  `MO_ASSERT(only_grant_withdrawn_a,
             write_valid_q && !split_valid_q |-> write_ungranted_q == write_context_q)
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
  assign poll_dropped = dropped && push_grant.kind == GRANT_POLL;

  // A grant stands if registration still holds its epoch in the write cycle
  assign split_addr = address(split_request_q.llid);
  assign registered = active_i[split_addr] && epoch_i[split_addr] == split_request_q.epoch;
  assign epoch_current = write_context_q.active && registered;
  assign kept = split_valid_q && epoch_current;
  assign frees_service = decide_op_q.kind == OP_COMPLETION &&
      decide_op_q.tag == decide_context_q.tag;
  assign multiply_addr = address(multiply_op_q.llid);
  assign multiply_waiting = multiply_context_q.active && multiply_context_q.pending_valid &&
      !multiply_context_q.in_service;
  assign marked_right = multiply_op_q.kind == OP_ISSUE ||
      waiting_q[multiply_addr] == multiply_waiting;
  assign multiply_has_grant = issued_epoch_q[multiply_addr] == multiply_context_q.epoch &&
      issued_tag_q[multiply_addr] == multiply_context_q.tag;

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
        busy_q[address(read_op_q.llid)] <= 1'b1;
      end
      if (kept) begin
        issued_epoch_q[split_addr] <= split_request_q.epoch;
        issued_tag_q[split_addr]   <= split_request_q.tag;
      end
      polls_q <= polls_q + 2'(poll_granted) - 2'(poll_popped) - 2'(poll_dropped);
      splitting_q <= splitting_q + 3'(granted) - 3'(split_done);
    end
  end

  `MO_ASSERT(one_operation_per_llid_a, read_valid_q |-> !busy_q[address(read_op_q.llid)])
  `MO_ASSERT(write_after_read_a, write_valid_q |-> busy_q[address(write_llid_q)])
  `MO_ASSERT(grant_for_current_epoch_a, split_valid_q |=> split_voided_q == !$past(epoch_current))
  `MO_ASSERT(one_grant_in_service_a, granted |-> !decide_context_q.in_service || frees_service)
  `MO_ASSERT(in_service_has_grant_a,
             multiply_valid_q && multiply_context_q.in_service |-> multiply_has_grant)
  `MO_ASSERT(pending_when_active_a,
             multiply_valid_q && multiply_context_q.pending_valid |-> multiply_context_q.active)
  `MO_ASSERT(waiting_marked_a, multiply_valid_q |-> marked_right)
  `MO_ASSERT(issue_finds_waiting_a,
             multiply_valid_q && multiply_op_q.kind == OP_ISSUE |-> multiply_waiting)
  `MO_ASSERT(credits_counted_a, 32'(credits_q) + 32'(splitting_q) + 32'(out_count) == OUT_DEPTH)
  `MO_ASSERT(one_poll_in_path_a, polls_q <= 2'd1 && (polls_q == '0 || poll_in_path_q))

  logic report_replaces;
  logic refund_clamps;
  logic fixed_listed;
  logic fixed_held;

  assign fixed_listed = decide_sla_q.sla_class == CLASS_FIXED && decide_cal_count_q != '0;
  assign fixed_held = fixed_listed && next_context.poll_due && !decide_grant;

  assign report_replaces = decide_op_q.kind == OP_REPORT && decide_context_q.pending_valid &&
      next_context.pending_valid;
  assign refund_clamps = decide_op_q.kind == OP_REFUND &&
      decide_cir_q == {decide_sla_q.cir_depth, RATE_FRAC_W'(0)};

  `MO_COVER(same_llid_stall_c, init_done_q && !write_slot_q && select_valid && select_busy)
  `MO_COVER(grant_waits_c,
            decide_valid_q && decide_op_q.kind inside {OP_REPORT, OP_COMPLETION} && next_waiting)
  `MO_COVER(waiting_served_c, decide_valid_q && decide_op_q.kind == OP_ISSUE && decide_grant)
  `MO_COVER(waiting_replaced_c, decide_valid_q && report_replaces && !decide_context_q.in_service)
  `MO_COVER(restart_poll_c, decide_valid_q && decide_op_q.restart_poll && decide_grant)
  `MO_COVER(poll_held_back_c, sweep_valid && poll_in_path_q && !select_valid)
  `MO_COVER(pending_replaced_c, decide_valid_q && report_replaces)
  `MO_COVER(pending_served_c, decide_valid_q && decide_op_q.kind == OP_COMPLETION && decide_grant)
  `MO_COVER(refund_clamped_c, decide_valid_q && refund_clamps)
  `MO_COVER(grant_withdrawn_c, dropped && push_grant.kind == GRANT_DYNAMIC)
  `MO_COVER(poll_withdrawn_c, poll_dropped)
  `MO_COVER(report_only_grant_c,
            granted && decide_request.kind == GRANT_DYNAMIC && !size_sufficient)
  `MO_COVER(pool_drawn_c, pool_update && pool_take != '0)
  `MO_COVER(pool_saturated_c, pool_update && pool == '1)
  `MO_COVER(pool_cleared_c, cycle_boundary_i && pool != '0)
  `MO_COVER(fixed_not_polled_c, decide_valid_q && decide_op_q.kind == OP_SWEEP && fixed_held)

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
        tracked_q[write_addr] <= write_context_q.active;
      end
      audit_q <= (audit_q == LAST_ADDR) ? '0 : audit_q + 1'b1;
    end
  end

  assign audit_late = tracked_q[audit_q] && running_q &&
      cycles_q - visited_q[audit_q] >= VISIT_LIMIT && cycles_q - running_since_q >= VISIT_LIMIT;

  `MO_ASSERT(active_llid_visited_a, !audit_late)
`endif

endmodule
