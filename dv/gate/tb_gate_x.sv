// Synthesized mo_top started from X: every control output must be known from
// the first cycle after reset, through register reads and a few downstream
// payload frames. Icarus starts every flop and macro word at X.
`timescale 1ns / 1ps

module tb_gate_x;

  localparam realtime HalfPeriod = 1.6;
  localparam realtime SampleLead = 0.2;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned InitLimit = 300;
  localparam int unsigned HandshakeLimit = 64;
  localparam int unsigned FrameCount = 6;
  localparam int unsigned FrameBeats = 16;
  localparam int unsigned MaxReports = 20;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegInfo = 12'h004;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegTimeNow = 12'h018;
  localparam logic [11:0] RegRegStatus = 12'h084;
  localparam logic [11:0] RegIrqCause = 12'h0C0;
  localparam logic [11:0] RegIrqMask = 12'h0C4;
  localparam logic [31:0] IdValue = 32'h4D4F_4C54;
`ifdef MO_VARIANT_OFDMA
  localparam logic [31:0] InfoValue = 32'h0001_0100;
`else
  localparam logic [31:0] InfoValue = 32'h0000_0100;
`endif
  localparam logic [31:0] StatusInitDone = 32'h0000_0001;
  localparam logic [1:0] RespOkay = 2'b00;

  // Ports
  logic        clk_i;
  logic        rst_ni;
  logic        ds_in_valid_i;
  logic        ds_in_ready_o;
  logic [31:0] ds_in_data_i;
  logic [ 3:0] ds_in_keep_i;
  logic        ds_in_sof_i;
  logic        ds_in_eof_i;
  logic [15:0] ds_in_llid_i;
  logic        ds_out_valid_o;
  logic        ds_out_ready_i;
  logic [31:0] ds_out_data_o;
  logic [ 3:0] ds_out_keep_o;
  logic        ds_out_sof_o;
  logic        ds_out_eof_o;
  logic [15:0] ds_out_llid_o;
  logic        us_in_valid_i;
  logic [31:0] us_in_data_i;
  logic [ 3:0] us_in_keep_i;
  logic        us_in_sof_i;
  logic        us_in_eof_i;
  logic [15:0] us_in_llid_i;
  logic        us_burst_start_i;
  logic        us_burst_end_i;
  logic        us_out_valid_o;
  logic [31:0] us_out_data_o;
  logic [ 3:0] us_out_keep_o;
  logic        us_out_sof_o;
  logic        us_out_eof_o;
  logic [15:0] us_out_llid_o;
  logic        us_out_fcs_err_o;
  logic        brx_reset_o;
  logic        s_axil_awvalid_i;
  logic        s_axil_awready_o;
  logic [11:0] s_axil_awaddr_i;
  logic [ 2:0] s_axil_awprot_i;
  logic        s_axil_wvalid_i;
  logic        s_axil_wready_o;
  logic [31:0] s_axil_wdata_i;
  logic [ 3:0] s_axil_wstrb_i;
  logic        s_axil_bvalid_o;
  logic        s_axil_bready_i;
  logic [ 1:0] s_axil_bresp_o;
  logic        s_axil_arvalid_i;
  logic        s_axil_arready_o;
  logic [11:0] s_axil_araddr_i;
  logic [ 2:0] s_axil_arprot_i;
  logic        s_axil_rvalid_o;
  logic        s_axil_rready_i;
  logic [31:0] s_axil_rdata_o;
  logic [ 1:0] s_axil_rresp_o;
  logic        irq_o;

  mo_top dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ds_in_valid_i   (ds_in_valid_i),
    .ds_in_ready_o   (ds_in_ready_o),
    .ds_in_data_i    (ds_in_data_i),
    .ds_in_keep_i    (ds_in_keep_i),
    .ds_in_sof_i     (ds_in_sof_i),
    .ds_in_eof_i     (ds_in_eof_i),
    .ds_in_llid_i    (ds_in_llid_i),
    .ds_out_valid_o  (ds_out_valid_o),
    .ds_out_ready_i  (ds_out_ready_i),
    .ds_out_data_o   (ds_out_data_o),
    .ds_out_keep_o   (ds_out_keep_o),
    .ds_out_sof_o    (ds_out_sof_o),
    .ds_out_eof_o    (ds_out_eof_o),
    .ds_out_llid_o   (ds_out_llid_o),
    .us_in_valid_i   (us_in_valid_i),
    .us_in_data_i    (us_in_data_i),
    .us_in_keep_i    (us_in_keep_i),
    .us_in_sof_i     (us_in_sof_i),
    .us_in_eof_i     (us_in_eof_i),
    .us_in_llid_i    (us_in_llid_i),
    .us_burst_start_i(us_burst_start_i),
    .us_burst_end_i  (us_burst_end_i),
    .us_out_valid_o  (us_out_valid_o),
    .us_out_data_o   (us_out_data_o),
    .us_out_keep_o   (us_out_keep_o),
    .us_out_sof_o    (us_out_sof_o),
    .us_out_eof_o    (us_out_eof_o),
    .us_out_llid_o   (us_out_llid_o),
    .us_out_fcs_err_o(us_out_fcs_err_o),
    .brx_reset_o     (brx_reset_o),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .irq_o           (irq_o)
  );

  // Clock
  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = !clk_i;

  // Results
  int unsigned cycle;
  int unsigned failures;
  int unsigned reports;
  bit          checking;
  bit          in_reset;

  task automatic fail(input string message);
    failures++;
    if (reports < MaxReports) begin
      $display("gate_x: %s", message);
    end
    reports++;
  endtask

  // Cycles count from the release of rst_ni
  function automatic string when();
    if (in_reset) begin
      return "in reset";
    end
    return $sformatf("at cycle %0d after reset", cycle);
  endfunction

  // Each unknown output is reported at its first cycle and counted after.
  // Unknown values in reset are reported too, but only those after the
  // release of rst_ni fail the run.
  localparam int unsigned NumChecked = 24;

  string       checked_name  [NumChecked];
  int unsigned reset_unknown [NumChecked];
  int unsigned unknown_count [NumChecked];
  int unsigned first_unknown [NumChecked];
  int unsigned last_unknown  [NumChecked];

  task automatic report_unknown(input int unsigned index, input string name, input string value);
    checked_name[index] = name;
    if (in_reset) begin
      if (reset_unknown[index] == 0) begin
        $display("gate_x: %s is %s in reset", name, value);
      end
      reset_unknown[index]++;
    end else begin
      if (unknown_count[index] == 0) begin
        $display("gate_x: %s is %s %s", name, value, when());
        first_unknown[index] = cycle;
      end
      last_unknown[index] = cycle;
      unknown_count[index]++;
      failures++;
    end
  endtask

