// Unit test of mo_ofdma_rtt_arbiter: the allocator and the timeline share
// ranging's look-up port, and every response goes back to the one that asked
module tb_ofdma_rtt_arbiter;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;

  localparam int unsigned CYCLES = 200_000;

  logic  clk = 1'b0;
  logic  rst_n;
  logic  allocator_valid;
  logic  allocator_ready;
  llid_t allocator_llid;
  logic  allocator_response;
  logic  timeline_valid;
  logic  timeline_ready;
  llid_t timeline_llid;
  logic  timeline_response;
  logic  ranging_valid;
  logic  ranging_ready;
  llid_t ranging_llid;
  logic  ranging_response;

  always #5 clk = ~clk;

  mo_ofdma_rtt_arbiter u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .allocator_req_valid_i(allocator_valid),
    .allocator_req_ready_o(allocator_ready),
    .allocator_req_llid_i (allocator_llid),
    .allocator_rsp_valid_o(allocator_response),
    .timeline_req_valid_i (timeline_valid),
    .timeline_req_ready_o (timeline_ready),
    .timeline_req_llid_i  (timeline_llid),
    .timeline_rsp_valid_o (timeline_response),
    .rtt_req_valid_o      (ranging_valid),
    .rtt_req_ready_i      (ranging_ready),
    .rtt_req_llid_o       (ranging_llid),
    .rtt_rsp_valid_i      (ranging_response)
  );

  string       name;
  longint      cycle;
  llid_t       allocator_asked [$];
  llid_t       timeline_asked  [$];
  llid_t       answered_llid   [2];
  logic  [1:0] answered;
  int unsigned allocator_answers;
  int unsigned timeline_answers;
  int unsigned timeline_waits;
  int unsigned both_asked;
  int unsigned wait_cycles;
  int unsigned wait_max;
  bit          allocator_spacing;

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  // Ranging answers two cycles after it accepts. The LLID of each response
  // is kept here so that the test can tell who got which answer.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      answered <= '0;
    end else begin
      answered         <= {answered[0], ranging_valid && ranging_ready};
      answered_llid[0] <= ranging_llid;
      answered_llid[1] <= answered_llid[0];
    end
  end

  assign ranging_response = answered[1];

  // Requesters: the allocator asks at most every other cycle, as its sizer
  // does, and the timeline holds its request until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      allocator_valid   <= 1'b0;
      timeline_valid    <= 1'b0;
      allocator_spacing <= 1'b0;
      ranging_ready     <= 1'b1;
    end else begin
      if (allocator_valid && allocator_ready) begin
        allocator_asked.push_back(allocator_llid);
        allocator_valid   <= 1'b0;
        allocator_spacing <= 1'b1;
      end else begin
        allocator_spacing <= 1'b0;
      end
      if (timeline_valid && timeline_ready) begin
        timeline_asked.push_back(timeline_llid);
        timeline_valid <= 1'b0;
      end
      if (!(allocator_valid && !allocator_ready) && !(allocator_valid && allocator_ready) &&
          !allocator_spacing && random_range(99) < 60) begin
        allocator_valid <= 1'b1;
        allocator_llid  <= llid_t'(random_word());
      end
      if (!(timeline_valid && !timeline_ready) && random_range(99) < 30) begin
        timeline_valid <= 1'b1;
        timeline_llid  <= llid_t'(random_word());
      end
      // Ranging is not ready during its reset walk only
      ranging_ready <= cycle < 100 || cycle > 150;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      // Waits behind the allocator, with ranging ready
      if (timeline_valid && !timeline_ready && ranging_ready) begin
        wait_cycles++;
        timeline_waits++;
      end else if (timeline_valid && timeline_ready) begin
        if (wait_cycles > wait_max) wait_max = wait_cycles;
        wait_cycles = 0;
      end
      if (allocator_valid && timeline_valid && ranging_ready) both_asked++;
      if (ranging_valid != (allocator_valid || timeline_valid)) fail("port valid");
      if (allocator_valid && ranging_llid != allocator_llid) fail("allocator not served first");
      if (!allocator_valid && timeline_valid && ranging_llid != timeline_llid) fail("timeline LLID");
      if (allocator_response && timeline_response) fail("one response to both");
      if (ranging_response != (allocator_response || timeline_response)) fail("response lost");
      if (allocator_response) begin
        if (allocator_asked.size() == 0) fail("allocator answered without asking");
        if (allocator_asked.pop_front() != answered_llid[1]) fail("allocator got another's answer");
        allocator_answers++;
      end
      if (timeline_response) begin
        if (timeline_asked.size() == 0) fail("timeline answered without asking");
        if (timeline_asked.pop_front() != answered_llid[1]) fail("timeline got another's answer");
        timeline_answers++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "ofdma_rtt_arbiter";
    cycle             = 0;
    allocator_answers = 0;
    timeline_answers  = 0;
    timeline_waits    = 0;
    both_asked        = 0;
    wait_cycles       = 0;
    wait_max          = 0;
    rst_n             = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    #1;
    $display("ofdma_rtt_arbiter: %0d allocator and %0d timeline answers, %0d cycles both asked, timeline waited at most %0d cycles with ranging ready",
             allocator_answers, timeline_answers, both_asked, wait_max);
    if (allocator_answers < 10_000 || timeline_answers < 10_000 || both_asked < 1_000 ||
        timeline_waits < 1_000 || wait_max != 1) begin
      fail("coverage goals not met");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
