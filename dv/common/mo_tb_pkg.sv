// Testbench helpers: a fixed-sequence random source and a reference CRC-32
package mo_tb_pkg;

  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;

  // Xorshift state, seeded by the testbench
  int unsigned rng_state;

  logic [31:0] crc_table[256];
  bit crc_table_built;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand32() % 100 < percent;
  endfunction

  // Table-driven CRC-32 over the first count bytes, FCS value as sent
  function automatic logic [31:0] crc32_of(byte unsigned bytes[$], int count);
    logic [31:0] value;
    if (!crc_table_built) begin
      for (int unsigned index = 0; index < 256; index++) begin
        value = index;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          value = value[0] ? (value >> 1) ^ CRC_POLY_REFLECTED : value >> 1;
        end
        crc_table[index] = value;
      end
      crc_table_built = 1'b1;
    end
    value = '1;
    for (int index = 0; index < count; index++) begin
      value = (value >> 8) ^ crc_table[(value[7:0]^bytes[index])];
    end
    return ~value;
  endfunction

endpackage
