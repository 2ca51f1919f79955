// Unit test of mo_burst_monitor in the OFDMA build: frame and reservation
// frame entries with their verdicts
module tb_burst_monitor_ofdma;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned NUM_LLIDS = MAX_LLIDS;
  localparam int unsigned ENTRIES = 16;
  localparam int unsigned VERDICT_DELAY = 3;
  // A frame whose verdict waits for a cycle in which an entry is ready to
  // retire
  localparam int unsigned HELD_VERDICT = 14;
  localparam int unsigned HELD_VERDICT_LIMIT = 80;
  // A reservation frame whose member GATE was dropped late
  localparam int unsigned DROPPED_MEMBER = 8;
  localparam longint CANCEL_CYCLE = 5_900;

  // Signed, so that a negative start offset stays negative in the sums below.
  // With the unsigned package constant the offset would be zero-extended.
  localparam longint RX_LATENCY = longint'(PCS_RX_LATENCY_CYCLES);

  typedef struct {
    grant_kind_e   kind;
    llid_t         llid;
    epoch_t        epoch;
    longint        arrival;
    int            offset;
    burst_result_e result;
    bit            live;
  } case_t;

  logic                   clk = 1'b0;
  logic                   rst_n;
  time_t                  now;
  cfg_t                   cfg;
  logic                   us_burst_start;
  logic                   us_burst_end;
  logic                   expect_valid;
  logic                   expect_ready;
  expect_t                expect_entry;
  exp_index_t             expect_index;
  logic                   cancel_refused;
  logic                   cancel_valid;
  cancel_t                cancel;
  exp_index_t             dropped_index;
  logic [NUM_LLIDS-1:0]   active;
  epoch_t [NUM_LLIDS-1:0] epoch;
  logic                   completion_valid;
  completion_t            completion;
  logic                   disc_result_valid;
  discovery_result_t      disc_result;
  logic                   brx_reset;
  logic                   stat_valid;
  stat_event_t            stat;
  logic                   rogue_burst;
  logic                   stale_burst;
  logic                   missing_burst;
  logic                   early_late_burst;
  logic                   damaged_fixed;
  logic                   verdict_valid;
  frame_verdict_t         verdict;

  always #5 clk = ~clk;

  mo_burst_monitor #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT_OFDMA)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .now_i              (now),
    .cfg_i              (cfg),
    .us_burst_start_i   (us_burst_start),
    .us_burst_end_i     (us_burst_end),
    .frame_valid_i      (1'b0),
    .frame_i            ('0),
    .expect_valid_i     (expect_valid),
    .expect_ready_o     (expect_ready),
    .expect_i           (expect_entry),
    .expect_index_o     (expect_index),
    .cancel_valid_i     (cancel_valid),
    .cancel_i           (cancel),
    .cancel_refused_o   (cancel_refused),
    .active_i           (active),
    .epoch_i            (epoch),
    .completion_valid_o (completion_valid),
    .completion_ready_i (1'b1),
    .completion_o       (completion),
    .verdict_valid_i    (verdict_valid),
    .verdict_i          (verdict),
    .disc_result_valid_o(disc_result_valid),
    .disc_result_o      (disc_result),
    .brx_reset_o        (brx_reset),
    .stat_valid_o       (stat_valid),
    .stat_o             (stat),
    .rogue_burst_o      (rogue_burst),
    .stale_burst_o      (stale_burst),
    .missing_burst_o    (missing_burst),
    .early_late_burst_o (early_late_burst),
    .damaged_fixed_o    (damaged_fixed)
  );

  string           name;
  longint          cycle;
  case_t           cases       [ENTRIES];
  int unsigned     completions;
  int unsigned     stats;
  int unsigned     missing;
  int unsigned     early_late;
  int unsigned     starts;
  int unsigned     damaged;
  int unsigned     refusals;
  int unsigned     stales;
  int unsigned     completed;
  int unsigned     held_verdicts;
  exp_index_t      entry_index [ENTRIES];
  longint          verdict_at  [$];
  frame_verdict_t  verdicts    [$];
  bit              verdict_held[$];
  longint          damage_due  [$];
  stat_event_t     stats_due   [$];

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  function automatic time_t time_of(longint value);
    return '{tq: tq_t'(value / 5), phase: phase_t'(value % 5)};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= time_add(now, '{tq: '0, phase: 3'd1});
  end

  // Burst starts as the PCS reports them, PCS_RX_LATENCY_CYCLES after arrival
  always @(negedge clk) begin
    us_burst_start = 1'b0;
    us_burst_end   = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (cases[k].result != BURST_MISSING &&
          cycle == cases[k].arrival + cases[k].offset + RX_LATENCY) begin
        us_burst_start = 1'b1;
        starts++;
      end
      if (cycle == cases[k].arrival + RX_LATENCY + 40) us_burst_end = 1'b1;
    end
  end

  // The drop cancel of a reservation member names its frame's entry
  always @(negedge clk) begin
    cancel_valid = cycle == CANCEL_CYCLE;
    cancel.index = dropped_index;
    cancel.drop  = 1'b1;
  end

  // The allocator's verdict on each frame completion, a few cycles later. A
  // held verdict waits for a cycle in which the monitor has an entry ready
  // to retire, which must then stay for the next cycle. A live reservation
  // frame that was not on time pulses damaged-fixed in the cycle after its
  // verdict.
  always @(negedge clk) begin
    verdict_valid = 1'b0;
    if (verdict_at.size() != 0 && verdict_at[0] <= cycle) begin
      if (verdict_held[0] && !u_dut.chosen_done) begin
        if (cycle > verdict_at[0] + HELD_VERDICT_LIMIT) fail("no entry ready to retire");
      end else begin
        void'(verdict_at.pop_front());
        verdict_valid = 1'b1;
        verdict = verdicts.pop_front();
        if (verdict_held.pop_front()) begin
          #1;
          if (u_dut.retire) fail("an entry retires in the cycle of a verdict");
          held_verdicts++;
        end
        if (verdict.reservation && verdict.live && verdict.result != BURST_ON_TIME) begin
          damage_due.push_back(cycle + 1);
        end
      end
    end
  end

  // Frames complete with their record index and reservation frames with
  // their entry, neither with a statistics event, and their events follow
  // their verdicts. Only a dynamic entry can be stale here, and it gives no
  // completion.
  always @(negedge clk) begin
    if (rst_n) begin
      if (rogue_burst || disc_result_valid) begin
        fail("unexpected event");
      end
      if (stale_burst) stales++;
      if (cancel_refused) begin
        if (cycle != CANCEL_CYCLE + 1) fail("refusal without a cancel");
        refusals++;
      end
      if (damaged_fixed) begin
        if (damage_due.size() == 0 || damage_due[0] != cycle) begin
          fail("damaged-fixed pulse without a live reservation frame's verdict");
        end
        void'(damage_due.pop_front());
        damaged++;
      end
      if (damage_due.size() != 0 && damage_due[0] < cycle) fail("damaged-fixed pulse missing");
      if (missing_burst) missing++;
      if (early_late_burst) early_late++;
      if (stat_valid) begin
        if (stats_due.size() == 0 || stat != stats_due[0]) begin
          fail($sformatf("statistics event %p", stat));
        end
        void'(stats_due.pop_front());
        stats++;
      end
      if (completion_valid) begin
        case_t expected;
        while (completed < ENTRIES && cases[completed].kind == GRANT_DYNAMIC &&
               cases[completed].epoch != epoch[cases[completed].llid]) begin
          completed++;
        end
        if (completed >= ENTRIES) fail("extra completion");
        expected = cases[completed];
        if (expected.kind == GRANT_FIXED) begin
          expected.llid = llid_t'(entry_index[completed]);
        end
        if (completion.kind != expected.kind || completion.llid != expected.llid ||
            completion.epoch != expected.epoch || completion.tag != '0 ||
            completion.result != expected.result) begin
          fail($sformatf("completion %p, expected %p", completion, expected));
        end
        if (completion.kind inside {GRANT_FRAME, GRANT_FIXED}) begin
          verdict_at.push_back(cycle + VERDICT_DELAY);
          verdicts.push_back('{reservation: completion.kind == GRANT_FIXED, live: expected.live,
                               result: completion.result});
          verdict_held.push_back(completed == HELD_VERDICT);
        end
        completions++;
        completed++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "burst_monitor_ofdma";
    cfg                     = '0;
    cfg.on_time_tol_cycles  = 16'd2;
    cfg.early_window_cycles = 16'd12;
    cfg.late_window_cycles  = 16'd15;
    cfg.brx_lead_cycles     = 16'd10;
    cfg.sched_enable        = 1'b1;
    now                     = '0;
    cycle                   = 0;
    active                  = '0;
    epoch                   = '0;
    expect_valid            = 1'b0;
    expect_entry            = '0;
    completions             = 0;
    stats                   = 0;
    missing                 = 0;
    early_late              = 0;
    starts                  = 0;
    damaged                 = 0;
    refusals                = 0;
    stales                  = 0;
    completed               = 0;
    held_verdicts           = 0;
    verdict_valid           = 1'b0;
    verdict                 = '0;
    dropped_index           = '0;
    cancel_valid            = 1'b0;
    cancel                  = '0;

    // Frame records 7 and 200 have LLIDs whose epoch differs from the entry's,
    // so they would be stale if the monitor judged frames by LLID
    epoch[7]   = 8'd5;
    epoch[200] = 8'd9;
    epoch[3]   = 8'd2;
    cases[0] = '{GRANT_FRAME, 8'd7, 8'd0, 2_000, 0, BURST_ON_TIME, 1'b1};
    cases[1] = '{GRANT_FRAME, 8'd8, 8'd0, 2_500, 0, BURST_MISSING, 1'b1};
    cases[2] = '{GRANT_FRAME, 8'd200, 8'd0, 3_000, 6, BURST_LATE, 1'b1};
    cases[3] = '{GRANT_FRAME, 8'd201, 8'd0, 3_500, -5, BURST_EARLY, 1'b1};
    cases[4] = '{GRANT_DYNAMIC, 8'd3, 8'd2, 4_000, 0, BURST_ON_TIME, 1'b1};
    // Reservation frames carry their first sending member's LLID and epoch.
    // LLID 10's epoch has moved on since, but the frame's other members are
    // live, so the frame completes and its start is no stale burst.
    epoch[10] = 8'd4;
    cases[5] = '{GRANT_FIXED, 8'd10, 8'd3, 4_500, 0, BURST_ON_TIME, 1'b1};
    cases[6] = '{GRANT_FIXED, 8'd11, 8'd0, 5_000, 0, BURST_MISSING, 1'b1};
    cases[7] = '{GRANT_FIXED, 8'd12, 8'd0, 5_500, 6, BURST_LATE, 1'b1};
    cases[8] = '{GRANT_FIXED, 8'd13, 8'd0, 6_000, 1, BURST_ON_TIME, 1'b1};
    cases[9] = '{GRANT_FIXED, 8'd14, 8'd0, 6_500, -5, BURST_EARLY, 1'b1};
    // Frames whose members were all cancelled or deregistered, one with no
    // start and one with its start, which counts as a stale burst
    cases[10] = '{GRANT_FRAME, 8'd9, 8'd0, 7_000, 0, BURST_MISSING, 1'b0};
    cases[11] = '{GRANT_FRAME, 8'd10, 8'd0, 7_500, 0, BURST_ON_TIME, 1'b0};
    // Reservation frames with no live member, one missing and one started
    epoch[15] = 8'd1;
    cases[12] = '{GRANT_FIXED, 8'd15, 8'd0, 8_000, 0, BURST_MISSING, 1'b0};
    cases[13] = '{GRANT_FIXED, 8'd15, 8'd0, 8_500, 0, BURST_ON_TIME, 1'b0};
    // A frame on time whose verdict meets the retirement of the missing
    // dynamic entry behind it. Their windows do not overlap.
    cases[14] = '{GRANT_FRAME, 8'd11, 8'd0, 9_000, 0, BURST_ON_TIME, 1'b1};
    cases[15] = '{GRANT_DYNAMIC, 8'd16, 8'd0, 9_030, 0, BURST_MISSING, 1'b1};
    // Per-LLID events of the dynamic entries only
    stats_due.push_back('{llid: 8'd3, counter: STAT_BURSTS_OK, amount: 16'd1});
    stats_due.push_back('{llid: 8'd16, counter: STAT_BURSTS_BAD, amount: 16'd1});

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (300) @(posedge clk);

    for (int k = 0; k < ENTRIES; k++) begin
      @(negedge clk);
      expect_valid           = 1'b1;
      expect_entry.kind      = cases[k].kind;
      expect_entry.llid      = cases[k].llid;
      expect_entry.epoch     = cases[k].epoch;
      expect_entry.tag       = '0;
      expect_entry.arrival   = time_of(cases[k].arrival);
      expect_entry.length_tq = 16'd8;
      @(posedge clk);
      while (!expect_ready) @(posedge clk);
      entry_index[k] = expect_index;
      if (k == DROPPED_MEMBER) dropped_index = expect_index;
      #1 expect_valid = 1'b0;
    end
    if (!dropped_index[EXP_INDEX_W-1]) fail("reservation frame not in the reservation list");

    repeat (9_500) @(posedge clk);
    $display("burst_monitor_ofdma: %0d starts, %0d completions, %0d statistics events, %0d missing, %0d early or late, %0d damaged fixed, %0d stale, %0d refused cancels, %0d verdicts in a retirement cycle",
             starts, completions, stats, missing, early_late, damaged, stales, refusals,
             held_verdicts);
    if (starts != ENTRIES - 5 || completions != ENTRIES || stats != 2 || missing != 3 ||
        early_late != 4 || damaged != 3 || stales != 2 || refusals != 1 ||
        held_verdicts != 1 || verdict_at.size() != 0 || damage_due.size() != 0) begin
      fail("wrong number of results");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
