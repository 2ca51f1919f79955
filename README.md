# Mellen-OLT

Mellen-OLT is the upstream scheduling and control plane of one 10 Gb/s PON
port of an OLT, written in SystemVerilog for one 312.5 MHz clock on ASAP7. It
sits between the port's MAC-side frame streams and the PCS, passes payload
frames through, and inserts and extracts MPCP control frames in a house
dialect. Every REPORT becomes a grant size, a place on the upstream timeline
and a GATE on the downstream stream in hardware, with no firmware in the loop.
Two builds come from one source tree: TDMA (`rtl/mo_tdma.f`) and OFDMA
(`rtl/mo_ofdma.f`), with the same top `mo_top` and the same ports.

```
                 +---------------------------------------------------------------+
 us_in (PCS) --->| us_parser --> registration --> ranging --> dba --> timeline    |
                 |     |   payload      |   ^          ^        ^  (OFDMA:  |   |  |
 us_out (MAC) <--|-----+   (fixed       |   | drift    | RTT    |allocator)|   v  |
                 |          latency)    v   |          +--------+--+  gate_builder|
 us_burst_* ---->| burst_monitor <------+---+-------------------+  |      |       |
 brx_reset_o <---|   (main and reservation lists, strobe)        |  |      v       |
                 |                                               +--+-- ds_mux ---|--> ds_out (PCS)
 ds_in (MAC) --->|-----------------------------------------------------> (data)    |
                 | time_base  statistics  registers + tables + calendar (AXI4-Lite)|--> irq_o
                 +---------------------------------------------------------------+
```

## What is built

| Unit | Module | Built |
|---|---|---|
| Time base | `mo_time_base` | MPCP clock in TQ and cycle phase, software load while the scheduler is disabled, service-cycle boundary from a fractional period and its exact time for the walkers |
| Upstream parser | `mo_us_parser` | payload pass-through at a fixed 5-cycle latency, MPCPDU removal, FCS check, decode of REPORT, REGISTER_REQ and REGISTER_ACK, ingress stamp, six drop reasons with counters |
| Registration | `mo_registration` and its submodules, `mo_discovery`, `mo_llid_pool` | one LLID table in RAM for state, epoch, MAC, pending grants and last-seen time, discovery windows with backoff, lowest free LLID with a new epoch, REGISTER, REGISTER_ACK grant and timeout, watchdog, every deregistration cause, the pending-grant check against the calendar's count of the LLID's entries |
| Ranging | `mo_ranging` | RTT in cycles from every MPCPDU, reference RTT, drift alarm, RTT look-up |
| DBA | `mo_dba` and its submodules | committed and peak token buckets with exact lazy refill, assured and best-effort sizing, minimum grant, excess pool cleared at each boundary, refunds, the fixed class polled only without calendar entries, limited service, strict-priority split, one grant in service with its tag, pending requests, output credits, idle polling and the restart poll pass |
| Timeline | `mo_timeline` and its stage modules (`_input`, `_lead`, `_place`, `_output`, `_release_path`), the walkers `mo_timeline_place_walker` and `mo_timeline_release_walker`, `mo_timeline_length`, `mo_timeline_trim` | bytes to TQ, burst overheads, placement on the tail, the fixed-grant calendar's placement and release walkers with blocks and bank hand-over, releases on a path of their own to the output stage, trimming before a block with a refund, discovery windows over reservations, moves; in the OFDMA build, frame placement against the reservation blocks and reservations sent as OFDMA frames (block ranges in entry order, wait-time targets, one expected entry per frame) |
| GATE builder | `mo_gate_builder` and its submodules | descriptor queues with the check fields in flops, the payload store in flops and a 32-entry timed queue for fixed GATEs in 32 x 46 macros, epoch and latest-egress checks, moves through a two-entry move queue and drops, GATE, discovery GATE and REGISTER frames; in the OFDMA build, member GATEs from the allocator and reservation members |
| Downstream mux | `mo_ds_mux` | frame-boundary insertion at phase 0, timestamp and wait-time fill, CRC-32 and FCS |
| Burst monitor | `mo_burst_monitor` and its submodules | main and reservation expected-burst lists with cancel bits in RAM, on-time, early, late, missing, rogue and stale bursts, damaged fixed bursts of live entries only, discovery windows and collisions, cancels taken or refused, `brx_reset_o` for both lists; in the OFDMA build, frame entries, dynamic and reservation, judged by the allocator's verdict on their members |
| Statistics | `mo_statistics` | per-LLID counters in RAM with one read-modify-write pipeline; in the OFDMA build the allocator's member results are a seventh source, which waits for ready and takes the slots the others leave |
| Registers and tables | `mo_registers`, `mo_config_tables`, `mo_config_calendar`, `mo_config_calendar_check`, `mo_config_check`, `mo_registers_derive` | AXI4-Lite slave, configuration, interrupts, enable checks and the values they compute (bytes per TQ, release periods, bytes per block), shadowed service-level, LLID and calendar tables, swap checks of the calendar and the block starts they give the placement walker, swap at the boundary with the calendar hand-over to the walkers |
| OFDMA allocator | `mo_ofdma_allocator`, `mo_ofdma_sizer`, `mo_ofdma_members`, `mo_ofdma_rtt_arbiter` | OFDMA build only: block counts by reciprocal, one open frame of 64 blocks, contiguous block ranges, frames placed through the timeline, wait-time targets, member lists in RAM with per-member completion, cancels that name the slot's generation (a stale one refused and counted), member liveness and per-LLID burst results, reservation frame members in a ring of their own, frame verdicts to the monitor, moves, the RTT look-up shared with the timeline's releases |

