// Discovery windows: period timer, backoff and the windows a REGISTER_REQ is
// checked against. One request is in the path at a time. It is raised once
// the period has passed, the previous window has reported its result and no
// REGISTER is waiting or unsent, and it is held until the timeline takes it.
// The backoff exponent moves by one at each window result.
module mo_discovery
  import mo_pkg::*;
  import mo_reg_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  time_t                            now_i,
  input  cfg_t                             cfg_i,
  input  logic                             start_i,
  input  logic                             hold_i,
  // window requests to timeline
  output logic                             req_valid_o,
  input  logic                             req_ready_i,
  output discovery_req_t                   req_o,
  input  logic                             window_valid_i,
  input  discovery_window_t                window_i,
  // window results from burst monitor
  input  logic                             result_valid_i,
  input  discovery_result_t                result_i,
  // REGISTER_REQ arrival check
  input  time_t                            arrival_i,
  output logic                             in_window_o,
  // status
  output logic              [DUR_TQ_W-1:0] random_range_o,
  output logic              [         3:0] exponent_o,
  output logic                             collision_o
);

  `include "mo_assert.svh"

  localparam int unsigned NUM_WINDOWS = 2;
  localparam int unsigned EXPONENT_W = 4;
  localparam int unsigned SHIFTED_W = DUR_TQ_W + 2 ** EXPONENT_W - 1;
  localparam int unsigned SUM_W = DUR_TQ_W + 2;
  localparam logic [DUR_TQ_W-1:0] DURATION_MAX = '1;

  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    DISC_IDLE,
    DISC_REQUEST,
    DISC_WAIT
  } disc_state_e;

  typedef logic [EXPONENT_W-1:0] exponent_t;

  // Backoff exponent
  exponent_t exponent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_q <= '0;
    end else if (result_valid_i) begin
      if (result_i.collision) begin
        if (exponent_q < cfg_i.disc_max_exponent) begin
          exponent_q <= exponent_q + 1'b1;
        end else begin
          exponent_q <= cfg_i.disc_max_exponent;
        end
      end else if (exponent_q != '0) begin
        exponent_q <= exponent_q - 1'b1;
      end
    end
  end

  // Random range and window length
  // Both are rebuilt every cycle from the exponent and the configuration, so
  // a request is only raised two cycles after discovery was enabled or the
  // exponent last moved.
  logic [SHIFTED_W-1:0] shifted;
  logic [ DUR_TQ_W-1:0] random_range_q;
  logic [    SUM_W-1:0] fixed_length_q;
  logic [    SUM_W-1:0] length_sum;
  logic [ DUR_TQ_W-1:0] length;

  assign shifted = SHIFTED_W'(cfg_i.disc_random_base_tq) << exponent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      random_range_q <= '0;
      fixed_length_q <= '0;
    end else begin
      if (shifted[SHIFTED_W-1:DUR_TQ_W] != '0) begin
        random_range_q <= DURATION_MAX;
      end else begin
        random_range_q <= shifted[DUR_TQ_W-1:0];
      end
      fixed_length_q <= SUM_W'(cfg_i.disc_rtt_range_tq) + SUM_W'(cfg_i.disc_req_length_tq);
    end
  end

  assign length_sum = fixed_length_q + SUM_W'(random_range_q);
  assign length = (length_sum > SUM_W'(DURATION_MAX)) ? DURATION_MAX : length_sum[DUR_TQ_W-1:0];

  // Request sequence
  disc_state_e                state_q;
  tq_t                        due_tq_q;
  logic        [SETTLE_W-1:0] settle_q;
  logic                       enabled;
  logic                       due;
  logic                       raise;
  logic                       accept;
  logic        [DUR_TQ_W-1:0] length_q;

  assign enabled = start_i && cfg_i.sched_enable && cfg_i.discovery_enable;
  assign due     = !time_before(now_i, tq_to_time(due_tq_q));
  assign raise   = state_q == DISC_IDLE && enabled && due && settle_q == '0 && !hold_i;
  assign accept  = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SETTLE_W'(SETTLE_CYCLES);
    end else if (!enabled || result_valid_i) begin
      settle_q <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= DISC_IDLE;
      due_tq_q <= '0;
      length_q <= '0;
    end else begin
      case (state_q)
        DISC_IDLE: begin
          // A disabled timer keeps up with now, so a window is asked for as
          // soon as discovery is enabled
          if (!enabled) begin
            due_tq_q <= now_i.tq;
          end
          if (raise) begin
            state_q  <= DISC_REQUEST;
            length_q <= length;
          end
        end
        DISC_REQUEST: begin
          if (accept) begin
            state_q  <= DISC_WAIT;
            due_tq_q <= now_i.tq + cfg_i.disc_period_tq;
          end
        end
        DISC_WAIT: begin
          if (result_valid_i) begin
            state_q <= DISC_IDLE;
          end
        end
        default: begin
          state_q <= DISC_IDLE;
        end
      endcase
    end
  end

  assign req_valid_o     = state_q == DISC_REQUEST;
  assign req_o.length_tq = length_q;

  // Placed windows, newest first
  logic              [NUM_WINDOWS-1:0] window_known_q;
  discovery_window_t [NUM_WINDOWS-1:0] windows_q;
  logic              [NUM_WINDOWS-1:0] arrival_inside;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_known_q <= '0;
    end else if (window_valid_i) begin
      window_known_q <= {window_known_q[NUM_WINDOWS-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_valid_i) begin
      windows_q <= {windows_q[NUM_WINDOWS-2:0], window_i};
    end
  end

  // The open time is inside the window and the close time is not
  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      arrival_inside[w] = window_known_q[w] && !time_before(arrival_i, windows_q[w].open_time) &&
        time_before(arrival_i, windows_q[w].close_time);
    end
  end

  assign in_window_o = |arrival_inside;

  // Collision pulse
  logic collision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collision_q <= 1'b0;
    end else begin
      collision_q <= result_valid_i && result_i.collision;
    end
  end

  assign random_range_o = random_range_q;
  assign exponent_o     = exponent_q;
  assign collision_o    = collision_q;

  // Only a collision moves the backoff, activity alone does not
  logic unused_result;
  logic unused_cfg;

  assign unused_result = result_i.any_burst;
  assign unused_cfg    = ^cfg_i;

  // Assertions
  `MO_ASSERT_KNOWN(req_ready_known_a, req_ready_i)
  `MO_ASSERT_KNOWN(window_valid_known_a, window_valid_i)
  `MO_ASSERT_KNOWN(window_known_a, window_i, window_valid_i)
  `MO_ASSERT_KNOWN(result_valid_known_a, result_valid_i)
  `MO_ASSERT_KNOWN(result_known_a, result_i, result_valid_i)
  `MO_ASSERT_HANDSHAKE(req_handshake_a, req_valid_o, req_ready_i, req_o)
  `MO_ASSERT(window_after_request_a, window_valid_i |-> state_q == DISC_WAIT)
  `MO_ASSERT(result_after_request_a, result_valid_i |-> state_q == DISC_WAIT)
  `MO_ASSERT(raise_without_hold_a, raise |-> !hold_i && state_q == DISC_IDLE)
  `MO_COVER(exponent_at_max_c,
            result_valid_i && result_i.collision && exponent_q == cfg_i.disc_max_exponent)
  `MO_COVER(exponent_at_zero_c, result_valid_i && !result_i.collision && exponent_q == '0)
  `MO_COVER(held_by_register_c, state_q == DISC_IDLE && enabled && due && hold_i)

endmodule
