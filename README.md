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
| GATE builder | `mo_gate_builder` and its submodules | descriptor queues with the check fields in flops and the rest of each GATE in RAM (a 32-entry timed queue in RAM for fixed GATEs), epoch and latest-egress checks, moves and drops, GATE, discovery GATE and REGISTER frames; in the OFDMA build, member GATEs from the allocator and reservation members |
| Downstream mux | `mo_ds_mux` | frame-boundary insertion at phase 0, timestamp and wait-time fill, CRC-32 and FCS |
| Burst monitor | `mo_burst_monitor` and its submodules | main and reservation expected-burst lists with cancel bits in RAM, on-time, early, late, missing, rogue and stale bursts, damaged fixed bursts, discovery windows and collisions, cancels taken or refused, `brx_reset_o` for both lists; in the OFDMA build, frame entries and one entry per reservation frame |
| Statistics | `mo_statistics` | per-LLID counters in RAM with one read-modify-write pipeline |
| Registers and tables | `mo_registers`, `mo_config_tables`, `mo_config_calendar`, `mo_config_calendar_check`, `mo_config_check`, `mo_registers_derive` | AXI4-Lite slave, configuration, interrupts, enable checks and the values they compute (bytes per TQ, release periods, bytes per block), shadowed service-level, LLID and calendar tables, swap checks of the calendar, swap at the boundary with the calendar hand-over to the walkers |
| OFDMA allocator | `mo_ofdma_allocator`, `mo_ofdma_sizer`, `mo_ofdma_members`, `mo_ofdma_rtt_arbiter` | OFDMA build only: block counts by reciprocal, one open frame of 64 blocks, contiguous block ranges, frames placed through the timeline, wait-time targets, member lists in RAM with per-member completion, cancel and move, the RTT look-up shared with the timeline's releases |

The software register header is `sw/mo_regs.h`. The documents are in `doc/`:
the specification, the interface (ports, messages, registers and the outcome
wherever two requests meet), the design review table, the test plan and the
protocol models.

## Results

Figures printed by `make test` (top-level tests in `dv/top`, fixed seeds),
TDMA build unless the test name starts with `ofdma_`:

| Figure | Target | Measured | Test |
|---|---|---|---|
| REPORT last byte to GATE first byte, idle downstream | at most 300 cycles | min 29, mean 31.3, max 34 cycles over 54 REPORTs, 8 ONUs | `fast_grant_idle` |
| Same, 256 LLIDs registered, REPORTs during runs of 224 to 256 poll GATEs | at most 300 cycles | max 161 cycles over 424 REPORTs | `fast_grant_256` |
| Same, 9,600-byte downstream frames | 300 cycles plus the rest of the frame in flight | 0 cycles beyond the bound, max 2,350 cycles over 76 REPORTs | `fast_grant_loaded` |
| Gap between bursts, 64 backlogged LLIDs over 2 ms, with real token rates | guard within 1 TQ (5 cycles) | guard + 0 to 4 cycles, 377 bursts | `saturated_upstream` |
| Granted time, same run | at least 97% of the guard-limited ideal | 99.88% | `saturated_upstream` |
| Fixed grants at a 125 us period for 10 ms, every other LLID of 256 backlogged | start within 1 TQ of schedule, and the 300-cycle bound for REPORT-driven GATEs | 80 periods, 447 fixed bursts within 2 cycles of schedule, longest release to GATE 25 cycles, REPORT-to-GATE max 46 cycles over 1,892 REPORTs | `fixed_grants_loaded` |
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
| OFDMA three-ONU example (use case 5), with 29 other backlogged ONUs | wait times equal the model's, symbols within two cycles of the frame time | the example's waits of 9,098, 5,978 and 2,858 TQ reproduced, every GATE's wait equal to the model's, arrivals within 2 cycles over 222 frames | `ofdma_three_onu` |
| OFDMA ONUs with equal RTTs | wait times differ by exactly the GATE spacing | equal to the spacing in 4 of 4 shared frames (spacing 48 to 11,243 TQ) | `ofdma_equal_rtt` |
| OFDMA member GATE made late by a 9,600-byte frame | other members complete, the moved grant is served in a later frame | 3 moves, 0 late drops, arrivals within 2 cycles | `ofdma_shared_frame_move` |
| OFDMA REPORT to GATE, 256 LLIDs | at most 300 cycles | max 162 cycles over 63 REPORTs | `ofdma_fast_grant_256` |
| OFDMA fixed reservations at a 125 us period for 10 ms, groups of one and three entries at 0 to 20 km, 29 backlogged LLIDs | every member's wait time equal to the model's, symbols within 2 cycles of the frame's arrival A (A* rounded up to a TQ edge), start within 1 TQ of schedule | 418 reservation GATEs in 220 frames, every wait equal to the model's, arrivals A - 1 to A + 2 cycles, largest offset from A* 5 cycles (1 TQ), from the exact schedule 4.5 cycles | `ofdma_fixed_frames` |
| OFDMA discovery windows over reservation frames | reservation frames served, windows keep running | 12 windows all over reservation frames, 88 reservation frames received, largest offset from A* 3 cycles | `ofdma_discovery_reservations` |
| OFDMA corner cases | timestamp wrap, all-zero REPORT, jumbo move with its tag, deregistration with members out, reset in traffic, live swap, rogue burst | each passes with the model's checks | `ofdma_timestamp_wrap_frame`, `ofdma_report_all_bits_zero`, `ofdma_jumbo_move_tag`, `ofdma_deregistration_outstanding`, `ofdma_reset_mid_traffic`, `ofdma_live_reconfiguration`, `ofdma_rogue_burst` |
| OFDMA enable checks | each bad OFDMA setting refused, a 65,535 TQ frame taken | 6 refused with nothing sent, the 65,535 TQ frame running 265 cycles after its enable | `ofdma_enable_refused` |

