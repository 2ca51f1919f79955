// Random requests for mo_registers_derive_order, so its SVA runs in Verilator
module mo_registers_derive_order_tb;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned RUNS = 4_000;

  logic                    clk;
  logic                    rst_n;
  logic                    request;
  logic                    tables_ready;
  logic                    restart;
  logic       [QLEN_W-1:0] min_grant_bytes;
  logic       [  TQ_W-1:0] watchdog_timeout;
  logic                    free;
  sla_entry_t              sla;
  llid_entry_t             llid;
  logic       [      23:0] cycle_period;
  logic       [      17:0] coding_mult;
  logic       [      19:0] release_lead;
  logic       [      15:0] block_recip;

  mo_registers_derive_order u_props (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .request_i         (request),
    .tables_ready_i    (tables_ready),
    .restart_i         (restart),
    .min_grant_bytes_i (min_grant_bytes),
    .watchdog_timeout_i(watchdog_timeout),
    .free_i            (free),
    .sla_i             (sla),
    .llid_i            (llid),
    .cycle_period_i    (cycle_period),
    .coding_mult_i     (coding_mult),
    .release_lead_i    (release_lead),
    .block_recip_i     (block_recip)
  );

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Walk interruptions and table data, every cycle
  always_ff @(posedge clk) begin
    restart <= chance(1) && chance(20);
    free    <= chance(95);
    sla     <= sla_entry_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    llid    <= llid_entry_t'({$urandom(), $urandom()});
    if (chance(1) && chance(10)) min_grant_bytes <= QLEN_W'($urandom());
  end

  // Cycles from the request to each done, and the smallest margin
  int unsigned walks_done;
  int unsigned derives_done;
  int unsigned shortest_walk;
  int unsigned longest_derive;
  int unsigned held;
  logic        walk_seen;
  logic        derive_seen;

  always @(posedge clk) begin
    if (rst_n && u_props.run_q) begin
      held++;
      if (u_props.derive_done && !derive_seen) begin
        derive_seen = 1'b1;
        derives_done++;
        if (held > longest_derive) longest_derive = held;
      end
      if (u_props.check_done && !walk_seen) begin
        walk_seen = 1'b1;
        walks_done++;
        if (held < shortest_walk) shortest_walk = held;
      end
    end else begin
      held = 0;
      walk_seen = 1'b0;
      derive_seen = 1'b0;
    end
  end

  initial begin
    walks_done = 0;
    derives_done = 0;
    longest_derive = 0;
    shortest_walk = '1;
    held = 0;
    walk_seen = 1'b0;
    derive_seen = 1'b0;
    request = 1'b0;
    tables_ready = 1'b0;
    min_grant_bytes = '0;
    watchdog_timeout = '0;
    cycle_period = 24'd1;
    coding_mult = 18'd1;
    release_lead = '0;
    block_recip = 16'd1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int run = 0; run < RUNS; run++) begin
      // Fields change only with the request down, as a checked field does
      // in mo_registers
      request <= 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      cycle_period <= chance(30) ? 24'($urandom_range(255, 1)) : 24'($urandom());
      coding_mult  <= chance(10) ? 18'd1 : 18'($urandom_range(18'h3FFFF, 1));
      release_lead <= 20'($urandom());
      block_recip  <= chance(10) ? 16'd1 : 16'($urandom_range(16'hFFFF, 1));
      @(posedge clk);
      request      <= 1'b1;
      tables_ready <= chance(90);
      for (int cycle = $urandom_range(400, 20); cycle > 0; cycle--) begin
        @(posedge clk);
        if (!tables_ready) tables_ready <= chance(5);
      end
    end
    request <= 1'b0;
    repeat (4) @(posedge clk);
    if (walks_done == 0 || derives_done == 0 || longest_derive < 250) begin
      $display("FAIL registers_derive: %0d walks and %0d derives done, derive at most %0d cycles, walk at least %0d",
               walks_done, derives_done, longest_derive, shortest_walk);
    end else begin
      $display("PASS registers_derive: %0d walks and %0d derives done, derive at most %0d cycles, walk at least %0d",
               walks_done, derives_done, longest_derive, shortest_walk);
    end
    $finish;
  end

endmodule
