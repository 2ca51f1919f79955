// Timed GATE queue in RAM. The head is the RAM's read data, which the RAM
// holds until the next read. A push writes the RAM in its own cycle, and the
// next entry is read in any cycle without a push in which the head is empty
// or leaves, so a head that leaves is replaced in the next cycle unless a push
// takes the port.
module mo_gate_builder_timed #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 32
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_valid_i,
  output logic             push_ready_o,
  input  logic [WIDTH-1:0] push_data_i,
  output logic             pop_valid_o,
  input  logic             pop_ready_i,
  output logic [WIDTH-1:0] pop_data_o
);

  `include "mo_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  `MO_STATIC_ASSERT(DEPTH >= 2 && DEPTH == 2 ** PTR_W && PTR_W <= 8,
                    "mo_gate_builder_timed: DEPTH must be a power of two up to 256")

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic               push_ready_q;
  logic               head_valid_q;
  logic               push;
  logic               pop;
  logic               waiting;
  logic               read;

  assign push = push_valid_i && push_ready_q;
  assign pop = head_valid_q && pop_ready_i;

  // Entries written behind the head
  assign waiting = count_q != COUNT_W'(head_valid_q);
  assign read = !push && waiting && (!head_valid_q || pop);

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      push_ready_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q      <= count_d;
      push_ready_q <= count_d != FULL_COUNT;
      head_valid_q <= read || (head_valid_q && !pop);
    end
  end

  // Storage
  mo_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (push || read),
    .we_i   (push),
    .addr_i (push ? write_ptr_q : read_ptr_q),
    .wdata_i(push_data_i),
    .rdata_o(pop_data_o)
  );

  assign push_ready_o = push_ready_q;
  assign pop_valid_o  = head_valid_q;

  // Assertions
  // Entries not read yet, as the pointers see them, wrapping when all are
  logic [PTR_W-1:0] unread;
  assign unread = write_ptr_q - read_ptr_q;

  `MO_ASSERT_KNOWN(push_valid_known_a, push_valid_i)
  `MO_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `MO_ASSERT_KNOWN(push_data_known_a, push_data_i, push_valid_i)
  `MO_ASSERT_HANDSHAKE(push_handshake_a, push_valid_i, push_ready_o, push_data_i)
  `MO_ASSERT_HANDSHAKE(pop_handshake_a, pop_valid_o, pop_ready_i, pop_data_o)
  `MO_ASSERT(no_overflow_a, push |-> count_q != FULL_COUNT)
  `MO_ASSERT(head_counted_a, head_valid_q |-> count_q != '0)
  `MO_ASSERT(ready_not_full_a, push_ready_q |-> count_q != FULL_COUNT)
  `MO_ASSERT(count_range_a, count_q <= FULL_COUNT)
  `MO_ASSERT(pointers_agree_a,
             count_q == COUNT_W'(unread) + COUNT_W'(head_valid_q) || count_q == FULL_COUNT)
  `MO_ASSERT(head_filled_a, !head_valid_q && waiting && !push |=> head_valid_q)

  `MO_COVER(full_c, count_q == FULL_COUNT)
  `MO_COVER(push_holds_read_c, push && waiting && (!head_valid_q || pop))
  `MO_COVER(pop_and_read_c, pop && read)

endmodule