The software register header is `sw/mo_regs.h`. The documents are in `doc/`:
the specification, the interface (ports, messages, registers and the outcome
wherever two requests meet), the register map, the design review table, the
test plan and the protocol models.

## Results

The top-level tests (in `dv/top`, each with its own fixed seed) print their
figures in the output of `make test`. A unit test prints its figures to its
log, `build/unit/<test>/run.log`. The build is TDMA unless the test name
starts with `ofdma_`.

| Figure | Target | Measured | Test |
|---|---|---|---|
| REPORT last byte to GATE first byte, idle downstream | at most 300 cycles | min 29, mean 31.3, max 34 cycles over 54 REPORTs, 8 ONUs | `fast_grant_idle` |
| Same, 256 LLIDs registered, REPORTs during runs of 224 to 256 poll GATEs | at most 300 cycles | max 161 cycles over 424 REPORTs | `fast_grant_256` |
| Same, 9,600-byte downstream frames | 300 cycles plus the rest of the frame in flight | 0 cycles beyond the bound, max 2,350 cycles over 76 REPORTs | `fast_grant_loaded` |
| Gap between bursts, 64 backlogged LLIDs over 2 ms, with real token rates | guard within 1 TQ (5 cycles) | guard + 0 to 4 cycles, 377 bursts | `saturated_upstream` |
| Granted time, same run | at least 97% of the guard-limited ideal | 99.88% | `saturated_upstream` |
| Fixed grants at a 125 us period for 10 ms, every other LLID of 256 backlogged | start within 1 TQ of schedule, and the 300-cycle bound for REPORT-driven GATEs | 80 periods, 447 fixed bursts within 2 cycles of schedule, longest release to GATE 25 cycles, REPORT-to-GATE max 42 cycles over 1,892 REPORTs | `fixed_grants_loaded` |
| Fixed grant at 20 km beside 9,600-byte frames at the minimum release lead | no fixed GATE dropped | 65 fixed bursts, 0 dropped, within 1 cycle of schedule | `jumbo_fixed_release` |
| Near and far fixed LLIDs on adjacent phases | start within 1 TQ of schedule | 130 fixed bursts within 1 cycle | `fixed_near_far` |
| Grants longer than every calendar gap | trimmed to the room, refund seen in the tokens | 53 trims, 198,574 bytes refunded, both 60,000-byte LLIDs granted exactly 60,000 bytes | `trim_and_refund` |
| Assured LLID at 10 Mb/s, 1,622-byte minimum grant | one frame per refill of the minimum grant (1.297 ms) | data grants 1.324 to 1.329 ms apart, 452 REPORT-only grants between them | `low_rate_tokens` |
| Excess from light assured LLIDs | best effort takes it within its cap, and only its committed share without it | 123 pool draws with excess, 0 without | `excess_redistribution` |
| Drift alarm | 40 ns drift raises it, none without drift | 41.6 ns raises it, 9.98 ms without drift raises none | `drift_alarm` |
| Rogue burst | flagged within one cycle | rogue event 1 cycle after `us_burst_start_i`, `irq_o` 3 cycles later | `rogue_burst` |
| Registration, 0 to 20 km, colliding windows | every ONU registers | 16 ONUs, 6 windows, 2 collisions, backoff up and down | `registration_20km` |
| One ONU end to end | at least 1 ms | 37 bursts in 1.1 ms, MPCP clock wrap inside the run | `one_onu_end_to_end` |
| Live reconfiguration, tables rewritten mid-cycle | no grant changes before the next cycle boundary, no REPORT lost | 17 grants on the old tables before the boundary, 61 on the new after it, no mismatch, 180 REPORTs all answered | `live_reconfiguration` |
| REPORT flood, 256 LLIDs, downstream held 79.5% of 200,000 cycles | no MPCPDU lost, 300 cycles plus the holds | 12,158 REPORTs all accounted for, 0 cycles beyond the bound | `mpcpdu_flood_ds_stall` |
| MPCPDUs back to back through parser, registration and ranging | one every 16 cycles without loss | 30,000 slots filled, none lost, every RTT exact | `us_path` (unit test) |
| Scheduler enable cleared while fixed and REPORT-driven grants are out, 24 stops from 9 cycles before to 15 after a release | no overlap at the receiver, no grant over a reservation | no overlap, 893 fixed bursts within 2 cycles of schedule, REPORT-to-GATE max 46 cycles over 4,359 REPORTs | `sched_stop_fixed` |
| Random mix of 19 kinds of event, 20 ONUs, on seeds 122 to 125 | every event reached, and on every seed a GATE move, a missing burst, an ACK timeout and a nack | every event reached on each seed in 5.49 to 7.18 ms of mix, each seed with 1 GATE move (on the first frame placed), 2 or 3 missing bursts, 1 ACK timeout and 1 nack | `random_mix`, `random_mix_2`, `random_mix_3`, `random_mix_4` |
| Calendar hand-over under full load, 3 swaps, from the boundary | `STATUS.SWAP_PENDING` clear within two periods plus the tail's distance beyond `now + release_lead_tq` once the requests in the timeline at the swap are placed | 152,461, 425,899 and 386,834 cycles (max 10.90 service cycles), tail 112,428 to 361,286 cycles beyond, margins 38,095, 13,515 and 18,716 cycles | `calendar_handover_loaded` |
| Discovery windows over a full 32-entry calendar while 256 LLIDs report | at most 300 cycles | 5 windows, REPORT-to-GATE max 45 cycles, mean 39.1 over 801 REPORTs | `discovery_full_calendar` |
| A discovery window right after each of 8 swaps between two 32-entry calendars of one block, 256 LLIDs reporting | at most 300 cycles | 8 windows, REPORT-to-GATE max 49 cycles, mean 31.7 over 2,183 REPORTs | `discovery_after_swap` |
| Calendar of 32 entries whose only gap is at the swap check's minimum (122 TQ), 8 LLIDs backlogged | a dynamic burst in the gap in every period, no overlap at the receiver | 51 dynamic bursts, one in the gap in 44 of 44 periods, REPORT-to-GATE max 47 cycles | `calendar_gap_at_minimum` |
| Request behind a 60,000 TQ discovery window over a full 32-entry calendar | within the 20-cycle allowance of the cycle budget (38 cycles in that test) | 22 cycles | `timeline_directed` (unit test) |
| Same, window placed right after each of 8 swaps to a full bank | within the same 38 cycles | 22 cycles | `timeline_directed` (unit test) |
| Calendar whose only gap is at the swap check's minimum | a grant in the gap in every period | 36 of 36 periods | `timeline_directed` (unit test) |
| Reservation at phase 0 of the walkers' first period, tail far ahead at the enable | a grant whose burst and guard would end at the first boundary is trimmed or passes the block, and a tail 1 cycle before a boundary moves the start one period on | both hold in 4 rounds, no overlap at the receiver | `timeline_directed` (unit test, case `phase0`) |
| Swap whose first reservation is closer to the active bank's last one, one period earlier, than the spacing rule | refused, and taken at exactly the spacing | refused 1 TQ closer and taken at the spacing, TDMA and OFDMA check | `config_tables` (unit test) |
| Release to push with the refund port held not ready behind a trim | at most 24 cycles | 17 cycles | `timeline_directed` (unit test) |
| Deregistered fixed LLID whose slot is hit by a rogue burst | a rogue event, no damaged-fixed and no missing event from the stale entry | 2 rounds, each rogue +1, stale +1, missing +0, damaged-fixed +0 | `deregistration_fixed_rogue` |
| Watchdog among 256 LLIDs, every one flooding REPORTs at the line's rate (84 bytes each, one every 25 cycles back to back) | deregistered within `WATCHDOG_TIMEOUT` plus the walk bound with the MPCPDUs taken, 4 x 256 + 2 + 2 x A and at most 1,174 cycles | 502, 659 and 966 cycles after the timeout against bounds of 1,122, 1,122 and 1,120 cycles (A of 47 to 48), at one MPCPDU every 26.48 cycles | `watchdog_under_load` |
| Watchdog under a REPORT flood at one MPCPDU every 16 cycles, 256 LLIDs | within the timeout plus 1,174 cycles | 320 cycles after the timeout | `registration` (unit test) |
| GATE moved behind a 9,600-byte frame with a second data frame queued, frame ends swept from 30 cycles before to 90 after the GATE's latest egress, `GATE_LEAD` 64 and 128 TQ | 300 cycles plus the rest of the one frame in flight | 31 moves at each lead, 0 REPORTs over the bound, max 444 and 764 cycles against bounds of 739 and 1,059 there | `moved_gate_one_frame` |
| PCS holding `ds_out_ready_i` low 12 times for 20,110 to 39,955 cycles, each hold starting inside a control frame, 20 ONUs | GATEs, polls and windows go on after the holds, late GATEs moved or dropped and counted, none sent late | 17 to 21 GATEs between the starts of consecutive holds, all 20 LLIDs served within the 55,460-cycle drain bound, 256 moves and 168 late drops counted, 81 REPORT-to-GATE samples after the drain all at most 300 cycles | `ds_stall_long` |
| 16 idle assured LLIDs at RTTs of 0 to 3,906 cycles polled every 16 x 64 TQ, GATE lead 64 TQ, data frames back to back (four in five of 9,600 bytes) for 6 ms | every late poll moved, none dropped, every `brx_reset_o` strobe for a burst whose GATE was sent, REPORT to GATE within 300 cycles plus the frame in flight | 446 moves and 0 late drops counted, 3,206 polls (at least 189 per LLID), 470 frames of 9,600 bytes each followed by 4 or more GATEs, longest wait from a due poll to its GATE 4,598 cycles against 7,163, REPORT to GATE at most 2,447 cycles | `jumbo_late_polls` |
| The same on another seed, with ONUs at RTTs of 246 to 3,519 cycles | as above | 367 moves and 0 late drops counted, 3,225 polls (at least 182 per LLID), longest wait 4,428 cycles against 7,163, REPORT to GATE at most 2,451 cycles | `jumbo_late_polls_near` |
| Swap checked while the scheduler is stopped, laser on time then raised from 8 to 108 TQ and the scheduler enabled before the boundary | no overlap at the receiver | the swap checked again and refused as a configuration error at the enable, no fixed burst placed from it | `swap_settings_change` |
| REPORT of 21,280 bytes at 1 TQ a byte, a burst of 21,388 TQ against a period of 4,096 TQ, beside a second ONU | the long grant placed and its GATE sent, the other ONU granted within the long burst plus its service interval | the long GATE sent with the model's size, REPORT-to-GATE max 34 cycles, longest time without a GATE 156,460 cycles against 170,940 | `long_request` |
| OFDMA three-ONU example (use case 5), with 29 other backlogged ONUs | wait times equal the model's, symbols within two cycles of the frame time | the example's waits of 9,098, 5,978 and 2,858 TQ reproduced, every GATE's wait equal to the model's, arrivals within 2 cycles over 224 frames | `ofdma_three_onu` |
| OFDMA ONUs with equal RTTs | wait times differ by exactly the GATE spacing | equal to the spacing in 4 of 4 shared frames (spacing 8 to 648 TQ) | `ofdma_equal_rtt` |
| OFDMA member GATE made late by a 9,600-byte frame | other members complete, the moved grant is served in a later frame | 5 moves, 0 late drops, arrivals within 2 cycles | `ofdma_shared_frame_move` |
| OFDMA REPORT to GATE, 256 LLIDs | at most 300 cycles | max 163 cycles over 87 REPORTs | `ofdma_fast_grant_256` |
| OFDMA fixed reservations at a period of 7,812 52/256 TQ (every cycle phase of A*) for 10 ms, groups of one and three entries at 0 to 20 km, 29 backlogged LLIDs | every member's wait time equal to the model's, start within 1 TQ (5 cycles) of A* at every frame | 414 reservation GATEs in 218 frames, A* received at every cycle phase 0 to 4, every wait equal to the model's, members A* - 2 to A* + 2 cycles, at most 2.97 cycles from the exact schedule | `ofdma_fixed_frames` |
| OFDMA discovery windows over reservation frames | reservation frames served, windows keep running, every discovery GATE at least `proc_margin_tq + eq_margin_tq` before its window | 10 windows all over reservation frames, 72 reservation frames received, largest offset from A* 2 cycles, smallest discovery GATE lead 1,424 TQ against 825 TQ | `ofdma_discovery_reservations` |
| OFDMA reservation frames at the swap check's smallest spacing and smallest dynamic gap | the guard at the receiver between any two frames | frames of 640 TQ every 649 TQ and a 1,299 TQ gap: smallest receiver gap 42 cycles over 421 gaps (guard 40 cycles), 34 dynamic frames in 41 periods | `ofdma_reservation_spacing` |
| OFDMA REPORT to GATE beside 9,600-byte downstream frames | 300 cycles plus the rest of the frame in flight | 0 cycles beyond the bound, max 2,390 cycles over 67 REPORTs | `ofdma_fast_grant_loaded` |
| OFDMA frames whose members all moved, and reservation frames whose only member was deregistered after its GATE left | no missing-burst and no damaged-fixed event | 3 frames every member left and 2 frames of a deregistered only member: missing bursts +0, damaged fixed +0 | `ofdma_cancelled_frame`, `ofdma_reservation_deregistered` |
| OFDMA reservation group of three whose first sending member is deregistered after its GATE left | the frames judged by the live members, every member's `BURSTS_OK` and `BURSTS_BAD` equal to the model's | LLID 0 deregistered while LLIDs 1 and 2 send: missing +0, damaged fixed +0, LLIDs 1 and 2 `BURSTS_OK` +4 each; LLID 1 deregistered while LLID 2 is silent: missing +2, damaged fixed +2, LLID 2 `BURSTS_BAD` +2, each equal to the model's | `ofdma_reservation_group_deregistered` |
| OFDMA members' burst results in the per-LLID counters | `BURSTS_OK` and `BURSTS_BAD` of every LLID equal to the model's | `BURSTS_OK` 66 and `BURSTS_BAD` 2 over 8 LLIDs, each LLID equal to the model's | `ofdma_member_counters` |
| OFDMA reservation member at 20 km beside 9,600-byte frames at the minimum release lead (14,565 TQ) | no reservation GATE dropped, start within 1 TQ (5 cycles) of A* | 259 jumbo frames, 31 reservation GATEs in 15 periods, 0 dropped, least slack to the latest egress 754 TQ, members A* - 1 to A* + 1 cycles | `ofdma_jumbo_fixed_release` |
| OFDMA drift alarm | 40 ns drift raises it, none without drift | 41.6 ns raises one alarm and the deregistration, 28.8 ns on another ONU raises none, 1 ms before the step and 3 ms after it raise none, the later GATEs follow the new RTT | `ofdma_drift_alarm` |
| OFDMA REPORT flood, 48 LLIDs, downstream held 80.7% of 200,000 cycles | no MPCPDU lost, 300 cycles plus the holds | 8,286 REPORTs (one every 24.1 cycles), 11,402 accepted all accounted for, 180 cycles inside the bound at worst over 48 REPORT-driven and 444 pending grants | `ofdma_mpcpdu_flood_ds_stall` |
| OFDMA second REPORT behind the data of a member | one grant in service, the second REPORT pending | 15 second REPORTs, 15 grants from pending requests, never two grants held | `ofdma_two_reports_one_burst` |
| OFDMA malformed MPCPDUs in members | every drop reason counted, counters equal the model's | 12 frames in 2 members: FCS 1, length 1, truncated 2, opcode 2, fields 3, LLID 2 | `ofdma_malformed_mpcpdus` |
| OFDMA corner cases | timestamp wrap, all-zero REPORT, jumbo move with its tag, deregistration with members out, reset in traffic, live swap, rogue burst | each passes with the model's checks | `ofdma_timestamp_wrap_frame`, `ofdma_report_all_bits_zero`, `ofdma_jumbo_move_tag`, `ofdma_deregistration_outstanding`, `ofdma_reset_mid_traffic`, `ofdma_live_reconfiguration`, `ofdma_rogue_burst` |
| OFDMA enable checks | each bad OFDMA setting refused, a 65,535 TQ frame taken | 6 refused with nothing sent, the 65,535 TQ frame running 265 cycles after its enable | `ofdma_enable_refused` |
| OFDMA member GATE moved behind a 9,600-byte frame with a second data frame queued, `GATE_LEAD` 64 and 128 TQ | 300 cycles plus the rest of the one frame in flight | 31 moves at each lead, 0 REPORTs over the bound, max 499 and 819 cycles against bounds of 794 and 1,114 there | `ofdma_moved_gate_one_frame` |
| OFDMA swap checked while stopped, frame then doubled from 64 to 128 symbols | no overlap at the receiver | the swap checked again and refused as a configuration error at the enable | `ofdma_swap_settings_change` |
| OFDMA frames of 16,320 TQ with periods of 4,096 and 7,812.5 TQ | every ONU registers and is granted | both ONUs registered in 169,300 and 172,803 cycles, every member within 2 cycles of its frame time, REPORT-to-GATE max 61 cycles | `ofdma_long_frame` |

