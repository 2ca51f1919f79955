// AXI4-Lite slave in front of the register file.
// Each channel holds one transfer at a time. A read, or a write once both its
// address and data are in, is handed to the register file for one cycle in
// the cycle after its last handshake, so accesses accepted together meet the
// register state together. Ready outputs are held low while in reset.
module mo_registers_axi
  import mo_reg_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // AXI4-Lite
  input  logic                         s_axil_awvalid_i,
  output logic                         s_axil_awready_o,
  input  reg_addr_t                    s_axil_awaddr_i,
  input  logic                         s_axil_wvalid_i,
  output logic                         s_axil_wready_o,
  input  logic      [  AXI_DATA_W-1:0] s_axil_wdata_i,
  input  logic      [AXI_DATA_W/8-1:0] s_axil_wstrb_i,
  output logic                         s_axil_bvalid_o,
  input  logic                         s_axil_bready_i,
  output logic      [             1:0] s_axil_bresp_o,
  input  logic                         s_axil_arvalid_i,
  output logic                         s_axil_arready_o,
  input  reg_addr_t                    s_axil_araddr_i,
  output logic                         s_axil_rvalid_o,
  input  logic                         s_axil_rready_i,
  output logic      [  AXI_DATA_W-1:0] s_axil_rdata_o,
  output logic      [             1:0] s_axil_rresp_o,
  // register file
  output logic                         write_valid_o,
  output logic      [  AXI_ADDR_W-1:2] write_addr_o,
  output logic      [  AXI_DATA_W-1:0] write_data_o,
  output logic      [AXI_DATA_W/8-1:0] write_strb_o,
  input  logic                         write_error_i,
  output logic                         read_valid_o,
  output logic      [  AXI_ADDR_W-1:2] read_addr_o,
  input  logic      [  AXI_DATA_W-1:0] read_data_i,
  input  logic                         read_error_i
);

  `include "mo_assert.svh"

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Write channel state
  logic                    aw_full_q;
  logic [  AXI_ADDR_W-1:2] aw_addr_q;
  logic                    w_full_q;
  logic [  AXI_DATA_W-1:0] w_data_q;
  logic [AXI_DATA_W/8-1:0] w_strb_q;
  logic                    b_valid_q;
  logic [             1:0] b_resp_q;

  // Read channel state
  logic                    ar_full_q;
  logic [  AXI_ADDR_W-1:2] ar_addr_q;
  logic                    r_valid_q;
  logic [             1:0] r_resp_q;
  logic [  AXI_DATA_W-1:0] r_data_q;

  logic                    aw_accept;
  logic                    w_accept;
  logic                    ar_accept;
  logic                    write_stage;

  // Ready is combinational on the reset so that a transfer offered in the
  // first cycle after reset is taken in that cycle.
  assign s_axil_awready_o = rst_ni && !aw_full_q && !b_valid_q;
  assign s_axil_wready_o  = rst_ni && !w_full_q && !b_valid_q;
  assign s_axil_arready_o = rst_ni && !ar_full_q && !r_valid_q;

  assign aw_accept   = s_axil_awvalid_i && s_axil_awready_o;
  assign w_accept    = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_accept   = s_axil_arvalid_i && s_axil_arready_o;
  assign write_stage = aw_full_q && w_full_q;

  // Write address and data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (write_stage) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error_i ? RESP_SLVERR : RESP_OKAY;
      end else begin
        if (aw_accept) begin
          aw_full_q <= 1'b1;
        end
        if (w_accept) begin
          w_full_q <= 1'b1;
        end
        if (b_valid_q && s_axil_bready_i) begin
          b_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      aw_addr_q <= s_axil_awaddr_i[AXI_ADDR_W-1:2];
    end
    if (w_accept) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // Read address and data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_full_q) begin
        ar_full_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_resp_q  <= read_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (ar_accept) begin
        ar_full_q <= 1'b1;
      end else if (r_valid_q && s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_accept) begin
      ar_addr_q <= s_axil_araddr_i[AXI_ADDR_W-1:2];
    end
    if (ar_full_q) begin
      r_data_q <= read_error_i ? '0 : read_data_i;
    end
  end

  // Byte lanes are chosen by the strobes, so address bits 1:0 are ignored
  logic unused_addr_bits;
  assign unused_addr_bits = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Outputs
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rresp_o   = r_resp_q;
  assign s_axil_rdata_o   = r_data_q;

  assign write_valid_o    = write_stage;
  assign write_addr_o     = aw_addr_q;
  assign write_data_o     = w_data_q;
  assign write_strb_o     = w_strb_q;
  assign read_valid_o     = ar_full_q;
  assign read_addr_o      = ar_addr_q;

  // Assertions
  `MO_ASSERT_ALWAYS(no_ready_in_reset_a,
                    !rst_ni |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o))
  `MO_ASSERT_HANDSHAKE(aw_master_a, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `MO_ASSERT_HANDSHAKE(w_master_a, s_axil_wvalid_i, s_axil_wready_o, {
                       s_axil_wdata_i, s_axil_wstrb_i})
  `MO_ASSERT_HANDSHAKE(ar_master_a, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `MO_ASSERT_HANDSHAKE(b_slave_a, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `MO_ASSERT_HANDSHAKE(r_slave_a, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o
                       })
  `MO_ASSERT_KNOWN(aw_valid_known_a, s_axil_awvalid_i)
  `MO_ASSERT_KNOWN(w_valid_known_a, s_axil_wvalid_i)
  `MO_ASSERT_KNOWN(ar_valid_known_a, s_axil_arvalid_i)
  `MO_ASSERT_KNOWN(b_ready_known_a, s_axil_bready_i)
  `MO_ASSERT_KNOWN(r_ready_known_a, s_axil_rready_i)
  `MO_ASSERT_KNOWN(aw_addr_known_a, s_axil_awaddr_i, s_axil_awvalid_i)
  `MO_ASSERT_KNOWN(ar_addr_known_a, s_axil_araddr_i, s_axil_arvalid_i)
  `MO_ASSERT(one_write_in_flight_a, b_valid_q |-> !aw_full_q && !w_full_q)
  `MO_ASSERT(one_read_in_flight_a, r_valid_q |-> !ar_full_q)

  `MO_COVER(read_write_together_c, read_valid_o && write_valid_o)
  `MO_COVER(data_before_address_c, w_full_q && !aw_full_q)

endmodule
