// Registration watchdog walk. It visits one LLID at a time: it reads the
// LLID's word from the LLID table whenever the arbiter leaves the port free,
// takes the time since the last accepted MPCPDU or REGISTER, compares it
// with the timeout that applies, and asks the arbiter to deregister an LLID
// whose timeout has run out.
module mo_registration_walk
  import mo_pkg::*;
  import mo_registration_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  tq_t        now_i,
  input  tq_t        watchdog_timeout_i,
  input  tq_t        ack_timeout_i,       // LLID table read, for the LLID on llid_o
  output logic       read_request_o,
  input  logic       read_grant_i,
  input  llid_word_t word_i,
  // arbiter writes
  input  logic       llid_write_i,
  input  llid_t      write_llid_i,
  // request to deregister
  output logic       valid_o,
  output llid_t      llid_o,
  output logic       watchdog_o,
  output logic       ack_timeout_o,
  input  logic       taken_i
);

  `include "mo_assert.svh"

  typedef enum logic [1:0] {
    WALK_READ,
    WALK_ELAPSED,
    WALK_COMPARE,
    WALK_REQUEST
  } walk_step_e;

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

  assign read_request_o = step_q == WALK_READ;
  assign read           = read_request_o && read_grant_i;
  assign expired        = (watchdog_q && watchdog_expired_q) || (ack_q && ack_expired_q);
  assign valid_o        = step_q == WALK_REQUEST && expired && !stale_q;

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

  // The word arrives in the cycle after the read. A time further back than
  // half the clock range reads as not expired.
  always_ff @(posedge clk_i) begin
    if (step_q == WALK_ELAPSED) begin
      watchdog_q <= word_i.state == LLID_ACTIVE;
      ack_q      <= word_i.state == LLID_REGISTERING && word_i.armed;
      elapsed_q  <= now_i - word_i.last_seen;
    end
    if (step_q == WALK_COMPARE) begin
      watchdog_expired_q <= !elapsed_q[TQ_W-1] && elapsed_q >= watchdog_timeout_i;
      ack_expired_q      <= !elapsed_q[TQ_W-1] && elapsed_q >= ack_timeout_i;
    end
  end

  logic unused_word;

  assign unused_word = ^{
    word_i.reserved,
    word_i.allocated_in,
    word_i.mac,
    word_i.pending_grants,
    word_i.epoch
  };

  assign llid_o = llid_q;
  assign watchdog_o = watchdog_q;
  assign ack_timeout_o = ack_q;

  // Assertions
  `MO_ASSERT(one_kind_a, step_q == WALK_REQUEST |-> !(watchdog_q && ack_q))
  `MO_ASSERT(walk_in_range_a, 32'(llid_q) < NUM_LLIDS)
  `MO_ASSERT(taken_when_valid_a, taken_i |-> valid_o)
  `MO_ASSERT(no_write_in_read_a, read |-> !llid_write_i)

  `MO_COVER(walk_stale_c, step_q == WALK_REQUEST && expired && stale_q)
  `MO_COVER(walk_waits_c, valid_o && !taken_i)
  `MO_COVER(read_waits_c, read_request_o && !read_grant_i)

endmodule