`make formal` runs in CI at four LLIDs, and `formal/README.rst` has every
task's limits and what it leaves out.

| Property | Unit and cut | Result | Task |
|---|---|---|---|
| Burst non-overlap, guard and order, main and reservation streams | `mo_timeline`, scheduler stopped | proved, k-induction at depth 16 | `timeline_overlap` |
| The same, scheduler running | whole `mo_timeline` with a small calendar | bounded, depth 14 | `timeline_overlap_calendar` |
| The walkers' block stream meets its contract (blocks in order, every reservation covered by what placement saw, releases in order) | placement and release walkers alone | bounded, depth 8; covers reach a release and a swap by step 6 | `timeline_walkers` |
| The four non-overlap properties and about 35 invariants, placement against the contract | `mo_timeline` with the walkers cut to free outputs under the contract | bounded, depth 10; covers reach a pass, a fixed burst and a trim at steps 12, 18 and 21 | `timeline_cut` |
| Every grant within its window, legal, and empty if a poll | `mo_dba` with refill rates, context RAM cut to one watched LLID, refill unit cut to its contract | proved, k-induction at depth 4 | `dba_pipeline` |
| One grant in service per LLID (`one_in_service_a`) | same | proved, k-induction at depth 4 | `dba_service` |
| Refills credit no more time than has passed, within 2^21 TQ of an activation | same | proved, k-induction at depth 4 | `dba_refill_time` |
| Refill exactly min(depth, tokens + rate x elapsed + refund) | `mo_dba_refill` | proved, k-induction at depth 4 | `dba_refill` |
| No dynamic grant above its tokens (`within_tokens_a`), with the other DBA properties | whole `mo_dba`, refill rates of zero | bounded, depth 25 | `dba_grant` |
| The enable's table walk never finishes before the derived values | `mo_config_check` and `mo_registers_derive` | proved, k-induction at depth 4 | `registers_derive` |

