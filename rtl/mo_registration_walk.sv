// Registration watchdog: the timer table and the walk that checks it.
// The table holds, per LLID, the time of its last accepted MPCPDU or of its
// REGISTER going out. The walk visits one LLID every four cycles (read the
// word, take the time since, compare with the timeout, request) and asks the
// arbiter to deregister an LLID whose timeout has run out.
module mo_registration_walk
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  tq_t                   now_i,
  input  tq_t                   watchdog_timeout_i,
  input  tq_t                   ack_timeout_i,
  // reset walk over the table
  input  logic                  init_done_i,
  input  llid_t                 init_llid_i,
  // LLIDs the watchdog and the ACK timeout apply to
  input  logic  [NUM_LLIDS-1:0] active_i,
  input  logic  [NUM_LLIDS-1:0] awaiting_ack_i,
  // arbiter writes
  input  logic                  time_write_i,
  input  logic                  llid_write_i,
  input  llid_t                 write_llid_i,
  // request to deregister
  output logic                  valid_o,
  output llid_t                 llid_o,
  output logic                  watchdog_o,
  output logic                  ack_timeout_o,
  input  logic                  taken_i
);

  `include "mo_assert.svh"

  typedef enum logic [1:0] {
    WALK_READ,
    WALK_ELAPSED,
    WALK_COMPARE,
    WALK_REQUEST
  } walk_step_e;

  logic [MAX_LLIDS-1:0] active_wide;
  logic [MAX_LLIDS-1:0] awaiting_wide;

  always_comb begin
    active_wide = '0;
    awaiting_wide = '0;
    active_wide[NUM_LLIDS-1:0] = active_i;
    awaiting_wide[NUM_LLIDS-1:0] = awaiting_ack_i;
  end

  // Walk steps
  // A write to the LLID after its read makes the result stale, so a REPORT
  // that lands between the read and the request keeps its LLID.
  walk_step_e step_q;
  llid_t      llid_q;
  logic       read;
  logic       stale_q;
  logic       watchdog_q;
  logic       ack_q;
  logic       watchdog_expired_q;
  logic       ack_expired_q;
  logic       expired;
  tq_t        elapsed_q;
  tq_t        time_rdata;

  assign read    = init_done_i && step_q == WALK_READ && !time_write_i;
  assign expired = (watchdog_q && watchdog_expired_q) || (ack_q && ack_expired_q);
  assign valid_o = step_q == WALK_REQUEST && expired && !stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= WALK_READ;
      llid_q  <= '0;
      stale_q <= 1'b0;
    end else begin
      case (step_q)
        WALK_READ: begin
          if (read) begin
            step_q  <= WALK_ELAPSED;
            stale_q <= 1'b0;
          end
        end
        WALK_ELAPSED: begin
          step_q <= WALK_COMPARE;
        end
        WALK_COMPARE: begin
          step_q <= WALK_REQUEST;
        end
        default: begin
          if (!valid_o || taken_i) begin
            step_q <= WALK_READ;
            llid_q <= (llid_q == llid_t'(NUM_LLIDS - 1)) ? '0 : llid_q + 1'b1;
          end
        end
      endcase
      if (step_q != WALK_READ && llid_write_i && write_llid_i == llid_q) begin
        stale_q <= 1'b1;
      end
    end
  end

  // A timer word further back than half the clock range reads as not expired
  always_ff @(posedge clk_i) begin
    if (read) begin
      watchdog_q <= active_wide[llid_q];
      ack_q      <= awaiting_wide[llid_q];
    end
    if (step_q == WALK_ELAPSED) begin
      elapsed_q <= now_i - time_rdata;
    end
    if (step_q == WALK_COMPARE) begin
      watchdog_expired_q <= !elapsed_q[TQ_W-1] && elapsed_q >= watchdog_timeout_i;
      ack_expired_q      <= !elapsed_q[TQ_W-1] && elapsed_q >= ack_timeout_i;
    end
  end

  assign llid_o        = llid_q;
  assign watchdog_o    = watchdog_q;
  assign ack_timeout_o = ack_q;

  // Timer table
  logic  time_req;
  logic  time_we;
  llid_t time_addr;
  tq_t   time_wdata;

  always_comb begin
    time_req   = time_write_i || read;
    time_we    = time_write_i;
    time_addr  = time_write_i ? write_llid_i : llid_q;
    time_wdata = now_i;
    if (!init_done_i) begin
      time_req   = 1'b1;
      time_we    = 1'b1;
      time_addr  = init_llid_i;
      time_wdata = '0;
    end
  end

  mo_ram_sp #(
    .DEPTH(MAX_LLIDS),
    .WIDTH(TQ_W)
  ) u_timer_table (
    .clk_i  (clk_i),
    .req_i  (time_req),
    .we_i   (time_we),
    .addr_i (time_addr),
    .wdata_i(time_wdata),
    .rdata_o(time_rdata)
  );

  // Assertions
  `MO_ASSERT(one_kind_a, step_q != WALK_READ |-> !(watchdog_q && ack_q))
  `MO_ASSERT(walk_in_range_a, 32'(llid_q) < NUM_LLIDS)
  `MO_ASSERT(taken_when_valid_a, taken_i |-> valid_o)

  `MO_COVER(walk_stale_c, step_q == WALK_REQUEST && expired && stale_q)
  `MO_COVER(walk_waits_c, valid_o && !taken_i)

endmodule
