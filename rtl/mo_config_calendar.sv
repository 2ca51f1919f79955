// Calendar banks of the configuration tables, held in flops.
// Software writes and reads the shadow bank, the refresh copies the active
// bank over the shadow bank in one cycle, and two check walks run over the
// shadow bank (swap) and the active bank (enable). The DBA and registration
// count the entries of one LLID in the active bank.
module mo_config_calendar
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  cfg_t                              cfg_i,
  input  logic                              active_i,
  // software access to the shadow bank
  input  logic                              write_i,
  input  logic            [CAL_INDEX_W-1:0] index_i,
  input  calendar_entry_t                   write_entry_i,
  output calendar_entry_t                   read_entry_o,
  // refresh of the shadow bank from the active bank
  input  logic                              copy_i,
  // swap checks on the shadow bank
  input  logic                              swap_check_run_i,
  output logic                              swap_check_done_o,
  output logic                              swap_check_pass_o,
  // checks on the active bank for the enable
  input  logic                              active_check_run_i,
  input  logic                              active_check_restart_i,
  output logic                              active_check_done_o,
  output logic                              active_check_pass_o,
  // banks for the timeline, with the block starts their last check found
  output calendar_bank_t  [            1:0] banks_o,
  output cal_count_t      [            1:0] counts_o,
  output cal_starts_t     [            1:0] block_starts_o,
  // DBA count, with the latency and bank of the table look-up
  input  logic                              dba_req_i,
  input  llid_t                             dba_llid_i,
  output cal_count_t                        dba_count_o,
  // registration count, the cycle after the LLID
  input  llid_t                             lookup_llid_i,
  output cal_count_t                        lookup_count_o
);

  `include "mo_assert.svh"

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = CAL_ENTRIES / GROUPS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_SIZE + 1);

  `MO_STATIC_ASSERT(TABLE_READ_LATENCY == 4 && GROUPS * GROUP_SIZE == CAL_ENTRIES,
                    "mo_config_calendar: look-up latency or grouping changed")

  typedef logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_counts_t;

  calendar_bank_t [  NUM_BANKS-1:0] bank_q;
  cal_count_t     [  NUM_BANKS-1:0] count_q;
  logic                             shadow;

  logic           [            3:1] dba_valid_q;
  logic           [CAL_ENTRIES-1:0] dba_match_q;
  group_counts_t                    dba_groups_q;
  cal_count_t                       dba_sum_q;
  cal_count_t                       dba_count_q;
  cal_count_t                       lookup_count_q;

  assign shadow = !active_i;

  function automatic logic [CAL_ENTRIES-1:0] llid_matches(calendar_bank_t bank, llid_t llid);
    logic [CAL_ENTRIES-1:0] result;
    for (int unsigned index = 0; index < CAL_ENTRIES; index++) begin
      result[index] = bank[index].valid && bank[index].llid == llid;
    end
    return result;
  endfunction

  function automatic group_counts_t group_counts(logic [CAL_ENTRIES-1:0] flags);
    group_counts_t result;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      result[group] = '0;
      for (int unsigned member = 0; member < GROUP_SIZE; member++) begin
        result[group] = result[group] + GROUP_COUNT_W'(flags[group*GROUP_SIZE+member]);
      end
    end
    return result;
  endfunction

  function automatic cal_count_t group_sum(group_counts_t counts);
    cal_count_t result;
    result = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      result = result + cal_count_t'(counts[group]);
    end
    return result;
  endfunction

  function automatic cal_count_t valid_count(calendar_bank_t bank);
    logic [CAL_ENTRIES-1:0] flags;
    for (int unsigned index = 0; index < CAL_ENTRIES; index++) begin
      flags[index] = bank[index].valid;
    end
    return group_sum(group_counts(flags));
  endfunction

  // Banks
  // The copy and software writes both go to the shadow bank and never meet,
  // because software waits while a swap is pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (copy_i) begin
      bank_q[shadow] <= bank_q[active_i];
    end else if (write_i) begin
      bank_q[shadow][index_i] <= write_entry_i;
    end
  end

  // A count follows its bank one cycle later. The swap check walk takes far
  // longer, so a bank is never swapped in before its count settles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        count_q[bank] <= valid_count(bank_q[bank]);
      end
    end
  end

  assign read_entry_o = bank_q[shadow][index_i];
  assign banks_o      = bank_q;
  assign counts_o     = count_q;

  // Block starts
  // A bank is checked before every swap that makes it active, with the limits
  // of the swap's boundary cycle, and again at every enable. Software writes
  // only the shadow bank and the limits are locked while the scheduler runs,
  // so the starts of the active bank always belong to its entries and to the
  // limits in force. The placement walker takes them when it takes the bank.
  cal_starts_t [NUM_BANKS-1:0] block_starts_q;
  cal_starts_t                 swap_check_starts;
  cal_starts_t                 active_check_starts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_starts_q <= '1;
    end else if (copy_i) begin
      block_starts_q[shadow] <= block_starts_q[active_i];
    end else begin
      if (swap_check_done_o && swap_check_pass_o) begin
        block_starts_q[shadow] <= swap_check_starts;
      end
      if (active_check_done_o && active_check_pass_o) begin
        block_starts_q[active_i] <= active_check_starts;
      end
    end
  end

  assign block_starts_o = block_starts_q;

  // Last reservation of the active bank, which the swap check compares with
  // the shadow bank's first across the hand-over
  calendar_entry_t active_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_last_q <= '0;
    end else if (count_q[active_i] == '0) begin
      active_last_q <= '0;
    end else begin
      active_last_q <= bank_q[active_i][CAL_INDEX_W'(count_q[active_i]-1'b1)];
    end
  end

  // Check walks
  mo_config_calendar_check #(
    .VARIANT(VARIANT)
  ) u_swap_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .run_i         (swap_check_run_i),
    .restart_i     (1'b0),
    .cfg_i         (cfg_i),
    .count_rule_i  (cfg_i.sched_enable),
    .bank_i        (bank_q[shadow]),
    .prior_i       (active_last_q),
    .done_o        (swap_check_done_o),
    .pass_o        (swap_check_pass_o),
    .block_starts_o(swap_check_starts)
  );

  // The enable applies the reservation-count rule itself, with the release
  // periods it has just computed
  mo_config_calendar_check #(
    .VARIANT(VARIANT)
  ) u_active_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .run_i         (active_check_run_i),
    .restart_i     (active_check_restart_i),
    .cfg_i         (cfg_i),
    .count_rule_i  (1'b0),
    .bank_i        (bank_q[active_i]),
    .prior_i       ('0),
    .done_o        (active_check_done_o),
    .pass_o        (active_check_pass_o),
    .block_starts_o(active_check_starts)
  );

  // DBA count: match, group counts, sum, output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dba_valid_q <= '0;
    end else begin
      dba_valid_q <= {dba_valid_q[2:1], dba_req_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (dba_req_i) begin
      dba_match_q <= llid_matches(bank_q[active_i], dba_llid_i);
    end
    if (dba_valid_q[1]) begin
      dba_groups_q <= group_counts(dba_match_q);
    end
    if (dba_valid_q[2]) begin
      dba_sum_q <= group_sum(dba_groups_q);
    end
    if (dba_valid_q[3]) begin
      dba_count_q <= dba_sum_q;
    end
  end

  assign dba_count_o = dba_count_q;

  // Registration count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_count_q <= '0;
    end else begin
      lookup_count_q <= group_sum(group_counts(llid_matches(bank_q[active_i], lookup_llid_i)));
    end
  end

  assign lookup_count_o = lookup_count_q;

  // Assertions
  `MO_ASSERT(copy_or_write_a, !(copy_i && write_i))
  `MO_ASSERT(counts_in_range_a,
             count_q[0] <= cal_count_t'(CAL_ENTRIES) && count_q[1] <= cal_count_t'(CAL_ENTRIES))
  `MO_ASSERT_KNOWN(dba_llid_known_a, dba_llid_i, dba_req_i)
  `MO_ASSERT_KNOWN(lookup_llid_known_a, lookup_llid_i)

  `MO_COVER(copy_c, copy_i)
  `MO_COVER(dba_count_nonzero_c, dba_valid_q[3] && dba_sum_q != '0)

endmodule