Every property is also concurrent SVA run in Verilator on two seeds. In
the last `.ci/run` the whole target took 231 s, its tasks running side
by side, the slowest `timeline_overlap` at 227 s.

`make model` (outside CI) runs both protocol models on the reworked
registration and DBA pipelines: registration with one LLID (39,044 states,
4 s) and with two (227,214 states, 29 s), the DBA pipeline with one LLID
(954,792 states, 177 s) and with two (1,450,872 states, 194 s), with no
error and every cover reached. `doc/protocol_models.rst` says what each
configuration leaves out to fit five minutes.

`make coverage` runs in CI on the data of the instrumented test run: 99.0%
of the 2,257 line and branch points of `rtl/`, 96.8% for the TDMA build's
files and 95.5% for the OFDMA build's, every cover point hit with no known
miss, the exclusions of `dv/coverage/exclusions` each with its reason, and
all 74 of the test plan's cover points collected.

`make mutants` runs the 50 deliberate faults of `dv/mutants/mutants.tsv`
against their unit tests: 46 are killed, two (m003 and m058) are proved
equivalent by SymbiYosys miters, and two (m026 and m031) survive, each
waived with its reason in the table.

Synthesis with the OpenROAD flow on ASAP7 at 3.2 ns, before placement and
without wire delay (`make synth`, `make synth LIST=ofdma` for the OFDMA
build, and `TOP=<unit>` for one unit):

