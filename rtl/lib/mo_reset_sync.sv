// Reset synchronizer: asynchronous assertion, deassertion after two clock edges
module mo_reset_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  `include "mo_assert.svh"

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // Assertions
  `MO_ASSERT_ALWAYS(reset_passes_a, !rst_ni |-> !rst_no)
  `MO_ASSERT_ALWAYS(release_delayed_a, $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2))

endmodule
