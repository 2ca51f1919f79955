// Ethernet CRC-32 step functions
package mo_crc32_pkg;

  localparam int unsigned CRC_W = 32;
  localparam int unsigned BEAT_BYTES = 4;

  // Reflected form of polynomial 0x04C11DB7
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;

  // Register value after a frame and its correct FCS
  localparam logic [CRC_W-1:0] RESIDUE = 32'hDEBB_20E3;

  function automatic logic [CRC_W-1:0] crc32_byte(input logic [CRC_W-1:0] state,
                                                  input logic [7:0] data);
    logic [CRC_W-1:0] next;
    next = state ^ {24'h0, data};
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      next = (next >> 1) ^ ({CRC_W{next[0]}} & POLY_REFLECTED);
    end
    return next;
  endfunction

  // Fold the enabled bytes of one beat, byte 0 first. Every prefix is
  // computed from the same chain and the last enabled one is picked, so the
  // XOR network stays flat and the keep select is one mux at the end.
  function automatic logic [CRC_W-1:0] crc32_step(input logic [CRC_W-1:0] state,
                                                  input logic [8*BEAT_BYTES-1:0] data,
                                                  input logic [BEAT_BYTES-1:0] keep);
    logic [CRC_W-1:0] chain;
    logic [CRC_W-1:0] result;
    chain  = state;
    result = state;
    for (int unsigned byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      chain = crc32_byte(chain, data[8*byte_index+:8]);
      if (keep[byte_index]) begin
        result = chain;
      end
    end
    return result;
  endfunction

endpackage