| Build | Cells | Worst setup slack, slow corner | Worst setup slack, fast corner |
|---|---|---|---|
| TDMA `mo_top` | 265,032 | 1,166.3 ps | 1,967.2 ps |
| OFDMA `mo_top` | 293,429 | 1,266.5 ps | 1,942.5 ps |

Both rows are the current RTL and constraints. The TDMA netlist holds 17
macros and the OFDMA netlist 23. At the slow corner the TDMA build's worst
path runs from a read pointer of the GATE builder's immediate queue to the
enable of its timed-queue macros, and the OFDMA build's from `us_in_sof_i`
into the upstream parser's FCS check.

`syn/README.rst` has every unit's row, with the RTL version each was
measured on. `mo_ram_sp` keeps stores of up to 4,096 bits in flops and
tiles larger ones from the platform macro of least area. `mo_timeline` is
67,074 cells, measured on earlier RTL (`make -C syn synth
TOP=mo_timeline`, 833.3 ps of slack at the slow corner).

Layout (`make pnr`, outside CI) runs unit by unit, because the whole top is
over 250,000 cells: every unit of `mo_top`, with the timeline taken stage by
stage, from one config and SDC (`make -C syn pnr TOP=<unit>` runs one unit,
and `make pnr LIST=ofdma` the OFDMA build's own units). Every port of a unit
carries a 10 fF load and a `BUFx2` driver, and the unit's `rst_ni` is timed
as the output of the top's reset synchronizer, so recovery and removal are
checked at every asynchronous pin. On the current RTL and constraints 18 of
the 19 units of the TDMA partition route every net with no router DRC
violation, no slew or capacitance violation and positive setup, hold,
recovery and removal slack at both corners, and so do the OFDMA allocator,
its RTT arbiter and the OFDMA variant of the timeline's input stage. The
tightest is the GATE builder, with 77.6 ps of setup slack at the slow corner
on a path from `now_i` to the enable of its timed-queue macros.
`mo_config_tables` routes clean but fails on six pins over the slew limit,
so `make pnr` does not pass yet (see the known issues). `syn/README.rst` has
the figures.

`make gate` (outside CI) simulates the synthesized netlist of the whole top.
For the top-level test (`make gate GATE_RUNS=top`, with `LIST=ofdma` for
the OFDMA build) Yosys builds the cells from their Liberty functions and
flattens the netlist into one module, which Verilator builds with the
harness of `dv/top`. On the netlists of the current RTL,
`one_onu_end_to_end` (TDMA, 550,417 cycles) and `ofdma_three_onu` (OFDMA,
1,588,885 cycles) pass with the checks of the RTL run, and every figure
they print is the same as in a run of the RTL with the same seed.
The builds took 541 s and 589 s on a loaded machine and peaked at
3.8 GB. The run from X in Icarus (`make gate GATE_RUNS=x`) passes on both netlists: over 4,448 cycles
after reset every control output is known from the first cycle, with
`STATUS.INIT_DONE` read at cycle 259 and six downstream frames passed
through. The upstream start, end and FCS-error outputs are unknown for 3
to 4 cycles inside reset only.
Both runs are without delays, on the netlist before placement, and one
top-level test per build has run on it. `syn/README.rst` has the build and
run figures.

## Known issues

Features and figures not reached yet, so this version is not released:
- Layout: `make pnr` fails on `mo_config_tables` (53,913 cells, routed
  whole), whose routed run has every net routed, no router DRC violation and
  positive slack at both corners, but six pins over the 320 ps slew limit at
  the slow corner, the worst at 411.4 ps on a buffer that placement
  inserted. A run with a wider slew margin was not made, because detailed
  routing of this unit took 22.4 GB and about two hours. The OFDMA build's
  partition has routed rows for the allocator, its RTT arbiter and the
  timeline's input stage only, and the OFDMA variants of the configuration
  tables, GATE builder, burst monitor, registers and four timeline stages
  have no run. The whole partition has not run as one `make pnr`. Sign-off
  is at zero slack with no clock uncertainty, and both corners read the same
  nominal parasitics. The wiring of `mo_top`, its reset synchronizer and the
  registers of `mo_timeline` outside its stages are placed in no run, and
  the buffer tree from the reset synchronizer to the units is timed in no
  run, resting on each unit's 640 ps input budget.
- Formal: non-overlap with the scheduler running is bounded: the whole
  timeline to depth 14, the walkers against their contract to depth 8 and
  the placement against that contract to depth 10, none of which reaches a
  fixed burst, trim or pass. The cut proof's induction, the `induction`
  task of `formal/timeline_cut.sby`, is outside CI and does not close. The
  cut proof assumes the tail stays within 2^25 TQ of `now` and a release
  leaves the release path within 2^23 TQ. The DBA's token bound with refill
  rates is not proved. Its induction is outside CI
  (`sby -f formal/open/dba_tokens.sby`) and has not finished in any run, so
  the bound rests on a bounded check to depth 25 with rates of zero and on
  the Verilator run.
- OFDMA: these TDMA top-level tests have no OFDMA twin:
  `one_onu_end_to_end`, `restart_poll`, the four random mixes, the three
  token tests (`low_rate_tokens`, `token_conformance`,
  `excess_redistribution`), `trim_and_refund`, `deregistration_fixed_rogue`,
  `sched_stop_fixed`, `watchdog_under_load`, `discovery_after_swap`,
  `jumbo_late_polls_near` and the calendar swap tests
  (`calendar_swap_mid_period`, `second_swap_calendar`,
  `calendar_handover_loaded`). `ofdma_enable_refused` runs only the OFDMA
  rules of `enable_refused`. The test plan gives each one's reason.
  `ofdma_drift_alarm` does not register the drifted ONU again.
- CI time: `.ci/run` prints the wall time of each part. The last run took
  2,714 s of wall time on 8 cores, most of it in the tests (1,817 s) and the
  mutants (641 s). Layout runs shared the machine for its first ten minutes.
  Earlier runs took 1,471 to 1,838 s. It has not been run on a two-core
  machine, where it is expected to take well over that.

Weaknesses found by the tests or by reading the design, not yet fixed:
- In none of the eight swaps of `discovery_after_swap` did a REPORT reach
  the timeline while the walker read the new bank's block, so the wait
  behind that read is measured only by the `timeline_directed` unit case
  in the results.
- `placement_ahead_a`, which replaced the cover point `step_held_c`, held
  in every test that contains the timeline (the four timeline runs,
  `timeline_ofdma`, the Verilator runs of the running overlap check and
  every top-level test of both builds), including a directed case that
  holds the GATE builder off across a period's end. It is argued in the
  specification and not proved.
- A calendar whose last reservation lies within the join distance of the
  next period's first gives two blocks, so a placement can pass both where
  one gap would have held it.
- A moved grant is placed again at its full size and is not trimmed, so a
  move longer than every gap of a calendar swapped in after its first
  placement would pass block after block, and the requests behind it would
  wait (found by reading, not tested).
- A member cancel names its slot with a 4-bit generation, so a stale cancel
  is recognised only while the member ring has wrapped fewer than 16 times
  since its GATE (8,192 members, at least 16,384 cycles).
- The OFDMA calendar model counts a period near the calendar's enable or
  final swap in its placement rule only once a reservation GATE shows that
  the bank served it, so a period whose groups all lack an active member is
  left out of that check.
- `calendar_handover_loaded` takes the tail from the GATEs sent by the
  boundary, which leaves out a grant placed just before it whose GATE
  leaves after it, and does not add the RAM refresh to the hand-over bound,
  taking it to end long before the walkers change banks. Neither was
  measured.
- The REPORT flood of the other top-level tests puts its REPORTs 4 TQ
  apart, 80 bytes on the line, 4 bytes closer than the preamble and gap
  that the PCS model gives every other frame. `watchdog_under_load` uses
  5 TQ. One MPCPDU every 16 cycles, the rate of the walk bound, is more
  than the line carries, and only the `registration` unit test reaches it.
- The random mix's GATE move phase polls the idle LLIDs every 32,000 TQ
  and raises the watchdog timeout for its duration, so no GATE move is
  tried at the mix's own poll interval.
- In the OFDMA build a reservation member whose GATE the builder dropped
  late stays in the allocator's reservation ring and counts its frame's
  result, while the OFDMA model leaves a member whose GATE never left out
  of the frame. No OFDMA top-level test drops a reservation GATE late, so
  the two have not been compared there.
- The damage of a running reservation burst (a bad frame in a discovery
  window or an overlapping start) is still judged by the member that
  pushed the frame's entry, so a frame whose first sending member was
  deregistered gives no damaged-fixed pulse for it. The verdict's
  damaged-fixed pulse that waits a cycle behind such a pulse is reached by
  no test.
- The swap check refuses a calendar whose first reservation lies closer to
  the active calendar's last one than the spacing rule, so software must
  change such a calendar through an intermediate swap (an empty calendar,
  for example), and fixed LLIDs lose at least one period of reservations.
  Across the hand-over only the spacing is checked, not the minimum-grant
  gap (found by reading).
- After a period skipped behind the tail, the walker's frontier is the
  boundary itself rather than 2 cycles before it. The tail is past it then,
  so by reading this is harmless, and no test targets it.
- The DBA proofs assume that a refund never carries an epoch that is not
  yet registered, and that an LLID sees fewer than 256 registration
  changes while one of its grants waits in the output queue. An 8-bit
  epoch that wraps would make such a stale grant look current (found by
  reading, not tested).
- A late head of a builder queue that is not blocked waits while a move is
  already in the move queue. If that move waits for the small queue held
  full by polls that are not late, behind a 9,600-byte frame, the second
  late head can pass its monitor window, its cancel is refused and its
  grant is lost, counted as a missing burst. It needs two REPORT-driven
  GATEs that one frame makes late (found by reading, no test reaches it).
- In the OFDMA build the allocator can hold a move for a reason of its own,
  a refund to the DBA for example. If it holds it past the 32-cycle drop
  wait while the move queue is full and the timeline holds up a queue whose
  late head waits, that head is dropped although the move would have gone
  out, and `drop_wait_long_enough_a` fails. No top-level test reaches a
  full move queue in the OFDMA build (found by reading).
- `jumbo_late_polls` leaves moves and placement to its own checks, because
  the model takes a poll placed ahead of a REPORT-driven grant and sent
  after its GATE for a late GATE that was not moved. The ONU model rounds
  each upstream frame up to 4 bytes while it is granted the reported bytes,
  so a last frame whose length plus 20 is not a multiple of 4 never leaves
  and its LLID never turns idle. The test sends only lengths that leave.
- The mux starts no data frame while a moved GATE is on its way back, for
  at most 255 cycles after the move. A GATE that comes back behind a late
  head waiting for the move queue is not offered when the hold ends, so
  a data frame can still go first, and after a refused cancel data waits
  2 cycles with no GATE coming (found by reading, not tested).
- Upstream fragments that start closer than 16 cycles apart can fill the
  parser's statistics FIFO, and a counter event that finds it full is lost,
  as the interface document says. No test sends them.
- `ds_stall_long` keeps discovery off during its stalls. Early runs with
  discovery on showed a `brx_reset_o` strobe with no burst expected, before
  the harness allowed for GATEs held inside a frame, and that setting was
  not run again.

Tests expected to fail are listed in `dv/known_issues.txt` as
`name: reason`. They still run and print `XFAIL`. This version lists
none.

## Building and testing

Every check runs from the repository root and writes to `build/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` (waivers with reasons in `rtl/lint/verilator.vlt`) and slang on each shipped file list, top `mo_top` |
| `make test` | every unit test in `dv/unit/` and the top-level tests in `dv/top/` on both builds, ending with `N passed, N failed` |
| `make elab` | Yosys `read_slang` of both builds with the RAM macros as black boxes, failing on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point counts of the tests, checked against 90%, the exclusions and the known misses of `dv/coverage/`; after `make test COVERAGE=1` it reads that run's data, and otherwise it runs the tests instrumented itself |
| `make formal` | the SymbiYosys runs of `formal/` and their SVA in Verilator, one line per property with its depth and result, failing on any that does not reach it |
| `make model` | the Murphi protocol models in `model/` (needs rumur; not run in CI) |
| `make mutants` | every deliberate fault of `dv/mutants/mutants.tsv` applied to its own copy of the tree and run against its unit test (`dv/mutants/README.rst`) |
| `make all` | lint, test, elab and mutants |
| `make format` | Verible formatting of `rtl/` in place with the house settings |
| `make synth` | OpenROAD flow synthesis on ASAP7 and timing at the slow and fast corners before placement, `LIST=ofdma` for the OFDMA build, `TOP=<unit>` for one unit (not run in CI) |
| `make pnr` | the flow through detailed routing with the routed checks, unit by unit over the layout partition, or `TOP=<unit>` (not run in CI) |
| `make gate` | the synthesized `mo_top` in the top-level harness (Verilator) and from X (Icarus), `LIST=ofdma` for the OFDMA build, synthesizing first when the netlist is older than the sources (not run in CI) |

`.ci/run` is what CI runs. It installs make, g++, python3, perl, mawk and
coreutils from Debian when they are missing, and ccache if it can, and
stops unless `verilator`, `verilator_coverage`, `slang`, `yosys`,
`yosys-abc`, `sby`, `yices-smt2` and `bitwuzla` are on the path. It then
runs lint, the tests once with coverage instrumentation, elab, formal, the
coverage report and mutants, each as its own make. The last run, on a clean
clone of the current RTL, passed every part, with 112 tests passed, no
known failure and none failed.

The top-level tests of both builds share one pool of processes, the longest
first. `make test` prints the figure lines of the top-level tests and a
line with the twelve longest of them and their times, then a result line
for every test (`PASS`, `FAIL`, `XFAIL` or `XPASS`), and ends with
`N passed, N failed`.

Simulations use `--x-assign unique --x-initial unique`. The unit tests take
their seed from `SIM_SEED` (1 by default), and each top-level test has its
own fixed seed in `dv/top/Makefile`.
