// Unit test of mo_burst_monitor
module tb_burst_monitor;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned NUM_LLIDS = MAX_LLIDS;
  localparam int unsigned TB_LLIDS = 8;
  localparam int unsigned LIST_DEPTH = 256;
  localparam int unsigned NUM_LISTS = 2;
  localparam int MAIN = 0;
  localparam int RESERVATION = 1;
  localparam int unsigned RX_LATENCY = PCS_RX_LATENCY_CYCLES;
  localparam int unsigned NUM_SEEDS = 4;
  localparam longint WATCHDOG_CYCLES = 4000000;
  // Completions the monitor holds while the DBA is not ready, and the slots
  localparam int unsigned HELD_COMPLETIONS = 8;
  localparam int unsigned TB_SLOTS = 4;
  localparam longint unsigned SEEDS[NUM_SEEDS] = '{
      64'h0123_4567_89AB_CDEF,
      64'h5A5A_0F0F_C3C3_9696,
      64'h1111_2222_3333_4444,
      64'hDEAD_BEEF_0BAD_F00D
  };
  // The second start crosses the 2^32 TQ wrap and the third a 2^24 TQ boundary
  localparam tq_t START_TQ[NUM_SEEDS] = '{
      32'h0000_0400,
      32'hFFFF_FB00,
      32'h00FF_FD00,
      32'h1234_5678
  };

  string name = "burst_monitor";

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT ports
  time_t                             now;
  cfg_t                              cfg;
  logic                              us_burst_start;
  logic                              us_burst_end;
  logic                              frame_valid;
  rx_frame_t                         frame;
  logic                              expect_valid;
  logic                              expect_ready;
  expect_t                           expect_entry;
  exp_index_t                        expect_index;
  logic                              cancel_valid;
  cancel_t                           cancel;
  logic                              cancel_refused;
  logic              [NUM_LLIDS-1:0] active;
  epoch_t            [NUM_LLIDS-1:0] epoch;
  logic                              completion_valid;
  logic                              completion_ready;
  completion_t                       completion;
  logic                              disc_result_valid;
  discovery_result_t                 disc_result;
  logic                              brx_reset;
  logic                              stat_valid;
  stat_event_t                       stat;
  logic                              rogue_burst;
  logic                              stale_burst;
  logic                              missing_burst;
  logic                              early_late_burst;
  logic                              damaged_fixed;

  mo_burst_monitor #(
      .NUM_LLIDS(NUM_LLIDS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (now),
      .cfg_i              (cfg),
      .us_burst_start_i   (us_burst_start),
      .us_burst_end_i     (us_burst_end),
      .frame_valid_i      (frame_valid),
      .frame_i            (frame),
      .expect_valid_i     (expect_valid),
      .expect_ready_o     (expect_ready),
      .expect_i           (expect_entry),
      .expect_index_o     (expect_index),
      .cancel_valid_i     (cancel_valid),
      .cancel_i           (cancel),
      .cancel_refused_o   (cancel_refused),
      .active_i           (active),
      .epoch_i            (epoch),
      .completion_valid_o (completion_valid),
      .completion_ready_i (completion_ready),
      .completion_o       (completion),
      .verdict_valid_i    (1'b0),
      .verdict_i          ('0),
      .disc_result_valid_o(disc_result_valid),
      .disc_result_o      (disc_result),
      .brx_reset_o        (brx_reset),
      .stat_valid_o       (stat_valid),
      .stat_o             (stat),
      .rogue_burst_o      (rogue_burst),
      .stale_burst_o      (stale_burst),
      .missing_burst_o    (missing_burst),
      .early_late_burst_o (early_late_burst),
      .damaged_fixed_o    (damaged_fixed)
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Random numbers, xorshift so every simulator draws the same sequence
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand32() % 100 < percent;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Time base model: now is start_tq at the start cycle of each seed
  longint cycle;
  longint start_cycle;
  tq_t    start_tq;

  function automatic time_t time_at(longint at);
    time_t value;
    value.tq = start_tq + tq_t'((at - start_cycle) / 5);
    value.phase = phase_t'((at - start_cycle) % 5);
    return value;
  endfunction

  // Windows in cycles, as programmed
  int tolerance;
  int early_window;
  int late_window;
  int lead;

  // The schedule
  typedef enum int {
    OUT_ON_TIME,
    OUT_EARLY,
    OUT_LATE,
    OUT_MISSING
  } outcome_e;

  typedef struct {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tag_t        tag;
    longint      port_arrival;
    int          length_tq;
    longint      push_at;
    bit          cancelled;
    bit          drop;
    outcome_e    outcome;
    bit          pushed;
    exp_index_t  index;
    // Race cases: a cancel that may meet the entry's result, and the entry a
    // move would make, pushed only if the cancel was taken
    bit          race;
    longint      race_cancel_at;
    bit          race_drop;
    bit          expect_refused;
    bit          refused;
    int          moved_from;
    // The timeline writes an entry only once its epoch exists
    longint      epoch_ready_at;
  } entry_t;

  typedef struct {
    llid_t         llid;
    bit            stat;
    stat_counter_e counter;
    bit            missing;
    bit            early_late;
    bit            stale;
    bit            damaged;
  } record_t;

  typedef struct {
    bit     collision;
    bit     any_burst;
    longint earliest;
    longint latest;
  } window_result_t;

  typedef enum int {
    MIX_GOOD,
    MIX_BAD,
    MIX_NONE,
    MIX_GOOD_BAD,
    MIX_BAD_GOOD
  } mix_e;

  // The schedule and what it must produce
  entry_t         entries              [       $];
  int             next_push;
  bit             start_at             [longint];
  bit             end_at               [longint];
  bit             frame_good_at        [longint];
  int             cancel_at            [longint];
  int             epoch_change_at      [longint];
  bit             brx_at               [longint];
  bit             rogue_at             [longint];
  bit             damaged_at           [longint];
  completion_t    completions          [NUM_LISTS][$];
  record_t        records              [NUM_LISTS][$];
  window_result_t window_results       [       $];

  // Generation state
  longint         cursor;
  longint         busy_until;
  longint         last_burst_finish;
  int unsigned    tight_percent;
  mix_e           window_mix;
  longint         last_event;
  epoch_t         llid_epoch           [TB_LLIDS];
  int             stale_credit         [TB_LLIDS];
  longint         last_arrival         [TB_LLIDS];
  longint         epoch_changed_at     [TB_LLIDS];
  longint         window_free_at;

  // Runtime state
  int             pushes               [NUM_LISTS];
  int             retires              [NUM_LISTS];
  int             retired_last;
  int             held_position;
  bit             exact_ready;
  bit             pushed_last          [NUM_LISTS];
  int             stall_left;
  bit             held_mode;
  bit             held_may_cancel;
  longint         hold_from;
  longint         hold_until;
  int             pending_cancels      [       $];
  tag_t           next_tag             [TB_LLIDS];
  int             race_cancel_at       [longint];
  int             answer_position;
  longint         answer_at;

  // What the run covered
  int             count_on_time;
  int             count_early;
  int             count_late;
  int             count_missing;
  int             count_rogue;
  int             count_stale;
  int             count_cancel_silent;
  int             count_cancel_dropped;
  int             count_windows;
  int             count_collisions;
  int             count_damaged;
  int             count_completions;
  int             count_brx;
  int             count_resets;
  int             count_dropped_stats;
  int             count_held;
  int             count_race_taken;
  int             count_fixed_damaged;
  int             count_overlaps;
  int             count_stale_overlaps;
  int             count_stale_window_damage;
  int             count_both_heads;
  int             count_epoch_held;
  int             count_full_lists;
  bit             both_full;
  bit             completion_always_ready;
  int             read_watch_position;
  int             read_cancel_position;
  bit             no_retirement_at     [longint];
  int             count_race_refused;
  int             count_cancel_ram;
  int             count_cancel_read_ahead;
  int             count_retire_waits;
  int             count_main_waits;
  int             count_overlap_after_bad;
  int             count_clear_waits;

  function automatic void clear_schedule();
    entries.delete();
    start_at.delete();
    end_at.delete();
    frame_good_at.delete();
    cancel_at.delete();
    epoch_change_at.delete();
    brx_at.delete();
    rogue_at.delete();
    damaged_at.delete();
    no_retirement_at.delete();
    foreach (completions[l]) completions[l].delete();
    foreach (records[l]) records[l].delete();
    window_results.delete();
    pending_cancels.delete();
    race_cancel_at.delete();
    answer_at = -1;
    next_push = 0;
    held_position = -1;
  endfunction

  // A burst with its frame results, which arrive before the next burst starts
  function automatic void add_burst(longint start, mix_e mix, output bit any_good,
                                    output bit any_bad, output longint first_bad);
    longint finish;
    longint first;
    longint second;
    finish = start + rand_range(2, 8);
    last_burst_finish = finish;
    start_at[start] = 1'b1;
    end_at[finish] = 1'b1;
    first = start + rand_range(1, int'(finish - start) + 1);
    second = first + rand_range(1, int'(finish + 3 - first));
    any_good = mix inside {MIX_GOOD, MIX_GOOD_BAD, MIX_BAD_GOOD};
    any_bad = mix inside {MIX_BAD, MIX_GOOD_BAD, MIX_BAD_GOOD};
    first_bad = 0;
    case (mix)
      MIX_GOOD: frame_good_at[first] = 1'b1;
      MIX_BAD: begin
        frame_good_at[first] = 1'b0;
        first_bad = first;
      end
      MIX_GOOD_BAD: begin
        frame_good_at[first] = 1'b1;
        frame_good_at[second] = 1'b0;
        first_bad = second;
      end
      MIX_BAD_GOOD: begin
        frame_good_at[first] = 1'b0;
        frame_good_at[second] = 1'b1;
        first_bad = first;
      end
      default:  ;
    endcase
    // Now and then the next burst starts in the cycle of this one's last frame
    if (chance(tight_percent)) begin
      busy_until = max2(
          finish, mix inside {MIX_GOOD, MIX_BAD} ? first : (mix == MIX_NONE ? finish : second)) - 1;
    end else begin
      busy_until = finish + 6;
    end
    last_event = max2(last_event, finish + 6);
  endfunction

  function automatic mix_e random_mix();
    int unsigned pick;
    if (window_mix == MIX_GOOD) return MIX_GOOD;
    pick = rand32() % 100;
    if (pick < 50) return MIX_GOOD;
    if (pick < 65) return MIX_BAD;
    if (pick < 78) return MIX_NONE;
    if (pick < 90) return MIX_GOOD_BAD;
    return MIX_BAD_GOOD;
  endfunction

  function automatic void add_rogue(longint start);
    bit any_good;
    bit any_bad;
    longint first_bad;
    add_burst(start, random_mix(), any_good, any_bad, first_bad);
    rogue_at[start+1] = 1'b1;
    count_rogue++;
  endfunction

  function automatic int start_offset(outcome_e outcome);
    case (outcome)
      OUT_EARLY: begin
        case (rand32() % 3)
          0: return -early_window;
          1: return -tolerance - 1;
          default: return rand_range(-early_window, -tolerance - 1);
        endcase
      end
      OUT_LATE: begin
        case (rand32() % 3)
          0: return tolerance + 1;
          1: return late_window;
          default: return rand_range(tolerance + 1, late_window);
        endcase
      end
      default: begin
        case (rand32() % 4)
          0: return -tolerance;
          1: return tolerance;
          2: return 0;
          default: return rand_range(-tolerance, tolerance);
        endcase
      end
    endcase
  endfunction

  function automatic outcome_e random_outcome();
    int unsigned pick;
    pick = rand32() % 100;
    if (pick < 35) return OUT_ON_TIME;
    if (pick < 55) return OUT_EARLY;
    if (pick < 75) return OUT_LATE;
    return OUT_MISSING;
  endfunction

  function automatic int list_of(grant_kind_e kind);
    return (kind == GRANT_FIXED) ? RESERVATION : MAIN;
  endfunction

  // Entries leave each list in order with these completions, statistics and
  // events. A fixed entry that is early, late or missing also raises the
  // damaged-fixed event with its statistics.
  function automatic void expect_entry_results(entry_t entry);
    completion_t done;
    record_t record;
    bit stale;
    int list;
    list = list_of(entry.kind);
    done.kind = entry.kind;
    done.llid = entry.llid;
    done.epoch = entry.epoch;
    done.tag = entry.tag;
    record = '{
        llid: entry.llid,
        stat: 1'b0,
        counter: STAT_BURSTS_OK,
        missing: 1'b0,
        early_late: 1'b0,
        stale: 1'b0,
        damaged: 1'b0
    };
    stale = entry.epoch != llid_epoch[entry.llid];
    take_tag(entry, entry.cancelled ? entry.drop : !stale);
    if (entry.cancelled) begin
      if (entry.drop) begin
        done.result = BURST_DROPPED;
        completions[list].push_back(done);
        count_cancel_dropped++;
        if (!stale) begin
          record.stat = 1'b1;
          record.counter = STAT_BURSTS_BAD;
          records[list].push_back(record);
          count_dropped_stats++;
        end
      end else begin
        count_cancel_silent++;
      end
      return;
    end
    brx_at[entry.port_arrival-lead] = 1'b1;
    if (stale) begin
      if (entry.outcome != OUT_MISSING) begin
        record.stale = 1'b1;
        records[list].push_back(record);
        count_stale++;
      end
      return;
    end
    case (entry.outcome)
      OUT_ON_TIME: begin
        done.result = BURST_ON_TIME;
        count_on_time++;
      end
      OUT_EARLY: begin
        done.result = BURST_EARLY;
        count_early++;
      end
      OUT_LATE: begin
        done.result = BURST_LATE;
        count_late++;
      end
      default: begin
        done.result = BURST_MISSING;
        count_missing++;
      end
    endcase
    completions[list].push_back(done);
    record.stat = 1'b1;
    record.counter = (entry.outcome == OUT_ON_TIME) ? STAT_BURSTS_OK : STAT_BURSTS_BAD;
    record.missing = entry.outcome == OUT_MISSING;
    record.early_late = entry.outcome inside {OUT_EARLY, OUT_LATE};
    record.damaged = entry.kind == GRANT_FIXED && entry.outcome != OUT_ON_TIME;
    if (record.damaged) count_fixed_damaged++;
    records[list].push_back(record);
  endfunction

  // The builder drops a GATE of an old epoch once the new epoch is visible,
  // so the monitor judges that entry stale when it retires
  function automatic void schedule_cancel(int position);
    entry_t entry;
    longint earliest;
    longint at;
    entry = entries[position];
    earliest = max2(entry.push_at, entry.epoch_ready_at) + 6;
    if (entry.kind != GRANT_DISCOVERY && entry.epoch != llid_epoch[entry.llid]) begin
      earliest = max2(earliest, epoch_changed_at[entry.llid] + 1);
    end
    at = rand_range(int'(earliest), int'(entry.port_arrival) - lead - 14);
    while (cancel_at.exists(at)) at++;
    cancel_at[at] = position;
  endfunction

  function automatic void set_push_time(ref entry_t entry, input longint earliest);
    longint latest;
    latest = entry.port_arrival - max2(lead, early_window) - 40;
    entry.push_at = entry.port_arrival - max2(lead, early_window) - rand_range(60, 400);
    if (entries.size() != 0) entry.push_at = max2(entry.push_at, entries[$].push_at + 2);
    entry.push_at = max2(entry.push_at, earliest);
    if (entry.push_at > latest) fail("schedule too dense for its pushes");
  endfunction

  function automatic entry_t new_entry(grant_kind_e kind, longint port_arrival);
    entry_t entry;
    entry.kind  = kind;
    entry.llid  = llid_t'(rand_range(0, TB_LLIDS - 1));
    entry.epoch = llid_epoch[entry.llid];
    if (stale_credit[entry.llid] > 0) begin
      stale_credit[entry.llid]--;
      // A grant issued before the deregistration
      if (chance(70)) entry.epoch = entry.epoch - 1'b1;
    end
    entry.tag = (kind inside {GRANT_DYNAMIC, GRANT_POLL}) ? next_tag[entry.llid] : tag_t'(rand32());
    entry.port_arrival = port_arrival;
    entry.length_tq = 0;
    entry.cancelled = 1'b0;
    entry.drop = 1'b0;
    entry.outcome = OUT_MISSING;
    entry.pushed = 1'b0;
    entry.race = 1'b0;
    entry.race_cancel_at = 0;
    entry.race_drop = 1'b0;
    entry.expect_refused = 1'b0;
    entry.refused = 1'b0;
    entry.moved_from = -1;
    last_arrival[entry.llid] = port_arrival;
    return entry;
  endfunction

  function automatic void push_entry(entry_t entry);
    entry.epoch_ready_at = 0;
    if (entry.kind != GRANT_DISCOVERY && int'(entry.llid) < int'(TB_LLIDS) &&
        entry.epoch == llid_epoch[entry.llid]) begin
      entry.epoch_ready_at = epoch_changed_at[entry.llid] + 1;
    end
    entries.push_back(entry);
  endfunction

  // The DBA gives each dynamic or poll grant of an LLID the next tag. An entry
  // that gives no completion leaves its tag to the next one, as a moved grant
  // keeps it.
  function automatic void take_tag(entry_t entry, bit completes);
    if (completes && entry.kind inside {GRANT_DYNAMIC, GRANT_POLL}) begin
      next_tag[entry.llid] = entry.tag + 1'b1;
    end
  endfunction

  // Leaves room for the cancel of an old-epoch entry after the change
  function automatic void make_room_for_cancel(ref entry_t entry);
    if (entry.cancelled && entry.epoch != llid_epoch[entry.llid]) begin
      entry.port_arrival = max2(entry.port_arrival, epoch_changed_at[entry.llid] + lead + 40);
      last_arrival[entry.llid] = max2(last_arrival[entry.llid], entry.port_arrival);
    end
  endfunction

  function automatic grant_kind_e random_main_kind();
    case (rand32() % 3)
      0: return GRANT_DYNAMIC;
      1: return GRANT_POLL;
      default: return GRANT_REG_ACK;
    endcase
  endfunction

  function automatic grant_kind_e random_kind();
    case (rand32() % 4)
      0: return GRANT_DYNAMIC;
      1: return GRANT_POLL;
      2: return GRANT_FIXED;
      default: return GRANT_REG_ACK;
    endcase
  endfunction

  // An entry outside discovery windows, maybe with rogue bursts at its edges
  function automatic void add_normal(longint earliest_push);
    entry_t entry;
    bit has_burst;
    longint burst_start;
    bit any_good;
    bit any_bad;
    longint first_bad;
    entry =
        new_entry(random_kind(), max2(cursor, busy_until + 1) + early_window + rand_range(0, 30));
    entry.cancelled = chance(10);
    entry.drop = chance(50);
    // Every entry of a held segment needs a completion
    if (held_mode) begin
      entry.epoch = llid_epoch[entry.llid];
      entry.cancelled = held_may_cancel && chance(25);
      entry.drop = 1'b1;
    end
    make_room_for_cancel(entry);
    if (!entry.cancelled) entry.outcome = random_outcome();
    has_burst = 1'b0;
    if (!entry.cancelled && entry.outcome != OUT_MISSING) begin
      has_burst   = 1'b1;
      burst_start = entry.port_arrival + start_offset(entry.outcome);
    end else if (entry.cancelled && chance(50)) begin
      // Nothing is expected any more, so the burst is rogue
      has_burst   = 1'b1;
      burst_start = entry.port_arrival + rand_range(-early_window, late_window);
    end

    if (chance(15)) begin
      longint rogue_start;
      rogue_start = entry.port_arrival - early_window - 1 - rand_range(0, 2);
      if (rogue_start > busy_until && (!has_burst || rogue_start + 14 < burst_start)) begin
        add_rogue(rogue_start);
      end
    end
    if (has_burst) begin
      add_burst(burst_start, random_mix(), any_good, any_bad, first_bad);
      if (entry.cancelled) begin
        rogue_at[burst_start+1] = 1'b1;
        count_rogue++;
      end
    end
    if (chance(15)) begin
      longint rogue_start;
      rogue_start = entry.port_arrival + late_window + 1 + rand_range(0, 2);
      if (rogue_start > busy_until) add_rogue(rogue_start);
    end

    set_push_time(entry, earliest_push);
    push_entry(entry);
    if (entry.cancelled) schedule_cancel(entries.size() - 1);
    expect_entry_results(entry);
    cursor = max2(entry.port_arrival + late_window + 1, busy_until + 1) + rand_range(8, 80);
    last_event = max2(last_event, entry.port_arrival + late_window + 2);
  endfunction

  // A discovery window with fixed entries and discovery bursts inside it
  function automatic void add_window(longint earliest_push);
    entry_t window;
    longint open_at;
    longint close_at;
    longint inner;
    bit collision;
    bit any_burst;
    bit any_good;
    bit any_bad;
    longint first_bad;
    longint last_finish;
    int window_position;
    bit quiet;

    // Clean windows have good frames only and bursts packed tight, quiet ones
    // only reserved bursts
    quiet = chance(25);
    if (chance(40)) begin
      window_mix = MIX_GOOD;
      tight_percent = 60;
    end
    // Registration asks for the next window only once the last one has closed
    open_at = max2(max2(cursor, busy_until + 2), window_free_at + max2(lead, early_window) + 420) +
        rand_range(0, 10);
    window = new_entry(GRANT_DISCOVERY, open_at);
    window.llid = llid_t'(rand32());
    window.epoch = epoch_t'(rand32());
    window.length_tq = rand_range(60, 140);
    window.cancelled = chance(15);
    window.drop = chance(50);
    close_at = open_at + 5 * window.length_tq;
    set_push_time(window, max2(earliest_push, window_free_at + 2));
    push_entry(window);
    window_position = entries.size() - 1;
    if (window.cancelled) schedule_cancel(window_position);
    else brx_at[open_at-lead] = 1'b1;
    count_windows++;

    collision   = 1'b0;
    any_burst   = 1'b0;
    last_finish = open_at;

    // Just before the window opens nothing is expected
    if (!quiet && chance(30) && open_at - 1 > busy_until) begin
      add_rogue(open_at - 1);
    end else if (!quiet && chance(40) && open_at > busy_until) begin
      add_burst(open_at, random_mix(), any_good, any_bad, first_bad);
      if (window.cancelled) begin
        rogue_at[open_at+1] = 1'b1;
        count_rogue++;
      end else begin
        any_burst = 1'b1;
        collision |= any_bad || !any_good;
      end
      last_finish = last_burst_finish;
    end

    inner = max2(open_at, busy_until + 1);
    forever begin
      if (chance(50)) begin
        entry_t fixed;
        longint burst_start;
        bit has_burst;
        fixed =
            new_entry(GRANT_FIXED, max2(inner, busy_until + 1) + early_window + rand_range(0, 20));
        if (fixed.port_arrival + late_window + 40 >= close_at) break;
        fixed.cancelled = chance(10);
        fixed.drop = chance(50);
        make_room_for_cancel(fixed);
        if (fixed.port_arrival + late_window + 40 >= close_at) break;
        if (!fixed.cancelled) fixed.outcome = random_outcome();
        has_burst = 1'b0;
        if (!fixed.cancelled && fixed.outcome != OUT_MISSING) begin
          has_burst   = 1'b1;
          burst_start = fixed.port_arrival + start_offset(fixed.outcome);
        end else if (fixed.cancelled && chance(50)) begin
          has_burst   = 1'b1;
          burst_start = fixed.port_arrival + rand_range(-early_window, late_window);
        end
        if (has_burst) begin
          add_burst(burst_start, random_mix(), any_good, any_bad, first_bad);
          last_finish = last_burst_finish;
          if (fixed.cancelled && window.cancelled) begin
            rogue_at[burst_start+1] = 1'b1;
            count_rogue++;
          end else if (fixed.cancelled) begin
            any_burst = 1'b1;
            collision |= any_bad || !any_good;
          end else if (!window.cancelled) begin
            // A reserved burst inside the window: a bad frame damages it,
            // unless its entry is stale
            collision |= any_bad || !any_good;
            if (any_bad && fixed.epoch == llid_epoch[fixed.llid]) begin
              damaged_at[first_bad+2] = 1'b1;
              count_damaged++;
            end else if (any_bad) begin
              count_stale_window_damage++;
            end
          end
        end
        set_push_time(fixed, earliest_push);
        push_entry(fixed);
        if (fixed.cancelled) schedule_cancel(entries.size() - 1);
        expect_entry_results(fixed);
        inner = max2(fixed.port_arrival + late_window + 1, busy_until + 1) + rand_range(2, 30);
      end else if (inner + early_window + late_window + 60 >= close_at) begin
        break;
      end else if (!quiet) begin
        longint burst_start;
        burst_start = max2(inner, busy_until + 1) + (chance(50) ? 0 : rand_range(0, 15));
        if (burst_start + 20 >= close_at) break;
        add_burst(burst_start, random_mix(), any_good, any_bad, first_bad);
        last_finish = last_burst_finish;
        if (window.cancelled) begin
          rogue_at[burst_start+1] = 1'b1;
          count_rogue++;
        end else begin
          any_burst = 1'b1;
          collision |= any_bad || !any_good;
        end
        inner = busy_until + rand_range(1, 30);
      end
    end

    // Bursts on the closing edge
    if (!quiet && chance(30) && close_at - 1 > busy_until) begin
      add_burst(close_at - 1, random_mix(), any_good, any_bad, first_bad);
      last_finish = last_burst_finish;
      if (window.cancelled) begin
        rogue_at[close_at] = 1'b1;
        count_rogue++;
      end else begin
        any_burst = 1'b1;
        collision |= any_bad || !any_good;
      end
    end else if (chance(30) && close_at > busy_until) begin
      add_rogue(close_at);
    end

    if (window.cancelled) begin
      window_results.push_back('{collision: 1'b0, any_burst: 1'b0, earliest: window.push_at,
                               latest: open_at});
      window_free_at = open_at;
    end else begin
      // The result waits for the frames of a burst still open at the close
      window_results.push_back('{collision: collision, any_burst: any_burst,
                               earliest: close_at + 1,
                               latest: max2(close_at, last_finish + 3 + 9) + 3});
      if (collision) count_collisions++;
      window_free_at = window_results[$].latest;
    end
    cursor = max2(close_at, busy_until + 1) + rand_range(10, 60);
    last_event = max2(last_event, close_at + 40);
    window_mix = MIX_BAD;
    tight_percent = 20;
  endfunction

  // Deregistration of an LLID with no entry near the change
  function automatic void maybe_change_epoch();
    int llid;
    if (!chance(10)) return;
    llid = rand_range(0, TB_LLIDS - 1);
    for (int i = 0; i < int'(TB_LLIDS); i++) begin
      // Entries still waiting to retire are far enough behind
      if (last_arrival[llid] + late_window + 400 < cursor) begin
        epoch_change_at[cursor] = llid;
        epoch_changed_at[llid] = cursor;
        llid_epoch[llid] = llid_epoch[llid] + 1'b1;
        stale_credit[llid] = 3;
        // Entries of the new epoch wait for the change, so the next arrivals
        // leave room for their pushes
        cursor += max2(lead, early_window) + 60;
        return;
      end
      llid = (llid + 1) % TB_LLIDS;
    end
  endfunction

  function automatic void generate_segment(int count, longint first_push);
    int first;
    first  = entries.size();
    cursor = max2(cycle + 700, busy_until + 1);
    for (int i = 0; i < count; i++) begin
      maybe_change_epoch();
      if (chance(6)) add_window(first_push);
      else add_normal(first_push);
    end
    // The first push waits from the first possible cycle
    entries[first].push_at = first_push;
  endfunction

  // Completion ready stays low while the first HELD_COMPLETIONS entries retire
  // and the next TB_SLOTS land and strobe. The entry after them lands only
  // once ready is back, so it comes well after the hold.
  function automatic void generate_held(longint first_push);
    int first;
    first = entries.size();
    cursor = max2(cycle + 700, busy_until + 1);
    held_mode = 1'b1;
    for (int i = 0; i < int'(HELD_COMPLETIONS + TB_SLOTS) + 4; i++) begin
      held_may_cancel = i < int'(HELD_COMPLETIONS);
      add_normal(first_push);
      if (i == int'(HELD_COMPLETIONS + TB_SLOTS) - 1) begin
        hold_until = entries[$].port_arrival + late_window + 10;
        cursor = max2(cursor, hold_until + max2(lead, early_window) + 200);
      end
    end
    held_mode = 1'b0;
    entries[first].push_at = first_push;
    hold_from = cycle;
    count_held++;
  endfunction

  // 264 entries for each list, fixed and other kinds in turn, pushed as fast as
  // the lists take them and all missing. Both lists fill up together.
  function automatic void generate_full_list(longint first_push);
    cursor = max2(cycle + 1400, busy_until + 1);
    for (int i = 0; i < 2 * (int'(LIST_DEPTH) + 8); i++) begin
      entry_t entry;
      entry = new_entry(i % 2 == 0 ? GRANT_FIXED : random_main_kind(), cursor);
      entry.epoch = llid_epoch[entry.llid];
      entry.push_at = first_push;
      push_entry(entry);
      expect_entry_results(entry);
      cursor += early_window + late_window + rand_range(3, 12);
    end
    last_event = cursor + late_window + 2;
  endfunction

  function automatic outcome_e outcome_at(longint offset);
    if (offset < -tolerance) return OUT_EARLY;
    if (offset > tolerance) return OUT_LATE;
    return OUT_ON_TIME;
  endfunction

  function automatic bit in_window(longint start, longint arrival);
    return start >= arrival - early_window && start <= arrival + late_window;
  endfunction

  // A main entry and a fixed entry whose windows overlap, with one burst in
  // their union. When the start is in both windows, the head it is on time
  // for takes it, otherwise the earlier head, the fixed one on a tie. The
  // other entry goes missing.
  function automatic void add_both_heads(longint earliest_push);
    entry_t main_entry;
    entry_t fixed_entry;
    longint spread;
    longint first;
    longint last;
    longint start;
    bit main_in;
    bit fixed_in;
    bit take_fixed;
    bit any_good;
    bit any_bad;
    longint first_bad;

    spread = early_window + late_window;
    main_entry = new_entry(random_main_kind(),
                           max2(cursor, busy_until + 1) + early_window + spread + rand_range(0, 20));
    fixed_entry = new_entry(GRANT_FIXED, main_entry.port_arrival + rand_range(-spread, spread));
    main_entry.epoch = llid_epoch[main_entry.llid];
    fixed_entry.epoch = llid_epoch[fixed_entry.llid];
    first = (main_entry.port_arrival < fixed_entry.port_arrival) ? main_entry.port_arrival :
        fixed_entry.port_arrival;
    last = max2(main_entry.port_arrival, fixed_entry.port_arrival);
    start = rand_range(int'(first - early_window), int'(last + late_window));
    main_in = in_window(start, main_entry.port_arrival);
    fixed_in = in_window(start, fixed_entry.port_arrival);
    if (main_in && fixed_in) begin
      bit main_on_time;
      bit fixed_on_time;
      count_both_heads++;
      main_on_time = outcome_at(start - main_entry.port_arrival) == OUT_ON_TIME;
      fixed_on_time = outcome_at(start - fixed_entry.port_arrival) == OUT_ON_TIME;
      if (main_on_time != fixed_on_time) take_fixed = fixed_on_time;
      else take_fixed = fixed_entry.port_arrival <= main_entry.port_arrival;
    end else begin
      take_fixed = fixed_in;
    end
    main_entry.outcome = OUT_MISSING;
    fixed_entry.outcome = OUT_MISSING;
    if (take_fixed) fixed_entry.outcome = outcome_at(start - fixed_entry.port_arrival);
    else main_entry.outcome = outcome_at(start - main_entry.port_arrival);
    add_burst(start, random_mix(), any_good, any_bad, first_bad);

    set_push_time(main_entry, earliest_push);
    push_entry(main_entry);
    expect_entry_results(main_entry);
    set_push_time(fixed_entry, earliest_push);
    push_entry(fixed_entry);
    expect_entry_results(fixed_entry);
    cursor = max2(last + late_window + 1, busy_until + 1) + rand_range(8, 80);
    last_event = max2(last_event, last + late_window + 2);
  endfunction

  // A fixed burst on time and a second burst that starts before the first one
  // has ended. The second start is rogue and damages the fixed burst.
  function automatic void add_overlapped_fixed(longint earliest_push);
    entry_t fixed;
    longint start;
    longint second;
    longint finish;

    fixed = new_entry(GRANT_FIXED, max2(cursor, busy_until + 1) + early_window + rand_range(0, 20));
    fixed.epoch = llid_epoch[fixed.llid];
    fixed.outcome = OUT_ON_TIME;
    start = fixed.port_arrival + start_offset(OUT_ON_TIME);
    second = start + rand_range(1, 9);
    finish = second + rand_range(2, 8);
    start_at[start] = 1'b1;
    end_at[start+10] = 1'b1;
    start_at[second] = 1'b1;
    end_at[finish] = 1'b1;
    rogue_at[second+1] = 1'b1;
    damaged_at[second+2] = 1'b1;
    count_rogue++;
    count_overlaps++;
    busy_until = max2(start + 10, finish) + 6;
    last_event = max2(last_event, busy_until);

    set_push_time(fixed, earliest_push);
    push_entry(fixed);
    expect_entry_results(fixed);
    cursor = max2(fixed.port_arrival + late_window + 1, busy_until + 1) + rand_range(8, 80);
    last_event = max2(last_event, fixed.port_arrival + late_window + 2);
  endfunction

  // The same overlap on a fixed entry of an epoch that has moved on. The entry
  // is stale when it retires, so the burst in it is counted as stale and its
  // damage raises nothing.
  function automatic void add_overlapped_stale_fixed(longint earliest_push);
    entry_t fixed;
    longint start;
    longint second;
    longint finish;

    fixed = new_entry(GRANT_FIXED, max2(cursor, busy_until + 1) + early_window + rand_range(0, 20));
    fixed.epoch = llid_epoch[fixed.llid] - 1'b1;
    fixed.outcome = OUT_ON_TIME;
    start = fixed.port_arrival + start_offset(OUT_ON_TIME);
    second = start + rand_range(1, 9);
    finish = second + rand_range(2, 8);
    start_at[start] = 1'b1;
    end_at[start+10] = 1'b1;
    start_at[second] = 1'b1;
    end_at[finish] = 1'b1;
    rogue_at[second+1] = 1'b1;
    count_rogue++;
    count_stale_overlaps++;
    busy_until = max2(start + 10, finish) + 6;
    last_event = max2(last_event, busy_until);

    set_push_time(fixed, earliest_push);
    push_entry(fixed);
    expect_entry_results(fixed);
    cursor = max2(fixed.port_arrival + late_window + 1, busy_until + 1) + rand_range(8, 80);
    last_event = max2(last_event, fixed.port_arrival + late_window + 2);
  endfunction

  function automatic void generate_stale_overlaps(int count, longint first_push);
    int first;
    first  = entries.size();
    cursor = max2(cycle + 700, busy_until + 1);
    for (int i = 0; i < count; i++) begin
      if (i % 2 == 0) add_overlapped_stale_fixed(first_push);
      else add_overlapped_fixed(first_push);
    end
    entries[first].push_at = first_push;
  endfunction

  function automatic void generate_heads(int count, longint first_push);
    int first;
    first  = entries.size();
    cursor = max2(cycle + 700, busy_until + 1);
    for (int i = 0; i < count; i++) begin
      if (i % 4 == 3) add_overlapped_fixed(first_push);
      else add_both_heads(first_push);
    end
    entries[first].push_at = first_push;
  endfunction

  // Entries of an LLID's new epoch that are due for their push before the
  // epoch change has reached the monitor. They wait for it. Their drop cancels
  // are due a few cycles after the requested push, wait for the push too, and
  // retire the entries at once, in the new epoch. Pushed early, they would
  // retire in the old epoch and rightly be judged stale.
  function automatic void generate_epoch_hold(longint first_push);
    int llid;
    longint change;
    llid = rand_range(0, TB_LLIDS - 1);
    change = cycle + 200;
    epoch_change_at[change] = llid;
    epoch_changed_at[llid] = change;
    llid_epoch[llid] = llid_epoch[llid] + 1'b1;
    stale_credit[llid] = 0;
    cursor = max2(change + max2(lead, early_window) + 100, busy_until + 1);
    for (int i = 0; i < 4; i++) begin
      entry_t entry;
      longint at;
      entry = new_entry(i % 2 == 0 ? GRANT_FIXED : random_main_kind(),
                        cursor + early_window + rand_range(0, 30));
      entry.llid = llid_t'(llid);
      entry.epoch = llid_epoch[llid];
      // The tag new_entry drew belongs to the LLID it drew first
      if (entry.kind inside {GRANT_DYNAMIC, GRANT_POLL}) entry.tag = next_tag[llid];
      entry.cancelled = 1'b1;
      entry.drop = 1'b1;
      entry.push_at = first_push + 2 * i;
      last_arrival[llid] = entry.port_arrival;
      push_entry(entry);
      at = entry.push_at + 6;
      while (cancel_at.exists(at)) at++;
      cancel_at[at] = entries.size() - 1;
      expect_entry_results(entry);
      cursor = entry.port_arrival + late_window + rand_range(8, 40);
    end
    last_event = max2(last_event, cursor);
  endfunction

  // Cancels that meet the result of their entry. A late head can wait for the
  // builder's move register past its window, and a stray burst can match the
  // entry early. The cancel is refused when the expiry or the burst comes first
  // or in the same cycle, and then no moved entry may follow. A cancel one
  // cycle ahead is taken and the moved entry completes in its place.
  typedef enum int {
    RACE_AT_EXPIRY,
    RACE_AFTER_EXPIRY,
    RACE_AFTER_RETIRE,
    RACE_BEFORE_EXPIRY,
    RACE_AT_BURST,
    RACE_AFTER_BURST,
    RACE_BEFORE_BURST,
    RACE_DROP_AFTER_EXPIRY
  } race_e;
  localparam int unsigned NUM_RACES = 8;

  function automatic void add_race(race_e race);
    entry_t entry;
    entry_t moved;
    longint burst_start;
    longint expiry;
    bit any_good;
    bit any_bad;
    longint first_bad;
    bit refused;

    entry = new_entry(
        chance(
            50
        ) ? GRANT_DYNAMIC : GRANT_POLL,
        max2(
            cursor, busy_until + 1
        ) + max2(
            lead, early_window) + 120
    );
    entry.epoch = llid_epoch[entry.llid];
    entry.race = 1'b1;
    entry.race_drop = race == RACE_DROP_AFTER_EXPIRY;
    entry.push_at = max2(cycle + 10, entry.port_arrival - max2(lead, early_window) - 60);
    if (entries.size() != 0) entry.push_at = max2(entry.push_at, entries[$].push_at + 2);
    expiry = entry.port_arrival + late_window + 1;
    burst_start = 0;
    case (race)
      RACE_AT_EXPIRY, RACE_DROP_AFTER_EXPIRY: entry.race_cancel_at = expiry;
      RACE_AFTER_EXPIRY: entry.race_cancel_at = expiry + rand_range(1, 6);
      RACE_AFTER_RETIRE: entry.race_cancel_at = expiry + 80;
      RACE_BEFORE_EXPIRY: entry.race_cancel_at = expiry - 1;
      RACE_AT_BURST: begin
        burst_start = entry.port_arrival - early_window;
        entry.race_cancel_at = burst_start;
      end
      RACE_AFTER_BURST: begin
        burst_start = entry.port_arrival - rand_range(tolerance + 1, early_window);
        entry.race_cancel_at = burst_start + rand_range(1, 4);
      end
      default: begin
        burst_start = entry.port_arrival;
        entry.race_cancel_at = burst_start - 1;
      end
    endcase
    refused = race != RACE_BEFORE_EXPIRY && race != RACE_BEFORE_BURST;
    entry.expect_refused = refused;
    entry.outcome = (burst_start != 0) ? OUT_EARLY : OUT_MISSING;
    if (burst_start != 0) begin
      add_burst(burst_start, MIX_GOOD, any_good, any_bad, first_bad);
      // With the entry cancelled nothing else is expected there
      if (!refused) begin
        rogue_at[burst_start+1] = 1'b1;
        count_rogue++;
      end
    end
    push_entry(entry);
    race_cancel_at[entry.race_cancel_at] = entries.size() - 1;

    // A refused cancel leaves the entry's own result, and the strobe has gone
    // out before any of these cancels
    if (refused) begin
      expect_entry_results(entry);
    end else begin
      brx_at[entry.port_arrival-lead] = 1'b1;
      count_cancel_silent++;
    end

    // The move, with the grant's tag, placed once the answer is in. After a
    // refusal there is no move, no GATE and no burst.
    moved = entry;
    moved.race = 1'b0;
    moved.moved_from = entries.size() - 1;
    moved.push_at = entry.race_cancel_at + 3;
    moved.port_arrival = max2(entry.race_cancel_at + 80, busy_until + 1) +
        max2(lead, early_window) + rand_range(60, 120);
    moved.outcome = OUT_ON_TIME;
    if (!refused) begin
      add_burst(moved.port_arrival + start_offset(OUT_ON_TIME), random_mix(), any_good, any_bad,
                first_bad);
    end
    push_entry(moved);
    if (!refused) expect_entry_results(moved);
    cursor = moved.port_arrival + late_window + rand_range(40, 80);
    last_event = max2(last_event, cursor);
  endfunction

  function automatic void generate_races();
    cursor = max2(cycle + 700, busy_until + 1);
    for (int round = 0; round < 3; round++) begin
      for (int race = 0; race < int'(NUM_RACES); race++) add_race(race_e'(race));
    end
  endfunction

  // A fixed burst on time and a start before its end that falls early in the
  // next fixed entry's window, after that entry's strobe. The overlap damages
  // the first burst, and the early entry, which pulses with its own result,
  // waits a cycle so the two pulses stay apart. With a main entry cancelled
  // in the same cycle, both fronts are done and the main one waits too,
  // because the reservation front has the earlier arrival.
  function automatic void add_overlap_into_early(longint earliest_push, bit with_main);
    entry_t first;
    entry_t early;
    entry_t main_entry;
    longint start;
    longint second;
    longint finish;
    int shift;

    first = new_entry(GRANT_FIXED, max2(cursor, busy_until + 1) + early_window + rand_range(0, 20));
    first.epoch = llid_epoch[first.llid];
    first.outcome = OUT_ON_TIME;
    start = first.port_arrival;
    second = start + rand_range(2, 4);
    finish = second + rand_range(1, 4);
    shift = rand_range(tolerance + 1, early_window < lead ? early_window : lead);
    early = new_entry(GRANT_FIXED, second + shift);
    early.epoch = llid_epoch[early.llid];
    early.outcome = OUT_EARLY;
    start_at[start] = 1'b1;
    start_at[second] = 1'b1;
    end_at[finish] = 1'b1;
    end_at[finish+rand_range(2, 6)] = 1'b1;
    damaged_at[second+2] = 1'b1;
    // Nothing retires in the cycle the early entry is held, so no
    // retirement event follows it
    no_retirement_at[second+2] = 1'b1;
    busy_until = finish + 12;
    last_event = max2(last_event, busy_until);
    count_overlaps++;

    set_push_time(first, earliest_push);
    push_entry(first);
    expect_entry_results(first);
    set_push_time(early, earliest_push);
    push_entry(early);
    expect_entry_results(early);

    // The cancel is driven in the cycle of the overlapping start
    if (with_main) begin
      main_entry = new_entry(random_main_kind(),
                             second + max2(lead, early_window) + rand_range(10, 20));
      main_entry.epoch = llid_epoch[main_entry.llid];
      main_entry.cancelled = 1'b1;
      main_entry.drop = chance(50);
      main_entry.race_drop = main_entry.drop;
      set_push_time(main_entry, earliest_push);
      push_entry(main_entry);
      race_cancel_at[second] = entries.size() - 1;
      expect_entry_results(main_entry);
      cursor = main_entry.port_arrival + late_window + 1;
    end
    cursor = max2(max2(cursor, early.port_arrival + late_window + 1), busy_until + 1) +
        rand_range(8, 80);
    last_event = max2(last_event, cursor);
  endfunction

  // A fixed burst in a discovery window carries a bad frame, and a discovery
  // burst starts before the fixed one has ended. The bad frame damages the
  // fixed burst, and the overlap adds no second pulse.
  function automatic void add_overlap_after_bad_frame(longint earliest_push);
    entry_t window;
    entry_t fixed;
    longint open_at;
    longint close_at;
    longint start;
    longint bad_frame;
    longint second;
    longint finish;
    longint second_finish;

    open_at = max2(max2(cursor, busy_until + 2), window_free_at + max2(lead, early_window) + 420) +
        rand_range(0, 10);
    window = new_entry(GRANT_DISCOVERY, open_at);
    window.llid = llid_t'(rand32());
    window.epoch = epoch_t'(rand32());
    window.length_tq = rand_range(60, 140);
    close_at = open_at + 5 * window.length_tq;
    set_push_time(window, max2(earliest_push, window_free_at + 2));
    push_entry(window);
    brx_at[open_at-lead] = 1'b1;
    count_windows++;

    fixed = new_entry(GRANT_FIXED, open_at + early_window + rand_range(0, 20));
    fixed.epoch = llid_epoch[fixed.llid];
    fixed.outcome = OUT_ON_TIME;
    start = fixed.port_arrival;
    bad_frame = start + rand_range(1, 2);
    second = bad_frame + rand_range(2, 4);
    finish = second + rand_range(1, 4);
    second_finish = finish + rand_range(2, 6);
    start_at[start] = 1'b1;
    frame_good_at[bad_frame] = 1'b0;
    start_at[second] = 1'b1;
    end_at[finish] = 1'b1;
    end_at[second_finish] = 1'b1;
    damaged_at[bad_frame+2] = 1'b1;
    count_damaged++;
    count_collisions++;
    busy_until = second_finish + 6;
    set_push_time(fixed, earliest_push);
    push_entry(fixed);
    expect_entry_results(fixed);

    window_results.push_back('{collision: 1'b1, any_burst: 1'b1, earliest: close_at + 1,
                             latest: max2(close_at, second_finish + 3 + 9) + 3});
    window_free_at = window_results[$].latest;
    cursor = max2(close_at, busy_until + 1) + rand_range(10, 60);
    last_event = max2(last_event, close_at + 40);
  endfunction

  function automatic void generate_damage_waits(int count, longint first_push);
    int first;
    first  = entries.size();
    cursor = max2(cycle + 700, busy_until + 1);
    for (int i = 0; i < count; i++) begin
      if (i % 3 == 2) begin
        add_overlap_after_bad_frame(first_push);
      end else if (tolerance < early_window && tolerance < lead) begin
        add_overlap_into_early(first_push, i % 3 == 1);
      end
    end
    entries[first].push_at = first_push;
  endfunction

  // Entries pushed just after a reset, while the cancel words are still being
  // cleared, each cancelled in the cycle after its push. The cancel write
  // takes the cancel RAM's port, so the clear waits a cycle. Plain entries
  // follow in both lists.
  function automatic void generate_cancel_after_push(longint first_push);
    cursor = max2(cycle + 700, busy_until + 1);
    for (int i = 0; i < 6; i++) begin
      entry_t entry;
      entry = new_entry(i % 2 == 0 ? random_main_kind() : GRANT_FIXED, cursor + early_window);
      entry.epoch = llid_epoch[entry.llid];
      entry.cancelled = 1'b1;
      entry.drop = i % 4 < 2;
      entry.push_at = first_push + 2 * i;
      push_entry(entry);
      cancel_at[entry.push_at] = entries.size() - 1;
      expect_entry_results(entry);
      cursor = entry.port_arrival + late_window + rand_range(8, 40);
    end
    busy_until = max2(busy_until, cursor);
    for (int i = 0; i < 12; i++) add_normal(first_push + 12);
    last_event = max2(last_event, cursor);
  endfunction

  // Four main entries fill the slots, so two more wait in the list RAM.
  // The first of them is cancelled there, and the second is cancelled in the
  // cycle after the first is read ahead, so the clear of the first one's
  // cancel word waits a cycle. When the list is filled past its depth later,
  // the entry that takes that word again must not come out cancelled.
  function automatic void generate_cancel_after_read(longint first_push);
    int first;
    first  = entries.size();
    cursor = max2(cycle + 700, busy_until + 1);
    for (int i = 0; i < int'(TB_SLOTS) + 2; i++) begin
      entry_t entry;
      entry = new_entry(random_main_kind(), cursor);
      entry.epoch = llid_epoch[entry.llid];
      entry.push_at = first_push + 2 * i + (i < int'(TB_SLOTS) ? 0 : 30);
      if (i >= int'(TB_SLOTS)) begin
        entry.cancelled = 1'b1;
        entry.drop = i == int'(TB_SLOTS) ? 1'b1 : chance(50);
        entry.race_drop = entry.drop;
      end
      push_entry(entry);
      if (i == int'(TB_SLOTS)) begin
        cancel_at[entry.push_at] = entries.size() - 1;
        read_watch_position = entries.size() - 1;
      end else if (i > int'(TB_SLOTS)) begin
        read_cancel_position = entries.size() - 1;
      end
      expect_entry_results(entry);
      cursor += early_window + late_window + rand_range(20, 40);
    end
    last_event = max2(last_event, cursor);
  endfunction

  // Per-cycle driving and checking, in one process
  always @(negedge clk) begin
    drive_inputs();
    #1;
    if (!rst_n) begin
      check_quiet();
    end else begin
      check_outputs();
    end
  end

  function automatic void drive_inputs();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    now = time_at(cycle);

    us_burst_start = start_at.exists(cycle);
    us_burst_end = end_at.exists(cycle);
    frame_valid = frame_good_at.exists(cycle);
    frame.good = frame_valid ? frame_good_at[cycle] : 1'(rand32());
    frame.mpcpdu = 1'(rand32());

    if (epoch_change_at.exists(cycle)) begin
      epoch[epoch_change_at[cycle]] = epoch[epoch_change_at[cycle]] + 1'b1;
    end

    // Cancels go out once the entry has its index
    if (cancel_at.exists(cycle)) pending_cancels.push_back(cancel_at[cycle]);
    cancel_valid = 1'b0;
    cancel.index = exp_index_t'(rand32());
    cancel.drop  = 1'(rand32());
    if (pending_cancels.size() != 0 && entries[pending_cancels[0]].pushed) begin
      entry_t entry;
      entry = entries[pending_cancels.pop_front()];
      if (cycle > entry.port_arrival - lead - 4) fail("cancel driven too late");
      cancel_valid = 1'b1;
      cancel.index = entry.index;
      cancel.drop = entry.drop;
      answer_position = -1;
      answer_at = cycle + 1;
    end
    if (race_cancel_at.exists(cycle)) begin
      int position;
      position = race_cancel_at[cycle];
      if (cancel_valid || !entries[position].pushed) fail("race cancel cannot be driven");
      cancel_valid = 1'b1;
      cancel.index = entries[position].index;
      cancel.drop = entries[position].race_drop;
      answer_position = position;
      answer_at = cycle + 1;
    end

    // As the builder does, a move whose cancel was refused is not placed
    while (next_push < entries.size() && entries[next_push].moved_from >= 0 &&
           entries[next_push].push_at <= cycle && entries[entries[next_push].moved_from].refused) begin
      next_push++;
    end

    expect_valid = rst_n && next_push < entries.size() && entries[next_push].push_at <= cycle;
    // An entry of a new epoch waits until the epoch change has reached the
    // monitor, as the timeline cannot place a grant for an epoch not yet made
    if (expect_valid && cycle < entries[next_push].epoch_ready_at) begin
      expect_valid = 1'b0;
      if (held_position != next_push) begin
        held_position = next_push;
        count_epoch_held++;
      end
    end
    expect_entry = '0;
    if (expect_valid) begin
      entry_t entry;
      entry = entries[next_push];
      expect_entry.kind = entry.kind;
      expect_entry.llid = entry.llid;
      expect_entry.epoch = entry.epoch;
      expect_entry.tag = entry.tag;
      // The burst start is seen at the port the receive latency after A
      expect_entry.arrival = time_at(entry.port_arrival - RX_LATENCY);
      expect_entry.length_tq = 16'(entry.length_tq);
    end

    // Completion backpressure, with long stalls now and then
    if (stall_left > 0) begin
      stall_left--;
      completion_ready = 1'b0;
    end else if (chance(1)) begin
      stall_left = rand_range(20, 120);
      completion_ready = 1'b0;
    end else begin
      completion_ready = chance(70);
    end
    if (cycle >= hold_from && cycle < hold_until) begin
      completion_ready = 1'b0;
    end
    if (completion_always_ready) completion_ready = 1'b1;
  endfunction

  function automatic void check_quiet();
    if (brx_reset || rogue_burst || completion_valid || stat_valid || disc_result_valid ||
        stale_burst || missing_burst || early_late_burst || damaged_fixed || expect_ready) begin
      fail($sformatf("cycle %0d: output active in reset", cycle));
    end
    pushed_last  = '{default: 1'b0};
    retired_last = -1;
  endfunction

  function automatic void check_outputs();
    bit expected;
    bit record_damaged;
    int list;

    // Receiver reset strobe, exact to the cycle
    expected = brx_at.exists(cycle);
    if (brx_reset !== expected) begin
      fail($sformatf("cycle %0d: brx_reset_o %b, expected %b", cycle, brx_reset, expected));
    end
    if (expected) begin
      brx_at.delete(cycle);
      count_brx++;
    end

    // Rogue one cycle after the start
    expected = rogue_at.exists(cycle);
    if (rogue_burst !== expected) begin
      fail($sformatf("cycle %0d: rogue_burst_o %b, expected %b", cycle, rogue_burst, expected));
    end
    if (rogue_burst) rogue_burst_c : cover (1'b1);
    rogue_at.delete(cycle);

    // Cancels are refused exactly when they meet a decided entry
    expected = answer_at == cycle && answer_position >= 0 && entries[answer_position].expect_refused;
    if (cancel_refused !== expected) begin
      fail($sformatf("cycle %0d: cancel_refused_o %b, expected %b", cycle, cancel_refused, expected
           ));
    end
    if (cancel_refused) begin
      entries[answer_position].refused = 1'b1;
      count_race_refused++;
    end else if (answer_at == cycle && answer_position >= 0) begin
      count_race_taken++;
    end

    // Completions in the order of each list
    if (completion_valid && completion_ready) begin
      list = list_of(completion.kind);
      if (completions[list].size() == 0) begin
        fail($sformatf("cycle %0d: unexpected completion %p", cycle, completion));
      end
      if (completion !== completions[list][0]) begin
        fail($sformatf(
             "cycle %0d: completion %p, expected %p", cycle, completion, completions[list][0]));
      end
      void'(completions[list].pop_front());
      count_completions++;
      case (completion.result)
        BURST_ON_TIME: result_on_time_c : cover (1'b1);
        BURST_EARLY:   result_early_c : cover (1'b1);
        BURST_LATE:    result_late_c : cover (1'b1);
        BURST_MISSING: result_missing_c : cover (1'b1);
        BURST_DROPPED: result_dropped_c : cover (1'b1);
        default: ;
      endcase
    end

    // Statistics and events come the cycle after an entry retires, in the
    // order of its list. The monitor's retire strobe tells which list it was.
    record_damaged = 1'b0;
    if (stat_valid || stale_burst || missing_burst || early_late_burst) begin
      record_t record;
      if (retired_last < 0) fail($sformatf("cycle %0d: retirement event without a retirement", cycle
                                 ));
      if (records[retired_last].size() == 0) begin
        fail($sformatf("cycle %0d: unexpected retirement event from list %0d", cycle, retired_last));
      end
      record = records[retired_last].pop_front();
      if (stat_valid !== record.stat || stale_burst !== record.stale ||
          missing_burst !== record.missing || early_late_burst !== record.early_late) begin
        fail($sformatf(
             "cycle %0d: list %0d events stat %b stale %b missing %b early_late %b, expected %p",
             cycle,
             retired_last,
             stat_valid,
             stale_burst,
             missing_burst,
             early_late_burst,
             record
             ));
      end
      if (record.stat && (stat.llid !== record.llid || stat.counter !== record.counter ||
                          stat.amount !== 16'd1)) begin
        fail($sformatf("cycle %0d: stat %p, expected %p", cycle, stat, record));
      end
      if (stale_burst) stale_burst_c : cover (1'b1);
      record_damaged = record.damaged;
    end

    if (no_retirement_at.exists(cycle)) begin
      if (stat_valid || stale_burst || missing_burst || early_late_burst) begin
        fail($sformatf("cycle %0d: an entry retired while a held one waited", cycle));
      end
      no_retirement_at.delete(cycle);
    end

    // Damaged fixed bursts, from a burst or from a result, never both at once
    expected = damaged_at.exists(cycle) || record_damaged;
    if (damaged_fixed !== expected) begin
      fail($sformatf("cycle %0d: damaged_fixed_o %b, expected %b", cycle, damaged_fixed, expected));
    end
    if (damaged_at.exists(cycle) && record_damaged) begin
      fail($sformatf("cycle %0d: burst and result damage share a cycle", cycle));
    end
    damaged_at.delete(cycle);

    // Discovery window results
    if (disc_result_valid) begin
      window_result_t result;
      if (window_results.size() == 0) fail($sformatf("cycle %0d: unexpected disc_result", cycle));
      result = window_results.pop_front();
      if (disc_result.collision !== result.collision ||
          disc_result.any_burst !== result.any_burst) begin
        fail($sformatf("cycle %0d: disc_result %p, expected %p", cycle, disc_result, result));
      end
      if (cycle < result.earliest || cycle > result.latest) begin
        fail($sformatf(
             "cycle %0d: disc_result outside %0d..%0d", cycle, result.earliest, result.latest));
      end
    end
    if (window_results.size() != 0 && cycle > window_results[0].latest) begin
      fail($sformatf("cycle %0d: disc_result missing", cycle));
    end

    // Pushes go to the list of the entry's kind, and ready is that list's room
    list = list_of(expect_entry.kind);
    if (pushes[MAIN] - retires[MAIN] == int'(LIST_DEPTH) &&
        pushes[RESERVATION] - retires[RESERVATION] == int'(LIST_DEPTH)) begin
      both_full = 1'b1;
    end
    if (exact_ready) begin
      expected = !pushed_last[list] && pushes[list] - retires[list] != int'(LIST_DEPTH);
      if (expect_ready !== expected) begin
        fail($sformatf(
             "cycle %0d: expect_ready_o %b with %0d entries in list %0d",
             cycle,
             expect_ready,
             pushes[list] - retires[list],
             list
             ));
      end
    end
    pushed_last = '{default: 1'b0};
    if (expect_valid && expect_ready) begin
      entry_t entry;
      exp_index_t index;
      entry = entries[next_push];
      index = {1'(list), 8'(pushes[list])};
      if (expect_index !== index) begin
        fail($sformatf("cycle %0d: expect_index_o %0d, expected %0d", cycle, expect_index, index));
      end
      if (cycle > entry.port_arrival - max2(lead, early_window) - 20) begin
        fail($sformatf("cycle %0d: entry pushed too late", cycle));
      end
      entries[next_push].pushed = 1'b1;
      entries[next_push].index  = expect_index;
      next_push++;
      pushes[list]++;
      pushed_last[list] = 1'b1;
    end

    // Retirements in this cycle, for the events of the next one and the room
    // of each list
    retired_last = -1;
    for (int l = 0; l < int'(NUM_LISTS); l++) begin
      if (u_dut.slot_retire[l]) begin
        retired_last = l;
        retires[l]++;
      end
    end
    if (u_dut.window_retire) retires[MAIN]++;

    // The cancel that waits for a read ahead goes out in the next cycle
    if (read_watch_position >= 0 && u_dut.g_list[MAIN].u_list.read &&
        u_dut.g_list[MAIN].u_list.read_ptr_q == entries[read_watch_position].index[7:0]) begin
      race_cancel_at[cycle+1] = read_cancel_position;
      read_watch_position = -1;
    end

    // Where the monitor kept the cancels of entries not landed yet
    if (u_dut.g_list[MAIN].u_list.cancel_write ||
        u_dut.g_list[RESERVATION].u_list.cancel_write) begin
      count_cancel_ram++;
    end
    // Damage pulses that hold a retirement, an overlap after a bad frame and
    // a cancel word clear that waits for a cancel write
    if (u_dut.chosen_held && u_dut.retire_reservation) count_retire_waits++;
    if (u_dut.chosen_held && u_dut.front_done[MAIN]) count_main_waits++;
    if (us_burst_start && !us_burst_end && u_dut.fixed_running_q && u_dut.fixed_flagged_q) begin
      count_overlap_after_bad++;
    end
    if ((u_dut.g_list[MAIN].u_list.dirty_q != '0 && u_dut.g_list[MAIN].u_list.cancel_write) ||
        (u_dut.g_list[RESERVATION].u_list.dirty_q != '0 &&
         u_dut.g_list[RESERVATION].u_list.cancel_write)) begin
      count_clear_waits++;
    end
    if ((u_dut.g_list[MAIN].u_list.cancel_listed_o && !u_dut.g_list[MAIN].u_list.cancel_write) ||
        (u_dut.g_list[RESERVATION].u_list.cancel_listed_o &&
         !u_dut.g_list[RESERVATION].u_list.cancel_write)) begin
      count_cancel_read_ahead++;
    end
  endfunction

  task automatic wait_done(longint limit);
    while (next_push < entries.size() || cycle < last_event || completions[MAIN].size() != 0 ||
           completions[RESERVATION].size() != 0 || records[MAIN].size() != 0 ||
           records[RESERVATION].size() != 0 || window_results.size() != 0 ||
           brx_at.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf(
             "segment did not finish: %0d pushes left, %0d completions, %0d events",
             entries.size() - next_push,
             completions[MAIN].size() + completions[RESERVATION].size(),
             records[MAIN].size() + records[RESERVATION].size()
             ));
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // Reset is applied and released away from the clock edges
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_schedule();
    pushes  = '{default: 0};
    retires = '{default: 0};
    busy_until = cycle + 2;
    window_free_at = cycle;
    // Epoch changes not yet applied are gone with the schedule
    for (int l = 0; l < int'(TB_LLIDS); l++) begin
      llid_epoch[l] = epoch[l];
      stale_credit[l] = 0;
      epoch_changed_at[l] = 0;
    end
    repeat (cycles) @(posedge clk);
    #2;
    rst_n = 1'b1;
    count_resets++;
  endtask

  // Fields the monitor does not use hold random values
  function automatic cfg_t random_cfg();
    logic [$bits(cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(cfg_t); i++) bits[i] = 1'(rand32());
    return cfg_t'(bits);
  endfunction

  task automatic run_seed(int seed_index);
    rng_state = SEEDS[seed_index];
    // Time is loaded while the block is in reset
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    start_cycle = cycle + 1;
    start_tq = START_TQ[seed_index];
    case (seed_index)
      0: begin
        tolerance = 2;
        early_window = 12;
        late_window = 15;
        lead = 8;
      end
      1: begin
        // The strobe comes before the early window opens
        tolerance = 4;
        early_window = 20;
        late_window = 10;
        lead = 25;
      end
      2: begin
        // No tolerance, and early bursts before the strobe
        tolerance = 0;
        early_window = 6;
        late_window = 24;
        lead = 3;
      end
      default: begin
        tolerance = rand_range(0, 6);
        early_window = tolerance + rand_range(1, 20);
        late_window = tolerance + rand_range(1, 20);
        lead = rand_range(1, 30);
      end
    endcase
    cfg = random_cfg();
    cfg.on_time_tol_cycles = 16'(tolerance);
    cfg.early_window_cycles = 16'(early_window);
    cfg.late_window_cycles = 16'(late_window);
    cfg.brx_lead_cycles = 16'(lead);
    for (int l = 0; l < int'(NUM_LLIDS); l++) epoch[l] = epoch_t'(rand32());
    active = {8{rand32()}};
    for (int l = 0; l < int'(TB_LLIDS); l++) begin
      llid_epoch[l] = epoch[l];
      stale_credit[l] = 0;
      last_arrival[l] = 0;
      epoch_changed_at[l] = 0;
      next_tag[l] = tag_t'(rand32());
    end
    stall_left  = 0;
    exact_ready = 1'b0;
    apply_reset(5);

    // Mixed traffic
    generate_segment(180, cycle + 1);
    wait_done(cycle + 200000);

    // Cancels against results decided first, and just before them
    generate_races();
    wait_done(cycle + 200000);

    // Both heads' windows overlapping, and bursts overlapping a fixed one
    generate_heads(40, cycle + 1);
    wait_done(cycle + 200000);

    // Bursts overlapping fixed ones, half of them in stale entries
    generate_stale_overlaps(12, cycle + 1);
    wait_done(cycle + 200000);

    // Entries of a new epoch held until the change has reached the monitor
    generate_epoch_hold(cycle + 1);
    wait_done(cycle + 200000);

    // Eight completions wait for the DBA while later entries land and strobe
    generate_held(cycle + 1);
    wait_done(cycle + 200000);

    // The list fills up, ready drops and comes back as entries retire
    exact_ready = 1'b1;
    generate_full_list(cycle + 2);
    wait_done(cycle + 200000);
    exact_ready = 1'b0;

    // Reset in mid-traffic, and a push waiting in the first cycle after it
    generate_segment(60, cycle + 1);
    repeat (rand_range(1500, 3000)) @(posedge clk);
    apply_reset(rand_range(1, 6));
    generate_segment(120, cycle + 1);
    wait_done(cycle + 200000);
    $display("seed %0d: tolerance %0d early %0d late %0d lead %0d done at cycle %0d", seed_index,
             tolerance, early_window, late_window, lead, cycle);
  endtask

  // Directed cases after the seeds, on the windows of the first and the
  // third seed, so the seeds' own traffic stays as it was
  task automatic run_directed(int seed_index);
    rng_state = SEEDS[seed_index] ^ 64'h0F1E_2D3C_4B5A_6978;
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    start_cycle = cycle + 1;
    start_tq = START_TQ[seed_index];
    if (seed_index == 0) begin
      tolerance = 2;
      early_window = 12;
      late_window = 15;
      lead = 8;
    end else begin
      tolerance = 0;
      early_window = 6;
      late_window = 24;
      lead = 3;
    end
    cfg = random_cfg();
    cfg.on_time_tol_cycles = 16'(tolerance);
    cfg.early_window_cycles = 16'(early_window);
    cfg.late_window_cycles = 16'(late_window);
    cfg.brx_lead_cycles = 16'(lead);
    for (int l = 0; l < int'(TB_LLIDS); l++) begin
      last_arrival[l] = 0;
      next_tag[l] = tag_t'(rand32());
    end
    stall_left = 0;
    apply_reset(5);

    // A start overlapping a fixed burst, early for the next fixed entry, and
    // one after a bad frame in a window. The DBA side stays ready, so every
    // earlier entry has retired when the early one is held.
    completion_always_ready = 1'b1;
    generate_damage_waits(12, cycle + 1);
    wait_done(cycle + 200000);
    completion_always_ready = 1'b0;

    // Cancels in the cycle after the push, while the words clear after reset,
    // and in the cycle after a read ahead, then both lists filled past their
    // depth, so every cancel word cleared late is used again
    apply_reset(rand_range(1, 6));
    generate_cancel_after_push(cycle + 1);
    wait_done(cycle + 200000);
    generate_cancel_after_read(cycle + 1);
    wait_done(cycle + 200000);
    if (read_watch_position >= 0) fail("the cancelled entry in the list RAM was never read");
    exact_ready = 1'b1;
    generate_full_list(cycle + 2);
    wait_done(cycle + 200000);
    exact_ready = 1'b0;
    $display("directed cases on the windows of seed %0d done at cycle %0d", seed_index, cycle);
  endtask

  initial begin
    cycle = 0;
    start_cycle = 0;
    completion_always_ready = 1'b0;
    read_watch_position = -1;
    read_cancel_position = -1;
    start_tq = START_TQ[0];
    now = time_at(0);
    cfg = '0;
    us_burst_start = 1'b0;
    us_burst_end = 1'b0;
    frame_valid = 1'b0;
    frame = '0;
    expect_valid = 1'b0;
    expect_entry = '0;
    cancel_valid = 1'b0;
    cancel = '0;
    completion_ready = 1'b0;
    busy_until = 0;
    last_event = 0;
    held_mode = 1'b0;
    held_may_cancel = 1'b0;
    hold_from = 0;
    hold_until = 0;
    window_free_at = 0;
    window_mix = MIX_BAD;
    tight_percent = 20;
    clear_schedule();
    for (int s = 0; s < int'(NUM_SEEDS); s++) run_seed(s);
    run_directed(0);
    run_directed(2);
    $display("on time %0d, early %0d, late %0d, missing %0d, rogue %0d, stale %0d", count_on_time,
             count_early, count_late, count_missing, count_rogue, count_stale);
    $display("cancelled %0d silent, %0d dropped, windows %0d, collisions %0d, damaged %0d",
             count_cancel_silent, count_cancel_dropped, count_windows, count_collisions,
             count_damaged);
    $display("completions %0d, strobes %0d, resets %0d, dropped counted %0d, held %0d",
             count_completions, count_brx, count_resets, count_dropped_stats, count_held);
    $display("race cancels: %0d refused, %0d taken", count_race_refused, count_race_taken);
    $display("fixed results damaged %0d, overlaps %0d, both heads %0d, held for epoch %0d",
             count_fixed_damaged, count_overlaps, count_both_heads, count_epoch_held);
    $display("overlaps of stale fixed entries %0d, bad frames of stale fixed entries in windows %0d",
             count_stale_overlaps, count_stale_window_damage);
    $display("cancels kept in the cancel RAM %0d, in the read-ahead %0d", count_cancel_ram,
             count_cancel_read_ahead);
    $display("both lists full: %0b", both_full);
    $display("retirements held for damage %0d, main front held with them %0d",
             count_retire_waits, count_main_waits);
    $display("overlaps after a bad frame %0d, cancel word clears held %0d",
             count_overlap_after_bad, count_clear_waits);
    if (count_on_time == 0 || count_early == 0 || count_late == 0 || count_missing == 0 ||
        count_rogue == 0 || count_stale == 0 || count_cancel_silent == 0 ||
        count_cancel_dropped == 0 || count_windows == 0 || count_collisions == 0 ||
        count_damaged == 0 || count_resets < int'(NUM_SEEDS) || count_dropped_stats == 0 ||
        count_held < int'(NUM_SEEDS) || count_race_refused == 0 || count_race_taken == 0 ||
        count_fixed_damaged == 0 || count_overlaps == 0 || count_both_heads == 0 ||
        count_epoch_held < int'(NUM_SEEDS) || !both_full || count_cancel_ram == 0 ||
        count_cancel_read_ahead == 0 || count_stale_overlaps == 0 || count_retire_waits == 0 ||
        count_main_waits == 0 || count_overlap_after_bad == 0 || count_clear_waits == 0) begin
      fail("a case was never exercised");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