`define CHECK_KNOWN(index, signal) \
  if (^(signal) === 1'bx) begin \
    report_unknown(index, `"signal`", $sformatf("%b", signal)); \
  end

  // Output checks, just before each rising edge
  always @(negedge clk_i) begin
    #(HalfPeriod - SampleLead);
    if (checking) begin
      `CHECK_KNOWN(0, ds_in_ready_o)
      `CHECK_KNOWN(1, ds_out_valid_o)
      `CHECK_KNOWN(2, ds_out_sof_o)
      `CHECK_KNOWN(3, ds_out_eof_o)
      `CHECK_KNOWN(4, us_out_valid_o)
      `CHECK_KNOWN(5, us_out_sof_o)
      `CHECK_KNOWN(6, us_out_eof_o)
      `CHECK_KNOWN(7, us_out_fcs_err_o)
      `CHECK_KNOWN(8, brx_reset_o)
      `CHECK_KNOWN(9, s_axil_awready_o)
      `CHECK_KNOWN(10, s_axil_wready_o)
      `CHECK_KNOWN(11, s_axil_bvalid_o)
      `CHECK_KNOWN(12, s_axil_arready_o)
      `CHECK_KNOWN(13, s_axil_rvalid_o)
      `CHECK_KNOWN(14, irq_o)

      // Payload of a valid beat or response
      if (ds_out_valid_o === 1'b1) begin
        `CHECK_KNOWN(15, ds_out_data_o)
        `CHECK_KNOWN(16, ds_out_keep_o)
        `CHECK_KNOWN(17, ds_out_llid_o)
      end
      if (us_out_valid_o === 1'b1) begin
        `CHECK_KNOWN(18, us_out_data_o)
        `CHECK_KNOWN(19, us_out_keep_o)
        `CHECK_KNOWN(20, us_out_llid_o)
      end
      if (s_axil_bvalid_o === 1'b1) begin
        `CHECK_KNOWN(21, s_axil_bresp_o)
      end
      if (s_axil_rvalid_o === 1'b1) begin
        `CHECK_KNOWN(22, s_axil_rdata_o)
        `CHECK_KNOWN(23, s_axil_rresp_o)
      end

      // Values the specification gives for reset
      if (in_reset) begin
        if (ds_out_valid_o !== 1'b0 || us_out_valid_o !== 1'b0 || brx_reset_o !== 1'b0 || irq_o !== 1'b0) begin
          fail($sformatf("valid, brx_reset_o or irq_o not low in reset (%b %b %b %b)", ds_out_valid_o,
                         us_out_valid_o, brx_reset_o, irq_o));
        end
      end
    end
  end

  // Progress, flushed because a gate-level run is slow
  always @(posedge clk_i) begin
    if (!in_reset) begin
      cycle <= cycle + 1;
      if (cycle % 1000 == 999) begin
        $display("gate_x at cycle %0d after reset, %0d failed checks", cycle + 1, failures);
        $fflush();
      end
    end
  end

  // Software access, driven after each falling edge
  task automatic wait_sample();
    #(HalfPeriod - SampleLead);
  endtask

  task automatic axi_read(input logic [11:0] address, output logic [31:0] data);
    int unsigned waited;

    @(negedge clk_i);
    s_axil_arvalid_i = 1'b1;
    s_axil_araddr_i  = address;
    waited = 0;
    wait_sample();
    while (s_axil_arready_o !== 1'b1 && waited < HandshakeLimit) begin
      @(negedge clk_i);
      wait_sample();
      waited++;
    end
    @(negedge clk_i);
    s_axil_arvalid_i = 1'b0;
    if (waited == HandshakeLimit) begin
      fail($sformatf("read of 0x%03h not accepted in %0d cycles", address, HandshakeLimit));
    end

    waited = 0;
    wait_sample();
    while (s_axil_rvalid_o !== 1'b1 && waited < HandshakeLimit) begin
      @(negedge clk_i);
      wait_sample();
      waited++;
    end
    data = s_axil_rdata_o;
    if (waited == HandshakeLimit) begin
      fail($sformatf("no read response for 0x%03h in %0d cycles", address, HandshakeLimit));
    end else if (s_axil_rresp_o !== RespOkay) begin
      fail($sformatf("read of 0x%03h answered %b", address, s_axil_rresp_o));
    end
  endtask

  task automatic axi_write(input logic [11:0] address, input logic [31:0] data);
    int unsigned waited;
    bit          address_taken;
    bit          data_taken;

    @(negedge clk_i);
    s_axil_awvalid_i = 1'b1;
    s_axil_awaddr_i  = address;
    s_axil_wvalid_i  = 1'b1;
    s_axil_wdata_i   = data;
    s_axil_wstrb_i   = 4'hF;
    address_taken    = 1'b0;
    data_taken       = 1'b0;
    waited           = 0;
    while (!(address_taken && data_taken) && waited < HandshakeLimit) begin
      wait_sample();
      address_taken = address_taken || s_axil_awready_o === 1'b1;
      data_taken    = data_taken || s_axil_wready_o === 1'b1;
      @(negedge clk_i);
      if (address_taken) begin
        s_axil_awvalid_i = 1'b0;
      end
      if (data_taken) begin
        s_axil_wvalid_i = 1'b0;
      end
      waited++;
    end
    s_axil_awvalid_i = 1'b0;
    s_axil_wvalid_i  = 1'b0;
    if (!(address_taken && data_taken)) begin
      fail($sformatf("write of 0x%03h not accepted in %0d cycles", address, HandshakeLimit));
    end

    waited = 0;
    wait_sample();
    while (s_axil_bvalid_o !== 1'b1 && waited < HandshakeLimit) begin
      @(negedge clk_i);
      wait_sample();
      waited++;
    end
    if (waited == HandshakeLimit) begin
      fail($sformatf("no write response for 0x%03h in %0d cycles", address, HandshakeLimit));
    end else if (s_axil_bresp_o !== RespOkay) begin
      fail($sformatf("write of 0x%03h answered %b", address, s_axil_bresp_o));
    end
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected, input string name);
    logic [31:0] data;

    axi_read(address, data);
    if (data !== expected) begin
      fail($sformatf("%s read 0x%08h, expected 0x%08h", name, data, expected));
    end
  endtask

  // Downstream payload frames, compared beat by beat at the output
  logic [31:0] sent_data [$];
  logic [15:0] sent_llid [$];
  int unsigned beats_in;
  int unsigned beats_out;
  int unsigned frames_out;

  function automatic logic [31:0] frame_word(input int unsigned frame, input int unsigned beat);
    return {8'(frame), 8'(beat), 16'hA5C3 ^ 16'(frame * 97 + beat * 13)};
  endfunction

  task automatic send_frame(input int unsigned frame);
    int unsigned waited;

    for (int unsigned beat = 0; beat < FrameBeats; beat++) begin
      @(negedge clk_i);
      ds_in_valid_i = 1'b1;
      ds_in_data_i  = frame_word(frame, beat);
      ds_in_keep_i  = 4'hF;
      ds_in_sof_i   = beat == 0;
      ds_in_eof_i   = beat == FrameBeats - 1;
      ds_in_llid_i  = 16'(frame + 1);
      waited        = 0;
      wait_sample();
      while (ds_in_ready_o !== 1'b1 && waited < HandshakeLimit) begin
        @(negedge clk_i);
        wait_sample();
        waited++;
      end
      if (waited == HandshakeLimit) begin
        fail($sformatf("downstream beat %0d of frame %0d not taken in %0d cycles", beat, frame, HandshakeLimit));
      end
      sent_data.push_back(ds_in_data_i);
      sent_llid.push_back(ds_in_llid_i);
      beats_in++;
    end
    @(negedge clk_i);
    ds_in_valid_i = 1'b0;
    ds_in_sof_i   = 1'b0;
    ds_in_eof_i   = 1'b0;
  endtask

  always @(negedge clk_i) begin
    logic [31:0] data;
    logic [15:0] llid;

    #(HalfPeriod - SampleLead);
    if (checking && !in_reset && ds_out_valid_o === 1'b1 && ds_out_ready_i === 1'b1) begin
      if (sent_data.size() == 0) begin
        fail($sformatf("downstream beat 0x%08h with nothing sent %s", ds_out_data_o, when()));
      end else begin
        data = sent_data.pop_front();
        llid = sent_llid.pop_front();
        if (ds_out_data_o !== data || ds_out_llid_o !== llid || ds_out_keep_o !== 4'hF) begin
          fail($sformatf("downstream beat %0d is 0x%08h llid %0d keep %b, expected 0x%08h llid %0d %s",
                         beats_out, ds_out_data_o, ds_out_llid_o, ds_out_keep_o, data, llid, when()));
        end
      end
      beats_out++;
      if (ds_out_eof_o === 1'b1) begin
        frames_out++;
      end
    end
  end

  // Stimulus
  initial begin
    int unsigned run_cycles;
    int unsigned polls;
    logic [31:0] status;

    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 4000;
    end

    // Idle inputs and reset from time zero
    rst_ni           = 1'b0;
    ds_in_valid_i    = 1'b0;
    ds_in_data_i     = '0;
    ds_in_keep_i     = '0;
    ds_in_sof_i      = 1'b0;
    ds_in_eof_i      = 1'b0;
    ds_in_llid_i     = '0;
    ds_out_ready_i   = 1'b1;
    us_in_valid_i    = 1'b0;
    us_in_data_i     = '0;
    us_in_keep_i     = '0;
    us_in_sof_i      = 1'b0;
    us_in_eof_i      = 1'b0;
    us_in_llid_i     = '0;
    us_burst_start_i = 1'b0;
    us_burst_end_i   = 1'b0;
    s_axil_awvalid_i = 1'b0;
    s_axil_awaddr_i  = '0;
    s_axil_awprot_i  = '0;
    s_axil_wvalid_i  = 1'b0;
    s_axil_wdata_i   = '0;
    s_axil_wstrb_i   = '0;
    s_axil_bready_i  = 1'b1;
    s_axil_arvalid_i = 1'b0;
    s_axil_araddr_i  = '0;
    s_axil_arprot_i  = '0;
    s_axil_rready_i  = 1'b1;
    cycle            = 0;
    in_reset         = 1'b1;

    // Checks start once the first edge in reset has passed
    @(posedge clk_i);
    checking = 1'b1;
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;

    // Registers
    expect_read(RegId, IdValue, "ID");
    expect_read(RegInfo, InfoValue, "INFO");
    polls = 0;
    do begin
      axi_read(RegStatus, status);
      polls++;
    end while (status[0] !== 1'b1 && cycle < InitLimit);
    if (status !== StatusInitDone) begin
      fail($sformatf("STATUS 0x%08h %s, expected 0x%08h within %0d cycles", status, when(), StatusInitDone,
                     InitLimit));
    end else begin
      $display("gate_x: STATUS.INIT_DONE read at cycle %0d after reset, %0d reads", cycle, polls);
    end
    expect_read(RegIrqCause, '0, "IRQ_CAUSE");
    axi_write(RegIrqMask, 32'h0000_0005);
    expect_read(RegIrqMask, 32'h0000_0005, "IRQ_MASK");
    axi_write(RegIrqMask, '0);
    axi_read(RegRegStatus, status);
    axi_read(RegTimeNow, status);

    // Light downstream traffic, with the output held back now and then
    for (int unsigned frame = 0; frame < FrameCount; frame++) begin
      send_frame(frame);
      if (frame == FrameCount / 2) begin
        @(negedge clk_i);
        ds_out_ready_i = 1'b0;
        repeat (20) @(negedge clk_i);
        ds_out_ready_i = 1'b1;
      end
    end

    // Idle to the end, with a status read every few hundred cycles
    while (cycle < run_cycles) begin
      repeat (500) @(negedge clk_i);
      axi_read(RegStatus, status);
      axi_read(RegTimeNow, status);
    end

    if (beats_out != beats_in || frames_out != FrameCount) begin
      fail($sformatf("%0d of %0d downstream beats and %0d of %0d frames came out", beats_out, beats_in, frames_out,
                     FrameCount));
    end
    checking = 1'b0;
    $display("gate_x: %0d cycles after reset, %0d downstream frames of %0d beats through", cycle, frames_out,
             FrameBeats);
    for (int unsigned index = 0; index < NumChecked; index++) begin
      if (reset_unknown[index] != 0) begin
        $display("gate_x: %s unknown in %0d cycles in reset", checked_name[index], reset_unknown[index]);
      end
      if (unknown_count[index] != 0) begin
        $display("gate_x: %s unknown in %0d cycles after reset, from cycle %0d to %0d", checked_name[index],
                 unknown_count[index], first_unknown[index], last_unknown[index]);
      end
    end
    if (failures == 0) begin
      $display("PASS gate_x");
    end else begin
      $display("FAIL gate_x: %0d failed checks", failures);
    end
    $finish;
  end

endmodule
