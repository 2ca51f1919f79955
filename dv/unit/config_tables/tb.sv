// Unit test of mo_config_tables: swap checks, swap and refresh, software access
// during a swap, merged swaps and the active-bank checks for the enable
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
  sla_entry_t  sla_bank     [2][ENTRIES];
  llid_entry_t llid_bank    [2][ENTRIES];
  bit          model_active;

  typedef enum {
    MODEL_IDLE,
    MODEL_CHECKING,
    MODEL_REFRESH
  } model_swap_e;

  model_swap_e model_swap;
  bit          swap_again;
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

  function automatic bit bank_passes(bit bank);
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
    end
    model_active      = 1'b0;
    model_swap        = MODEL_IDLE;
    swap_again        = 1'b0;
    access_busy       = 1'b0;
    active_check_seen = 1'b0;
    lookups.delete();
  endfunction

  // Swap outcome, from the model banks and the limits now in force
  function automatic void swap_outcome(bit refused);
    bit expected_pass;
    if (model_swap == MODEL_REFRESH && swap_again) begin
      model_swap = MODEL_CHECKING;
      swap_again = 1'b0;
    end
    if (model_swap != MODEL_CHECKING) begin
      fail(refused ? "swap refused with none pending" : "banks swapped with no swap pending");
      return;
    end
    if (cycle - swap_started < ENTRIES) begin
      fail("swap decided before its check could have read every entry");
    end
    expected_pass = bank_passes(!model_active);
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
    swaps_done++;
    model_active = !model_active;
    for (int index = 0; index < ENTRIES; index++) begin
      sla_bank[!model_active][index]  = sla_bank[model_active][index];
      llid_bank[!model_active][index] = llid_bank[model_active][index];
    end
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
        lookups.push_back(lookup);
      end
      if (lookups.size() > 0 && lookups[0].due == cycle) begin
        lookup_t lookup;
        lookup = lookups.pop_front();
        lookups_checked++;
        if (dba_sla != lookup.sla || dba_llid_entry != lookup.entry) begin
          fail($sformatf("look-up of LLID %0d returned the wrong entries", lookup.llid));
        end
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
      if (model_swap == MODEL_REFRESH && !swap_again && !swap_pending) begin
        model_swap = MODEL_IDLE;
      end
      if ((model_swap == MODEL_IDLE) == swap_pending) begin
        fail($sformatf(
             "SWAP_PENDING is %0b with the model swap in state %s", swap_pending, model_swap.name()
             ));
      end

      // New swap requests, merged while one is pending
      if (swap_request) begin
        case (model_swap)
          MODEL_IDLE: begin
            model_swap   = MODEL_CHECKING;
            swap_started = cycle;
          end
          MODEL_REFRESH: begin
            if (!swap_again) begin
              swap_started = cycle;
            end
            swap_again = 1'b1;
          end
          default: ;
        endcase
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

  // Look-ups at the DBA's highest rate, one every two cycles
  always @(posedge clk) begin
    dba_req  <= lookups_on && rst_n && init_done && !dba_req && chance(lookup_percent);
    dba_llid <= llid_t'(rand32());
  end

  always @(posedge clk) begin
    boundary_count <= (boundary_count + 1 >= BOUNDARY_PERIOD) ? 0 : boundary_count + 1;
    cycle_boundary <= boundary_count + 1 >= BOUNDARY_PERIOD;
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
    if (bank_passes(!model_active) != expect_pass) begin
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

  // Second commands merged while checking or waiting, and one taken after a refresh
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

    // During the refresh: a second swap, with its own check, after it
    start_done = swaps_done;
    request_swap();
    while (swaps_done == start_done) begin
      @(posedge clk);
    end
    request_swap();
    wait_swap_idle();
    if (swaps_done != start_done + 2) begin
      fail("swap commanded during a refresh was lost");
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

    // Calendar accesses end at once and read zero
    access (TABLE_CALENDAR, 1, 1'b0, '0);
    lookups_on = 1'b0;
    wait_cycles(10);

    if (lookups_checked < 1000) begin
      fail($sformatf("only %0d look-ups checked", lookups_checked));
    end
    if (errors == 0) begin
      $display("PASS %s (%0d swaps, %0d refusals, %0d look-ups)", NAME, swaps_done, swaps_refused,
               lookups_checked);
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
