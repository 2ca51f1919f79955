// Service-level, LLID and calendar tables, each held as an active and a
// shadow bank. The DBA reads the active banks through a fixed four-cycle
// pipeline (LLID entry, then the service-level entry it points at), and
// software reads and writes the shadow banks in the cycles each RAM is left
// free. A swap first walks the shadow banks through the swap checks, flips the
// active bank at the next cycle boundary if they pass, and then copies the new
// active banks into the new shadow banks before software may touch them again.
// The checks stay on until that boundary, so a limit changed meanwhile checks
// the banks again. The calendar copy also waits until the release walker has
// left the old bank.
module mo_config_tables
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  cfg_t                   cfg_i,
  input  logic                   cycle_boundary_i,
  // software access to shadow banks
  input  logic                   table_req_valid_i,
  output logic                   table_req_ready_o,
  input  table_select_e          table_select_i,
  input  logic           [  7:0] table_index_i,
  input  logic                   table_write_i,
  input  logic           [127:0] table_wdata_i,
  output logic                   table_rsp_valid_o,
  output logic           [127:0] table_rdata_o,
  // swap
  input  logic                   swap_request_i,
  output logic                   swap_pending_o,
  output logic                   swap_refused_o,
  // checks of the active banks for the scheduler enable
  input  logic                   active_check_request_i,
  output logic                   active_check_done_o,
  output logic                   active_check_pass_o,
  // DBA look-up of the active banks, fixed latency
  input  logic                   dba_req_i,
  input  llid_t                  dba_llid_i,
  output sla_entry_t             dba_sla_o,
  output llid_entry_t            dba_llid_o,
  output cal_count_t             dba_cal_count_o,
  // calendar for the timeline and registration
  output calendar_bank_t [  1:0] cal_banks_o,
  output cal_count_t     [  1:0] cal_counts_o,
  output cal_starts_t    [  1:0] cal_block_starts_o,
  output logic                   cal_active_bank_o,
  input  logic                   cal_release_bank_i,
  input  llid_t                  cal_lookup_llid_i,
  output cal_count_t             cal_lookup_count_o,
  // valid entries of the active calendar, for the enable checks
  output cal_count_t             active_cal_count_o,
  // status
  output logic                   init_done_o
);

  `include "mo_assert.svh"

  localparam int unsigned ENTRIES = 256;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned NUM_TABLES = 2;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned SLA_W = $bits(sla_entry_t);
  localparam int unsigned LLID_ENTRY_W = $bits(llid_entry_t);
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(ENTRIES);

  // Tables in the order of table_select_e
  localparam int unsigned SLA = 0;
  localparam int unsigned LLID = 1;
  localparam logic [1:0] CALENDAR = 2'(TABLE_CALENDAR);

  `MO_STATIC_ASSERT(
    TABLE_READ_LATENCY == 4 && SLA_W == DATA_W && LLID_ENTRY_W <= DATA_W && int'(TABLE_SLA) == SLA && int'(TABLE_LLID) == LLID,
    "mo_config_tables: latency, entry widths or table numbering changed")

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [DATA_W-1:0] data_t;

  // SWAP_CHECK covers the walk and the wait for the boundary after it
  typedef enum logic [1:0] {
    SWAP_IDLE,
    SWAP_CHECK,
    SWAP_REFRESH
  } swap_state_e;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_WAIT,
    ACCESS_READ
  } access_state_e;

  // RAM ports
  logic            [NUM_TABLES-1:0][NUM_BANKS-1:0] ram_req;
  logic            [NUM_TABLES-1:0][NUM_BANKS-1:0] ram_we;
  index_t          [NUM_TABLES-1:0][NUM_BANKS-1:0] ram_addr;
  data_t           [NUM_TABLES-1:0][NUM_BANKS-1:0] ram_wdata;
  data_t           [NUM_TABLES-1:0][NUM_BANKS-1:0] ram_rdata;
  logic            [NUM_TABLES-1:0][NUM_BANKS-1:0] dba_use;

  // Bank state
  logic                                            active_q;
  logic                                            shadow;
  swap_state_e                                     swap_state_q;
  logic                                            swap_now;
  logic                                            refresh_done;
  logic                                            swap_refused_q;
  logic                                            cal_copy;
  logic                                            cal_copied_q;

  // Check walkers, one on each bank role
  logic                                            swap_check_run;
  logic                                            swap_check_free;
  logic                                            swap_check_read;
  index_t                                          swap_check_index;
  logic                                            swap_check_done;
  logic                                            swap_check_pass;
  logic                                            active_check_run;
  logic                                            active_check_free;
  logic                                            active_check_read;
  index_t                                          active_check_index;
  logic                                            table_check_done;
  logic                                            table_check_pass;
  logic                                            cal_swap_check_done;
  logic                                            cal_swap_check_pass;
  logic                                            table_active_done;
  logic                                            table_active_pass;
  logic                                            cal_active_done;
  logic                                            cal_active_pass;

  // Init walk
  logic            [   COUNT_W-1:0]                walk_count_q;
  logic                                            init_done_q;
  logic                                            walk_write;

  // Look-up pipeline
  logic            [           3:1]                lookup_valid_q;
  logic            [           3:1]                lookup_bank_q;
  llid_entry_t                                     lookup_llid_q;
  llid_entry_t                                     lookup_llid_late_q;
  sla_entry_t                                      sla_out_q;
  llid_entry_t                                     llid_out_q;

  // Software access
  access_state_e                                   access_state_q;
  logic            [           1:0]                access_table_q;
  logic                                            access_known_table;
  logic                                            access_calendar;
  logic                                            access_in_calendar;
  logic                                            cal_write;
  calendar_entry_t                                 cal_read_entry;
  index_t                                          access_index_q;
  logic                                            access_write_q;
  data_t                                           access_wdata_q;
  logic                                            access_bank_q;
  logic                                            access_issue;
  logic                                            access_accept;
  logic                                            rsp_valid_q;
  data_t                                           rsp_data_q;

  // Refresh copy, one per table
  logic            [NUM_TABLES-1:0][  COUNT_W-1:0] copy_count_q;
  logic            [NUM_TABLES-1:0]                copy_read;
  logic            [NUM_TABLES-1:0]                copy_read_q;
  logic            [NUM_TABLES-1:0]                copy_write;
  logic            [NUM_TABLES-1:0]                copy_full_q;
  data_t           [NUM_TABLES-1:0]                copy_data_q;
  index_t          [NUM_TABLES-1:0]                copy_index_q;
  logic            [NUM_TABLES-1:0]                copy_done;

  assign shadow = !active_q;

  // RAMs
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [LLID_ENTRY_W-1:0] llid_rdata;

    mo_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(SLA_W)
    ) u_sla_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req[SLA][bank]),
      .we_i   (ram_we[SLA][bank]),
      .addr_i (ram_addr[SLA][bank]),
      .wdata_i(ram_wdata[SLA][bank]),
      .rdata_o(ram_rdata[SLA][bank])
    );

    mo_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(LLID_ENTRY_W)
    ) u_llid_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req[LLID][bank]),
      .we_i   (ram_we[LLID][bank]),
      .addr_i (ram_addr[LLID][bank]),
      .wdata_i(ram_wdata[LLID][bank][LLID_ENTRY_W-1:0]),
      .rdata_o(llid_rdata)
    );

    assign ram_rdata[LLID][bank] = data_t'(llid_rdata);
  end

  // DBA use of each RAM this cycle; the DBA always wins the port
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      dba_use[LLID][bank] = dba_req_i && active_q == 1'(bank);
      dba_use[SLA][bank]  = lookup_valid_q[2] && lookup_bank_q[2] == 1'(bank);
    end
  end

  // Look-up pipeline
  // Each look-up carries the bank it started on, so a swap between two
  // look-ups never mixes banks within one of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
      lookup_bank_q  <= '0;
    end else begin
      lookup_valid_q <= {lookup_valid_q[2:1], dba_req_i};
      lookup_bank_q  <= {lookup_bank_q[2:1], active_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q[1]) begin
      lookup_llid_q <= llid_entry_t'(ram_rdata[LLID][lookup_bank_q[1]][LLID_ENTRY_W-1:0]);
    end
    if (lookup_valid_q[2]) begin
      lookup_llid_late_q <= lookup_llid_q;
    end
    if (lookup_valid_q[3]) begin
      sla_out_q  <= sla_entry_t'(ram_rdata[SLA][lookup_bank_q[3]]);
      llid_out_q <= lookup_llid_late_q;
    end
  end

  assign dba_sla_o  = sla_out_q;
  assign dba_llid_o = llid_out_q;

  // Init walk, zeroing both banks of both tables in cycles the DBA leaves free
  assign walk_write = !init_done_q && !dba_req_i && !lookup_valid_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (walk_write) begin
      walk_count_q <= walk_count_q + 1'b1;
      init_done_q  <= walk_count_q == LAST_COUNT - 1'b1;
    end
  end

  // Swap checks on the shadow banks
  // The walk waits for a software access accepted before the swap request, so
  // it sees that access's entry. A finished walk holds its result until the
  // boundary, and a change of any limit it read sends it back to the start.
  assign swap_check_run = swap_state_q == SWAP_CHECK && init_done_q &&
      access_state_q == ACCESS_IDLE;
  assign swap_check_free = !dba_use[SLA][shadow] && !dba_use[LLID][shadow];

  mo_config_check #(
    .ENTRIES(ENTRIES)
  ) u_swap_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_i             (swap_check_run),
    .restart_i         (1'b0),
    .min_grant_bytes_i (cfg_i.min_grant_bytes),
    .watchdog_timeout_i(cfg_i.watchdog_timeout_tq),
    .free_i            (swap_check_free),
    .read_o            (swap_check_read),
    .index_o           (swap_check_index),
    .sla_i             (sla_entry_t'(ram_rdata[SLA][shadow])),
    .llid_i            (llid_entry_t'(ram_rdata[LLID][shadow][LLID_ENTRY_W-1:0])),
    .done_o            (table_check_done),
    .pass_o            (table_check_pass)
  );

  // Checks on the active banks
  // A swap restarts the walk, which then reads the banks just brought in.
  assign active_check_run  = active_check_request_i && init_done_q;
  assign active_check_free = !dba_use[SLA][active_q] && !dba_use[LLID][active_q];

  mo_config_check #(
    .ENTRIES(ENTRIES)
  ) u_active_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_i             (active_check_run),
    .restart_i         (swap_now),
    .min_grant_bytes_i (cfg_i.min_grant_bytes),
    .watchdog_timeout_i(cfg_i.watchdog_timeout_tq),
    .free_i            (active_check_free),
    .read_o            (active_check_read),
    .index_o           (active_check_index),
    .sla_i             (sla_entry_t'(ram_rdata[SLA][active_q])),
    .llid_i            (llid_entry_t'(ram_rdata[LLID][active_q][LLID_ENTRY_W-1:0])),
    .done_o            (table_active_done),
    .pass_o            (table_active_pass)
  );

  // Calendar banks and their check walks
  assign access_calendar = access_table_q == CALENDAR;
  assign access_in_calendar = access_index_q < index_t'(CAL_ENTRIES);
  assign cal_write = access_state_q == ACCESS_WAIT && access_calendar && access_in_calendar &&
      access_write_q;
  assign cal_copy = swap_state_q == SWAP_REFRESH && !cal_copied_q && cal_release_bank_i == active_q;

  mo_config_calendar #(
    .VARIANT(VARIANT)
  ) u_calendar (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .cfg_i                 (cfg_i),
    .active_i              (active_q),
    .write_i               (cal_write),
    .index_i               (access_index_q[CAL_INDEX_W-1:0]),
    .write_entry_i         (calendar_entry_t'(access_wdata_q[$bits(calendar_entry_t)-1:0])),
    .read_entry_o          (cal_read_entry),
    .copy_i                (cal_copy),
    .swap_check_run_i      (swap_check_run),
    .swap_check_done_o     (cal_swap_check_done),
    .swap_check_pass_o     (cal_swap_check_pass),
    .active_check_run_i    (active_check_run),
    .active_check_restart_i(swap_now),
    .active_check_done_o   (cal_active_done),
    .active_check_pass_o   (cal_active_pass),
    .banks_o               (cal_banks_o),
    .counts_o              (cal_counts_o),
    .block_starts_o        (cal_block_starts_o),
    .dba_req_i             (dba_req_i),
    .dba_llid_i            (dba_llid_i),
    .dba_count_o           (dba_cal_count_o),
    .lookup_llid_i         (cal_lookup_llid_i),
    .lookup_count_o        (cal_lookup_count_o)
  );

  assign swap_check_done = table_check_done && cal_swap_check_done;
  assign swap_check_pass = table_check_pass && cal_swap_check_pass;
  assign active_check_done_o = table_active_done && cal_active_done;
  assign active_check_pass_o = table_active_pass && cal_active_pass;
  assign cal_active_bank_o = active_q;
  assign active_cal_count_o = cal_counts_o[active_q];

  // Swap
  // The flip needs a passed result in the boundary cycle itself, so a limit
  // that changes in that cycle holds the swap for a new walk and a later
  // boundary. The walk stops while a software access is in flight, so a
  // boundary that finds one is let pass and that access always completes in
  // the bank it was accepted for. A command while a swap is pending,
  // hand-over and refresh included, is merged with it and ignored. Software
  // cannot have written the shadow banks since, and a second swap would bring
  // back the old calendar.
  assign swap_now = swap_state_q == SWAP_CHECK && swap_check_done && swap_check_pass &&
      cycle_boundary_i;
  assign refresh_done = &copy_done && cal_copied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_state_q   <= SWAP_IDLE;
      swap_refused_q <= 1'b0;
      active_q       <= 1'b0;
      cal_copied_q   <= 1'b0;
    end else begin
      swap_refused_q <= 1'b0;
      if (swap_now) begin
        cal_copied_q <= 1'b0;
      end else if (cal_copy) begin
        cal_copied_q <= 1'b1;
      end
      case (swap_state_q)
        SWAP_IDLE: begin
          if (swap_request_i) begin
            swap_state_q <= SWAP_CHECK;
          end
        end
        SWAP_CHECK: begin
          if (swap_check_done && !swap_check_pass) begin
            swap_state_q   <= SWAP_IDLE;
            swap_refused_q <= 1'b1;
          end else if (swap_now) begin
            swap_state_q <= SWAP_REFRESH;
            active_q     <= !active_q;
          end
        end
        SWAP_REFRESH: begin
          if (refresh_done) begin
            swap_state_q <= SWAP_IDLE;
          end
        end
        default: swap_state_q <= SWAP_IDLE;
      endcase
    end
  end

  assign swap_pending_o = swap_state_q != SWAP_IDLE;
  assign swap_refused_o = swap_refused_q;

  // Refresh of the new shadow bank from the new active bank
  // A read waits for a cycle the DBA leaves the active RAM free, and its entry
  // then waits in a one-entry buffer for a free cycle on the shadow RAM.
  for (genvar table_id = 0; table_id < NUM_TABLES; table_id++) begin : g_copy
    assign copy_write[table_id] = copy_full_q[table_id] && !dba_use[table_id][shadow];
    assign copy_read[table_id] = swap_state_q == SWAP_REFRESH &&
        copy_count_q[table_id] != LAST_COUNT && !copy_read_q[table_id] &&
        !dba_use[table_id][active_q] && !active_check_read &&
        (!copy_full_q[table_id] || copy_write[table_id]);
    assign copy_done[table_id] = copy_count_q[table_id] == LAST_COUNT &&
        !copy_read_q[table_id] && !copy_full_q[table_id];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_count_q[table_id] <= '0;
        copy_read_q[table_id]  <= 1'b0;
        copy_full_q[table_id]  <= 1'b0;
      end else begin
        copy_read_q[table_id] <= copy_read[table_id];
        if (swap_now) begin
          copy_count_q[table_id] <= '0;
        end else if (copy_read[table_id]) begin
          copy_count_q[table_id] <= copy_count_q[table_id] + 1'b1;
        end
        if (copy_read_q[table_id]) begin
          copy_full_q[table_id] <= 1'b1;
        end else if (copy_write[table_id]) begin
          copy_full_q[table_id] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (copy_read[table_id]) begin
        copy_index_q[table_id] <= copy_count_q[table_id][INDEX_W-1:0];
      end
      if (copy_read_q[table_id]) begin
        copy_data_q[table_id] <= ram_rdata[table_id][active_q];
      end
    end
  end

  // Software access to the shadow banks
  assign table_req_ready_o = init_done_q && swap_state_q == SWAP_IDLE &&
      access_state_q == ACCESS_IDLE;
  assign access_accept = table_req_valid_i && table_req_ready_o;
  assign access_known_table = access_table_q == 2'(SLA) || access_table_q == 2'(LLID);
  assign access_issue = access_state_q == ACCESS_WAIT && access_known_table &&
      !dba_use[access_table_q[0]][access_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_state_q <= ACCESS_IDLE;
      rsp_valid_q    <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      case (access_state_q)
        ACCESS_IDLE: begin
          if (access_accept) begin
            access_state_q <= ACCESS_WAIT;
          end
        end
        ACCESS_WAIT: begin
          // Calendar accesses and unknown tables end at once
          if (!access_known_table || (access_issue && access_write_q)) begin
            access_state_q <= ACCESS_IDLE;
            rsp_valid_q    <= 1'b1;
          end else if (access_issue) begin
            access_state_q <= ACCESS_READ;
          end
        end
        ACCESS_READ: begin
          access_state_q <= ACCESS_IDLE;
          rsp_valid_q    <= 1'b1;
        end
        default: access_state_q <= ACCESS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_accept) begin
      access_table_q <= table_select_i;
      access_index_q <= table_index_i;
      access_write_q <= table_write_i;
      access_wdata_q <= table_wdata_i;
      access_bank_q  <= shadow;
    end
    if (access_state_q == ACCESS_WAIT && !access_known_table) begin
      rsp_data_q <= (access_calendar && access_in_calendar && !access_write_q) ?
          data_t'(cal_read_entry) : '0;
    end else if (access_state_q == ACCESS_READ) begin
      rsp_data_q <= access_table_q[0] == 1'(LLID) ?
          data_t'(ram_rdata[LLID][access_bank_q][LLID_ENTRY_W-1:0]) :
          ram_rdata[SLA][access_bank_q];
    end
  end

  assign table_rsp_valid_o = rsp_valid_q;
  assign table_rdata_o     = rsp_data_q;

  // RAM port selection, DBA first
  always_comb begin
    for (int unsigned table_id = 0; table_id < NUM_TABLES; table_id++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        ram_req[table_id][bank]   = 1'b0;
        ram_we[table_id][bank]    = 1'b0;
        ram_addr[table_id][bank]  = '0;
        ram_wdata[table_id][bank] = '0;

        if (dba_use[table_id][bank]) begin
          ram_req[table_id][bank]  = 1'b1;
          ram_addr[table_id][bank] = table_id == LLID ? dba_llid_i : lookup_llid_q.sla_index;
        end else if (walk_write) begin
          ram_req[table_id][bank]  = 1'b1;
          ram_we[table_id][bank]   = 1'b1;
          ram_addr[table_id][bank] = walk_count_q[INDEX_W-1:0];
        end else if (active_check_read && active_q == 1'(bank)) begin
          ram_req[table_id][bank]  = 1'b1;
          ram_addr[table_id][bank] = active_check_index;
        end else if (swap_check_read && shadow == 1'(bank)) begin
          ram_req[table_id][bank]  = 1'b1;
          ram_addr[table_id][bank] = swap_check_index;
        end else if (copy_write[table_id] && shadow == 1'(bank)) begin
          ram_req[table_id][bank]   = 1'b1;
          ram_we[table_id][bank]    = 1'b1;
          ram_addr[table_id][bank]  = copy_index_q[table_id];
          ram_wdata[table_id][bank] = copy_data_q[table_id];
        end else if (copy_read[table_id] && active_q == 1'(bank)) begin
          ram_req[table_id][bank]  = 1'b1;
          ram_addr[table_id][bank] = copy_count_q[table_id][INDEX_W-1:0];
        end else if (access_issue && 32'(access_table_q) == table_id &&
                     access_bank_q == 1'(bank)) begin
          ram_req[table_id][bank]   = 1'b1;
          ram_we[table_id][bank]    = access_write_q;
          ram_addr[table_id][bank]  = access_index_q;
          ram_wdata[table_id][bank] = access_wdata_q;
        end
      end
    end
  end

  assign init_done_o = init_done_q;


  // Assertions
  `MO_ASSERT_HANDSHAKE(table_req_a, table_req_valid_i, table_req_ready_o, {
                       table_select_i, table_index_i, table_write_i, table_wdata_i})
  `MO_ASSERT_KNOWN(dba_req_known_a, dba_req_i)
  `MO_ASSERT_KNOWN(dba_llid_known_a, dba_llid_i, dba_req_i)
  `MO_ASSERT_KNOWN(table_req_known_a, table_req_valid_i)
  `MO_ASSERT(swap_at_boundary_a, active_q != $past(active_q) |-> $past(cycle_boundary_i))
  `MO_ASSERT(
    swap_after_passed_checks_a,
    swap_now |-> swap_check_done && swap_check_pass && init_done_q && access_state_q == ACCESS_IDLE)
  `MO_ASSERT(access_to_shadow_a, access_issue |-> access_bank_q == shadow)
  `MO_ASSERT(no_access_while_swapping_a, access_issue |-> swap_state_q != SWAP_REFRESH)
  `MO_ASSERT(copy_into_shadow_a, |copy_write |-> swap_state_q == SWAP_REFRESH)
  `MO_ASSERT(walk_only_in_init_a, init_done_q |-> !walk_write)
  `MO_ASSERT(no_copy_in_init_a, !init_done_q |-> swap_state_q != SWAP_REFRESH)
  `MO_ASSERT(init_done_sticky_a, init_done_q |=> init_done_q)
  `MO_ASSERT(response_one_cycle_a, rsp_valid_q |=> !rsp_valid_q)
  `MO_ASSERT(copy_in_range_a, copy_count_q[SLA] <= LAST_COUNT && copy_count_q[LLID] <= LAST_COUNT)
  `MO_ASSERT(swap_check_alone_a, swap_check_read |-> !(|copy_write) && !access_issue)
  `MO_ASSERT(active_check_alone_a, active_check_read |-> !(|copy_read))
  `MO_ASSERT(checks_after_init_a, swap_check_read || active_check_read |-> init_done_q)
  `MO_ASSERT(refusal_keeps_banks_a, swap_refused_q |-> $stable(active_q))
  `MO_ASSERT(no_calendar_write_while_swapping_a, cal_write |-> swap_state_q == SWAP_IDLE)
  `MO_ASSERT(old_calendar_left_before_swap_a, swap_now |-> cal_release_bank_i == active_q)
  `MO_ASSERT(calendar_copied_once_a, cal_copy |=> !cal_copy)
  `MO_ASSERT(refresh_ends_swap_a,
             swap_state_q == SWAP_REFRESH |=> swap_state_q inside {SWAP_REFRESH, SWAP_IDLE})

  `MO_COVER(swap_with_lookups_c, swap_now && dba_req_i && |lookup_valid_q)
  `MO_COVER(boundary_passed_for_access_c,
            swap_state_q == SWAP_CHECK && cycle_boundary_i && access_state_q != ACCESS_IDLE)
  `MO_COVER(boundary_passed_for_check_c,
            swap_state_q == SWAP_CHECK && cycle_boundary_i && !swap_check_done)
  `MO_COVER(passed_check_walked_again_c, $past(swap_check_done && swap_check_pass)
            && !swap_check_done && swap_state_q == SWAP_CHECK)
  `MO_COVER(copy_waits_for_dba_c, swap_state_q == SWAP_REFRESH && dba_use[SLA][active_q])
  `MO_COVER(swap_refused_c, swap_refused_q)
  `MO_COVER(active_check_restarted_c, active_check_run && swap_now)
  `MO_COVER(both_checks_read_c, swap_check_read && active_check_read)
  `MO_COVER(request_merged_c, swap_request_i && swap_state_q == SWAP_REFRESH)
  `MO_COVER(calendar_copy_waits_c,
            swap_state_q == SWAP_REFRESH && &copy_done && cal_release_bank_i != active_q)

endmodule
