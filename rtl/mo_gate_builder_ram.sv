// Descriptor RAM of the GATE builder, one or two mo_ram_sp slices side by
// side with one address, each padded to the width of a macro.
module mo_gate_builder_ram #(
  parameter int unsigned WIDTH  = 64,
  parameter int unsigned ADDR_W = 8
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  `include "mo_assert.svh"

  // The macros have 256 rows, and the builder's stores use the first few
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_ADDR_W = 8;
  localparam int unsigned SLICE_W = 256;

  // Narrowest macro that holds the bits
  function automatic int unsigned macro_width(int unsigned bits);
    if (bits <= 32) return 32;
    if (bits <= 34) return 34;
    if (bits <= 64) return 64;
    if (bits <= 128) return 128;
    return 256;
  endfunction

  localparam int unsigned LOW_BITS = (WIDTH > SLICE_W) ? SLICE_W : WIDTH;
  localparam int unsigned HIGH_BITS = WIDTH - LOW_BITS;
  localparam int unsigned LOW_W = macro_width(LOW_BITS);
  localparam int unsigned HIGH_W = macro_width(HIGH_BITS);

  `MO_STATIC_ASSERT(WIDTH >= 1 && WIDTH <= 2 * SLICE_W && ADDR_W <= RAM_ADDR_W,
                    "mo_gate_builder_ram: WIDTH must be 1 to 512 bits, ADDR_W at most 8")

  logic [RAM_ADDR_W-1:0] address;
  logic [     LOW_W-1:0] low_wdata;
  logic [     LOW_W-1:0] low_rdata;

  assign address = RAM_ADDR_W'(addr_i);

  always_comb begin
    low_wdata = '0;
    low_wdata[LOW_BITS-1:0] = wdata_i[LOW_BITS-1:0];
  end

  mo_ram_sp #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(LOW_W)
  ) u_low (
    .clk_i  (clk_i),
    .req_i  (req_i),
    .we_i   (we_i),
    .addr_i (address),
    .wdata_i(low_wdata),
    .rdata_o(low_rdata)
  );

  assign rdata_o[LOW_BITS-1:0] = low_rdata[LOW_BITS-1:0];

  if (LOW_W > LOW_BITS) begin : g_low_pad
    logic unused_low;
    assign unused_low = ^low_rdata[LOW_W-1:LOW_BITS];
  end

  if (HIGH_BITS > 0) begin : g_high
    logic [HIGH_W-1:0] high_wdata;
    logic [HIGH_W-1:0] high_rdata;

    always_comb begin
      high_wdata = '0;
      high_wdata[HIGH_BITS-1:0] = wdata_i[WIDTH-1:LOW_BITS];
    end

    mo_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(HIGH_W)
    ) u_high (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (address),
      .wdata_i(high_wdata),
      .rdata_o(high_rdata)
    );

    assign rdata_o[WIDTH-1:LOW_BITS] = high_rdata[HIGH_BITS-1:0];

    if (HIGH_W > HIGH_BITS) begin : g_high_pad
      logic unused_high;
      assign unused_high = ^high_rdata[HIGH_W-1:HIGH_BITS];
    end
  end

endmodule
