// DBA engine: grant sizes, grants in service, pending requests and idle polling.
// Every request is one read-compute-write operation on its LLID's context word,
// read in an even cycle of the one-port RAM, decided when the table entries
// arrive and written back in the odd cycle after that. Requests never wait for
// room in the output queue. A grant that finds no output credit at its decision
// stays in the context as a waiting request, and a low-priority issue operation
// grants it once a credit comes back.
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
  localparam int unsigned PAIRS = NUM_QUEUES / 2;
  localparam int unsigned PAIR_W = QLEN_W + 1;
  localparam int unsigned QUAD_W = QLEN_W + 2;
  localparam int unsigned SPLIT_LATENCY = NUM_QUEUES / 2 - 1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(NUM_LLIDS - 1);
  localparam logic [STAT_AMOUNT_W-1:0] AMOUNT_MAX = '1;

  // The request sums fill the two stages before the tables answer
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
  logic                                      init_done_q;
  addr_t                                     walk_q;
  logic                                      write_slot_q;
  logic                                      ram_req;
  logic                                      ram_we;
  addr_t                                     ram_addr;
  context_t                                  ram_wdata;
  logic        [  CONTEXT_W-1:0]             ram_rdata;

  // Input registers
  logic                                      control_held_q;
  llid_ctrl_t                                control_q;
  logic                                      report_held_q;
  report_t                                   report_q;
  logic                                      completion_held_q;
  completion_t                               completion_q;
  logic                                      refund_held_q;
  refund_t                                   refund_q;
  logic                                      report_wanted;
  logic                                      completion_kind;
  logic                                      completion_wanted;
  logic                                      control_keep;
  logic                                      report_keep;
  logic                                      completion_keep;
  logic                                      refund_keep;

  // Issue
  logic                                      sweep_valid;
  llid_t                                     sweep_llid;
  logic                                      sweep_restart;
  logic        [  NUM_LLIDS-1:0]             waiting_q;
  logic                                      waiting_found;
  llid_t                                     waiting_llid;
  logic        [            3:0]             claims;
  logic        [            2:0]             claim_count;
  logic                                      spare_credit;
  logic                                      select_valid;
  op_t                                       select_op;
  logic                                      select_busy;
  logic                                      issue;
  logic                                      poll_in_path_q;
  logic        [OUT_COUNT_W-1:0]             credits_q;
  logic                                      popped;
  logic        [OUT_COUNT_W-1:0]             out_count;

  // Stage 1, RAM data
  logic                                      read_valid_q;
  op_t                                       read_op_q;
  qlens_t                                    read_lengths_q;
  context_t                                  read_context;

  // Stage 2, pair sums, poll time, refund sums
  logic                                      fetch_valid_q;
  op_t                                       fetch_op_q;
  context_t                                  fetch_context_q;
  qlens_t                                    fetch_request_q;

  // Stage 3, quad sums
  logic                                      sum_valid_q;
  op_t                                       sum_op_q;
  context_t                                  sum_context_q;
  qlens_t                                    sum_request_q;
  logic        [      PAIRS-1:0][PAIR_W-1:0] sum_pairs_q;
  grant_time_t                               sum_elapsed_q;
  token_sum_t                                sum_cir_q;
  token_sum_t                                sum_pir_q;

  // Stage 4, decision with the table entries
  logic                                      decide_valid_q;
  op_t                                       decide_op_q;
  context_t                                  decide_context_q;
  qlens_t                                    decide_request_q;
  logic        [            1:0][QUAD_W-1:0] decide_quads_q;
  grant_time_t                               decide_elapsed_q;
  token_sum_t                                decide_cir_q;
  token_sum_t                                decide_pir_q;
  addr_t                                     decide_addr;
  bytes_t                                    request_total;
  logic                                      live;
  logic                                      decide_grant;
  context_t                                  next_context;
  context_t                                  ungranted_context;
  logic                                      next_waiting;
  grant_req_t                                decide_request;

  // Stage 5, write and split
  logic                                      write_valid_q;
  llid_t                                     write_llid_q;
  context_t                                  write_context_q;
  context_t                                  write_ungranted_q;
  addr_t                                     write_addr;
  logic                                      write_live;
  logic                                      split_valid_q;
  grant_req_t                                split_request_q;
  logic                                      split_done;
  logic                                      dropped;
  logic                                      push;
  grant_req_t                                push_grant;
  logic                                      out_push_ready;
  logic        [    GRANT_W-1:0]             out_data;
  logic                                      stat_valid_q;
  stat_event_t                               stat_q;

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

  assign claims[0] = read_valid_q && may_grant(read_op_q.kind);
  assign claims[1] = fetch_valid_q && may_grant(fetch_op_q.kind);
  assign claims[2] = sum_valid_q && may_grant(sum_op_q.kind);
  assign claims[3] = decide_valid_q && may_grant(decide_op_q.kind);
  assign claim_count = 3'(claims[0]) + 3'(claims[1]) + 3'(claims[2]) + 3'(claims[3]);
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

  // Same-LLID stall. The write stage needs no compare because it only ever
  // holds an operation in a write slot, when nothing issues.
  always_comb begin
    select_busy = 1'b0;
    if (read_valid_q && read_op_q.llid == select_op.llid) begin
      select_busy = 1'b1;
    end
    if (fetch_valid_q && fetch_op_q.llid == select_op.llid) begin
      select_busy = 1'b1;
    end
    if (sum_valid_q && sum_op_q.llid == select_op.llid) begin
      select_busy = 1'b1;
    end
    if (decide_valid_q && decide_op_q.llid == select_op.llid) begin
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
      ram_wdata = write_live ? write_context_q : write_ungranted_q;
    end else if (issue) begin
      ram_req  = 1'b1;
      ram_addr = address(select_op.llid);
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
      read_valid_q   <= 1'b0;
      fetch_valid_q  <= 1'b0;
      sum_valid_q    <= 1'b0;
      decide_valid_q <= 1'b0;
      write_valid_q  <= 1'b0;
      split_valid_q  <= 1'b0;
    end else begin
      read_valid_q   <= issue;
      fetch_valid_q  <= read_valid_q;
      sum_valid_q    <= fetch_valid_q;
      decide_valid_q <= sum_valid_q;
      write_valid_q  <= decide_valid_q;
      split_valid_q  <= decide_valid_q && decide_grant;
    end
  end

  // Stage 1: the REPORT brings its own lengths, every other request the
  // pending ones
  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_op_q      <= select_op;
      read_lengths_q <= report_q.lengths;
    end
    if (read_valid_q) begin
      fetch_op_q <= read_op_q;
      fetch_context_q <= read_context;
      fetch_request_q <= (read_op_q.kind == OP_REPORT) ? read_lengths_q :
          read_context.pending_lengths;
    end
  end

  // Stage 2
  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      sum_op_q      <= fetch_op_q;
      sum_context_q <= fetch_context_q;
      sum_request_q <= fetch_request_q;
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        sum_pairs_q[pair] <= PAIR_W'(fetch_request_q[2*pair]) + PAIR_W'(fetch_request_q[2*pair+1]);
      end
      sum_elapsed_q <= fetch_op_q.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W] - fetch_context_q.last_grant;
      sum_cir_q <= token_sum_t'(fetch_context_q.cir_tokens) +
          token_sum_t'({fetch_op_q.bytes, RATE_FRAC_W'(0)});
      sum_pir_q <= token_sum_t'(fetch_context_q.pir_tokens) +
          token_sum_t'({fetch_op_q.bytes, RATE_FRAC_W'(0)});
    end
  end

  // Stage 3
  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      decide_op_q       <= sum_op_q;
      decide_context_q  <= sum_context_q;
      decide_request_q  <= sum_request_q;
      decide_quads_q[0] <= QUAD_W'(sum_pairs_q[0]) + QUAD_W'(sum_pairs_q[1]);
      decide_quads_q[1] <= QUAD_W'(sum_pairs_q[2]) + QUAD_W'(sum_pairs_q[3]);
      decide_elapsed_q  <= sum_elapsed_q;
      decide_cir_q      <= sum_cir_q;
      decide_pir_q      <= sum_pir_q;
    end
  end

  // Stage 4: decision with the table entries
  assign request_total = bytes_t'(decide_quads_q[0]) + bytes_t'(decide_quads_q[1]);
  assign decide_addr = address(decide_op_q.llid);
  // Early epoch check, repeated in the write cycle
  assign live = active_i[decide_addr] && epoch_i[decide_addr] == decide_context_q.epoch;

  mo_dba_decide u_decide (
    .op_i           (decide_op_q),
    .context_i      (decide_context_q),
    .request_i      (decide_request_q),
    .request_total_i(request_total),
    .elapsed_i      (decide_elapsed_q),
    .cir_sum_i      (decide_cir_q),
    .pir_sum_i      (decide_pir_q),
    .sla_i          (table_sla_i),
    .entry_i        (table_llid_i),
    .live_i         (live),
    .enable_i       (cfg_i.sched_enable),
    .credit_i       (credits_q != '0),
    .grant_o        (decide_grant),
    .context_o      (next_context),
    .ungranted_o    (ungranted_context),
    .request_o      (decide_request)
  );

  assign next_waiting = next_context.active && next_context.pending_valid &&
      !next_context.in_service;

  // Stage 5: write back, and start the split
  always_ff @(posedge clk_i) begin
    if (decide_valid_q) begin
      write_llid_q      <= decide_op_q.llid;
      write_context_q   <= next_context;
      write_ungranted_q <= ungranted_context;
    end
    if (decide_valid_q && decide_grant) begin
      split_request_q <= decide_request;
    end
  end

  // Registration can retire the epoch after the decision. We look at its
  // flops again here, and if the epoch is gone we store the word without the
  // grant and drop the grant at the split output. The Deregister that follows
  // clears the rest. The check only selects the written word and sets a flop,
  // to keep this path to the mux and compare.
  assign write_addr = address(write_llid_q);
  assign write_live = active_i[write_addr] && epoch_i[write_addr] == write_context_q.epoch;

  logic                     withdraw;
  logic [SPLIT_LATENCY-1:0] withdrawn_q;

  assign withdraw = split_valid_q && !write_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_q <= '0;
    end else begin
      withdrawn_q <= {withdrawn_q[SPLIT_LATENCY-2:0], withdraw};
    end
  end

  mo_dba_split u_split (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (split_valid_q),
    .request_i(split_request_q),
    .valid_o  (split_done),
    .grant_o  (push_grant)
  );

  assign dropped = split_done && withdrawn_q[SPLIT_LATENCY-1];
  assign push    = split_done && !withdrawn_q[SPLIT_LATENCY-1];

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

  // Fields for the token buckets, the minimum grant and the excess pool
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, cycle_boundary_i, now_i.phase, now_i.tq[TQ_W-1:REFILL_TIME_W],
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
  `MO_ASSERT_KNOWN(table_known_a, {table_sla_i, table_llid_i}, decide_valid_q)
  `MO_ASSERT_KNOWN(grant_known_a, grant_o, grant_valid_o)
  `MO_ASSERT_HANDSHAKE(grant_handshake_a, grant_valid_o, grant_ready_i, grant_o)
  `MO_ASSERT(control_in_range_a, llid_ctrl_valid_i |-> in_range(llid_ctrl_i.llid))
  `MO_ASSERT(report_in_range_a, report_valid_i |-> in_range(report_i.llid))
  `MO_ASSERT(completion_in_range_a, completion_valid_i |-> in_range(completion_i.llid))
  `MO_ASSERT(refund_in_range_a, refund_valid_i |-> in_range(refund_i.llid))
  `MO_ASSERT(no_issue_in_walk_a, !init_done_q |-> !issue && !read_valid_q && !write_valid_q)
  `MO_ASSERT(init_done_sticky_a, init_done_q |=> init_done_q)
  `MO_ASSERT(read_in_even_slot_a, issue |-> !write_slot_q)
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
  `MO_ASSERT(withdrawn_at_split_output_a, withdrawn_q[SPLIT_LATENCY-1] |-> split_done)
  `MO_ASSERT(only_grant_withdrawn_a,
             write_valid_q && !split_valid_q |-> write_ungranted_q == write_context_q)
  `MO_ASSERT(withdrawn_leaves_idle_a,
             withdraw |-> !write_ungranted_q.in_service && !write_ungranted_q.pending_valid)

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
  addr_t                  fetch_addr;
  logic                   fetch_has_grant;
  logic                   fetch_waiting;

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
  assign fetch_addr = address(fetch_op_q.llid);
  assign fetch_waiting = fetch_context_q.active && fetch_context_q.pending_valid &&
      !fetch_context_q.in_service;
  assign fetch_has_grant = issued_epoch_q[fetch_addr] == fetch_context_q.epoch &&
      issued_tag_q[fetch_addr] == fetch_context_q.tag;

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
      if (issue) begin
        busy_q[address(select_op.llid)] <= 1'b1;
      end
      if (kept) begin
        issued_epoch_q[split_addr] <= split_request_q.epoch;
        issued_tag_q[split_addr]   <= split_request_q.tag;
      end
      polls_q <= polls_q + 2'(poll_granted) - 2'(poll_popped) - 2'(poll_dropped);
      splitting_q <= splitting_q + 3'(granted) - 3'(split_done);
    end
  end

  `MO_ASSERT(one_operation_per_llid_a, issue |-> !busy_q[address(select_op.llid)])
  `MO_ASSERT(write_after_read_a, write_valid_q |-> busy_q[address(write_llid_q)])
  `MO_ASSERT(grant_for_current_epoch_a, split_valid_q |=> withdrawn_q[0] == !$past(epoch_current))
  `MO_ASSERT(one_grant_in_service_a, granted |-> !decide_context_q.in_service || frees_service)
  `MO_ASSERT(in_service_has_grant_a,
             fetch_valid_q && fetch_context_q.in_service |-> fetch_has_grant)
  `MO_ASSERT(pending_when_active_a,
             fetch_valid_q && fetch_context_q.pending_valid |-> fetch_context_q.active)
  `MO_ASSERT(
    waiting_marked_a,
    fetch_valid_q && fetch_op_q.kind != OP_ISSUE |-> waiting_q[fetch_addr] == fetch_waiting)
  `MO_ASSERT(issue_finds_waiting_a, fetch_valid_q && fetch_op_q.kind == OP_ISSUE |-> fetch_waiting)
  `MO_ASSERT(credits_counted_a, 32'(credits_q) + 32'(splitting_q) + 32'(out_count) == OUT_DEPTH)
  `MO_ASSERT(one_poll_in_path_a, polls_q <= 2'd1 && (polls_q == '0 || poll_in_path_q))

  logic report_replaces;
  logic refund_clamps;

  assign report_replaces = decide_op_q.kind == OP_REPORT && decide_context_q.pending_valid &&
      next_context.pending_valid;
  assign refund_clamps = decide_op_q.kind == OP_REFUND &&
      next_context.cir_tokens != decide_cir_q[TOKENS_W-1:0];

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
`endif

endmodule
