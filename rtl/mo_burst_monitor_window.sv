// Discovery window and burst bookkeeping for the burst monitor. A discovery
// entry is taken out of the list as soon as it is read ahead, and the window
// opens and closes by port time. Every burst start opens a context that
// collects the parser's frame results until the next start, or until a few
// cycles after the burst ends, and a window closes only once the context of a
// burst that started inside it has been settled.
module mo_burst_monitor_window
  import mo_pkg::*;
  import mo_burst_monitor_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  cycle_t            now_cycle_i,
  input  cycle_t            next_cycle_i,
  // discovery entries from the list
  output logic              idle_o,
  input  logic              load_i,
  input  landing_t          entry_i,
  input  logic              cancel_valid_i,
  input  cancel_t           cancel_i,
  output logic              cancel_taken_o,
  // bursts and frames
  input  logic              us_burst_start_i,
  input  logic              us_burst_end_i,
  input  logic              matched_i,
  input  logic              frame_valid_i,
  input  rx_frame_t         frame_i,
  // window state
  output logic              open_o,
  output logic              strobe_o,
  output logic              retire_o,
  output logic              disc_result_valid_o,
  output discovery_result_t disc_result_o,
  output logic              damaged_fixed_o
);

  `include "mo_assert.svh"

  // Frame results trail the end of their burst by the parser's latency
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES);

  // Window
  logic                      valid_q;
  exp_index_t                index_q;
  cycle_t                    open_q;
  cycle_t                    close_q;
  cycle_t                    strobe_q;
  logic                      strobe_done_q;
  logic                      cancelled_q;
  logic                      collision_q;
  logic                      any_burst_q;
  logic                      opened;
  logic                      time_up;
  logic                      cancel_hit;

  // Burst context
  logic                      ctx_active_q;
  logic                      ctx_window_q;
  logic                      ctx_matched_q;
  logic                      ctx_good_q;
  logic                      ctx_damaged_q;
  logic                      ctx_ended_q;
  logic       [SETTLE_W-1:0] ctx_settle_q;
  logic                      frame_good;
  logic                      frame_bad;
  logic                      settled;
  logic                      finish;
  logic                      collision;
  logic                      damaged;

  assign opened = !cycle_before(now_cycle_i, open_q);
  assign time_up = !cycle_before(now_cycle_i, close_q);
  assign open_o = valid_q && !cancelled_q && opened && !time_up;
  assign strobe_o = valid_q && !cancelled_q && !strobe_done_q && !cycle_before(
    next_cycle_i, strobe_q
  );

  // A window that has opened keeps running, and a cancel that comes after
  // that is refused
  assign cancel_hit = cancel_valid_i && valid_q && !opened && cancel_i.index == index_q;
  assign cancel_taken_o = cancel_hit;

  assign retire_o = valid_q && (cancelled_q || (time_up && !(ctx_active_q && ctx_window_q)));
  assign idle_o = !valid_q;

  // Frame results go to the burst open before this cycle's start
  assign frame_good = frame_valid_i && frame_i.good;
  assign frame_bad = frame_valid_i && !frame_i.good;
  assign settled = ctx_ended_q && ctx_settle_q == '0;
  assign finish = ctx_active_q && (us_burst_start_i || settled);
  assign collision = ctx_active_q && ctx_window_q &&
                     (frame_bad || (finish && !ctx_good_q && !frame_good));
  assign damaged = ctx_active_q && ctx_window_q && ctx_matched_q && frame_bad && !ctx_damaged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      strobe_done_q <= 1'b0;
      cancelled_q <= 1'b0;
      collision_q <= 1'b0;
      any_burst_q <= 1'b0;
    end else begin
      if (load_i) begin
        valid_q <= 1'b1;
        strobe_done_q <= 1'b0;
        cancelled_q <= entry_i.cancelled;
        collision_q <= 1'b0;
        any_burst_q <= 1'b0;
      end else begin
        if (retire_o) begin
          valid_q <= 1'b0;
        end
        if (strobe_o) begin
          strobe_done_q <= 1'b1;
        end
        if (cancel_hit) begin
          cancelled_q <= 1'b1;
        end
        if (collision) begin
          collision_q <= 1'b1;
        end
        if (us_burst_start_i && !matched_i && open_o) begin
          any_burst_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      index_q  <= entry_i.index;
      open_q   <= entry_i.arrival;
      close_q  <= entry_i.window_close;
      strobe_q <= entry_i.strobe;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_active_q <= 1'b0;
      ctx_window_q <= 1'b0;
      ctx_matched_q <= 1'b0;
      ctx_good_q <= 1'b0;
      ctx_damaged_q <= 1'b0;
      ctx_ended_q <= 1'b0;
      ctx_settle_q <= '0;
    end else if (us_burst_start_i) begin
      ctx_active_q <= 1'b1;
      ctx_window_q <= open_o;
      ctx_matched_q <= matched_i;
      ctx_good_q <= 1'b0;
      ctx_damaged_q <= 1'b0;
      ctx_ended_q <= 1'b0;
      ctx_settle_q <= '0;
    end else if (finish) begin
      ctx_active_q <= 1'b0;
      ctx_ended_q  <= 1'b0;
    end else begin
      if (frame_good) begin
        ctx_good_q <= 1'b1;
      end
      if (damaged) begin
        ctx_damaged_q <= 1'b1;
      end
      if (us_burst_end_i && !ctx_ended_q) begin
        ctx_ended_q  <= 1'b1;
        ctx_settle_q <= SETTLE_W'(SETTLE_CYCLES - 1);
      end else if (ctx_ended_q) begin
        ctx_settle_q <= ctx_settle_q - 1'b1;
      end
    end
  end

  // Results
  logic              disc_result_valid_q;
  discovery_result_t disc_result_q;
  logic              damaged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_result_valid_q <= 1'b0;
      disc_result_q <= '0;
      damaged_q <= 1'b0;
    end else begin
      disc_result_valid_q <= retire_o;
      if (retire_o) begin
        disc_result_q.collision <= collision_q && !cancelled_q;
        disc_result_q.any_burst <= any_burst_q && !cancelled_q;
      end
      damaged_q <= damaged;
    end
  end

  assign disc_result_valid_o = disc_result_valid_q;
  assign disc_result_o = disc_result_q;
  assign damaged_fixed_o = damaged_q;

  // Fields of the entry a window does not use
  logic unused_entry;
  assign unused_entry = ^{entry_i.kind, entry_i.llid, entry_i.epoch, entry_i.tag, entry_i.drop,
                          frame_i.mpcpdu, cancel_i.drop, cancel_i.generation};

  // Assertions
  `MO_ASSERT_KNOWN(start_known_a, {us_burst_start_i, us_burst_end_i, frame_valid_i})
  `MO_ASSERT(load_when_idle_a, load_i |-> !valid_q)
  `MO_ASSERT(load_is_discovery_a, load_i |-> entry_i.kind == GRANT_DISCOVERY)
  `MO_ASSERT(strobe_exact_a, strobe_o |-> next_cycle_i == strobe_q)
  `MO_ASSERT(window_context_a, ctx_active_q && ctx_window_q |-> valid_q)

  `MO_COVER(collision_c, retire_o && collision_q && !cancelled_q)
  `MO_COVER(close_waits_c, valid_q && time_up && ctx_active_q && ctx_window_q)
  `MO_COVER(damaged_c, damaged)

endmodule
