// Proof model of mo_ram_sp that keeps one word. A read of the watched
// address returns that word and a read of any other address a free value,
// so the model allows every behaviour of the real RAM and more.
`ifdef FORMAL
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

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // The watched address is a flop with no reset that holds its value, so the
  // solver picks it once. The free value is left undriven.
  logic [ADDR_W-1:0] watch;
  logic [ WIDTH-1:0] other;

  always_ff @(posedge clk_i) begin
    watch <= watch;
  end

  logic [WIDTH-1:0] word_q;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i && addr_i == watch) begin
      word_q <= wdata_i;
    end
  end

  // Read data holds until the next read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= (addr_i == watch) ? word_q : other;
    end
  end

  assign rdata_o = rdata_q;

  logic unused_reset;
  assign unused_reset = rst_ni;

endmodule
`endif
