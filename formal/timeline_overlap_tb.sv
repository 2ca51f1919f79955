// Random legal stimulus for mo_timeline_overlap, so its SVA runs in Verilator
module mo_timeline_overlap_tb;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned NUM_LLIDS = 4;
  localparam int unsigned CYCLES = 300_000;
  localparam int unsigned BUSY_CYCLES = 24;
  localparam int unsigned QUIET_LIMIT = 60_000;
  // Requests stop once the bursts reach this far ahead of now, well inside
  // the wrapper's backlog limit of 2^25 TQ
  localparam int unsigned BACKLOG_STOP_TQ = 1 << 20;

  logic           clk;
  logic           rst_n;
  time_t          start_time;
  cfg_t           cfg;
  logic           grant_valid;
  logic           grant_ready;
  grant_req_t     grant;
  logic           ack_valid;
  logic           ack_ready;
  grant_req_t     ack;
  logic           disc_valid;
  logic           disc_ready;
  discovery_req_t disc;
  logic           move_valid;
  logic           move_ready;
  gate_desc_t     move;
  logic           move_pending;
  logic           rtt_ready;
  rtt_t           rtt_value;
  logic           expect_ready;
  logic           gate_ready;
  exp_index_t     expect_index;

  mo_timeline_overlap #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_props (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .start_time_i     (start_time),
    .cfg_i            (cfg),
    .grant_valid_i    (grant_valid),
    .grant_ready_o    (grant_ready),
    .grant_i          (grant),
    .ack_grant_valid_i(ack_valid),
    .ack_grant_ready_o(ack_ready),
    .ack_grant_i      (ack),
    .disc_req_valid_i (disc_valid),
    .disc_req_ready_o (disc_ready),
    .disc_req_i       (disc),
    .move_valid_i     (move_valid),
    .move_ready_o     (move_ready),
    .move_i           (move),
    .move_pending_i   (move_pending),
    .rtt_req_ready_i  (rtt_ready),
    .rtt_value_i      (rtt_value),
    .expect_ready_i   (expect_ready),
    .gate_ready_i     (gate_ready),
    .expect_index_i   (expect_index)
  );

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  // Random pieces
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic llid_t pick_llid();
    return llid_t'($urandom_range(NUM_LLIDS - 1));
  endfunction

  // Mostly short grants, so the tail often lapses, and now and then a long one
  function automatic bytes_t pick_bytes();
    return chance(99) ? bytes_t'($urandom_range(2_000)) : bytes_t'($urandom());
  endfunction

  function automatic grant_req_t pick_grant(grant_kind_e kind);
    grant_req_t request;
    request = grant_req_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    request.kind = kind;
    request.llid = pick_llid();
    request.total_bytes = (kind == GRANT_DYNAMIC) ? pick_bytes() : '0;
    return request;
  endfunction

  function automatic gate_desc_t pick_move();
    gate_desc_t desc;
    desc = gate_desc_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    desc.kind = chance(80) ? GRANT_DYNAMIC : GRANT_POLL;
    desc.llid = pick_llid();
    desc.length_tq = chance(99) ? 16'($urandom_range(400)) : 16'($urandom());
    return desc;
  endfunction

  // Up to 4 km nearly always, so the last burst passes within the quiet span
  function automatic rtt_t pick_rtt();
    rtt_t rtt;
    rtt.tq    = chance(99) ? RTT_TQ_W'($urandom_range(2_500)) : RTT_TQ_W'($urandom());
    rtt.phase = phase_t'($urandom_range(32'(LAST_PHASE)));
    return rtt;
  endfunction

  // Configuration, fixed for the run
  initial begin
    cfg = cfg_t'('0);
    cfg.laser_on_tq = 8'($urandom_range(10));
    cfg.laser_off_tq = 8'($urandom_range(10));
    cfg.sync_tq = 8'($urandom_range(10));
    cfg.guard_tq = 8'(chance(80) ? $urandom_range(1, 16) : $urandom_range(1, 255));
    cfg.proc_margin_tq = 16'($urandom_range(2_500));
    cfg.gate_lead_tq = 16'($urandom_range(300));
    cfg.coding_mult = chance(80) ? 18'($urandom_range(18'h0_0800, 18'h0_1000)) :
      18'($urandom_range(1, 18'h3_FFFF));
    start_time.tq = chance(50) ? 32'hFFFF_F000 + $urandom_range(4_000) : $urandom();
    start_time.phase = phase_t'($urandom_range(32'(LAST_PHASE)));
  end

  // Busy spans, each followed by a quiet one that lasts until the last burst
  // has passed
  int unsigned cycle;
  int unsigned span_cycle;
  logic        busy;
  tq_t         backlog;

  assign backlog = u_props.last_valid_q ? time_sub(u_props.last_end_q, u_props.now_q).tq : '0;
  assign busy = span_cycle < BUSY_CYCLES && backlog < BACKLOG_STOP_TQ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_cycle <= 0;
    end else if (span_cycle >= BUSY_CYCLES + QUIET_LIMIT ||
                 (span_cycle >= BUSY_CYCLES && !u_props.last_valid_q && !u_props.u_timeline.out_valid_q)) begin
      span_cycle <= 0;
    end else begin
      span_cycle <= span_cycle + 1;
    end
  end

  // Requests, each held until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid  <= 1'b0;
      ack_valid    <= 1'b0;
      disc_valid   <= 1'b0;
      move_valid   <= 1'b0;
      move_pending <= 1'b0;
      grant        <= pick_grant(GRANT_DYNAMIC);
      ack          <= pick_grant(GRANT_REG_ACK);
      disc         <= '0;
      move         <= pick_move();
    end else begin
      if (!grant_valid || grant_ready) begin
        grant_valid <= busy && chance(50);
        grant       <= pick_grant(chance(80) ? GRANT_DYNAMIC : GRANT_POLL);
      end
      if (!ack_valid || ack_ready) begin
        ack_valid <= busy && chance(10);
        ack       <= pick_grant(GRANT_REG_ACK);
      end
      if (!disc_valid || disc_ready) begin
        disc_valid     <= busy && chance(5);
        disc.length_tq <= chance(99) ? 16'($urandom_range(2_000)) : 16'($urandom());
      end
      if (!move_valid || move_ready) begin
        move_valid <= busy && chance(5);
        move       <= pick_move();
      end
      move_pending <= busy && chance(5);
    end
  end

  // Receivers and the RTT table
  always_ff @(posedge clk) begin
    rtt_ready    <= chance(70);
    rtt_value    <= pick_rtt();
    expect_ready <= chance(80);
    gate_ready   <= chance(80);
    expect_index <= exp_index_t'($urandom());
  end

  // Run
  int unsigned at_tail;
  int unsigned at_now;

  always @(posedge clk) begin
    if (rst_n && u_props.expect_valid) begin
      if (u_props.last_valid_q || !u_props.placed_q) begin
        at_tail++;
      end else begin
        at_now++;
      end
    end
  end

  initial begin
    at_tail = 0;
    at_now  = 0;
    cycle   = 0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (at_tail == 0 || at_now == 0) begin
      $display("FAIL timeline_overlap: %0d bursts placed after the last one and %0d after a lapse",
               at_tail, at_now);
    end else begin
      $display("PASS timeline_overlap: %0d bursts placed after the last one, %0d after a lapse",
               at_tail, at_now);
    end
    $finish;
  end

endmodule
