// Miter of the original and the m003 mutant of mo_burst_monitor_window
module mo_m003_miter
  import mo_pkg::*;
  import mo_burst_monitor_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input cycle_t    now_cycle_i,
  input cycle_t    next_cycle_i,
  input logic      load_i,
  input landing_t  entry_i,
  input logic      cancel_valid_i,
  input cancel_t   cancel_i,
  input logic      us_burst_start_i,
  input logic      us_burst_end_i,
  input logic      matched_i,
  input logic      frame_valid_i,
  input rx_frame_t frame_i
);

  localparam int unsigned SETTLE_W = 3;

  typedef struct packed {
    logic              idle_o;
    logic              cancel_taken_o;
    logic              open_o;
    logic              strobe_o;
    logic              retire_o;
    logic              disc_result_valid_o;
    discovery_result_t disc_result_o;
    logic              damaged_fixed_o;
  } ports_t;

  // Registers that agree in every reachable state
  typedef struct packed {
    logic              valid_q;
    logic              strobe_done_q;
    logic              cancelled_q;
    logic              collision_q;
    logic              any_burst_q;
    logic              ctx_active_q;
    logic              ctx_window_q;
    logic              ctx_matched_q;
    logic              ctx_good_q;
    logic              ctx_damaged_q;
    logic              disc_result_valid_q;
    discovery_result_t disc_result_q;
    logic              damaged_q;
  } regs_t;

  // Loaded with the entry, so only defined while valid_q is set
  typedef struct packed {
    exp_index_t index_q;
    cycle_t     open_q;
    cycle_t     close_q;
    cycle_t     strobe_q;
  } window_t;

  // After a finish the mutant keeps ctx_ended_q set and lets ctx_settle_q
  // count, so these agree only while ctx_active_q is set
  typedef struct packed {
    logic                ctx_ended_q;
    logic [SETTLE_W-1:0] ctx_settle_q;
  } ctx_t;

  typedef struct packed {
    ports_t  ports;
    regs_t   regs;
    window_t window;
    ctx_t    ctx;
  } copy_t;

  copy_t original;
  copy_t mutant;

  // Both copies
  mo_burst_monitor_window_original u_original (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .now_cycle_i        (now_cycle_i),
    .next_cycle_i       (next_cycle_i),
    .idle_o             (original.ports.idle_o),
    .load_i             (load_i),
    .entry_i            (entry_i),
    .cancel_valid_i     (cancel_valid_i),
    .cancel_i           (cancel_i),
    .cancel_taken_o     (original.ports.cancel_taken_o),
    .us_burst_start_i   (us_burst_start_i),
    .us_burst_end_i     (us_burst_end_i),
    .matched_i          (matched_i),
    .frame_valid_i      (frame_valid_i),
    .frame_i            (frame_i),
    .open_o             (original.ports.open_o),
    .strobe_o           (original.ports.strobe_o),
    .retire_o           (original.ports.retire_o),
    .disc_result_valid_o(original.ports.disc_result_valid_o),
    .disc_result_o      (original.ports.disc_result_o),
    .damaged_fixed_o    (original.ports.damaged_fixed_o),
    .valid_q            (original.regs.valid_q),
    .strobe_done_q      (original.regs.strobe_done_q),
    .cancelled_q        (original.regs.cancelled_q),
    .collision_q        (original.regs.collision_q),
    .any_burst_q        (original.regs.any_burst_q),
    .ctx_active_q       (original.regs.ctx_active_q),
    .ctx_window_q       (original.regs.ctx_window_q),
    .ctx_matched_q      (original.regs.ctx_matched_q),
    .ctx_good_q         (original.regs.ctx_good_q),
    .ctx_damaged_q      (original.regs.ctx_damaged_q),
    .disc_result_valid_q(original.regs.disc_result_valid_q),
    .disc_result_q      (original.regs.disc_result_q),
    .damaged_q          (original.regs.damaged_q),
    .index_q            (original.window.index_q),
    .open_q             (original.window.open_q),
    .close_q            (original.window.close_q),
    .strobe_q           (original.window.strobe_q),
    .ctx_ended_q        (original.ctx.ctx_ended_q),
    .ctx_settle_q       (original.ctx.ctx_settle_q)
  );

  mo_burst_monitor_window_mutant u_mutant (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .now_cycle_i        (now_cycle_i),
    .next_cycle_i       (next_cycle_i),
    .idle_o             (mutant.ports.idle_o),
    .load_i             (load_i),
    .entry_i            (entry_i),
    .cancel_valid_i     (cancel_valid_i),
    .cancel_i           (cancel_i),
    .cancel_taken_o     (mutant.ports.cancel_taken_o),
    .us_burst_start_i   (us_burst_start_i),
    .us_burst_end_i     (us_burst_end_i),
    .matched_i          (matched_i),
    .frame_valid_i      (frame_valid_i),
    .frame_i            (frame_i),
    .open_o             (mutant.ports.open_o),
    .strobe_o           (mutant.ports.strobe_o),
    .retire_o           (mutant.ports.retire_o),
    .disc_result_valid_o(mutant.ports.disc_result_valid_o),
    .disc_result_o      (mutant.ports.disc_result_o),
    .damaged_fixed_o    (mutant.ports.damaged_fixed_o),
    .valid_q            (mutant.regs.valid_q),
    .strobe_done_q      (mutant.regs.strobe_done_q),
    .cancelled_q        (mutant.regs.cancelled_q),
    .collision_q        (mutant.regs.collision_q),
    .any_burst_q        (mutant.regs.any_burst_q),
    .ctx_active_q       (mutant.regs.ctx_active_q),
    .ctx_window_q       (mutant.regs.ctx_window_q),
    .ctx_matched_q      (mutant.regs.ctx_matched_q),
    .ctx_good_q         (mutant.regs.ctx_good_q),
    .ctx_damaged_q      (mutant.regs.ctx_damaged_q),
    .disc_result_valid_q(mutant.regs.disc_result_valid_q),
    .disc_result_q      (mutant.regs.disc_result_q),
    .damaged_q          (mutant.regs.damaged_q),
    .index_q            (mutant.window.index_q),
    .open_q             (mutant.window.open_q),
    .close_q            (mutant.window.close_q),
    .strobe_q           (mutant.window.strobe_q),
    .ctx_ended_q        (mutant.ctx.ctx_ended_q),
    .ctx_settle_q       (mutant.ctx.ctx_settle_q)
  );

  // Reset in the first cycle, free after that
  logic initial_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b1;
  end

  always_comb begin
    if (!initial_q) assume (!rst_ni);
  end

  // Equivalence
  ports_a :
  assert property (@(posedge clk_i) original.ports == mutant.ports);

  // Induction helpers
  regs_a :
  assert property (@(posedge clk_i) original.regs == mutant.regs);
  window_a :
  assert property (@(posedge clk_i) !original.regs.valid_q || original.window == mutant.window);
  ctx_a :
  assert property (@(posedge clk_i) !original.regs.ctx_active_q || original.ctx == mutant.ctx);

endmodule
