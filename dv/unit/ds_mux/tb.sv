// Unit testbench of mo_ds_mux
module tb_ds_mux;
  import mo_pkg::*;
  import mo_tb_pkg::*;

  localparam string NAME = "ds_mux";
  localparam int unsigned SEED = 32'hD5_0C0DE;
  localparam int unsigned LATENCY_OFFERS = 40;
  localparam int unsigned MIXED_DATA_FRAMES = 700;
  localparam int unsigned WITHDRAW_DATA_FRAMES = 200;
  localparam int unsigned MID_RESETS = 4;
  localparam int unsigned REFUSED_FRAMES = 60;
  localparam int unsigned MIXED_REFUSED_FRAMES = 300;
  localparam longint MAX_CYCLES = 6_000_000;
  localparam longint STALL_LIMIT = 20_000;
  localparam int unsigned MOVE_RETURN_CYCLES = 60;
  localparam int unsigned MOVE_TRIGGER_BEATS = 45;
  localparam int unsigned MOVED_FRAMES = 20;

  // Specification values, typed in rather than taken from the packages
  localparam int unsigned TX_LATENCY_TQ = 8;
  localparam int unsigned CONTROL_LATENCY_MAX = 8;
  localparam int unsigned CTL_BEATS = 15;
  localparam int unsigned STAMP_BEAT = 4;
  localparam int unsigned WAIT_BEAT = 6;
  localparam int unsigned LAST_PHASE_VALUE = 4;
  localparam int unsigned RETRY_CYCLES = 5;
  localparam int unsigned MAX_DATA_BYTES = 9600;

  class frame_c;
    int                 id;
    bit                 control;
    logic        [31:0] beats            [$];
    logic        [ 3:0] keeps            [$];
    wire_llid_t         llid;
    bit                 wait_fill;
    tq_t                wait_target;
    longint             offer_cycle;
    bit                 timed;
    bit                 deadline;
    tq_t                latest_tq;
    int unsigned        attempts;
    tq_t                first_attempt_tq;
    bit                 moved;
  endclass

  typedef enum int {
    BUILDER_IDLE,
    BUILDER_OFFER,
    BUILDER_SEND,
    BUILDER_RETURN
  } builder_state_e;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  time_t                 now;
  longint                cycle = 0;

  logic                  ds_in_valid = 1'b0;
  logic                  ds_in_ready;
  logic           [31:0] ds_in_data = '0;
  logic           [ 3:0] ds_in_keep = '0;
  logic                  ds_in_sof = 1'b0;
  logic                  ds_in_eof = 1'b0;
  wire_llid_t            ds_in_llid = '0;
  logic                  ctl_valid = 1'b0;
  logic                  ctl_ready;
  logic           [31:0] ctl_data = '0;
  logic                  ctl_sof = 1'b0;
  logic                  ctl_eof = 1'b0;
  wire_llid_t            ctl_llid = '0;
  logic                  ctl_wait_fill = 1'b0;
  tq_t                   ctl_wait_target = '0;
  logic                  ctl_coming = 1'b0;
  logic                  ctl_started;
  logic                  ctl_refused;
  logic                  ds_out_valid;
  logic                  ds_out_ready = 1'b0;
  logic           [31:0] ds_out_data;
  logic           [ 3:0] ds_out_keep;
  logic                  ds_out_sof;
  logic                  ds_out_eof;
  wire_llid_t            ds_out_llid;

  // Test knobs
  bit                    data_enable = 1'b0;
  bit                    control_enable = 1'b0;
  int unsigned           data_gap_percent = 0;
  int unsigned           data_start_percent = 0;
  int unsigned           control_start_percent = 0;
  int unsigned           withdraw_percent = 0;
  int unsigned           ready_percent = 100;
  int unsigned           stall_start_percent = 0;
  int unsigned           refuse_percent = 0;
  int unsigned           deadline_percent = 0;
  int unsigned           move_percent = 0;
  int unsigned           return_min = 1;
  int unsigned           return_max = 1;
  bit                    jumbo_only = 1'b0;

  // Model state
  int                    next_id = 0;
  frame_c                mac_frame;
  int                    mac_beat;
  frame_c                builder_frame;
  builder_state_e        builder_state;
  int                    builder_beat;
  int unsigned           stall_cycles;
  bit                    retry_prompt;
  longint                refused_cycle;
  int unsigned           return_left;

  // Scoreboard state
  frame_c                order                     [                 $];
  frame_c                out_frame;
  logic           [31:0] out_expected              [                 $];
  int                    out_beat;
  bit                    data_in_flight;
  bit                    control_in_flight;
  bit                    held_last;
  logic           [31:0] held_data;
  logic           [ 3:0] held_keep;
  logic                  held_sof;
  logic                  held_eof;
  wire_llid_t            held_llid;
  longint                last_progress;
  bit                    expect_started;
  bit                    expect_refused;
  bit                    done = 1'b0;

  // Coverage and measurements
  int unsigned           data_frames_out;
  int unsigned           control_frames_out;
  int unsigned           data_frames_started;
  int unsigned           withdrawals;
  int unsigned           wait_fills;
  int unsigned           first_beat_refused;
  int unsigned           stamp_wraps;
  int unsigned           resets_done;
  int unsigned           headless_beats;
  bit                    keep_mac_frame;
  int unsigned           timed_offers;
  int unsigned           timed_phases              [LAST_PHASE_VALUE+1];
  longint                control_latency_max = 0;
  int unsigned           refused_starts;
  int unsigned           prompt_retries;
  int unsigned           late_drops;
  int unsigned           deadline_frames_out;
  int unsigned           sent_after_refusal;
  int unsigned           moves;
  int unsigned           moved_frames_out;
  int unsigned           data_held_for_move;
  longint                move_cycle = -1;
  int unsigned           data_starts_since_move;
  longint                moved_start_delay = -1;
  longint                moved_delay_max = 0;
  int unsigned           data_before_moved = 0;

  always #1.6ns clk = ~clk;

  mo_ds_mux u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .now_i            (now),
    .ds_in_valid_i    (ds_in_valid),
    .ds_in_ready_o    (ds_in_ready),
    .ds_in_data_i     (ds_in_data),
    .ds_in_keep_i     (ds_in_keep),
    .ds_in_sof_i      (ds_in_sof),
    .ds_in_eof_i      (ds_in_eof),
    .ds_in_llid_i     (ds_in_llid),
    .ctl_valid_i      (ctl_valid),
    .ctl_ready_o      (ctl_ready),
    .ctl_data_i       (ctl_data),
    .ctl_sof_i        (ctl_sof),
    .ctl_eof_i        (ctl_eof),
    .ctl_llid_i       (ctl_llid),
    .ctl_wait_fill_i  (ctl_wait_fill),
    .ctl_wait_target_i(ctl_wait_target),
    .ctl_coming_i     (ctl_coming),
    .ctl_started_o    (ctl_started),
    .ctl_refused_o    (ctl_refused),
    .ds_out_valid_o   (ds_out_valid),
    .ds_out_ready_i   (ds_out_ready),
    .ds_out_data_o    (ds_out_data),
    .ds_out_keep_o    (ds_out_keep),
    .ds_out_sof_o     (ds_out_sof),
    .ds_out_eof_o     (ds_out_eof),
    .ds_out_llid_o    (ds_out_llid)
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", NAME, reason);
    $fatal(1, reason);
  endfunction

  function automatic void check_crc_reference();
    byte unsigned text[$];
    string check_string;
    check_string = "123456789";
    for (int index = 0; index < check_string.len(); index++) begin
      text.push_back(check_string[index]);
    end
    if (crc32_of(text, text.size()) != 32'hCBF4_3926) fail("CRC reference self-check");
  endfunction

  // A 32-bit field as it sits in a beat, most significant byte first on the wire
  function automatic logic [31:0] network_order(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Frame builders
  function automatic frame_c new_data_frame();
    frame_c frame_object;
    int length;
    int pick;
    frame_object = new();
    frame_object.id = next_id++;
    frame_object.control = 1'b0;
    frame_object.llid = wire_llid_t'(rand32());
    pick = rand_range(0, 99);
    if (jumbo_only) length = MAX_DATA_BYTES;
    else if (pick < 55) length = rand_range(1, 256);
    else if (pick < 90) length = rand_range(257, 1518);
    else length = rand_range(1519, MAX_DATA_BYTES);
    for (int beat = 0; beat < (length + 3) / 4; beat++) begin
      int bytes_left;
      bytes_left = length - 4 * beat;
      frame_object.beats.push_back(rand32());
      frame_object.keeps.push_back(bytes_left >= 4 ? 4'hF : 4'((1 << bytes_left) - 1));
    end
    return frame_object;
  endfunction

  function automatic frame_c new_control_frame();
    frame_c frame_object;
    frame_object = new();
    frame_object.id = next_id++;
    frame_object.control = 1'b1;
    frame_object.llid = chance(30) ? 16'h7FFF : wire_llid_t'(rand_range(0, 255));
    for (int beat = 0; beat < CTL_BEATS; beat++) begin
      frame_object.beats.push_back(rand32());
      frame_object.keeps.push_back(4'hF);
    end
    frame_object.beats[STAMP_BEAT] = chance(50) ? 32'h0 : rand32();
    frame_object.wait_fill = chance(40);
    frame_object.wait_target = rand32();
    frame_object.offer_cycle = cycle + 1;
    // A deadline is given only where the first attempt meets it, as the builder offers no late
    // GATE, and the attempt comes at the second TQ edge at most
    frame_object.deadline = chance(deadline_percent);
    frame_object.latest_tq = now.tq + tq_t'(rand_range(2, 7));
    return frame_object;
  endfunction

  // The builder checks its offer every cycle and a refused frame in the cycle of the refusal
  // pulse. Either way the next attempt would come at the next TQ edge at the earliest.
  function automatic bit builder_late(frame_c frame_object);
    return frame_object.deadline && $signed(now.tq - frame_object.latest_tq) >= 0;
  endfunction

  // Everything the PCS must see for a control frame, given the TQ its first beat went out in
  function automatic void expect_control(frame_c frame_object, tq_t first_beat_tq);
    byte unsigned bytes[$];
    tq_t stamp;
    out_expected.delete();
    stamp = first_beat_tq + TX_LATENCY_TQ;
    foreach (frame_object.beats[beat]) out_expected.push_back(frame_object.beats[beat]);
    out_expected[STAMP_BEAT] = network_order(stamp);
    if (frame_object.wait_fill) begin
      out_expected[WAIT_BEAT] = network_order(frame_object.wait_target - stamp);
    end
    foreach (out_expected[beat]) begin
      for (int lane = 0; lane < 4; lane++) bytes.push_back(out_expected[beat][8*lane+:8]);
    end
    out_expected.push_back(crc32_of(bytes, bytes.size()));
  endfunction

  function automatic bit output_drained();
    return order.size() == 0 && out_frame == null && !data_in_flight && !control_in_flight &&
        builder_state != BUILDER_SEND;
  endfunction

  // Checks on the cycle that ends at this edge
  function automatic void check_cycle();
    bit data_take;
    bit control_take;
    bit sent;
    bit control_start;

    data_take = ds_in_valid && ds_in_ready;
    control_take = ctl_valid && ctl_ready;
    sent = ds_out_valid && ds_out_ready;
    control_start = ds_out_valid && ds_out_sof && out_frame == null && order.size() != 0 &&
        order[0].control;

    // Start and refusal pulses, one cycle after the first beat is shown
    if (ctl_started !== expect_started || ctl_refused !== expect_refused) begin
      fail($sformatf(
           "cycle %0d: ctl_started_o %b ctl_refused_o %b, expected %b %b",
           cycle,
           ctl_started,
           ctl_refused,
           expect_started,
           expect_refused
           ));
    end
    expect_started = control_start && ds_out_ready;
    expect_refused = control_start && !ds_out_ready;
    if (ctl_refused && control_take) fail($sformatf("cycle %0d: beat taken at a refusal", cycle));

    // Priority and blocking of data
    if (control_in_flight && ds_in_ready) begin
      fail($sformatf("cycle %0d: ds_in_ready_o high while a control frame goes out", cycle));
    end
    if (ctl_valid && !data_in_flight && ds_in_ready) begin
      fail($sformatf("cycle %0d: ds_in_ready_o high while a control frame waits", cycle));
    end
    if (ctl_coming && !data_in_flight && ds_in_ready) begin
      fail($sformatf("cycle %0d: ds_in_ready_o high while a moved control frame is coming", cycle));
    end
    if (ctl_coming && !ctl_valid && !data_in_flight && ds_in_valid && ds_in_sof) begin
      data_held_for_move++;
    end
    if (data_take && ds_in_sof && data_in_flight) begin
      fail($sformatf("cycle %0d: testbench data framing lost", cycle));
    end

    // PCS side hold rule, except for a first control beat, which waits for the next phase 0
    if (held_last) begin
      if (!ds_out_valid) fail($sformatf("cycle %0d: ds_out_valid_o dropped before ready", cycle));
      if ({ds_out_data, ds_out_keep, ds_out_sof, ds_out_eof, ds_out_llid} !=
          {held_data, held_keep, held_sof, held_eof, held_llid}) begin
        fail($sformatf("cycle %0d: ds_out beat changed before ready", cycle));
      end
    end

    if (ds_out_valid && ds_out_sof && out_frame == null) begin
      if (order.size() == 0)
        fail($sformatf("cycle %0d: frame on ds_out that was never taken in", cycle));
      if (order[0].control && now.phase != 0) begin
        fail($sformatf("cycle %0d: control frame offered at phase %0d", cycle, now.phase));
      end
      if (order[0].control && !ds_out_ready) first_beat_refused++;
    end

    // A refused frame goes back to the builder, and with nothing else in the way its next
    // attempt is at the next phase 0
    if (control_start) begin
      if (order.size() != 1) fail($sformatf("cycle %0d: control start behind other frames", cycle));
      if (order[0].attempts == 0) order[0].first_attempt_tq = now.tq;
      order[0].attempts++;
      if (retry_prompt && cycle - refused_cycle != longint'(RETRY_CYCLES)) begin
        fail($sformatf("cycle %0d: retry %0d cycles after the refusal", cycle, cycle - refused_cycle
             ));
      end
      if (retry_prompt) prompt_retries++;
      retry_prompt = 1'b0;
      if (!ds_out_ready) begin
        refused_starts++;
        refused_cycle = cycle;
        last_progress = cycle;
        void'(order.pop_front());
        control_in_flight = 1'b0;
      end
    end

    if (sent) begin
      last_progress = cycle;
      if (out_frame == null) begin
        if (!ds_out_sof) fail($sformatf("cycle %0d: beat outside a frame on ds_out", cycle));
        out_frame = order.pop_front();
        out_beat  = 0;
        if (!out_frame.control) data_starts_since_move++;
        if (out_frame.control && out_frame.moved) begin
          moved_frames_out++;
          moved_start_delay = cycle - move_cycle;
          data_before_moved = data_starts_since_move;
        end
        if (out_frame.control) begin
          expect_control(out_frame, now.tq);
          if (now.tq + TX_LATENCY_TQ < now.tq) stamp_wraps++;
          if (out_frame.deadline) begin
            if ($signed(now.tq - out_frame.latest_tq) > 0) begin
              fail($sformatf(
                   "cycle %0d: control frame %0d starts at TQ %0d after its latest egress TQ %0d",
                   cycle,
                   out_frame.id,
                   now.tq,
                   out_frame.latest_tq
                   ));
            end
            deadline_frames_out++;
          end
          if (out_frame.attempts > 1) sent_after_refusal++;
          if (out_frame.timed) begin
            if (cycle - out_frame.offer_cycle > longint'(CONTROL_LATENCY_MAX)) begin
              fail($sformatf(
                   "cycle %0d: control frame took %0d cycles from an idle offer",
                   cycle,
                   cycle - out_frame.offer_cycle
                   ));
            end
            if (cycle - out_frame.offer_cycle > control_latency_max) begin
              control_latency_max = cycle - out_frame.offer_cycle;
            end
          end
        end
      end
      begin
        logic [31:0] data;
        logic [3:0] keep;
        int last_beat;
        if (out_frame.control) begin
          data = out_expected[out_beat];
          keep = 4'hF;
          last_beat = CTL_BEATS;
        end else begin
          data = out_frame.beats[out_beat];
          keep = out_frame.keeps[out_beat];
          last_beat = out_frame.beats.size() - 1;
        end
        if (ds_out_data != data || ds_out_keep != keep || ds_out_llid != out_frame.llid ||
            ds_out_sof != (out_beat == 0) || ds_out_eof != (out_beat == last_beat)) begin
          fail($sformatf(
               "cycle %0d: %s frame %0d beat %0d is %h/%h llid %h sof %0d eof %0d, expected %h/%h llid %h sof %0d eof %0d",
               cycle,
               out_frame.control ? "control" : "data",
               out_frame.id,
               out_beat,
               ds_out_data,
               ds_out_keep,
               ds_out_llid,
               ds_out_sof,
               ds_out_eof,
               data,
               keep,
               out_frame.llid,
               out_beat == 0,
               out_beat == last_beat
               ));
        end
        if (out_beat == last_beat) begin
          if (out_frame.control) begin
            control_frames_out++;
            control_in_flight = 1'b0;
          end else begin
            data_frames_out++;
          end
          out_frame = null;
        end else begin
          out_beat++;
        end
      end
    end

    held_last = ds_out_valid && !ds_out_ready && !control_start;
    {held_data, held_keep, held_sof, held_eof, held_llid} = {
      ds_out_data, ds_out_keep, ds_out_sof, ds_out_eof, ds_out_llid
    };

    // Inputs taken this cycle
    // A beat outside a frame is the tail of one cut by reset and must not come out
    if (data_take) begin
      if (ds_in_sof) order.push_back(mac_frame);
      if (!ds_in_sof && !data_in_flight) headless_beats++;
      data_in_flight = (ds_in_sof || data_in_flight) && !ds_in_eof;
    end
    if (control_take && builder_state == BUILDER_OFFER) begin
      if (!ctl_sof) fail($sformatf("cycle %0d: testbench control framing lost", cycle));
      order.push_back(builder_frame);
      control_in_flight = 1'b1;
      if (builder_frame.wait_fill) wait_fills++;
    end
  endfunction

  // Source and sink models, next cycle
  task automatic drive_models();
    bit data_take;
    bit control_take;
    data_take = ds_in_valid && ds_in_ready;
    control_take = ctl_valid && ctl_ready;

    // MAC
    if (data_take) begin
      mac_beat++;
      if (mac_beat == mac_frame.beats.size()) mac_frame = null;
    end
    if (!(ds_in_valid && !ds_in_ready)) begin
      ds_in_valid <= 1'b0;
      ds_in_data  <= rand32();
      ds_in_sof   <= 1'(rand32());
      if (mac_frame == null && data_enable && chance(data_start_percent)) begin
        mac_frame = new_data_frame();
        mac_beat  = 0;
        data_frames_started++;
      end
      if (mac_frame != null && !chance(data_gap_percent)) begin
        ds_in_valid <= 1'b1;
        ds_in_data  <= mac_frame.beats[mac_beat];
        ds_in_keep  <= mac_frame.keeps[mac_beat];
        ds_in_sof   <= mac_beat == 0;
        ds_in_eof   <= mac_beat == mac_frame.beats.size() - 1;
        ds_in_llid  <= mac_frame.llid;
      end
    end

    // GATE builder
    case (builder_state)
      BUILDER_OFFER: begin
        if (control_take) begin
          builder_state = BUILDER_SEND;
          builder_beat  = 1;
        end else if (builder_late(builder_frame)) begin
          last_progress = cycle;
          retry_prompt  = 1'b0;
          if (!builder_frame.moved && chance(move_percent)) begin
            start_return();
          end else begin
            late_drops++;
            builder_state = BUILDER_IDLE;
          end
          ctl_valid <= 1'b0;
        end else if (chance(withdraw_percent)) begin
          withdrawals++;
          retry_prompt = 1'b0;
          if (chance(50)) begin
            builder_state = BUILDER_IDLE;
            ctl_valid <= 1'b0;
          end else begin
            builder_frame = new_control_frame();
          end
        end
      end
      BUILDER_SEND: begin
        // Refused start: the same frame again, or dropped once late, as the builder moves or
        // drops a late GATE
        if (ctl_refused) begin
          if (builder_late(builder_frame)) begin
            if (refuse_percent == 100 &&
                builder_frame.attempts != builder_frame.latest_tq - builder_frame.first_attempt_tq + 1)
            begin
              fail($sformatf(
                   "cycle %0d: frame %0d refused %0d times, expected one attempt a TQ from %0d to %0d",
                   cycle,
                   builder_frame.id,
                   builder_frame.attempts,
                   builder_frame.first_attempt_tq,
                   builder_frame.latest_tq
                   ));
            end
            last_progress = cycle;
            if (!builder_frame.moved && chance(move_percent)) begin
              start_return();
            end else begin
              late_drops++;
              builder_state = BUILDER_IDLE;
            end
            ctl_valid <= 1'b0;
          end else begin
            builder_state = BUILDER_OFFER;
            retry_prompt  = 1'b1;
          end
        end else if (control_take) begin
          builder_beat++;
          if (builder_beat == CTL_BEATS) begin
            builder_state = BUILDER_IDLE;
            ctl_valid <= 1'b0;
          end
        end
      end
      // The moved frame comes back with a deadline of its own, far enough
      // out to be met
      BUILDER_RETURN: begin
        if (return_left != 0) begin
          return_left--;
        end else begin
          ctl_coming <= 1'b0;
          builder_state = BUILDER_OFFER;
        end
      end
      default: begin
        ctl_valid <= 1'b0;
        if (control_enable && chance(control_start_percent)) begin
          builder_frame = new_control_frame();
          builder_frame.timed = output_drained() && ready_percent == 100 && !data_enable &&
              refuse_percent == 0;
          if (builder_frame.timed) begin
            timed_offers++;
            timed_phases[(now.phase+1)%(LAST_PHASE_VALUE+1)]++;
          end
          builder_state = BUILDER_OFFER;
        end
      end
    endcase
    if (builder_state == BUILDER_OFFER) begin
      ctl_valid       <= 1'b1;
      ctl_data        <= builder_frame.beats[0];
      ctl_sof         <= 1'b1;
      ctl_eof         <= 1'b0;
      ctl_llid        <= builder_frame.llid;
      ctl_wait_fill   <= builder_frame.wait_fill;
      ctl_wait_target <= builder_frame.wait_target;
    end else if (builder_state == BUILDER_SEND) begin
      ctl_valid <= 1'b1;
      ctl_data  <= builder_frame.beats[builder_beat];
      ctl_sof   <= 1'b0;
      ctl_eof   <= builder_beat == CTL_BEATS - 1;
    end

    // PCS
    if (stall_cycles != 0) begin
      stall_cycles--;
      ds_out_ready <= 1'b0;
    end else if (chance(stall_start_percent)) begin
      stall_cycles = rand_range(4, 40);
      ds_out_ready <= 1'b0;
    end else if (now.phase == phase_t'(LAST_PHASE_VALUE) && chance(refuse_percent)) begin
      ds_out_ready <= 1'b0;
    end else begin
      ds_out_ready <= chance(ready_percent);
    end
  endtask

  // A late frame moves, and the builder reports it coming until it is offered again
  function automatic void start_return();
    moves++;
    move_cycle = cycle;
    data_starts_since_move = 0;
    builder_frame.moved = 1'b1;
    builder_frame.deadline = 1'b0;
    builder_frame.attempts = 0;
    return_left = rand_range(return_min, return_max);
    builder_state = BUILDER_RETURN;
    ctl_coming <= 1'b1;
  endfunction

  // The MAC is not reset with the block, and every other time it goes on with its frame
  function automatic void reset_models();
    if (!keep_mac_frame) begin
      mac_frame = null;
      ds_in_valid <= 1'b0;
    end
    builder_frame = null;
    builder_state = BUILDER_IDLE;
    stall_cycles  = 0;
    order.delete();
    out_frame = null;
    data_in_flight = 1'b0;
    control_in_flight = 1'b0;
    held_last = 1'b0;
    expect_started = 1'b0;
    expect_refused = 1'b0;
    retry_prompt = 1'b0;
    ctl_valid <= 1'b0;
    ctl_coming <= 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!done) begin
      if (!rst_n) begin
        if (ds_in_ready || ctl_ready || ds_out_valid) begin
          fail($sformatf("cycle %0d: port active in reset", cycle));
        end
        reset_models();
        last_progress = cycle;
      end else begin
        check_cycle();
        drive_models();
      end
      if (cycle > MAX_CYCLES) fail("watchdog: cycle limit reached");
      if (cycle - last_progress > STALL_LIMIT) fail("watchdog: ds_out made no progress");
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Time base model
  always @(posedge clk) begin
    if (now.phase == phase_t'(LAST_PHASE_VALUE)) begin
      now <= '{tq: now.tq + 1, phase: '0};
    end else begin
      now.phase <= now.phase + 1'b1;
    end
  end

  task automatic wait_drained();
    while (!output_drained() || mac_frame != null || builder_state != BUILDER_IDLE) begin
      @(posedge clk);
    end
  endtask

  // A jumbo data frame is 45 beats from its end at the MAC side, with another
  // behind it, when the builder offers a control frame that turns late before
  // the end and moves. The moved frame comes back MOVE_RETURN_CYCLES later and
  // must start before the second data frame, within the mux's own latency of
  // its return.
  task automatic move_behind_data();
    longint limit;
    longint waited;
    data_enable = 1'b0;
    control_start_percent = 0;
    withdraw_percent = 0;
    refuse_percent = 0;
    ready_percent = 100;
    stall_start_percent = 0;
    data_gap_percent = 0;
    wait_drained();
    jumbo_only = 1'b1;
    data_enable = 1'b1;
    data_start_percent = 100;
    deadline_percent = 100;
    move_percent = 100;
    return_min = MOVE_RETURN_CYCLES;
    return_max = MOVE_RETURN_CYCLES;
    moved_start_delay = -1;
    while (!(mac_frame != null && data_in_flight &&
             mac_frame.beats.size() - mac_beat == MOVE_TRIGGER_BEATS)) begin
      @(posedge clk);
    end
    control_start_percent = 100;
    @(posedge clk);
    control_start_percent = 0;
    waited = 0;
    while (moved_start_delay < 0) begin
      @(posedge clk);
      if (++waited > 4 * MAX_DATA_BYTES) fail("moved control frame never started");
    end
    data_enable = 1'b0;
    jumbo_only = 1'b0;
    move_percent = 0;
    deadline_percent = 0;
    limit = MOVE_RETURN_CYCLES + CONTROL_LATENCY_MAX;
    if (data_before_moved != 0 || moved_start_delay > limit) begin
      fail($sformatf(
           "moved control frame started %0d cycles after its move with %0d data frames started in between, limit %0d cycles and none",
           moved_start_delay,
           data_before_moved,
           limit
           ));
    end
    if (moved_start_delay > moved_delay_max) moved_delay_max = moved_start_delay;
  endtask

  task automatic reset_in_traffic();
    repeat (rand_range(50, 3000)) @(posedge clk);
    if (resets_done % 2 == 1) begin
      // Land the reset inside a control frame
      while (!control_in_flight) @(posedge clk);
      repeat (rand_range(0, 12)) @(posedge clk);
    end
    keep_mac_frame = resets_done % 2 == 0;
    rst_n <= 1'b0;
    repeat (rand_range(1, 6)) @(posedge clk);
    rst_n <= 1'b1;
    resets_done++;
  endtask

  initial begin
    int unsigned seed_argument;
    int unsigned refused_before_mix;
    rng_state = SEED;
    if ($value$plusargs("seed=%d", seed_argument))
      rng_state = SEED ^ (seed_argument * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = SEED;
    check_crc_reference();
    now = '{tq: 32'hFFFF_FF80, phase: 3'd2};
    last_progress = 0;
    #100ps rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Control frames alone on an idle port, offered at every phase
    control_enable = 1'b1;
    ready_percent  = 100;
    for (int offer = 0; offer < LATENCY_OFFERS; offer++) begin
      control_start_percent = 100;
      @(posedge clk);
      control_start_percent = 0;
      wait_drained();
      repeat (rand_range(0, 6)) @(posedge clk);
    end

    // Mixed traffic with backpressure, withdrawals and resets in mid-traffic
    data_enable = 1'b1;
    data_start_percent = 30;
    data_gap_percent = 10;
    control_start_percent = 3;
    withdraw_percent = 15;
    ready_percent = 75;
    stall_start_percent = 1;
    fork
      begin
        while (data_frames_out < MIXED_DATA_FRAMES) @(posedge clk);
      end
      begin
        for (int reset = 0; reset < MID_RESETS; reset++) reset_in_traffic();
      end
    join

    // Many withdrawals, control frames often waiting at a boundary
    withdraw_percent = 30;
    control_start_percent = 20;
    data_gap_percent = 30;
    while (data_frames_out < MIXED_DATA_FRAMES + WITHDRAW_DATA_FRAMES) @(posedge clk);

    // A PCS that refuses every start until the frame's latest egress TQ has passed
    data_enable = 1'b0;
    withdraw_percent = 0;
    control_start_percent = 0;
    wait_drained();
    refuse_percent = 100;
    deadline_percent = 100;
    ready_percent = 100;
    stall_start_percent = 0;
    for (int frame = 0; frame < REFUSED_FRAMES; frame++) begin
      control_start_percent = 100;
      @(posedge clk);
      control_start_percent = 0;
      wait_drained();
      repeat (rand_range(0, 6)) @(posedge clk);
    end
    if (late_drops != REFUSED_FRAMES || deadline_frames_out != 0) begin
      fail($sformatf(
           "%0d of %0d refused frames dropped late, %0d sent",
           late_drops,
           REFUSED_FRAMES,
           deadline_frames_out
           ));
    end

    // Refusals mixed with data, backpressure and withdrawals, some frames late
    data_enable = 1'b1;
    refuse_percent = 50;
    deadline_percent = 60;
    ready_percent = 85;
    stall_start_percent = 1;
    control_start_percent = 10;
    withdraw_percent = 5;
    move_percent = 40;
    return_min = 1;
    return_max = 200;
    refused_before_mix = refused_starts;
    while (refused_starts < refused_before_mix + MIXED_REFUSED_FRAMES) @(posedge clk);

    // Moves behind jumbo data frames
    for (int frame = 0; frame < MOVED_FRAMES; frame++) move_behind_data();

    // Drain
    data_enable = 1'b0;
    control_enable = 1'b0;
    withdraw_percent = 0;
    refuse_percent = 0;
    wait_drained();
    repeat (20) @(posedge clk);

    if (order.size() != 0) fail("frames taken in but never sent");
    if (timed_offers < LATENCY_OFFERS / 2) fail("too few control frames offered to an idle port");
    foreach (timed_phases[phase]) begin
      if (timed_phases[phase] == 0) fail($sformatf("no idle offer made in phase %0d", phase));
    end
    if (withdrawals == 0 || wait_fills == 0 || first_beat_refused == 0 || stamp_wraps == 0) begin
      fail("withdrawal, wait fill, refused first beat or timestamp wrap never seen");
    end
    if (resets_done != MID_RESETS) fail("resets in traffic not all done");
    if (headless_beats == 0) fail("no headless MAC beats after a reset");
    if (late_drops <= REFUSED_FRAMES || prompt_retries == 0 || sent_after_refusal == 0 ||
        deadline_frames_out == 0) begin
      fail("late drop, prompt retry or start after a refusal missing in mixed traffic");
    end
    if (moves < MOVED_FRAMES || moved_frames_out < MOVED_FRAMES || data_held_for_move == 0) begin
      fail("moved control frame or data held for one missing");
    end

    $display("%s: %0d data frames and %0d control frames out, %0d resets in traffic", NAME,
             data_frames_out, control_frames_out, resets_done);
    $display("%s: %0d headless MAC beats dropped after reset", NAME, headless_beats);
    $display("%s: %0d withdrawals, %0d wait fills, %0d first beats refused at phase 0", NAME,
             withdrawals, wait_fills, first_beat_refused);
    $display("%s: ctl_valid_i at an idle boundary to first beat at ds_out: at most %0d cycles",
             NAME, control_latency_max);
    $display(
      "%s: %0d refused starts, %0d prompt retries, %0d frames dropped late, %0d sent after a refusal",
      NAME, refused_starts, prompt_retries, late_drops, sent_after_refusal);
    $display(
      "%s: %0d moves, %0d moved frames out, behind a jumbo frame at most %0d cycles after the move",
      NAME, moves, moved_frames_out, moved_delay_max);
    done = 1'b1;
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
