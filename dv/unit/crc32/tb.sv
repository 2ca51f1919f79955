// Unit test of mo_crc32 and mo_crc32_pkg::crc32_step
module tb;

  `include "mo_tb_draws.svh"
  import mo_crc32_pkg::*;

  localparam int unsigned FRAMES = 3000;
  localparam int unsigned STEP_CHECKS = 20000;
  localparam int unsigned MAX_PAYLOAD = 150;
  localparam logic [31:0] POLY_NORMAL = 32'h04C1_1DB7;
  localparam logic [31:0] CHECK_VALUE = 32'hCBF4_3926;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               start;
  logic               valid;
  logic        [31:0] data;
  logic        [ 3:0] keep;
  logic        [31:0] crc;
  logic               residue_ok;

  string              name;
  int unsigned        seed;
  int unsigned        beats;
  int unsigned        good_frames;
  int unsigned        bad_frames;
  int unsigned        resets;

  always #5 clk = ~clk;

  mo_crc32 u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .start_i     (start),
    .valid_i     (valid),
    .data_i      (data),
    .keep_i      (keep),
    .crc_o       (crc),
    .residue_ok_o(residue_ok)
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Reference model
  // Textbook shift register in normal bit order, fed one bit at a time with
  // each byte least significant bit first. Its state is the bit reverse of
  // the reflected state the design keeps.
  function automatic logic [31:0] ref_byte(logic [31:0] register, logic [7:0] value);
    for (int i = 0; i < 8; i++) begin
      logic feedback;
      feedback = register[31] ^ value[i];
      register = register << 1;
      if (feedback) register = register ^ POLY_NORMAL;
    end
    return register;
  endfunction

  function automatic logic [31:0] reverse32(logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  // FCS as sent, first byte in bits 7:0
  function automatic logic [31:0] ref_fcs(logic [31:0] register);
    return reverse32(~register);
  endfunction

  // Reference state after each prefix of the frame
  logic [7:0] frame_bytes[$];
  logic [31:0] prefix_register[$];

  function automatic void ref_restart();
    frame_bytes.delete();
    prefix_register.delete();
    prefix_register.push_back(32'hFFFF_FFFF);
  endfunction

  function automatic void ref_add(logic [7:0] value);
    frame_bytes.push_back(value);
    prefix_register.push_back(ref_byte(prefix_register[$], value));
  endfunction

  // True when the bytes so far end with the correct FCS of the bytes before it
  function automatic bit ref_residue_ok();
    int unsigned count;
    logic [31:0] tail;
    count = frame_bytes.size();
    if (count < 4) return 1'b0;
    tail = {frame_bytes[count-1], frame_bytes[count-2], frame_bytes[count-3], frame_bytes[count-4]};
    return tail == ref_fcs(prefix_register[count-4]);
  endfunction

  function automatic void check_outputs(string context_text);
    logic [31:0] expected_crc;
    bit expected_ok;
    expected_crc = ref_fcs(prefix_register[$]);
    expected_ok  = ref_residue_ok();
    if (crc !== expected_crc || residue_ok !== expected_ok) begin
      fail($sformatf(
           "%s after %0d bytes: crc %08h residue_ok %b, expected %08h %b",
           context_text,
           frame_bytes.size(),
           crc,
           residue_ok,
           expected_crc,
           expected_ok
           ));
    end
  endfunction

  // Stimulus
  task automatic idle_cycle();
    start = 1'(random_word());
    valid = 1'b0;
    data  = random_word();
    keep  = 4'(random_word());
    @(posedge clk);
    #1;
    check_outputs("idle");
  endtask

  task automatic send_beat(bit first, logic [31:0] beat_data, int unsigned byte_count);
    logic [3:0] beat_keep;
    beat_keep = 4'((1 << byte_count) - 1);
    start = first;
    valid = 1'b1;
    data = beat_data;
    keep = beat_keep;
    if (first) ref_restart();
    for (int unsigned i = 0; i < byte_count; i++) ref_add(beat_data[8*i+:8]);
    @(posedge clk);
    #1;
    beats++;
    check_outputs("beat");
    valid = 1'b0;
  endtask

  // Sends the bytes, with random idle cycles between beats when gaps is set
  task automatic send_frame(logic [7:0] bytes[$], bit use_start, bit gaps);
    int unsigned offset;
    offset = 0;
    while (offset < bytes.size()) begin
      int unsigned count;
      logic [31:0] beat_data;
      count = (bytes.size() - offset >= 4) ? 4 : bytes.size() - offset;
      beat_data = random_word();
      for (int unsigned i = 0; i < count; i++) beat_data[8*i+:8] = bytes[offset+i];
      if (gaps && random_range(3) == 0) begin
        repeat (random_range(3, 1)) idle_cycle();
      end
      send_beat(use_start && offset == 0, beat_data, count);
      offset += count;
    end
  endtask

  task automatic apply_reset();
    #2;
    rst_n = 1'b0;
    #1;
    if (crc !== 32'h0 || residue_ok !== 1'b0) fail("outputs not cleared by reset");
    repeat (random_range(3, 1)) @(posedge clk);
    #1;
    rst_n = 1'b1;
    ref_restart();
    resets++;
  endtask

  // Directed and random sequences
  task automatic check_value();
    logic [7:0] text[$];
    logic [31:0] register;
    text = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    register = 32'hFFFF_FFFF;
    foreach (text[i]) register = ref_byte(register, text[i]);
    if (ref_fcs(register) != CHECK_VALUE) fail("reference misses the check value");
    send_frame(text, 1'b1, 1'b0);
    if (crc !== CHECK_VALUE) fail($sformatf("check value %08h, expected %08h", crc, CHECK_VALUE));
    text = '{CHECK_VALUE[7:0], CHECK_VALUE[15:8], CHECK_VALUE[23:16], CHECK_VALUE[31:24]};
    send_frame(text, 1'b0, 1'b0);
    if (residue_ok !== 1'b1) fail("residue not seen after the check value");
  endtask

  task automatic check_step_function();
    for (int unsigned n = 0; n < STEP_CHECKS; n++) begin
      logic [31:0] state;
      logic [31:0] beat_data;
      int unsigned count;
      logic [31:0] register;
      logic [31:0] result;
      state = random_word();
      beat_data = random_word();
      count = random_range(4, 1);
      register = reverse32(state);
      for (int unsigned i = 0; i < count; i++) register = ref_byte(register, beat_data[8*i+:8]);
      result = crc32_step(state, beat_data, 4'((1 << count) - 1));
      if (result !== reverse32(register)) begin
        fail($sformatf(
             "crc32_step(%08h, %08h, %0d bytes) = %08h, expected %08h",
             state,
             beat_data,
             count,
             result,
             reverse32(
                 register
             )
             ));
      end
    end
  endtask

  task automatic random_frames();
    for (int unsigned n = 0; n < FRAMES; n++) begin
      logic [7:0] bytes[$];
      logic [31:0] register;
      int unsigned length;
      int unsigned kind;
      length = (random_range(7) == 0) ? random_range(3) : random_range(MAX_PAYLOAD, 1);
      for (int unsigned i = 0; i < length; i++) bytes.push_back(8'(random_word()));
      kind = random_range(99);
      if (kind < 80) begin
        logic [31:0] fcs;
        register = 32'hFFFF_FFFF;
        foreach (bytes[i]) register = ref_byte(register, bytes[i]);
        fcs = ref_fcs(register);
        // Corrupt one bit of the FCS now and then
        if (kind >= 65) fcs[random_range(31)] ^= 1'b1;
        for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
        if (kind < 65) good_frames++;
        else bad_frames++;
      end
      send_frame(bytes, 1'b1, 1'b1);
      if (kind < 65 && residue_ok !== 1'b1) fail("good frame not recognised");
      if (kind >= 65 && kind < 80 && residue_ok !== 1'b0) fail("corrupted FCS accepted");
      if (random_range(40) == 0) begin
        // Reset in mid-frame, then a frame without start in the first cycle
        // after reset ends, which must fold from the initial value
        bytes.delete();
        repeat (random_range(12, 1)) bytes.push_back(8'(random_word()));
        send_frame(bytes, 1'b1, 1'b0);
        apply_reset();
        bytes.delete();
        repeat (random_range(12, 1)) bytes.push_back(8'(random_word()));
        send_frame(bytes, 1'b0, 1'b0);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "crc32";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // Start high so the first assertion is an edge the flops see
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    start = 1'b0;
    valid = 1'b0;
    data  = '0;
    keep  = '0;
    ref_restart();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    check_step_function();
    check_value();
    random_frames();

    if (good_frames == 0 || bad_frames == 0 || resets == 0)
      fail("stimulus did not cover every case");
    $display("%0d beats, %0d good and %0d bad frames, %0d resets", beats, good_frames, bad_frames,
             resets);
    $display("PASS %s", name);
    $finish;
  end

  initial begin
    #50ms;
    fail("timeout");
  end

endmodule
