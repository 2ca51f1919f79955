// Order of the enable checks in mo_registers: the derived values are final
// before the walk over the active tables can be done. Both start from the
// same request, as check_request_q drives them in mo_registers.
module mo_registers_derive_order
  import mo_pkg::*;
  import mo_reg_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // request from the scheduler enable, registered as in mo_registers
  input  logic                    request_i,
  // the table side adds the init walk, restarts and its own limits
  input  logic                    tables_ready_i,
  input  logic                    restart_i,
  input  logic       [QLEN_W-1:0] min_grant_bytes_i,
  input  logic       [  TQ_W-1:0] watchdog_timeout_i,
  input  logic                    free_i,
  input  sla_entry_t              sla_i,
  input  llid_entry_t             llid_i,
  // fields the derive reads
  input  logic       [      23:0] cycle_period_i,
  input  logic       [      17:0] coding_mult_i,
  input  logic       [      19:0] release_lead_i,
  input  logic       [      15:0] block_recip_i
);

  `include "mo_assert.svh"

  localparam int unsigned ENTRIES = 256;
  localparam int unsigned COUNT_W = $clog2(ENTRIES) + 1;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(ENTRIES);
  localparam int unsigned RUN_W = 9;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam int unsigned TRIM_STEPS = 33;
  localparam int unsigned BLOCK_STEPS = 16;

  logic run_q;
  logic check_run;
  cfg_t cfg;
  logic check_done;
  logic check_pass;
  logic check_read;
  logic [$clog2(ENTRIES)-1:0] check_index;
  logic derive_done;
  logic [31:0] trim;
  logic [8:0] periods;
  logic [15:0] block_bytes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= request_i;
    end
  end

  assign check_run = run_q && tables_ready_i;

  always_comb begin
    cfg = '0;
    cfg.cycle_period = cycle_period_i;
    cfg.coding_mult = coding_mult_i;
    cfg.release_lead_tq = release_lead_i;
    cfg.ofdma_block_recip = block_recip_i;
  end

  // Units
  mo_config_check #(
    .ENTRIES(ENTRIES)
  ) u_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_i             (check_run),
    .restart_i         (restart_i),
    .min_grant_bytes_i (min_grant_bytes_i),
    .watchdog_timeout_i(watchdog_timeout_i),
    .free_i            (free_i),
    .read_o            (check_read),
    .index_o           (check_index),
    .sla_i             (sla_i),
    .llid_i            (llid_i),
    .done_o            (check_done),
    .pass_o            (check_pass)
  );

  mo_registers_derive #(
    .VARIANT(VARIANT_OFDMA)
  ) u_derive (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .run_i              (run_q),
    .cfg_i              (cfg),
    .done_o             (derive_done),
    .trim_bytes_per_tq_o(trim),
    .release_periods_o  (periods),
    .ofdma_block_bytes_o(block_bytes)
  );

  logic unused_outputs;
  assign unused_outputs = ^{check_pass, check_read, check_index, trim, periods, block_bytes};

  // Cycles the request has been held, and the fields of the cycle before
  logic [RUN_W-1:0] run_cycles_q;
  logic             settled_q;
  cfg_t             cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cycles_q <= '0;
      settled_q <= 1'b0;
      cfg_q <= '0;
    end else begin
      run_cycles_q <= !run_q ? '0 : (run_cycles_q == RUN_MAX ? RUN_MAX : run_cycles_q + 1'b1);
      settled_q <= 1'b1;
      cfg_q <= cfg;
    end
  end

  // A checked field that changes drops the request in mo_registers, so the
  // fields hold while it stays up
  logic cfg_held;
  assign cfg_held = !(run_q && run_cycles_q != '0) || cfg == cfg_q;

  // Property
  logic derive_first;
  assign derive_first = !check_done || derive_done;

  // Walk of the table check: one entry a cycle at most, three stages behind
  logic walk_bounded;
  logic walk_read_done;
  logic walk_entry_done;
  logic walk_compare_done;
  assign walk_bounded = 32'(u_check.count_q) <= 32'(run_cycles_q);
  assign walk_read_done = !(u_check.count_q == LAST_COUNT && !u_check.read_q) ||
      32'(run_cycles_q) >= ENTRIES + 1;
  assign walk_entry_done = !(u_check.count_q == LAST_COUNT && !u_check.read_q &&
                             !u_check.entry_valid_q) || 32'(run_cycles_q) >= ENTRIES + 2;
  assign walk_compare_done = !(u_check.count_q == LAST_COUNT && !u_check.read_q &&
                               !u_check.entry_valid_q && !u_check.compare_valid_q) ||
      32'(run_cycles_q) >= ENTRIES + 3;

  // Derive: one quotient bit and one period a cycle from the request
  logic trim_steps;
  logic block_steps;
  logic period_steps;
  assign trim_steps = !settled_q || !run_q || 32'(u_derive.trim_bits_q) ==
      (32'(run_cycles_q) >= TRIM_STEPS ? 0 : TRIM_STEPS - 32'(run_cycles_q));
  assign block_steps = !settled_q || !run_q || 32'(u_derive.g_block.block_bits_q) ==
      (32'(run_cycles_q) >= BLOCK_STEPS ? 0 : BLOCK_STEPS - 32'(run_cycles_q));
  assign period_steps = !settled_q || !run_q || u_derive.periods_done ||
      32'(u_derive.periods_q) == 32'(run_cycles_q);

  logic periods_bounded;
  logic reset_state;
  assign periods_bounded = u_derive.periods_q <= 9'd256;
  assign reset_state = settled_q || (!run_q && run_cycles_q == '0);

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

  assume property (@(posedge clk_i) cfg_held);

  derive_first_a :
  assert property (@(posedge clk_i) derive_first);
  walk_bounded_a :
  assert property (@(posedge clk_i) walk_bounded);
  walk_read_done_a :
  assert property (@(posedge clk_i) walk_read_done);
  walk_entry_done_a :
  assert property (@(posedge clk_i) walk_entry_done);
  walk_compare_done_a :
  assert property (@(posedge clk_i) walk_compare_done);
  trim_steps_a :
  assert property (@(posedge clk_i) trim_steps);
  block_steps_a :
  assert property (@(posedge clk_i) block_steps);
  period_steps_a :
  assert property (@(posedge clk_i) period_steps);
  periods_bounded_a :
  assert property (@(posedge clk_i) periods_bounded);
  reset_state_a :
  assert property (@(posedge clk_i) reset_state);
`else
  `MO_ASSERT(cfg_held_a, cfg_held)
  `MO_ASSERT(derive_first_a, derive_first)
  `MO_ASSERT(walk_bounded_a, walk_bounded)
  `MO_ASSERT(walk_read_done_a, walk_read_done)
  `MO_ASSERT(walk_entry_done_a, walk_entry_done)
  `MO_ASSERT(walk_compare_done_a, walk_compare_done)
  `MO_ASSERT(trim_steps_a, trim_steps)
  `MO_ASSERT(block_steps_a, block_steps)
  `MO_ASSERT(period_steps_a, period_steps)
  `MO_ASSERT(periods_bounded_a, periods_bounded)
  `MO_ASSERT(reset_state_a, reset_state)
`endif

endmodule
