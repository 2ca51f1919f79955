// Downstream mux: merges control frames from the GATE builder into the MAC data stream.
// Both sources feed a two-entry output FIFO and switch only between frames, and a waiting
// control frame blocks data, as does a moved GATE that the builder reports on its way back.
// A control frame is taken in a phase 4 cycle with the FIFO empty, so its first beat is at
// the head for phase 0, and that beat is shown in that one cycle only.
// If the PCS refuses it, we discard the beat and hand the frame back to the builder, which
// checks its deadline again. The timestamp, wait time and FCS are filled in as the later beats
// enter the FIFO, and the later beats are taken only once the PCS has accepted the first.
module mo_ds_mux
  import mo_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  time_t             now_i,
  // data from MAC
  input  logic              ds_in_valid_i,
  output logic              ds_in_ready_o,
  input  logic       [31:0] ds_in_data_i,
  input  logic       [ 3:0] ds_in_keep_i,
  input  logic              ds_in_sof_i,
  input  logic              ds_in_eof_i,
  input  wire_llid_t        ds_in_llid_i,
  // control frames from GATE builder
  input  logic              ctl_valid_i,
  output logic              ctl_ready_o,
  input  logic       [31:0] ctl_data_i,
  input  logic              ctl_sof_i,
  input  logic              ctl_eof_i,
  input  wire_llid_t        ctl_llid_i,
  input  logic              ctl_wait_fill_i,
  input  tq_t               ctl_wait_target_i,
  input  logic              ctl_coming_i,
  output logic              ctl_started_o,
  output logic              ctl_refused_o,
  // to PCS
  output logic              ds_out_valid_o,
  input  logic              ds_out_ready_i,
  output logic       [31:0] ds_out_data_o,
  output logic       [ 3:0] ds_out_keep_o,
  output logic              ds_out_sof_o,
  output logic              ds_out_eof_o,
  output wire_llid_t        ds_out_llid_o
);

  `include "mo_assert.svh"

  import mo_mpcp_pkg::*;
  import mo_crc32_pkg::crc32_step;

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BEAT_BYTES = 4;
  localparam int unsigned CTL_BEAT_W = 4;
  localparam logic [CTL_BEAT_W-1:0] STAMP_BEAT = CTL_BEAT_W'(TIMESTAMP_BEAT);
  localparam logic [CTL_BEAT_W-1:0] WAIT_BEAT = CTL_BEAT_W'(GATE_OFS_WAIT_TIME / BEAT_BYTES);
  localparam logic [CTL_BEAT_W-1:0] CRC_BEAT = CTL_BEAT_W'(FCS_BEAT);
  localparam logic [CTL_BEAT_W-1:0] LAST_CTL_BEAT = CRC_BEAT - 1'b1;

  typedef enum logic [1:0] {
    MUX_IDLE,
    MUX_DATA,
    MUX_CONTROL,
    MUX_CONTROL_DRAIN
  } mux_state_e;

  typedef struct packed {
    logic        control;
    logic [31:0] data;
    logic [3:0]  keep;
    logic        sof;
    logic        eof;
    wire_llid_t  llid;
  } out_beat_t;

  mux_state_e                   state_q;
  mux_state_e                   state_d;
  logic       [ CTL_BEAT_W-1:0] ctl_beat_q;

  // Output FIFO
  out_beat_t                    mac_beat;
  logic                         push_ready;
  logic                         push_valid;
  out_beat_t                    push_beat;
  logic                         pop_valid;
  logic                         pop_ready;
  out_beat_t                    head;
  logic                         head_first;
  logic       [OUT_COUNT_W-1:0] out_count;
  logic                         head_held;
  logic                         sent;

  // Transfers
  logic                         ctl_start_slot;
  logic                         data_take;
  logic                         data_push;
  logic                         ctl_take;
  logic                         ctl_first;
  logic                         crc_take;
  logic                         control_sof_sent;
  logic                         control_sof_refused;
  logic                         control_eof_sent;

  // Control frame fields
  logic       [           31:0] ctl_beat;
  logic       [           31:0] crc_q;
  logic       [           31:0] crc_state;
  wire_llid_t                   ctl_llid_q;
  logic                         wait_fill_q;
  tq_t                          wait_target_q;
  tq_t                          stamp_q;
  tq_t                          wait_time_q;
  logic                         started_q;
  logic                         started_pulse_q;
  logic                         refused_pulse_q;

  // Source selection
  // Ready to the builder does not depend on its valid, and ready to the MAC depends only on
  // the builder's valid and coming flag, so no path runs from ds_out_ready_i to either input.
  assign ctl_start_slot = state_q == MUX_IDLE && now_i.phase == LAST_PHASE && out_count == '0;
  assign ctl_ready_o = push_ready &&
      (ctl_start_slot || (state_q == MUX_CONTROL && started_q && ctl_beat_q <= LAST_CTL_BEAT));
  assign ds_in_ready_o = push_ready &&
      (state_q == MUX_DATA || (state_q == MUX_IDLE && !ctl_valid_i && !ctl_coming_i));

  assign data_take = ds_in_valid_i && ds_in_ready_o;
  assign data_push = data_take && (state_q == MUX_DATA || ds_in_sof_i);
  assign ctl_take = ctl_valid_i && ctl_ready_o;
  assign ctl_first = ctl_take && state_q == MUX_IDLE;
  assign crc_take = state_q == MUX_CONTROL && ctl_beat_q == CRC_BEAT && push_ready;

  // Control beat fill
  always_comb begin
    ctl_beat = ctl_data_i;
    if (state_q == MUX_CONTROL && ctl_beat_q == STAMP_BEAT) begin
      ctl_beat = field32_beat(stamp_q);
    end
    if (state_q == MUX_CONTROL && ctl_beat_q == WAIT_BEAT && wait_fill_q) begin
      ctl_beat = field32_beat(wait_time_q);
    end
  end

  // FIFO input
  assign mac_beat = '{
      control: 1'b0,
      data: ds_in_data_i,
      keep: ds_in_keep_i,
      sof: ds_in_sof_i,
      eof: ds_in_eof_i,
      llid: ds_in_llid_i
    };

  always_comb begin
    push_beat = mac_beat;
    if (ctl_take) begin
      push_beat = '{
        control: 1'b1,
        data: ctl_beat,
        keep: '1,
        sof: ctl_first,
        eof: 1'b0,
        llid: ctl_first ? ctl_llid_i : ctl_llid_q
      };
    end else if (crc_take) begin
      push_beat = '{
        control: 1'b1,
        data: crc_q,
        keep: '1,
        sof: 1'b0,
        eof: 1'b1,
        llid: ctl_llid_q
      };
    end
  end

  // A MAC beat outside a frame is taken and dropped, so after reset the MAC can finish the
  // frame it was sending without it reaching the PCS headless.
  assign push_valid = data_push || ctl_take || crc_take;

  mo_fifo #(
    .WIDTH($bits(out_beat_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid),
    .push_ready_o(push_ready),
    .push_data_i (push_beat),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready),
    .pop_data_o  (head),
    .count_o     (out_count)
  );

  // PCS side
  // The first beat of a control frame leaves the FIFO in its phase 0 cycle whether the PCS
  // takes it or not. A refused beat is dropped, because holding it to a later phase 0 would
  // send the GATE without a fresh deadline check.
  assign head_first = head.control && head.sof;
  assign head_held = head_first && now_i.phase != '0;
  assign ds_out_valid_o = pop_valid && !head_held;
  assign pop_ready = (ds_out_ready_i || head_first) && !head_held;
  assign sent = ds_out_valid_o && ds_out_ready_i;
  assign control_sof_sent = sent && head_first;
  assign control_sof_refused = ds_out_valid_o && !ds_out_ready_i && head_first;
  assign control_eof_sent = sent && head.control && head.eof;

  assign ds_out_data_o = head.data;
  assign ds_out_keep_o = head.keep;
  // Start and end are held low without valid, because the FIFO storage has
  // no reset and an idle port must still show known framing after reset.
  assign ds_out_sof_o = ds_out_valid_o && head.sof;
  assign ds_out_eof_o = ds_out_valid_o && head.eof;
  assign ds_out_llid_o = head.llid;

  // Frame state
  always_comb begin
    state_d = state_q;
    case (state_q)
      MUX_IDLE: begin
        if (ctl_first) begin
          state_d = MUX_CONTROL;
        end else if (data_push && !ds_in_eof_i) begin
          state_d = MUX_DATA;
        end
      end
      MUX_DATA: begin
        if (data_take && ds_in_eof_i) begin
          state_d = MUX_IDLE;
        end
      end
      MUX_CONTROL: begin
        if (control_sof_refused) begin
          state_d = MUX_IDLE;
        end else if (crc_take) begin
          state_d = MUX_CONTROL_DRAIN;
        end
      end
      MUX_CONTROL_DRAIN: begin
        if (control_eof_sent) begin
          state_d = MUX_IDLE;
        end
      end
      default: state_d = MUX_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= MUX_IDLE;
      ctl_beat_q      <= '0;
      started_q       <= 1'b0;
      started_pulse_q <= 1'b0;
      refused_pulse_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (ctl_first) begin
        ctl_beat_q <= CTL_BEAT_W'(1);
      end else if (ctl_take) begin
        ctl_beat_q <= ctl_beat_q + 1'b1;
      end
      if (ctl_first) begin
        started_q <= 1'b0;
      end else if (control_sof_sent) begin
        started_q <= 1'b1;
      end
      started_pulse_q <= control_sof_sent;
      refused_pulse_q <= control_sof_refused;
    end
  end

  assign ctl_started_o = started_pulse_q;
  assign ctl_refused_o = refused_pulse_q;

  // Frame check sequence
  // The register goes back to its start value as the FCS beat is queued, or in the cycle
  // after a refused start, which keeps the phase compare behind ctl_first and the PCS ready
  // out of the CRC path.
  assign crc_state = ~crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= ~mo_crc32_pkg::INIT;
    end else if (crc_take || refused_pulse_q) begin
      crc_q <= ~mo_crc32_pkg::INIT;
    end else if (ctl_take) begin
      crc_q <= ~crc32_step(crc_state, ctl_beat, '1);
    end
  end

  // Timestamp and wait time
  always_ff @(posedge clk_i) begin
    if (ctl_first) begin
      ctl_llid_q    <= ctl_llid_i;
      wait_fill_q   <= ctl_wait_fill_i;
      wait_target_q <= ctl_wait_target_i;
    end
    if (control_sof_sent) begin
      stamp_q <= now_i.tq + PCS_TX_LATENCY_TQ;
    end
    wait_time_q <= wait_target_q - stamp_q;
  end

  // Assertions
  `MO_ASSERT_KNOWN(ds_in_valid_known_a, ds_in_valid_i)
  `MO_ASSERT_KNOWN(ctl_valid_known_a, ctl_valid_i)
  `MO_ASSERT_KNOWN(ctl_coming_known_a, ctl_coming_i)
  `MO_ASSERT_KNOWN(ds_out_ready_known_a, ds_out_ready_i)
  `MO_ASSERT_KNOWN(ds_in_beat_known_a, mac_beat, ds_in_valid_i)
  `MO_ASSERT_KNOWN(ctl_beat_known_a, {ctl_data_i, ctl_sof_i, ctl_eof_i, ctl_llid_i}, ctl_valid_i)
  `MO_ASSERT_HANDSHAKE(ds_in_handshake_a, ds_in_valid_i, ds_in_ready_o, mac_beat)
  `MO_ASSERT(ds_in_framing_a, data_take && state_q == MUX_DATA |-> !ds_in_sof_i)

  // The builder may withdraw a first beat, and a later one only when its start was refused
  `MO_ASSERT(ctl_hold_a,
             ctl_valid_i && !ctl_ready_o && !ctl_sof_i && !ctl_refused_o |=> ctl_valid_i)
  `MO_ASSERT(ctl_stable_a, ctl_valid_i && !ctl_ready_o && !ctl_sof_i && !ctl_refused_o |=> $stable
                           (ctl_data_i))
  `MO_ASSERT(ctl_unbroken_a, state_q == MUX_CONTROL && ctl_beat_q <= LAST_CTL_BEAT |-> ctl_valid_i)
  `MO_ASSERT(ctl_sof_framing_a, ctl_take |-> ctl_sof_i == (state_q == MUX_IDLE))
  `MO_ASSERT(ctl_eof_framing_a, ctl_take |-> ctl_eof_i == (ctl_beat_q == LAST_CTL_BEAT))

  `MO_ASSERT(one_source_a, !(data_push && (ctl_take || crc_take)))
  `MO_ASSERT(ds_in_outside_control_a, data_take |-> state_q inside {MUX_IDLE, MUX_DATA})
  `MO_ASSERT(control_blocks_data_a, state_q == MUX_IDLE && ctl_valid_i |-> !ds_in_ready_o)
  `MO_ASSERT(coming_blocks_data_a, state_q == MUX_IDLE && ctl_coming_i |-> !ds_in_ready_o)
  `MO_ASSERT(control_starts_empty_a, ctl_first |-> out_count == '0 && now_i.phase == LAST_PHASE)
  `MO_ASSERT(control_sof_phase_a, ds_out_valid_o && head_first |-> now_i.phase == '0)
  `MO_ASSERT(control_keep_a, ds_out_valid_o && head.control |-> ds_out_keep_o == '1)
  `MO_ASSERT(crc_start_a, ctl_first |-> crc_q == ~mo_crc32_pkg::INIT)
  `MO_ASSERT(stamp_before_beat_a, ctl_take && ctl_beat_q == STAMP_BEAT |-> started_q)
  `MO_ASSERT(wait_before_beat_a, ctl_take && ctl_beat_q == WAIT_BEAT |-> $past(started_q))

  // Every first beat taken is started or refused at the next phase 0, and a refused frame
  // leaves nothing behind
  `MO_ASSERT(start_outcome_a, ctl_first |-> ##2 (ctl_started_o != ctl_refused_o))
  `MO_ASSERT(outcome_after_take_a, ctl_started_o || ctl_refused_o |-> $past(ctl_first, 2))
  `MO_ASSERT(refused_empty_a, ctl_refused_o |-> state_q == MUX_IDLE && out_count == '0)
  `MO_ASSERT(no_later_beat_before_start_a, ctl_take && !ctl_first |-> started_q)

  // Only a first control beat may drop valid before the PCS takes it
  `MO_ASSERT(ds_out_hold_a, ds_out_valid_o && !ds_out_ready_i && !head_first |=> ds_out_valid_o)
  `MO_ASSERT(ds_out_stable_a, ds_out_valid_o && !ds_out_ready_i && !head_first |=> $stable(head))
  `MO_ASSERT_KNOWN(ds_out_known_a, head, ds_out_valid_o)
  `MO_ASSERT_ALWAYS(no_accept_in_reset_a, !rst_ni |-> !ds_in_ready_o && !ctl_ready_o)

  `MO_COVER(control_waits_for_phase_c, state_q == MUX_IDLE && ctl_valid_i && !ctl_start_slot)
  `MO_COVER(data_waits_for_coming_c,
            state_q == MUX_IDLE && ds_in_valid_i && ctl_coming_i && !ctl_valid_i)
  `MO_COVER(headless_beat_dropped_c, data_take && !data_push)
  `MO_COVER(control_first_beat_refused_c, control_sof_refused)
  `MO_COVER(control_refused_twice_c, control_sof_refused ##5 control_sof_refused)

endmodule
