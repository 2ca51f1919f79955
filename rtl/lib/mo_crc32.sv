// Ethernet CRC-32 over a 32-bit stream, one beat per cycle
module mo_crc32
  import mo_crc32_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    start_i,
  input  logic                    valid_i,
  input  logic [8*BEAT_BYTES-1:0] data_i,
  input  logic [  BEAT_BYTES-1:0] keep_i,
  output logic [       CRC_W-1:0] crc_o,
  output logic                    residue_ok_o
);

  `include "mo_assert.svh"

  logic [CRC_W-1:0] state;
  logic [CRC_W-1:0] state_next;
  logic [CRC_W-1:0] fcs_q;
  logic             residue_ok_q;

  // The register holds the complemented state, so crc_o is a flop output
  assign state      = start_i ? INIT : ~fcs_q;
  assign state_next = crc32_step(state, data_i, keep_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fcs_q        <= ~INIT;
      residue_ok_q <= 1'b0;
    end else if (valid_i) begin
      fcs_q        <= ~state_next;
      residue_ok_q <= state_next == RESIDUE;
    end
  end

  assign crc_o        = fcs_q;
  assign residue_ok_o = residue_ok_q;

  // Assertions
  `MO_ASSERT_KNOWN(valid_known_a, valid_i)
  `MO_ASSERT_KNOWN(control_known_a, {start_i, keep_i}, valid_i)
  `MO_ASSERT_KNOWN(data_known_a,
                   data_i & {{8{keep_i[3]}}, {8{keep_i[2]}}, {8{keep_i[1]}}, {8{keep_i[0]}}},
                   valid_i)
  `MO_ASSERT(keep_contiguous_a, valid_i |-> keep_i inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})

endmodule
