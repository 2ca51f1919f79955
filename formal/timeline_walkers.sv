// Block stream of the calendar walkers against the placement stage's contract
module mo_timeline_walkers
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = 4,
  parameter int unsigned CAL_USED  = 2
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  time_t                                         start_time_i,
  input  tq_t                                           now_step_i,
  input  cfg_t                                          cfg_i,
  input  calendar_entry_t [          1:0][CAL_USED-1:0] cal_entries_i,
  input  cal_count_t      [          1:0]               cal_counts_i,
  input  logic                                          cal_active_bank_i,
  input  logic                                          enable_i,
  input  logic                                          start_i,
  input  logic            [                 3:0]       start_periods_i,
  input  time_t                                         tail_i,
  input  logic                                          tail_valid_i,
  input  logic                                          frontier_wait_i,
  input  time_t                                         frontier_need_i,
  input  logic                                          release_ready_i,
  input  time_t                                         watch_arrival_i,
  input  logic            [            QLEN_W-1:0]       watch_bytes_i,
  output logic                                          release_valid_o
);

  `include "mo_assert.svh"

  localparam int unsigned EXACT_W = TQ_W + BOUNDARY_FRACTION_W;
  localparam int unsigned PERIOD_NUMBER_W = 16;
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam int unsigned MIN_PERIOD_EXACT = 32 << BOUNDARY_FRACTION_W;

  typedef logic [EXACT_W-1:0] exact_t;

  // Burst length from the bytes-to-TQ rule, REPORT included
  function automatic logic [DUR_TQ_W-1:0] burst_length(cfg_t cfg, logic [BYTES_W-1:0] bytes);
    logic [BYTES_W+18:0] product;
    logic [        24:0] length;
    product = (BYTES_W + 19)'(bytes + REPORT_WIRE_BYTES) * (BYTES_W + 19)'(cfg.coding_mult);
    length = 25'((product + 'hFFFF) >> 16) + 25'(cfg.laser_on_tq) + 25'(cfg.sync_tq) +
             25'(cfg.laser_off_tq);
    return length > 25'(16'hFFFF) ? 16'hFFFF : 16'(length);
  endfunction

  // Configuration
  // The solver takes the multiplier, the overheads, the guard, the minimum
  // grant and a period of 200.5 TQ as constants. The half TQ moves the
  // period starts across the cycle phases, and with now jumping a trace
  // still passes several periods and swaps.
  localparam logic [17:0] PROOF_MULT = 18'h0_0D33;
  localparam logic [23:0] PROOF_PERIOD = 24'h00_C880;

  cfg_t cfg;

  always_comb begin
    cfg = cfg_i;
`ifdef FORMAL
    cfg.coding_mult     = PROOF_MULT;
    cfg.laser_on_tq     = 8'd2;
    cfg.sync_tq         = 8'd3;
    cfg.laser_off_tq    = 8'd2;
    cfg.cycle_period    = PROOF_PERIOD;
    cfg.guard_tq        = 8'd4;
    cfg.min_grant_bytes = 16'd128;
