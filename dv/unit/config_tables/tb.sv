// Unit test of mo_config_tables: swap checks, swap and refresh, software access
// during a swap, merged swaps, the active-bank checks for the enable, and the
// calendar with its checks, bank hand-over and LLID counts
// The testbench keeps its models in blocking variables of clocked processes
// and sizes values loosely, so these rules are off here
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_config_tables;
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_tb_pkg::*;

  localparam string NAME = "config_tables";
  localparam int unsigned SEED = 32'h5eed_0c7b;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned ENTRIES = 256;
  localparam int unsigned BOUNDARY_PERIOD = 900;
  localparam int unsigned ACTIVE_CHECK_BOUND = 1024;
  localparam int unsigned SWAP_BOUND = 6000;
  localparam int unsigned ACCESS_BOUND = 8000;
  localparam logic [15:0] MIN_GRANT = 16'd9684;
  // A multiple of 64 TQ, so a service interval can meet it exactly
  localparam logic [31:0] WATCHDOG_TQ = 32'd3_125_056;

  logic                  clk = 1'b0;
  logic                  rst_n;
  longint                cycle = 0;
  cfg_t                  cfg;
  logic                  cycle_boundary;
  logic                  table_req_valid;
  logic                  table_req_ready;
  table_select_e         table_select;
  logic          [  7:0] table_index;
  logic                  table_write;
  logic          [127:0] table_wdata;
  logic                  table_rsp_valid;
  logic          [127:0] table_rdata;
  logic                  swap_request;
  logic                  swap_pending;
  logic                  swap_refused;
  logic                  active_check_request;
  logic                  active_check_done;
  logic                  active_check_pass;
  logic                  dba_req;
  llid_t                 dba_llid;
  sla_entry_t            dba_sla;
  llid_entry_t           dba_llid_entry;
  logic                  init_done;
  cal_count_t            dba_cal_count;
  calendar_bank_t [1:0]  cal_banks;
  logic [1:0][CAL_ENTRIES-1:0] cal_block_starts;
  cal_count_t     [1:0]  cal_counts;
  logic                  cal_active_bank;
  logic                  cal_release_bank;
  llid_t                 cal_lookup_llid;
  cal_count_t            cal_lookup_count;
  cal_count_t            active_cal_count;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  mo_config_tables u_dut (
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
    .cal_block_starts_o    (cal_block_starts),
    .cal_active_bank_o     (cal_active_bank),
    .cal_release_bank_i    (cal_release_bank),
    .cal_lookup_llid_i     (cal_lookup_llid),
    .cal_lookup_count_o    (cal_lookup_count),
    .active_cal_count_o    (active_cal_count),
    .init_done_o           (init_done)
  );

  // The bank flip is taken from inside the design as a timing mark only.
  // Whether a swap may happen, and what it brings in, comes from the model.
  logic swap_now;
  assign swap_now = u_dut.swap_now;

  int unsigned errors = 0;

  function automatic void fail(string reason);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", NAME, reason, cycle);
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------
  sla_entry_t      sla_bank     [2][ENTRIES];
  llid_entry_t     llid_bank    [2][ENTRIES];
  calendar_entry_t cal_bank     [2][CAL_ENTRIES];
  bit              model_active;

  typedef enum {
    MODEL_IDLE,
    MODEL_CHECKING,
    MODEL_REFRESH
  } model_swap_e;

  model_swap_e     model_swap;
  calendar_entry_t cal_old          [CAL_ENTRIES];
  bit              cal_handed;
  int unsigned     hand_over_waits;
  int unsigned     dba_counts_nonzero;
  int unsigned     lookup_counts_nonzero;
  longint          release_seen;
  int unsigned swaps_done;
  int unsigned swaps_refused;
  longint      swap_started;

  function automatic bit sla_passes(sla_entry_t entry, logic [15:0] min_grant);
    if (!(entry.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT})) begin
      return 1'b1;
    end
    return entry.cir_depth >= min_grant && entry.pir_depth >= min_grant &&
        entry.max_window >= min_grant;
  endfunction

  function automatic bit llid_passes(llid_entry_t entry, logic [31:0] watchdog);
    longint service_tq;
    if (!entry.enable) begin
      return 1'b1;
    end
    service_tq = longint'(entry.service_interval) * 64;
    return entry.poll_interval < entry.service_interval && service_tq < longint'(watchdog);
  endfunction

  // Calendar checks, written from the rules for software: every value in TQ
  // times 256, so the fractional period needs no rounding
  function automatic longint burst_tq(longint bytes);
    longint product;
    product = (bytes + REPORT_WIRE_BYTES) * longint'(cfg.coding_mult);
    return longint'(cfg.laser_on_tq) + longint'(cfg.sync_tq) + (product + 65535) / 65536 +
        longint'(cfg.laser_off_tq);
  endfunction

  function automatic int calendar_count(bit bank);
    int count = 0;
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      count += cal_bank[bank][index].valid;
    end
    return count;
  endfunction

  function automatic string calendar_violation(calendar_entry_t entries[CAL_ENTRIES], bit running);
    int     count;
    longint period;
    longint minimum_gap;
    bit     gap_found;
    count = 0;
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      if (entries[index].valid) begin
        if (count != index) begin
          return "valid entry after an invalid one";
        end
        count++;
      end
    end
    if (count == 0) begin
      return "";
    end
    period = longint'(cfg.cycle_period);
    minimum_gap = 256 * (burst_tq(cfg.min_grant_bytes) + 2 * longint'(cfg.guard_tq) + 2);
    gap_found = 1'b0;
    for (int index = 0; index < count; index++) begin
      longint start;
      longint next;
      longint length;
      int following;
      start = 256 * longint'(entries[index].phase_tq);
      if (start >= period) begin
        return "phase not below the period";
      end
      following = (index + 1) % count;
      next = 256 * longint'(entries[following].phase_tq) + (following <= index ? period : 0);
      if (next < start) begin
        return "phases out of order";
      end
      length = 256 * burst_tq(entries[index].length_bytes);
      if (next - start < length + 256 * (longint'(cfg.guard_tq) + 1)) begin
        return following <= index ? "reservations too close across the period's end" :
            "reservations too close";
      end
      if (next - start - length >= minimum_gap) begin
        gap_found = 1'b1;
      end
    end
    if (!gap_found) begin
      return "no gap holds a minimum grant";
    end
    if (running && count * (int'(cfg.release_periods) + 1) > 256) begin
      return "more reservations within the release lead than the list holds";
    end
    return "";
  endfunction

  // Entries that begin a block of the placement walker: the first, each one
  // whose gap before it holds a minimum grant, and all past the last valid one
  function automatic logic [CAL_ENTRIES-1:0] block_starts(calendar_entry_t entries[CAL_ENTRIES]);
    logic [CAL_ENTRIES-1:0] starts;
    starts = '1;
    for (int index = 1; index < CAL_ENTRIES && entries[index].valid; index++) begin
      starts[index] = 256 * (longint'(entries[index].phase_tq) - longint'(entries[index-1].phase_tq) -
                             burst_tq(entries[index-1].length_bytes)) >=
          256 * (burst_tq(cfg.min_grant_bytes) + 2 * longint'(cfg.guard_tq) + 2);
    end
    return starts;
  endfunction

  // The first period on a bank swapped in follows a period on the active
  // bank, so its first reservation keeps the spacing rule to the active
  // bank's last one, one period later
  localparam string ACROSS_RULE = "reservations too close across the swap";

  function automatic string across_violation(calendar_entry_t entries[CAL_ENTRIES],
                                             calendar_entry_t active[CAL_ENTRIES]);
    int last;
    last = -1;
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      if (active[index].valid) begin
        last = index;
      end
    end
    if (last < 0 || !entries[0].valid) begin
      return "";
    end
    if (256 * longint'(entries[0].phase_tq) + longint'(cfg.cycle_period) <
        256 * (longint'(active[last].phase_tq) + burst_tq(active[last].length_bytes) +
               longint'(cfg.guard_tq) + 1)) begin
      return ACROSS_RULE;
    end
    return "";
  endfunction

  function automatic bit calendar_passes(bit bank, bit running);
    return calendar_violation(cal_bank[bank], running) == "" &&
        (bank == model_active || across_violation(cal_bank[bank], cal_bank[model_active]) == "");
  endfunction

  function automatic bit bank_passes(bit bank, bit running = 1'b0);
    if (!calendar_passes(bank, running)) begin
      return 1'b0;
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (!sla_passes(
          sla_bank[bank][index], cfg.min_grant_bytes
        ) || !llid_passes(
          llid_bank[bank][index], cfg.watchdog_timeout_tq
        )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Look-ups in flight, with the entries of the bank active when issued
  typedef struct {
    longint      due;
    llid_t       llid;
    sla_entry_t  sla;
    llid_entry_t entry;
    int          cal_count;
  } lookup_t;

  lookup_t             lookups             [$];
  int unsigned         lookups_checked;

  // Software access in flight
  bit                  access_busy;
  bit                  access_read;
  logic        [127:0] access_expected;
  longint              access_accepted;

  // Active-bank checks
  longint              active_check_since;
  bit                  active_check_seen;
  bit                  active_check_result;
  longint              active_check_cycles;

  function automatic void model_reset();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < ENTRIES; index++) begin
        sla_bank[bank][index]  = '0;
        llid_bank[bank][index] = '0;
      end
      for (int index = 0; index < CAL_ENTRIES; index++) begin
        cal_bank[bank][index] = '0;
      end
    end
    cal_handed        = 1'b1;
    model_active      = 1'b0;
    model_swap        = MODEL_IDLE;
    access_busy       = 1'b0;
    active_check_seen = 1'b0;
    lookups.delete();
  endfunction

  // Swap outcome, from the model banks and the limits now in force
  function automatic void swap_outcome(bit refused);
    bit expected_pass;
    if (model_swap != MODEL_CHECKING) begin
      fail(refused ? "swap refused with none pending" : "banks swapped with no swap pending");
      return;
    end
    if (cycle - swap_started < ENTRIES) begin
      fail("swap decided before its check could have read every entry");
    end
    expected_pass = bank_passes(!model_active, cfg.sched_enable);
    if (refused) begin
      swaps_refused++;
      if (expected_pass) begin
        fail("swap refused although the shadow banks pass every check");
      end
      model_swap = MODEL_IDLE;
      return;
    end
    if (!expected_pass) begin
      fail("banks swapped although the shadow banks break a check");
    end
    if (!cycle_boundary) begin
      fail("banks swapped away from a cycle boundary");
    end
    if (cal_release_bank != model_active) begin
      fail("calendar swapped while the release walker still read the bank before the last swap");
    end
    swaps_done++;
    model_active = !model_active;
    cal_old = cal_bank[!model_active];
    for (int index = 0; index < ENTRIES; index++) begin
      sla_bank[!model_active][index]  = sla_bank[model_active][index];
      llid_bank[!model_active][index] = llid_bank[model_active][index];
    end
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      cal_bank[!model_active][index] = cal_bank[model_active][index];
    end
    cal_handed = 1'b0;
    model_swap = MODEL_REFRESH;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // Look-ups issued this cycle read the bank active before any flip now
      if (dba_req) begin
        lookup_t lookup;
        lookup.due   = cycle + TABLE_READ_LATENCY;
        lookup.llid  = dba_llid;
        lookup.entry = llid_bank[model_active][dba_llid];
        lookup.sla   = sla_bank[model_active][lookup.entry.sla_index];
        lookup.cal_count = 0;
        for (int index = 0; index < CAL_ENTRIES; index++) begin
          lookup.cal_count += cal_bank[model_active][index].valid &&
              cal_bank[model_active][index].llid == dba_llid;
        end
        lookups.push_back(lookup);
      end
      if (lookups.size() > 0 && lookups[0].due == cycle) begin
        lookup_t lookup;
        lookup = lookups.pop_front();
        lookups_checked++;
        if (dba_sla != lookup.sla || dba_llid_entry != lookup.entry) begin
          fail($sformatf("look-up of LLID %0d returned the wrong entries", lookup.llid));
        end
        if (dba_cal_count != lookup.cal_count) begin
          fail($sformatf("look-up of LLID %0d counted %0d calendar entries, expected %0d",
                         lookup.llid, dba_cal_count, lookup.cal_count));
        end
        if (lookup.cal_count != 0) begin
          dba_counts_nonzero++;
        end
      end

      // Registration count, one cycle after the LLID, from the bank active
      // before any flip now
      if (lookup_expected_valid && cal_lookup_count != lookup_expected) begin
        fail($sformatf("registration count %0d, expected %0d", cal_lookup_count, lookup_expected));
      end
      lookup_expected = 0;
      for (int index = 0; index < CAL_ENTRIES; index++) begin
        lookup_expected += cal_bank[model_active][index].valid &&
            cal_bank[model_active][index].llid == cal_lookup_llid;
      end
      lookup_expected_valid = 1'b1;
      if (lookup_expected != 0) begin
        lookup_counts_nonzero++;
      end

      // Swap outcomes
      if (swap_refused) begin
        swap_outcome(1'b1);
      end
      if (swap_now) begin
        if (access_busy) begin
          fail("banks swapped with a software access in flight");
        end
        swap_outcome(1'b0);
      end
      // Calendar hand-over: the old bank keeps the old calendar, and the swap
      // stays pending, until the release walker is on the new bank
      if (model_swap == MODEL_REFRESH && !cal_handed) begin
        if (cal_release_bank == model_active) begin
          cal_handed   = 1'b1;
          release_seen = cycle;
        end else begin
          hand_over_waits++;
          for (int index = 0; index < CAL_ENTRIES; index++) begin
            if (cal_banks[!model_active][index] != cal_old[index]) begin
              fail($sformatf("old calendar bank entry %0d changed before the release walker left it",
                             index));
              break;
            end
          end
          if (!swap_pending) begin
            fail("SWAP_PENDING cleared before the release walker left the old calendar bank");
          end
        end
      end
      if (model_swap == MODEL_REFRESH && !swap_pending) begin
        if (!cal_handed || cycle == release_seen) begin
          fail("swap completed without its calendar refresh");
        end
        model_swap = MODEL_IDLE;
      end

      // Calendar banks as seen by the walkers; the flip shows the cycle after
      // swap_now
      if (cal_active_bank != (model_active ^ swap_now)) begin
        fail("cal_active_bank_o differs from the bank the last swap made active");
      end
      for (int index = 0; index < CAL_ENTRIES; index++) begin
        if (cal_banks[model_active][index] != cal_bank[model_active][index]) begin
          fail($sformatf("active calendar entry %0d differs from the model", index));
          break;
        end
        if (model_swap == MODEL_IDLE && !access_busy &&
            cal_banks[!model_active][index] != cal_bank[!model_active][index]) begin
          fail($sformatf("shadow calendar entry %0d differs from the model", index));
          break;
        end
      end
      if (cal_counts[model_active] != calendar_count(model_active) ||
          (!swap_now && active_cal_count != calendar_count(model_active))) begin
        fail("calendar count of the active bank wrong");
      end

      if ((model_swap == MODEL_IDLE) == swap_pending) begin
        fail($sformatf(
             "SWAP_PENDING is %0b with the model swap in state %s", swap_pending, model_swap.name()
             ));
      end

      // New swap requests, merged while one is pending, hand-over and
      // refresh included
      if (swap_request && model_swap == MODEL_IDLE) begin
        model_swap   = MODEL_CHECKING;
        swap_started = cycle;
      end

      // Software access: accepted only with no swap pending, applied to the shadow bank
      if (table_rsp_valid) begin
        if (!access_busy) begin
          fail("table response with no access");
        end else if (access_read && table_rdata != access_expected) begin
          fail($sformatf("table read returned %h, expected %h", table_rdata, access_expected));
        end
        access_busy = 1'b0;
      end
      if (table_req_valid && table_req_ready) begin
        if (model_swap != MODEL_IDLE || swap_request) begin
          fail("software access accepted while a swap is pending");
        end
        access_busy     = 1'b1;
        access_read     = !table_write;
        access_accepted = cycle;
        access_expected = '0;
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

      // Active-bank checks
      if (!active_check_request) begin
        active_check_since = cycle + 1;
      end
      if (swap_now) begin
        active_check_since = cycle + 1;
      end
      if (active_check_request && active_check_done && !active_check_seen) begin
        active_check_seen   = 1'b1;
        active_check_result = active_check_pass;
        active_check_cycles = cycle - active_check_since;
        if (active_check_pass != bank_passes(model_active)) begin
          fail($sformatf(
               "active check gave %0b, expected %0b", active_check_pass, bank_passes(model_active)
               ));
        end
        if (active_check_cycles < ENTRIES) begin
          fail("active check done before it could have read every entry");
        end
      end
      if (!active_check_request) begin
        active_check_seen = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  bit          lookups_on = 1'b0;
  int unsigned lookup_percent = 100;
  int unsigned boundary_count = 0;

  int          lookup_expected;
  bit          lookup_expected_valid = 1'b0;

  // Look-ups at the DBA's highest rate, one every two cycles, mostly on the
  // few LLIDs the calendars use
  always @(posedge clk) begin
    dba_req         <= lookups_on && rst_n && init_done && !dba_req && chance(lookup_percent);
    dba_llid        <= chance(75) ? llid_t'(rand_range(0, 7)) : llid_t'(rand32());
    cal_lookup_llid <= chance(75) ? llid_t'(rand_range(0, 7)) : llid_t'(rand32());
  end

  // Release walker of the timeline. While the scheduler is stopped it follows
  // the active bank. While it runs it moves to the new bank release_lag
  // boundaries after a swap, when it starts the first period on it.
  bit          release_q;
  int unsigned release_lag = 1;
  int unsigned release_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q    <= 1'b0;
      release_left <= 0;
    end else if (!cfg.sched_enable) begin
      release_q    <= cal_active_bank;
      release_left <= 0;
    end else if (swap_now) begin
      release_left <= release_lag;
    end else if (cycle_boundary && release_left != 0) begin
      release_left <= release_left - 1;
      if (release_left == 1) begin
        release_q <= cal_active_bank;
      end
    end
  end

  assign cal_release_bank = cfg.sched_enable ? release_q : cal_active_bank;

  // Boundaries can be held off, as in a long period
  bit boundaries_on = 1'b1;

  always @(posedge clk) begin
    boundary_count <= (boundary_count + 1 >= BOUNDARY_PERIOD) ? 0 : boundary_count + 1;
    cycle_boundary <= boundaries_on && boundary_count + 1 >= BOUNDARY_PERIOD;
  end

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic request_swap();
    swap_request <= 1'b1;
    @(posedge clk);
    swap_request <= 1'b0;
  endtask

  task automatic wait_swap_idle();
    int unsigned waited = 0;
    @(posedge clk);
    while (swap_pending || model_swap != MODEL_IDLE) begin
      @(posedge clk);
      if (++waited > SWAP_BOUND) begin
        fail("SWAP_PENDING never cleared");
        break;
      end
    end
  endtask

  // One software access, offered now and held until accepted
  task automatic start_access(table_select_e select, int index, bit write, logic [127:0] data);
    table_req_valid <= 1'b1;
    table_select    <= select;
    table_index     <= 8'(index);
    table_write     <= write;
    table_wdata     <= data;
    @(posedge clk);
    while (!table_req_ready) begin
      @(posedge clk);
    end
    table_req_valid <= 1'b0;
  endtask

  task automatic finish_access();
    int unsigned waited = 0;
    @(posedge clk);
    while (access_busy) begin
      @(posedge clk);
      if (++waited > ACCESS_BOUND) begin
        fail("software access never completed");
        break;
      end
    end
  endtask

  task automatic access (table_select_e select, int index, bit write, logic [127:0] data);
    start_access(select, index, write, data);
    finish_access();
  endtask

  // Entries that pass every check with the limits in cfg
  function automatic sla_entry_t good_sla();
    sla_entry_t entry;
    entry            = sla_entry_t'({rand32(), rand32(), rand32(), rand32()});
    entry.reserved   = '0;
    entry.sla_class  = sla_class_e'(rand_range(0, 3));
    entry.cir_depth  = TOKEN_W'(rand_range(cfg.min_grant_bytes, (1 << TOKEN_W) - 1));
    entry.pir_depth  = TOKEN_W'(rand_range(cfg.min_grant_bytes, (1 << TOKEN_W) - 1));
    entry.max_window = QLEN_W'(rand_range(cfg.min_grant_bytes, 16'hFFFF));
    return entry;
  endfunction

  function automatic llid_entry_t good_llid();
    llid_entry_t entry;
    int unsigned service_max;
    entry          = llid_entry_t'({rand32(), rand32()});
    entry.reserved = '0;
    service_max    = (cfg.watchdog_timeout_tq - 1) / 64;
    if (service_max > 16'hFFFF) begin
      service_max = 16'hFFFF;
    end
    entry.service_interval = 16'(rand_range(1, service_max));
    entry.poll_interval    = 16'(rand_range(0, entry.service_interval - 1));
    return entry;
  endfunction

  task automatic fill_shadow(int count);
    for (int index = 0; index < count; index++) begin
      access (TABLE_SLA, index, 1'b1, 128'(good_sla()));
      access (TABLE_LLID, index, 1'b1, 128'(good_llid()));
    end
  endtask

  task automatic check_shadow_reads(int count);
    for (int pick = 0; pick < count; pick++) begin
      access (TABLE_SLA, rand_range(0, ENTRIES - 1), 1'b0, '0);
      access (TABLE_LLID, rand_range(0, ENTRIES - 1), 1'b0, '0);
    end
  endtask

  // A swap of the shadow as it stands; the model decides pass or refusal
  task automatic swap_and_wait(bit expect_pass);
    int unsigned start_done;
    int unsigned start_refused;
    start_done    = swaps_done;
    start_refused = swaps_refused;
    if (bank_passes(!model_active, cfg.sched_enable) != expect_pass) begin
      fail("the test built a shadow bank with the wrong check result");
    end
    request_swap();
    wait_swap_idle();
    if (expect_pass && swaps_done != start_done + 1) begin
      fail("expected swap did not happen");
    end
    if (!expect_pass && swaps_refused != start_refused + 1) begin
      fail("expected refusal did not happen");
    end
  endtask

  // One rule broken in one entry: the swap is refused and the banks stay
  task automatic refusal(string rule, table_select_e select, logic [127:0] bad_entry,
                         bit expect_pass = 1'b0);
    int index;
    logic [127:0] old_entry;
    index = rand_range(0, ENTRIES - 1);
    old_entry = (select == TABLE_SLA) ? 128'(sla_bank[!model_active][index]) :
                                        128'(llid_bank[!model_active][index]);
    access (select, index, 1'b1, bad_entry);
    swap_and_wait(expect_pass);
    if (!expect_pass) begin
      // The shadow still holds the refused entry
      access (select, index, 1'b0, '0);
      access (select, index, 1'b1, old_entry);
    end else begin
      wait_cycles(10);
    end
    $display("%s: %s", rule, expect_pass ? "accepted" : "refused");
  endtask

  task automatic refusals();
    sla_entry_t  sla;
    llid_entry_t entry;

    sla = good_sla();
    sla.sla_class = CLASS_ASSURED;
    sla.cir_depth = TOKEN_W'(cfg.min_grant_bytes - 1);
    refusal("assured entry, committed depth one below the minimum grant", TABLE_SLA, 128'(sla));

    sla = good_sla();
    sla.sla_class = CLASS_BEST_EFFORT;
    sla.pir_depth = TOKEN_W'(rand_range(0, cfg.min_grant_bytes - 1));
    refusal("best-effort entry, peak depth below the minimum grant", TABLE_SLA, 128'(sla));

    sla = good_sla();
    sla.sla_class = CLASS_BEST_EFFORT;
    sla.max_window = cfg.min_grant_bytes - 1;
    refusal("best-effort entry, window one below the minimum grant", TABLE_SLA, 128'(sla));

    sla = good_sla();
    sla.sla_class = CLASS_ASSURED;
    sla.cir_depth = TOKEN_W'(cfg.min_grant_bytes);
    sla.pir_depth = TOKEN_W'(cfg.min_grant_bytes);
    sla.max_window = cfg.min_grant_bytes;
    refusal("assured entry, depths and window equal to the minimum grant", TABLE_SLA, 128'(sla),
            1'b1);

    sla = good_sla();
    sla.sla_class = CLASS_FIXED;
    sla.cir_depth = '0;
    sla.max_window = '0;
    refusal("fixed entry, zero depth and window", TABLE_SLA, 128'(sla), 1'b1);

    entry               = good_llid();
    entry.enable        = 1'b1;
    entry.poll_interval = entry.service_interval;
    refusal("enabled LLID, poll interval equal to its service interval", TABLE_LLID, 128'(entry));

    entry                  = good_llid();
    entry.enable           = 1'b1;
    entry.service_interval = 16'(cfg.watchdog_timeout_tq / 64);
    entry.poll_interval    = 16'd1;
    if (32'(entry.service_interval) * 64 != cfg.watchdog_timeout_tq) begin
      fail("watchdog timeout not a multiple of 64 TQ");
    end
    refusal("enabled LLID, service interval x 64 equal to the watchdog timeout", TABLE_LLID,
            128'(entry));

    entry                  = good_llid();
    entry.enable           = 1'b1;
    entry.service_interval = 16'((cfg.watchdog_timeout_tq - 1) / 64);
    entry.poll_interval    = entry.service_interval - 1;
    refusal("enabled LLID, service interval x 64 just below the watchdog timeout", TABLE_LLID,
            128'(entry), 1'b1);

    entry               = good_llid();
    entry.enable        = 1'b0;
    entry.poll_interval = 16'hFFFF;
    refusal("disabled LLID, poll interval above its service interval", TABLE_LLID, 128'(entry),
            1'b1);
  endtask

  // A limit raised while the swap check walks: the walk starts again with it
  task automatic limit_during_check();
    int index;
    sla_entry_t sla;
    index = rand_range(0, ENTRIES - 1);
    sla = good_sla();
    sla.sla_class = CLASS_ASSURED;
    sla.cir_depth = TOKEN_W'(cfg.min_grant_bytes + 100);
    access (TABLE_SLA, index, 1'b1, 128'(sla));
    request_swap();
    wait_cycles(ENTRIES / 2);
    if (model_swap != MODEL_CHECKING) begin
      fail("swap check finished too soon for this case");
    end
    cfg.min_grant_bytes = cfg.min_grant_bytes + 200;
    wait_swap_idle();
    if (model_swap != MODEL_IDLE) begin
      fail("swap state not idle");
    end
    cfg.min_grant_bytes = MIN_GRANT;
    access (TABLE_SLA, index, 1'b1, 128'(good_sla()));
  endtask

  // Accesses behind a pending swap wait and then go to the new shadow bank
  task automatic access_during_swap();
    logic [127:0] entry;
    int unsigned start_done;
    start_done = swaps_done;
    request_swap();
    entry = 128'(good_llid());
    start_access(TABLE_LLID, 7, 1'b1, entry);
    if (swaps_done != start_done + 1) begin
      fail("access accepted before the swap");
    end
    finish_access();
    access (TABLE_LLID, 7, 1'b0, '0);
    access (TABLE_SLA, 7, 1'b0, '0);
    swap_and_wait(1'b1);
    if (llid_bank[model_active][7] != llid_entry_t'(entry[63:0])) begin
      fail("write behind a swap did not reach the bank the next swap brings in");
    end
  endtask

  // Second commands merged while checking, waiting and refreshing
  task automatic merged_swaps();
    int unsigned start_done;
    start_done = swaps_done;
    request_swap();
    wait_cycles(20);
    request_swap();
    while (model_swap == MODEL_CHECKING) begin
      @(posedge clk);
    end
    wait_swap_idle();
    if (swaps_done != start_done + 1) begin
      fail("swap commanded during the check was not merged");
    end

    // Into the wait for the boundary, after a check that takes at most about
    // two cycles an entry at this look-up rate
    start_done = swaps_done;
    wait (boundary_count == 1);
    request_swap();
    wait (boundary_count == BOUNDARY_PERIOD - 40);
    if (model_swap != MODEL_CHECKING || swaps_done != start_done) begin
      fail("swap left its wait for the boundary too soon for this case");
    end
    request_swap();
    wait_swap_idle();
    if (swaps_done != start_done + 1) begin
      fail("swap commanded while waiting for the boundary was not merged");
    end

    // During the refresh
    start_done = swaps_done;
    request_swap();
    while (swaps_done == start_done) begin
      @(posedge clk);
    end
    request_swap();
    wait_cycles(100);
    if (model_swap != MODEL_REFRESH) begin
      fail("refresh finished too soon for this case");
    end
    request_swap();
    wait_swap_idle();
    wait_cycles(2 * BOUNDARY_PERIOD);
    if (swaps_done != start_done + 1 || swap_pending) begin
      fail("swap commanded during a refresh was not merged");
    end
  endtask

  // Active-bank checks for the enable
  task automatic wait_active_result(bit expect_pass, bit bounded = 1'b1);
    int unsigned waited = 0;
    @(posedge clk);
    while (!active_check_seen) begin
      @(posedge clk);
      if (++waited > 4 * ACTIVE_CHECK_BOUND) begin
        fail("active check never finished");
        break;
      end
    end
    if (active_check_result != expect_pass) begin
      fail($sformatf(
           "active check gave %0b where the test expected %0b", active_check_result, expect_pass));
    end
    if (bounded && active_check_cycles > ACTIVE_CHECK_BOUND) begin
      fail($sformatf("active check took %0d cycles", active_check_cycles));
    end
    active_check_request <= 1'b0;
    @(posedge clk);
  endtask

  task automatic active_check(bit expect_pass, bit bounded = 1'b1);
    active_check_request <= 1'b1;
    wait_active_result(expect_pass, bounded);
  endtask

  task automatic active_checks();
    llid_entry_t entry;
    logic [15:0] service;
    int unsigned start_done;

    active_check(1'b1);

    // A watchdog timeout at the largest service interval among the first
    // entries fails the active banks
    service = '0;
    for (int index = 0; index < 16; index++) begin
      entry = llid_bank[model_active][index];
      if (entry.enable && entry.service_interval > service) begin
        service = entry.service_interval;
      end
    end
    if (service == 0) begin
      fail("no enabled LLID among the first entries");
    end
    cfg.watchdog_timeout_tq = 32'(service) * 64;
    active_check(1'b0);

    // Raised again once the walk has passed those entries: the walk starts over
    active_check_request <= 1'b1;
    wait_cycles(ENTRIES / 2);
    cfg.watchdog_timeout_tq = WATCHDOG_TQ;
    wait_active_result(1'b1, 1'b0);

    // Dropped and raised again in mid-walk
    active_check_request <= 1'b1;
    wait_cycles(100);
    active_check_request <= 1'b0;
    @(posedge clk);
    active_check(1'b1);

    // A swap in the middle of the walk restarts it on the new banks, so the
    // result comes a whole walk after the flip
    fill_shadow(8);
    start_done = swaps_done;
    wait (boundary_count == 1);
    request_swap();
    wait (boundary_count == BOUNDARY_PERIOD - 400);
    active_check_request <= 1'b1;
    wait_active_result(1'b1);
    if (swaps_done != start_done + 1) begin
      fail("no swap during the active check");
    end
    wait_swap_idle();
  endtask

  // Both walkers at once, the active one on the enable and the swap check
  // on the shadow, each on its own bank's free cycles
  task automatic checks_side_by_side();
    int unsigned start_done;
    fill_shadow(8);
    start_done = swaps_done;
    wait (boundary_count == 1);
    active_check_request <= 1'b1;
    request_swap();
    wait_active_result(1'b1);
    if (swaps_done != start_done) begin
      fail("swap came before the active check finished, too soon for this case");
    end
    wait_swap_idle();
    if (swaps_done != start_done + 1) begin
      fail("swap checked alongside the active check did not happen");
    end
  endtask

  // ---------------------------------------------------------------------
  // Calendar
  // ---------------------------------------------------------------------
  typedef calendar_entry_t calendar_t[CAL_ENTRIES];

  function automatic calendar_entry_t reservation(int llid, int phase, int bytes);
    calendar_entry_t entry;
    entry.valid        = 1'b1;
    entry.llid         = llid_t'(llid);
    entry.phase_tq     = CAL_PHASE_W'(phase);
    entry.length_bytes = QLEN_W'(bytes);
    return entry;
  endfunction

  function automatic calendar_t empty_calendar();
    calendar_t entries;
    foreach (entries[index]) begin
      entries[index] = '0;
    end
    return entries;
  endfunction

  // Reservations packed from phase 0 with random lengths and slack, leaving
  // the rest of the period free, on LLIDs 0 to 3 so LLIDs repeat
  function automatic calendar_t packed_calendar(int count);
    calendar_t entries;
    int phase;
    entries = empty_calendar();
    phase = rand_range(0, 40);
    for (int index = 0; index < count; index++) begin
      int bytes;
      bytes = rand_range(0, 400);
      entries[index] = reservation(rand_range(0, 3), phase, bytes);
      phase += int'(burst_tq(bytes)) + cfg.guard_tq + 1 + rand_range(0, 3);
    end
    return entries;
  endfunction

  // Short reservations spread evenly over the period
  function automatic calendar_t even_calendar(int count);
    calendar_t entries;
    int slot;
    entries = empty_calendar();
    slot = int'(cfg.cycle_period / 256) / count;
    for (int index = 0; index < count; index++) begin
      entries[index] = reservation(index % 4, index * slot, 64);
    end
    return entries;
  endfunction

  task automatic write_calendar(calendar_t entries);
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      access (TABLE_CALENDAR, index, 1'b1, 128'(entries[index]));
    end
  endtask

  // One calendar swapped in or refused; the rule the model names must be the
  // one the case is about
  task automatic calendar_case(string what, calendar_t entries, string rule);
    string violation;
    // A calendar meant to pass follows an empty one when the active calendar
    // would refuse it by the spacing across the swap
    if (rule == "" && across_violation(entries, cal_bank[model_active]) != "") begin
      write_calendar(empty_calendar());
      swap_and_wait(1'b1);
    end
    write_calendar(entries);
    violation = calendar_violation(entries, cfg.sched_enable);
    if (violation == "") begin
      violation = across_violation(entries, cal_bank[model_active]);
    end
    if (violation != rule) begin
      fail($sformatf("case \"%s\" breaks \"%s\" in the model, not \"%s\"", what, violation,
                     rule));
    end
    swap_and_wait(rule == "");
    if (rule == "" && cal_block_starts[model_active] !== block_starts(entries)) begin
      fail($sformatf("case \"%s\": block starts %h of the new active bank, expected %h", what,
                     cal_block_starts[model_active], block_starts(entries)));
    end
    $display("calendar, %s: %s", what, rule == "" ? "accepted" : {"refused (", rule, ")"});
  endtask

  task automatic calendar_access();
    calendar_entry_t entry;
    for (int round = 0; round < 60; round++) begin
      int index;
      index = chance(15) ? rand_range(CAL_ENTRIES, 255) : rand_range(0, CAL_ENTRIES - 1);
      entry = calendar_entry_t'({rand32(), rand32()});
      access (TABLE_CALENDAR, index, chance(50), 128'(entry) | (128'(rand32()) << 64));
      access (TABLE_CALENDAR, index, 1'b0, '0);
    end
    write_calendar(empty_calendar());
  endtask

  task automatic calendar_refusals();
    calendar_t entries;
    int phase;
    int length;
    int count;

    calendar_case("eight packed reservations", packed_calendar(8), "");

    entries = packed_calendar(8);
    entries[3].valid = 1'b0;
    calendar_case("valid entry after an invalid one", entries, "valid entry after an invalid one");

    entries = packed_calendar(8);
    phase = entries[4].phase_tq;
    entries[4].phase_tq = entries[5].phase_tq;
    entries[5].phase_tq = phase;
    calendar_case("two phases swapped", entries, "phases out of order");

    entries = empty_calendar();
    entries[0] = reservation(1, (cfg.cycle_period + 255) / 256, 100);
    calendar_case("one reservation at the period", entries, "phase not below the period");
    entries[0].phase_tq = (cfg.cycle_period - 1) / 256;
    calendar_case("one reservation just below the period", entries, "");

    entries = packed_calendar(2);
    length  = int'(burst_tq(entries[0].length_bytes));
    entries[1].phase_tq = entries[0].phase_tq + length + cfg.guard_tq;
    calendar_case("second reservation 1 TQ too close", entries, "reservations too close");
    entries[1].phase_tq = entries[0].phase_tq + length + cfg.guard_tq + 1;
    calendar_case("second reservation just far enough", entries, "");

    entries[1].phase_tq = entries[0].phase_tq;
    calendar_case("two reservations at one phase", entries, "reservations too close");

    // Across the period's end the first reservation comes one period later
    entries = packed_calendar(2);
    entries[0].phase_tq = 0;
    length = int'(burst_tq(entries[1].length_bytes));
    entries[1].phase_tq = (cfg.cycle_period - 256 * (length + cfg.guard_tq + 1)) / 256 + 1;
    calendar_case("last reservation too close to the next period", entries,
                  "reservations too close across the period's end");
    entries[1].phase_tq = entries[1].phase_tq - 1;
    calendar_case("last reservation just far enough from the next period", entries, "");

    // The fewest evenly spread reservations that leave no gap for a minimum grant
    count = 2;
    while (count < CAL_ENTRIES &&
           calendar_violation(even_calendar(count), 1'b0) != "no gap holds a minimum grant") begin
      count++;
    end
    calendar_case($sformatf("%0d reservations spread evenly", count), even_calendar(count),
                  "no gap holds a minimum grant");
    calendar_case($sformatf("%0d reservations spread evenly", count - 1), even_calendar(count - 1),
                  "");

    // The gap across the period's end is the only one that holds a minimum grant
    calendar_case("thirty-two packed reservations", packed_calendar(CAL_ENTRIES), "");

    exact_gap_cases();
    wrap_gap_cases();
    swap_spacing_cases();
    write_calendar(empty_calendar());
    swap_and_wait(1'b1);
  endtask

  // The only gap that holds a minimum grant is exactly that grant's burst, two
  // guard times and 2 TQ, and the same calendar with that gap 1 TQ shorter is
  // refused. The reservations after the gap fill the period tightly, and the
  // last one grows until the gap across the period's end is too short too.
  task automatic exact_gap_cases();
    calendar_t entries;
    calendar_t short_gap;
    longint    period_tq;
    longint    minimum;
    longint    spacing;
    int        bytes;
    int        phase;
    int        count;
    bit        built;

    period_tq = longint'(cfg.cycle_period) / 256;
    minimum = burst_tq(cfg.min_grant_bytes) + 2 * longint'(cfg.guard_tq) + 2;
    bytes = 64;
    while (bytes < 60_000 &&
           longint'(CAL_ENTRIES - 2) * (burst_tq(bytes) + longint'(cfg.guard_tq) + 1) + minimum +
           burst_tq(bytes) < period_tq) begin
      bytes += 64;
    end
    spacing = burst_tq(bytes) + longint'(cfg.guard_tq) + 1;

    entries = empty_calendar();
    entries[0] = reservation(1, 0, bytes);
    phase = int'(burst_tq(bytes) + minimum);
    entries[1] = reservation(2, phase, bytes);
    count = 2;
    while (count < CAL_ENTRIES - 1 && longint'(phase) + 2 * spacing + minimum < period_tq) begin
      phase += int'(spacing);
      entries[count] = reservation(count % 4, phase, bytes);
      count++;
    end
    phase += int'(spacing);

    built = 1'b0;
    for (int last_bytes = 0; last_bytes <= 60_000 && !built; last_bytes += 8) begin
      entries[count] = reservation(3, phase, last_bytes);
      short_gap = entries;
      for (int index = 1; index <= count; index++) begin
        short_gap[index].phase_tq = entries[index].phase_tq - 1'b1;
      end
      built = calendar_violation(entries, 1'b0) == "" &&
          calendar_violation(short_gap, 1'b0) == "no gap holds a minimum grant";
    end
    if (!built) begin
      fail("no calendar found whose only gap is exactly a minimum grant's");
    end

    calendar_case("the only gap exactly a minimum grant's", entries, "");
    calendar_case("the only gap 1 TQ short of a minimum grant's", short_gap,
                  "no gap holds a minimum grant");
  endtask

  // The gap across the period's end is the only one and exactly a minimum
  // grant's, then 1/256 TQ short of it
  task automatic wrap_gap_cases();
    calendar_t   entries;
    longint      minimum;
    longint      phase;
    logic [23:0] period_before;
    period_before = cfg.cycle_period;
    minimum = burst_tq(cfg.min_grant_bytes) + 2 * longint'(cfg.guard_tq) + 2;
    entries = empty_calendar();
    phase = 0;
    for (int index = 0; index < 6; index++) begin
      entries[index] = reservation(index % 4, int'(phase), 300);
      phase += burst_tq(300) + longint'(cfg.guard_tq) + 1;
    end
    cfg.cycle_period = 24'(256 * (phase - longint'(cfg.guard_tq) - 1 + minimum));
    calendar_case("the gap across the end exactly a minimum grant's", entries, "");
    cfg.cycle_period = cfg.cycle_period - 1'b1;
    calendar_case("the gap across the end 1/256 TQ short of a minimum grant's", entries,
                  "no gap holds a minimum grant");
    cfg.cycle_period = period_before;
  endtask

  // The active calendar's last reservation ends 10 TQ before the period's
  // end less its burst and guard. A calendar whose first reservation keeps
  // the spacing rule to it one period later is swapped in, and the same
  // calendar with that reservation 1 TQ earlier is refused.
  task automatic swap_spacing_cases();
    calendar_t earlier;
    calendar_t entries;
    longint    period_tq;
    longint    space;
    longint    first;
    period_tq = longint'(cfg.cycle_period) / 256;
    earlier = empty_calendar();
    earlier[0] = reservation(1, int'(period_tq / 2), 300);
    earlier[1] = reservation(2, int'(period_tq - 10), 300);
    calendar_case("last reservation 10 TQ before the period's end", earlier, "");
    space = 256 * (period_tq - 10 + burst_tq(300) + longint'(cfg.guard_tq) + 1);
    first = (space - longint'(cfg.cycle_period) + 255) / 256;
    if (first < 1) begin
      fail("spacing across the swap shorter than the period's end");
    end
    entries = empty_calendar();
    entries[0] = reservation(3, int'(first), 300);
    entries[1] = reservation(0, int'(period_tq / 2), 300);
    calendar_case("first reservation at the spacing from the last one before the swap", entries,
                  "");
    calendar_case("last reservation 10 TQ before the period's end, again", earlier, "");
    entries[0].phase_tq = entries[0].phase_tq - 1'b1;
    calendar_case("first reservation 1 TQ closer to the last one before the swap", entries,
                  ACROSS_RULE);
  endtask

  // Reservation count, and the hand-over while the scheduler runs
  task automatic calendar_running();
    int unsigned start_done;
    longint      accepted;
    calendar_t   entries;

    cfg.release_periods = 9'd15;
    calendar_case("seventeen reservations, fifteen release periods, stopped",
                  packed_calendar(17), "");
    cfg.sched_enable = 1'b1;
    release_lag      = 2;
    calendar_case("seventeen reservations, fifteen release periods, running",
                  packed_calendar(17),
                  "more reservations within the release lead than the list holds");
    calendar_case("sixteen reservations, fifteen release periods, running", packed_calendar(16),
                  "");
    cfg.release_periods = 9'd3;

    // A write after the swap waits until the release walker left the old bank
    entries = packed_calendar(12);
    write_calendar(entries);
    start_done = swaps_done;
    request_swap();
    while (swaps_done == start_done) begin
      @(posedge clk);
    end
    start_access(TABLE_CALENDAR, 5, 1'b1, 128'(reservation(6, 12, 34)));
    accepted = cycle;
    if (!cal_handed || accepted < release_seen) begin
      fail("calendar write accepted before the release walker left the old bank");
    end
    finish_access();
    wait_swap_idle();

    // Commands during the hand-over are merged, so SWAP_PENDING clears once
    // and the walkers never see the old calendar come back
    write_calendar(packed_calendar(5));
    start_done = swaps_done;
    request_swap();
    while (swaps_done == start_done) begin
      @(posedge clk);
    end
    wait_cycles(50);
    request_swap();
    wait_cycles(50);
    request_swap();
    wait_swap_idle();
    wait_cycles(3 * BOUNDARY_PERIOD);
    if (swaps_done != start_done + 1 || swap_pending) begin
      fail($sformatf("%0d swaps where one was expected", swaps_done - start_done));
    end

    release_lag = 1;
    write_calendar(packed_calendar(4));
    swap_and_wait(1'b1);
    cfg.sched_enable = 1'b0;
  endtask

  // A swap that passed its checks and waits for its boundary is checked again
  // when a limit changes. The boundaries are held off meanwhile, as in a long
  // period.
  task automatic recheck_cases();
    calendar_t              entries;
    cfg_t                   cfg_before;
    longint                 minimum;
    logic [CAL_ENTRIES-1:0] starts_before;
    int unsigned            start_done;
    int unsigned            start_refused;
    int unsigned            waited;

    cfg_before = cfg;
    calendar_case("empty calendar ahead of the re-checks", empty_calendar(), "");

    // Checked stopped, then the scheduler starts with fifteen release periods
    entries = packed_calendar(17);
    cfg.release_periods = 9'd15;
    if (calendar_violation(entries, 1'b0) != "" ||
        calendar_violation(entries, 1'b1) != "more reservations within the release lead than the list holds") begin
      fail("re-check case on the reservation count built wrongly");
    end
    write_calendar(entries);
    start_done    = swaps_done;
    start_refused = swaps_refused;
    boundaries_on = 1'b0;
    request_swap();
    wait_cycles(3000);
    if (!swap_pending || swaps_refused != start_refused) begin
      fail("swap checked while stopped no longer waits for its boundary");
    end
    cfg.sched_enable = 1'b1;
    boundaries_on    = 1'b1;
    wait_swap_idle();
    if (swaps_refused != start_refused + 1 || swaps_done != start_done) begin
      fail("swap checked while stopped not refused by the reservation count once running");
    end
    cfg.sched_enable    = 1'b0;
    cfg.release_periods = cfg_before.release_periods;
    $display("re-check, seventeen reservations once the scheduler runs: %0d refused, %0d swapped",
             swaps_refused - start_refused, swaps_done - start_done);

    // Two 32 TQ bursts at exactly the spacing, then laser on from 8 to 108 TQ
    // while the swap waits, and the enable's check on the empty active bank
    cfg.cycle_period = 24'(30_000 * 256);
    cfg.laser_on_tq  = 8'd8;
    cfg.laser_off_tq = 8'd8;
    cfg.sync_tq      = 8'd8;
    cfg.guard_tq     = 8'd8;
    entries = empty_calendar();
    entries[0] = reservation(0, 1000, 64);
    entries[1] = reservation(1, 1041, 64);
    if (burst_tq(64) != 32 || calendar_violation(entries, 1'b0) != "") begin
      fail("re-check case on laser on built wrongly");
    end
    write_calendar(entries);
    start_done    = swaps_done;
    start_refused = swaps_refused;
    boundaries_on = 1'b0;
    request_swap();
    wait_cycles(3000);
    if (!swap_pending || swaps_refused != start_refused) begin
      fail("swap no longer waits for its boundary");
    end
    cfg.laser_on_tq = 8'd108;
    if (calendar_violation(entries, 1'b0) != "reservations too close") begin
      fail("laser on of 108 TQ leaves the case's reservations far enough apart");
    end
    active_check(1'b1);
    boundaries_on = 1'b1;
    wait_swap_idle();
    wait_cycles(BOUNDARY_PERIOD);
    if (swaps_refused != start_refused + 1 || swaps_done != start_done) begin
      fail("swap waiting for its boundary not refused after laser on rose to 108 TQ");
    end
    if (calendar_count(model_active) != 0) begin
      fail("the refused calendar became active");
    end
    $display("re-check, laser on from 8 to 108 TQ while waiting: %0d refused, %0d swapped",
             swaps_refused - start_refused, swaps_done - start_done);

    // A re-check still running at a boundary: that boundary passes, the swap
    // takes the next one and brings the block starts of the new limits
    cfg.laser_on_tq = 8'd8;
    minimum = burst_tq(cfg.min_grant_bytes) + 2 * longint'(cfg.guard_tq) + 2;
    entries[1].phase_tq = CAL_PHASE_W'(1000 + burst_tq(64) + minimum);
    starts_before = block_starts(entries);
    write_calendar(entries);
    start_done    = swaps_done;
    boundaries_on = 1'b0;
    request_swap();
    wait_cycles(3000);
    wait (boundary_count == BOUNDARY_PERIOD - 10);
    cfg.laser_on_tq = 8'd9;
    boundaries_on   = 1'b1;
    if (calendar_violation(entries, 1'b0) != "" || block_starts(entries) == starts_before) begin
      fail("re-check case at a boundary built wrongly");
    end
    waited = 0;
    while (!cycle_boundary && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    if (!cycle_boundary) begin
      fail("no boundary during the re-check");
    end
    wait_cycles(2);
    if (swaps_done != start_done) begin
      fail("swap taken at a boundary while its re-check ran");
    end
    wait_swap_idle();
    if (swaps_done != start_done + 1) begin
      fail("swap not taken at the boundary after its re-check");
    end
    if (cal_block_starts[model_active] !== block_starts(entries)) begin
      fail($sformatf("block starts %h after the re-check, expected %h",
                     cal_block_starts[model_active], block_starts(entries)));
    end
    $display("re-check, laser on from 8 to 9 TQ just before a boundary: %0d swapped",
             swaps_done - start_done);

    cfg = cfg_before;
    calendar_case("empty calendar after the re-checks", empty_calendar(), "");
  endtask

  // OFDMA calendar rules, on the check walk of the OFDMA build alone: an
  // equal-phase group is one frame-long reservation and may use 64 blocks
  cfg_t           ofdma_cfg;
  calendar_bank_t ofdma_bank;
  calendar_entry_t ofdma_prior = '0;
  logic           ofdma_run;
  logic           ofdma_done;
  logic           ofdma_pass;
  logic [CAL_ENTRIES-1:0] ofdma_starts;
  int unsigned    ofdma_cases = 0;

  mo_config_calendar_check #(
    .VARIANT(VARIANT_OFDMA)
  ) u_ofdma_check (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .run_i       (ofdma_run),
    .restart_i   (1'b0),
    .cfg_i       (ofdma_cfg),
    .count_rule_i(1'b0),
    .bank_i      (ofdma_bank),
    .prior_i     (ofdma_prior),
    .done_o        (ofdma_done),
    .pass_o        (ofdma_pass),
    .block_starts_o(ofdma_starts)
  );

  function automatic longint ofdma_blocks(longint bytes);
    return ((bytes + REPORT_WIRE_BYTES) * longint'(ofdma_cfg.ofdma_block_recip) + 65535) / 65536;
  endfunction

  function automatic string ofdma_violation(calendar_bank_t entries);
    longint frame;
    longint period;
    longint blocks;
    int     groups;
    longint phases[$];
    bit     gap_found;
    frame  = longint'(ofdma_cfg.ofdma_frame_symbols) * longint'(ofdma_cfg.ofdma_symbol_tq);
    period = longint'(ofdma_cfg.cycle_period);
    for (int index = 0; index < CAL_ENTRIES && entries[index].valid; index++) begin
      if (index > 0 && entries[index].phase_tq == entries[index-1].phase_tq) begin
        blocks += ofdma_blocks(entries[index].length_bytes);
      end else begin
        phases.push_back(longint'(entries[index].phase_tq));
        blocks = ofdma_blocks(entries[index].length_bytes);
      end
      if (blocks > NUM_BLOCKS) begin
        return "group needs more than 64 blocks";
      end
    end
    gap_found = 1'b0;
    foreach (phases[group]) begin
      longint start;
      longint next;
      start = 256 * phases[group];
      next  = group + 1 < phases.size() ? 256 * phases[group+1] : 256 * phases[0] + period;
      if (next - start < 256 * (frame + longint'(ofdma_cfg.guard_tq) + 1)) begin
        return "groups too close";
      end
      // A dynamic frame's tail takes 1 TQ more than the frame for its members'
      // rounding, so a gap needs it on top of the two guards and 2 TQ
      if (next - start - 256 * frame >= 256 * (frame + 1 + 2 * longint'(ofdma_cfg.guard_tq) + 2)) begin
        gap_found = 1'b1;
      end
    end
    if (phases.size() > 0 && !gap_found) begin
      return "no gap holds a minimum grant";
    end
    return "";
  endfunction

  // A group begins a block when the gap before it holds a dynamic frame
  function automatic logic [CAL_ENTRIES-1:0] ofdma_block_starts(calendar_bank_t entries);
    logic [CAL_ENTRIES-1:0] starts;
    longint frame;
    frame  = longint'(ofdma_cfg.ofdma_frame_symbols) * longint'(ofdma_cfg.ofdma_symbol_tq);
    starts = '1;
    for (int index = 1; index < CAL_ENTRIES && entries[index].valid; index++) begin
      starts[index] = longint'(entries[index].phase_tq) - longint'(entries[index-1].phase_tq) - frame >=
          frame + 1 + 2 * longint'(ofdma_cfg.guard_tq) + 2;
    end
    return starts;
  endfunction

  // Bytes of one entry that needs the given number of blocks
  function automatic int ofdma_bytes_for(longint blocks);
    int bytes = 0;
    while (ofdma_blocks(bytes + 1) <= blocks) begin
      bytes++;
    end
    return bytes;
  endfunction

  task automatic ofdma_case(string what, calendar_bank_t entries, string rule);
    int unsigned waited = 0;
    string violation;
    violation = ofdma_violation(entries);
    if (violation == "" && ofdma_prior.valid && entries[0].valid &&
        256 * longint'(entries[0].phase_tq) + longint'(ofdma_cfg.cycle_period) <
        256 * (longint'(ofdma_prior.phase_tq) + longint'(ofdma_cfg.ofdma_frame_symbols) *
               longint'(ofdma_cfg.ofdma_symbol_tq) + longint'(ofdma_cfg.guard_tq) + 1)) begin
      violation = "groups too close across the swap";
    end
    if (violation != rule) begin
      fail($sformatf("OFDMA case \"%s\" breaks \"%s\" in the model, not \"%s\"", what,
                     violation, rule));
    end
    ofdma_bank <= entries;
    @(posedge clk);
    ofdma_run <= 1'b1;
    @(posedge clk);
    while (!ofdma_done) begin
      @(posedge clk);
      if (++waited > 200) begin
        fail("OFDMA calendar walk never finished");
        break;
      end
    end
    if (ofdma_pass != (rule == "")) begin
      fail($sformatf("OFDMA case \"%s\": walk gave %0b", what, ofdma_pass));
    end
    if (rule == "" && ofdma_starts !== ofdma_block_starts(entries)) begin
      fail($sformatf("OFDMA case \"%s\": block starts %h, expected %h", what, ofdma_starts,
                     ofdma_block_starts(entries)));
    end
    ofdma_cases++;
    ofdma_run <= 1'b0;
    @(posedge clk);
    $display("OFDMA calendar, %s: %s", what, rule == "" ? "accepted" : {"refused (", rule, ")"});
  endtask

  task automatic ofdma_calendars();
    calendar_bank_t entries;
    int frame;
    int spacing;
    int dynamic_gap;
    frame = int'(ofdma_cfg.ofdma_frame_symbols) * int'(ofdma_cfg.ofdma_symbol_tq);

    entries = '0;
    entries[0] = reservation(1, 100, ofdma_bytes_for(30));
    entries[1] = reservation(2, 100, ofdma_bytes_for(20));
    entries[2] = reservation(3, 100, ofdma_bytes_for(14));
    entries[3] = reservation(4, 100 + frame + ofdma_cfg.guard_tq + 1, ofdma_bytes_for(64));
    ofdma_case("group of 64 blocks, then a full frame just far enough", entries, "");

    entries[2].length_bytes = ofdma_bytes_for(15);
    ofdma_case("group of 65 blocks", entries, "group needs more than 64 blocks");

    entries[2].length_bytes = ofdma_bytes_for(14);
    entries[3].phase_tq = entries[3].phase_tq - 1;
    ofdma_case("next frame 1 TQ too close", entries, "groups too close");

    entries = '0;
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      entries[index] = reservation(index, (index / 4) * (frame + ofdma_cfg.guard_tq + 1), 10);
    end
    ofdma_case("thirty-two entries in eight frames", entries, "");

    // Six frames at the smallest spacing, with the one gap that takes a
    // dynamic frame (2L + 2 guards + 3 TQ) across the period's end and then in
    // the middle of the period, and each 1/256 TQ short of it
    spacing = frame + int'(ofdma_cfg.guard_tq) + 1;
    dynamic_gap = 2 * frame + 2 * int'(ofdma_cfg.guard_tq) + 3;
    entries = '0;
    for (int index = 0; index < 6; index++) begin
      entries[index] = reservation(index, index * spacing, 10);
    end
    ofdma_cfg.cycle_period = 24'((5 * spacing + dynamic_gap) << 8);
    ofdma_case("smallest spacing, dynamic gap across the end", entries, "");
    ofdma_cfg.cycle_period = ofdma_cfg.cycle_period - 1;
    ofdma_case("smallest spacing, gap across the end 1/256 TQ short", entries,
               "no gap holds a minimum grant");

    for (int index = 3; index < 6; index++) begin
      entries[index].phase_tq = CAL_PHASE_W'(2 * spacing + dynamic_gap + (index - 3) * spacing);
    end
    ofdma_cfg.cycle_period = 24'((5 * spacing + dynamic_gap + spacing) << 8);
    ofdma_case("smallest spacing, dynamic gap mid-period", entries, "");
    for (int index = 3; index < 6; index++) begin
      entries[index].phase_tq = entries[index].phase_tq - 1'b1;
    end
    ofdma_cfg.cycle_period = ofdma_cfg.cycle_period - 24'd256;
    ofdma_case("smallest spacing, mid-period gap 1 TQ short", entries, "no gap holds a minimum grant");
    ofdma_cfg.cycle_period = CYCLE_PERIOD_RESET;

    // A group at the spacing across a swap from the active bank's last
    // group, which starts 10 TQ before the period's end, then 1 TQ closer
    ofdma_prior = reservation(5, int'(ofdma_cfg.cycle_period >> 8) - 10, 10);
    spacing = (256 * (int'(ofdma_cfg.cycle_period >> 8) - 10 + frame + int'(ofdma_cfg.guard_tq) + 1) -
               int'(ofdma_cfg.cycle_period) + 255) / 256;
    entries = '0;
    entries[0] = reservation(1, spacing, 10);
    entries[1] = reservation(2, spacing, 10);
    ofdma_case("first group at the spacing across a swap", entries, "");
    entries[0].phase_tq = entries[0].phase_tq - 1'b1;
    entries[1].phase_tq = entries[1].phase_tq - 1'b1;
    ofdma_case("first group 1 TQ closer across a swap", entries, "groups too close across the swap");
    ofdma_prior = '0;
  endtask

  // OFDMA build of the tables, for the re-check of a waiting swap. It shares
  // the boundaries and ofdma_cfg and sees no DBA look-ups.
  logic                   ofdma_req_valid = 1'b0;
  logic                   ofdma_req_ready;
  logic           [  7:0] ofdma_req_index = '0;
  logic           [127:0] ofdma_req_wdata = '0;
  logic                   ofdma_rsp_valid;
  logic           [127:0] ofdma_rdata;
  logic                   ofdma_swap_request = 1'b0;
  logic                   ofdma_swap_pending;
  logic                   ofdma_swap_refused;
  logic                   ofdma_active_request = 1'b0;
  logic                   ofdma_active_done;
  logic                   ofdma_active_pass;
  sla_entry_t             ofdma_dba_sla;
  llid_entry_t            ofdma_dba_llid;
  cal_count_t             ofdma_dba_cal_count;
  calendar_bank_t [  1:0] ofdma_cal_banks;
  cal_count_t     [  1:0] ofdma_cal_counts;
  cal_starts_t    [  1:0] ofdma_cal_block_starts;
  logic                   ofdma_active_bank;
  cal_count_t             ofdma_lookup_count;
  cal_count_t             ofdma_active_cal_count;
  logic                   ofdma_init_done;
  int unsigned            ofdma_bank_flips = 0;
  int unsigned            ofdma_refusals = 0;

  mo_config_tables #(
    .VARIANT(VARIANT_OFDMA)
  ) u_ofdma_tables (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .cfg_i                 (ofdma_cfg),
    .cycle_boundary_i      (cycle_boundary),
    .table_req_valid_i     (ofdma_req_valid),
    .table_req_ready_o     (ofdma_req_ready),
    .table_select_i        (TABLE_CALENDAR),
    .table_index_i         (ofdma_req_index),
    .table_write_i         (1'b1),
    .table_wdata_i         (ofdma_req_wdata),
    .table_rsp_valid_o     (ofdma_rsp_valid),
    .table_rdata_o         (ofdma_rdata),
    .swap_request_i        (ofdma_swap_request),
    .swap_pending_o        (ofdma_swap_pending),
    .swap_refused_o        (ofdma_swap_refused),
    .active_check_request_i(ofdma_active_request),
    .active_check_done_o   (ofdma_active_done),
    .active_check_pass_o   (ofdma_active_pass),
    .dba_req_i             (1'b0),
    .dba_llid_i            ('0),
    .dba_sla_o             (ofdma_dba_sla),
    .dba_llid_o            (ofdma_dba_llid),
    .dba_cal_count_o       (ofdma_dba_cal_count),
    .cal_banks_o           (ofdma_cal_banks),
    .cal_counts_o          (ofdma_cal_counts),
    .cal_block_starts_o    (ofdma_cal_block_starts),
    .cal_active_bank_o     (ofdma_active_bank),
    .cal_release_bank_i    (ofdma_active_bank),
    .cal_lookup_llid_i     ('0),
    .cal_lookup_count_o    (ofdma_lookup_count),
    .active_cal_count_o    (ofdma_active_cal_count),
    .init_done_o           (ofdma_init_done)
  );

  logic ofdma_active_bank_before = 1'b0;

  always @(posedge clk) begin
    ofdma_active_bank_before <= ofdma_active_bank;
    if (rst_n && ofdma_active_bank != ofdma_active_bank_before) begin
      ofdma_bank_flips++;
    end
    if (ofdma_swap_refused) begin
      ofdma_refusals++;
    end
  end

  task automatic ofdma_calendar_write(int index, calendar_entry_t entry);
    ofdma_req_valid <= 1'b1;
    ofdma_req_index <= 8'(index);
    ofdma_req_wdata <= 128'(entry);
    @(posedge clk);
    while (!ofdma_req_ready) begin
      @(posedge clk);
    end
    ofdma_req_valid <= 1'b0;
    wait_cycles(3);
  endtask

  // Two groups 649 TQ apart with frames of 64 symbols of 10 TQ, checked and
  // waiting, then frames of 128 symbols
  task automatic ofdma_recheck_case();
    calendar_bank_t entries;
    cfg_t           cfg_before;
    int unsigned    start_flips;
    int unsigned    start_refusals;
    int unsigned    waited;

    cfg_before = ofdma_cfg;
    ofdma_cfg.cycle_period        = 24'(30_000 * 256);
    ofdma_cfg.ofdma_symbol_tq     = 16'd10;
    ofdma_cfg.ofdma_frame_symbols = 8'd64;
    entries = '0;
    entries[0] = reservation(0, 1000, 64);
    entries[1] = reservation(1, 1649, 64);
    if (ofdma_violation(entries) != "") begin
      fail("OFDMA re-check case built wrongly");
    end
    while (!ofdma_init_done) begin
      @(posedge clk);
    end
    for (int index = 0; index < CAL_ENTRIES; index++) begin
      ofdma_calendar_write(index, entries[index]);
    end
    if (ofdma_cal_banks[!ofdma_active_bank] != entries || ofdma_active_cal_count != 0) begin
      fail("OFDMA tables do not hold the case's calendars");
    end

    start_flips    = ofdma_bank_flips;
    start_refusals = ofdma_refusals;
    boundaries_on  = 1'b0;
    ofdma_swap_request <= 1'b1;
    @(posedge clk);
    ofdma_swap_request <= 1'b0;
    wait_cycles(3000);
    if (!ofdma_swap_pending || ofdma_refusals != start_refusals) begin
      fail("OFDMA swap no longer waits for its boundary");
    end

    ofdma_cfg.ofdma_frame_symbols = 8'd128;
    if (ofdma_violation(entries) != "groups too close") begin
      fail("frames of 128 symbols leave the case's groups far enough apart");
    end
    ofdma_active_request <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!ofdma_active_done && waited < 4 * ACTIVE_CHECK_BOUND) begin
      @(posedge clk);
      waited++;
    end
    if (!ofdma_active_done || !ofdma_active_pass) begin
      fail("OFDMA active check on the empty calendar did not pass");
    end
    ofdma_active_request <= 1'b0;

    boundaries_on = 1'b1;
    waited = 0;
    while (ofdma_swap_pending && waited < SWAP_BOUND) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(BOUNDARY_PERIOD);
    if (ofdma_refusals != start_refusals + 1 || ofdma_bank_flips != start_flips ||
        ofdma_active_cal_count != 0) begin
      fail($sformatf("OFDMA swap waiting for its boundary: %0d refusals and %0d bank flips after frames of 128 symbols, expected one refusal",
                     ofdma_refusals - start_refusals, ofdma_bank_flips - start_flips));
    end
    if (ofdma_swap_pending) begin
      fail("OFDMA SWAP_PENDING never cleared");
    end
    $display("OFDMA re-check, frames from 64 to 128 symbols while waiting: %0d refused, %0d swapped",
             ofdma_refusals - start_refusals, ofdma_bank_flips - start_flips);
    ofdma_cfg = cfg_before;
  endtask

  initial begin
    int seed_argument;
    rng_state = SEED;
    if ($value$plusargs("seed=%d", seed_argument)) begin
      rng_state = SEED ^ (seed_argument * 32'h9E37_79B9);
      if (rng_state == 0) rng_state = SEED;
    end
    rst_n                   = 1'b0;
    cfg                     = '0;
    cfg.min_grant_bytes     = MIN_GRANT;
    cfg.watchdog_timeout_tq = WATCHDOG_TQ;
    cfg.cycle_period        = CYCLE_PERIOD_RESET;
    cfg.laser_on_tq         = 8'd32;
    cfg.laser_off_tq        = 8'd32;
    cfg.sync_tq             = 8'd32;
    cfg.guard_tq            = 8'd8;
    cfg.coding_mult         = 18'h0_0D33;
    cfg.release_periods     = 9'd3;
    cal_lookup_llid         = '0;
    ofdma_run               = 1'b0;
    ofdma_bank              = '0;
    ofdma_cfg               = '0;
    ofdma_cfg.cycle_period  = CYCLE_PERIOD_RESET;
    ofdma_cfg.guard_tq      = 8'd8;
    ofdma_cfg.coding_mult   = 18'h0_0D33;
    ofdma_cfg.min_grant_bytes = MIN_GRANT;
    ofdma_cfg.ofdma_symbol_tq = 16'd20;
    ofdma_cfg.ofdma_frame_symbols = 8'd10;
    ofdma_cfg.ofdma_block_recip = 16'd328;
    dba_counts_nonzero      = 0;
    lookup_counts_nonzero   = 0;
    hand_over_waits         = 0;
    table_req_valid         = 1'b0;
    table_select            = TABLE_SLA;
    table_index             = '0;
    table_write             = 1'b0;
    table_wdata             = '0;
    swap_request            = 1'b0;
    active_check_request    = 1'b0;
    dba_req                 = 1'b0;
    dba_llid                = '0;
    cycle_boundary          = 1'b0;
    swaps_done              = 0;
    swaps_refused           = 0;
    lookups_checked         = 0;

    // A request in the first cycle after reset waits for the reset walk
    wait_cycles(3);
    rst_n <= 1'b1;
    active_check_request <= 1'b1;
    start_access(TABLE_SLA, 3, 1'b0, '0);
    if (!init_done) begin
      fail("software access accepted during the reset walk");
    end
    finish_access();
    active_check(1'b1);
    lookups_on = 1'b1;

    // Whole shadow loaded, read back and swapped in, then the refresh read back
    fill_shadow(ENTRIES);
    check_shadow_reads(40);
    swap_and_wait(1'b1);
    check_shadow_reads(40);

    refusals();
    limit_during_check();
    access_during_swap();
    merged_swaps();
    active_checks();
    checks_side_by_side();

    ofdma_calendars();
    calendar_access();
    calendar_refusals();
    calendar_running();
    recheck_cases();
    ofdma_recheck_case();

    // Look-ups and both walks over a calendar with repeated LLIDs
    write_calendar(packed_calendar(20));
    swap_and_wait(1'b1);
    wait_cycles(2000);
    active_check(1'b1);
    lookups_on = 1'b0;
    wait_cycles(10);

    if (dba_counts_nonzero < 100 || lookup_counts_nonzero < 100) begin
      fail($sformatf("only %0d DBA and %0d registration counts were nonzero", dba_counts_nonzero,
                     lookup_counts_nonzero));
    end
    if (ofdma_cases != 10) begin
      fail($sformatf("%0d of 10 OFDMA calendar cases ran", ofdma_cases));
    end
    if (hand_over_waits < 1000) begin
      fail($sformatf("the old calendar was held for only %0d cycles in all", hand_over_waits));
    end

    if (lookups_checked < 1000) begin
      fail($sformatf("only %0d look-ups checked", lookups_checked));
    end
    if (errors == 0) begin
      $display("PASS %s (%0d swaps, %0d refusals, %0d look-ups, %0d cycles on the old calendar)",
               NAME, swaps_done, swaps_refused, lookups_checked, hand_over_waits);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1, "config_tables mismatch");
    end
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $display("FAIL %s: watchdog expired", NAME);
    $fatal(1, "watchdog");
  end

endmodule
