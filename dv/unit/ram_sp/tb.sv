// Unit test of mo_ram_sp, run behavioural and again against the macro models
module ram_env #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned CYCLES = 8000
) (
  input  logic clk,
  output logic done
);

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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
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
    @(posedge clk);
    #1;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      req   = 1'b1;
      we    = 1'b1;
      addr  = ADDR_W'(index);
      wdata = random_word();
      @(posedge clk);
      #1;
    end
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        req_rate   = $urandom_range(3) * 30 + 10;
        write_rate = $urandom_range(2) * 40 + 10;
        foreach (hot[i]) hot[i] = random_addr();
      end
      req   = $urandom_range(99) < req_rate;
      we    = $urandom_range(99) < write_rate;
      addr  = ($urandom_range(3) == 0) ? random_addr() : hot[$urandom_range(HOT_ADDRESSES - 1)];
      wdata = random_word();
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

  logic              clk = 1'b0;
  logic        [9:0] done;
  string             name;
  int unsigned       seed;

  always #5 clk = ~clk;

  // Flop shapes, including the 4,096-bit limit and a depth that is not a power of two
  ram_env #(
    .DEPTH(32),
    .WIDTH(8)
  ) u_ram_32x8 (
    .clk (clk),
    .done(done[0])
  );

  ram_env #(
    .DEPTH(100),
    .WIDTH(12)
  ) u_ram_100x12 (
    .clk (clk),
    .done(done[1])
  );

  ram_env #(
    .DEPTH(64),
    .WIDTH(64)
  ) u_ram_64x64 (
    .clk (clk),
    .done(done[2])
  );

  ram_env #(
    .DEPTH(1024),
    .WIDTH(4)
  ) u_ram_1024x4 (
    .clk (clk),
    .done(done[3])
  );

  // Macro shapes
  ram_env #(
    .DEPTH(256),
    .WIDTH(128)
  ) u_ram_256x128 (
    .clk (clk),
    .done(done[4])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(32)
  ) u_ram_256x32 (
    .clk (clk),
    .done(done[5])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(34)
  ) u_ram_256x34 (
    .clk (clk),
    .done(done[9])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(256)
  ) u_ram_256x256 (
    .clk (clk),
    .done(done[6])
  );

  ram_env #(
    .DEPTH(256),
    .WIDTH(64)
  ) u_ram_256x64 (
    .clk (clk),
    .done(done[7])
  );

  ram_env #(
    .DEPTH(512),
    .WIDTH(64)
  ) u_ram_512x64 (
    .clk (clk),
    .done(done[8])
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

`ifdef SYNTHESIS
  // Every mapped shape must keep its contents in its macro
  task automatic check_macro_contents();
    for (int unsigned a = 0; a < 256; a++) begin
      if (u_ram_256x128.u_dut.g_macro.g_fakeram_256x128.u_macro.mem[a] !== u_ram_256x128.model[a])
        fail("fakeram_256x128 contents differ");
      if (u_ram_256x32.u_dut.g_macro.g_fakeram7_256x32.u_macro.mem[a] !== u_ram_256x32.model[a])
        fail("fakeram7_256x32 contents differ");
      if (u_ram_256x34.u_dut.g_macro.g_fakeram7_256x34.u_macro.mem[a] !== u_ram_256x34.model[a])
        fail("fakeram7_256x34 contents differ");
      if (u_ram_256x256.u_dut.g_macro.g_fakeram7_256x256.u_macro.mem[a] !== u_ram_256x256.model[a])
        fail("fakeram7_256x256 contents differ");
      if (u_ram_256x64.u_dut.g_macro.g_fakeram_256x64.u_macro.mem[a] !== u_ram_256x64.model[a])
        fail("fakeram_256x64 contents differ");
      if (u_ram_512x64.u_dut.g_macro.g_fakeram_512x64.g_bank[0].u_macro.mem[a]
          !== u_ram_512x64.model[a])
        fail("fakeram_256x64 low bank contents differ");
      if (u_ram_512x64.u_dut.g_macro.g_fakeram_512x64.g_bank[1].u_macro.mem[a]
          !== u_ram_512x64.model[256+a])
        fail("fakeram_256x64 high bank contents differ");
    end
  endtask
`endif

  initial begin
    if (!$value$plusargs("test_name=%s", name)) name = "ram_sp";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (&done === 1'b1);
`ifdef SYNTHESIS
    check_macro_contents();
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
