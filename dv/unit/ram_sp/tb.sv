// Unit test of mo_ram_sp, run behavioural and again against the macro models
module ram_env #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned CYCLES = 8000
) (
  input  logic clk,
  input  logic rst_n,
  output logic done
);

  `include "mo_tb_draws.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned HOT_ADDRESSES = 8;

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  mo_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  string name;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int unsigned reads;
  int unsigned writes;
  int unsigned held_checks;
  int unsigned req_rate;
  int unsigned write_rate;
  logic [ADDR_W-1:0] hot[HOT_ADDRESSES];

  function automatic void fail(string reason);
    $display("FAIL %s: %0dx%0d: %s", name, DEPTH, WIDTH, reason);
    $fatal(1, reason);
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'(random_word());
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'(random_range(DEPTH - 1));
  endfunction

  // Bits of one macro slice of a written word, padded with zeros
  function automatic logic [511:0] slice_of(int unsigned address, int unsigned slice,
                                            int unsigned columns);
    logic [511:0] padded;
    padded = '0;
    padded[WIDTH-1:0] = model[address];
    return padded >> (slice * columns);
  endfunction

  // Reference model: read data appears after the read and holds until the next
  always @(posedge clk) begin
    if (expected_known) begin
      if (rdata !== expected) fail($sformatf("read data %h, expected %h", rdata, expected));
      held_checks++;
    end
    if (req && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
      writes++;
    end else if (req) begin
      expected       = model[addr];
      expected_known = written[addr];
      reads++;
    end
  end

  // Stimulus: fill, then random phases that favour a few hot addresses
  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "ram_sp";
    done = 1'b0;
    expected_known = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (rst_n === 1'b1);
    @(posedge clk);
    #1;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      req   = 1'b1;
      we    = 1'b1;
      addr  = ADDR_W'(index);
      wdata = random_data();
      @(posedge clk);
      #1;
    end
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        req_rate   = random_range(3) * 30 + 10;
        write_rate = random_range(2) * 40 + 10;
        foreach (hot[i]) hot[i] = random_addr();
      end
      req   = random_range(99) < req_rate;
      we    = random_range(99) < write_rate;
      addr  = (random_range(3) == 0) ? random_addr() : hot[random_range(HOT_ADDRESSES - 1)];
      wdata = random_data();
      @(posedge clk);
      #1;
    end
    req = 1'b0;
    repeat (2) @(posedge clk);
    $display("%0dx%0d: %0d reads, %0d writes, %0d data checks", DEPTH, WIDTH, reads, writes,
             held_checks);
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned ENVS = 20;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic        [ENVS-1:0] done;
  string                  name;
  int unsigned            seed;

  always #5 clk = ~clk;

  // Shapes kept in flops: the 4,096-bit limit, depths that are not a power of
  // two, and the GATE builder's payload store
  ram_env #(
    .DEPTH(32),
    .WIDTH(8)
  ) u_ram_32x8 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[0])
  );

  ram_env #(
    .DEPTH(100),
    .WIDTH(12)
  ) u_ram_100x12 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[1])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(64)
  ) u_ram_64x64 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[2])
  );

  ram_env #(
    .DEPTH(1024),
    .WIDTH(4)
  ) u_ram_1024x4 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[3])
  );

  ram_env #(
    .DEPTH(12),
    .WIDTH(261)
  ) u_ram_12x261 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[4])
  );

  // Shapes over the limit, one for each macro of the platform table, sized
  // so that the macro named in the instance is the tiling of least area
  ram_env #(
    .DEPTH(32),
    .WIDTH(284)
  ) u_ram_32x284 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[5])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(80)
  ) u_ram_64x80 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[6])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(84)
  ) u_ram_64x84 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[7])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(88)
  ) u_ram_64x88 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[8])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(100)
  ) u_ram_64x100 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[9])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(112)
  ) u_ram_64x112 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[10])
  );

  ram_env #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_ram_128x64 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[11])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(32)
  ) u_ram_256x32 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[12])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(34)
  ) u_ram_256x34 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[13])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(64)
  ) u_ram_256x64 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[14])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(128)
  ) u_ram_256x128 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[15])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(256)
  ) u_ram_256x256 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[16])
  );

  ram_env #(
    .DEPTH(1024),
    .WIDTH(8)
  ) u_ram_1024x8 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[17])
  );

  ram_env #(
    .DEPTH(2048),
    .WIDTH(39)
  ) u_ram_2048x39 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[18])
  );

  ram_env #(
    .DEPTH(512),
    .WIDTH(64)
  ) u_ram_512x64 (
    .clk  (clk),
    .rst_n(rst_n),
    .done (done[19])
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

`ifdef SYNTHESIS
  // A tile of a mapped shape holds its slice of every written word. The
  // expected macro, bank and slice counts come from the Liberty areas.
  `define CHECK_TILE(ENV, MACRO, ROWS, COLUMNS, BANK, SLICE) \
    for (int unsigned row = 0; row < ROWS; row++) begin \
      if (ENV.written[(BANK)*(ROWS)+row] && \
          ENV.u_dut.g_macro.g_bank[BANK].g_slice[SLICE].g_``MACRO.u_macro.mem[row] !== \
          COLUMNS'(ENV.slice_of((BANK) * (ROWS) + row, SLICE, COLUMNS))) begin \
        fail(`"MACRO bank BANK slice SLICE contents differ`"); \
      end \
    end

  task automatic check_macro_contents();
    `CHECK_TILE(u_ram_32x284, fakeram_32x46, 32, 46, 0, 0)
    `CHECK_TILE(u_ram_32x284, fakeram_32x46, 32, 46, 0, 6)
    `CHECK_TILE(u_ram_64x80, fakeram_64x20, 64, 20, 0, 0)
    `CHECK_TILE(u_ram_64x80, fakeram_64x20, 64, 20, 0, 3)
    `CHECK_TILE(u_ram_64x84, fakeram7_64x21, 64, 21, 0, 0)
    `CHECK_TILE(u_ram_64x84, fakeram7_64x21, 64, 21, 0, 3)
    `CHECK_TILE(u_ram_64x88, fakeram_64x22, 64, 22, 0, 0)
    `CHECK_TILE(u_ram_64x88, fakeram_64x22, 64, 22, 0, 3)
    `CHECK_TILE(u_ram_64x100, fakeram7_64x25, 64, 25, 0, 0)
    `CHECK_TILE(u_ram_64x100, fakeram7_64x25, 64, 25, 0, 3)
    `CHECK_TILE(u_ram_64x112, fakeram7_64x28, 64, 28, 0, 0)
    `CHECK_TILE(u_ram_64x112, fakeram7_64x28, 64, 28, 0, 3)
    `CHECK_TILE(u_ram_128x64, fakeram7_128x64, 128, 64, 0, 0)
    `CHECK_TILE(u_ram_256x32, fakeram7_256x32, 256, 32, 0, 0)
    `CHECK_TILE(u_ram_256x34, fakeram7_256x34, 256, 34, 0, 0)
    `CHECK_TILE(u_ram_256x64, fakeram_256x64, 256, 64, 0, 0)
    `CHECK_TILE(u_ram_256x128, fakeram_256x128, 256, 128, 0, 0)
    `CHECK_TILE(u_ram_256x256, fakeram7_256x256, 256, 256, 0, 0)
    `CHECK_TILE(u_ram_1024x8, fakeram_512x8, 512, 8, 0, 0)
    `CHECK_TILE(u_ram_1024x8, fakeram_512x8, 512, 8, 1, 0)
    `CHECK_TILE(u_ram_2048x39, fakeram7_2048x39, 2048, 39, 0, 0)
    `CHECK_TILE(u_ram_512x64, fakeram_256x64, 256, 64, 0, 0)
    `CHECK_TILE(u_ram_512x64, fakeram_256x64, 256, 64, 1, 0)
  endtask

  // Shapes within the limit have no macro
  task automatic check_flop_shapes();
    if (u_ram_32x8.u_dut.USE_MACRO || u_ram_100x12.u_dut.USE_MACRO ||
        u_ram_64x64.u_dut.USE_MACRO || u_ram_1024x4.u_dut.USE_MACRO ||
        u_ram_12x261.u_dut.USE_MACRO) begin
      fail("a shape of 4,096 bits or less was mapped to a macro");
    end
  endtask
`endif

  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "ram_sp";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    wait (&done === 1'b1);
`ifdef SYNTHESIS
    check_macro_contents();
    check_flop_shapes();
`endif
    $display("PASS %s", name);
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL %s: timeout", name);
    $fatal(1, "timeout");
  end

endmodule
