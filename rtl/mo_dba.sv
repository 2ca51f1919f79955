// DBA engine: grant sizes, grants in service, pending requests and idle polling.
// Every request is one read-compute-write operation on its LLID's context word,
// read in an even cycle of the one-port RAM, decided when the table entries
// arrive and written back in the odd cycle after that. An operation whose LLID
// is between its read and its write waits, and so does everything below it in
// priority. Each operation that may grant reserves a place in the output queue
// at issue, and the granted bytes are split over the queues after the write.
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
  localparam int unsigned SUM_W = TOKENS_W + 1;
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

  // Bucket plus refund, clamped at the depth
  function automatic tokens_t clamp(logic [SUM_W-1:0] sum, logic [TOKEN_W-1:0] depth);
    tokens_t limit;
    limit = {depth, RATE_FRAC_W'(0)};
    return (sum > SUM_W'(limit)) ? limit : sum[TOKENS_W-1:0];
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
  logic                                      select_valid;
  op_t                                       select_op;
  logic                                      select_busy;
  logic                                      select_room;
  logic                                      issue;
  logic                                      reserve;
  logic                                      unreserve;
  logic                                      poll_in_path_q;
  logic        [OUT_COUNT_W-1:0]             reserved_q;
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
  logic        [      SUM_W-1:0]             sum_cir_q;
  logic        [      SUM_W-1:0]             sum_pir_q;

  // Stage 4, decision with the table entries
  logic                                      decide_valid_q;
  op_t                                       decide_op_q;
  context_t                                  decide_context_q;
  qlens_t                                    decide_request_q;
  logic        [            1:0][QUAD_W-1:0] decide_quads_q;
  grant_time_t                               decide_elapsed_q;
  logic        [      SUM_W-1:0]             decide_cir_q;
  logic        [      SUM_W-1:0]             decide_pir_q;
  addr_t                                     decide_addr;
  bytes_t                                    request_total;
  bytes_t                                    grant_limit;
  bytes_t                                    grant_total;
  logic                                      live;
  logic                                      epoch_match;
  logic                                      class_sizes;
  logic                                      class_polls;
  logic                                      poll_due;
  logic                                      decide_grant;
  grant_kind_e                               decide_kind;
  context_t                                  next_context;
  grant_req_t                                decide_request;

  // Stage 5, write and split
  logic                                      write_valid_q;
  llid_t                                     write_llid_q;
  context_t                                  write_context_q;
  logic                                      split_valid_q;
  grant_req_t                                split_request_q;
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
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (init_done_q && cfg_i.sched_enable),
    .step_cycles_i(cfg_i.sweep_step_cycles),
    .visit_valid_o(sweep_valid),
    .visit_llid_o (sweep_llid),
    .visit_taken_i(issue && select_op.kind == OP_SWEEP)
  );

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
    end else if (sweep_valid && !poll_in_path_q) begin
      select_op.kind = OP_SWEEP;
      select_op.llid = sweep_llid;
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

  assign select_room = !may_grant(select_op.kind) || 32'(out_count) + 32'(reserved_q) < OUT_DEPTH;
  assign issue = init_done_q && !write_slot_q && select_valid && !select_busy && select_room;

  assign table_req_o = issue;
  assign table_llid_o = select_op.llid;

  // Output places held by operations between issue and push. An operation
  // that decides on no grant gives its place back at once.
  assign reserve = issue && may_grant(select_op.kind);
  assign unreserve = decide_valid_q && may_grant(decide_op_q.kind) && !decide_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + OUT_COUNT_W'(reserve) - OUT_COUNT_W'(unreserve) -
          OUT_COUNT_W'(push);
    end
  end

  // One poll in the path, from the sweep's issue until the timeline takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_in_path_q <= 1'b0;
    end else if (issue && select_op.kind == OP_SWEEP) begin
      poll_in_path_q <= 1'b1;
    end else if (decide_valid_q && decide_op_q.kind == OP_SWEEP && !decide_grant) begin
      poll_in_path_q <= 1'b0;
    end else if (grant_valid_o && grant_ready_i && grant_o.kind == GRANT_POLL) begin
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
      ram_addr  = address(write_llid_q);
      ram_wdata = write_context_q;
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
      sum_cir_q <= SUM_W'(fetch_context_q.cir_tokens) + SUM_W'({fetch_op_q.bytes, RATE_FRAC_W'(0)});
      sum_pir_q <= SUM_W'(fetch_context_q.pir_tokens) + SUM_W'({fetch_op_q.bytes, RATE_FRAC_W'(0)});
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

  // Stage 4: sizing limit and decision
  // The window is the only limit in this build. The committed and peak
  // tokens and the excess pool narrow grant_limit in the same place.
  assign request_total = bytes_t'(decide_quads_q[0]) + bytes_t'(decide_quads_q[1]);
  assign grant_limit = bytes_t'(table_sla_i.max_window);
  assign grant_total = (request_total < grant_limit) ? request_total : grant_limit;

  assign decide_addr = address(decide_op_q.llid);
  assign live = active_i[decide_addr] && epoch_i[decide_addr] == decide_context_q.epoch;
  assign epoch_match = decide_context_q.active && decide_context_q.epoch == decide_op_q.epoch;
  assign class_sizes = table_llid_i.enable &&
      table_sla_i.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT};
  assign class_polls = table_llid_i.enable && table_sla_i.sla_class != CLASS_DISABLED;
  assign poll_due = decide_context_q.poll_due || decide_elapsed_q >= table_llid_i.poll_interval;

  always_comb begin
    context_t word;

    word         = decide_context_q;
    next_context = word;
    decide_grant = 1'b0;
    decide_kind  = GRANT_DYNAMIC;
    unique case (decide_op_q.kind)
      OP_ACTIVATE: begin
        next_context             = '0;
        next_context.epoch       = decide_op_q.epoch;
        next_context.active      = 1'b1;
        next_context.poll_due    = 1'b1;
        next_context.last_grant  = decide_op_q.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W];
        next_context.last_refill = decide_op_q.now_tq;
      end
      OP_DEREGISTER: begin
        next_context       = '0;
        next_context.epoch = decide_op_q.epoch;
      end
      OP_REPORT: begin
        if (epoch_match && live) begin
          if (word.in_service) begin
            next_context.pending_valid   = 1'b1;
            next_context.pending_lengths = decide_request_q;
          end else begin
            decide_grant = request_total != '0 && class_sizes && cfg_i.sched_enable;
          end
        end
      end
      OP_COMPLETION: begin
        if (epoch_match && word.in_service && word.tag == decide_op_q.tag) begin
          next_context.in_service = 1'b0;
          next_context.pending_valid = 1'b0;
          decide_grant = word.pending_valid && request_total != '0 && class_sizes &&
              cfg_i.sched_enable && live;
        end
      end
      OP_REFUND: begin
        if (epoch_match && table_sla_i.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT}) begin
          next_context.cir_tokens = clamp(decide_cir_q, table_sla_i.cir_depth);
        end
        if (epoch_match && table_sla_i.sla_class == CLASS_BEST_EFFORT) begin
          next_context.pir_tokens = clamp(decide_pir_q, table_sla_i.pir_depth);
        end
      end
      OP_SWEEP: begin
        if (word.active) begin
          next_context.poll_due = poll_due;
          if (poll_due && !word.in_service && !word.pending_valid && class_polls &&
              cfg_i.sched_enable && live) begin
            decide_grant = 1'b1;
            decide_kind  = GRANT_POLL;
          end
        end
      end
    endcase

    if (decide_grant) begin
      next_context.in_service = 1'b1;
      next_context.tag        = word.tag + 1'b1;
      next_context.poll_due   = 1'b0;
      next_context.last_grant = decide_op_q.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W];
    end
  end

  always_comb begin
    decide_request              = '0;
    decide_request.kind         = decide_kind;
    decide_request.llid         = decide_op_q.llid;
    decide_request.epoch        = decide_context_q.epoch;
    decide_request.tag          = decide_context_q.tag + 1'b1;
    decide_request.force_report = '1;
    decide_request.lengths      = decide_request_q;
    if (decide_kind == GRANT_DYNAMIC) begin
      decide_request.total_bytes = grant_total;
      if (table_llid_i.force_report != '0) begin
        decide_request.force_report = table_llid_i.force_report;
      end
    end
  end

  // Stage 5: write back, and start the split
  always_ff @(posedge clk_i) begin
    if (decide_valid_q) begin
      write_llid_q    <= decide_op_q.llid;
      write_context_q <= next_context;
    end
    if (decide_valid_q && decide_grant) begin
      split_request_q <= decide_request;
    end
  end

  mo_dba_split u_split (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (split_valid_q),
    .request_i(split_request_q),
    .valid_o  (push),
    .grant_o  (push_grant)
  );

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
                           report_q.bitmap, completion_q.kind, completion_q.result,
                           table_sla_i.reserved, table_sla_i.excess_cap, table_sla_i.pir_rate,
                           table_sla_i.cir_rate, table_llid_i.reserved,
                           table_llid_i.service_interval, table_llid_i.sla_index,
                           decide_op_q.bytes, decide_context_q.spare};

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
  `MO_ASSERT(output_reserved_a, 32'(out_count) + 32'(reserved_q) <= OUT_DEPTH)
  `MO_ASSERT(sweep_alone_a, issue && select_op.kind == OP_SWEEP |-> !poll_in_path_q)
  `MO_ASSERT(
    poll_is_empty_a,
    split_valid_q && split_request_q.kind == GRANT_POLL |-> split_request_q.total_bytes == '0)

`ifndef SYNTHESIS
  // Shadow state for the invariants: which LLIDs are between read and write,
  // the last grant issued for each LLID, and the polls past their decision
  logic   [NUM_LLIDS-1:0] busy_q;
  epoch_t [NUM_LLIDS-1:0] issued_epoch_q;
  tag_t   [NUM_LLIDS-1:0] issued_tag_q;
  logic   [          1:0] polls_q;
  logic                   granted;
  logic                   poll_granted;
  logic                   poll_popped;
  logic                   registered;
  logic                   frees_service;
  addr_t                  fetch_addr;
  logic                   fetch_has_grant;

  assign granted = decide_valid_q && decide_grant;
  assign poll_granted = granted && decide_kind == GRANT_POLL;
  assign poll_popped = grant_valid_o && grant_ready_i && grant_o.kind == GRANT_POLL;
  assign registered = active_i[decide_addr] && epoch_i[decide_addr] == decide_context_q.epoch;
  assign frees_service = decide_op_q.kind == OP_COMPLETION &&
      decide_op_q.tag == decide_context_q.tag;
  assign fetch_addr = address(fetch_op_q.llid);
  assign fetch_has_grant = issued_epoch_q[fetch_addr] == fetch_context_q.epoch &&
      issued_tag_q[fetch_addr] == fetch_context_q.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= '0;
      issued_epoch_q <= '0;
      issued_tag_q   <= '0;
      polls_q        <= '0;
    end else begin
      if (write_valid_q) begin
        busy_q[address(write_llid_q)] <= 1'b0;
      end
      if (issue) begin
        busy_q[address(select_op.llid)] <= 1'b1;
      end
      if (granted) begin
        issued_epoch_q[decide_addr] <= decide_context_q.epoch;
        issued_tag_q[decide_addr]   <= decide_context_q.tag + 1'b1;
      end
      polls_q <= polls_q + 2'(poll_granted) - 2'(poll_popped);
    end
  end

  `MO_ASSERT(one_operation_per_llid_a, issue |-> !busy_q[address(select_op.llid)])
  `MO_ASSERT(write_after_read_a, write_valid_q |-> busy_q[address(write_llid_q)])
  `MO_ASSERT(grant_for_current_epoch_a, granted |-> decide_context_q.active && registered)
  `MO_ASSERT(one_grant_in_service_a, granted |-> !decide_context_q.in_service || frees_service)
  `MO_ASSERT(in_service_has_grant_a,
             fetch_valid_q && fetch_context_q.in_service |-> fetch_has_grant)
  `MO_ASSERT(pending_in_service_a,
             fetch_valid_q && fetch_context_q.pending_valid |-> fetch_context_q.in_service)
  `MO_ASSERT(one_poll_in_path_a, polls_q <= 2'd1 && (polls_q == '0 || poll_in_path_q))

  logic report_replaces;
  logic refund_clamps;

  assign report_replaces = decide_op_q.kind == OP_REPORT && decide_context_q.pending_valid &&
      next_context.pending_valid;
  assign refund_clamps = decide_op_q.kind == OP_REFUND &&
      next_context.cir_tokens != decide_cir_q[TOKENS_W-1:0];

  `MO_COVER(same_llid_stall_c, init_done_q && !write_slot_q && select_valid && select_busy)
  `MO_COVER(output_full_c, init_done_q && !write_slot_q && select_valid && !select_room)
  `MO_COVER(poll_held_back_c, sweep_valid && poll_in_path_q && !select_valid)
  `MO_COVER(pending_replaced_c, decide_valid_q && report_replaces)
  `MO_COVER(pending_served_c, decide_valid_q && decide_op_q.kind == OP_COMPLETION && decide_grant)
  `MO_COVER(refund_clamped_c, decide_valid_q && refund_clamps)
`endif

endmodule
