// Registration state: the LLID table and the active and epoch vectors that
// every unit reads. The table holds one word per LLID (state, epoch, MAC,
// pending grants, last-seen time) in RAM, read by the arbiter and the
// watchdog walk and written only by the arbiter. The vectors are flop
// copies of the state and epoch, updated with every write.
module mo_registration_state
  import mo_pkg::*;
  import mo_registration_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // reset walk over the table
  input  logic                       init_done_i,
  input  llid_t                      init_llid_i,
  // one read or one write a cycle, the word comes back in the next cycle
  input  logic                       read_i,
  input  llid_t                      read_llid_i,
  input  logic                       write_i,
  input  llid_t                      write_llid_i,
  input  llid_word_t                 write_word_i,
  output llid_word_t                 word_o,
  // every LLID
  output logic       [NUM_LLIDS-1:0] active_vector_o,
  output epoch_t     [NUM_LLIDS-1:0] epoch_vector_o
);

  `include "mo_assert.svh"

  // LLID table
  logic       table_req;
  logic       table_we;
  llid_t      table_addr;
  llid_word_t table_wdata;

  always_comb begin
    table_req   = read_i || write_i;
    table_we    = write_i;
    table_addr  = write_i ? write_llid_i : read_llid_i;
    table_wdata = write_word_i;
    if (!init_done_i) begin
      table_req   = 1'b1;
      table_we    = 1'b1;
      table_addr  = init_llid_i;
      table_wdata = '0;
    end
  end

  mo_ram_sp #(
    .DEPTH(MAX_LLIDS),
    .WIDTH(LLID_WORD_W)
  ) u_table (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (table_req),
    .we_i   (table_we),
    .addr_i (table_addr),
    .wdata_i(table_wdata),
    .rdata_o(word_o)
  );

  // Vectors
  // Active and the epoch move in the same cycle at a deregistration
  logic   [NUM_LLIDS-1:0] active_q;
  epoch_t [NUM_LLIDS-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      epoch_q  <= '0;
    end else begin
      for (int l = 0; l < NUM_LLIDS; l++) begin
        if (write_i && write_llid_i == llid_t'(l)) begin
          active_q[l] <= write_word_i.state == LLID_ACTIVE;
          epoch_q[l]  <= write_word_i.epoch;
        end
      end
    end
  end

  assign active_vector_o = active_q;
  assign epoch_vector_o  = epoch_q;

  // Assertions
`ifndef SYNTHESIS
  // The previous cycle is kept in flops rather than taken with $past, which
  // the simulator gets wrong in generate loops
  logic   [NUM_LLIDS-1:0] active_fall_legal;
  logic   [NUM_LLIDS-1:0] epoch_legal;
  logic   [NUM_LLIDS-1:0] active_before_q;
  epoch_t [NUM_LLIDS-1:0] epoch_before_q;

  always_comb begin
    for (int l = 0; l < NUM_LLIDS; l++) begin
      epoch_legal[l] = epoch_q[l] == epoch_before_q[l] || epoch_q[l] == epoch_before_q[l] + 1'b1;
      active_fall_legal[l] = !(active_before_q[l] && !active_q[l]) ||
                             epoch_q[l] == epoch_before_q[l] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_before_q  <= epoch_q;
    active_before_q <= active_q;
  end
`endif

  `MO_ASSERT(read_or_write_a, !(read_i && write_i))
  `MO_ASSERT(llid_in_range_a, write_i |-> 32'(write_llid_i) < NUM_LLIDS)
  `MO_ASSERT(state_known_a, write_i |-> write_word_i.state != 2'd3)
  `MO_ASSERT(epoch_steps_only_a, epoch_legal == '1)
  `MO_ASSERT(active_falls_with_epoch_a, active_fall_legal == '1)

endmodule