`make formal` runs in CI at four LLIDs. Burst non-overlap in `mo_timeline`,
every pair of bursts across the main and reservation streams, is proved by
k-induction at depth 16 with the scheduler stopped. With the scheduler
running and a small calendar it is a bounded check to depth 14 only, which
reaches no fixed burst, trim or pass, so those are checked in the Verilator
run of the same properties and in the unit and top-level tests. The DBA's
grant bound, with the token bound, is a bounded check to depth 25 with
refill rates of zero and narrowed widths. `formal/README.rst` has the run
times and what each run leaves out. `make model` (outside CI) was last run
for the DBA pipeline model after the token-bucket change, and the models
were not rerun after this version's area rework.

`make coverage` runs in CI on the data of the instrumented test run: 98.6%
of the 2,138 line and branch points of `rtl/`, every `MO_COVER` point hit
but the 7 known misses of `dv/coverage/known_misses` and the 9 exclusions
of `dv/coverage/exclusions`, each with its reason, and 51 of the test
plan's 71 cover points collected.

`make mutants` runs the 45 deliberate faults of `dv/mutants/mutants.tsv`
against their unit tests: 42 are killed, one (m003) is proved equivalent by
a SymbiYosys miter, and two (m026 and m031) survive, each waived with its
reason in the table. Eight rows were drawn for this
version from the reworked registration, GATE builder, burst monitor and DBA
files, and three rows left the table because their lines are gone (m019,
m025 and m037).

Synthesis with the OpenROAD flow on ASAP7 at 3.2 ns, before placement and
without wire delay (`make synth`, `make synth LIST=ofdma` for the OFDMA
build, and `TOP=<unit>` for one unit):

| Build | Cells | Worst setup slack, slow corner | Worst setup slack, fast corner |
|---|---|---|---|
| TDMA `mo_top` | 223,334 | 1,201.9 ps | 2,009.1 ps |
| OFDMA `mo_top` | 246,192 | 1,288.9 ps | 1,975.0 ps |

The worst path at the slow corner runs from the GATE builder's timed-queue
RAM to a queue counter. The TDMA top was 338,027 cells before this
version, and the four largest units came down as follows (`make -C syn
synth TOP=<unit>`): `mo_gate_builder` 98,915 to 15,660, `mo_registration`
46,226 to 34,079, `mo_dba` 47,246 to 34,337 and `mo_burst_monitor` 35,679
to 18,022. `syn/README.rst` has every unit's row.

Layout (`make pnr TOP=<unit>`) has been run for `mo_us_parser`, `mo_ds_mux`,
`mo_time_base`, `mo_timeline`, `mo_statistics`, `mo_config_tables`,
`mo_registers` and `mo_ranging` on earlier versions of the RTL (every net
routed, no router DRC violation, positive setup and hold slack at both
corners). `syn/README.rst` has those figures. The timeline, tables and
registers have changed since, and the reworked units have not been through
layout.

## Known issues

Features and figures not reached yet:
- Layout of the reworked units and of the whole top, and the gate-level run
  from X, have not been done on this version.
- Two units are past the 40,000 cells at which the release layout is to run
  unit by unit: `mo_timeline` (58,692 cells, with the calendar walkers and
  the release path) and `mo_config_tables` (48,416 cells, with both
  calendar banks and their checks in flops). `mo_ofdma_allocator` has
  35,835. None of the three was reworked for area yet.
- In the OFDMA build a reservation frame's arrival A is its scheduled
  arrival A* rounded up to a TQ edge, and members arrive within 2 cycles of
  A, so a reservation frame can start up to 6 cycles after A*, beyond the
  1 TQ (5 cycles) of use case 3. The largest offset measured is 5 cycles
  (`ofdma_fixed_frames`).

