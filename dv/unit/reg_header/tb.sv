// Unit test of sw/mo_regs.h against mo_reg_pkg, mo_pkg and mo_registers
// Every value is widened to 64 bits for the checks, so width rules are off here
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_reg_header;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam string NAME = "reg_header";
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_ROUNDS = 8;

  import "DPI-C" function longint mo_header_value(input string name);
  import "DPI-C" function int unsigned mo_header_entry_word(
    input int unsigned lsb,
    input int unsigned width,
    input int unsigned value,
    input int unsigned word
  );
  import "DPI-C" function int unsigned mo_header_entry_get(
    input int unsigned lsb,
    input int unsigned width,
    input int unsigned word0,
    input int unsigned word1,
    input int unsigned word2,
    input int unsigned word3
  );
  import "DPI-C" function int mo_header_macro_failures();

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;

  // AXI4-Lite
  logic                     awvalid = 1'b0;
  logic                     awready;
  reg_addr_t                awaddr = '0;
  logic                     wvalid = 1'b0;
  logic                     wready;
  logic          [    31:0] wdata = '0;
  logic          [     3:0] wstrb = '0;
  logic                     bvalid;
  logic                     bready = 1'b0;
  logic          [     1:0] bresp;
  logic                     arvalid = 1'b0;
  logic                     arready;
  reg_addr_t                araddr = '0;
  logic                     rvalid;
  logic                     rready = 1'b0;
  logic          [    31:0] rdata;
  logic          [     1:0] rresp;

  // Register outputs and status inputs
  cfg_t                     cfg;
  logic                     time_load;
  tq_t                      time_load_value;
  logic                     swap_request;
  logic                     dereg_valid;
  llid_t                    dereg_llid;
  logic                     table_req_valid;
  table_select_e            table_select;
  logic          [     7:0] table_index;
  logic                     table_write;
  logic          [   127:0] table_wdata;
  logic                     stat_read_valid;
  llid_t                    stat_read_llid;
  stat_counter_e            stat_read_counter;
  logic          [     3:0] backoff_exponent = '0;
  logic          [LLID_W:0] free_count = '0;
  logic                     irq;

  int unsigned              errors = 0;
  int unsigned              checks = 0;

  always #5 clk = ~clk;

  mo_registers #(
    .NUM_LLIDS(MAX_LLIDS),
    .VARIANT  (VARIANT_TDMA)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .s_axil_awvalid_i   (awvalid),
    .s_axil_awready_o   (awready),
    .s_axil_awaddr_i    (awaddr),
    .s_axil_awprot_i    (3'b000),
    .s_axil_wvalid_i    (wvalid),
    .s_axil_wready_o    (wready),
    .s_axil_wdata_i     (wdata),
    .s_axil_wstrb_i     (wstrb),
    .s_axil_bvalid_o    (bvalid),
    .s_axil_bready_i    (bready),
    .s_axil_bresp_o     (bresp),
    .s_axil_arvalid_i   (arvalid),
    .s_axil_arready_o   (arready),
    .s_axil_araddr_i    (araddr),
    .s_axil_arprot_i    (3'b000),
    .s_axil_rvalid_o    (rvalid),
    .s_axil_rready_i    (rready),
    .s_axil_rdata_o     (rdata),
    .s_axil_rresp_o     (rresp),
    .cfg_o              (cfg),
    .time_load_o        (time_load),
    .time_load_value_o  (time_load_value),
    .swap_request_o     (swap_request),
    .dereg_cmd_valid_o  (dereg_valid),
    .dereg_cmd_llid_o   (dereg_llid),
    .table_req_valid_o  (table_req_valid),
    .table_req_ready_i  (1'b0),
    .table_select_o     (table_select),
    .table_index_o      (table_index),
    .table_write_o      (table_write),
    .table_wdata_o      (table_wdata),
    .table_rsp_valid_i  (1'b0),
    .table_rdata_i      ('0),
    .stat_read_valid_o  (stat_read_valid),
    .stat_read_llid_o   (stat_read_llid),
    .stat_read_counter_o(stat_read_counter),
    .stat_read_done_i   (1'b0),
    .stat_read_data_i   ('0),
    .now_i              ('0),
    .events_i           ('0),
    .init_done_i        (1'b0),
    .swap_pending_i     (1'b0),
    .active_cal_count_i ('0),
    .backoff_exponent_i (backoff_exponent),
    .free_count_i       (free_count),
    .irq_o              (irq)
  );

  // Checks
  function automatic void check(string what, longint expected, longint actual);
    checks++;
    if (expected != actual) begin
      errors++;
      $display("FAIL %s: %s expected 0x%0h, got 0x%0h", NAME, what, expected, actual);
    end
  endfunction

  function automatic longint header(string name);
    longint value;
    value = mo_header_value(name);
    if (value < 0) begin
      errors++;
      $display("FAIL %s: header has no %s", NAME, name);
    end
    return value;
  endfunction

  function automatic void check_header(string name, longint expected);
    check(name, expected, header(name));
  endfunction

  function automatic void check_field(string name, int unsigned lsb, int unsigned width);
    check_header({name, "_LSB"}, lsb);
    check_header({name, "_WIDTH"}, width);
  endfunction

  // Field of a register word by the header layout
  function automatic logic [31:0] field(string name, logic [31:0] word);
    longint lsb;
    longint width;
    logic [63:0] mask;
    lsb   = header({name, "_LSB"});
    width = header({name, "_WIDTH"});
    mask  = (64'd1 << width) - 1;
    return 32'((64'(word) >> lsb) & mask);
  endfunction

  // Position and width of a field that is all ones in an otherwise zero entry
  function automatic void locate(logic [127:0] ones, output int unsigned lsb,
                                 output int unsigned width);
    lsb   = 0;
    width = 0;
    for (int bit_index = 127; bit_index >= 0; bit_index--) begin
      if (ones[bit_index]) begin
        lsb = bit_index;
        width++;
      end
    end
  endfunction

  function automatic void check_entry_field(string name, logic [127:0] ones, int unsigned value);
    int unsigned lsb;
    int unsigned width;
    logic [127:0] expected;
    locate(ones, lsb, width);
    check_field(name, lsb, width);
    expected = ones & (128'(value) << lsb);
    for (int unsigned word = 0; word < 4; word++) begin
      check({name, " packed by mo_entry_set"}, expected[32*word+:32], mo_header_entry_word(
            lsb, width, value, word));
    end
    check({name, " read by mo_entry_get"}, value & 32'((64'd1 << width) - 1), mo_header_entry_get(
          lsb, width, expected[31:0], expected[63:32], expected[95:64], expected[127:96]));
  endfunction

  // Addresses
  task automatic check_addresses();
    check_header("MO_REG_ID", REG_ID);
    check_header("MO_REG_INFO", REG_INFO);
    check_header("MO_REG_CTRL", REG_CTRL);
    check_header("MO_REG_COMMAND", REG_COMMAND);
    check_header("MO_REG_STATUS", REG_STATUS);
    check_header("MO_REG_TIME_LOAD", REG_TIME_LOAD);
    check_header("MO_REG_TIME_NOW", REG_TIME_NOW);
    check_header("MO_REG_CYCLE_PERIOD", REG_CYCLE_PERIOD);
    check_header("MO_REG_BURST_OVERHEAD", REG_BURST_OVERHEAD);
    check_header("MO_REG_PROC_MARGIN", REG_PROC_MARGIN);
    check_header("MO_REG_GATE_LEAD", REG_GATE_LEAD);
    check_header("MO_REG_CODING_MULT", REG_CODING_MULT);
    check_header("MO_REG_RELEASE_LEAD", REG_RELEASE_LEAD);
    check_header("MO_REG_MIN_GRANT", REG_MIN_GRANT);
    check_header("MO_REG_BRX_LEAD", REG_BRX_LEAD);
    check_header("MO_REG_ON_TIME_TOL", REG_ON_TIME_TOL);
    check_header("MO_REG_EARLY_WINDOW", REG_EARLY_WINDOW);
    check_header("MO_REG_LATE_WINDOW", REG_LATE_WINDOW);
    check_header("MO_REG_DRIFT_THRESHOLD", REG_DRIFT_THRESHOLD);
    check_header("MO_REG_DISC_PERIOD", REG_DISC_PERIOD);
    check_header("MO_REG_DISC_RTT_RANGE", REG_DISC_RTT_RANGE);
    check_header("MO_REG_DISC_RANDOM", REG_DISC_RANDOM);
    check_header("MO_REG_DISC_REQ_LENGTH", REG_DISC_REQ_LENGTH);
    check_header("MO_REG_WATCHDOG_TIMEOUT", REG_WATCHDOG_TIMEOUT);
    check_header("MO_REG_ACK_TIMEOUT", REG_ACK_TIMEOUT);
    check_header("MO_REG_OLT_MAC_LOW", REG_OLT_MAC_LOW);
    check_header("MO_REG_OLT_MAC_HIGH", REG_OLT_MAC_HIGH);
    check_header("MO_REG_DEREG_COMMAND", REG_DEREG_COMMAND);
    check_header("MO_REG_REG_STATUS", REG_REG_STATUS);
    check_header("MO_REG_SWEEP_STEP", REG_SWEEP_STEP);
    check_header("MO_REG_OFDMA_SYMBOL", REG_OFDMA_SYMBOL);
    check_header("MO_REG_OFDMA_BLOCK_RECIP", REG_OFDMA_BLOCK_RECIP);
    check_header("MO_REG_EQ_MARGIN", REG_EQ_MARGIN);
    check_header("MO_REG_OFDMA_FRAME", REG_OFDMA_FRAME);
    check_header("MO_REG_IRQ_CAUSE", REG_IRQ_CAUSE);
    check_header("MO_REG_IRQ_MASK", REG_IRQ_MASK);
    check_header("MO_REG_TABLE_CTRL", REG_TABLE_CTRL);
    check_header("MO_REG_TABLE_DATA0", REG_TABLE_DATA0);
    check_header("MO_REG_TABLE_DATA1", REG_TABLE_DATA1);
    check_header("MO_REG_TABLE_DATA2", REG_TABLE_DATA2);
    check_header("MO_REG_TABLE_DATA3", REG_TABLE_DATA3);
    check_header("MO_REG_STAT_CTRL", REG_STAT_CTRL);
    check_header("MO_REG_STAT_DATA", REG_STAT_DATA);
    check_header("MO_REG_COUNT_BASE", REG_COUNT_BASE);
    check_header("MO_NUM_GLOBAL_COUNTERS", NUM_GLOBAL_COUNTERS);
  endtask

  // Fields and reset values given by the packages
  task automatic check_package_fields();
    check_field("MO_CTRL_SCHED_ENABLE", CTRL_SCHED_ENABLE, 1);
    check_field("MO_CTRL_DISCOVERY_ENABLE", CTRL_DISCOVERY_ENABLE, 1);
    check_field("MO_COMMAND_TIME_LOAD", COMMAND_TIME_LOAD, 1);
    check_field("MO_COMMAND_TABLE_SWAP", COMMAND_TABLE_SWAP, 1);
    check_field("MO_STATUS_INIT_DONE", STATUS_INIT_DONE, 1);
    check_field("MO_STATUS_SWAP_PENDING", STATUS_SWAP_PENDING, 1);
    check_field("MO_STATUS_SCHED_RUNNING", STATUS_SCHED_RUNNING, 1);
    check_field("MO_STATUS_CONFIG_ERROR", STATUS_CONFIG_ERROR, 1);
    check_field("MO_STATUS_STAT_OVERFLOW", STATUS_STAT_OVERFLOW, 1);
    check_field("MO_TABLE_CTRL_INDEX", TABLE_CTRL_INDEX_LSB, $bits(table_index));
    check_field("MO_TABLE_CTRL_SELECT", TABLE_CTRL_SELECT_LSB, $bits(table_select_e));
    check_field("MO_TABLE_CTRL_WRITE", TABLE_CTRL_WRITE, 1);
    check_field("MO_TABLE_CTRL_GO", TABLE_CTRL_GO, 1);
    check_field("MO_STAT_CTRL_LLID", STAT_CTRL_LLID_LSB, LLID_W);
    check_field("MO_STAT_CTRL_COUNTER", STAT_CTRL_COUNTER_LSB, $bits(stat_counter_e));
    check_field("MO_STAT_CTRL_GO", STAT_CTRL_GO, 1);
    check_field("MO_IRQ_CAUSE_VALUE", 0, NUM_IRQ_CAUSES);
    check_field("MO_IRQ_MASK_VALUE", 0, NUM_IRQ_CAUSES);
    check_field("MO_CYCLE_PERIOD_VALUE", 0, $bits(cfg.cycle_period));
    check_field("MO_DEREG_COMMAND_LLID", 0, LLID_W);
    check_field("MO_REG_STATUS_FREE_COUNT", field_lsb("MO_REG_STATUS_FREE_COUNT"), LLID_W + 1);
    check_field("MO_REG_STATUS_BACKOFF", field_lsb("MO_REG_STATUS_BACKOFF"), $bits(backoff_exponent
                ));
    check_header("MO_TABLE_DATA_WORDS", $bits(table_wdata) / 32);
    check_header("MO_ID_RESET", ID_VALUE);
    check_header("MO_CYCLE_PERIOD_RESET", 64'(CYCLE_PERIOD_RESET));
    check_header("MO_DRIFT_THRESHOLD_RESET", 64'(DRIFT_THRESHOLD_RESET));
    check_header("MO_NUM_IRQ_CAUSES", NUM_IRQ_CAUSES);
    check_header("MO_NUM_STAT_COUNTERS", NUM_STAT_COUNTERS);
    check("header field macros", 0, mo_header_macro_failures());
  endtask

  function automatic int unsigned field_lsb(string name);
    return int'(header({name, "_LSB"}));
  endfunction

  // Enumerations
  task automatic check_enums();
    table_select_e   table_select_value;
    stat_counter_e   counter_value;
    irq_cause_e      cause_value;
    global_counter_e global_value;
    sla_class_e      class_value;
    int unsigned     count;

    table_select_value = table_select_value.first();
    do begin
      check_header({"MO_", table_select_value.name()}, table_select_value);
      table_select_value = table_select_value.next();
    end while (table_select_value != table_select_value.first());

    count = 0;
    counter_value = counter_value.first();
    do begin
      check_header({"MO_", counter_value.name()}, counter_value);
      count++;
      counter_value = counter_value.next();
    end while (counter_value != counter_value.first());
    check("stat_counter_e size", NUM_STAT_COUNTERS, count);

    count = 0;
    cause_value = cause_value.first();
    do begin
      check_header({"MO_", cause_value.name()}, cause_value);
      count++;
      cause_value = cause_value.next();
    end while (cause_value != cause_value.first());
    check("irq_cause_e size", NUM_IRQ_CAUSES, count);

    count = 0;
    global_value = global_value.first();
    do begin
      check_header({"MO_", global_value.name()}, global_value);
      count++;
      global_value = global_value.next();
    end while (global_value != global_value.first());
    check("global_counter_e size", NUM_GLOBAL_COUNTERS, count);

    class_value = class_value.first();
    do begin
      check_header({"MO_", class_value.name()}, class_value);
      class_value = class_value.next();
    end while (class_value != class_value.first());
  endtask

  // Entry layouts
  task automatic check_entries();
    sla_entry_t      sla;
    llid_entry_t     llid_entry;
    calendar_entry_t cal;

    check_header("MO_SLA_ENTRY_BITS", $bits(sla_entry_t));
    check_header("MO_LLID_ENTRY_BITS", $bits(llid_entry_t));
    check_header("MO_CAL_ENTRY_BITS", $bits(calendar_entry_t));
    check_header("MO_CAL_ENTRIES", CAL_ENTRIES);

    for (int unsigned round = 0; round < RANDOM_ROUNDS; round++) begin
      int unsigned value;
      value = random_word();

      sla = '0;
      sla.max_window = '1;
      check_entry_field("MO_SLA_MAX_WINDOW", 128'(sla), value);
      sla = '0;
      sla.cir_rate = '1;
      check_entry_field("MO_SLA_CIR_RATE", 128'(sla), value);
      sla = '0;
      sla.pir_rate = '1;
      check_entry_field("MO_SLA_PIR_RATE", 128'(sla), value);
      sla = '0;
      sla.cir_depth = '1;
      check_entry_field("MO_SLA_CIR_DEPTH", 128'(sla), value);
      sla = '0;
      sla.pir_depth = '1;
      check_entry_field("MO_SLA_PIR_DEPTH", 128'(sla), value);
      sla = '0;
      sla.excess_cap = '1;
      check_entry_field("MO_SLA_EXCESS_CAP", 128'(sla), value);
      sla = '0;
      sla.sla_class = sla_class_e'('1);
      check_entry_field("MO_SLA_CLASS", 128'(sla), value);

      llid_entry = '0;
      llid_entry.sla_index = '1;
      check_entry_field("MO_LLID_SLA_INDEX", 128'(llid_entry), value);
      llid_entry = '0;
      llid_entry.force_report = '1;
      check_entry_field("MO_LLID_FORCE_REPORT", 128'(llid_entry), value);
      llid_entry = '0;
      llid_entry.poll_interval = '1;
      check_entry_field("MO_LLID_POLL_INTERVAL", 128'(llid_entry), value);
      llid_entry = '0;
      llid_entry.service_interval = '1;
      check_entry_field("MO_LLID_SERVICE_INTERVAL", 128'(llid_entry), value);
      llid_entry = '0;
      llid_entry.enable = 1'b1;
      check_entry_field("MO_LLID_ENABLE", 128'(llid_entry), value);

      cal = '0;
      cal.length_bytes = '1;
      check_entry_field("MO_CAL_LENGTH_BYTES", 128'(cal), value);
      cal = '0;
      cal.phase_tq = '1;
      check_entry_field("MO_CAL_PHASE", 128'(cal), value);
      cal = '0;
      cal.llid = '1;
      check_entry_field("MO_CAL_LLID", 128'(cal), value);
      cal = '0;
      cal.valid = 1'b1;
      check_entry_field("MO_CAL_VALID", 128'(cal), value);
    end
  endtask

  // AXI4-Lite master, one transfer at a time
  task automatic axi_write(reg_addr_t addr, logic [31:0] data, output logic [1:0] resp);
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    bready  <= 1'b1;
    do @(posedge clk); while (!(awready && wready));
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(reg_addr_t addr, output logic [31:0] data, output logic [1:0] resp);
    @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    rready  <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  function automatic reg_addr_t address(string register_name);
    return reg_addr_t'(header({"MO_REG_", register_name}));
  endfunction

  task automatic check_reset_value(string register_name);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address(register_name), data, resp);
    check({register_name, " response"}, 0, resp);
    check({register_name, " reset value"}, header({"MO_", register_name, "_RESET"}), data);
  endtask

  // Reset values and field positions as the register file implements them
  task automatic check_design();
    logic [31:0] data;
    logic [31:0] readback;
    logic [ 1:0] resp;

    check_reset_value("ID");
    check_reset_value("CTRL");
    check_reset_value("STATUS");
    check_reset_value("TIME_LOAD");
    check_reset_value("CYCLE_PERIOD");
    check_reset_value("BURST_OVERHEAD");
    check_reset_value("PROC_MARGIN");
    check_reset_value("GATE_LEAD");
    check_reset_value("CODING_MULT");
    check_reset_value("RELEASE_LEAD");
    check_reset_value("MIN_GRANT");
    check_reset_value("BRX_LEAD");
    check_reset_value("ON_TIME_TOL");
    check_reset_value("EARLY_WINDOW");
    check_reset_value("LATE_WINDOW");
    check_reset_value("DRIFT_THRESHOLD");
    check_reset_value("DISC_PERIOD");
    check_reset_value("DISC_RTT_RANGE");
    check_reset_value("DISC_RANDOM");
    check_reset_value("DISC_REQ_LENGTH");
    check_reset_value("WATCHDOG_TIMEOUT");
    check_reset_value("ACK_TIMEOUT");
    check_reset_value("OLT_MAC_LOW");
    check_reset_value("OLT_MAC_HIGH");
    check_reset_value("SWEEP_STEP");
    check_reset_value("OFDMA_SYMBOL");
    check_reset_value("OFDMA_BLOCK_RECIP");
    check_reset_value("EQ_MARGIN");
    check_reset_value("OFDMA_FRAME");
    check_reset_value("IRQ_CAUSE");
    check_reset_value("IRQ_MASK");
    check_reset_value("TABLE_CTRL");
    check_reset_value("STAT_CTRL");
    check_reset_value("STAT_DATA");
    for (int unsigned word = 0; word < 4; word++) begin
      axi_read(address($sformatf("TABLE_DATA%0d", word)), data, resp);
      check($sformatf("TABLE_DATA%0d reset value", word), header("MO_TABLE_DATA_RESET"), data);
    end
    for (int unsigned counter = 0; counter < NUM_GLOBAL_COUNTERS; counter++) begin
      axi_read(reg_addr_t'(header("MO_REG_COUNT_BASE") + 4 * counter), data, resp);
      check($sformatf("count %0d reset value", counter), header("MO_COUNT_RESET"), data);
    end

    axi_read(address("INFO"), data, resp);
    check("INFO.NUM_LLIDS", MAX_LLIDS, field("MO_INFO_NUM_LLIDS", data));
    check("INFO.VARIANT", VARIANT_TDMA, field("MO_INFO_VARIANT", data));

    for (int unsigned round = 0; round < RANDOM_ROUNDS; round++) begin
      data = random_word();
      axi_write(address("CTRL"), data, resp);
      // Units see the enable only once the reset walks are done, so read it back instead
      axi_read(address("CTRL"), readback, resp);
      check("CTRL.SCHED_ENABLE", field("MO_CTRL_SCHED_ENABLE", data),
            field("MO_CTRL_SCHED_ENABLE", readback));
      check("CTRL.DISCOVERY_ENABLE", field("MO_CTRL_DISCOVERY_ENABLE", data), cfg.discovery_enable);

      data = random_word();
      axi_write(address("TIME_LOAD"), data, resp);
      check("TIME_LOAD.VALUE", field("MO_TIME_LOAD_VALUE", data), time_load_value);

      data = random_word();
      axi_write(address("CYCLE_PERIOD"), data, resp);
      check("CYCLE_PERIOD.VALUE", field("MO_CYCLE_PERIOD_VALUE", data), cfg.cycle_period);

      data = random_word();
      axi_write(address("BURST_OVERHEAD"), data, resp);
      check("BURST_OVERHEAD.LASER_ON", field("MO_BURST_OVERHEAD_LASER_ON", data), cfg.laser_on_tq);
      check("BURST_OVERHEAD.LASER_OFF", field("MO_BURST_OVERHEAD_LASER_OFF", data),
            cfg.laser_off_tq);
      check("BURST_OVERHEAD.SYNC", field("MO_BURST_OVERHEAD_SYNC", data), cfg.sync_tq);
      check("BURST_OVERHEAD.GUARD", field("MO_BURST_OVERHEAD_GUARD", data), cfg.guard_tq);

      data = random_word();
      axi_write(address("PROC_MARGIN"), data, resp);
      check("PROC_MARGIN.VALUE", field("MO_PROC_MARGIN_VALUE", data), cfg.proc_margin_tq);
      data = random_word();
      axi_write(address("GATE_LEAD"), data, resp);
      check("GATE_LEAD.VALUE", field("MO_GATE_LEAD_VALUE", data), cfg.gate_lead_tq);
      data = random_word();
      axi_write(address("CODING_MULT"), data, resp);
      check("CODING_MULT.VALUE", field("MO_CODING_MULT_VALUE", data), cfg.coding_mult);
      data = random_word();
      axi_write(address("RELEASE_LEAD"), data, resp);
      check("RELEASE_LEAD.VALUE", field("MO_RELEASE_LEAD_VALUE", data), cfg.release_lead_tq);
      data = random_word();
      axi_write(address("MIN_GRANT"), data, resp);
      check("MIN_GRANT.VALUE", field("MO_MIN_GRANT_VALUE", data), cfg.min_grant_bytes);
      data = random_word();
      axi_write(address("BRX_LEAD"), data, resp);
      check("BRX_LEAD.VALUE", field("MO_BRX_LEAD_VALUE", data), cfg.brx_lead_cycles);
      data = random_word();
      axi_write(address("ON_TIME_TOL"), data, resp);
      check("ON_TIME_TOL.VALUE", field("MO_ON_TIME_TOL_VALUE", data), cfg.on_time_tol_cycles);
      data = random_word();
      axi_write(address("EARLY_WINDOW"), data, resp);
      check("EARLY_WINDOW.VALUE", field("MO_EARLY_WINDOW_VALUE", data), cfg.early_window_cycles);
      data = random_word();
      axi_write(address("LATE_WINDOW"), data, resp);
      check("LATE_WINDOW.VALUE", field("MO_LATE_WINDOW_VALUE", data), cfg.late_window_cycles);
      data = random_word();
      axi_write(address("DRIFT_THRESHOLD"), data, resp);
      check("DRIFT_THRESHOLD.VALUE", field("MO_DRIFT_THRESHOLD_VALUE", data),
            cfg.drift_threshold_cycles);
      data = random_word();
      axi_write(address("DISC_PERIOD"), data, resp);
      check("DISC_PERIOD.VALUE", field("MO_DISC_PERIOD_VALUE", data), cfg.disc_period_tq);
      data = random_word();
      axi_write(address("DISC_RTT_RANGE"), data, resp);
      check("DISC_RTT_RANGE.VALUE", field("MO_DISC_RTT_RANGE_VALUE", data), cfg.disc_rtt_range_tq);
      data = random_word();
      axi_write(address("DISC_RANDOM"), data, resp);
      check("DISC_RANDOM.BASE", field("MO_DISC_RANDOM_BASE", data), cfg.disc_random_base_tq);
      check("DISC_RANDOM.MAX_EXPONENT", field("MO_DISC_RANDOM_MAX_EXPONENT", data),
            cfg.disc_max_exponent);
      data = random_word();
      axi_write(address("DISC_REQ_LENGTH"), data, resp);
      check("DISC_REQ_LENGTH.VALUE", field("MO_DISC_REQ_LENGTH_VALUE", data),
            cfg.disc_req_length_tq);
      data = random_word();
      axi_write(address("WATCHDOG_TIMEOUT"), data, resp);
      check("WATCHDOG_TIMEOUT.VALUE", field("MO_WATCHDOG_TIMEOUT_VALUE", data),
            cfg.watchdog_timeout_tq);
      data = random_word();
      axi_write(address("ACK_TIMEOUT"), data, resp);
      check("ACK_TIMEOUT.VALUE", field("MO_ACK_TIMEOUT_VALUE", data), cfg.ack_timeout_tq);
      data = random_word();
      axi_write(address("OLT_MAC_LOW"), data, resp);
      check("OLT_MAC_LOW.VALUE", field("MO_OLT_MAC_LOW_VALUE", data), cfg.olt_mac[31:0]);
      data = random_word();
      axi_write(address("OLT_MAC_HIGH"), data, resp);
      check("OLT_MAC_HIGH.VALUE", field("MO_OLT_MAC_HIGH_VALUE", data), cfg.olt_mac[47:32]);
      data = random_word();
      axi_write(address("SWEEP_STEP"), data, resp);
      check("SWEEP_STEP.VALUE", field("MO_SWEEP_STEP_VALUE", data), cfg.sweep_step_cycles);
      data = random_word();
      axi_write(address("OFDMA_SYMBOL"), data, resp);
      check("OFDMA_SYMBOL.VALUE", field("MO_OFDMA_SYMBOL_VALUE", data), cfg.ofdma_symbol_tq);
      data = random_word();
      axi_write(address("OFDMA_BLOCK_RECIP"), data, resp);
      check("OFDMA_BLOCK_RECIP.VALUE", field("MO_OFDMA_BLOCK_RECIP_VALUE", data),
            cfg.ofdma_block_recip);
      data = random_word();
      axi_write(address("EQ_MARGIN"), data, resp);
      check("EQ_MARGIN.VALUE", field("MO_EQ_MARGIN_VALUE", data), cfg.eq_margin_tq);
      data = random_word();
      axi_write(address("OFDMA_FRAME"), data, resp);
      check("OFDMA_FRAME.VALUE", field("MO_OFDMA_FRAME_VALUE", data), cfg.ofdma_frame_symbols);

      data = random_word();
      axi_write(address("IRQ_MASK"), data, resp);
      axi_read(address("IRQ_MASK"), readback, resp);
      check("IRQ_MASK.VALUE", field("MO_IRQ_MASK_VALUE", data), readback);

      data = random_word() & ~(32'd1 << header("MO_TABLE_CTRL_GO_LSB"));
      axi_write(address("TABLE_CTRL"), data, resp);
      check("TABLE_CTRL.INDEX", field("MO_TABLE_CTRL_INDEX", data), table_index);
      check("TABLE_CTRL.SELECT", field("MO_TABLE_CTRL_SELECT", data), table_select);
      check("TABLE_CTRL.WRITE", field("MO_TABLE_CTRL_WRITE", data), table_write);

      data = random_word() & ~(32'd1 << header("MO_STAT_CTRL_GO_LSB"));
      axi_write(address("STAT_CTRL"), data, resp);
      check("STAT_CTRL.LLID", field("MO_STAT_CTRL_LLID", data), stat_read_llid);
      check("STAT_CTRL.COUNTER", field("MO_STAT_CTRL_COUNTER", data), stat_read_counter);

      data = random_word();
      fork
        axi_write(address("DEREG_COMMAND"), data, resp);
        begin
          while (!dereg_valid) @(posedge clk);
          check("DEREG_COMMAND.LLID", field("MO_DEREG_COMMAND_LLID", data), dereg_llid);
        end
      join

      free_count       = (LLID_W + 1)'(random_word());
      backoff_exponent = 4'(random_word());
      axi_read(address("REG_STATUS"), data, resp);
      check("REG_STATUS.FREE_COUNT", free_count, field("MO_REG_STATUS_FREE_COUNT", data));
      check("REG_STATUS.BACKOFF", backoff_exponent, field("MO_REG_STATUS_BACKOFF", data));
    end
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired", NAME);
    $fatal(1, "watchdog");
  end

  initial begin
    void'($urandom(32'h5eed_0001));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    check_addresses();
    check_package_fields();
    check_enums();
    check_entries();
    check_design();

    if (errors == 0) begin
      $display("PASS %s (%0d checks)", NAME, checks);
      $finish;
    end else begin
      $display("FAIL %s: %0d of %0d checks failed", NAME, errors, checks);
      $fatal(1, "header mismatch");
    end
  end

endmodule
