// Registration outputs: queues to ranging, the DBA, the timeline and the GATE
// builder. REGISTERs handed to the builder wait in the sent queue for their
// register_sent_i pulse, which the arbiter turns into a REGISTER_ACK grant.
// The ACK and REGISTER queues hold only the fields that vary, and the rest
// is filled in at their heads.
module mo_registration_outputs
  import mo_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // range events
  input  logic                 range_push_i,
  input  range_event_t         range_i,
  output logic                 range_room_o,
  output logic                 range_valid_o,
  input  logic                 range_ready_i,
  output range_event_t         range_o,
  // activations and deregistrations
  input  logic                 control_push_i,
  input  llid_ctrl_t           control_i,
  output logic                 control_room_o,
  output logic                 llid_ctrl_valid_o,
  input  logic                 llid_ctrl_ready_i,
  output llid_ctrl_t           llid_ctrl_o,
  // REGISTER_ACK grants
  input  logic                 ack_push_i,
  input  llid_t                ack_llid_i,
  input  epoch_t               ack_epoch_i,
  output logic                 ack_room_o,
  output logic                 ack_grant_valid_o,
  input  logic                 ack_grant_ready_i,
  output grant_req_t           ack_grant_o,
  // REGISTERs
  input  logic                 emit_i,
  input  register_flag_e       emit_flag_i,
  input  llid_t                emit_llid_i,
  input  epoch_t               emit_epoch_i,
  input  mac_t                 emit_mac_i,
  input  logic           [7:0] emit_pending_i,
  output logic                 register_room_o,
  output logic                 register_valid_o,
  input  logic                 register_ready_i,
  output register_desc_t       register_o,
  // REGISTERs the builder has sent
  input  logic                 register_sent_i,
  output logic                 sent_valid_o,
  output logic                 sent_accept_o,
  output llid_t                sent_llid_o,
  output epoch_t               sent_epoch_o,
  input  logic                 sent_pop_i,
  // a REGISTER not yet sent, or one on its way
  output logic                 register_busy_o
);

  `include "mo_assert.svh"

  localparam int unsigned OUTPUT_DEPTH = 4;
  localparam int unsigned REGISTER_DEPTH = 4;
  localparam int unsigned SENT_DEPTH = 4;
  localparam int unsigned OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int unsigned REGISTER_COUNT_W = $clog2(REGISTER_DEPTH + 1);
  localparam int unsigned SENT_COUNT_W = $clog2(SENT_DEPTH + 1);

  typedef struct packed {
    logic   accept;
    llid_t  llid;
    epoch_t epoch;
  } sent_entry_t;

  typedef enum logic [1:0] {
    EMIT_ACCEPT,
    EMIT_REFUSE,
    EMIT_DEREGISTER
  } emit_kind_e;

  typedef struct packed {
    emit_kind_e kind;
    llid_t      llid;
    epoch_t     epoch;
    mac_t       mac;
    logic [7:0] pending_grants;
  } emit_t;

  typedef struct packed {
    llid_t  llid;
    epoch_t epoch;
  } ack_entry_t;

  // Range, control and ACK queues
  logic                            range_push_ready;
  logic                            control_push_ready;
  logic                            ack_push_ready;
  logic       [OUTPUT_COUNT_W-1:0] range_count;
  logic       [OUTPUT_COUNT_W-1:0] control_count;
  logic       [OUTPUT_COUNT_W-1:0] ack_count;
  ack_entry_t                      ack_push_data;
  ack_entry_t                      ack_head;

  assign ack_push_data.llid  = ack_llid_i;
  assign ack_push_data.epoch = ack_epoch_i;

  mo_fifo #(
    .WIDTH($bits(range_event_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_range_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(range_push_i),
    .push_ready_o(range_push_ready),
    .push_data_i (range_i),
    .pop_valid_o (range_valid_o),
    .pop_ready_i (range_ready_i),
    .pop_data_o  (range_o),
    .count_o     (range_count)
  );

  mo_fifo #(
    .WIDTH($bits(llid_ctrl_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_control_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(control_push_i),
    .push_ready_o(control_push_ready),
    .push_data_i (control_i),
    .pop_valid_o (llid_ctrl_valid_o),
    .pop_ready_i (llid_ctrl_ready_i),
    .pop_data_o  (llid_ctrl_o),
    .count_o     (control_count)
  );

  mo_fifo #(
    .WIDTH($bits(ack_entry_t)),
    .DEPTH(OUTPUT_DEPTH)
  ) u_ack_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(ack_push_i),
    .push_ready_o(ack_push_ready),
    .push_data_i (ack_push_data),
    .pop_valid_o (ack_grant_valid_o),
    .pop_ready_i (ack_grant_ready_i),
    .pop_data_o  (ack_head),
    .count_o     (ack_count)
  );

  always_comb begin
    ack_grant_o       = '0;
    ack_grant_o.kind  = GRANT_REG_ACK;
    ack_grant_o.llid  = ack_head.llid;
    ack_grant_o.epoch = ack_head.epoch;
  end

  assign range_room_o   = range_push_ready;
  assign control_room_o = control_push_ready;
  assign ack_room_o     = ack_push_ready;

  // REGISTERs as queued
  // A refusal carries no LLID and epoch, so its queue entry is cleared of both.
  emit_t emit_data;

  always_comb begin
    emit_data.llid           = emit_llid_i;
    emit_data.epoch          = emit_epoch_i;
    emit_data.mac            = emit_mac_i;
    emit_data.pending_grants = emit_pending_i;
    case (emit_flag_i)
      REG_FLAG_REFUSE: begin
        emit_data.kind  = EMIT_REFUSE;
        emit_data.llid  = '0;
        emit_data.epoch = '0;
      end
      REG_FLAG_DEREGISTER: begin
        emit_data.kind = EMIT_DEREGISTER;
      end
      default: begin
        emit_data.kind = EMIT_ACCEPT;
      end
    endcase
  end

  // REGISTER queue
  // A REGISTER goes to the builder only while its sent entry has room.
  logic                               register_push_ready;
  logic                               register_head_valid;
  emit_t                              register_head;
  logic        [REGISTER_COUNT_W-1:0] register_count;
  logic                               sent_push;
  logic                               sent_push_ready;
  sent_entry_t                        sent_push_data;
  sent_entry_t                        sent_head;
  logic                               sent_head_valid;
  logic        [    SENT_COUNT_W-1:0] sent_count;
  logic        [    SENT_COUNT_W-1:0] sent_pending_q;

  mo_fifo #(
    .WIDTH($bits(emit_t)),
    .DEPTH(REGISTER_DEPTH)
  ) u_register_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(emit_i),
    .push_ready_o(register_push_ready),
    .push_data_i (emit_data),
    .pop_valid_o (register_head_valid),
    .pop_ready_i (sent_push),
    .pop_data_o  (register_head),
    .count_o     (register_count)
  );

  always_comb begin
    register_o.llid_wire       = WIRE_LLID_W'(register_head.llid);
    register_o.destination_mac = register_head.mac;
    register_o.pending_grants  = register_head.pending_grants;
    register_o.epoch           = register_head.epoch;
    case (register_head.kind)
      EMIT_REFUSE: begin
        register_o.llid_wire = LLID_BROADCAST;
        register_o.flag      = REG_FLAG_REFUSE;
      end
      EMIT_DEREGISTER: begin
        register_o.flag = REG_FLAG_DEREGISTER;
      end
      default: begin
        register_o.flag = REG_FLAG_ACCEPT;
      end
    endcase
  end

  assign register_room_o = register_push_ready;

  assign register_valid_o = register_head_valid && sent_push_ready;
  assign sent_push = register_valid_o && register_ready_i;
  assign sent_push_data.accept = register_head.kind == EMIT_ACCEPT;
  assign sent_push_data.llid = register_head.llid;
  assign sent_push_data.epoch = register_head.epoch;

  // Sent queue, in the order the builder sends
  mo_fifo #(
    .WIDTH($bits(sent_entry_t)),
    .DEPTH(SENT_DEPTH)
  ) u_sent_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(sent_push),
    .push_ready_o(sent_push_ready),
    .push_data_i (sent_push_data),
    .pop_valid_o (sent_head_valid),
    .pop_ready_i (sent_pop_i),
    .pop_data_o  (sent_head),
    .count_o     (sent_count)
  );

  // Pulses of register_sent_i not yet applied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_pending_q <= '0;
    end else if (register_sent_i && !sent_pop_i) begin
      sent_pending_q <= sent_pending_q + 1'b1;
    end else if (sent_pop_i && !register_sent_i) begin
      sent_pending_q <= sent_pending_q - 1'b1;
    end
  end

  assign sent_valid_o = sent_pending_q != '0;
  assign sent_accept_o = sent_head.accept;
  assign sent_llid_o = sent_head.llid;
  assign sent_epoch_o = sent_head.epoch;

  assign register_busy_o = register_count != '0 || sent_count != '0;

  logic unused_counts;

  assign unused_counts = ^{range_count, control_count, ack_count, sent_head_valid};

  // Assertions
  `MO_ASSERT_KNOWN(range_ready_known_a, range_ready_i)
  `MO_ASSERT_KNOWN(control_ready_known_a, llid_ctrl_ready_i)
  `MO_ASSERT_KNOWN(ack_ready_known_a, ack_grant_ready_i)
  `MO_ASSERT_KNOWN(register_ready_known_a, register_ready_i)
  `MO_ASSERT_KNOWN(register_sent_known_a, register_sent_i)

  `MO_ASSERT_HANDSHAKE(range_handshake_a, range_valid_o, range_ready_i, range_o)
  `MO_ASSERT_HANDSHAKE(control_handshake_a, llid_ctrl_valid_o, llid_ctrl_ready_i, llid_ctrl_o)
  `MO_ASSERT_HANDSHAKE(ack_handshake_a, ack_grant_valid_o, ack_grant_ready_i, ack_grant_o)
  `MO_ASSERT_HANDSHAKE(register_handshake_a, register_valid_o, register_ready_i, register_o)

  // The arbiter pushes only into room it has checked
  `MO_ASSERT(range_room_a, range_push_i |-> range_push_ready)
  `MO_ASSERT(control_room_a, control_push_i |-> control_push_ready)
  `MO_ASSERT(ack_room_a, ack_push_i |-> ack_push_ready)
  `MO_ASSERT(register_room_a, emit_i |-> register_push_ready)

  // Every register_sent_i belongs to a REGISTER the builder holds
  `MO_ASSERT(sent_expected_a, register_sent_i |-> sent_pending_q < sent_count)
  `MO_ASSERT(sent_pending_range_a, sent_pending_q <= sent_count)

  `MO_COVER(register_queue_full_c, register_count == REGISTER_COUNT_W'(REGISTER_DEPTH))

endmodule
