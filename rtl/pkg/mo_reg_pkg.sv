// Mellen-OLT register map and the configuration seen by the units
package mo_reg_pkg;

  import mo_pkg::*;

  localparam int unsigned AXI_ADDR_W = 12;
  localparam int unsigned AXI_DATA_W = 32;

  typedef logic [AXI_ADDR_W-1:0] reg_addr_t;

  // Identification and control
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_INFO = 12'h004;
  localparam reg_addr_t REG_CTRL = 12'h008;
  localparam reg_addr_t REG_COMMAND = 12'h00C;
  localparam reg_addr_t REG_STATUS = 12'h010;
  localparam reg_addr_t REG_TIME_LOAD = 12'h014;
  localparam reg_addr_t REG_TIME_NOW = 12'h018;
  localparam reg_addr_t REG_CYCLE_PERIOD = 12'h01C;

  // Timeline
  localparam reg_addr_t REG_BURST_OVERHEAD = 12'h020;
  localparam reg_addr_t REG_PROC_MARGIN = 12'h024;
  localparam reg_addr_t REG_GATE_LEAD = 12'h028;
  localparam reg_addr_t REG_CODING_MULT = 12'h02C;
  localparam reg_addr_t REG_RELEASE_LEAD = 12'h030;
  localparam reg_addr_t REG_MIN_GRANT = 12'h034;

  // Burst monitor
  localparam reg_addr_t REG_BRX_LEAD = 12'h040;
  localparam reg_addr_t REG_ON_TIME_TOL = 12'h044;
  localparam reg_addr_t REG_EARLY_WINDOW = 12'h048;
  localparam reg_addr_t REG_LATE_WINDOW = 12'h04C;

  // Ranging
  localparam reg_addr_t REG_DRIFT_THRESHOLD = 12'h050;

  // Discovery and registration
  localparam reg_addr_t REG_DISC_PERIOD = 12'h060;
  localparam reg_addr_t REG_DISC_RTT_RANGE = 12'h064;
  localparam reg_addr_t REG_DISC_RANDOM = 12'h068;
  localparam reg_addr_t REG_DISC_REQ_LENGTH = 12'h06C;
  localparam reg_addr_t REG_WATCHDOG_TIMEOUT = 12'h070;
  localparam reg_addr_t REG_ACK_TIMEOUT = 12'h074;
  localparam reg_addr_t REG_OLT_MAC_LOW = 12'h078;
  localparam reg_addr_t REG_OLT_MAC_HIGH = 12'h07C;
  localparam reg_addr_t REG_DEREG_COMMAND = 12'h080;
  localparam reg_addr_t REG_REG_STATUS = 12'h084;

  // DBA
  localparam reg_addr_t REG_SWEEP_STEP = 12'h090;

  // OFDMA
  localparam reg_addr_t REG_OFDMA_SYMBOL = 12'h0A0;
  localparam reg_addr_t REG_OFDMA_BLOCK_RECIP = 12'h0A4;
  localparam reg_addr_t REG_EQ_MARGIN = 12'h0A8;
  localparam reg_addr_t REG_OFDMA_FRAME = 12'h0AC;

  // Interrupt
  localparam reg_addr_t REG_IRQ_CAUSE = 12'h0C0;
  localparam reg_addr_t REG_IRQ_MASK = 12'h0C4;

  // Indirect table access
  localparam reg_addr_t REG_TABLE_CTRL = 12'h100;
  localparam reg_addr_t REG_TABLE_DATA0 = 12'h104;
  localparam reg_addr_t REG_TABLE_DATA1 = 12'h108;
  localparam reg_addr_t REG_TABLE_DATA2 = 12'h10C;
  localparam reg_addr_t REG_TABLE_DATA3 = 12'h110;

  // Indirect counter read
  localparam reg_addr_t REG_STAT_CTRL = 12'h120;
  localparam reg_addr_t REG_STAT_DATA = 12'h124;

  // Global counters, read-only, wrapping
  localparam reg_addr_t REG_COUNT_BASE = 12'h140;
  localparam int unsigned NUM_GLOBAL_COUNTERS = 22;

  typedef enum logic [4:0] {
    COUNT_DROP_FCS           = 5'd0,
    COUNT_DROP_LENGTH        = 5'd1,
    COUNT_DROP_TRUNCATED     = 5'd2,
    COUNT_DROP_OPCODE        = 5'd3,
    COUNT_DROP_FIELDS        = 5'd4,
    COUNT_DROP_LLID          = 5'd5,
    COUNT_UNREGISTERED       = 5'd6,
    COUNT_REQ_OUTSIDE_WINDOW = 5'd7,
    COUNT_REGISTER_REFUSALS  = 5'd8,
    COUNT_COLLISIONS         = 5'd9,
    COUNT_ROGUE_BURSTS       = 5'd10,
    COUNT_STALE_BURSTS       = 5'd11,
    COUNT_GATE_MOVES         = 5'd12,
    COUNT_FIXED_GATE_DROPS   = 5'd13,
    COUNT_DRIFT_ALARMS       = 5'd14,
    COUNT_DEREGISTRATIONS    = 5'd15,
    COUNT_REGISTRATIONS      = 5'd16,
    COUNT_MISSING_BURSTS     = 5'd17,
    COUNT_DAMAGED_FIXED      = 5'd18,
    COUNT_STALE_MPCPDUS      = 5'd19,
    COUNT_LATE_GATE_DROPS    = 5'd20,
    COUNT_STALE_CANCELS      = 5'd21
  } global_counter_e;

  // Register reset values
  localparam logic [31:0] ID_VALUE = 32'h4D4F_4C54;
  localparam logic [23:0] CYCLE_PERIOD_RESET = 24'h1E_8480;
  localparam logic [15:0] DRIFT_THRESHOLD_RESET = 16'd10;

  // CTRL fields
  localparam int unsigned CTRL_SCHED_ENABLE = 0;
  localparam int unsigned CTRL_DISCOVERY_ENABLE = 1;

  // COMMAND fields, write-one pulses
  localparam int unsigned COMMAND_TIME_LOAD = 0;
  localparam int unsigned COMMAND_TABLE_SWAP = 1;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_SWAP_PENDING = 1;
  localparam int unsigned STATUS_SCHED_RUNNING = 2;
  localparam int unsigned STATUS_CONFIG_ERROR = 3;
  localparam int unsigned STATUS_STAT_OVERFLOW = 4;

  // TABLE_CTRL fields
  localparam int unsigned TABLE_CTRL_INDEX_LSB = 0;
  localparam int unsigned TABLE_CTRL_SELECT_LSB = 8;
  localparam int unsigned TABLE_CTRL_WRITE = 12;
  localparam int unsigned TABLE_CTRL_GO = 31;

  typedef enum logic [1:0] {
    TABLE_SLA      = 2'd0,
    TABLE_LLID     = 2'd1,
    TABLE_CALENDAR = 2'd2
  } table_select_e;

  // STAT_CTRL fields
  localparam int unsigned STAT_CTRL_LLID_LSB = 0;
  localparam int unsigned STAT_CTRL_COUNTER_LSB = 8;
  localparam int unsigned STAT_CTRL_GO = 31;

  // Interrupt causes
  typedef enum logic [3:0] {
    IRQ_ROGUE_BURST   = 4'd0,
    IRQ_DRIFT         = 4'd1,
    IRQ_MISSING_BURST = 4'd2,
    IRQ_EARLY_LATE    = 4'd3,
    IRQ_DEREGISTERED  = 4'd4,
    IRQ_REGISTERED    = 4'd5,
    IRQ_CONFIG_ERROR  = 4'd6,
    IRQ_COLLISION     = 4'd7,
    IRQ_MALFORMED     = 4'd8,
    IRQ_GATE_LATE     = 4'd9,
    IRQ_POOL_EMPTY    = 4'd10,
    IRQ_STALE_BURST   = 4'd11
  } irq_cause_e;
  localparam int unsigned NUM_IRQ_CAUSES = 12;

  // Configuration held in registers and seen by every unit
  typedef struct packed {
    logic        sched_enable;
    logic        discovery_enable;
    logic [23:0] cycle_period;
    logic [7:0]  laser_on_tq;
    logic [7:0]  laser_off_tq;
    logic [7:0]  sync_tq;
    logic [7:0]  guard_tq;
    logic [15:0] proc_margin_tq;
    logic [15:0] gate_lead_tq;
    logic [17:0] coding_mult;
    logic [19:0] release_lead_tq;
    logic [15:0] min_grant_bytes;
    logic [15:0] brx_lead_cycles;
    logic [15:0] on_time_tol_cycles;
    logic [15:0] early_window_cycles;
    logic [15:0] late_window_cycles;
    logic [15:0] drift_threshold_cycles;
    logic [31:0] disc_period_tq;
    logic [15:0] disc_rtt_range_tq;
    logic [15:0] disc_random_base_tq;
    logic [3:0]  disc_max_exponent;
    logic [15:0] disc_req_length_tq;
    logic [31:0] watchdog_timeout_tq;
    logic [31:0] ack_timeout_tq;
    mac_t        olt_mac;
    logic [15:0] sweep_step_cycles;
    logic [15:0] ofdma_symbol_tq;
    logic [15:0] ofdma_block_recip;
    logic [15:0] eq_margin_tq;
    logic [7:0]  ofdma_frame_symbols;
    // Computed by the enable checks and held while the scheduler runs
    logic [31:0] trim_bytes_per_tq;
    logic [8:0]  release_periods;
    logic [15:0] ofdma_block_bytes;
  } cfg_t;

  // Event pulses counted in the global counters and raised as interrupt causes
  typedef struct packed {
    logic [NUM_DROP_REASONS-1:0] drop;
    logic unregistered;
    logic stale_mpcpdu;
    logic req_outside_window;
    logic register_refusal;
    logic collision;
    logic rogue_burst;
    logic stale_burst;
    logic gate_move;
    logic fixed_gate_drop;
    logic late_gate_drop;
    logic stale_cancel;
    logic drift_alarm;
    logic deregistration;
    logic registration;
    logic missing_burst;
    logic early_late_burst;
    logic damaged_fixed;
    logic config_error;
  } events_t;

endpackage
