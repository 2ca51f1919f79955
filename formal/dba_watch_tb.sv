// Random legal stimulus for mo_dba_watch with refill rates, one wrapper per watched LLID
module mo_dba_watch_tb #(
  parameter string NAME = "dba_watch"
);
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned NUM_LLIDS = 4;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned STALL_CYCLES = 400;
  localparam int unsigned STOP_CYCLES = 300;

  logic                        clk;
  logic                        rst_n;
  time_t                       start_time;
  cfg_t                        cfg;
  logic                        report_valid;
  logic                        report_ready;
  report_t                     report;
  logic                        completion_valid;
  logic                        completion_ready;
  completion_t                 completion;
  logic                        refund_valid;
  logic                        refund_ready;
  refund_t                     refund;
  logic                        toggle_valid;
  llid_t                       toggle_llid;
  sla_entry_t  [NUM_LLIDS-1:0] sla_table;
  llid_entry_t [NUM_LLIDS-1:0] llid_table;
  cal_count_t  [NUM_LLIDS-1:0] cal_count_table;
  logic                        boundary;
  logic                        grant_valid;
  logic                        grant_ready;
  grant_req_t                  grant;

  // Every wrapper sees the same stimulus and watches its own LLID. The
  // first one drives the handshakes, and the others must agree with it.
  logic       [NUM_LLIDS-1:0] report_readies;
  logic       [NUM_LLIDS-1:0] completion_readies;
  logic       [NUM_LLIDS-1:0] refund_readies;
  logic       [NUM_LLIDS-1:0] grant_valids;
  grant_req_t [NUM_LLIDS-1:0] grants;

  for (genvar watch = 0; watch < NUM_LLIDS; watch++) begin : g_watch
    mo_dba_watch #(
      .NUM_LLIDS(NUM_LLIDS)
    ) u_props (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .watch_i           (2'(watch)),
      .start_time_i      (start_time),
      .cfg_i             (cfg),
      .report_valid_i    (report_valid),
      .report_ready_o    (report_readies[watch]),
      .report_i          (report),
      .completion_valid_i(completion_valid),
      .completion_ready_o(completion_readies[watch]),
      .completion_i      (completion),
      .cycle_boundary_i  (boundary),
      .refund_valid_i    (refund_valid),
      .refund_ready_o    (refund_readies[watch]),
      .refund_i          (refund),
      .toggle_valid_i    (toggle_valid),
      .toggle_llid_i     (toggle_llid),
      .sla_table_i       (sla_table),
      .llid_table_i      (llid_table),
      .cal_count_table_i (cal_count_table),
      .grant_valid_o     (grant_valids[watch]),
      .grant_ready_i     (grant_ready),
      .grant_o           (grants[watch])
    );
  end

  assign report_ready     = report_readies[0];
  assign completion_ready = completion_readies[0];
  assign refund_ready     = refund_readies[0];
  assign grant_valid      = grant_valids[0];
  assign grant            = grants[0];

  always @(posedge clk) begin
    if (rst_n && (report_readies != {NUM_LLIDS{report_ready}} ||
                  grant_valids != {NUM_LLIDS{grant_valid}} ||
                  (grant_valid && grants != {NUM_LLIDS{grant}}))) begin
      $display("FAIL %s: the wrappers' units disagree", NAME);
    end
  end

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  // Random pieces
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic llid_t pick_llid();
    return llid_t'($urandom_range(NUM_LLIDS - 1));
  endfunction

  function automatic qlens_t pick_lengths();
    qlens_t lengths;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (chance(40)) begin
        lengths[queue] = '0;
      end else if (chance(80)) begin
        lengths[queue] = qlen_t'($urandom_range(3_000));
      end else begin
        lengths[queue] = qlen_t'($urandom());
      end
    end
    return lengths;
  endfunction

  // Configuration and tables, fixed for the run
  initial begin
    cfg                   = cfg_t'('0);
    cfg.sched_enable      = 1'b1;
    cfg.sweep_step_cycles = 16'($urandom_range(2, 64));
    cfg.min_grant_bytes   = 16'($urandom_range(1_622));
    start_time.tq         = $urandom();
    start_time.phase      = phase_t'($urandom_range(32'(LAST_PHASE)));
    for (int unsigned llid = 0; llid < NUM_LLIDS; llid++) begin
      sla_table[llid] = sla_entry_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      sla_table[llid].sla_class = chance(80) ? (chance(50) ? CLASS_ASSURED : CLASS_BEST_EFFORT) :
        sla_class_e'($urandom_range(1));
      sla_table[llid].max_window = chance(50) ? 16'($urandom_range(1_622, 8_000)) : 16'($urandom());
      if (chance(50)) sla_table[llid].cir_depth = 20'($urandom_range(1_622, 12_000));
      if (chance(50)) sla_table[llid].pir_depth = 20'($urandom_range(1_622, 12_000));
      sla_table[llid].excess_cap = chance(50) ? 16'($urandom_range(3_000)) : 16'($urandom());
      // Rates from zero to 4 bytes per TQ in the buckets' fixed point, now
      // and then up to 64
      sla_table[llid].cir_rate = chance(80) ? 24'($urandom_range(4 << RATE_FRAC_W)) :
          24'($urandom_range(64 << RATE_FRAC_W));
      sla_table[llid].pir_rate = chance(80) ? 24'($urandom_range(4 << RATE_FRAC_W)) :
          24'($urandom_range(64 << RATE_FRAC_W));
      cal_count_table[llid] = chance(50) ? '0 : cal_count_t'($urandom_range(1, 32));
      llid_table[llid] = llid_entry_t'({$urandom(), $urandom()});
      llid_table[llid].enable = chance(90);
      llid_table[llid].poll_interval = 16'($urandom_range(3));
    end
  end

  // Scheduler stops now and then
  int unsigned cycle;

  always_ff @(posedge clk) begin
    cfg.sched_enable <= (cycle % 20_000) >= STOP_CYCLES;
  end

  // Service-cycle boundaries
  always_ff @(posedge clk) begin
    boundary <= chance(1);
  end

  // Registration changes, rare
  always_ff @(posedge clk) begin
    llid_t llid;
    llid = pick_llid();
    toggle_valid <= rst_n && (cycle < 4 * NUM_LLIDS ? chance(50) : $urandom_range(1_999) == 0) &&
        g_watch[0].u_props.epoch_q[llid[1:0]] != '1;
    toggle_llid  <= llid;
  end

  // REPORTs, mostly of the current epoch
  always_ff @(posedge clk) begin
    llid_t report_llid;
    report_llid = pick_llid();
    if (!rst_n) begin
      report_valid <= 1'b0;
      report       <= '0;
    end else if (!report_valid || report_ready) begin
      report_valid   <= chance(8);
      report.llid    <= report_llid;
      report.bitmap  <= qmask_t'($urandom());
      report.lengths <= pick_lengths();
      report.epoch   <= chance(90) ? g_watch[0].u_props.epoch_q[report_llid[1:0]] : epoch_t'($urandom());
    end
  end

  // Completions for grants in service, and now and then one of another kind
  always_ff @(posedge clk) begin
    completion_t completion_next;
    llid_t       completion_llid;
    logic        in_service;
    completion_llid        = pick_llid();
    in_service             = g_watch[0].u_props.service_q[completion_llid[1:0]] && !toggle_valid;
    completion_next        = '0;
    completion_next.kind   = chance(50) ? GRANT_DYNAMIC : GRANT_POLL;
    completion_next.llid   = completion_llid;
    completion_next.epoch  = g_watch[0].u_props.epoch_q[completion_llid[1:0]];
    completion_next.tag    = g_watch[0].u_props.service_tag_q[completion_llid[1:0]];
    completion_next.result = burst_result_e'($urandom_range(4));
    if (!rst_n) begin
      completion_valid <= 1'b0;
      completion       <= '0;
    end else if (!completion_valid || completion_ready) begin
      if (in_service && !completion_valid && chance(5)) begin
        completion_valid <= 1'b1;
        completion       <= completion_next;
      end else if (chance(1)) begin
        completion_valid <= 1'b1;
        completion       <= completion_next;
        completion.kind  <= GRANT_FIXED;
      end else begin
        completion_valid <= 1'b0;
      end
    end
  end

  // Refunds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refund_valid <= 1'b0;
      refund       <= '0;
    end else if (!refund_valid || refund_ready) begin
      llid_t refund_llid;
      refund_llid = pick_llid();
      refund_valid <= chance(2);
      refund.llid  <= refund_llid;
      refund.epoch <= g_watch[0].u_props.epoch_q[refund_llid[1:0]] - (chance(80) ? '0 :
          epoch_t'($urandom_range(32'(g_watch[0].u_props.epoch_q[refund_llid[1:0]]))));
      refund.bytes <= bytes_t'($urandom_range(5_000));
    end
  end

  // Timeline side, with long stalls now and then
  int unsigned stall;

  always_ff @(posedge clk) begin
    if (stall != 0) begin
      stall       <= stall - 1;
      grant_ready <= 1'b0;
    end else begin
      stall       <= chance(1) ? $urandom_range(STALL_CYCLES) : 0;
      grant_ready <= chance(80);
    end
  end

  // Run
  int unsigned dynamic_grants;
  int unsigned poll_grants;
  int unsigned stale_grants;

  always @(posedge clk) begin
    if (rst_n && grant_valid && grant_ready) begin
      if (!g_watch[0].u_props.grant_counted) begin
        stale_grants++;
      end else if (grant.kind == GRANT_DYNAMIC) begin
        dynamic_grants++;
      end else begin
        poll_grants++;
      end
    end
  end

  initial begin
    dynamic_grants = 0;
    poll_grants    = 0;
    stale_grants   = 0;
    stall          = 0;
    cycle          = 0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (dynamic_grants == 0 || poll_grants == 0) begin
      $display("FAIL %s: %0d dynamic and %0d poll grants", NAME, dynamic_grants, poll_grants);
    end else begin
      $display("PASS %s: %0d dynamic, %0d poll and %0d stale grants", NAME, dynamic_grants,
               poll_grants, stale_grants);
    end
    $finish;
  end

endmodule
