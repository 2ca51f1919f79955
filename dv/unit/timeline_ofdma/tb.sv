// Unit test of mo_timeline in the OFDMA build: frames and discovery windows
module tb_timeline_ofdma;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned MOVE_EXTRA_TQ = 480;
  localparam int unsigned FRAMES = 4_000;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    bit               frame;
    ofdma_frame_req_t request;
    discovery_req_t   disc;
  } item_t;

  logic                   clk = 1'b0;
  logic                   rst_n;
  time_t                  now;
  cfg_t                   cfg;
  logic                   frame_valid;
  logic                   frame_ready;
  ofdma_frame_req_t       frame_req;
  logic                   placed_valid;
  ofdma_frame_placed_t    placed;
  logic                   disc_valid;
  logic                   disc_ready;
  discovery_req_t         disc;
  logic                   window_valid;
  discovery_window_t      window;
  logic                   grant_ready;
  logic                   ack_ready;
  logic                   move_ready;
  logic                   lookup_valid;
  logic                   expect_valid;
  logic                   expect_ready;
  expect_t                expect_entry;
  logic                   gate_valid;
  logic                   gate_ready;
  gate_desc_t             gate;
  logic                   gate_waiting;
  logic                   refund_valid;
  logic                   release_bank;
  logic [MAX_LLIDS-1:0]   active;
  epoch_t [MAX_LLIDS-1:0] epoch;

  always #5 clk = ~clk;

  mo_timeline #(
    .VARIANT(VARIANT_OFDMA)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .now_i               (now),
    .cfg_i               (cfg),
    .last_boundary_i     ('0),
    .cycle_boundary_i    (1'b0),
    .active_i            (active),
    .epoch_i             (epoch),
    .cal_banks_i         ('0),
    .cal_counts_i        ('0),
    .cal_active_bank_i   (1'b0),
    .cal_release_bank_o  (release_bank),
    .grant_valid_i       (1'b0),
    .grant_ready_o       (grant_ready),
    .grant_i             ('0),
    .ack_grant_valid_i   (1'b0),
    .ack_grant_ready_o   (ack_ready),
    .ack_grant_i         ('0),
    .disc_req_valid_i    (disc_valid),
    .disc_req_ready_o    (disc_ready),
    .disc_req_i          (disc),
    .move_valid_i        (1'b0),
    .move_ready_o        (move_ready),
    .move_i              ('0),
    .move_pending_i      (1'b0),
    .frame_req_valid_i   (frame_valid),
    .frame_req_ready_o   (frame_ready),
    .frame_req_i         (frame_req),
    .frame_placed_valid_o(placed_valid),
    .frame_placed_o      (placed),
    .disc_window_valid_o (window_valid),
    .disc_window_o       (window),
    .rtt_req_valid_o     (lookup_valid),
    .rtt_req_ready_i     (1'b1),
    .rtt_req_llid_o      (),
    .rtt_rsp_valid_i     (1'b0),
    .rtt_rsp_i           ('0),
    .expect_valid_o      (expect_valid),
    .expect_ready_i      (expect_ready),
    .expect_o            (expect_entry),
    .expect_index_i      ('0),
    .gate_valid_o        (gate_valid),
    .gate_ready_i        (gate_ready),
    .gate_o              (gate),
    .gate_waiting_o      (gate_waiting),
    .refund_valid_o      (refund_valid),
    .refund_ready_i      (1'b1),
    .refund_o            ()
  );

  string           name;
  longint unsigned cycle;
  item_t           sent        [$];
  longint          tail;
  bit              tail_known;
  int unsigned     frames_placed;
  int unsigned     frames_at_tail;
  int unsigned     frames_moved;
  int unsigned     windows_placed;
  int unsigned     expect_stalls;

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  function automatic longint cycles_of(time_t value);
    return longint'(value.tq) * 5 + longint'(value.phase);
  endfunction

  // Frame lead from the specification, in TQ
  function automatic longint frame_lead(bit moved);
    return longint'(cfg.disc_rtt_range_tq) + 1 + longint'(cfg.proc_margin_tq) +
           longint'(cfg.eq_margin_tq) + PCS_TX_LATENCY_TQ + longint'(cfg.gate_lead_tq) +
           (moved ? MOVE_EXTRA_TQ : 0);
  endfunction

  // Time and stimulus
  int unsigned frame_rate;
  int unsigned disc_rate;
  int unsigned ready_rate;
  int unsigned next_frame;
  int unsigned longest;
  int unsigned round_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= time_add(now, '{tq: '0, phase: 3'd1});
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_valid && frame_ready) begin
        sent.push_back('{frame: 1'b1, request: frame_req, disc: '0});
        frame_valid <= 1'b0;
      end
      if (disc_valid && disc_ready) begin
        sent.push_back('{frame: 1'b0, request: '0, disc: disc});
        disc_valid <= 1'b0;
      end
      if ((!frame_valid || frame_ready) && next_frame < round_limit && $urandom_range(99) < frame_rate) begin
        frame_valid         <= 1'b1;
        frame_req.frame     <= frame_index_t'(next_frame);
        frame_req.length_tq <= 16'($urandom_range(1, longest));
        frame_req.moved     <= longest > 8 && $urandom_range(4) == 0;
        next_frame          <= next_frame + 1;
      end
      if ((!disc_valid || disc_ready) && $urandom_range(999) < disc_rate) begin
        disc_valid     <= 1'b1;
        disc.length_tq <= 16'($urandom_range(100, 3000));
      end
      expect_ready <= $urandom_range(99) < ready_rate;
    end
  end

  // Checks on every push
  always @(negedge clk) begin
    if (rst_n) begin
      if (grant_ready || ack_ready || move_ready) fail("a TDMA input is ready");
      if (lookup_valid) fail("RTT look-up in the OFDMA build");
      if (refund_valid) fail("refund from the timeline");
      if (frame_valid && disc_valid && disc_ready) fail("discovery taken ahead of a frame");
      if (expect_valid && !expect_ready) fail("expected entry offered without ready");
      if (expect_valid) begin
        item_t  item;
        longint arrival;
        longint earliest;
        if (sent.size() == 0) fail("push with no request");
        item = sent.pop_front();
        arrival = cycles_of(expect_entry.arrival);
        if (item.frame) begin
          if (!placed_valid || gate_valid || gate_waiting) fail("frame pushed with a GATE or no answer");
          if (expect_entry.kind != GRANT_FRAME || expect_entry.llid != llid_t'(item.request.frame) ||
              expect_entry.epoch != '0 || expect_entry.tag != '0 ||
              expect_entry.length_tq != item.request.length_tq) begin
            fail($sformatf("frame entry %p for request %p", expect_entry, item.request));
          end
          if (placed.frame != item.request.frame || placed.arrival != expect_entry.arrival) begin
            fail("answer does not match the entry");
          end
          if (expect_entry.arrival.phase != '0) fail("frame arrival not on a TQ edge");
          // At the latest one cycle of now has passed since the placement
          earliest = cycles_of(now) + 5 * frame_lead(item.request.moved) - 1;
          if (tail_known && tail > earliest) earliest = tail;
          if (arrival < earliest || arrival >= earliest + 5 + 1) begin
            fail($sformatf("frame at %0d, earliest %0d (tail %0d known %0d, now %0d)", arrival,
                           earliest, tail, tail_known, cycles_of(now)));
          end
          if (tail_known && arrival == tail) frames_at_tail++;
          if (item.request.moved) frames_moved++;
          tail = arrival + 5 * (longint'(item.request.length_tq) + cfg.guard_tq + 1);
          frames_placed++;
        end else begin
          if (placed_valid || !gate_valid || gate.kind != GRANT_DISCOVERY) fail("window pushed wrong");
          if (expect_entry.kind != GRANT_DISCOVERY || expect_entry.length_tq != item.disc.length_tq) begin
            fail("window entry");
          end
          if (tail_known && arrival < tail) fail("window before the tail");
          tail = arrival + 5 * (longint'(item.disc.length_tq) + cfg.guard_tq);
          windows_placed++;
        end
        tail_known = 1'b1;
      end else if (placed_valid || gate_valid) begin
        fail("answer or GATE without a push");
      end
      if (tail_known && tail < cycles_of(now)) tail_known = 1'b0;
      if (!expect_ready && sent.size() != 0) expect_stalls++;
    end
  end

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    frame_rate = 0;
    disc_rate  = 0;
    ready_rate = 100;
    run(30);
    if (sent.size() != 0) fail("requests left over");
  endtask

  task automatic random_config(bit sparse);
    longest               = sparse ? 8 : 1500;
    cfg.guard_tq          = 8'($urandom_range(1, sparse ? 4 : 255));
    cfg.proc_margin_tq    = 16'($urandom_range(4000));
    cfg.gate_lead_tq      = 16'($urandom_range(4000));
    cfg.disc_rtt_range_tq = 16'($urandom_range(12500));
    cfg.eq_margin_tq      = 16'($urandom_range(1000));
    cfg.laser_on_tq       = 8'($urandom_range(255));
    run(10);
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "timeline_ofdma";
    cfg          = '0;
    now          = '{tq: 32'h0001_0000, phase: 3'd3};
    active       = '1;
    epoch        = '0;
    cycle        = 0;
    frame_valid  = 1'b0;
    frame_req    = '0;
    disc_valid   = 1'b0;
    disc         = '0;
    expect_ready = 1'b1;
    gate_ready   = 1'b1;
    next_frame   = 0;
    round_limit  = 0;
    tail_known   = 1'b0;
    frame_rate   = 0;
    disc_rate    = 0;
    ready_rate   = 100;
    rst_n        = 1'b0;
    run(3);
    #1 rst_n = 1'b1;
    random_config(1'b0);

    // Short sparse frames are placed from now, dense ones at the tail, and
    // backpressure and discovery windows come in between
    for (int round = 0; round < 8; round++) begin
      random_config(round % 2 == 0);
      round_limit = (round + 1) * FRAMES / 8;
      frame_rate = round % 2 == 0 ? 1 : 60;
      disc_rate  = round % 4 == 3 ? 20 : 0;
      ready_rate = round % 3 == 2 ? 40 : 100;
      run(FRAMES / 8 * 60);
      drain();
    end

    $display("timeline_ofdma: %0d frames (%0d at the tail, %0d moved), %0d windows, %0d stalled cycles",
             frames_placed, frames_at_tail, frames_moved, windows_placed, expect_stalls);
    if (frames_placed < FRAMES / 2 || frames_at_tail < 100 || frames_placed - frames_at_tail < 100 ||
        frames_moved < 100 || windows_placed < 5 ||
        expect_stalls < 100) begin
      fail("coverage goals not met");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