`endif
  end

  // Time
  // now moves on by one cycle or by a jump shorter than a period, so that a
  // short trace reaches later periods while the grid below keeps up. The
  // walkers read now only to find what is behind.
  time_t now_q;
  time_t horizon_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= start_time_i;
    end else if (now_step_i == '0) begin
      now_q <= time_add(now_q, ONE_CYCLE);
    end else begin
      now_q <= time_add(now_q, tq_to_time(now_step_i));
    end
    horizon_q <= '{tq: now_q.tq + TQ_W'(cfg.release_lead_tq), phase: now_q.phase};
  end

  // Service-cycle boundaries of the walkers' grid
  // The walkers are started at a boundary after the horizon and at least
  // 2 cycles after the tail, up to 15 periods on, as the timeline's search
  // finds it.
  logic   started_q;
  exact_t grid_q;
  exact_t start_period;
  time_t  start_cycle;

  assign start_period = grid_q + EXACT_W'(cfg.cycle_period) * EXACT_W'(start_periods_i);
  assign start_cycle  = exact_to_time(start_period);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  // Walkers
  calendar_bank_t [1:0] cal_banks;
  logic                 cal_release_bank;
  logic                 head_valid;
  logic                 head_frontier;
  time_t                head_start;
  time_t                head_end;
  logic [PERIOD_NUMBER_W-1:0] place_period;
  logic                 switch_valid;
  logic [PERIOD_NUMBER_W-1:0] switch_period;
  logic                 switch_bank;
  logic                 switch_taken;
  llid_t                release_llid;
  logic [QLEN_W-1:0]    release_bytes;
  time_t                release_arrival;
  logic [DUR_TQ_W-1:0]  min_length;

  always_comb begin
    cal_banks = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < CAL_USED; index++) begin
        cal_banks[bank][index] = cal_entries_i[bank][index];
      end
    end
  end

  assign min_length = burst_length(cfg, BYTES_W'(cfg.min_grant_bytes));

  mo_timeline_place_walker #(
    .PERIOD_NUMBER_W(PERIOD_NUMBER_W),
    .EXACT_W        (EXACT_W)
  ) u_place_walker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .now_i            (now_q),
    .run_i            (enable_i),
    .start_i          (start_i),
    .start_period_i   (start_period),
    .cal_banks_i      (cal_banks),
    .cal_counts_i     (cal_counts_i),
    .cal_active_bank_i(cal_active_bank_i),
    .tail_i           (tail_i),
    .tail_valid_i     (tail_valid_i),
    .horizon_i        (horizon_q),
    .frontier_wait_i  (frontier_wait_i),
    .frontier_need_i  (frontier_need_i),
    .min_length_tq_i  (min_length),
    .frame_length_tq_i('0),
    .head_valid_o     (head_valid),
    .head_frontier_o  (head_frontier),
    .head_start_o     (head_start),
    .head_end_o       (head_end),
    .period_o         (place_period),
    .switch_valid_o   (switch_valid),
    .switch_period_o  (switch_period),
    .switch_bank_o    (switch_bank),
    .switch_taken_i   (switch_taken)
  );

  mo_timeline_release_walker #(
    .PERIOD_NUMBER_W(PERIOD_NUMBER_W),
    .EXACT_W        (EXACT_W)
  ) u_release_walker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .run_i             (enable_i),
    .start_i           (start_i),
    .start_period_i    (start_period),
    .cal_banks_i       (cal_banks),
    .cal_counts_i      (cal_counts_i),
    .cal_active_bank_i (cal_active_bank_i),
    .cal_release_bank_o(cal_release_bank),
    .horizon_i         (horizon_q),
    .place_period_i    (place_period),
    .switch_valid_i    (switch_valid),
    .switch_period_i   (switch_period),
    .switch_bank_i     (switch_bank),
    .switch_taken_o    (switch_taken),
    .release_valid_o   (release_valid_o),
    .release_ready_i   (release_ready_i),
    .release_llid_o    (release_llid),
    .release_bytes_o   (release_bytes),
    .release_arrival_o (release_arrival)
  );

  // Contract
  mo_timeline_contract #(
    .GUARANTEE(1'b1)
  ) u_contract (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .now_i            (now_q),
    .tail_i           (tail_i),
    .tail_valid_i     (tail_valid_i),
    .walkers_start_i  (start_i),
    .head_valid_i     (head_valid),
    .head_frontier_i  (head_frontier),
    .head_start_i     (head_start),
    .head_end_i       (head_end),
    .release_valid_i  (release_valid_o),
    .release_ready_i  (release_ready_i),
    .release_llid_i   (release_llid),
    .release_bytes_i  (release_bytes),
    .release_arrival_i(release_arrival),
    .watch_arrival_i  (watch_arrival_i),
    .watch_bytes_i    (watch_bytes_i)
  );

  // Previous cycle, for the assumptions on held inputs
  logic                                                     first_q;
  logic                                                     enabled_q;
  cfg_t                                                     cfg_q;
  calendar_entry_t [1:0][CAL_USED-1:0]                      entries_q;
  cal_count_t      [1:0]                                    counts_q;
  logic                                                     active_bank_q;
  logic                                                     release_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q   <= 1'b1;
      enabled_q <= 1'b0;
    end else begin
      first_q   <= 1'b0;
      enabled_q <= enable_i;
    end
  end

  logic  active_bank_first_q;
  time_t tail_q;
  logic  tail_valid_q;

  always_ff @(posedge clk_i) begin
    tail_q       <= tail_i;
    tail_valid_q <= tail_valid_i;
  end


  always_ff @(posedge clk_i) begin
    if (first_q) begin
      active_bank_first_q <= cal_active_bank_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q          <= cfg_i;
    entries_q      <= cal_entries_i;
    counts_q       <= cal_counts_i;
    active_bank_q  <= cal_active_bank_i;
    release_bank_q <= cal_release_bank;
  end

  // Service-cycle grid
  // The grid moves on by one period whenever now reaches its next boundary,
  // which a jump of now may skip.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grid_q <= {start_time_i.tq, 8'h00};
    end else if (!time_before(now_q, exact_to_time(grid_q + EXACT_W'(cfg.cycle_period)))) begin
      grid_q <= grid_q + EXACT_W'(cfg.cycle_period);
    end
  end

  logic boundary;

  assign boundary = !time_before(now_q, exact_to_time(grid_q + EXACT_W'(cfg.cycle_period)));

  // Legal configuration and start
  logic config_legal;
  logic start_legal;

  assign config_legal = cfg.guard_tq != '0 && 32'(cfg.cycle_period) >= 32'(MIN_PERIOD_EXACT) &&
      32'(cfg.release_lead_tq) >= 32'(cfg.disc_rtt_range_tq) + 32'(cfg.proc_margin_tq) +
      32'(cfg.gate_lead_tq) + 540;
  assign start_legal = !start_i || (enable_i && !started_q && !first_q &&
      !time_before(start_cycle, horizon_q) &&
      (!tail_valid_i || !time_before(start_cycle, time_add(tail_i, TWO_CYCLES))));

  // A short release lead and short entries keep the solver's numbers small
  localparam int unsigned SMALL_LEAD_TQ = 1 << 11;
  localparam int unsigned SMALL_BYTES = 4096;

  logic config_small;

  always_comb begin
    config_small = 32'(cfg.release_lead_tq) < SMALL_LEAD_TQ;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < CAL_USED; index++) begin
        if (32'(cal_entries_i[bank][index].length_bytes) >= SMALL_BYTES) begin
          config_small = 1'b0;
        end
      end
    end
  end

  // Legal calendar banks, by the swap checks

  logic [1:0] bank_legal;
  logic [1:0][TQ_W-1:0] last_space;
  logic       cross_legal;

  always_comb begin
    logic            [DUR_TQ_W-1:0] length;
    logic            [    TQ_W-1:0] space_point;
    logic            [    TQ_W-1:0] gap_point;
    logic            [ EXACT_W-1:0] wrap_point;
    logic                           gap_found;
    calendar_entry_t                entry;
    calendar_entry_t                first;
    for (int bank = 0; bank < 2; bank++) begin
      bank_legal[bank] = 32'(cal_counts_i[bank]) <= CAL_USED;
      gap_found = 1'b0;
      space_point = '0;
      gap_point = '0;
      first = cal_entries_i[bank][0];
      for (int index = 0; index < CAL_USED; index++) begin
        entry  = cal_entries_i[bank][index];
        length = burst_length(cfg, BYTES_W'(entry.length_bytes));
        if (index < 32'(cal_counts_i[bank])) begin
          if (!entry.valid || 32'(entry.llid) >= NUM_LLIDS ||
              {entry.phase_tq, 8'h00} >= (CAL_PHASE_W + 8)'(cfg.cycle_period)) begin
            bank_legal[bank] = 1'b0;
          end
          if (index > 0) begin
            if (TQ_W'(entry.phase_tq) < space_point) begin
              bank_legal[bank] = 1'b0;
            end
            if (TQ_W'(entry.phase_tq) >= gap_point) begin
              gap_found = 1'b1;
            end
          end
          space_point = TQ_W'(entry.phase_tq) + TQ_W'(length) + TQ_W'(cfg.guard_tq) + 1;
          gap_point = TQ_W'(entry.phase_tq) + TQ_W'(length) + TQ_W'(min_length) +
              2 * TQ_W'(cfg.guard_tq) + 2;
        end else if (entry != '0) begin
          bank_legal[bank] = 1'b0;
        end
      end
      last_space[bank] = space_point;
      wrap_point = {8'h00, first.phase_tq, 8'h00} + EXACT_W'(cfg.cycle_period);
      if (cal_counts_i[bank] != '0) begin
        if (wrap_point < {space_point, 8'h00}) begin
          bank_legal[bank] = 1'b0;
        end
        if (!gap_found && wrap_point < {gap_point, 8'h00}) begin
          bank_legal[bank] = 1'b0;
        end
      end
    end
  end

  // At a swap, the new bank's first reservation keeps the spacing rule to
  // the old bank's last one, as the swap check compares them
  always_comb begin
    cross_legal = 1'b1;
    if (!first_q && cal_active_bank_i != active_bank_q && cal_counts_i[cal_active_bank_i] != '0 &&
        cal_counts_i[active_bank_q] != '0 &&
        {8'h00, cal_entries_i[cal_active_bank_i][0].phase_tq, 8'h00} +
        EXACT_W'(cfg.cycle_period) < {last_space[active_bank_q], 8'h00}) begin
      cross_legal = 1'b0;
    end
  end

  // A bank changes only while the walkers have left it, and the banks trade
  // places at a boundary once the last swap is complete
  logic [1:0] bank_steady;
  logic       swap_legal;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_steady[bank] = first_q ||
          (cal_entries_i[bank] == entries_q[bank] && cal_counts_i[bank] == counts_q[bank]) ||
          (1'(bank) != cal_active_bank_i && 1'(bank) != active_bank_q &&
           cal_release_bank == cal_active_bank_i);
    end
  end

  assign swap_legal = first_q || cal_active_bank_i == active_bank_q ||
      (boundary && release_bank_q == active_bank_q);

  logic unused_outputs;

  assign unused_outputs = ^{frontier_wait_i};

`ifdef FORMAL
  logic initial_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b1;
  end

  always_comb begin
    if (!initial_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  start_phase_m :
  assume property (@(posedge clk_i) start_time_i.phase <= LAST_PHASE);
  now_step_m :
  assume property (@(posedge clk_i) {now_step_i, 8'h00} < 40'(cfg.cycle_period));
  config_legal_m :
  assume property (@(posedge clk_i) config_legal);
  tail_forward_m :
  assume property (@(posedge clk_i) first_q || !tail_valid_i || !tail_valid_q ||
                                    !time_before(tail_i, tail_q));
  config_small_m :
  assume property (@(posedge clk_i) config_small);
  config_steady_m :
  assume property (@(posedge clk_i) first_q || cfg_i == cfg_q);
  enable_m :
  assume property (@(posedge clk_i) !enabled_q || enable_i);
  start_legal_m :
  assume property (@(posedge clk_i) start_legal);
  bank_legal_m :
  assume property (@(posedge clk_i) bank_legal == 2'b11);
  cross_legal_m :
  assume property (@(posedge clk_i) cross_legal);
  bank_steady_m :
  assume property (@(posedge clk_i) bank_steady == 2'b11);
  swap_legal_m :
  assume property (@(posedge clk_i) swap_legal);

  block_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_valid && !head_frontier);
  release_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o && release_ready_i);
  watched_release_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_contract.watch_release && !u_contract.violated && u_contract.covered_q);
  swap_taken_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_taken);
  release_after_swap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_o && release_ready_i && u_release_walker.bank_q != active_bank_first_q);
`endif

endmodule
