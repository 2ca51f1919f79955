// Values the enable checks compute for the running scheduler.
// While run_i is held we divide 2^32 by the coding multiplier and 2^16 - 1 by
// the block reciprocal one quotient bit a cycle, and add the cycle period until
// it covers the release lead. Dropping run_i starts all three again from the
// registers, and done_o holds once every result is final.
module mo_registers_derive
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        run_i,
  input  cfg_t        cfg_i,
  output logic        done_o,
  output logic [31:0] trim_bytes_per_tq_o,
  output logic [ 8:0] release_periods_o,
  output logic [15:0] ofdma_block_bytes_o
);

  `include "mo_assert.svh"

  localparam int unsigned MULT_W = $bits(cfg_i.coding_mult);
  localparam int unsigned TRIM_W = $bits(trim_bytes_per_tq_o);
  localparam int unsigned TRIM_QUOTIENT_W = TRIM_W + 1;
  localparam int unsigned TRIM_BIT_W = $clog2(TRIM_QUOTIENT_W + 1);
  localparam int unsigned RECIP_W = $bits(cfg_i.ofdma_block_recip);
  localparam int unsigned BLOCK_BYTES_W = $bits(ofdma_block_bytes_o);
  localparam int unsigned BLOCK_BYTES_BIT_W = $clog2(BLOCK_BYTES_W + 1);
  localparam int unsigned PERIOD_FRAC_W = 8;
  localparam int unsigned LEAD_W = $bits(cfg_i.release_lead_tq) + PERIOD_FRAC_W;
  localparam int unsigned SUM_W = LEAD_W + 1;
  localparam int unsigned PERIODS_W = $bits(release_periods_o);
  localparam logic [PERIODS_W-1:0] MAX_PERIODS = PERIODS_W'(256);

  // Trim: 2^32 / coding_mult, dividend bit 32 first
  logic [           MULT_W:0] trim_remainder_q;
  logic [           MULT_W:0] trim_shifted;
  logic [TRIM_QUOTIENT_W-1:0] trim_quotient_q;
  logic [     TRIM_BIT_W-1:0] trim_bits_q;
  logic                       trim_done;

  // Block bytes: (2^16 - 1) / ofdma_block_recip
  logic                       block_done;

  // Release periods: whole periods until the lead is covered
  logic [         LEAD_W-1:0] lead;
  logic [          SUM_W-1:0] period_sum_q;
  logic [      PERIODS_W-1:0] periods_q;
  logic                       periods_done;

  assign trim_done = trim_bits_q == '0;
  assign trim_shifted = {trim_remainder_q[MULT_W-1:0], trim_bits_q == TRIM_BIT_W'(TRIM_QUOTIENT_W)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_remainder_q <= '0;
      trim_quotient_q  <= '0;
      trim_bits_q      <= '0;
    end else if (!run_i) begin
      trim_remainder_q <= '0;
      trim_quotient_q  <= '0;
      trim_bits_q      <= TRIM_BIT_W'(TRIM_QUOTIENT_W);
    end else if (!trim_done) begin
      trim_bits_q <= trim_bits_q - 1'b1;
      if (trim_shifted >= {1'b0, cfg_i.coding_mult}) begin
        trim_remainder_q <= trim_shifted - {1'b0, cfg_i.coding_mult};
        trim_quotient_q  <= {trim_quotient_q[TRIM_QUOTIENT_W-2:0], 1'b1};
      end else begin
        trim_remainder_q <= trim_shifted;
        trim_quotient_q  <= {trim_quotient_q[TRIM_QUOTIENT_W-2:0], 1'b0};
      end
    end
  end

  // A multiplier of 1 gives 2^32, which saturates
  assign trim_bytes_per_tq_o = trim_quotient_q[TRIM_W] ? '1 : trim_quotient_q[TRIM_W-1:0];

  if (VARIANT == VARIANT_OFDMA) begin : g_block
    logic [            RECIP_W:0] block_remainder_q;
    logic [            RECIP_W:0] block_shifted;
    logic [    BLOCK_BYTES_W-1:0] block_quotient_q;
    logic [BLOCK_BYTES_BIT_W-1:0] block_bits_q;

    assign block_done    = block_bits_q == '0;
    assign block_shifted = {block_remainder_q[RECIP_W-1:0], 1'b1};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_remainder_q <= '0;
        block_quotient_q  <= '0;
        block_bits_q      <= '0;
      end else if (!run_i) begin
        block_remainder_q <= '0;
        block_quotient_q  <= '0;
        block_bits_q      <= BLOCK_BYTES_BIT_W'(BLOCK_BYTES_W);
      end else if (!block_done) begin
        block_bits_q <= block_bits_q - 1'b1;
        if (block_shifted >= {1'b0, cfg_i.ofdma_block_recip}) begin
          block_remainder_q <= block_shifted - {1'b0, cfg_i.ofdma_block_recip};
          block_quotient_q  <= {block_quotient_q[BLOCK_BYTES_W-2:0], 1'b1};
        end else begin
          block_remainder_q <= block_shifted;
          block_quotient_q  <= {block_quotient_q[BLOCK_BYTES_W-2:0], 1'b0};
        end
      end
    end

    assign ofdma_block_bytes_o = block_quotient_q;

    logic unused_remainder;
    assign unused_remainder = ^{block_shifted[RECIP_W], block_remainder_q[RECIP_W]};
  end else begin : g_no_block
    assign block_done          = 1'b1;
    assign ofdma_block_bytes_o = '0;
  end

  // The count stops at 256, which a legal period and lead never exceed, so
  // an illegal period cannot keep the enable waiting.
  assign lead         = {cfg_i.release_lead_tq, PERIOD_FRAC_W'(0)};
  assign periods_done = period_sum_q >= SUM_W'(lead) || periods_q == MAX_PERIODS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_sum_q <= '0;
      periods_q    <= '0;
    end else if (!run_i) begin
      period_sum_q <= '0;
      periods_q    <= '0;
    end else if (!periods_done) begin
      period_sum_q <= period_sum_q + SUM_W'(cfg_i.cycle_period);
      periods_q    <= periods_q + 1'b1;
    end
  end

  assign release_periods_o = periods_q;
  assign done_o = run_i && trim_done && block_done && periods_done;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, trim_remainder_q[MULT_W]};

  // Assertions
  `MO_ASSERT(periods_in_range_a, periods_q <= MAX_PERIODS)
  `MO_ASSERT(results_held_a, done_o && $past(done_o) |-> $stable
                             ({trim_bytes_per_tq_o, release_periods_o, ofdma_block_bytes_o}))

  `MO_COVER(trim_saturated_c, done_o && trim_quotient_q[TRIM_W])
  `MO_COVER(periods_at_limit_c, done_o && periods_q == MAX_PERIODS)

endmodule
