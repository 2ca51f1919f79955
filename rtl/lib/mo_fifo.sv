// Flop FIFO with first-word fall-through.
// Entries live in a packed array indexed by wrapping read and write pointers,
// so any depth works and synthesis never infers a memory. Both flags are
// registered from the next count, which keeps pop_ready_i off the push_ready_o
// path. push_ready_o is low in reset and in the first cycle after it.
module mo_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       push_valid_i,
  output logic                       push_ready_o,
  input  logic [          WIDTH-1:0] push_data_i,
  output logic                       pop_valid_o,
  input  logic                       pop_ready_i,
  output logic [          WIDTH-1:0] pop_data_o,
  output logic [$clog2(DEPTH+1)-1:0] count_o
);

  `include "mo_assert.svh"

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  `MO_STATIC_ASSERT(DEPTH >= 1 && WIDTH >= 1, "mo_fifo: DEPTH and WIDTH must be at least 1")

  logic [DEPTH-1:0][WIDTH-1:0] data_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic push_ready_q;
  logic pop_valid_q;
  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_q;
  assign pop  = pop_valid_q && pop_ready_i;

  // Next count
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      push_ready_q <= 1'b0;
      pop_valid_q  <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      count_q      <= count_d;
      push_ready_q <= count_d != FULL_COUNT;
      pop_valid_q  <= count_d != '0;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[write_ptr_q] <= push_data_i;
    end
  end

  assign push_ready_o = push_ready_q;
  assign pop_valid_o  = pop_valid_q;
  assign pop_data_o   = data_q[read_ptr_q];
  assign count_o      = count_q;

  // Assertions
  `MO_ASSERT_KNOWN(push_valid_known_a, push_valid_i)
  `MO_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `MO_ASSERT_KNOWN(push_data_known_a, push_data_i, push_valid_i)
  `MO_ASSERT_HANDSHAKE(push_handshake_a, push_valid_i, push_ready_o, push_data_i)
  `MO_ASSERT_HANDSHAKE(pop_handshake_a, pop_valid_o, pop_ready_i, pop_data_o)
  `MO_ASSERT(no_overflow_a, push |-> count_q != FULL_COUNT)
  `MO_ASSERT(no_underflow_a, pop |-> count_q != '0)
  `MO_ASSERT(ready_not_full_a, push_ready_q |-> count_q != FULL_COUNT)
  `MO_ASSERT(valid_not_empty_a, pop_valid_q == (count_q != '0))

  // Range checks, where the widths leave room for a bad value
  if (2 ** COUNT_W != DEPTH + 1) begin : g_count_range
    `MO_ASSERT(count_range_a, count_q <= FULL_COUNT)
  end
  if (DEPTH != 2 ** PTR_W) begin : g_pointer_range
    `MO_ASSERT(pointers_in_range_a, write_ptr_q <= LAST_PTR && read_ptr_q <= LAST_PTR)
  end

  `MO_COVER(full_c, count_q == FULL_COUNT)
  `MO_COVER(push_pop_c, push && pop)

endmodule
