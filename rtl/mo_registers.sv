// Register file: configuration, commands, status, interrupt causes, global
// event counters, and indirect windows onto the configuration tables and the
// per-LLID counters. The AXI slave presents each access one cycle after its
// handshake and the event block registers the event pulses once on entry, so
// a read meets a write or an event of its own cycle before either takes effect.
// Setting CTRL.SCHED_ENABLE starts the enable checks, and the units see the
// scheduler enabled only once they pass.
module mo_registers
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS,
  parameter variant_e    VARIANT   = VARIANT_TDMA
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // AXI4-Lite
  input  logic                               s_axil_awvalid_i,
  output logic                               s_axil_awready_o,
  input  reg_addr_t                          s_axil_awaddr_i,
  input  logic          [               2:0] s_axil_awprot_i,
  input  logic                               s_axil_wvalid_i,
  output logic                               s_axil_wready_o,
  input  logic          [    AXI_DATA_W-1:0] s_axil_wdata_i,
  input  logic          [  AXI_DATA_W/8-1:0] s_axil_wstrb_i,
  output logic                               s_axil_bvalid_o,
  input  logic                               s_axil_bready_i,
  output logic          [               1:0] s_axil_bresp_o,
  input  logic                               s_axil_arvalid_i,
  output logic                               s_axil_arready_o,
  input  reg_addr_t                          s_axil_araddr_i,
  input  logic          [               2:0] s_axil_arprot_i,
  output logic                               s_axil_rvalid_o,
  input  logic                               s_axil_rready_i,
  output logic          [    AXI_DATA_W-1:0] s_axil_rdata_o,
  output logic          [               1:0] s_axil_rresp_o,
  // configuration and commands
  output cfg_t                               cfg_o,
  output logic                               time_load_o,
  output tq_t                                time_load_value_o,
  output logic                               swap_request_o,
  output logic                               dereg_cmd_valid_o,
  output llid_t                              dereg_cmd_llid_o,
  // table access
  output logic                               table_req_valid_o,
  input  logic                               table_req_ready_i,
  output table_select_e                      table_select_o,
  output logic          [               7:0] table_index_o,
  output logic                               table_write_o,
  output logic          [             127:0] table_wdata_o,
  input  logic                               table_rsp_valid_i,
  input  logic          [             127:0] table_rdata_i,
  // counter read
  output logic                               stat_read_valid_o,
  output llid_t                              stat_read_llid_o,
  output stat_counter_e                      stat_read_counter_o,
  input  logic                               stat_read_done_i,
  input  logic          [STAT_COUNTER_W-1:0] stat_read_data_i,
  // checks of the active tables for the scheduler enable
  output logic                               active_check_request_o,
  input  logic                               active_check_done_i,
  input  logic                               active_check_pass_i,
  input  cal_count_t                         active_cal_count_i,
  // status
  input  time_t                              now_i,
  input  events_t                            events_i,
  input  logic                               init_done_i,
  input  logic                               swap_pending_i,
  input  logic                               stat_overflow_i,
  input  logic          [               3:0] backoff_exponent_i,
  input  logic          [          LLID_W:0] free_count_i,
  output logic                               irq_o
);

  `include "mo_assert.svh"

  typedef logic [AXI_DATA_W-1:0] word_t;
  typedef logic [AXI_DATA_W/8-1:0] strb_t;
  typedef logic [AXI_ADDR_W-3:0] word_addr_t;

  // Field layouts beyond the register package
  localparam int unsigned INFO_NUM_LLIDS_LSB = 0;
  localparam int unsigned INFO_NUM_LLIDS_W = 16;
  localparam int unsigned INFO_VARIANT = 16;
  localparam int unsigned BURST_LASER_ON_LSB = 0;
  localparam int unsigned BURST_LASER_OFF_LSB = 8;
  localparam int unsigned BURST_SYNC_LSB = 16;
  localparam int unsigned BURST_GUARD_LSB = 24;
  localparam int unsigned BURST_FIELD_W = 8;
  localparam int unsigned DISC_RANDOM_BASE_LSB = 0;
  localparam int unsigned DISC_RANDOM_EXPONENT_LSB = 16;
  localparam int unsigned DISC_RANDOM_EXPONENT_W = 4;
  localparam int unsigned MAC_LOW_W = 32;
  localparam int unsigned MAC_HIGH_W = MAC_W - MAC_LOW_W;
  localparam int unsigned DEREG_LLID_LSB = 0;
  localparam int unsigned REG_STATUS_FREE_COUNT_LSB = 0;
  localparam int unsigned REG_STATUS_BACKOFF_LSB = 16;
  localparam int unsigned TABLE_INDEX_W = 8;
  localparam int unsigned TABLE_SELECT_W = $bits(table_select_e);
  localparam int unsigned TABLE_WORDS = 4;
  localparam int unsigned STAT_CTRL_COUNTER_W = $bits(stat_counter_e);
  localparam int unsigned COUNT_INDEX_W = AXI_ADDR_W - 2;

  // Reset values beyond the register package
  localparam cfg_t CFG_RESET = '{
    sched_enable: 1'b0,
    discovery_enable: 1'b0,
    cycle_period: CYCLE_PERIOD_RESET,
    laser_on_tq: 8'd32,
    laser_off_tq: 8'd32,
    sync_tq: 8'd32,
    guard_tq: 8'd8,
    proc_margin_tq: 16'd1024,
    gate_lead_tq: 16'd128,
    coding_mult: 18'h0_0D33,
    release_lead_tq: 20'd16384,
    min_grant_bytes: 16'd9684,
    brx_lead_cycles: 16'd20,
    on_time_tol_cycles: 16'd5,
    early_window_cycles: 16'd15,
    late_window_cycles: 16'd15,
    drift_threshold_cycles: DRIFT_THRESHOLD_RESET,
    disc_period_tq: 32'd62500,
    disc_rtt_range_tq: 16'd12500,
    disc_random_base_tq: 16'd64,
    disc_max_exponent: 4'd4,
    disc_req_length_tq: 16'd128,
    watchdog_timeout_tq: 32'd3125000,
    ack_timeout_tq: 32'd62500,
    olt_mac: '0,
    sweep_step_cycles: 16'd16,
    ofdma_symbol_tq: 16'd0,
    ofdma_block_recip: 16'd0,
    eq_margin_tq: 16'd625,
    ofdma_frame_symbols: 8'd0,
    trim_bytes_per_tq: 32'd1271076,
    release_periods: 9'd3,
    ofdma_block_bytes: 16'd0
  };

  // Enable checks
  localparam int unsigned RELEASE_LEAD_MARGIN_TQ = 540;
  localparam int unsigned SWEEP_STEP_MIN = 2;
  localparam int unsigned SWEEP_STEP_MAX = 4096;
  localparam int unsigned GUARD_CYCLES_PER_TQ = CYCLES_PER_TQ;
  localparam logic [23:0] CYCLE_PERIOD_MIN = 24'h10_0000;
  localparam int unsigned LEAD_SUM_W = 18;
  localparam int unsigned GUARD_CYCLES_W = 11;
  localparam int unsigned WINDOW_SUM_W = 17;
  localparam int unsigned FRAME_TQ_W = 24;
  localparam int unsigned MAX_FRAME_TQ = 2 ** DUR_TQ_W - 1;
  localparam int unsigned RESERVATION_W = 16;
  localparam int unsigned MAX_RESERVATIONS = EXP_DEPTH / 2;

  // Fields the enable checks read; a change restarts them
  localparam cfg_t CHECKED_TDMA = '{
    cycle_period: '1,
    laser_on_tq: '1,
    laser_off_tq: '1,
    sync_tq: '1,
    guard_tq: '1,
    proc_margin_tq: '1,
    gate_lead_tq: '1,
    coding_mult: '1,
    release_lead_tq: '1,
    min_grant_bytes: '1,
    brx_lead_cycles: '1,
    on_time_tol_cycles: '1,
    early_window_cycles: '1,
    late_window_cycles: '1,
    disc_rtt_range_tq: '1,
    watchdog_timeout_tq: '1,
    sweep_step_cycles: '1,
    default: '0
  };
  localparam cfg_t CHECKED_OFDMA_ONLY = '{
    ofdma_symbol_tq: '1,
    ofdma_block_recip: '1,
    eq_margin_tq: '1,
    ofdma_frame_symbols: '1,
    default: '0
  };
  localparam cfg_t CHECKED_FIELDS = VARIANT == VARIANT_OFDMA ?
      CHECKED_TDMA | CHECKED_OFDMA_ONLY : CHECKED_TDMA;

  // Registers the running scheduler depends on
  localparam cfg_t LOCKED_FIELDS = '{
    cycle_period: '1,
    laser_on_tq: '1,
    laser_off_tq: '1,
    sync_tq: '1,
    guard_tq: '1,
    proc_margin_tq: '1,
    gate_lead_tq: '1,
    coding_mult: '1,
    release_lead_tq: '1,
    min_grant_bytes: '1,
    brx_lead_cycles: '1,
    on_time_tol_cycles: '1,
    early_window_cycles: '1,
    late_window_cycles: '1,
    disc_rtt_range_tq: '1,
    sweep_step_cycles: '1,
    ofdma_symbol_tq: '1,
    ofdma_block_recip: '1,
    eq_margin_tq: '1,
    ofdma_frame_symbols: '1,
    default: '0
  };

  typedef enum logic [1:0] {
    SCHED_STOPPED,
    SCHED_CHECKING,
    SCHED_RUNNING
  } sched_state_e;

  // AXI slave
  logic       write_valid;
  word_addr_t write_addr;
  word_t      write_data;
  strb_t      write_strb;
  logic       write_error;
  logic       read_valid;
  word_addr_t read_addr;
  word_t      read_data;
  logic       read_error;

  mo_registers_axi u_axi (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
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
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .write_valid_o   (write_valid),
    .write_addr_o    (write_addr),
    .write_data_o    (write_data),
    .write_strb_o    (write_strb),
    .write_error_i   (write_error),
    .read_valid_o    (read_valid),
    .read_addr_o     (read_addr),
    .read_data_i     (read_data),
    .read_error_i    (read_error)
  );

  // Register state
  cfg_t                                                   cfg_q;
  cfg_t                                                   cfg_d;
  tq_t                                                    time_load_value_q;
  tq_t                                                    time_load_value_d;
  logic         [     NUM_IRQ_CAUSES-1:0]                 irq_mask_q;
  logic         [     NUM_IRQ_CAUSES-1:0]                 irq_cause;
  logic         [     NUM_IRQ_CAUSES-1:0]                 cause_clear;
  logic         [NUM_GLOBAL_COUNTERS-1:0][          31:0] count;
  logic         [     NUM_IRQ_CAUSES-1:0]                 irq_mask_d;
  events_t                                                events_all;

  // Scheduler enable
  sched_state_e                                           sched_state_q;
  sched_state_e                                           sched_state_d;
  logic                                                   sched_running;
  logic                                                   check_request_q;
  logic                                                   check_request_d;
  logic                                                   checked_change;
  logic                                                   enable_refused;
  logic                                                   settings_ok;
  cfg_t                                                   cfg_next;

  // Enable check pipeline on the register values
  logic         [         LEAD_SUM_W-1:0]                 lead_range_margin_q;
  logic         [         LEAD_SUM_W-1:0]                 lead_gate_q;
  logic         [         LEAD_SUM_W-1:0]                 lead_sum_q;
  logic         [     GUARD_CYCLES_W-1:0]                 guard_cycles_q;
  logic         [       WINDOW_SUM_W-1:0]                 window_sum_q;
  logic                                                   sweep_ok_q;
  logic                                                   tolerance_ok_q;
  logic                                                   period_ok_q;
  logic                                                   coding_ok_q;
  logic                                                   brx_ok_q;
  logic                                                   window_ok_q;
  logic                                                   fixed_ok_q;
  logic                                                   lead_ok_q;
  logic                                                   others_ok_q;
  logic                                                   ofdma_ok_q;
  logic                   [               FRAME_TQ_W-1:0] frame_tq_q;

  // Values computed at enable
  logic                                                   derive_run;
  logic                                                   derive_done;
  logic                                                   derive_settled_q;
  logic                                                   reservations_ok_q;
  logic         [                   31:0]                 derived_trim;
  logic         [                    8:0]                 derived_release_periods;
  logic         [                   15:0]                 derived_block_bytes;

  // Command pulses
  logic                                                   time_load_q;
  logic                                                   time_load_d;
  logic                                                   swap_request_q;
  logic                                                   swap_request_d;
  logic                                                   swap_wait_q;
  logic                                                   swap_wait_d;
  logic                                                   swap_command;
  logic                                                   dereg_valid_q;
  logic                                                   dereg_valid_d;
  llid_t                                                  dereg_llid_q;
  llid_t                                                  dereg_llid_d;

  // Indirect table access
  logic         [      TABLE_INDEX_W-1:0]                 table_index_q;
  logic         [      TABLE_INDEX_W-1:0]                 table_index_d;
  logic         [     TABLE_SELECT_W-1:0]                 table_select_q;
  logic         [     TABLE_SELECT_W-1:0]                 table_select_d;
  logic                                                   table_write_q;
  logic                                                   table_write_d;
  logic                                                   table_busy_q;
  logic                                                   table_busy_d;
  logic                                                   table_req_valid_q;
  logic                                                   table_req_valid_d;
  logic                                                   table_skip_q;
  logic                                                   table_skip_d;
  logic         [        TABLE_WORDS-1:0][AXI_DATA_W-1:0] table_data_q;
  logic         [        TABLE_WORDS-1:0][AXI_DATA_W-1:0] table_data_d;

  // Indirect counter read
  llid_t                                                  stat_llid_q;
  llid_t                                                  stat_llid_d;
  logic         [STAT_CTRL_COUNTER_W-1:0]                 stat_counter_q;
  logic         [STAT_CTRL_COUNTER_W-1:0]                 stat_counter_d;
  logic                                                   stat_busy_q;
  logic                                                   stat_busy_d;
  logic         [     STAT_COUNTER_W-1:0]                 stat_data_q;
  logic         [     STAT_COUNTER_W-1:0]                 stat_data_d;

  // Register images
  word_t                                                  info_image;
  word_t                                                  ctrl_image;
  word_t                                                  status_image;
  word_t                                                  burst_overhead_image;
  word_t                                                  disc_random_image;
  word_t                                                  reg_status_image;
  word_t                                                  table_ctrl_image;
  word_t                                                  stat_ctrl_image;

  // Strobe merge
  function automatic word_t merge(word_t old_value, word_t data, strb_t strb);
    word_t result;
    for (int unsigned byte_index = 0; byte_index < AXI_DATA_W / 8; byte_index++) begin
      result[8*byte_index+:8] = strb[byte_index] ? data[8*byte_index+:8]
                                                 : old_value[8*byte_index+:8];
    end
    return result;
  endfunction

  function automatic word_addr_t count_index(word_addr_t addr);
    return addr - REG_COUNT_BASE[AXI_ADDR_W-1:2];
  endfunction

  function automatic logic is_count(word_addr_t addr);
    return count_index(addr) < COUNT_INDEX_W'(NUM_GLOBAL_COUNTERS);
  endfunction

  function automatic logic is_mapped(word_addr_t addr);
    logic mapped;
    case ({
      addr, 2'b00
    })
      REG_ID, REG_INFO, REG_CTRL, REG_COMMAND, REG_STATUS, REG_TIME_LOAD, REG_TIME_NOW,
      REG_CYCLE_PERIOD, REG_BURST_OVERHEAD, REG_PROC_MARGIN, REG_GATE_LEAD, REG_CODING_MULT,
      REG_RELEASE_LEAD, REG_MIN_GRANT, REG_BRX_LEAD, REG_ON_TIME_TOL, REG_EARLY_WINDOW,
      REG_LATE_WINDOW, REG_DRIFT_THRESHOLD, REG_DISC_PERIOD, REG_DISC_RTT_RANGE,
      REG_DISC_RANDOM, REG_DISC_REQ_LENGTH, REG_WATCHDOG_TIMEOUT, REG_ACK_TIMEOUT,
      REG_OLT_MAC_LOW, REG_OLT_MAC_HIGH, REG_DEREG_COMMAND, REG_REG_STATUS, REG_SWEEP_STEP,
      REG_OFDMA_SYMBOL, REG_OFDMA_BLOCK_RECIP, REG_EQ_MARGIN, REG_OFDMA_FRAME, REG_IRQ_CAUSE,
      REG_IRQ_MASK,
      REG_TABLE_CTRL, REG_TABLE_DATA0, REG_TABLE_DATA1, REG_TABLE_DATA2, REG_TABLE_DATA3,
      REG_STAT_CTRL, REG_STAT_DATA:
      mapped = 1'b1;
      default: mapped = is_count(addr);
    endcase
    return mapped;
  endfunction

  // Event pulses, global counters and interrupt causes
  // An enable refusal joins the configuration errors of the units
  always_comb begin
    events_all              = events_i;
    events_all.config_error = events_i.config_error || enable_refused;
  end

  mo_registers_events u_events (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .events_i     (events_all),
    .cause_clear_i(cause_clear),
    .irq_mask_i   (irq_mask_q),
    .count_o      (count),
    .cause_o      (irq_cause),
    .irq_o        (irq_o)
  );

  assign sched_running = sched_state_q == SCHED_RUNNING;

  // Images of registers with several fields
  always_comb begin
    info_image = '0;
    info_image[INFO_NUM_LLIDS_LSB+:INFO_NUM_LLIDS_W] = INFO_NUM_LLIDS_W'(NUM_LLIDS);
    info_image[INFO_VARIANT] = VARIANT;

    ctrl_image = '0;
    ctrl_image[CTRL_SCHED_ENABLE] = cfg_q.sched_enable;
    ctrl_image[CTRL_DISCOVERY_ENABLE] = cfg_q.discovery_enable;

    status_image = '0;
    status_image[STATUS_INIT_DONE] = init_done_i;
    status_image[STATUS_SWAP_PENDING] = swap_pending_i || swap_wait_q || swap_request_q;
    status_image[STATUS_SCHED_RUNNING] = sched_running;
    status_image[STATUS_CONFIG_ERROR] = irq_cause[IRQ_CONFIG_ERROR];
    status_image[STATUS_STAT_OVERFLOW] = stat_overflow_i;

    burst_overhead_image = '0;
    burst_overhead_image[BURST_LASER_ON_LSB+:BURST_FIELD_W] = cfg_q.laser_on_tq;
    burst_overhead_image[BURST_LASER_OFF_LSB+:BURST_FIELD_W] = cfg_q.laser_off_tq;
    burst_overhead_image[BURST_SYNC_LSB+:BURST_FIELD_W] = cfg_q.sync_tq;
    burst_overhead_image[BURST_GUARD_LSB+:BURST_FIELD_W] = cfg_q.guard_tq;

    disc_random_image = '0;
    disc_random_image[DISC_RANDOM_BASE_LSB+:16] = cfg_q.disc_random_base_tq;
    disc_random_image[DISC_RANDOM_EXPONENT_LSB+:DISC_RANDOM_EXPONENT_W] = cfg_q.disc_max_exponent;

    reg_status_image = '0;
    reg_status_image[REG_STATUS_FREE_COUNT_LSB+:LLID_W+1] = free_count_i;
    reg_status_image[REG_STATUS_BACKOFF_LSB+:4] = backoff_exponent_i;

    table_ctrl_image = '0;
    table_ctrl_image[TABLE_CTRL_INDEX_LSB+:TABLE_INDEX_W] = table_index_q;
    table_ctrl_image[TABLE_CTRL_SELECT_LSB+:TABLE_SELECT_W] = table_select_q;
    table_ctrl_image[TABLE_CTRL_WRITE] = table_write_q;
    table_ctrl_image[TABLE_CTRL_GO] = table_busy_q;

    stat_ctrl_image = '0;
    stat_ctrl_image[STAT_CTRL_LLID_LSB+:LLID_W] = stat_llid_q;
    stat_ctrl_image[STAT_CTRL_COUNTER_LSB+:STAT_CTRL_COUNTER_W] = stat_counter_q;
    stat_ctrl_image[STAT_CTRL_GO] = stat_busy_q;
  end

  // Read
  always_comb begin
    read_data = '0;
    case ({
      read_addr, 2'b00
    })
      REG_ID:                read_data = ID_VALUE;
      REG_INFO:              read_data = info_image;
      REG_CTRL:              read_data = ctrl_image;
      REG_STATUS:            read_data = status_image;
      REG_TIME_LOAD:         read_data = time_load_value_q;
      REG_TIME_NOW:          read_data = now_i.tq;
      REG_CYCLE_PERIOD:      read_data = word_t'(cfg_q.cycle_period);
      REG_BURST_OVERHEAD:    read_data = burst_overhead_image;
      REG_PROC_MARGIN:       read_data = word_t'(cfg_q.proc_margin_tq);
      REG_GATE_LEAD:         read_data = word_t'(cfg_q.gate_lead_tq);
      REG_CODING_MULT:       read_data = word_t'(cfg_q.coding_mult);
      REG_RELEASE_LEAD:      read_data = word_t'(cfg_q.release_lead_tq);
      REG_MIN_GRANT:         read_data = word_t'(cfg_q.min_grant_bytes);
      REG_BRX_LEAD:          read_data = word_t'(cfg_q.brx_lead_cycles);
      REG_ON_TIME_TOL:       read_data = word_t'(cfg_q.on_time_tol_cycles);
      REG_EARLY_WINDOW:      read_data = word_t'(cfg_q.early_window_cycles);
      REG_LATE_WINDOW:       read_data = word_t'(cfg_q.late_window_cycles);
      REG_DRIFT_THRESHOLD:   read_data = word_t'(cfg_q.drift_threshold_cycles);
      REG_DISC_PERIOD:       read_data = cfg_q.disc_period_tq;
      REG_DISC_RTT_RANGE:    read_data = word_t'(cfg_q.disc_rtt_range_tq);
      REG_DISC_RANDOM:       read_data = disc_random_image;
      REG_DISC_REQ_LENGTH:   read_data = word_t'(cfg_q.disc_req_length_tq);
      REG_WATCHDOG_TIMEOUT:  read_data = cfg_q.watchdog_timeout_tq;
      REG_ACK_TIMEOUT:       read_data = cfg_q.ack_timeout_tq;
      REG_OLT_MAC_LOW:       read_data = cfg_q.olt_mac[MAC_LOW_W-1:0];
      REG_OLT_MAC_HIGH:      read_data = word_t'(cfg_q.olt_mac[MAC_W-1:MAC_LOW_W]);
      REG_REG_STATUS:        read_data = reg_status_image;
      REG_SWEEP_STEP:        read_data = word_t'(cfg_q.sweep_step_cycles);
      REG_OFDMA_SYMBOL:      read_data = word_t'(cfg_q.ofdma_symbol_tq);
      REG_OFDMA_BLOCK_RECIP: read_data = word_t'(cfg_q.ofdma_block_recip);
      REG_EQ_MARGIN:         read_data = word_t'(cfg_q.eq_margin_tq);
      REG_OFDMA_FRAME:       read_data = word_t'(cfg_q.ofdma_frame_symbols);
      REG_IRQ_CAUSE:         read_data = word_t'(irq_cause);
      REG_IRQ_MASK:          read_data = word_t'(irq_mask_q);
      REG_TABLE_CTRL:        read_data = table_ctrl_image;
      REG_TABLE_DATA0:       read_data = table_data_q[0];
      REG_TABLE_DATA1:       read_data = table_data_q[1];
      REG_TABLE_DATA2:       read_data = table_data_q[2];
      REG_TABLE_DATA3:       read_data = table_data_q[3];
      REG_STAT_CTRL:         read_data = stat_ctrl_image;
      REG_STAT_DATA:         read_data = stat_data_q;
      default: begin
        if (is_count(read_addr)) begin
          read_data = count[count_index(read_addr)];
        end
      end
    endcase
  end

  assign read_error  = !is_mapped(read_addr);
  assign write_error = !is_mapped(write_addr);

  // Write
  always_comb begin
    word_t word;

    cfg_d             = cfg_q;
    time_load_value_d = time_load_value_q;
    irq_mask_d        = irq_mask_q;
    time_load_d       = 1'b0;
    swap_command      = 1'b0;
    dereg_valid_d     = 1'b0;
    dereg_llid_d      = dereg_llid_q;
    table_index_d     = table_index_q;
    table_select_d    = table_select_q;
    table_write_d     = table_write_q;
    table_busy_d      = table_busy_q;
    table_req_valid_d = table_req_valid_q;
    table_skip_d      = table_skip_q;
    table_data_d      = table_data_q;
    stat_llid_d       = stat_llid_q;
    stat_counter_d    = stat_counter_q;
    stat_busy_d       = stat_busy_q;
    stat_data_d       = stat_data_q;

    cause_clear       = '0;
    word              = '0;

    if (write_valid) begin
      case ({
        write_addr, 2'b00
      })
        REG_CTRL: begin
          word                   = merge(ctrl_image, write_data, write_strb);
          cfg_d.sched_enable     = word[CTRL_SCHED_ENABLE];
          cfg_d.discovery_enable = word[CTRL_DISCOVERY_ENABLE];
        end
        REG_COMMAND: begin
          word         = merge('0, write_data, write_strb);
          time_load_d  = word[COMMAND_TIME_LOAD] && !cfg_q.sched_enable;
          swap_command = word[COMMAND_TABLE_SWAP];
        end
        REG_TIME_LOAD: begin
          time_load_value_d = merge(time_load_value_q, write_data, write_strb);
        end
        REG_CYCLE_PERIOD: begin
          word               = merge(word_t'(cfg_q.cycle_period), write_data, write_strb);
          cfg_d.cycle_period = word[$bits(cfg_q.cycle_period)-1:0];
        end
        REG_BURST_OVERHEAD: begin
          word               = merge(burst_overhead_image, write_data, write_strb);
          cfg_d.laser_on_tq  = word[BURST_LASER_ON_LSB+:BURST_FIELD_W];
          cfg_d.laser_off_tq = word[BURST_LASER_OFF_LSB+:BURST_FIELD_W];
          cfg_d.sync_tq      = word[BURST_SYNC_LSB+:BURST_FIELD_W];
          cfg_d.guard_tq     = word[BURST_GUARD_LSB+:BURST_FIELD_W];
        end
        REG_PROC_MARGIN: begin
          word                 = merge(word_t'(cfg_q.proc_margin_tq), write_data, write_strb);
          cfg_d.proc_margin_tq = word[$bits(cfg_q.proc_margin_tq)-1:0];
        end
        REG_GATE_LEAD: begin
          word               = merge(word_t'(cfg_q.gate_lead_tq), write_data, write_strb);
          cfg_d.gate_lead_tq = word[$bits(cfg_q.gate_lead_tq)-1:0];
        end
        REG_CODING_MULT: begin
          word              = merge(word_t'(cfg_q.coding_mult), write_data, write_strb);
          cfg_d.coding_mult = word[$bits(cfg_q.coding_mult)-1:0];
        end
        REG_RELEASE_LEAD: begin
          word                  = merge(word_t'(cfg_q.release_lead_tq), write_data, write_strb);
          cfg_d.release_lead_tq = word[$bits(cfg_q.release_lead_tq)-1:0];
        end
        REG_MIN_GRANT: begin
          word                  = merge(word_t'(cfg_q.min_grant_bytes), write_data, write_strb);
          cfg_d.min_grant_bytes = word[$bits(cfg_q.min_grant_bytes)-1:0];
        end
        REG_BRX_LEAD: begin
          word                  = merge(word_t'(cfg_q.brx_lead_cycles), write_data, write_strb);
          cfg_d.brx_lead_cycles = word[$bits(cfg_q.brx_lead_cycles)-1:0];
        end
        REG_ON_TIME_TOL: begin
          word = merge(word_t'(cfg_q.on_time_tol_cycles), write_data, write_strb);
          cfg_d.on_time_tol_cycles = word[$bits(cfg_q.on_time_tol_cycles)-1:0];
        end
        REG_EARLY_WINDOW: begin
          word = merge(word_t'(cfg_q.early_window_cycles), write_data, write_strb);
          cfg_d.early_window_cycles = word[$bits(cfg_q.early_window_cycles)-1:0];
        end
        REG_LATE_WINDOW: begin
          word = merge(word_t'(cfg_q.late_window_cycles), write_data, write_strb);
          cfg_d.late_window_cycles = word[$bits(cfg_q.late_window_cycles)-1:0];
        end
        REG_DRIFT_THRESHOLD: begin
          word = merge(word_t'(cfg_q.drift_threshold_cycles), write_data, write_strb);
          cfg_d.drift_threshold_cycles = word[$bits(cfg_q.drift_threshold_cycles)-1:0];
        end
        REG_DISC_PERIOD: begin
          cfg_d.disc_period_tq = merge(cfg_q.disc_period_tq, write_data, write_strb);
        end
        REG_DISC_RTT_RANGE: begin
          word = merge(word_t'(cfg_q.disc_rtt_range_tq), write_data, write_strb);
          cfg_d.disc_rtt_range_tq = word[$bits(cfg_q.disc_rtt_range_tq)-1:0];
        end
        REG_DISC_RANDOM: begin
          word = merge(disc_random_image, write_data, write_strb);
          cfg_d.disc_random_base_tq = word[DISC_RANDOM_BASE_LSB+:16];
          cfg_d.disc_max_exponent = word[DISC_RANDOM_EXPONENT_LSB+:DISC_RANDOM_EXPONENT_W];
        end
        REG_DISC_REQ_LENGTH: begin
          word = merge(word_t'(cfg_q.disc_req_length_tq), write_data, write_strb);
          cfg_d.disc_req_length_tq = word[$bits(cfg_q.disc_req_length_tq)-1:0];
        end
        REG_WATCHDOG_TIMEOUT: begin
          cfg_d.watchdog_timeout_tq = merge(cfg_q.watchdog_timeout_tq, write_data, write_strb);
        end
        REG_ACK_TIMEOUT: begin
          cfg_d.ack_timeout_tq = merge(cfg_q.ack_timeout_tq, write_data, write_strb);
        end
        REG_OLT_MAC_LOW: begin
          cfg_d.olt_mac[MAC_LOW_W-1:0] =
            merge(cfg_q.olt_mac[MAC_LOW_W-1:0], write_data, write_strb);
        end
        REG_OLT_MAC_HIGH: begin
          word = merge(word_t'(cfg_q.olt_mac[MAC_W-1:MAC_LOW_W]), write_data, write_strb);
          cfg_d.olt_mac[MAC_W-1:MAC_LOW_W] = word[MAC_HIGH_W-1:0];
        end
        REG_DEREG_COMMAND: begin
          word = merge('0, write_data, write_strb);
          if (write_strb[0] && 32'(word[DEREG_LLID_LSB+:LLID_W]) < NUM_LLIDS) begin
            dereg_valid_d = 1'b1;
            dereg_llid_d  = word[DEREG_LLID_LSB+:LLID_W];
          end
        end
        REG_SWEEP_STEP: begin
          word = merge(word_t'(cfg_q.sweep_step_cycles), write_data, write_strb);
          cfg_d.sweep_step_cycles = word[$bits(cfg_q.sweep_step_cycles)-1:0];
        end
        REG_OFDMA_SYMBOL: begin
          word = merge(word_t'(cfg_q.ofdma_symbol_tq), write_data, write_strb);
          cfg_d.ofdma_symbol_tq = word[$bits(cfg_q.ofdma_symbol_tq)-1:0];
        end
        REG_OFDMA_BLOCK_RECIP: begin
          word = merge(word_t'(cfg_q.ofdma_block_recip), write_data, write_strb);
          cfg_d.ofdma_block_recip = word[$bits(cfg_q.ofdma_block_recip)-1:0];
        end
        REG_EQ_MARGIN: begin
          word = merge(word_t'(cfg_q.eq_margin_tq), write_data, write_strb);
          cfg_d.eq_margin_tq = word[$bits(cfg_q.eq_margin_tq)-1:0];
        end
        REG_OFDMA_FRAME: begin
          word = merge(word_t'(cfg_q.ofdma_frame_symbols), write_data, write_strb);
          cfg_d.ofdma_frame_symbols = word[$bits(cfg_q.ofdma_frame_symbols)-1:0];
        end
        REG_IRQ_CAUSE: begin
          word        = merge('0, write_data, write_strb);
          cause_clear = word[NUM_IRQ_CAUSES-1:0];
        end
        REG_IRQ_MASK: begin
          word       = merge(word_t'(irq_mask_q), write_data, write_strb);
          irq_mask_d = word[NUM_IRQ_CAUSES-1:0];
        end
        REG_TABLE_CTRL: begin
          if (!table_busy_q) begin
            word           = merge(table_ctrl_image, write_data, write_strb);
            table_index_d  = word[TABLE_CTRL_INDEX_LSB+:TABLE_INDEX_W];
            table_select_d = word[TABLE_CTRL_SELECT_LSB+:TABLE_SELECT_W];
            table_write_d  = word[TABLE_CTRL_WRITE];
            if (word[TABLE_CTRL_GO]) begin
              table_busy_d = 1'b1;
              if (table_select_d == TABLE_SELECT_W'(TABLE_LLID) &&
                  32'(table_index_d) >= NUM_LLIDS) begin
                table_skip_d = 1'b1;
              end else begin
                table_req_valid_d = 1'b1;
              end
            end
          end
        end
        REG_TABLE_DATA0: begin
          if (!table_busy_q) begin
            table_data_d[0] = merge(table_data_q[0], write_data, write_strb);
          end
        end
        REG_TABLE_DATA1: begin
          if (!table_busy_q) begin
            table_data_d[1] = merge(table_data_q[1], write_data, write_strb);
          end
        end
        REG_TABLE_DATA2: begin
          if (!table_busy_q) begin
            table_data_d[2] = merge(table_data_q[2], write_data, write_strb);
          end
        end
        REG_TABLE_DATA3: begin
          if (!table_busy_q) begin
            table_data_d[3] = merge(table_data_q[3], write_data, write_strb);
          end
        end
        REG_STAT_CTRL: begin
          if (!stat_busy_q) begin
            word           = merge(stat_ctrl_image, write_data, write_strb);
            stat_llid_d    = word[STAT_CTRL_LLID_LSB+:LLID_W];
            stat_counter_d = word[STAT_CTRL_COUNTER_LSB+:STAT_CTRL_COUNTER_W];
            stat_busy_d    = word[STAT_CTRL_GO];
          end
        end
        default: ;
      endcase
    end

    // Locked registers keep their values while the scheduler runs. The
    // watchdog timeout may still be raised, because the active LLID table was
    // only checked against the value at enable, and a higher one cannot break it.
    if (sched_running) begin
      cfg_d = (cfg_d & ~LOCKED_FIELDS) | (cfg_q & LOCKED_FIELDS);
      if (cfg_d.watchdog_timeout_tq < cfg_q.watchdog_timeout_tq) begin
        cfg_d.watchdog_timeout_tq = cfg_q.watchdog_timeout_tq;
      end
    end

    // Table handshake and response; an LLID index beyond NUM_LLIDS ends at
    // once with no effect
    if (table_req_valid_q && table_req_ready_i) begin
      table_req_valid_d = 1'b0;
    end
    if (table_skip_q) begin
      table_skip_d = 1'b0;
      table_busy_d = 1'b0;
      if (!table_write_q) begin
        table_data_d = '0;
      end
    end
    if (table_rsp_valid_i && table_busy_q) begin
      table_busy_d = 1'b0;
      if (!table_write_q) begin
        table_data_d = table_rdata_i;
      end
    end

    // Counter read completion
    if (stat_read_done_i && stat_busy_q) begin
      stat_busy_d = 1'b0;
      stat_data_d = stat_read_data_i;
    end
  end

  // Enable check pipeline
  // The stages run on every cycle from the current registers. A change to a
  // checked field restarts the table walk, which takes far longer than these
  // four stages, so the result is settled whenever the walk is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_range_margin_q <= '0;
      lead_gate_q         <= '0;
      guard_cycles_q      <= '0;
      window_sum_q        <= '0;
      sweep_ok_q          <= 1'b0;
      tolerance_ok_q      <= 1'b0;
      period_ok_q         <= 1'b0;
      coding_ok_q         <= 1'b0;
      lead_sum_q          <= '0;
      brx_ok_q            <= 1'b0;
      window_ok_q         <= 1'b0;
      fixed_ok_q          <= 1'b0;
      lead_ok_q           <= 1'b0;
      others_ok_q         <= 1'b0;
      ofdma_ok_q          <= 1'b0;
      frame_tq_q          <= '0;
    end else begin
      lead_range_margin_q <= LEAD_SUM_W'(cfg_q.disc_rtt_range_tq) +
          LEAD_SUM_W'(cfg_q.proc_margin_tq);
      // The OFDMA build also needs the equalization margin ahead of a release
      if (VARIANT == VARIANT_OFDMA) begin
        lead_gate_q <= LEAD_SUM_W'(cfg_q.gate_lead_tq) + LEAD_SUM_W'(RELEASE_LEAD_MARGIN_TQ) +
            LEAD_SUM_W'(cfg_q.eq_margin_tq);
      end else begin
        lead_gate_q <= LEAD_SUM_W'(cfg_q.gate_lead_tq) + LEAD_SUM_W'(RELEASE_LEAD_MARGIN_TQ);
      end
      guard_cycles_q <= GUARD_CYCLES_W'(cfg_q.guard_tq) * GUARD_CYCLES_W'(GUARD_CYCLES_PER_TQ);
      window_sum_q <= WINDOW_SUM_W'(cfg_q.early_window_cycles) +
          WINDOW_SUM_W'(cfg_q.late_window_cycles);
      sweep_ok_q <= cfg_q.sweep_step_cycles >= 16'(SWEEP_STEP_MIN) &&
          cfg_q.sweep_step_cycles <= 16'(SWEEP_STEP_MAX);
      tolerance_ok_q <= cfg_q.on_time_tol_cycles <= cfg_q.early_window_cycles &&
          cfg_q.on_time_tol_cycles <= cfg_q.late_window_cycles;
      period_ok_q <= cfg_q.cycle_period >= CYCLE_PERIOD_MIN;
      coding_ok_q <= cfg_q.coding_mult != '0;
      // A frame must fit the 16-bit length of a frame request
      frame_tq_q <= FRAME_TQ_W'(cfg_q.ofdma_symbol_tq) * FRAME_TQ_W'(cfg_q.ofdma_frame_symbols);
      ofdma_ok_q <= VARIANT != VARIANT_OFDMA || (frame_tq_q != '0 &&
          frame_tq_q <= FRAME_TQ_W'(MAX_FRAME_TQ) && cfg_q.ofdma_block_recip != '0);

      lead_sum_q <= lead_range_margin_q + lead_gate_q;
      brx_ok_q <= cfg_q.brx_lead_cycles < 16'(guard_cycles_q);
      window_ok_q <= window_sum_q < WINDOW_SUM_W'(guard_cycles_q);
      fixed_ok_q <= sweep_ok_q && tolerance_ok_q && period_ok_q && coding_ok_q && ofdma_ok_q;

      lead_ok_q <= cfg_q.release_lead_tq >= 20'(lead_sum_q);
      others_ok_q <= brx_ok_q && window_ok_q && fixed_ok_q;
    end
  end

  assign settings_ok = lead_ok_q && others_ok_q;

  // Derived values, computed alongside the table walk and restarted with it
  assign derive_run  = check_request_q;

  mo_registers_derive #(
    .VARIANT(VARIANT)
  ) u_derive (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .run_i              (derive_run),
    .cfg_i              (cfg_q),
    .done_o             (derive_done),
    .trim_bytes_per_tq_o(derived_trim),
    .release_periods_o  (derived_release_periods),
    .ofdma_block_bytes_o(derived_block_bytes)
  );

  // The reservation list must hold every reservation within the release lead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_settled_q  <= 1'b0;
      reservations_ok_q <= 1'b0;
    end else begin
      derive_settled_q <= derive_done;
      reservations_ok_q <= RESERVATION_W'(active_cal_count_i) *
          (RESERVATION_W'(derived_release_periods) + 1'b1) <= RESERVATION_W'(MAX_RESERVATIONS);
    end
  end

  // Scheduler enable
  // The checks start once the reset walks are done. A refusal clears
  // CTRL.SCHED_ENABLE, and clearing it stops the checks or the scheduler at once.
  always_comb begin
    cfg_next       = cfg_d;
    sched_state_d  = sched_state_q;
    enable_refused = 1'b0;
    checked_change = ((cfg_d ^ cfg_q) & CHECKED_FIELDS) != '0;

    if (!cfg_d.sched_enable) begin
      sched_state_d = SCHED_STOPPED;
    end else begin
      case (sched_state_q)
        SCHED_STOPPED: begin
          if (cfg_q.sched_enable && init_done_i) begin
            sched_state_d = SCHED_CHECKING;
          end
        end
        SCHED_CHECKING: begin
          // The table walk takes at least 260 cycles and the derive at most
          // 257, so the derive terms never hold the enable back. We keep
          // them because the margin is 3 cycles and depends on the table
          // size, and reservations_ok_q needs the settled derive.
          if (check_request_q && active_check_done_i && derive_done && derive_settled_q &&
              !checked_change) begin
            if (active_check_pass_i && settings_ok && reservations_ok_q) begin
              sched_state_d              = SCHED_RUNNING;
              cfg_next.trim_bytes_per_tq = derived_trim;
              cfg_next.release_periods   = derived_release_periods;
              cfg_next.ofdma_block_bytes = derived_block_bytes;
            end else begin
              sched_state_d         = SCHED_STOPPED;
              enable_refused        = 1'b1;
              cfg_next.sched_enable = 1'b0;
            end
          end
        end
        SCHED_RUNNING: ;
        default: sched_state_d = SCHED_STOPPED;
      endcase
    end
  end

  // The table walk is dropped for one cycle after a checked field changes, so
  // it starts again with the new value.
  assign check_request_d = sched_state_d == SCHED_CHECKING && !checked_change;

  // A swap is held back while an indirect table access is in flight, so an
  // access issued before the swap command always lands in the bank it swaps in.
  // A command while the tables still have a swap pending is merged with it.
  logic swap_new;

  assign swap_new       = swap_command && !swap_pending_i;
  assign swap_request_d = (swap_wait_q || swap_new) && !table_busy_q;
  assign swap_wait_d    = (swap_wait_q || swap_new) && table_busy_q;

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q             <= CFG_RESET;
      sched_state_q     <= SCHED_STOPPED;
      check_request_q   <= 1'b0;
      time_load_value_q <= '0;
      irq_mask_q        <= '0;
      time_load_q       <= 1'b0;
      swap_request_q    <= 1'b0;
      swap_wait_q       <= 1'b0;
      dereg_valid_q     <= 1'b0;
      dereg_llid_q      <= '0;
      table_index_q     <= '0;
      table_select_q    <= '0;
      table_write_q     <= 1'b0;
      table_busy_q      <= 1'b0;
      table_req_valid_q <= 1'b0;
      table_skip_q      <= 1'b0;
      table_data_q      <= '0;
      stat_llid_q       <= '0;
      stat_counter_q    <= '0;
      stat_busy_q       <= 1'b0;
      stat_data_q       <= '0;
    end else begin
      cfg_q             <= cfg_next;
      sched_state_q     <= sched_state_d;
      check_request_q   <= check_request_d;
      time_load_value_q <= time_load_value_d;
      irq_mask_q        <= irq_mask_d;
      time_load_q       <= time_load_d;
      swap_request_q    <= swap_request_d;
      swap_wait_q       <= swap_wait_d;
      dereg_valid_q     <= dereg_valid_d;
      dereg_llid_q      <= dereg_llid_d;
      table_index_q     <= table_index_d;
      table_select_q    <= table_select_d;
      table_write_q     <= table_write_d;
      table_busy_q      <= table_busy_d;
      table_req_valid_q <= table_req_valid_d;
      table_skip_q      <= table_skip_d;
      table_data_q      <= table_data_d;
      stat_llid_q       <= stat_llid_d;
      stat_counter_q    <= stat_counter_d;
      stat_busy_q       <= stat_busy_d;
      stat_data_q       <= stat_data_d;
    end
  end

  // Outputs
  // Units see the scheduler enabled only once the enable checks have passed
  always_comb begin
    cfg_o              = cfg_q;
    cfg_o.sched_enable = sched_running;
  end
  assign time_load_o            = time_load_q;
  assign time_load_value_o      = time_load_value_q;
  assign swap_request_o         = swap_request_q;
  assign active_check_request_o = check_request_q;
  assign dereg_cmd_valid_o      = dereg_valid_q;
  assign dereg_cmd_llid_o       = dereg_llid_q;
  assign table_req_valid_o      = table_req_valid_q;
  assign table_select_o         = table_select_e'(table_select_q);
  assign table_index_o          = table_index_q;
  assign table_write_o          = table_write_q;
  assign table_wdata_o          = table_data_q;
  assign stat_read_valid_o      = stat_busy_q;
  assign stat_read_llid_o       = stat_llid_q;
  assign stat_read_counter_o    = stat_counter_e'(stat_counter_q);

  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i, now_i.phase};

  // Assertions
  `MO_ASSERT_HANDSHAKE(table_req_a, table_req_valid_o, table_req_ready_i, {
                       table_select_o, table_index_o, table_write_o, table_wdata_o})
  `MO_ASSERT(table_rsp_expected_a, table_rsp_valid_i |-> table_busy_q && !table_req_valid_q)
  `MO_ASSERT(table_req_while_busy_a, table_req_valid_q |-> table_busy_q)
  `MO_ASSERT(one_table_path_a, !(table_req_valid_q && table_skip_q))
  `MO_ASSERT(stat_done_expected_a, stat_read_done_i |-> stat_busy_q)
  `MO_ASSERT(stat_request_stable_a, stat_busy_q && !stat_read_done_i |=> $stable({stat_llid_q,
                                                                                  stat_counter_q}))
  `MO_ASSERT(swap_not_during_access_a, swap_request_q |-> !$past(table_busy_q))
  `MO_ASSERT(one_swap_source_a, !(swap_request_q && swap_wait_q))
  `MO_ASSERT(running_needs_enable_a, sched_running |-> cfg_q.sched_enable && init_done_i)
  `MO_ASSERT(running_only_after_checks_a, sched_running && !$past(sched_running) |-> $past
                                          (sched_state_q == SCHED_CHECKING))
  `MO_ASSERT(locked_while_running_a, sched_running && $past(sched_running) |-> $stable
                                     (cfg_q & LOCKED_FIELDS))
  `MO_ASSERT(watchdog_not_lowered_a, sched_running && $past(sched_running) |->
                                     cfg_q.watchdog_timeout_tq >= $past(cfg_q.watchdog_timeout_tq))
  `MO_ASSERT_KNOWN(check_result_known_a, {active_check_done_i, active_check_pass_i},
                   check_request_q)

  `MO_COVER(swap_held_c, swap_wait_q)
  `MO_COVER(enable_refused_c, enable_refused)
  `MO_COVER(check_restarted_c, sched_state_q == SCHED_CHECKING && checked_change)
  // The derive finishes before the table walk (formal/registers_derive.sby)
  `MO_ASSERT(derive_first_a, sched_state_q == SCHED_CHECKING && active_check_done_i |-> derive_done)
  `MO_COVER(reservations_refused_c, enable_refused && !reservations_ok_q)
  `MO_COVER(enable_cleared_in_check_c, sched_state_q == SCHED_CHECKING && !cfg_d.sched_enable)
  `MO_COVER(read_write_same_register_c, read_valid && write_valid && read_addr == write_addr)

endmodule
