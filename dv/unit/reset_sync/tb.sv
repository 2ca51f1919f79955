// Unit test of mo_reset_sync
module tb;

  `include "mo_tb_draws.svh"

  localparam int unsigned PULSES = 2000;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        rst_sync_n;

  string       name;
  int unsigned seed;
  int unsigned edges_high;
  int unsigned releases;
  int unsigned short_pulses;
  realtime     last_edge;

  always #5 clk = ~clk;

  mo_reset_sync u_dut (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(rst_sync_n)
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Reference model: edges seen with the input reset released
  always @(posedge clk) begin
    last_edge = $realtime;
    if (rst_n === 1'b1 && edges_high < 2) edges_high++;
  end

  always @(negedge rst_n) edges_high = 0;

  // Checks
  always @(posedge clk) begin
    #1;
    if (rst_sync_n !== (edges_high >= 2)) begin
      fail($sformatf("output %b after %0d edges out of reset", rst_sync_n, edges_high));
    end
  end

  always @(negedge rst_n) begin
    #0.5;
    if (rst_sync_n !== 1'b0) fail("assertion did not pass through without a clock edge");
  end

  always @(posedge rst_sync_n) begin
    if (last_edge != $realtime) fail("output released away from a clock edge");
    releases++;
  end

  // Pulses of random width and position, some shorter than a clock period
  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "reset_sync";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // Start high so the first assertion is an edge the flops see
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    #22;
    rst_n = 1'b1;
    for (int unsigned n = 0; n < PULSES; n++) begin
      int unsigned low_time;
      int unsigned high_time;
      // Stay clear of clock edges so the expected edge count is exact
      low_time  = random_range(40, 1);
      high_time = random_range(60, 1);
      if (low_time < 10) short_pulses++;
      #(high_time * 1.0 + 0.25);
      if (($realtime - last_edge) < 0.5 || ($realtime - last_edge) > 9.5) #1;
      rst_n = 1'b0;
      #(low_time * 1.0 + 0.25);
      if (($realtime - last_edge) < 0.5 || ($realtime - last_edge) > 9.5) #1;
      rst_n = 1'b1;
    end
    #50;
    if (releases < PULSES / 4 || short_pulses == 0) fail("stimulus did not cover every case");
    $display("%0d pulses, %0d releases", PULSES, releases);
    $display("PASS %s", name);
    $finish;
  end

endmodule
