// Random and corner refills for mo_dba_refill_contract, so its SVA runs in Verilator
module mo_dba_refill_contract_tb;
  import mo_pkg::*;
  import mo_dba_pkg::*;

  localparam int unsigned CYCLES = 1_000_000;

  logic                       clk;
  logic                       rst_n;
  refill_time_t               elapsed;
  logic         [ RATE_W-1:0] rate;
  tokens_t                    tokens;
  logic         [TOKEN_W-1:0] depth;
  bytes_t                     refund;
  logic                       fill;
  tokens_t                    refilled;

  mo_dba_refill_contract u_props (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .elapsed_i(elapsed),
    .rate_i   (rate),
    .tokens_i (tokens),
    .depth_i  (depth),
    .refund_i (refund),
    .fill_i   (fill),
    .tokens_o (refilled)
  );

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Each input is zero, all ones or random, so the carries between the
  // partial products and the clamp at the depth are both reached
  function automatic logic [31:0] pick(int unsigned width);
    logic [31:0] value;
    value = chance(10) ? '0 : (chance(10) ? '1 : $urandom());
    return value & ((33'd1 << width) - 1);
  endfunction

  int unsigned clamped;
  int unsigned exact_sums;

  always_ff @(posedge clk) begin
    elapsed <= refill_time_t'(pick(REFILL_TIME_W));
    rate    <= RATE_W'(pick(RATE_W));
    depth   <= TOKEN_W'(pick(TOKEN_W));
    refund  <= bytes_t'(chance(50) ? '0 : pick(BYTES_W));
    fill    <= chance(5);
    tokens  <= {TOKEN_W'(pick(TOKEN_W)), RATE_FRAC_W'(pick(RATE_FRAC_W))};
  end

  always @(posedge clk) begin
    if (rst_n && u_props.loaded_q && !u_props.fill_q) begin
      if (u_props.exact_sum > u_props.exact_depth) begin
        clamped++;
      end else begin
        exact_sums++;
      end
    end
  end

  initial begin
    clamped    = 0;
    exact_sums = 0;
    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (clamped == 0 || exact_sums == 0) begin
      $display("FAIL dba_refill: %0d clamped and %0d exact refills", clamped, exact_sums);
    end else begin
      $display("PASS dba_refill: %0d clamped and %0d exact refills", clamped, exact_sums);
    end
    $finish;
  end

endmodule
