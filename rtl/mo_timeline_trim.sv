// Trims a dynamic grant to the room left before a block of reservations.
// The room in TQ less the burst overheads times floor(2^32 / coding_mult) gives
// the wire bytes that surely fit, and the grant keeps the larger of that less
// the REPORT and the minimum grant, which the caller has checked fits. Bytes
// come off queue 7 first, and the trimmed length goes through the same
// bytes-to-TQ multiply as every other burst. The request is held steady by the
// caller until done_o.
module mo_timeline_trim
  import mo_pkg::*;
  import mo_reg_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  cfg_t                  cfg_i,
  input  logic                  start_i,
  input  time_t                 arrival_i,
  input  time_t                 block_start_i,
  input  qlens_t                lengths_i,
  input  qmask_t                bitmap_i,
  input  bytes_t                total_bytes_i,
  output logic                  busy_o,
  output logic                  done_o,
  output qlens_t                lengths_o,
  output qmask_t                bitmap_o,
  output bytes_t                granted_o,
  output bytes_t                refund_o,
  output logic   [DUR_TQ_W-1:0] length_tq_o
);

  `include "mo_assert.svh"

  localparam int unsigned STEPS = 5;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned WIRE_W = TQ_W + 1;
  localparam int unsigned OVERHEAD_W = 10;
  localparam logic [HALF_W-1:0] PAYLOAD_MAX = '1;

  logic [STEPS-1:0] step_q;
  logic             length_busy_q;
  logic             length_valid;

  assign busy_o = start_i || (step_q != '0) || length_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      length_busy_q <= 1'b0;
    end else begin
      step_q <= {step_q[STEPS-2:0], start_i};
      if (step_q[STEPS-1]) begin
        length_busy_q <= 1'b1;
      end else if (length_valid) begin
        length_busy_q <= 1'b0;
      end
    end
  end

  // Room in TQ, then the payload TQ after guard and overheads
  logic [      TQ_W-1:0] room_q;
  logic [    HALF_W-1:0] payload_q;
  logic [OVERHEAD_W-1:0] overhead_q;
  logic [      TQ_W+1:0] payload_wide;

  assign payload_wide = {2'b00, room_q} - (TQ_W + 2)'(cfg_i.guard_tq) - (TQ_W + 2)'(overhead_q);

  // Queue prefix sums, in two steps
  localparam int unsigned PAIRS = NUM_QUEUES / 2 - 1;

  bytes_t [     PAIRS-1:0] pair_q;
  bytes_t [NUM_QUEUES-1:0] prefix_q;

  // Bytes that fit, the grant and the lengths it keeps
  logic   [    HALF_W-1:0] low_q;
  logic   [  2*HALF_W-1:0] high_q;
  logic   [    WIRE_W-1:0] wire_q;
  bytes_t                  granted_q;
  logic   [    WIRE_W-1:0] floor_wire;
  logic   [  2*HALF_W-1:0] low_product;

  logic                    unused_low;

  assign low_product = payload_q * cfg_i.trim_bytes_per_tq[HALF_W-1:0];
  assign unused_low  = ^low_product[HALF_W-1:0];

  assign floor_wire  = WIRE_W'(cfg_i.min_grant_bytes) + WIRE_W'(REPORT_WIRE_BYTES);

  qlens_t lengths_q;
  qmask_t bitmap_q;
  bytes_t refund_q;

  always_ff @(posedge clk_i) begin
    overhead_q <= OVERHEAD_W'(cfg_i.laser_on_tq) + OVERHEAD_W'(cfg_i.sync_tq) +
                  OVERHEAD_W'(cfg_i.laser_off_tq);

    if (start_i) begin
      room_q <= time_sub(block_start_i, arrival_i).tq;
      for (int pair = 0; pair < PAIRS; pair++) begin
        pair_q[pair] <= BYTES_W'(lengths_i[2*pair]) + BYTES_W'(lengths_i[2*pair+1]);
      end
    end

    if (step_q[0]) begin
      if (payload_wide[TQ_W+1]) begin
        payload_q <= '0;
      end else if (payload_wide > (TQ_W + 2)'(PAYLOAD_MAX)) begin
        payload_q <= PAYLOAD_MAX;
      end else begin
        payload_q <= HALF_W'(payload_wide);
      end
      prefix_q[0] <= '0;
      prefix_q[1] <= BYTES_W'(lengths_i[0]);
      prefix_q[2] <= pair_q[0];
      prefix_q[3] <= pair_q[0] + BYTES_W'(lengths_i[2]);
      prefix_q[4] <= pair_q[0] + pair_q[1];
      prefix_q[5] <= pair_q[0] + pair_q[1] + BYTES_W'(lengths_i[4]);
      prefix_q[6] <= pair_q[0] + pair_q[1] + pair_q[2];
      prefix_q[7] <= pair_q[0] + pair_q[1] + pair_q[2] + BYTES_W'(lengths_i[6]);
    end

    if (step_q[1]) begin
      low_q  <= low_product[2*HALF_W-1:HALF_W];
      high_q <= payload_q * cfg_i.trim_bytes_per_tq[2*HALF_W-1:HALF_W];
    end

    if (step_q[2]) begin
      wire_q <= WIRE_W'(high_q) + WIRE_W'(low_q);
    end

    // The minimum grant fits whenever we get here, and it may be a few bytes
    // above what the floored bytes per TQ promises
    if (step_q[3]) begin
      if (wire_q < floor_wire) begin
        granted_q <= BYTES_W'(cfg_i.min_grant_bytes);
      end else begin
        granted_q <= BYTES_W'(wire_q - WIRE_W'(REPORT_WIRE_BYTES));
      end
    end

    // Queue 0 keeps the most, so bytes come off queue 7 first
    if (step_q[4]) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (granted_q <= prefix_q[queue]) begin
          lengths_q[queue] <= '0;
        end else if (granted_q - prefix_q[queue] >= BYTES_W'(lengths_i[queue])) begin
          lengths_q[queue] <= lengths_i[queue];
        end else begin
          lengths_q[queue] <= QLEN_W'(granted_q - prefix_q[queue]);
        end
      end
      refund_q <= total_bytes_i - granted_q;
    end
  end

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      bitmap_q[queue] = bitmap_i[queue] && lengths_q[queue] != '0;
    end
  end

  // Trimmed burst length
  logic [DUR_TQ_W-1:0] length_tq;
  logic                length_tag;
  logic                unused_length_tag;

  mo_timeline_length u_length (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .valid_i    (step_q[STEPS-1]),
    .bytes_i    (granted_q),
    .tag_i      (1'b0),
    .valid_o    (length_valid),
    .length_tq_o(length_tq),
    .tag_o      (length_tag)
  );

  assign unused_length_tag = length_tag;

  // The length pipeline runs on every cycle, so its result is kept here
  logic [DUR_TQ_W-1:0] length_held_q;

  always_ff @(posedge clk_i) begin
    if (length_valid) begin
      length_held_q <= length_tq;
    end
  end

  assign done_o      = length_valid;
  assign lengths_o   = lengths_q;
  assign bitmap_o    = bitmap_q;
  assign granted_o   = granted_q;
  assign refund_o    = refund_q;
  assign length_tq_o = length_valid ? length_tq : length_held_q;

  `MO_ASSERT_KNOWN(start_known_a, start_i)
  `MO_ASSERT(start_when_idle_a, start_i |-> (step_q == '0) && !length_busy_q)
  `MO_ASSERT(request_steady_a, busy_o && !start_i |-> $stable(lengths_i) && $stable(total_bytes_i))
  `MO_ASSERT(trim_below_total_a, done_o |-> granted_q < total_bytes_i)
  `MO_ASSERT(trim_fits_room_a, done_o |-> 32'(length_tq) + 32'(cfg_i.guard_tq) <= room_q)

endmodule
