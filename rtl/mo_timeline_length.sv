// Burst length in whole TQ for a byte count, one value a cycle, three stages
module mo_timeline_length
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned TAG_WIDTH = 1
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  cfg_t                   cfg_i,
  input  logic                   valid_i,
  input  bytes_t                 bytes_i,
  input  logic   [TAG_WIDTH-1:0] tag_i,
  output logic                   valid_o,
  output logic   [ DUR_TQ_W-1:0] length_tq_o,
  output logic   [TAG_WIDTH-1:0] tag_o
);

  `include "mo_assert.svh"

  localparam int unsigned WIRE_W = BYTES_W + 1;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned WIRE_HIGH_W = WIRE_W - HALF_W;
  localparam int unsigned MULT_W = $bits(cfg_i.coding_mult);
  localparam int unsigned MULT_HIGH_W = MULT_W - HALF_W;
  localparam int unsigned LOW_W = 2 * HALF_W;
  localparam int unsigned CARRY_W = LOW_W - HALF_W + 1;
  localparam int unsigned CROSS_A_W = HALF_W + MULT_HIGH_W;
  localparam int unsigned CROSS_B_W = WIRE_HIGH_W + HALF_W;
  localparam int unsigned HIGH_W = WIRE_HIGH_W + MULT_HIGH_W;
  localparam int unsigned MIDDLE_W = HIGH_W + HALF_W + 1;
  localparam int unsigned SUM_W = MIDDLE_W + 2;
  localparam int unsigned OVERHEAD_W = 10;
  localparam logic [DUR_TQ_W-1:0] LENGTH_MAX = '1;

  logic [           2:0] valid_q;
  logic [OVERHEAD_W-1:0] overhead_q;
  logic [    WIRE_W-1:0] wire_bytes;

  assign wire_bytes = WIRE_W'(bytes_i) + WIRE_W'(REPORT_WIRE_BYTES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      overhead_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      overhead_q <= OVERHEAD_W'(cfg_i.laser_on_tq) + OVERHEAD_W'(cfg_i.sync_tq) +
                    OVERHEAD_W'(cfg_i.laser_off_tq);
    end
  end

  // Partial products
  // The low product is rounded up at bit 16, so the sum of the upper pieces
  // is the ceiling of the whole product over 2^16.
  logic [    LOW_W-1:0] low_q;
  logic [CROSS_A_W-1:0] cross_a_q;
  logic [CROSS_B_W-1:0] cross_b_q;
  logic [   HIGH_W-1:0] high_q;
  logic [TAG_WIDTH-1:0] tag_1_q;
  logic [  CARRY_W-1:0] carry_q;
  logic [ MIDDLE_W-1:0] middle_q;
  logic [TAG_WIDTH-1:0] tag_2_q;
  logic [ DUR_TQ_W-1:0] length_q;
  logic [TAG_WIDTH-1:0] tag_3_q;
  logic [    SUM_W-1:0] sum;

  assign sum = SUM_W'(middle_q) + SUM_W'(carry_q) + SUM_W'(overhead_q);

  always_ff @(posedge clk_i) begin
    low_q     <= wire_bytes[HALF_W-1:0] * cfg_i.coding_mult[HALF_W-1:0];
    cross_a_q <= wire_bytes[HALF_W-1:0] * cfg_i.coding_mult[MULT_W-1:HALF_W];
    cross_b_q <= wire_bytes[WIRE_W-1:HALF_W] * cfg_i.coding_mult[HALF_W-1:0];
    high_q    <= wire_bytes[WIRE_W-1:HALF_W] * cfg_i.coding_mult[MULT_W-1:HALF_W];
    tag_1_q   <= tag_i;

    carry_q   <= CARRY_W'(low_q[LOW_W-1:HALF_W]) + CARRY_W'(low_q[HALF_W-1:0] != '0);
    middle_q  <= MIDDLE_W'(cross_a_q) + MIDDLE_W'(cross_b_q) + (MIDDLE_W'(high_q) << HALF_W);
    tag_2_q   <= tag_1_q;

    // Held at the largest length rather than wrapped
    if (sum > SUM_W'(LENGTH_MAX)) begin
      length_q <= LENGTH_MAX;
    end else begin
      length_q <= DUR_TQ_W'(sum);
    end
    tag_3_q <= tag_2_q;
  end

  assign valid_o     = valid_q[2];
  assign length_tq_o = length_q;
  assign tag_o       = tag_3_q;

  // Only the coding multiplier and overheads are read here
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  `MO_ASSERT_KNOWN(valid_known_a, valid_i)
  `MO_ASSERT_KNOWN(bytes_known_a, bytes_i, valid_i)

endmodule
