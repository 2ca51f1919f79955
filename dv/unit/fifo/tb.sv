// Unit test of mo_fifo at depths 1, 3 and 4
module fifo_env #(
  parameter int unsigned DEPTH  = 4,
  parameter int unsigned CYCLES = 40000
) (
  input  logic clk,
  output logic done
);

  `include "mo_tb_draws.svh"

  localparam int unsigned WIDTH = 16;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned RESET_ODDS = 600;

  logic                       rst_n;
  logic                       push_valid;
  logic                       push_ready;
  logic [          WIDTH-1:0] push_data;
  logic                       pop_valid;
  logic                       pop_ready;
  logic [          WIDTH-1:0] pop_data;
  logic [$clog2(DEPTH+1)-1:0] count;

  mo_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .push_valid_i(push_valid),
    .push_ready_o(push_ready),
    .push_data_i (push_data),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready),
    .pop_data_o  (pop_data),
    .count_o     (count)
  );

  string name;
  logic [WIDTH-1:0] model[$];
  bit ready_armed;
  bit push_taken;
  bit first_cycle;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned push_pop_cycles;
  int unsigned resets;
  int unsigned first_cycle_offers;
  int unsigned push_rate;
  int unsigned pop_rate;

  function automatic void fail(string reason);
    $display("FAIL %s: depth %0d: %s", name, DEPTH, reason);
    $fatal(1, reason);
  endfunction

  // Reference model and checks, on values sampled before the edge
  always @(posedge clk) begin
    push_taken = 1'b0;
    if (!rst_n) begin
      if (push_ready !== 1'b0 || pop_valid !== 1'b0 || count !== '0) begin
        fail($sformatf(
             "in reset: push_ready %b pop_valid %b count %0d", push_ready, pop_valid, count));
      end
      model.delete();
      ready_armed = 1'b0;
    end else begin
      if (push_ready !== (ready_armed && model.size() < DEPTH)) begin
        fail($sformatf("push_ready %b with %0d entries", push_ready, model.size()));
      end
      if (pop_valid !== (model.size() != 0)) begin
        fail($sformatf("pop_valid %b with %0d entries", pop_valid, model.size()));
      end
      if (32'(count) !== model.size())
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      if (!ready_armed && push_valid) first_cycle_offers++;
      if (model.size() == DEPTH) full_cycles++;
      if (push_valid && push_ready && pop_valid && pop_ready) push_pop_cycles++;
      if (pop_valid && pop_ready) begin
        if (pop_data !== model[0]) fail($sformatf("popped %h, expected %h", pop_data, model[0]));
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        push_taken = 1'b1;
        pushes++;
      end
      ready_armed = 1'b1;
    end
  end

  // Stimulus, driven one time unit after each edge
  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "fifo";
    done  = 1'b0;
    // Start high so the first assertion is an edge the flops see
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    push_rate = 50;
    pop_rate = 50;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle % PHASE_CYCLES == 0) begin
        push_rate = random_range(3) * 30 + 10;
        pop_rate  = random_range(3) * 30 + 10;
      end

      // A source may only change its offer once it has been taken
      if (!push_valid || push_taken) begin
        push_valid = random_range(99) < push_rate;
        push_data  = WIDTH'(random_word());
      end
      pop_ready = random_range(99) < pop_rate;

      // Reset in mid-traffic, released between edges, with an offer pending
      if (random_range(RESET_ODDS - 1) == 0) begin
        #2;
        rst_n = 1'b0;
        resets++;
        repeat (random_range(3, 1)) @(posedge clk);
        #3;
        rst_n = 1'b1;
        push_valid = 1'b1;
        push_data = WIDTH'(random_word());
      end
    end
    // At depth 1 a push and a pop can never meet in one cycle
    if (full_cycles == 0 || (DEPTH > 1 && push_pop_cycles == 0) || resets < 5 || first_cycle_offers == 0) begin
      fail($sformatf(
           "stimulus missed a case: %0d full, %0d push-pop, %0d resets, %0d offers after reset",
           full_cycles,
           push_pop_cycles,
           resets,
           first_cycle_offers
           ));
    end
    $display("depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d resets", DEPTH, pushes, pops,
             full_cycles, resets);
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned NUM_DEPTHS = 3;
  localparam int unsigned DEPTHS[NUM_DEPTHS] = '{1, 3, 4};

  logic                         clk = 1'b0;
  logic        [NUM_DEPTHS-1:0] done;
  string                        name;
  int unsigned                  seed;

  always #5 clk = ~clk;

  for (genvar i = 0; i < NUM_DEPTHS; i++) begin : g_env
    fifo_env #(
      .DEPTH(DEPTHS[i])
    ) u_env (
      .clk (clk),
      .done(done[i])
    );
  end

  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "fifo";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (&done === 1'b1);
    $display("PASS %s", name);
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL %s: timeout", name);
    $fatal(1, "timeout");
  end

endmodule