Weaknesses found by the tests or by reading the design, not yet fixed:
- Under traffic the placement walker can start a period more than one
  period beyond the later of the tail and `now + release_lead_tq` (38,453
  cycles past the tail with a period of 29,631 in the `timeline` unit test),
  because a request waiting on the frontier makes it read on until the next
  block closes. The specification's calendar hand-over section bounds it at
  one period, so the hand-over and `STATUS.SWAP_PENDING` can take up to one
  more period than it says. The unit test allows for it.
- Verilator 5.052 merges neighbouring inline `$urandom` calls differently
  in plain and coverage builds, so a testbench that fills fields with them
  runs different stimulus in the two. The `timeline` testbench draws through
  out-of-line functions for this reason; other testbenches were not checked.
- After a discovery window the placement walker reads up to 32
  reservations one a cycle, so a REPORT can wait longer than the 20 cycles
  the cycle budget allows for lower-priority work.
- With the scheduler stopped, a request already in the timeline is placed
  at the tail without looking at the reservations, so it could land over a
  released reservation still in the pipeline. This was found by reading and
  was not reproduced in simulation.
- The calendar hand-over makes `STATUS.SWAP_PENDING`, and so software table
  accesses, wait for the release walker. Under full load the tail can stand
  several service cycles beyond `now + release_lead_tq`, and the wait grows
  with it (about ten service cycles in `fixed_grants_loaded`).
- The burst monitor flags damage to a fixed burst even when its entry turns
  out stale at retirement. In the OFDMA build a reservation frame's entry is
  never stale, so a frame whose only sending member was deregistered after
  its GATE left is counted missing and raises the damaged-fixed pulse.
- `mo_timeline` starts its walkers from a horizon register that resets to
  zero, so a unit whose `sched_enable` is already high in the first cycle
  after reset starts them at the last boundary instead of after
  `now + release_lead_tq`. At the top the enable checks keep the scheduler
  stopped for hundreds of cycles after reset, so this was found by reading
  and shows only at the unit's ports.
- A fixed release reaches the timeline's push within 18 cycles in the
  `timeline` unit test with every receiver ready, which the test bounds at
  40. A trim whose receivers stay not ready can hold the output stage, and
  a release behind it, for up to 16 cycles plus the trim.
- OFDMA: a frame whose members were all cancelled keeps its expected entry
  and is counted as a missing burst; a member slot is reused once its frame
  completes, so a cancel after the frame's arrival would hit the wrong
  member; discovery GATEs carry no equalization margin; members send no
  per-LLID burst counters. Two reservation frames at the smallest spacing
  the swap check allows can end 5 x `guard_tq` - 3 cycles apart instead of
  5 x `guard_tq` + 1, and a gap between two groups takes a dynamic frame
  only with 1 TQ and 4 cycles more room than the check asks, so a calendar
  with no such gap holds dynamic frames back (both found by reading).
- Registration refuses a REGISTER_REQ picked while the REGISTER slots are
  full even if a slot frees before its decision, and its watchdog walk
  under load is computed to take up to 1,470 cycles for 256 LLIDs, not
  measured. Neither has a directed test.
- The GATE builder and the burst monitor keep small stores (12 and 32 rows
  of the builder, 256 words of 2 bits in the monitor) in 256-row macros,
  because `mo_ram_sp` offers no smaller macro.
- The formal runs are shallow: the running timeline check and the DBA check
  are bounded (depth 14 and 25) and the token bound runs with zero rates.
  The two-LLID DBA pipeline model runs without refunds and with the old
  read timing, and the DBA and registration models were not rerun after
  the area rework.
- The random mix reaches a GATE move on its two committed seeds only; on
  seeds 124 and 125 its move phase places no frame in time.
- The macro path of `mo_ram_sp` has two read-select flops without reset, so
  its read data is unknown until the first read after reset.
- 20 of the test plan's 71 cover points are harness counts with no
  `MO_COVER` in the RTL, so coverage does not collect them, and 7 cover
  points are listed in `dv/coverage/known_misses` with their reasons.

Tests that fail are listed in `dv/known_issues.txt` and run as `XFAIL`.
The list is empty in this version.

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
| `make pnr` | the flow through detailed routing with the routed checks, `TOP=<unit>` (not run in CI) |

`.ci/run` is what CI runs: it installs missing Debian packages, checks that
Verilator, slang, Yosys and SymbiYosys are on the path, and runs lint, the
tests once with coverage instrumentation, elab, formal, the coverage report
and mutants, each as its own make, printing each part's time. On a clean
clone of this version on 8 cores it took 1,783 s, of which the tests took
1,132 s and the mutants 472 s.
Tests expected to fail are listed in `dv/known_issues.txt` as `name: reason`;
they still run and print `XFAIL`. Simulations use
`--x-assign unique --x-initial unique` and a fixed seed (`SIM_SEED=1`).
