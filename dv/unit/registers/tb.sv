// Unit test of mo_registers, with mo_config_tables and mo_statistics behind it
// The testbench keeps models in blocking variables of clocked processes,
// sizes values loosely and ignores some results, so these rules are off here
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_registers;

  // Draw streams. Every process that draws has a stream of its own, because
  // the plain and the coverage build wake the processes of one time step in
  // different orders, and one shared $urandom sequence would be handed out
  // differently in the two. The count and checksum of each stream printed at
  // the end let the two builds be compared.
  typedef enum int {
    STREAM_MAIN,
    STREAM_WRITE,
    STREAM_READ,
    STREAM_EVENTS,
    STREAM_LOOKUPS,
    STREAM_STATS,
    STREAM_RESET,
    STREAMS
  } stream_e;

  longint unsigned stream_state   [STREAMS];
  int unsigned     stream_draws   [STREAMS];
  int unsigned     stream_checksum[STREAMS];

  // xorshift64* per stream
  function automatic int unsigned random_word(stream_e stream = STREAM_MAIN);
    longint unsigned state;
    int unsigned value;
    state = stream_state[stream];
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    stream_state[stream] = state;
    value = 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    stream_draws[stream]++;
    stream_checksum[stream] = {stream_checksum[stream][26:0], stream_checksum[stream][31:27]} ^ value;
    return value;
  endfunction

  // Either bound may be the larger, as with $urandom_range
  function automatic int unsigned random_range(int unsigned high, int unsigned low = 0,
                                               stream_e stream = STREAM_MAIN);
    longint unsigned bottom;
    longint unsigned span;
    bottom = (high < low) ? high : low;
    span = ((high < low) ? low : high) - bottom + 1;
    return 32'(bottom + longint'(random_word(stream)) % span);
  endfunction

  final begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      $display("%m: stream %0d, %0d random draws, checksum %08h", stream, stream_draws[stream],
               stream_checksum[stream]);
    end
  end
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam string NAME = "registers";
  // Below MAX_LLIDS, so LLID table indexes beyond the LLIDs are exercised
  localparam int unsigned NUM_LLIDS = 128;
  localparam int unsigned SEED = 32'h5eed_0003;
  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned TABLE_ENTRIES = 256;
  localparam int unsigned BOUNDARY_PERIOD = 700;
  localparam int unsigned OP_BOUND = 4000;
  // Enable checks end within 1,024 cycles at the DBA's rate; this bench may
  // also have to wait for the reset walks first
  localparam int unsigned ENABLE_BOUND = 1024 + 2 * 256;
  localparam int unsigned NUM_SOURCES = NUM_STAT_SOURCES;

  // Latencies the register map documents
  localparam int unsigned CFG_LATENCY = 2;
  localparam int unsigned PULSE_LATENCY = 2;
  localparam int unsigned IRQ_LATENCY = 3;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Reset values and writable bits of the read-write registers
  typedef struct packed {
    reg_addr_t   addr;
    logic [31:0] reset;
    logic [31:0] writable;
    logic        locked;
  } plain_t;

  localparam int unsigned NUM_PLAIN = 33;
  localparam plain_t PLAIN[NUM_PLAIN] = '{
    '{REG_CTRL, 32'h0, 32'h3, 1'b0},
    '{REG_TIME_LOAD, 32'h0, 32'hFFFF_FFFF, 1'b0},
    '{REG_CYCLE_PERIOD, 32'h001E_8480, 32'h00FF_FFFF, 1'b1},
    '{REG_BURST_OVERHEAD, 32'h0820_2020, 32'hFFFF_FFFF, 1'b1},
    '{REG_PROC_MARGIN, 32'd1024, 32'hFFFF, 1'b1},
    '{REG_GATE_LEAD, 32'd128, 32'hFFFF, 1'b1},
    '{REG_CODING_MULT, 32'h0D33, 32'h3_FFFF, 1'b1},
    '{REG_RELEASE_LEAD, 32'd16384, 32'hF_FFFF, 1'b1},
    '{REG_MIN_GRANT, 32'd9684, 32'hFFFF, 1'b1},
    '{REG_BRX_LEAD, 32'd20, 32'hFFFF, 1'b1},
    '{REG_ON_TIME_TOL, 32'd5, 32'hFFFF, 1'b1},
    '{REG_EARLY_WINDOW, 32'd15, 32'hFFFF, 1'b1},
    '{REG_LATE_WINDOW, 32'd15, 32'hFFFF, 1'b1},
    '{REG_DRIFT_THRESHOLD, 32'd10, 32'hFFFF, 1'b0},
    '{REG_DISC_PERIOD, 32'd62500, 32'hFFFF_FFFF, 1'b0},
    '{REG_DISC_RTT_RANGE, 32'd12500, 32'hFFFF, 1'b1},
    '{REG_DISC_RANDOM, 32'h0004_0040, 32'hF_FFFF, 1'b0},
    '{REG_DISC_REQ_LENGTH, 32'd128, 32'hFFFF, 1'b0},
    '{REG_WATCHDOG_TIMEOUT, 32'd3125000, 32'hFFFF_FFFF, 1'b0},
    '{REG_ACK_TIMEOUT, 32'd62500, 32'hFFFF_FFFF, 1'b0},
    '{REG_OLT_MAC_LOW, 32'h0, 32'hFFFF_FFFF, 1'b0},
    '{REG_OLT_MAC_HIGH, 32'h0, 32'hFFFF, 1'b0},
    '{REG_SWEEP_STEP, 32'd16, 32'hFFFF, 1'b1},
    '{REG_OFDMA_SYMBOL, 32'h0, 32'hFFFF, 1'b1},
    '{REG_OFDMA_BLOCK_RECIP, 32'h0, 32'hFFFF, 1'b1},
    '{REG_EQ_MARGIN, 32'd625, 32'hFFFF, 1'b1},
    '{REG_OFDMA_FRAME, 32'h0, 32'hFF, 1'b1},
    '{REG_IRQ_MASK, 32'h0, 32'hFFF, 1'b0},
    '{REG_TABLE_DATA0, 32'h0, 32'hFFFF_FFFF, 1'b0},
    '{REG_TABLE_DATA1, 32'h0, 32'hFFFF_FFFF, 1'b0},
    '{REG_TABLE_DATA2, 32'h0, 32'hFFFF_FFFF, 1'b0},
    '{REG_TABLE_DATA3, 32'h0, 32'hFFFF_FFFF, 1'b0},
    '{REG_TABLE_CTRL, 32'h0, 32'h0000_13FF, 1'b0}
  };
  localparam logic [31:0] STAT_CTRL_WRITABLE = 32'h0000_07FF;
  localparam reg_addr_t OTHER_REGISTERS[9] = '{
    REG_ID,
    REG_INFO,
    REG_COMMAND,
    REG_STATUS,
    REG_DEREG_COMMAND,
    REG_REG_STATUS,
    REG_IRQ_CAUSE,
    REG_STAT_CTRL,
    REG_STAT_DATA
  };
  localparam reg_addr_t PAIR_REGISTERS[5] = '{
    REG_GATE_LEAD,
    REG_IRQ_MASK,
    REG_TABLE_DATA2,
    REG_OLT_MAC_LOW,
    REG_COUNT_BASE
  };
  localparam logic [31:0] GO = 32'h8000_0000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // AXI4-Lite
  logic                               awvalid;
  logic                               awready;
  reg_addr_t                          awaddr;
  logic                               wvalid;
  logic                               wready;
  logic          [              31:0] wdata;
  logic          [               3:0] wstrb;
  logic                               bvalid;
  logic                               bready;
  logic          [               1:0] bresp;
  logic                               arvalid;
  logic                               arready;
  reg_addr_t                          araddr;
  logic                               rvalid;
  logic                               rready;
  logic          [              31:0] rdata;
  logic          [               1:0] rresp;

  // Register outputs
  cfg_t                               cfg;
  logic                               time_load;
  tq_t                                time_load_value;
  logic                               swap_request;
  logic                               dereg_valid;
  llid_t                              dereg_llid;
  logic                               irq;

  // Harness wiring
  logic                               table_req_valid;
  logic                               table_req_ready;
  table_select_e                      table_select;
  logic          [               7:0] table_index;
  logic                               table_write;
  logic          [             127:0] table_wdata;
  logic                               table_rsp_valid;
  logic          [             127:0] table_rdata;
  logic                               stat_read_valid;
  llid_t                              stat_read_llid;
  stat_counter_e                      stat_read_counter;
  logic                               stat_read_done;
  logic          [STAT_COUNTER_W-1:0] stat_read_data;
  logic                               swap_pending;
  logic                               swap_refused;
  logic                               active_check_request;
  logic                               active_check_done;
  logic                               active_check_pass;
  logic                               tables_init_done;
  cal_count_t                         dba_cal_count;
  calendar_bank_t [1:0]               cal_banks;
  cal_count_t     [1:0]               cal_counts;
  logic                               cal_active_bank;
  cal_count_t                         cal_lookup_count;
  cal_count_t                         active_cal_count;
  logic                               statistics_init_done;
  logic                               statistics_overflow;
  logic                               cycle_boundary;
  logic                               dba_req;
  llid_t                              dba_llid;
  sla_entry_t                         dba_sla;
  llid_entry_t                        dba_llid_entry;
  logic          [   NUM_SOURCES-1:0] stat_valid;
  stat_event_t   [   NUM_SOURCES-1:0] stat;

  // Status inputs
  time_t                              now;
  events_t                            events;
  events_t                            random_events;
  events_t                            write_job_events;
  events_t                            read_job_events;
  events_t                            refusal_events;
  logic          [               3:0] backoff_exponent;
  logic          [          LLID_W:0] free_count;
  logic                               init_done;

  // A refused swap reaches the register file as a configuration error, as in mo_top
  always_comb begin
    refusal_events              = '0;
    refusal_events.config_error = swap_refused;
  end

  assign events    = random_events | write_job_events | read_job_events | refusal_events;
  assign init_done = tables_init_done && statistics_init_done;

  mo_registers #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT_TDMA)
  ) u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .s_axil_awvalid_i      (awvalid),
    .s_axil_awready_o      (awready),
    .s_axil_awaddr_i       (awaddr),
    .s_axil_awprot_i       (3'b000),
    .s_axil_wvalid_i       (wvalid),
    .s_axil_wready_o       (wready),
    .s_axil_wdata_i        (wdata),
    .s_axil_wstrb_i        (wstrb),
    .s_axil_bvalid_o       (bvalid),
    .s_axil_bready_i       (bready),
    .s_axil_bresp_o        (bresp),
    .s_axil_arvalid_i      (arvalid),
    .s_axil_arready_o      (arready),
    .s_axil_araddr_i       (araddr),
    .s_axil_arprot_i       (3'b000),
    .s_axil_rvalid_o       (rvalid),
    .s_axil_rready_i       (rready),
    .s_axil_rdata_o        (rdata),
    .s_axil_rresp_o        (rresp),
    .cfg_o                 (cfg),
    .time_load_o           (time_load),
    .time_load_value_o     (time_load_value),
    .swap_request_o        (swap_request),
    .dereg_cmd_valid_o     (dereg_valid),
    .dereg_cmd_llid_o      (dereg_llid),
    .table_req_valid_o     (table_req_valid),
    .table_req_ready_i     (table_req_ready),
    .table_select_o        (table_select),
    .table_index_o         (table_index),
    .table_write_o         (table_write),
    .table_wdata_o         (table_wdata),
    .table_rsp_valid_i     (table_rsp_valid),
    .table_rdata_i         (table_rdata),
    .stat_read_valid_o     (stat_read_valid),
    .stat_read_llid_o      (stat_read_llid),
    .stat_read_counter_o   (stat_read_counter),
    .stat_read_done_i      (stat_read_done),
    .stat_read_data_i      (stat_read_data),
    .active_check_request_o(active_check_request),
    .active_check_done_i   (active_check_done),
    .active_check_pass_i   (active_check_pass),
    .active_cal_count_i    (active_cal_count),
    .now_i                 (now),
    .events_i              (events),
    .init_done_i           (init_done),
    .swap_pending_i        (swap_pending),
    .stat_overflow_i       (statistics_overflow),
    .backoff_exponent_i    (backoff_exponent),
    .free_count_i          (free_count),
    .irq_o                 (irq)
  );

  mo_config_tables u_config_tables (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .cfg_i                 (cfg),
    .cycle_boundary_i      (cycle_boundary),
    .table_req_valid_i     (table_req_valid),
    .table_req_ready_o     (table_req_ready),
    .table_select_i        (table_select),
    .table_index_i         (table_index),
    .table_write_i         (table_write),
    .table_wdata_i         (table_wdata),
    .table_rsp_valid_o     (table_rsp_valid),
    .table_rdata_o         (table_rdata),
    .swap_request_i        (swap_request),
    .swap_pending_o        (swap_pending),
    .swap_refused_o        (swap_refused),
    .active_check_request_i(active_check_request),
    .active_check_done_o   (active_check_done),
    .active_check_pass_o   (active_check_pass),
    .dba_req_i             (dba_req),
    .dba_llid_i            (dba_llid),
    .dba_sla_o             (dba_sla),
    .dba_llid_o            (dba_llid_entry),
    .dba_cal_count_o       (dba_cal_count),
    .cal_banks_o           (cal_banks),
    .cal_counts_o          (cal_counts),
    .cal_active_bank_o     (cal_active_bank),
    .cal_release_bank_i    (cal_active_bank),
    .cal_lookup_llid_i     ('0),
    .cal_lookup_count_o    (cal_lookup_count),
    .active_cal_count_o    (active_cal_count),
    .init_done_o           (tables_init_done)
  );

  mo_statistics #(
    .NUM_LLIDS  (NUM_LLIDS),
    .NUM_SOURCES(NUM_SOURCES)
  ) u_statistics (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .stat_valid_i  (stat_valid),
    .stat_i        (stat),
    .read_valid_i  (stat_read_valid),
    .read_llid_i   (stat_read_llid),
    .read_counter_i(stat_read_counter),
    .read_done_o   (stat_read_done),
    .read_data_o   (stat_read_data),
    .init_done_o   (statistics_init_done),
    .overflow_o    (statistics_overflow)
  );

  // Errors
  int unsigned errors = 0;
  int unsigned reads_checked = 0;
  int unsigned writes_checked = 0;
  int unsigned lookups_checked = 0;
  int unsigned same_cycle_pairs = 0;

  function automatic void fail(string reason);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", NAME, reason, cycle);
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------
  // AXI4-Lite master with random timing
  // ---------------------------------------------------------------------
  typedef struct {
    int          id;
    reg_addr_t   addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          prompt;
    bit          in_reset;
    events_t     pulse;
  } write_job_t;

  typedef struct {
    int        id;
    reg_addr_t addr;
    bit        prompt;
    bit        in_reset;
    events_t   pulse;
  } read_job_t;

  write_job_t        write_jobs           [$];
  read_job_t         read_jobs            [$];
  int                next_id = 0;
  bit                write_done           [int];
  logic       [ 1:0] write_result         [int];
  bit                read_done            [int];
  logic       [31:0] read_result          [int];
  logic       [ 1:0] read_resp            [int];
  bit                random_timing = 1'b1;

  // Write channel
  typedef enum {
    W_IDLE,
    W_SEND,
    W_RESPONSE
  } write_state_e;

  write_state_e write_state = W_IDLE;
  write_job_t   write_current;
  bit           aw_pending;
  bit           w_pending;
  int unsigned  aw_wait;
  int unsigned  w_wait;

  function automatic int unsigned pick_wait(bit prompt, stream_e stream);
    if (prompt || !random_timing) begin
      return 0;
    end
    return (random_range(0, 3, stream) == 0) ? random_range(1, 4, stream) : 0;
  endfunction

  always @(posedge clk) begin
    write_job_events <= '0;
    if (!rst_n) begin
      if (write_state != W_IDLE && !write_current.in_reset) begin
        write_done[write_current.id] = 1'b1;
        write_result[write_current.id] = 2'bxx;
        write_state = W_IDLE;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b0;
      end
      // A job marked for the first cycle after reset is offered during reset
      if (write_state == W_IDLE && write_jobs.size() > 0 && write_jobs[0].in_reset) begin
        write_current = write_jobs.pop_front();
        write_state   = W_SEND;
        aw_pending    = 1'b1;
        w_pending     = 1'b1;
        awvalid <= 1'b1;
        awaddr  <= write_current.addr;
        wvalid  <= 1'b1;
        wdata   <= write_current.data;
        wstrb   <= write_current.strb;
      end
    end else begin
      case (write_state)
        W_IDLE: begin
          if (write_jobs.size() > 0 && (write_jobs[0].prompt || !random_timing ||
                                        random_range(0, 2, STREAM_WRITE) == 0)) begin
            write_current = write_jobs.pop_front();
            write_state   = W_SEND;
            aw_pending    = 1'b1;
            w_pending     = 1'b1;
            aw_wait       = pick_wait(write_current.prompt, STREAM_WRITE);
            w_wait        = pick_wait(write_current.prompt, STREAM_WRITE);
            write_job_events <= write_current.pulse;
          end
        end
        W_SEND: begin
          if (awvalid && awready) begin
            aw_pending = 1'b0;
            awvalid <= 1'b0;
          end
          if (wvalid && wready) begin
            w_pending = 1'b0;
            wvalid <= 1'b0;
          end
          if (!aw_pending && !w_pending) begin
            write_state = W_RESPONSE;
            bready <= random_timing ? 1'(random_range(0, 1, STREAM_WRITE)) : 1'b1;
          end
        end
        W_RESPONSE: begin
          if (bvalid && bready) begin
            write_done[write_current.id] = 1'b1;
            write_result[write_current.id] = bresp;
            write_state = W_IDLE;
            bready <= 1'b0;
          end else begin
            bready <= random_timing ? (random_range(0, 2, STREAM_WRITE) != 0) : 1'b1;
          end
        end
        default: write_state = W_IDLE;
      endcase

      // Offer address and data once their waits are over
      if (write_state == W_SEND) begin
        if (aw_pending && !awvalid) begin
          if (aw_wait == 0) begin
            awvalid <= 1'b1;
            awaddr  <= write_current.addr;
          end else begin
            aw_wait--;
          end
        end
        if (w_pending && !wvalid) begin
          if (w_wait == 0) begin
            wvalid <= 1'b1;
            wdata  <= write_current.data;
            wstrb  <= write_current.strb;
          end else begin
            w_wait--;
          end
        end
      end
    end
  end

  // Read channel
  typedef enum {
    R_IDLE,
    R_SEND,
    R_RESPONSE
  } read_state_e;

  read_state_e read_state = R_IDLE;
  read_job_t   read_current;
  int unsigned ar_wait;

  always @(posedge clk) begin
    read_job_events <= '0;
    if (!rst_n) begin
      if (read_state != R_IDLE && !read_current.in_reset) begin
        read_done[read_current.id] = 1'b1;
        read_resp[read_current.id] = 2'bxx;
        read_state = R_IDLE;
        arvalid <= 1'b0;
        rready  <= 1'b0;
      end
      if (read_state == R_IDLE && read_jobs.size() > 0 && read_jobs[0].in_reset) begin
        read_current = read_jobs.pop_front();
        read_state   = R_SEND;
        arvalid <= 1'b1;
        araddr  <= read_current.addr;
      end
    end else begin
      case (read_state)
        R_IDLE: begin
          if (read_jobs.size() > 0 && (read_jobs[0].prompt || !random_timing ||
                                       random_range(0, 2, STREAM_READ) == 0)) begin
            read_current = read_jobs.pop_front();
            read_state   = R_SEND;
            ar_wait      = pick_wait(read_current.prompt, STREAM_READ);
            read_job_events <= read_current.pulse;
          end
        end
        R_SEND: begin
          if (arvalid && arready) begin
            arvalid <= 1'b0;
            read_state = R_RESPONSE;
            rready <= random_timing ? 1'(random_range(0, 1, STREAM_READ)) : 1'b1;
          end
        end
        R_RESPONSE: begin
          if (rvalid && rready) begin
            read_done[read_current.id] = 1'b1;
            read_result[read_current.id] = rdata;
            read_resp[read_current.id] = rresp;
            read_state = R_IDLE;
            rready <= 1'b0;
          end else begin
            rready <= random_timing ? (random_range(0, 2, STREAM_READ) != 0) : 1'b1;
          end
        end
        default: read_state = R_IDLE;
      endcase

      if (read_state == R_SEND && !arvalid) begin
        if (ar_wait == 0) begin
          arvalid <= 1'b1;
          araddr  <= read_current.addr;
        end else begin
          ar_wait--;
        end
      end
    end
  end

  function automatic int queue_write(reg_addr_t addr, logic [31:0] data, logic [3:0] strb,
                                     bit prompt = 1'b0, bit in_reset = 1'b0, events_t pulse = '0);
    write_job_t job;
    job.id       = next_id++;
    job.addr     = addr;
    job.data     = data;
    job.strb     = strb;
    job.prompt   = prompt;
    job.in_reset = in_reset;
    job.pulse    = pulse;
    write_jobs.push_back(job);
    return job.id;
  endfunction

  function automatic int queue_read(reg_addr_t addr, bit prompt = 1'b0, bit in_reset = 1'b0,
                                    events_t pulse = '0);
    read_job_t job;
    job.id       = next_id++;
    job.addr     = addr;
    job.prompt   = prompt;
    job.in_reset = in_reset;
    job.pulse    = pulse;
    read_jobs.push_back(job);
    return job.id;
  endfunction

  task automatic wait_write(int id, output logic [1:0] resp);
    while (!write_done.exists(
      id
    )) begin
      @(posedge clk);
    end
    resp = write_result[id];
  endtask

  task automatic wait_read(int id, output logic [31:0] data, output logic [1:0] resp);
    while (!read_done.exists(
      id
    )) begin
      @(posedge clk);
    end
    data = read_result[id];
    resp = read_resp[id];
  endtask

  task automatic axi_write(reg_addr_t addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    wait_write(queue_write(addr, data, strb), resp);
  endtask

  task automatic axi_read(reg_addr_t addr, output logic [31:0] data);
    logic [1:0] resp;
    wait_read(queue_read(addr), data, resp);
  endtask

  // ---------------------------------------------------------------------
  // Reference model of the register file
  // ---------------------------------------------------------------------
  // The model state after cycle c holds every write whose last handshake was
  // in cycle c or before and every event pulse of cycle c or old_value. A read
  // accepted in cycle c returns the state after cycle c-1.
  logic [31:0] plain[reg_addr_t];
  logic [31:0] stat_ctrl;
  logic [31:0] stat_data;
  logic [NUM_IRQ_CAUSES-1:0] cause;
  logic [31:0] count[NUM_GLOBAL_COUNTERS];
  bit table_busy;
  longint table_skip_cycle;
  bit stat_busy;
  longint table_settle;
  longint stat_settle;
  bit swap_hold;
  longint swap_activity;

  // Scheduler enable. While a check runs its outcome is not tied to a cycle:
  // the model then masks what depends on it and learns the decision cycle from
  // the design, and checks the decision itself against its own calculation.
  bit model_running;
  bit enable_window;
  longint enable_since;
  longint relax_until;
  int unsigned enables_passed;
  int unsigned enables_refused;

  // Expected output history, newest first
  cfg_t expected_cfg[$];
  logic [31:0] expected_time_load_value[$];
  bit expected_irq[$];

  // Expected pulses by cycle
  logic [31:0] expected_time_load[longint];
  llid_t expected_dereg[longint];
  bit expected_swap[longint];

  typedef struct {
    logic [31:0] value;
    logic [31:0] mask;
    logic [1:0]  resp;
    reg_addr_t   addr;
    longint      cycle;
  } expected_read_t;

  expected_read_t expected_reads[$];
  logic [1:0] expected_bresp[$];

  // Pending indirect accesses, as software asked for them
  typedef struct {
    table_select_e select;
    logic [7:0]    index;
    logic          write;
    logic [127:0]  data;
  } table_op_t;

  table_op_t table_op;

  function automatic bit register_is_plain(reg_addr_t addr);
    return plain.exists(addr);
  endfunction

  function automatic bit register_is_count(reg_addr_t addr);
    return addr >= REG_COUNT_BASE && addr < REG_COUNT_BASE + 4 * NUM_GLOBAL_COUNTERS;
  endfunction

  function automatic bit register_is_mapped(reg_addr_t addr);
    reg_addr_t word;
    word = {addr[11:2], 2'b00};
    return register_is_plain(
      word
    ) || register_is_count(
      word
    ) || word inside {REG_ID, REG_INFO, REG_COMMAND, REG_STATUS, REG_TIME_NOW, REG_DEREG_COMMAND,
                      REG_REG_STATUS, REG_IRQ_CAUSE, REG_STAT_CTRL, REG_STAT_DATA};
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit enable_unsettled();
    return enable_window || cycle < relax_until;
  endfunction

  function automatic bit sched_running();
    return model_running;
  endfunction

  // Values the enable computes, from the registers at the last start
  logic [31:0] model_trim;
  logic [ 8:0] model_release_periods;
  logic [15:0] model_block_bytes;
  int unsigned derived_checked = 0;

  longint gate_lead_written = -1;
  logic   enable_passing;
  // States of mo_registers: 1 checking, 2 running
  assign enable_passing = u_dut.sched_state_q == 2'd1 && u_dut.sched_state_d == 2'd2;
  longint last_decision = -1;

  function automatic void derive_from_registers();
    longint coding_mult;
    longint lead;
    longint period;
    coding_mult = longint'(plain[REG_CODING_MULT][17:0]);
    lead        = longint'(plain[REG_RELEASE_LEAD][19:0]) * 256;
    period      = longint'(plain[REG_CYCLE_PERIOD][23:0]);
    model_trim  = (longint'(1) << 32) / coding_mult > 64'hFFFF_FFFF ? 32'hFFFF_FFFF :
        32'((longint'(1) << 32) / coding_mult);
    model_release_periods = 9'((lead + period - 1) / period);
    model_block_bytes = '0;
  endfunction

  function automatic cfg_t build_cfg();
    cfg_t value;
    value.ofdma_frame_symbols    = plain[REG_OFDMA_FRAME][7:0];
    value.trim_bytes_per_tq      = model_trim;
    value.release_periods        = model_release_periods;
    value.ofdma_block_bytes      = model_block_bytes;
    value.sched_enable           = model_running;
    value.discovery_enable       = plain[REG_CTRL][1];
    value.cycle_period           = plain[REG_CYCLE_PERIOD][23:0];
    value.laser_on_tq            = plain[REG_BURST_OVERHEAD][7:0];
    value.laser_off_tq           = plain[REG_BURST_OVERHEAD][15:8];
    value.sync_tq                = plain[REG_BURST_OVERHEAD][23:16];
    value.guard_tq               = plain[REG_BURST_OVERHEAD][31:24];
    value.proc_margin_tq         = plain[REG_PROC_MARGIN][15:0];
    value.gate_lead_tq           = plain[REG_GATE_LEAD][15:0];
    value.coding_mult            = plain[REG_CODING_MULT][17:0];
    value.release_lead_tq        = plain[REG_RELEASE_LEAD][19:0];
    value.min_grant_bytes        = plain[REG_MIN_GRANT][15:0];
    value.brx_lead_cycles        = plain[REG_BRX_LEAD][15:0];
    value.on_time_tol_cycles     = plain[REG_ON_TIME_TOL][15:0];
    value.early_window_cycles    = plain[REG_EARLY_WINDOW][15:0];
    value.late_window_cycles     = plain[REG_LATE_WINDOW][15:0];
    value.drift_threshold_cycles = plain[REG_DRIFT_THRESHOLD][15:0];
    value.disc_period_tq         = plain[REG_DISC_PERIOD];
    value.disc_rtt_range_tq      = plain[REG_DISC_RTT_RANGE][15:0];
    value.disc_random_base_tq    = plain[REG_DISC_RANDOM][15:0];
    value.disc_max_exponent      = plain[REG_DISC_RANDOM][19:16];
    value.disc_req_length_tq     = plain[REG_DISC_REQ_LENGTH][15:0];
    value.watchdog_timeout_tq    = plain[REG_WATCHDOG_TIMEOUT];
    value.ack_timeout_tq         = plain[REG_ACK_TIMEOUT];
    value.olt_mac                = {plain[REG_OLT_MAC_HIGH][15:0], plain[REG_OLT_MAC_LOW]};
    value.sweep_step_cycles      = plain[REG_SWEEP_STEP][15:0];
    value.ofdma_symbol_tq        = plain[REG_OFDMA_SYMBOL][15:0];
    value.ofdma_block_recip      = plain[REG_OFDMA_BLOCK_RECIP][15:0];
    value.eq_margin_tq           = plain[REG_EQ_MARGIN][15:0];
    return value;
  endfunction

  function automatic void model_reset();
    model_trim            = 32'd1271076;
    model_release_periods = 9'd3;
    model_block_bytes     = '0;
    foreach (PLAIN[index]) begin
      plain[PLAIN[index].addr] = PLAIN[index].reset;
    end
    stat_ctrl     = '0;
    stat_data     = '0;
    cause         = '0;
    table_busy    = 1'b0;
    stat_busy     = 1'b0;
    swap_hold     = 1'b0;
    model_running = 1'b0;
    enable_window = 1'b0;
    relax_until   = 0;
    foreach (count[index]) begin
      count[index] = '0;
    end
    expected_cfg.delete();
    expected_time_load_value.delete();
    expected_irq.delete();
    for (int depth = 0; depth < 4; depth++) begin
      expected_cfg.push_front(build_cfg());
      expected_time_load_value.push_front(32'h0);
      expected_irq.push_front(1'b0);
    end
    expected_time_load.delete();
    expected_dereg.delete();
    expected_swap.delete();
    expected_reads.delete();
    expected_bresp.delete();
  endfunction

  function automatic logic [NUM_GLOBAL_COUNTERS-1:0] counted(events_t pulses);
    logic [NUM_GLOBAL_COUNTERS-1:0] result;
    result                           = '0;
    result[NUM_DROP_REASONS-1:0]     = pulses.drop;
    result[COUNT_UNREGISTERED]       = pulses.unregistered;
    result[COUNT_REQ_OUTSIDE_WINDOW] = pulses.req_outside_window;
    result[COUNT_REGISTER_REFUSALS]  = pulses.register_refusal;
    result[COUNT_COLLISIONS]         = pulses.collision;
    result[COUNT_ROGUE_BURSTS]       = pulses.rogue_burst;
    result[COUNT_STALE_BURSTS]       = pulses.stale_burst;
    result[COUNT_GATE_MOVES]         = pulses.gate_move;
    result[COUNT_FIXED_GATE_DROPS]   = pulses.fixed_gate_drop;
    result[COUNT_DRIFT_ALARMS]       = pulses.drift_alarm;
    result[COUNT_DEREGISTRATIONS]    = pulses.deregistration;
    result[COUNT_REGISTRATIONS]      = pulses.registration;
    result[COUNT_MISSING_BURSTS]     = pulses.missing_burst;
    result[COUNT_DAMAGED_FIXED]      = pulses.damaged_fixed;
    result[COUNT_STALE_MPCPDUS]      = pulses.stale_mpcpdu;
    result[COUNT_LATE_GATE_DROPS]    = pulses.late_gate_drop;
    result[COUNT_STALE_CANCELS]      = pulses.stale_cancel;
    return result;
  endfunction

  function automatic logic [NUM_IRQ_CAUSES-1:0] raised(events_t pulses);
    logic [NUM_IRQ_CAUSES-1:0] result;
    result                    = '0;
    result[IRQ_ROGUE_BURST]   = pulses.rogue_burst;
    result[IRQ_DRIFT]         = pulses.drift_alarm;
    result[IRQ_MISSING_BURST] = pulses.missing_burst;
    result[IRQ_EARLY_LATE]    = pulses.early_late_burst;
    result[IRQ_DEREGISTERED]  = pulses.deregistration;
    result[IRQ_REGISTERED]    = pulses.registration;
    result[IRQ_CONFIG_ERROR]  = pulses.config_error;
    result[IRQ_COLLISION]     = pulses.collision;
    result[IRQ_MALFORMED]     = |pulses.drop;
    result[IRQ_GATE_LATE]     = pulses.gate_move | pulses.fixed_gate_drop | pulses.late_gate_drop;
    result[IRQ_POOL_EMPTY]    = pulses.register_refusal;
    result[IRQ_STALE_BURST]   = pulses.stale_burst;
    return result;
  endfunction

  // Value of a read accepted now, from the state after the previous cycle
  function automatic expected_read_t model_read(reg_addr_t addr);
    expected_read_t result;
    reg_addr_t word;
    word         = {addr[11:2], 2'b00};
    result.addr  = addr;
    result.cycle = cycle;
    result.value = '0;
    result.mask  = '1;
    result.resp  = register_is_mapped(addr) ? OKAY : SLVERR;
    if (register_is_plain(word)) begin
      result.value = plain[word];
    end else if (register_is_count(word)) begin
      result.value = count[(word-REG_COUNT_BASE)>>2];
    end else begin
      case (word)
        REG_ID:         result.value = 32'h4D4F_4C54;
        REG_INFO:       result.value = NUM_LLIDS;
        REG_STATUS: begin
          result.value[STATUS_INIT_DONE]     = init_done;
          result.value[STATUS_SCHED_RUNNING] = sched_running();
          result.value[STATUS_CONFIG_ERROR]  = cause[IRQ_CONFIG_ERROR];
          if (enable_unsettled()) begin
            result.mask[STATUS_SCHED_RUNNING] = 1'b0;
            result.mask[STATUS_CONFIG_ERROR]  = 1'b0;
          end
          if (!init_done) begin
            result.mask[STATUS_INIT_DONE]     = 1'b0;
            result.mask[STATUS_SCHED_RUNNING] = 1'b0;
          end
          if (cycle - swap_activity < 4 || swap_pending || swap_hold) begin
            result.mask[STATUS_SWAP_PENDING] = 1'b0;
          end
        end
        REG_TIME_NOW: begin
          result.value = now.tq;
          result.mask  = '0;
        end
        REG_REG_STATUS: result.value = {12'h0, backoff_exponent, 7'h0, free_count};
        REG_IRQ_CAUSE:  result.value = 32'(cause);
        REG_STAT_CTRL:  result.value = stat_ctrl | (stat_busy ? GO : 32'h0);
        REG_STAT_DATA:  result.value = stat_data;
        default:        result.value = '0;
      endcase
    end
    if (word == REG_TABLE_CTRL) begin
      result.value = result.value | (table_busy ? GO : 32'h0);
    end
    if (enable_unsettled() && word == REG_CTRL) begin
      result.mask[CTRL_SCHED_ENABLE] = 1'b0;
    end
    if (enable_unsettled() && word == REG_IRQ_CAUSE) begin
      result.mask[IRQ_CONFIG_ERROR] = 1'b0;
    end

    // Busy bits and indirect data are not tied to an exact cycle
    if ((word == REG_TABLE_CTRL || word inside {[REG_TABLE_DATA0 : REG_TABLE_DATA3]}) &&
        (table_busy || cycle - table_settle < 3)) begin
      result.mask = (word == REG_TABLE_CTRL) ? ~GO : '0;
    end
    if ((word == REG_STAT_CTRL || word == REG_STAT_DATA) &&
        (stat_busy || cycle - stat_settle < 3)) begin
      result.mask = (word == REG_STAT_CTRL) ? ~GO : '0;
    end
    if (result.resp == SLVERR) begin
      result.value = '0;
      result.mask  = '1;
    end
    return result;
  endfunction

  function automatic void model_write(reg_addr_t addr, logic [31:0] data, logic [3:0] strb);
    reg_addr_t word;
    logic [31:0] mask;
    logic [31:0] effective;
    word      = {addr[11:2], 2'b00};
    mask      = strobe_mask(strb);
    effective = data & mask;
    expected_bresp.push_back(register_is_mapped(addr) ? OKAY : SLVERR);

    if (word == REG_TABLE_CTRL) begin
      if (!table_busy) begin
        foreach (PLAIN[index]) begin
          if (PLAIN[index].addr == word) begin
            plain[word] = ((plain[word] & ~mask) | effective) & PLAIN[index].writable;
          end
        end
        if (effective & GO) begin
          table_busy = 1'b1;
          table_op.select = table_select_e'(plain[REG_TABLE_CTRL][9:8]);
          table_op.index = plain[REG_TABLE_CTRL][7:0];
          table_op.write = plain[REG_TABLE_CTRL][12];
          table_op.data = {
            plain[REG_TABLE_DATA3],
            plain[REG_TABLE_DATA2],
            plain[REG_TABLE_DATA1],
            plain[REG_TABLE_DATA0]
          };
          if (table_op.select == TABLE_LLID && table_op.index >= NUM_LLIDS) begin
            table_skip_cycle = cycle + 2;
          end
        end
      end
    end else if (word inside {[REG_TABLE_DATA0 : REG_TABLE_DATA3]}) begin
      if (!table_busy) begin
        plain[word] = (plain[word] & ~mask) | effective;
      end
    end else if (register_is_plain(word)) begin
      foreach (PLAIN[index]) begin
        if (PLAIN[index].addr == word && !(PLAIN[index].locked && sched_running())) begin
          logic [31:0] value;
          value = ((plain[word] & ~mask) | effective) & PLAIN[index].writable;
          // While running the watchdog timeout can only be raised
          if (!(word == REG_WATCHDOG_TIMEOUT && sched_running() && value < plain[word])) begin
            plain[word] = value;
          end
        end
      end
      if (word == REG_GATE_LEAD) begin
        gate_lead_written = cycle;
      end
      if (word == REG_CTRL) begin
        if (!plain[REG_CTRL][CTRL_SCHED_ENABLE]) begin
          model_running = 1'b0;
          enable_window = 1'b0;
          relax_until   = cycle + CFG_LATENCY + 2;
        end else if (!model_running && !enable_window) begin
          enable_window = 1'b1;
          enable_since  = cycle;
        end
      end
    end else begin
      case (word)
        REG_COMMAND: begin
          if (effective[COMMAND_TIME_LOAD] && !plain[REG_CTRL][CTRL_SCHED_ENABLE]) begin
            expected_time_load[cycle+PULSE_LATENCY] = plain[REG_TIME_LOAD];
          end
          if (effective[COMMAND_TABLE_SWAP] && !swap_pending) begin
            swap_activity = cycle;
            if (table_busy) begin
              swap_hold = 1'b1;
            end else begin
              expected_swap[cycle+PULSE_LATENCY] = 1'b1;
            end
          end
        end
        REG_DEREG_COMMAND: begin
          if (strb[0] && effective[7:0] < NUM_LLIDS) begin
            expected_dereg[cycle+PULSE_LATENCY] = effective[7:0];
          end
        end
        REG_IRQ_CAUSE: begin
          cause &= ~effective[NUM_IRQ_CAUSES-1:0];
        end
        REG_STAT_CTRL: begin
          if (!stat_busy) begin
            stat_ctrl = ((stat_ctrl & ~mask) | effective) & STAT_CTRL_WRITABLE;
            if (effective & GO) begin
              stat_busy = 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------
  // Reference model of the tables
  // ---------------------------------------------------------------------
  sla_entry_t          sla_bank         [2][TABLE_ENTRIES];
  llid_entry_t         llid_bank        [2][TABLE_ENTRIES];
  calendar_entry_t     cal_bank         [2][CAL_ENTRIES];
  bit                  model_active;
  bit                  swap_waiting;
  bit                  access_in_flight;
  logic        [127:0] access_expected;
  bit                  access_is_read;
  int unsigned         swaps_done = 0;

  typedef struct {
    longint      due;
    sla_entry_t  sla;
    llid_entry_t llid_entry;
    llid_t       llid;
  } lookup_t;

  lookup_t lookups[$];
  int unsigned swaps_refused = 0;

  // Swap checks with the limits now in the registers
  function automatic bit sla_passes(sla_entry_t entry);
    logic [15:0] min_grant;
    min_grant = plain[REG_MIN_GRANT][15:0];
    if (!(entry.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT})) begin
      return 1'b1;
    end
    return entry.cir_depth >= min_grant && entry.pir_depth >= min_grant &&
        entry.max_window >= min_grant;
  endfunction

  function automatic bit llid_passes(llid_entry_t entry);
    if (!entry.enable) begin
      return 1'b1;
    end
    return entry.poll_interval < entry.service_interval &&
        longint'(entry.service_interval) * 64 < longint'(plain[REG_WATCHDOG_TIMEOUT]);
  endfunction

  function automatic bit bank_passes_with(bit bank, logic [15:0] min_grant, logic [31:0] watchdog);
    logic [31:0] saved_min_grant;
    logic [31:0] saved_watchdog;
    bit result;
    saved_min_grant             = plain[REG_MIN_GRANT];
    saved_watchdog              = plain[REG_WATCHDOG_TIMEOUT];
    plain[REG_MIN_GRANT]        = 32'(min_grant);
    plain[REG_WATCHDOG_TIMEOUT] = watchdog;
    result                      = bank_passes(bank);
    plain[REG_MIN_GRANT]        = saved_min_grant;
    plain[REG_WATCHDOG_TIMEOUT] = saved_watchdog;
    return result;
  endfunction

  function automatic int calendar_count(bit bank);
    int count = 0;
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      count += cal_bank[bank][index].valid;
    end
    return count;
  endfunction

  // Calendars in this test hold reservations packed from phase 0, so only
  // the fill rule and the count can fail
  function automatic bit calendar_passes(bit bank);
    for (int index = 1; index < CAL_ENTRIES; index++) begin
      if (cal_bank[bank][index].valid && !cal_bank[bank][index-1].valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit bank_passes(bit bank);
    if (!calendar_passes(bank)) begin
      return 1'b0;
    end
    for (int index = 0; index < TABLE_ENTRIES; index++) begin
      if (!sla_passes(sla_bank[bank][index]) || !llid_passes(llid_bank[bank][index])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Enable checks, from the model registers and the model active banks
  function automatic string enable_violation();
    cfg_t   value;
    longint guard_cycles;
    value = build_cfg();
    guard_cycles = 5 * longint'(value.guard_tq);
    if (longint'(value.release_lead_tq) < longint'(value.disc_rtt_range_tq) +
        longint'(value.proc_margin_tq) + longint'(value.gate_lead_tq) + 540) begin
      return "release lead";
    end
    if (value.sweep_step_cycles < 2 || value.sweep_step_cycles > 4096) begin
      return "sweep step";
    end
    if (longint'(value.brx_lead_cycles) >= guard_cycles) begin
      return "receiver lead";
    end
    if (value.on_time_tol_cycles > value.early_window_cycles ||
        value.on_time_tol_cycles > value.late_window_cycles) begin
      return "on-time tolerance";
    end
    if (longint'(value.early_window_cycles) + longint'(value.late_window_cycles) >= guard_cycles)
        begin
      return "burst windows";
    end
    if (value.cycle_period < 24'h10_0000) begin
      return "cycle period";
    end
    if (value.coding_mult == 0) begin
      return "coding multiplier";
    end
    if (!bank_passes(model_active)) begin
      return "active tables";
    end
    if (calendar_count(model_active) * (((longint'(value.release_lead_tq) * 256) +
        longint'(value.cycle_period) - 1) / longint'(value.cycle_period) + 1) > 256) begin
      return "reservation count";
    end
    return "";
  endfunction

  function automatic void tables_reset();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < TABLE_ENTRIES; index++) begin
        sla_bank[bank][index]  = '0;
        llid_bank[bank][index] = '0;
      end
      for (int index = 0; index < CAL_ENTRIES; index++) begin
        cal_bank[bank][index] = '0;
      end
    end
    model_active     = 1'b0;
    swap_waiting     = 1'b0;
    access_in_flight = 1'b0;
    lookups.delete();
  endfunction

  // ---------------------------------------------------------------------
  // Reference model of the per-LLID counters
  // ---------------------------------------------------------------------
  logic [31:0] stat_model[NUM_LLIDS][NUM_STAT_COUNTERS];

  function automatic void statistics_reset();
    for (int llid = 0; llid < NUM_LLIDS; llid++) begin
      for (int counter = 0; counter < NUM_STAT_COUNTERS; counter++) begin
        stat_model[llid][counter] = '0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Monitor: applies each cycle to the models and checks the outputs
  // ---------------------------------------------------------------------
  bit                                  aw_seen;
  bit                                  w_seen;
  reg_addr_t                           seen_addr;
  logic      [                   31:0] seen_data;
  logic      [                    3:0] seen_strb;
  bit                                  checks_on = 1'b1;
  logic      [NUM_GLOBAL_COUNTERS-1:0] counted_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      tables_reset();
      statistics_reset();
      aw_seen = 1'b0;
      w_seen = 1'b0;
      table_settle = -100;
      table_skip_cycle = -100;
      stat_settle = -100;
      swap_activity = -100;
    end else begin
      // Outputs against the state of earlier cycles
      if (checks_on) begin
        cfg_t expected_now;
        cfg_t seen_now;
        expected_now = expected_cfg[CFG_LATENCY-1];
        seen_now     = cfg;
        if (enable_unsettled()) begin
          expected_now.sched_enable = 1'b0;
          seen_now.sched_enable     = 1'b0;
          expected_now.trim_bytes_per_tq = '0;
          seen_now.trim_bytes_per_tq     = '0;
          expected_now.release_periods   = '0;
          seen_now.release_periods       = '0;
          expected_now.ofdma_block_bytes = '0;
          seen_now.ofdma_block_bytes     = '0;
        end
        if (seen_now != expected_now) begin
          fail("cfg_o differs from the registers written");
        end
        if (time_load_value != expected_time_load_value[CFG_LATENCY-1]) begin
          fail("time_load_value_o differs from TIME_LOAD");
        end
        if (irq != expected_irq[IRQ_LATENCY-1]) begin
          fail($sformatf("irq_o is %0b, expected %0b", irq, expected_irq[IRQ_LATENCY-1]));
        end
      end
      if (time_load != expected_time_load.exists(
          cycle
        ) || (time_load && time_load_value != expected_time_load[cycle])) begin
        fail("time_load_o pulse wrong");
      end
      if (dereg_valid != expected_dereg.exists(
          cycle
        ) || (dereg_valid && dereg_llid != expected_dereg[cycle])) begin
        fail("dereg_cmd_valid_o pulse wrong");
      end
      if (swap_request != expected_swap.exists(cycle)) begin
        fail("swap_request_o pulse wrong");
      end
      expected_time_load.delete(cycle);
      expected_dereg.delete(cycle);
      expected_swap.delete(cycle);

      // Reads accepted this cycle see the state before it
      if (arvalid && arready) begin
        expected_reads.push_back(model_read(araddr));
      end
      if (rvalid && rready) begin
        expected_read_t expected;
        if (expected_reads.size() == 0) begin
          fail("read response with no read");
        end else begin
          expected = expected_reads.pop_front();
          reads_checked++;
          if (rresp != expected.resp) begin
            fail($sformatf(
                 "read of 0x%03h responded %0d, expected %0d", expected.addr, rresp, expected.resp
                 ));
          end else if (((rdata ^ expected.value) & expected.mask) != 0) begin
            fail($sformatf(
                 "read of 0x%03h returned 0x%08h, expected 0x%08h",
                 expected.addr,
                 rdata,
                 expected.value
                 ));
          end else if (expected.addr == REG_TIME_NOW && (rdata - expected.value) > 32'd1) begin
            fail("TIME_NOW outside its window");
          end
        end
      end
      if (arvalid && arready && awvalid && awready && wvalid && wready &&
          {araddr[11:2], 2'b00} == {awaddr[11:2], 2'b00}) begin
        same_cycle_pairs++;
      end

      // Indirect access completions
      if (table_rsp_valid) begin
        if (!access_in_flight) begin
          fail("table response with no access");
        end else if (access_is_read && table_rdata != access_expected) begin
          fail($sformatf("table read returned %h, expected %h", table_rdata, access_expected));
        end
        access_in_flight = 1'b0;
        table_busy = 1'b0;
        table_settle = cycle;
        if (access_is_read) begin
          {plain[REG_TABLE_DATA3], plain[REG_TABLE_DATA2], plain[REG_TABLE_DATA1],
           plain[REG_TABLE_DATA0]} = access_expected;
        end
        if (swap_hold) begin
          swap_hold = 1'b0;
          swap_activity = cycle;
          expected_swap[cycle+PULSE_LATENCY] = 1'b1;
        end
      end
      if (table_busy && cycle == table_skip_cycle) begin
        table_busy   = 1'b0;
        table_settle = cycle;
        if (!table_op.write) begin
          {plain[REG_TABLE_DATA3], plain[REG_TABLE_DATA2], plain[REG_TABLE_DATA1],
           plain[REG_TABLE_DATA0]} = '0;
        end
        if (swap_hold) begin
          swap_hold = 1'b0;
          swap_activity = cycle;
          expected_swap[cycle+PULSE_LATENCY] = 1'b1;
        end
      end
      if (stat_read_done) begin
        stat_busy   = 1'b0;
        stat_settle = cycle;
        stat_data   = stat_read_data;
      end
      if (stat_read_valid && !stat_busy && cycle - stat_settle > 1) begin
        fail("counter read with none asked for");
      end
      if (stat_read_valid && (stat_read_llid != stat_ctrl[7:0] ||
                              stat_read_counter != stat_ctrl[10:8])) begin
        fail("counter read port differs from STAT_CTRL");
      end

      // Enable decisions, taken by the design on the registers before this
      // cycle's write; the refusal joins this cycle's events
      if (u_dut.enable_refused || enable_passing) begin
        string violation;
        violation = enable_violation();
        last_decision = cycle;
        if (!enable_window) begin
          fail("enable decided with no check running");
        end else if (cycle - enable_since > ENABLE_BOUND) begin
          fail($sformatf("enable decided %0d cycles after the write", cycle - enable_since));
        end
        if (u_dut.enable_refused) begin
          enables_refused++;
          if (violation == "") begin
            fail("enable refused although every check passes");
          end
          plain[REG_CTRL][CTRL_SCHED_ENABLE] = 1'b0;
          cause[IRQ_CONFIG_ERROR] = 1'b1;
        end else begin
          enables_passed++;
          if (violation != "") begin
            fail({"scheduler started although this check fails: ", violation});
          end
          model_running = 1'b1;
          derive_from_registers();
        end
        enable_window = 1'b0;
        relax_until   = cycle + CFG_LATENCY + 2;
      end

      // Write whose last handshake is this cycle
      if (awvalid && awready) begin
        aw_seen   = 1'b1;
        seen_addr = awaddr;
      end
      if (wvalid && wready) begin
        w_seen    = 1'b1;
        seen_data = wdata;
        seen_strb = wstrb;
      end
      if (aw_seen && w_seen) begin
        model_write(seen_addr, seen_data, seen_strb);
        writes_checked++;
        aw_seen = 1'b0;
        w_seen  = 1'b0;
      end
      if (bvalid && bready) begin
        if (expected_bresp.size() == 0) begin
          fail("write response with no write");
        end else if (bresp != expected_bresp.pop_front()) begin
          fail("write response code wrong");
        end
      end

      // Events of this cycle; a clear in the same cycle loses
      cause |= raised(events);
      counted_now = counted(events);
      for (int counter = 0; counter < NUM_GLOBAL_COUNTERS; counter++) begin
        if (counted_now[counter]) begin
          count[counter]++;
        end
      end

      expected_cfg.push_front(build_cfg());
      void'(expected_cfg.pop_back());
      expected_time_load_value.push_front(plain[REG_TIME_LOAD]);
      void'(expected_time_load_value.pop_back());
      expected_irq.push_front(|(cause & plain[REG_IRQ_MASK][NUM_IRQ_CAUSES-1:0]));
      void'(expected_irq.pop_back());

      // Table port: the request must be the one software asked for
      if (table_req_valid && !table_busy) begin
        fail("table request with GO clear");
      end
      if (table_req_valid && table_req_ready) begin
        if (table_select != table_op.select || table_index != table_op.index ||
            table_write != table_op.write || (table_op.write && table_wdata != table_op.data)) begin
          fail("table request differs from TABLE_CTRL and TABLE_DATA");
        end
        access_in_flight = 1'b1;
        access_is_read   = !table_write;
        access_expected  = '0;
        case (table_select)
          TABLE_SLA: begin
            if (table_write) begin
              sla_bank[!model_active][table_index] = sla_entry_t'(table_wdata);
            end else begin
              access_expected = 128'(sla_bank[!model_active][table_index]);
            end
          end
          TABLE_LLID: begin
            if (table_write) begin
              llid_bank[!model_active][table_index] = llid_entry_t'(table_wdata[63:0]);
            end else begin
              access_expected = 128'(llid_bank[!model_active][table_index]);
            end
          end
          TABLE_CALENDAR: begin
            if (table_index < CAL_ENTRIES) begin
              if (table_write) begin
                cal_bank[!model_active][table_index] = calendar_entry_t'(table_wdata[47:0]);
              end else begin
                access_expected = 128'(cal_bank[!model_active][table_index]);
              end
            end
          end
          default: ;
        endcase
      end

      // Look-ups of this cycle use the bank active in it
      if (dba_req) begin
        lookup_t lookup;
        lookup.due        = cycle + TABLE_READ_LATENCY;
        lookup.llid       = dba_llid;
        lookup.llid_entry = llid_bank[model_active][dba_llid];
        lookup.sla        = sla_bank[model_active][lookup.llid_entry.sla_index];
        lookups.push_back(lookup);
      end
      if (lookups.size() > 0 && lookups[0].due == cycle) begin
        lookup_t lookup;
        lookup = lookups.pop_front();
        lookups_checked++;
        if (dba_sla != lookup.sla || dba_llid_entry != lookup.llid_entry) begin
          fail($sformatf("look-up of LLID %0d returned the wrong entries", lookup.llid));
        end
      end

      // Swap at a boundary after the checks pass, or a refusal. The design gives
      // the cycle, and the model whether the swap may happen at all.
      if (swap_refused) begin
        swaps_refused++;
        if (!swap_waiting) begin
          fail("swap refused with none pending");
        end else if (bank_passes(!model_active)) begin
          fail("swap refused although the shadow banks pass every check");
        end
        swap_waiting = 1'b0;
      end
      if (u_config_tables.swap_now) begin
        if (!swap_waiting || !cycle_boundary || access_in_flight) begin
          fail("banks swapped with no swap pending, away from a boundary or during an access");
        end else if (!bank_passes(!model_active)) begin
          fail("banks swapped although the shadow banks break a check");
        end
        model_active = !model_active;
        swap_waiting = 1'b0;
        swaps_done++;
        for (int index = 0; index < TABLE_ENTRIES; index++) begin
          sla_bank[!model_active][index]  = sla_bank[model_active][index];
          llid_bank[!model_active][index] = llid_bank[model_active][index];
        end
        for (int index = 0; index < CAL_ENTRIES; index++) begin
          cal_bank[!model_active][index] = cal_bank[model_active][index];
        end
      end
      // A request while a swap is pending, its refresh included, is merged
      if (swap_request && !swap_pending) begin
        swap_waiting = 1'b1;
      end

      // Counter events
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (stat_valid[source]) begin
          if (stat[source].counter == STAT_RX_FRAMES) begin
            stat_model[stat[source].llid][STAT_RX_FRAMES]++;
            stat_model[stat[source].llid][STAT_RX_BYTES] += 32'(stat[source].amount);
          end else begin
            stat_model[stat[source].llid][stat[source].counter] += 32'(stat[source].amount);
          end
        end
      end
    end
  end

  // No transfer is accepted in reset, and one offered then is taken in the
  // first cycle after it
  bit          rst_n_q = 1'b0;
  int unsigned first_cycle_accepts = 0;

  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready)) begin
      fail("ready asserted in reset");
    end
    if (rst_n && !rst_n_q && arvalid && arready && awvalid && awready && wvalid && wready) begin
      first_cycle_accepts++;
    end
    rst_n_q <= rst_n;
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  bit          events_on = 1'b0;
  int unsigned event_percent = 3;
  bit          lookups_on = 1'b0;
  int unsigned lookup_percent = 50;
  bit          stats_on = 1'b0;
  longint      boundary_count;

  always @(posedge clk) begin
    events_t next;
    next = '0;
    if (events_on) begin
      for (int bit_index = 0; bit_index < $bits(events_t); bit_index++) begin
        next[bit_index] = random_range(0, 99, STREAM_EVENTS) < event_percent;
      end
    end
    random_events <= next;
  end

  always @(posedge clk) begin
    now.tq    <= now.tq + ((now.phase == LAST_PHASE) ? 32'd1 : 32'd0);
    now.phase <= (now.phase == LAST_PHASE) ? '0 : now.phase + 1'b1;
  end

  always @(posedge clk) begin
    boundary_count <= (boundary_count + 1 >= BOUNDARY_PERIOD) ? 0 : boundary_count + 1;
    cycle_boundary <= boundary_count + 1 >= BOUNDARY_PERIOD;
  end

  always @(posedge clk) begin
    dba_req <= lookups_on && rst_n && tables_init_done &&
      random_range(0, 99, STREAM_LOOKUPS) < lookup_percent;
    dba_llid <= (random_range(0, 3, STREAM_LOOKUPS) == 0) ? llid_t'(random_word(STREAM_LOOKUPS)) :
      llid_t'(random_range(0, 15, STREAM_LOOKUPS));
  end

  always @(posedge clk) begin
    stat_event_t [NUM_SOURCES-1:0] next_event;
    logic [NUM_SOURCES-1:0] next_valid;
    next_valid = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      next_event[source].llid = llid_t'(random_range(0, 7, STREAM_STATS));
      next_event[source].counter =
        stat_counter_e'(random_range(0, NUM_STAT_COUNTERS - 1, STREAM_STATS));
      next_event[source].amount = 16'(random_word(STREAM_STATS));
      next_valid[source] = stats_on && rst_n && random_range(0, 99, STREAM_STATS) < 2;
    end
    stat_valid <= next_valid;
    stat       <= next_event;
  end

  // Random register traffic over the whole map, never starting an indirect access
  function automatic reg_addr_t random_address();
    int unsigned pick;
    pick = random_range(0, 99);
    if (pick < 8) begin
      return reg_addr_t'(random_word());
    end else if (pick < 20) begin
      return REG_COUNT_BASE + reg_addr_t'(4 * random_range(0, NUM_GLOBAL_COUNTERS - 1));
    end else if (pick < 30) begin
      return REG_IRQ_CAUSE;
    end else if (pick < 35) begin
      return REG_COMMAND;
    end else if (pick < 40) begin
      return REG_STATUS;
    end else if (pick < 45) begin
      return REG_DEREG_COMMAND;
    end else if (pick < 50) begin
      return REG_TIME_NOW;
    end else if (pick < 55) begin
      return REG_STAT_CTRL;
    end else begin
      return PLAIN[random_range(0, NUM_PLAIN-1)].addr;
    end
  endfunction

  function automatic logic [31:0] random_data(reg_addr_t addr);
    logic [31:0] data;
    data = random_word();
    if ({addr[11:2], 2'b00} inside {REG_TABLE_CTRL, REG_STAT_CTRL}) begin
      data &= ~GO;
    end
    if ({addr[11:2], 2'b00} == REG_COMMAND) begin
      data[COMMAND_TABLE_SWAP] = 1'b0;
    end
    // Random traffic may stop the scheduler but never starts the enable checks
    if ({addr[11:2], 2'b00} == REG_CTRL) begin
      data[CTRL_SCHED_ENABLE] = 1'b0;
    end
    return data;
  endfunction

  task automatic random_traffic(int unsigned operations);
    int write_id;
    int read_id;
    logic [1:0] resp;
    logic [31:0] data;
    write_id = -1;
    read_id  = -1;
    for (int unsigned operation = 0; operation < operations; operation++) begin
      if (!rst_n) begin
        break;
      end
      if (random_range(0, 1) == 0) begin
        reg_addr_t addr;
        addr = random_address();
        if (write_id >= 0) begin
          wait_write(write_id, resp);
        end
        write_id =
          queue_write(addr, random_data(addr), (random_range(0, 3) == 0) ? 4'(random_word()) : 4'hF);
      end else begin
        if (read_id >= 0) begin
          wait_read(read_id, data, resp);
        end
        read_id = queue_read(random_address());
      end
    end
    if (write_id >= 0) begin
      wait_write(write_id, resp);
    end
    if (read_id >= 0) begin
      wait_read(read_id, data, resp);
    end
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_init();
    int unsigned waited = 0;
    while (!init_done) begin
      @(posedge clk);
      if (++waited > 2 * TABLE_ENTRIES) begin
        fail("init walks did not finish");
        break;
      end
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Directed checks
  // ---------------------------------------------------------------------

  // Every register's reset value, with a read and a write of one register
  // offered in reset and accepted in the first cycle after it
  task automatic reset_values();
    int write_id;
    int read_id;
    int status_id;
    logic [1:0] resp;
    logic [31:0] data;

    rst_n <= 1'b0;
    wait_cycles(3);
    read_id  = queue_read(REG_CYCLE_PERIOD, 1'b1, 1'b1);
    write_id = queue_write(REG_CYCLE_PERIOD, 32'h0012_3456, 4'hF, 1'b1, 1'b1);
    wait_cycles(2);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!(arvalid && arready && awvalid && awready && wvalid && wready)) begin
      fail("access in the first cycle after reset not accepted");
    end
    wait_read(read_id, data, resp);
    wait_write(write_id, resp);
    if (data != CYCLE_PERIOD_RESET) begin
      fail("first-cycle read did not see the reset value");
    end
    status_id = queue_read(REG_STATUS);
    wait_read(status_id, data, resp);
    if (data[STATUS_INIT_DONE]) begin
      fail("STATUS.INIT_DONE set during the init walks");
    end
    axi_write(REG_CYCLE_PERIOD, 32'(CYCLE_PERIOD_RESET));

    // The monitor checks every value against the model reset state
    foreach (PLAIN[index]) begin
      axi_read(PLAIN[index].addr, data);
    end
    for (int counter = 0; counter < NUM_GLOBAL_COUNTERS; counter++) begin
      axi_read(REG_COUNT_BASE + reg_addr_t'(4 * counter), data);
    end
    foreach (OTHER_REGISTERS[index]) begin
      axi_read(OTHER_REGISTERS[index], data);
    end
    wait_init();
  endtask

  // A read and a write of one register accepted in the same cycle
  task automatic same_cycle_read_write();
    int write_id;
    int read_id;
    logic [1:0] resp;
    logic [31:0] old_value;
    logic [31:0] data;
    random_timing = 1'b0;
    foreach (PAIR_REGISTERS[index]) begin
      reg_addr_t addr;
      addr = PAIR_REGISTERS[index];
      axi_read(addr, old_value);
      @(posedge clk);
      read_id  = queue_read(addr, 1'b1);
      write_id = queue_write(addr, ~old_value, 4'hF, 1'b1);
      wait_read(read_id, data, resp);
      wait_write(write_id, resp);
      if (data != old_value) begin
        fail($sformatf("same-cycle read of 0x%03h saw the write", addr));
      end
    end
    random_timing = 1'b1;
  endtask

  // Clearing a cause in the cycle its event arrives leaves it set
  task automatic clear_with_event();
    events_t pulse;
    logic [1:0] resp;
    logic [31:0] data;
    events_on = 1'b0;
    random_timing = 1'b0;
    wait_cycles(4);
    axi_write(REG_IRQ_MASK, 32'hFFF);

    pulse = '0;
    pulse.rogue_burst = 1'b1;
    pulse.drift_alarm = 1'b1;
    wait_write(queue_write(REG_IRQ_CAUSE, 32'h0, 4'hF, 1'b1, 1'b0, pulse), resp);
    axi_write(REG_IRQ_CAUSE, 32'hFFF);
    axi_read(REG_IRQ_CAUSE, data);
    if (data != 0) begin
      fail("IRQ_CAUSE not cleared");
    end
    wait_cycles(IRQ_LATENCY + 1);
    if (irq) begin
      fail("irq_o still asserted with every cause clear");
    end

    wait_write(queue_write(REG_IRQ_CAUSE, 32'h0, 4'hF, 1'b1, 1'b0, pulse), resp);
    pulse = '0;
    pulse.rogue_burst = 1'b1;
    wait_write(queue_write(REG_IRQ_CAUSE, 32'hFFF, 4'hF, 1'b1, 1'b0, pulse), resp);
    axi_read(REG_IRQ_CAUSE, data);
    if (data != (32'd1 << IRQ_ROGUE_BURST)) begin
      fail($sformatf("W1C with a simultaneous event left 0x%03h", data));
    end
    wait_cycles(IRQ_LATENCY + 1);
    if (!irq) begin
      fail("irq_o low with a masked-in cause set");
    end
    axi_write(REG_IRQ_MASK, 32'h0);
    wait_cycles(IRQ_LATENCY + 1);
    if (irq) begin
      fail("irq_o high with every cause masked");
    end
    axi_write(REG_IRQ_CAUSE, 32'hFFF);
    random_timing = 1'b1;
  endtask

  // A counter read in the cycle of an increment returns the value before it
  task automatic count_read_on_event();
    events_t pulse;
    logic [1:0] resp;
    logic [31:0] old_value;
    logic [31:0] data;
    events_on = 1'b0;
    random_timing = 1'b0;
    wait_cycles(4);
    pulse = '0;
    pulse.gate_move = 1'b1;
    axi_read(REG_COUNT_BASE + 4 * COUNT_GATE_MOVES, old_value);
    wait_read(queue_read(REG_COUNT_BASE + 4 * COUNT_GATE_MOVES, 1'b1, 1'b0, pulse), data, resp);
    if (data != old_value) begin
      fail("counter read in the cycle of its increment saw the increment");
    end
    axi_read(REG_COUNT_BASE + 4 * COUNT_GATE_MOVES, data);
    if (data != old_value + 1) begin
      fail("counter did not count its event");
    end
    random_timing = 1'b1;
  endtask

  // Commands
  task automatic commands();
    axi_write(REG_TIME_LOAD, 32'hCAFE_0001);
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TIME_LOAD);
    axi_write(REG_CTRL, 32'h1);
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TIME_LOAD);
    axi_write(REG_CTRL, 32'h0);
    axi_write(REG_DEREG_COMMAND, 32'h0000_00A5);
    axi_write(REG_DEREG_COMMAND, 32'h0000_00A6, 4'h2);
    backoff_exponent <= 4'd9;
    free_count <= 9'd200;
    wait_cycles(2);
  endtask

  // Indirect table access
  // Random entries that pass the swap checks with the limits in the registers
  function automatic logic [127:0] random_entry(table_select_e select);
    sla_entry_t  sla;
    llid_entry_t entry;
    int unsigned min_grant;
    int unsigned service_max;
    if (select == TABLE_SLA) begin
      min_grant = plain[REG_MIN_GRANT][15:0];
      sla = sla_entry_t'({random_word(), random_word(), random_word(), random_word()});
      sla.reserved = '0;
      sla.cir_depth = TOKEN_W'(random_range(min_grant, (1 << TOKEN_W) - 1));
      sla.pir_depth = TOKEN_W'(random_range(min_grant, (1 << TOKEN_W) - 1));
      sla.max_window = QLEN_W'(random_range(min_grant, 16'hFFFF));
      return 128'(sla);
    end
    service_max = (plain[REG_WATCHDOG_TIMEOUT] - 1) / 64;
    if (service_max > 16'hFFFF) begin
      service_max = 16'hFFFF;
    end
    entry = llid_entry_t'({random_word(), random_word()});
    entry.reserved = '0;
    entry.sla_index = 8'(random_range(0, 15));
    entry.service_interval = 16'(random_range(1, service_max));
    entry.poll_interval = 16'(random_range(0, entry.service_interval - 1));
    return 128'(entry);
  endfunction

  task automatic table_access(table_select_e select, logic [7:0] index, bit write,
                              logic [127:0] data, bit wait_done = 1'b1);
    if (write) begin
      for (int word = 0; word < 4; word++) begin
        axi_write(REG_TABLE_DATA0 + reg_addr_t'(4 * word), data[32*word+:32]);
      end
    end
    axi_write(
      REG_TABLE_CTRL,
      GO | (32'(write) << TABLE_CTRL_WRITE) | (32'(select) << TABLE_CTRL_SELECT_LSB) | 32'(index));
    if (wait_done) begin
      wait_table_idle();
    end
  endtask

  task automatic wait_table_idle();
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      axi_read(REG_TABLE_CTRL, data);
      if (++polls > OP_BOUND) begin
        fail("TABLE_CTRL.GO never cleared");
        break;
      end
    end while (data[TABLE_CTRL_GO]);
  endtask

  task automatic wait_stat_idle();
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      axi_read(REG_STAT_CTRL, data);
      if (++polls > OP_BOUND) begin
        fail("STAT_CTRL.GO never cleared");
        break;
      end
    end while (data[STAT_CTRL_GO]);
  endtask

  task automatic table_read_check(table_select_e select, logic [7:0] index, logic [127:0] expected);
    logic [31:0] data;
    if (select == TABLE_LLID && index >= NUM_LLIDS) begin
      expected = '0;
    end
    table_access(select, index, 1'b0, '0);
    for (int word = 0; word < 4; word++) begin
      axi_read(REG_TABLE_DATA0 + reg_addr_t'(4 * word), data);
      if (data != expected[32*word+:32]) begin
        fail($sformatf(
             "table %0d entry %0d word %0d read 0x%08h, expected 0x%08h",
             select,
             index,
             word,
             data,
             expected[32*word+:32]
             ));
      end
    end
  endtask

  task automatic wait_swap_done();
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      axi_read(REG_STATUS, data);
      if (++polls > OP_BOUND) begin
        fail("STATUS.SWAP_PENDING never cleared");
        break;
      end
    end while (data[STATUS_SWAP_PENDING]);
  endtask

  task automatic tables();
    logic [127:0] entry;
    int unsigned start_swaps;
    axi_write(REG_MIN_GRANT, 32'd9684);
    axi_write(REG_WATCHDOG_TIMEOUT, 32'd3125000);
    lookups_on = 1'b1;

    // Shadow writes, read back, then swapped in at a boundary
    for (int index = 0; index < 16; index++) begin
      table_access(TABLE_SLA, 8'(index), 1'b1, random_entry(TABLE_SLA));
      table_access(TABLE_LLID, 8'(index), 1'b1, random_entry(TABLE_LLID));
    end
    for (int round = 0; round < 40; round++) begin
      table_select_e select;
      logic [7:0] index;
      select = (random_range(0, 1) == 0) ? TABLE_SLA : TABLE_LLID;
      index  = (random_range(0, 3) == 0) ? 8'(random_word()) : 8'(random_range(0, 15));
      entry  = random_entry(select);
      table_access(select, index, 1'b1, entry);
      table_read_check(select, index, entry);
    end
    start_swaps = swaps_done;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();
    if (swaps_done != start_swaps + 1) begin
      fail("swap did not happen at a boundary");
    end

    // The refreshed shadow bank holds the new active entries
    for (int index = 0; index < 8; index++) begin
      table_read_check(TABLE_SLA, 8'(index), 128'(sla_bank[model_active][index]));
      table_read_check(TABLE_LLID, 8'(index), 128'(llid_bank[model_active][index]));
    end

    // A write waiting behind one swap, with a second swap commanded while it
    // waits: the command is merged, the write lands in the new shadow bank and
    // a later swap brings it in
    start_swaps = swaps_done;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    entry = random_entry(TABLE_LLID);
    table_access(TABLE_LLID, 8'd3, 1'b1, entry, 1'b0);
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_table_idle();
    if (swaps_done != start_swaps + 1) begin
      fail("write waiting behind a swap finished before it");
    end
    wait_swap_done();
    if (swaps_done != start_swaps + 1) begin
      fail("swap commanded while one was pending was not merged");
    end
    if (llid_bank[!model_active][3] != llid_entry_t'(entry[63:0])) begin
      fail("write behind the swap did not land in the new shadow bank");
    end
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();
    if (llid_bank[model_active][3] != llid_entry_t'(entry[63:0])) begin
      fail("write behind the merged swap did not reach the swapped-in bank");
    end

    // The DBA takes every cycle during a refresh, which then waits
    lookup_percent = 100;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_cycles(3 * BOUNDARY_PERIOD);
    lookup_percent = 50;
    wait_swap_done();

    // Write behind a swap command waits and lands in the new shadow bank
    start_swaps = swaps_done;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    entry = random_entry(TABLE_SLA);
    table_access(TABLE_SLA, 8'd5, 1'b1, entry);
    if (swaps_done != start_swaps + 1) begin
      fail("write behind a swap finished before the swap");
    end
    wait_swap_done();
    table_read_check(TABLE_SLA, 8'd5, entry);

    // Shadow accesses go on while the DBA takes every cycle
    lookup_percent = 100;
    entry = random_entry(TABLE_SLA);
    table_access(TABLE_SLA, 8'd6, 1'b1, entry);
    table_read_check(TABLE_SLA, 8'd6, entry);
    lookup_percent = 50;

    // New shadow contents, swapped in while every look-up checks the banks
    for (int index = 0; index < 16; index++) begin
      table_access(TABLE_SLA, 8'(index), 1'b1, random_entry(TABLE_SLA));
      table_access(TABLE_LLID, 8'(index), 1'b1, random_entry(TABLE_LLID));
    end
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();

    // A swap commanded during a refresh is merged with the pending one
    lookups_on  = 1'b0;
    start_swaps = swaps_done;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    while (swaps_done == start_swaps) begin
      @(posedge clk);
    end
    wait_cycles(20);
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();
    if (swaps_done != start_swaps + 1) begin
      fail("swap commanded during a refresh was not merged");
    end
    lookups_on = 1'b1;

    // Calendar: four reservations and random invalid entries, read back,
    // swapped in and read back from the refreshed shadow bank. An index
    // beyond the calendar has no effect and reads zero.
    write_baseline();
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      entry = calendar_entry(index, index < 4);
      table_access(TABLE_CALENDAR, 8'(index), 1'b1, entry);
      if (index % 5 == 0) begin
        table_read_check(TABLE_CALENDAR, 8'(index), entry);
      end
    end
    table_access(TABLE_CALENDAR, 8'(CAL_ENTRIES + 3), 1'b1, calendar_entry(0, 1'b1));
    table_read_check(TABLE_CALENDAR, 8'(CAL_ENTRIES + 3), '0);
    start_swaps = swaps_done;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();
    if (swaps_done != start_swaps + 1) begin
      fail("calendar swap did not happen");
    end
    for (int index = 0; index < 6; index++) begin
      table_read_check(TABLE_CALENDAR, 8'(index), 128'(cal_bank[model_active][index]));
    end
    lookups_on = 1'b0;
  endtask

  // Reservations packed 200 TQ apart from phase 0, or an invalid entry with
  // random fields
  function automatic logic [127:0] calendar_entry(int index, bit valid);
    calendar_entry_t entry;
    entry = calendar_entry_t'({random_word(), random_word()});
    entry.valid = valid;
    if (valid) begin
      entry.phase_tq     = CAL_PHASE_W'(200 * index);
      entry.length_bytes = QLEN_W'(random_range(0, 200));
      entry.llid         = llid_t'(random_range(0, 15));
    end
    return 128'(entry);
  endfunction

  task automatic write_calendar(int count);
    int unsigned start_swaps;
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      table_access(TABLE_CALENDAR, 8'(index), 1'b1, calendar_entry(index, index < count));
    end
    start_swaps = swaps_done;
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();
    if (swaps_done != start_swaps + 1) begin
      fail("calendar swap did not happen");
    end
  endtask

  // Counter reads end to end
  task automatic counter_reads();
    logic [31:0] data;
    stats_on = 1'b1;
    wait_cycles(3000);
    stats_on = 1'b0;
    wait_cycles(100);
    for (int llid = 0; llid < 8; llid++) begin
      for (int counter = 0; counter < NUM_STAT_COUNTERS; counter++) begin
        axi_write(REG_STAT_CTRL, GO | (counter << STAT_CTRL_COUNTER_LSB) | llid);
        wait_stat_idle();
        axi_read(REG_STAT_DATA, data);
        if (data != stat_model[llid][counter]) begin
          fail($sformatf(
               "counter %0d of LLID %0d read 0x%0h, expected 0x%0h",
               counter,
               llid,
               data,
               stat_model[llid][counter]
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Enable checks and locked registers
  // ---------------------------------------------------------------------
  typedef struct packed {
    reg_addr_t   addr;
    logic [31:0] value;
  } setting_t;

  // Reset values of the registers the enable checks read, which pass them
  localparam int unsigned NUM_BASELINE = 14;
  localparam setting_t BASELINE[NUM_BASELINE] = '{
    '{REG_CYCLE_PERIOD, 32'h001E_8480},
    '{REG_BURST_OVERHEAD, 32'h0820_2020},
    '{REG_PROC_MARGIN, 32'd1024},
    '{REG_GATE_LEAD, 32'd128},
    '{REG_CODING_MULT, 32'h0D33},
    '{REG_RELEASE_LEAD, 32'd16384},
    '{REG_MIN_GRANT, 32'd9684},
    '{REG_BRX_LEAD, 32'd20},
    '{REG_ON_TIME_TOL, 32'd5},
    '{REG_EARLY_WINDOW, 32'd15},
    '{REG_LATE_WINDOW, 32'd15},
    '{REG_DISC_RTT_RANGE, 32'd12500},
    '{REG_WATCHDOG_TIMEOUT, 32'd3125000},
    '{REG_SWEEP_STEP, 32'd16}
  };

  task automatic write_baseline();
    foreach (BASELINE[index]) begin
      axi_write(BASELINE[index].addr, BASELINE[index].value);
    end
  endtask

  task automatic wait_enable_decision(longint started_passed, longint started_refused);
    int unsigned waited = 0;
    while (enables_passed == started_passed && enables_refused == started_refused) begin
      @(posedge clk);
      if (++waited > 2 * ENABLE_BOUND) begin
        fail("enable checks never decided");
        break;
      end
    end
    wait_cycles(CFG_LATENCY + 4);
  endtask

  // Sets CTRL.SCHED_ENABLE and waits for the decision. The expected outcome
  // comes from the test and is checked against the model as well.
  task automatic enable_case(string what, bit expect_pass, bit keep_running = 1'b0);
    int unsigned started_passed;
    int unsigned started_refused;
    logic [31:0] data;
    string violation;
    violation = enable_violation();
    if ((violation == "") != expect_pass) begin
      fail({"test and model disagree on the case ", what});
    end
    started_passed  = enables_passed;
    started_refused = enables_refused;
    axi_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE);
    wait_enable_decision(started_passed, started_refused);
    if ((enables_passed != started_passed) != expect_pass) begin
      fail({"wrong enable decision for ", what});
    end

    // The monitor compares these reads with the settled model
    axi_read(REG_STATUS, data);
    axi_read(REG_CTRL, data);
    axi_read(REG_IRQ_CAUSE, data);
    $display("%s: %s", what, expect_pass ? "running" : {"refused by the ", violation, " check"});
    if (expect_pass && !keep_running) begin
      axi_write(REG_CTRL, 32'h0);
    end else if (!expect_pass) begin
      axi_write(REG_IRQ_CAUSE, 32'h1 << IRQ_CONFIG_ERROR);
    end
    wait_cycles(4);
  endtask

  task automatic one_setting(string what, reg_addr_t addr, logic [31:0] value, bit expect_pass);
    logic [31:0] old_value;
    old_value = plain[addr];
    axi_write(addr, value);
    enable_case(what, expect_pass);
    axi_write(addr, old_value);
  endtask

  task automatic enable_checks();
    int unsigned started_passed;
    int unsigned started_refused;
    lookups_on = 1'b0;
    events_on  = 1'b0;
    write_baseline();
    enable_case("reset configuration", 1'b1);

    one_setting("release lead 1 TQ short", REG_RELEASE_LEAD, 12500 + 1024 + 128 + 540 - 1, 1'b0);
    one_setting("release lead at its minimum", REG_RELEASE_LEAD, 12500 + 1024 + 128 + 540, 1'b1);
    one_setting("sweep step 1", REG_SWEEP_STEP, 1, 1'b0);
    one_setting("sweep step 2", REG_SWEEP_STEP, 2, 1'b1);
    one_setting("sweep step 4,096", REG_SWEEP_STEP, 4096, 1'b1);
    one_setting("sweep step 4,097", REG_SWEEP_STEP, 4097, 1'b0);
    one_setting("receiver lead at five guard times", REG_BRX_LEAD, 40, 1'b0);
    one_setting("receiver lead one below", REG_BRX_LEAD, 39, 1'b1);
    one_setting("on-time tolerance above both windows", REG_ON_TIME_TOL, 16, 1'b0);
    one_setting("on-time tolerance equal to both windows", REG_ON_TIME_TOL, 15, 1'b1);
    one_setting("early window below the tolerance", REG_EARLY_WINDOW, 4, 1'b0);
    one_setting("late window below the tolerance", REG_LATE_WINDOW, 4, 1'b0);
    one_setting("burst windows at five guard times", REG_EARLY_WINDOW, 25, 1'b0);
    one_setting("burst windows one below", REG_EARLY_WINDOW, 24, 1'b1);
    one_setting("cycle period below 4,096 TQ", REG_CYCLE_PERIOD, 32'h000F_FFFF, 1'b0);
    one_setting("cycle period of 4,096 TQ", REG_CYCLE_PERIOD, 32'h0010_0000, 1'b1);
    one_setting("coding multiplier zero", REG_CODING_MULT, 0, 1'b0);
    one_setting("active service levels below the minimum grant", REG_MIN_GRANT, 32'hFFFF,
                bank_passes_with(model_active, 16'hFFFF, plain[REG_WATCHDOG_TIMEOUT]));
    one_setting("active LLIDs beyond the watchdog", REG_WATCHDOG_TIMEOUT, 32'd64, bank_passes_with(
                model_active, plain[REG_MIN_GRANT][15:0], 32'd64));

    // Cleared while the checks run: they stop and nothing is raised
    started_passed  = enables_passed;
    started_refused = enables_refused;
    axi_write(REG_SWEEP_STEP, 1);
    axi_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE);
    axi_write(REG_CTRL, 32'h0);
    wait_cycles(ENABLE_BOUND);
    if (enables_passed != started_passed || enables_refused != started_refused) begin
      fail("enable cleared during its checks was still decided");
    end

    // A checked register written during the checks: they use the new value
    axi_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE);
    axi_write(REG_SWEEP_STEP, 16);
    wait_enable_decision(started_passed, started_refused);
    if (enables_passed != started_passed + 1) begin
      fail("checks did not follow a register written while they ran");
    end
    axi_write(REG_CTRL, 32'h0);
    started_passed = enables_passed;
    axi_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE);
    axi_write(REG_GATE_LEAD, 32'd4000);
    wait_enable_decision(started_passed, started_refused);
    if (enables_refused != started_refused + 1) begin
      fail("checks did not follow a register written while they ran");
    end
    axi_write(REG_IRQ_CAUSE, 32'h1 << IRQ_CONFIG_ERROR);
    write_baseline();

    // Reservations within the release lead: sixteen periods of lead give 17
    // periods of reservations, so 15 entries fit the list of 256 and 16 do not
    write_calendar(16);
    one_setting("16 reservations, 17 periods within the release lead", REG_RELEASE_LEAD,
                32'd125000, 1'b0);
    write_calendar(15);
    one_setting("15 reservations, 17 periods within the release lead", REG_RELEASE_LEAD,
                32'd125000, 1'b1);
    write_calendar(4);

    // Period counts at their limit. A period of 1/256 TQ stops the count at
    // 256, and the largest lead over 4,096 TQ periods keeps it running for
    // 256 cycles, which can outlast the table checks.
    one_setting("cycle period of 1/256 TQ", REG_CYCLE_PERIOD, 32'h1, 1'b0);
    axi_write(REG_CYCLE_PERIOD, 32'h0010_0000);
    axi_write(REG_RELEASE_LEAD, 32'h000F_FFFF);
    enable_case("release lead of 1,048,575 TQ over 4,096 TQ periods", enable_violation() == "");
    write_baseline();
  endtask

  // Derived values for random legal settings against our own arithmetic.
  // The calendar is emptied first, because a large multiplier makes its
  // reservations overlap.
  task automatic derived_values();
    write_baseline();
    write_calendar(0);
    for (int round = 0; round < 12; round++) begin
      logic [31:0] coding_mult;
      logic [31:0] period;
      logic [31:0] lead;
      coding_mult = round == 0 ? 32'd1 : round == 1 ? 32'h3_FFFF : random_range(1, 18'h3_FFFF);
      period      = round == 2 ? 32'h0010_0000 : round == 3 ? 32'h00FF_FFFF :
          random_range(24'h10_0000, 24'hFF_FFFF);
      lead        = round == 2 ? 32'd8192 * 3 : random_range(12500 + 1024 + 128 + 540, 20'hF_FFFF);
      write_baseline();
      axi_write(REG_CODING_MULT, coding_mult);
      axi_write(REG_CYCLE_PERIOD, period);
      axi_write(REG_RELEASE_LEAD, lead);
      enable_case($sformatf("derived values, multiplier 0x%0h, period 0x%0h, lead %0d", coding_mult,
                            period, lead), 1'b1, 1'b1);
      if (cfg.trim_bytes_per_tq != model_trim || cfg.release_periods != model_release_periods ||
          cfg.ofdma_block_bytes != model_block_bytes) begin
        fail($sformatf("derived values %0d, %0d, %0d, expected %0d, %0d, %0d",
                       cfg.trim_bytes_per_tq, cfg.release_periods, cfg.ofdma_block_bytes,
                       model_trim, model_release_periods, model_block_bytes));
      end
      derived_checked++;
      axi_write(REG_CTRL, 32'h0);
    end
    write_baseline();
    write_calendar(4);
  endtask

  // A checked register written in the last cycles before the decision must
  // start the checks again. We find the decision latency first, then move
  // the write of a failing GATE_LEAD across it one cycle at a time.
  task automatic restart_on_write();
    longint latency;
    longint written;
    int unsigned started_passed;
    int unsigned started_refused;
    int unsigned close_writes = 0;
    int id;
    logic [1:0] resp;

    lookups_on    = 1'b0;
    events_on     = 1'b0;
    random_timing = 1'b0;
    write_baseline();
    started_passed  = enables_passed;
    started_refused = enables_refused;
    axi_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE);
    wait_enable_decision(started_passed, started_refused);
    latency = last_decision - enable_since;
    axi_write(REG_CTRL, 32'h0);
    wait_cycles(4);

    for (longint gap = latency + 2; gap >= latency - 14 && gap > 6; gap--) begin
      started_passed  = enables_passed;
      started_refused = enables_refused;
      id = queue_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE, 4'hF, 1'b1);
      wait_cycles(int'(gap));
      void'(queue_write(REG_GATE_LEAD, 32'd4000, 4'hF, 1'b1));
      wait_write(id, resp);
      wait_enable_decision(started_passed, started_refused);
      written = gate_lead_written - enable_since;
      if (written <= latency && written >= latency - 4) begin
        close_writes++;
      end
      axi_write(REG_CTRL, 32'h0);
      axi_write(REG_IRQ_CAUSE, 32'h1 << IRQ_CONFIG_ERROR);
      axi_write(REG_GATE_LEAD, 32'd128);
      wait_cycles(4);
    end
    $display("restart on write: decision %0d cycles after the enable, %0d writes in its last 5 cycles",
             latency, close_writes);
    if (close_writes < 3) begin
      fail($sformatf("only %0d writes landed in the last cycles before the decision",
                     close_writes));
    end
    random_timing = 1'b1;
  endtask

  // WATCHDOG_TIMEOUT cannot be lowered while running, so an active LLID entry
  // that passed against it cannot be put beyond it. Raising it is allowed.
  task automatic watchdog_locked();
    llid_entry_t entry;
    logic [31:0] data;
    entry                  = llid_entry_t'(random_entry(TABLE_LLID));
    entry.enable           = 1'b1;
    entry.service_interval = 16'd40000;
    entry.poll_interval    = 16'd100;
    table_access(TABLE_LLID, 8'd2, 1'b1, 128'(entry));
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);
    wait_swap_done();
    write_baseline();
    enable_case("watchdog lock, scheduler started", 1'b1, 1'b1);
    axi_write(REG_WATCHDOG_TIMEOUT, 32'd64 * 40000);
    axi_read(REG_WATCHDOG_TIMEOUT, data);
    if (data != 32'd3125000 || cfg.watchdog_timeout_tq != 32'd3125000) begin
      fail("WATCHDOG_TIMEOUT lowered while the scheduler runs");
    end
    axi_write(REG_WATCHDOG_TIMEOUT, 32'h0030_0000, 4'h4);
    axi_read(REG_WATCHDOG_TIMEOUT, data);
    if (data != 32'h0030_AF08) begin
      fail($sformatf("WATCHDOG_TIMEOUT raised by one byte lane reads 0x%08h", data));
    end
    axi_write(REG_WATCHDOG_TIMEOUT, 32'd3125000);
    axi_read(REG_WATCHDOG_TIMEOUT, data);
    if (data != 32'h0030_AF08) begin
      fail("WATCHDOG_TIMEOUT lowered while the scheduler runs");
    end
    axi_write(REG_CTRL, 32'h0);
    axi_write(REG_WATCHDOG_TIMEOUT, 32'd3125000);
    one_setting("watchdog timeout at the active LLID's service interval", REG_WATCHDOG_TIMEOUT,
                32'd64 * 40000, 1'b0);
  endtask

  // Every read-write register written with the scheduler running; the model
  // keeps the locked ones and the monitor checks each read and response
  task automatic locked_registers();
    logic [31:0] data;
    int          locked;
    int          written;
    locked  = 0;
    written = 0;
    foreach (PLAIN[index]) locked += int'(PLAIN[index].locked);
    write_baseline();
    enable_case("scheduler started for the lock test", 1'b1, 1'b1);
    foreach (PLAIN[index]) begin
      if (!(PLAIN[index].addr inside {REG_CTRL, REG_TABLE_CTRL})) begin
        axi_write(PLAIN[index].addr, random_word());
        axi_read(PLAIN[index].addr, data);
        if (PLAIN[index].locked && data != plain[PLAIN[index].addr]) begin
          fail($sformatf("locked register 0x%03h changed while running", PLAIN[index].addr));
        end
        if (PLAIN[index].locked) written++;
      end
    end
    if (written == locked) every_locked_written_c : cover (1'b1);
    foreach (BASELINE[index]) begin
      if (BASELINE[index].addr != REG_WATCHDOG_TIMEOUT) begin
        axi_read(BASELINE[index].addr, data);
        if (data != BASELINE[index].value) begin
          fail($sformatf("locked register 0x%03h reads 0x%08h", BASELINE[index].addr, data));
        end
      end
    end
    events_on = 1'b1;
    random_traffic(400);
    events_on = 1'b0;
    axi_write(REG_CTRL, 32'h0);
    write_baseline();
  endtask

  // Enable, a status read and a table read offered during reset, so accepted
  // in the first cycle after it. The checks and the table access wait for the
  // reset walks.
  task automatic enable_after_reset();
    int write_id;
    int read_id;
    int started_passed;
    logic [1:0] resp;
    logic [31:0] data;
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    started_passed = enables_passed;
    write_id = queue_write(REG_CTRL, 32'h1 << CTRL_SCHED_ENABLE, 4'hF, 1'b1, 1'b1);
    read_id = queue_read(REG_STATUS, 1'b1, 1'b1);
    wait_cycles(2);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_write(write_id, resp);
    wait_read(read_id, data, resp);
    if (data != 32'h0) begin
      fail($sformatf("STATUS read in the first cycle after reset returned 0x%08h", data));
    end
    table_access(TABLE_SLA, 8'd9, 1'b0, '0, 1'b0);
    axi_read(REG_TABLE_CTRL, data);
    if (!data[TABLE_CTRL_GO] && !init_done) begin
      fail("table access done during the reset walks");
    end
    wait_table_idle();
    wait_enable_decision(started_passed, enables_refused);
    if (enables_passed != started_passed + 1) begin
      fail("enable written in the first cycle after reset did not start the scheduler");
    end
    axi_read(REG_STATUS, data);
    axi_write(REG_CTRL, 32'h0);
  endtask

  // Reset in mid-transaction, with a read and a write offered during the reset
  // and so accepted in the first cycle after it, then traffic again
  task automatic reset_mid_transaction();
    int write_id;
    int read_id;
    logic [1:0] resp;
    logic [31:0] data;
    for (int round = 0; round < 6; round++) begin
      fork
        random_traffic(1000);
        begin
          wait_cycles(random_range(20, 400, STREAM_RESET));
          @(posedge clk);
          rst_n <= 1'b0;
          @(posedge clk);
          foreach (write_jobs[index]) begin
            write_done[write_jobs[index].id] = 1'b1;
          end
          foreach (read_jobs[index]) begin
            read_done[read_jobs[index].id] = 1'b1;
          end
          write_jobs.delete();
          read_jobs.delete();
          read_id  = queue_read(PLAIN[random_range(0, NUM_PLAIN-1, STREAM_RESET)].addr, 1'b1, 1'b1);
          write_id = queue_write(REG_SWEEP_STEP, random_word(STREAM_RESET), 4'hF, 1'b1, 1'b1);
          wait_cycles(random_range(1, 3, STREAM_RESET));
          @(posedge clk);
          rst_n <= 1'b1;
          wait_read(read_id, data, resp);
          wait_write(write_id, resp);
        end
      join_any
      wait fork;
      wait_init();
      random_traffic(100);
    end
  endtask

  // Writes that meet a busy access. An access started during the reset walks
  // stays busy until they end, at least 128 cycles, so every write below
  // lands while GO reads 1 and must be ignored, and the swap command is held
  // until the access is done. The monitor checks the table port, the counter
  // read port and the swap pulse against the model, and the read-back after
  // the accesses checks the registers. A counter of an LLID above NUM_LLIDS
  // reads zero.
  task automatic writes_while_busy();
    logic [127:0] entry;
    logic [ 31:0] data;
    entry = random_entry(TABLE_SLA);
    apply_reset(3);
    axi_write(REG_STAT_CTRL, GO | (32'd2 << STAT_CTRL_COUNTER_LSB) | 32'd5);
    axi_write(REG_STAT_CTRL, GO | (32'd6 << STAT_CTRL_COUNTER_LSB) | 32'd9);
    axi_read(REG_STAT_CTRL, data);
    if (!data[STAT_CTRL_GO] || init_done) begin
      fail("the counter read ended before the write meant to meet it busy");
    end

    table_access(TABLE_SLA, 8'd7, 1'b1, entry, 1'b0);
    for (int word = 0; word < 4; word++) begin
      axi_write(REG_TABLE_DATA0 + reg_addr_t'(4 * word), ~entry[32*word+:32]);
    end
    axi_write(REG_TABLE_CTRL, GO | (32'(TABLE_LLID) << TABLE_CTRL_SELECT_LSB) | 32'd3);
    axi_write(REG_COMMAND, 32'h1 << COMMAND_TABLE_SWAP);

    axi_read(REG_TABLE_CTRL, data);
    if (!data[TABLE_CTRL_GO] || init_done) begin
      fail("the table access ended before the writes meant to meet it busy");
    end

    wait_table_idle();
    wait_stat_idle();
    wait_swap_done();
    wait_cycles(4);
    axi_read(REG_TABLE_CTRL, data);
    axi_read(REG_STAT_CTRL, data);
    for (int word = 0; word < 4; word++) begin
      axi_read(REG_TABLE_DATA0 + reg_addr_t'(4 * word), data);
      if (data != entry[32*word+:32]) begin
        fail($sformatf("TABLE_DATA%0d read 0x%08h after a write while busy, expected 0x%08h", word,
                       data, entry[32*word+:32]));
      end
    end
    table_read_check(TABLE_SLA, 8'd7, entry);

    axi_write(REG_STAT_CTRL, GO | (32'd1 << STAT_CTRL_COUNTER_LSB) | 32'(NUM_LLIDS + 72));
    wait_stat_idle();
    axi_read(REG_STAT_DATA, data);
    if (data != '0) begin
      fail($sformatf("counter of LLID %0d read 0x%08h, expected zero", NUM_LLIDS + 72, data));
    end
  endtask

  // Watchdog
  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $display("FAIL %s: watchdog expired", NAME);
    $fatal(1, "watchdog");
  end

  initial begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_state[stream] = (64'(SEED) + 64'(stream) + 1) * 64'h9E37_79B9_7F4A_7C15;
    end
    rst_n            = 1'b0;
    cycle            = 0;
    awvalid          = 1'b0;
    wvalid           = 1'b0;
    bready           = 1'b0;
    arvalid          = 1'b0;
    rready           = 1'b0;
    awaddr           = '0;
    araddr           = '0;
    wdata            = '0;
    wstrb            = '0;
    now              = '0;
    boundary_count   = 0;
    backoff_exponent = 4'd2;
    free_count       = 9'd256;

    reset_values();
    same_cycle_read_write();
    clear_with_event();
    count_read_on_event();
    commands();

    events_on = 1'b1;
    random_traffic(6000);
    event_percent = 30;
    random_traffic(2000);
    event_percent = 3;

    tables();
    counter_reads();
    enable_checks();
    derived_values();
    restart_on_write();
    watchdog_locked();
    locked_registers();
    events_on = 1'b1;
    reset_mid_transaction();
    events_on = 1'b0;
    enable_after_reset();
    writes_while_busy();

    if (same_cycle_pairs == 0) begin
      fail("no read and write of one register met in one cycle");
    end
    if (derived_checked < 12) begin
      fail($sformatf("only %0d derived-value checks ran", derived_checked));
    end
    if (first_cycle_accepts < 4) begin
      fail($sformatf("only %0d resets ended with an access taken at once", first_cycle_accepts));
    end
    if (errors == 0) begin
      $display(
        "PASS %s (%0d reads, %0d writes, %0d look-ups, %0d swaps, %0d enables, %0d refused, %0d resets, %0d derived checks)",
        NAME, reads_checked, writes_checked, lookups_checked, swaps_done, enables_passed,
        enables_refused, first_cycle_accepts, derived_checked);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1, "registers mismatch");
    end
  end

endmodule
