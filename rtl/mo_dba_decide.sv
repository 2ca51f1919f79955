// DBA decision: the new context state, the grant and its charge for one
// operation, once the buckets are refilled and the size is known. A grant that
// is wanted but finds no output credit is kept as the pending request with
// nothing in service, and the issue operation serves it later. The state
// without the grant's changes goes out as well, for the write stage to store
// if registration has retired the epoch by then. The buckets, the last refill
// time and the pending lengths are put together in the write stage.
module mo_dba_decide
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_dba_pkg::*;
(
  input  op_t                         op_i,
  input  context_state_t              state_i,
  input  bytes_t                      request_total_i,
  input  grant_time_t                 elapsed_i,
  // size the refilled buckets allow
  input  bytes_t                      size_total_i,
  input  bytes_t                      size_committed_i,
  input  logic                        size_sufficient_i,
  input  logic           [QLEN_W-1:0] unused_i,
  input  sla_entry_t                  sla_i,
  input  llid_entry_t                 entry_i,
  input  cal_count_t                  cal_count_i,
  input  logic                        live_i,
  input  logic                        enable_i,
  input  logic                        credit_i,
  output logic                        grant_o,
  output context_state_t              context_o,
  output context_state_t              ungranted_o,
  output grant_head_t                 request_o,
  output charge_t                     charge_o
);

  logic unused_fields;
  assign unused_fields = ^{op_i.bytes, sla_i.reserved, sla_i.excess_cap, sla_i.max_window,
                           sla_i.pir_rate, sla_i.cir_rate, sla_i.pir_depth, sla_i.cir_depth,
                           entry_i.reserved, entry_i.service_interval, entry_i.sla_index};

  logic        epoch_match;
  logic        class_sizes;
  logic        class_polls;
  logic        idle;
  logic        sized;
  logic        poll_due;
  logic        wanted;
  grant_kind_e kind;

  assign epoch_match = state_i.active && state_i.epoch == op_i.epoch;
  assign class_sizes = entry_i.enable && sla_i.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT};
  assign class_polls = entry_i.enable && (class_sizes ||
      (sla_i.sla_class == CLASS_FIXED && cal_count_i == '0));
  assign idle = !state_i.in_service && !state_i.pending_valid;
  assign sized = request_total_i != '0 && class_sizes && enable_i && live_i;
  assign poll_due = state_i.poll_due || elapsed_i >= entry_i.poll_interval ||
      (op_i.restart_poll && idle);

  always_comb begin
    context_state_t word;

    word      = state_i;
    context_o = word;
    wanted    = 1'b0;
    kind      = GRANT_DYNAMIC;
    unique case (op_i.kind)
      OP_ACTIVATE: begin
        context_o            = '0;
        context_o.epoch      = op_i.epoch;
        context_o.active     = 1'b1;
        context_o.poll_due   = 1'b1;
        context_o.last_grant = op_i.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W];
      end
      OP_DEREGISTER: begin
        context_o       = '0;
        context_o.epoch = op_i.epoch;
      end
      OP_REPORT: begin
        if (epoch_match && live_i) begin
          if (word.in_service) begin
            context_o.pending_valid = 1'b1;
          end else begin
            context_o.pending_valid = 1'b0;
            wanted = sized;
          end
        end
      end
      OP_COMPLETION: begin
        if (epoch_match && word.in_service && word.tag == op_i.tag) begin
          context_o.in_service = 1'b0;
          context_o.pending_valid = 1'b0;
          wanted = word.pending_valid && sized;
        end
      end
      OP_REFUND: begin
      end
      OP_ISSUE: begin
        if (word.active && word.pending_valid && !word.in_service) begin
          context_o.pending_valid = 1'b0;
          wanted = sized;
        end
      end
      OP_SWEEP: begin
        if (word.active) begin
          context_o.poll_due = poll_due;
          wanted = poll_due && idle && class_polls && enable_i && live_i;
          kind = GRANT_POLL;
        end
      end
    endcase

    grant_o = wanted && credit_i;

    // No credit: keep the request for the issue operation. A poll is simply
    // not sent, and its mark stays for the next visit.
    if (wanted && !credit_i && kind == GRANT_DYNAMIC) begin
      context_o.pending_valid = 1'b1;
    end

    ungranted_o = context_o;

    if (grant_o) begin
      context_o.in_service = 1'b1;
      context_o.tag        = word.tag + 1'b1;
      context_o.poll_due   = 1'b0;
      context_o.last_grant = op_i.now_tq[LAST_GRANT_LSB+:LAST_GRANT_W];
    end
  end

  // Grant and its charge
  // Below the minimum grant the LLID gets a REPORT-only grant and keeps its
  // tokens, but what it left of its window still goes to the pool.
  always_comb begin
    request_o              = '0;
    request_o.kind         = kind;
    request_o.llid         = op_i.llid;
    request_o.epoch        = state_i.epoch;
    request_o.tag          = state_i.tag + 1'b1;
    request_o.force_report = '1;
    charge_o               = '0;
    if (kind == GRANT_DYNAMIC) begin
      if (entry_i.force_report != '0) begin
        request_o.force_report = entry_i.force_report;
      end
      if (size_sufficient_i) begin
        request_o.total_bytes = size_total_i;
        charge_o.cir_take     = size_committed_i;
        if (sla_i.sla_class == CLASS_BEST_EFFORT) begin
          charge_o.pir_take  = size_total_i;
          charge_o.pool_draw = 1'b1;
        end
      end
      charge_o.pool_give = unused_i;
    end
  end

endmodule
