// One-port RAM wrapper with a one-cycle read.
// Simulation and arrays of up to 4,096 bits use a plain array that synthesis
// maps to flops. In synthesis a larger array is tiled from the ASAP7 fakeram
// macro of least total area, in columns for its width and banks for its
// depth. The macros drive unknown data after any cycle that is not a read,
// so a holding register keeps rdata_o stable until the next read.
module mo_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  output logic [        WIDTH-1:0] rdata_o
);

  `include "mo_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Platform macros, each single-port without a write mask
  // Areas are the Liberty areas rounded to whole square microns, so shapes
  // of equal density tie and the tiling with fewer macros wins.
  localparam int unsigned MACROS = 14;
  localparam int unsigned MACRO_32X46 = 0;
  localparam int unsigned MACRO_64X20 = 1;
  localparam int unsigned MACRO_64X21 = 2;
  localparam int unsigned MACRO_64X22 = 3;
  localparam int unsigned MACRO_64X25 = 4;
  localparam int unsigned MACRO_64X28 = 5;
  localparam int unsigned MACRO_128X64 = 6;
  localparam int unsigned MACRO_256X32 = 7;
  localparam int unsigned MACRO_256X34 = 8;
  localparam int unsigned MACRO_256X64 = 9;
  localparam int unsigned MACRO_256X128 = 10;
  localparam int unsigned MACRO_256X256 = 11;
  localparam int unsigned MACRO_512X8 = 12;
  localparam int unsigned MACRO_2048X39 = 13;

  localparam int unsigned MACRO_ROWS[MACROS] = '{
    32,
    64,
    64,
    64,
    64,
    64,
    128,
    256,
    256,
    256,
    256,
    256,
    512,
    2048
  };
  localparam int unsigned MACRO_COLUMNS[MACROS] = '{
    46,
    20,
    21,
    22,
    25,
    28,
    64,
    32,
    34,
    64,
    128,
    256,
    8,
    39
  };
  localparam int unsigned MACRO_AREA[MACROS] = '{
    62,
    54,
    56,
    59,
    67,
    75,
    344,
    344,
    365,
    688,
    1376,
    2752,
    172,
    3354
  };

  function automatic int unsigned tiles(int unsigned rows, int unsigned columns);
    return ((DEPTH + rows - 1) / rows) * ((WIDTH + columns - 1) / columns);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    int unsigned best_tiles = tiles(MACRO_ROWS[0], MACRO_COLUMNS[0]);
    int unsigned count;
    for (int unsigned macro = 1; macro < MACROS; macro++) begin
      count = tiles(MACRO_ROWS[macro], MACRO_COLUMNS[macro]);
      if (count * MACRO_AREA[macro] < best_tiles * MACRO_AREA[best] ||
          (count * MACRO_AREA[macro] == best_tiles * MACRO_AREA[best] && count < best_tiles)) begin
        best = macro;
        best_tiles = count;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned ROWS = MACRO_ROWS[MACRO];
  localparam int unsigned COLUMNS = MACRO_COLUMNS[MACRO];
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned BANKS = (DEPTH + ROWS - 1) / ROWS;
  localparam int unsigned SLICES = (WIDTH + COLUMNS - 1) / COLUMNS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

`ifdef SYNTHESIS
  localparam bit MACROS_BUILT = 1'b1;
`else
  localparam bit MACROS_BUILT = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS_BUILT && BITS > FLOP_LIMIT_BITS;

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

    // Nothing here is control state
    logic unused_reset;

    assign unused_reset = rst_ni;
  end else begin : g_macro
    logic [    ROW_ADDR_W-1:0]                     row;
    logic [        BANK_W-1:0]                     bank;
    logic [SLICES*COLUMNS-1:0]                     wide_wdata;
    logic [         BANKS-1:0][SLICES*COLUMNS-1:0] bank_rdata;
    logic [SLICES*COLUMNS-1:0]                     macro_rdata;
    logic [         WIDTH-1:0]                     hold_q;
    logic                                          read_q;
    logic [        BANK_W-1:0]                     bank_q;

    // Row and bank of the address
    if (BANKS > 1) begin : g_banked
      assign row  = addr_i[ROW_ADDR_W-1:0];
      assign bank = BANK_W'(addr_i[ADDR_W-1:ROW_ADDR_W]);
    end else begin : g_one_bank
      always_comb begin
        row = '0;
        row[ADDR_W-1:0] = addr_i;
      end

      assign bank = '0;
    end

    always_comb begin
      wide_wdata = '0;
      wide_wdata[WIDTH-1:0] = wdata_i;
    end

    // Macro tiles
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic enable;

      assign enable = req_i && bank == BANK_W'(b);

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic [COLUMNS-1:0] slice_wdata;
        logic [COLUMNS-1:0] slice_rdata;

        assign slice_wdata = wide_wdata[s*COLUMNS+:COLUMNS];
        assign bank_rdata[b][s*COLUMNS+:COLUMNS] = slice_rdata;

        case (MACRO)
          MACRO_32X46: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_64X20: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_64X21: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_64X22: begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_64X25: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_64X28: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_128X64: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_256X32: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_256X34: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_256X64: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_256X128: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_256X256: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_512X8: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          MACRO_2048X39: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (slice_wdata),
              .rd_out (slice_rdata)
            );
          end
          default:
          begin : g_unknown_macro
            $fatal(1, "mo_ram_sp: macro %0d is not in the table", MACRO);
          end
        endcase
      end
    end

    // Read select
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
        bank_q <= '0;
      end else begin
        read_q <= read;
        if (read) begin
          bank_q <= bank;
        end
      end
    end

    assign macro_rdata = bank_rdata[bank_q];

    // Read data hold
    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata[WIDTH-1:0];
      end
    end

    assign rdata_o = read_q ? macro_rdata[WIDTH-1:0] : hold_q;

    if (SLICES * COLUMNS > WIDTH) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^macro_rdata[SLICES*COLUMNS-1:WIDTH];
    end
  end

  // Assertions
  `MO_ASSERT_KNOWN(control_known_a, {we_i, addr_i}, req_i, clk_i, 1'b1)
  `MO_ASSERT_ALWAYS(addr_range_a, req_i |-> 32'(addr_i) < DEPTH)

endmodule
