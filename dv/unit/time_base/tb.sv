// Unit test of mo_time_base: MPCP clock, time load rule and cycle boundaries
module tb_time_base;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;
  localparam logic [23:0] PERIOD_125US = 24'h1E_8480;
  localparam logic [23:0] PERIOD_ODD = 24'h00_13A7;
  localparam logic [23:0] PERIOD_ODD_LONG = 24'h04_D29B;
  localparam logic [23:0] PERIOD_ONE_TQ = 24'h00_0100;

  logic  clk = 1'b0;
  logic  rst_n;
  cfg_t  cfg;
  logic  time_load;
  tq_t   time_load_value;
  time_t now;
  logic  cycle_boundary;
  logic [TQ_W+7:0] last_boundary;

  always #5 clk = ~clk;

  mo_time_base u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .time_load_i      (time_load),
    .time_load_value_i(time_load_value),
    .now_o            (now),
    .cycle_boundary_o (cycle_boundary),
    .last_boundary_o  (last_boundary)
  );

  string name;
  longint unsigned cycles;

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Reference model
  // The boundary check uses k x period directly rather than an accumulator:
  // pulse k must fall in the cycle n with |n - k x P| < 1, P = period x 5.
  bit model_running;
  bit origin_next;
  time_t model_now;
  longint unsigned origin_cycle;
  longint unsigned boundaries;
  longint unsigned period_fixed;
  longint unsigned loads_taken;
  longint unsigned loads_ignored;
  longint unsigned total_boundaries;
  longint unsigned checked_boundaries;
  longint signed worst_error;
  longint unsigned origin_exact;
  longint unsigned exact_checked;

  function automatic time_t step(time_t value);
    time_t result;
    if (value.phase == 3'd4) begin
      result.tq = value.tq + 1;
      result.phase = '0;
    end else begin
      result.tq = value.tq;
      result.phase = value.phase + 1'b1;
    end
    return result;
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (!rst_n) begin
      if (cycle_boundary !== 1'b0) fail("boundary pulse in reset");
      model_running = 1'b1;
      origin_next = 1'b1;
      model_now = '0;
    end else if (model_running) begin
      longint unsigned n;
      longint signed   error;
      if (origin_next) begin
        origin_cycle = cycles;
        origin_exact = longint'(model_now.tq) * 256;
        boundaries   = 0;
        period_fixed = 64'(cfg.cycle_period) * 5;
        origin_next  = 1'b0;
      end
      if (now !== model_now) begin
        fail($sformatf(
             "now %0d.%0d, expected %0d.%0d", now.tq, now.phase, model_now.tq, model_now.phase));
      end

      // Boundaries
      n = cycles - origin_cycle;
      if (cycle_boundary) begin
        boundaries++;
        total_boundaries++;
        error = longint'(n * 256) - longint'(boundaries * period_fixed);
        if (error >= 256 || error <= -256) begin
          fail($sformatf(
               "boundary %0d at cycle %0d, period %0d/256 cycles", boundaries, n, period_fixed));
        end
        if (error < 0) error = -error;
        if (error > worst_error) worst_error = error;
        checked_boundaries++;

        // Exact time of the boundary, origin + k x period in TQ with 8
        // fraction bits, and the pulse in its cycle
        if (longint'(last_boundary) !=
            (origin_exact + boundaries * longint'(cfg.cycle_period)) % (64'd1 << 40)) begin
          fail($sformatf("last boundary %0h, expected origin %0h + %0d periods", last_boundary,
                         origin_exact, boundaries));
        end
        if (now.tq != last_boundary[TQ_W+7:8] ||
            longint'(now.phase) != (longint'(last_boundary[7:0]) * 5) / 256) begin
          fail("boundary pulse not in the cycle of its exact time");
        end
        exact_checked++;
      end else if (n * 256 >= (boundaries + 1) * period_fixed + 256) begin
        fail($sformatf("boundary %0d missing at cycle %0d", boundaries + 1, n));
      end

      // Next now
      if (time_load === 1'b1 && !cfg.sched_enable) begin
        model_now.tq = time_load_value;
        model_now.phase = '0;
        origin_next = 1'b1;
        loads_taken++;
      end else begin
        if (time_load === 1'b1) loads_ignored++;
        model_now = step(model_now);
      end
    end
  end

  // Stimulus
  task automatic run(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic load(tq_t value);
    time_load = 1'b1;
    time_load_value = value;
    @(posedge clk);
    #1;
    time_load = 1'b0;
    time_load_value = tq_t'(random_word());
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    run(3);
    rst_n = 1'b1;
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "time_base";
    cfg = '0;
    cfg.cycle_period = PERIOD_125US;
    time_load = 1'b0;
    time_load_value = '0;
    rst_n = 1'b1;
    #1;
    reset_dut();

    // 125 us periods from reset
    run(20 * 39063 + 5);
    if (total_boundaries != 20) fail($sformatf("%0d boundaries in 20 periods", total_boundaries));

    // Loads while enabled are ignored, also across a period change
    cfg.sched_enable = 1'b1;
    for (int i = 0; i < 50; i++) begin
      load(tq_t'(random_word()));
      run(random_range(20));
    end
    if (loads_taken != 0) fail("a load was taken while enabled");

    // Loads while disabled, one near the TQ wrap, odd period
    cfg.sched_enable = 1'b0;
    cfg.cycle_period = PERIOD_ODD;
    load(32'hFFFF_FFF0);
    run(3000 * 99);
    for (int i = 0; i < 40; i++) begin
      cfg.sched_enable = 1'(random_range(1));
      load(tq_t'(random_word()));
      run(random_range(400));
    end

    // Long odd period with the scheduler running
    cfg.sched_enable = 1'b0;
    cfg.cycle_period = PERIOD_ODD_LONG;
    load(32'h8000_0000);
    cfg.sched_enable = 1'b1;
    run(300 * 6174);

    // Shortest whole-TQ period, then a reset in the middle of it
    cfg.sched_enable = 1'b0;
    cfg.cycle_period = PERIOD_ONE_TQ;
    load(32'h0000_1234);
    run(5000);

    // Loads that land on a due boundary restart the count without a pulse
    for (int i = 0; i < 30; i++) begin
      load(tq_t'(random_word()));
      run(random_range(9));
    end
    run(100);
    reset_dut();
    cfg.cycle_period = PERIOD_125US;
    run(3 * 39063);

    if (loads_taken < 10 || loads_ignored < 50) fail("too few loads exercised");
    if (exact_checked == 0) fail("no exact boundary time checked");
    $display(
      "time_base: %0d boundaries checked, worst error %0d/256 cycle, %0d exact times, %0d loads taken, %0d ignored",
      checked_boundaries, worst_error, exact_checked, loads_taken, loads_ignored);
    $display("PASS %s", name);
    $finish;
  end

endmodule
