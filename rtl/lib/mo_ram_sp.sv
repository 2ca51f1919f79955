// One-port RAM wrapper with a one-cycle read.
// Simulation and small arrays use a plain array that synthesis maps to flops.
// In synthesis, arrays over the flow's memory limit map to ASAP7 fakeram
// macros. The macros drive unknown data after any cycle that is not a read,
// so a holding register keeps rdata_o stable until the next read.
module mo_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     clk_i,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  output logic [        WIDTH-1:0] rdata_o
);

  `include "mo_assert.svh"

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;

`ifdef SYNTHESIS
  localparam bit USE_MACRO = BITS > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  `MO_STATIC_ASSERT(DEPTH >= 2, "mo_ram_sp: DEPTH must be at least 2")

  logic read;

  assign read = req_i && !we_i;

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] hold_q;
    logic             read_q;

    if (DEPTH == MACRO_DEPTH && WIDTH == 128) begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata)
      );
    end else if (DEPTH == MACRO_DEPTH && WIDTH == 32) begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata)
      );
    end else if (DEPTH == MACRO_DEPTH && WIDTH == 34) begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata)
      );
    end else if (DEPTH == MACRO_DEPTH && WIDTH == 256) begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata)
      );
    end else if (DEPTH == MACRO_DEPTH && WIDTH == 64) begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata)
      );
    end else if (DEPTH == 2 * MACRO_DEPTH && WIDTH == 64) begin : g_fakeram_512x64
      logic [WIDTH-1:0] bank_rdata[2];
      logic             bank_q;

      for (genvar bank = 0; bank < 2; bank++) begin : g_bank
        fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && addr_i[MACRO_ADDR_W] == 1'(bank)),
          .we_in  (we_i),
          .addr_in(addr_i[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_i),
          .rd_out (bank_rdata[bank])
        );
      end

      always_ff @(posedge clk_i) begin
        if (read) begin
          bank_q <= addr_i[MACRO_ADDR_W];
        end
      end

      assign macro_rdata = bank_rdata[bank_q];
    end else begin : g_unsupported
      $fatal(
        1,
        "mo_ram_sp: no macro for a %0dx%0d RAM (%0d bits, flops only up to %0d)",
        DEPTH,
        WIDTH,
        BITS,
        FLOP_LIMIT_BITS
      );
    end

    // Read data hold
    always_ff @(posedge clk_i) begin
      read_q <= read;
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;
  end

  // Assertions
  `MO_ASSERT_KNOWN(control_known_a, {we_i, addr_i}, req_i, clk_i, 1'b1)
  `MO_ASSERT_ALWAYS(addr_range_a, req_i |-> 32'(addr_i) < DEPTH)

endmodule
