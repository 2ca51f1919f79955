// Simulation model of the ASAP7 fakeram_64x20 macro
module fakeram_64x20 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [19:0] wd_in,
  output logic [19:0] rd_out
);

  localparam int unsigned WORDS = 64;

  logic [19:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read data is only defined in the cycle after a read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
