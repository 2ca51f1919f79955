# Mellen-OLT

Mellen-OLT is the upstream scheduling and control plane of one 10 Gb/s PON
port of an OLT, written in SystemVerilog for one 312.5 MHz clock on ASAP7. It
sits between the port's MAC-side frame streams and the PCS, passes payload
frames through, and inserts and extracts MPCP control frames in a house
dialect. Every REPORT becomes a grant size, a place on the upstream timeline
and a GATE on the downstream stream in hardware, with no firmware in the loop.

```
                 +---------------------------------------------------------------+
 us_in (PCS) --->| us_parser --> registration --> ranging --> dba --> timeline    |
                 |     |   payload      |   ^          ^        ^        |   |    |
 us_out (MAC) <--|-----+   (fixed       |   | drift    | RTT    |compl.  |   v    |
                 |          latency)    v   |          +--------+--+  gate_builder|
 us_burst_* ---->| burst_monitor <------+---+-------------------+  |      |       |
 brx_reset_o <---|   (expected bursts, classification, strobe)   |  |      v       |
                 |                                               +--+-- ds_mux ---|--> ds_out (PCS)
 ds_in (MAC) --->|-----------------------------------------------------> (data)    |
                 | time_base   statistics   registers + config_tables (AXI4-Lite) |--> irq_o
                 +---------------------------------------------------------------+
```

## What is built

The TDMA build (`rtl/mo_tdma.f`, top `mo_top`) carries every unit's main path:

| Unit | Module | Built |
|---|---|---|
| Time base | `mo_time_base` | MPCP clock in TQ and cycle phase, software load while the scheduler is disabled, service-cycle boundary from a fractional period |
| Upstream parser | `mo_us_parser` | payload pass-through at a fixed 5-cycle latency, MPCPDU removal, FCS check, decode of REPORT, REGISTER_REQ and REGISTER_ACK, ingress stamp, six drop reasons with counters |
| Registration | `mo_registration` and its submodules, `mo_discovery`, `mo_llid_pool` | periodic discovery windows with backoff, lowest free LLID with a new epoch, REGISTER, REGISTER_ACK grant and timeout, watchdog, every deregistration cause, software deregistration in 4 cycles, an input that never waits for the REGISTER path |
| Ranging | `mo_ranging` | RTT in cycles from every MPCPDU, reference RTT, drift alarm, RTT look-up |
| DBA | `mo_dba`, `mo_dba_decide`, `mo_dba_finder`, `mo_dba_sweep`, `mo_dba_split` | context RAM, plain limited service with a strict-priority queue split, one grant in service with its tag, pending request, completions, output credits with waiting requests and a round-robin issue operation, so no input waits for the timeline, idle polling sweep with a poll pass after each restart |
| Timeline | `mo_timeline` | bytes to TQ, burst overheads, placement on the tail with the ONU start rounded up to a whole TQ, discovery windows, moves |
| GATE builder | `mo_gate_builder` | descriptor queues, epoch and latest-egress checks, moves and drops (a move waits for the burst monitor to take its cancel), GATE, discovery GATE and REGISTER frames |
| Downstream mux | `mo_ds_mux` | frame-boundary insertion at phase 0, timestamp, CRC-32 and FCS |
| Burst monitor | `mo_burst_monitor` | expected-burst list, on-time, early, late, missing, rogue and stale bursts, discovery windows and collisions, cancels taken or refused so every grant completes once, `brx_reset_o` |
| Statistics | `mo_statistics` | per-LLID counters in RAM with one read-modify-write pipeline |
| Registers and tables | `mo_registers`, `mo_config_tables`, `mo_config_check` | AXI4-Lite slave, configuration, global counters, interrupts, enable checks, registers locked while running, shadowed service-level and LLID tables with swap checks, swap at the cycle boundary and refresh |

The software register header is `sw/mo_regs.h`. The documents are in `doc/`:
the specification, the interface (ports, messages, registers and the outcome
wherever two requests meet), the design review table, the test plan and the
protocol models.

## Results

Figures printed by `make test` (top-level tests in `dv/top`, fixed seeds):

| Figure | Target | Measured | Test |
|---|---|---|---|
| REPORT last byte to GATE first byte, idle downstream | at most 300 cycles | min 28, mean 30.1, max 33 cycles over 54 REPORTs, 8 ONUs | `fast_grant_idle` |
| Same, 256 LLIDs registered, REPORTs during runs of 224 to 256 poll GATEs | at most 300 cycles | max 160 cycles over 417 REPORTs | `fast_grant_256` |
| Same, 9,600-byte downstream frames | 300 cycles plus the rest of the frame in flight | 0 cycles beyond the bound, max 2,350 cycles over 76 REPORTs | `fast_grant_loaded` |
| Gap between bursts, 64 backlogged LLIDs over 2 ms | guard within 1 TQ (5 cycles) | guard + 0 to 4 cycles, 382 bursts | `saturated_upstream` |
| Granted time, same run | at least 97% of the guard-limited ideal | 99.88% | `saturated_upstream` |
| Drift alarm | 40 ns drift raises it, none without drift | 41.6 ns raises it, 9.98 ms without drift raises none | `drift_alarm` |
| Rogue burst | flagged within one cycle | rogue event 1 cycle after `us_burst_start_i`, `irq_o` 3 cycles later | `rogue_burst` |
| Registration, 0 to 20 km, colliding windows | every ONU registers | 16 ONUs, 6 windows, 2 collisions, backoff up and down | `registration_20km` |
| One ONU end to end | at least 1 ms | 37 bursts in 1.1 ms, MPCP clock wrap inside the run | `one_onu_end_to_end` |
| Live reconfiguration, tables rewritten mid-cycle | no grant changes before the next cycle boundary, no REPORT lost | 19 grants on the old tables before the boundary, 59 on the new after it, no mismatch, 181 REPORTs all answered | `live_reconfiguration` |
| REPORT flood, 256 LLIDs, downstream held 78.7% of 200,000 cycles | no MPCPDU lost, 300 cycles plus the holds | 12,173 REPORTs all accounted for, 0 cycles beyond the bound | `mpcpdu_flood_ds_stall` |
| Restart of the scheduler | every idle LLID polled within one sweep pass | 16 LLIDs polled within 5,282 cycles of a 9,516-cycle bound | `restart_poll` |
| Bad configuration at enable | refused, no GATE sent | 10 of 10 refused | `enable_refused` |

`make coverage` (outside CI) runs every test again with Verilator's line and
user coverage. It measures 98.9% of the 1,409 line and branch points of
`rtl/`, and 90 of the 95 cover points are hit. The five others, and two
branch lines, are excluded as unreachable, each with its reason in
`dv/coverage/exclusions`.

`make formal` (outside CI, about 5 minutes) runs SymbiYosys at four LLIDs.
Burst non-overlap in `mo_timeline` (every expected burst starts no earlier
than the previous one's end plus the guard) is proved by k-induction at
depth 16. The DBA's grant bound (at most the window, an empty poll, one
grant in service per LLID) is checked to a bound of 36 cycles only, which
covers one round of grant, completion and next grant. Each property also
runs as concurrent SVA in a Verilator run with random legal inputs.

`make mutants` runs the 30 deliberate faults of `dv/mutants/mutants.tsv`
against their unit tests: 27 are killed, one (m003) is proved equivalent by
a SymbiYosys miter, and two (m026 and m031) survive, each waived with its
reason in the table.

Synthesis with the OpenROAD flow on ASAP7 at 3.2 ns, before placement and
without wire delay (`make synth`, and `make synth TOP=<unit>` for one unit;
`syn/README.rst` has every unit):

| Block | Cells | Worst setup slack, slow corner | Worst setup slack, fast corner |
|---|---|---|---|
| `mo_top` | 186,333 | 1,176.5 ps | 1,984.8 ps |

The worst path at the slow corner runs from registration's owed-REGISTER
vector to the LLID pool's free count. `syn/README.rst` has every unit.
Layout (`make pnr TOP=<unit>`) has been run for `mo_us_parser`, `mo_ds_mux`,
`mo_time_base`, `mo_timeline`, `mo_statistics`, `mo_config_tables`,
`mo_registers` and `mo_ranging`: every net routed, no router DRC violation, and positive setup
and hold slack at both corners.

## Known issues

Features of the specification that are not built yet:
- Token buckets, the minimum-grant rule and the excess pool in the DBA. The
  grant is the reported total capped by the window, so the testbench's "no
  grant beyond its tokens" check runs against the window only.
- The fixed-grant calendar, its walkers, reservations, trimming and token
  refunds. `mo_config_tables` reads zero for calendar accesses, the burst
  monitor keeps one 512-entry expected list instead of the specification's
  main and reservation lists, and registration's pending-grant check only
  refuses a count of zero.
- The OFDMA allocator and the OFDMA build (`rtl/mo_ofdma.f`). `mo_top`
  refuses `VARIANT_OFDMA` at elaboration. The GATE builder and mux carry the
  OFDMA fields and the wait-time fill, tested in their unit tests only.
- The enable and swap checks that belong to those parts (calendar order and
  gaps, reservation count, OFDMA block groups) and the values kept for them
  while the scheduler runs (bytes per TQ for trimming, release periods).
- The coverage and formal targets in CI (they run by hand for now), the
  grant bound beyond 36 cycles and the "grant at most its request" property
  in a proof (that one runs in Verilator only), layout of the units not
  listed in `syn/README.rst`, and the gate-level run from X.

Tests not yet written: use cases 3 and 5, the corner case of a discovery
window colliding with fixed grants, and the other planned tests of
`doc/verification.rst` (most need the calendar, the token buckets or OFDMA).

Weaknesses found by reading the design or by its tests, not yet fixed:
- `WATCHDOG_TIMEOUT` is not locked while the scheduler runs, so lowering it
  is not checked again against the active LLID table, and a limit that
  changes between a swap passing its checks and its cycle boundary is not
  checked again either.
- The enable checks start again when software writes a checked register
  during them. A version without that restart still passed the registers
  unit test, so the path is covered by reading only.
- Ranging takes 5 or 6 cycles per event and waits for the DBA to take each
  REPORT. At the specification's worst case of one MPCPDU every 16 cycles
  this leaves little margin, and the flood test reaches one every 20 cycles
  only, because ONUs start MPCPDUs on TQ edges.
- The burst-monitor unit testbench does not hold an entry pushed with a new
  epoch until that epoch's change has reached the monitor, so another random
  stream can make it expect a counter event for an entry the monitor rightly
  judges stale. The committed seeds do not reach this.
- The macro path of `mo_ram_sp` has two read-select flops without reset, so
  its read data is unknown until the first read after reset.

## Building and testing

Every check runs from the repository root and writes to `build/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` (waivers with reasons in `rtl/lint/verilator.vlt`) and slang on each shipped file list, top `mo_top` |
| `make test` | every unit test in `dv/unit/` and the top-level tests in `dv/top/`, ending with `N passed, N failed` |
| `make elab` | Yosys `read_slang` of the whole design with the RAM macros as black boxes, failing on any latch, combinational loop, undriven or multiply driven net |
| `make coverage` | every test again with line, branch and cover-point counts, checked against 90% and every cover point (not run in CI) |
| `make formal` | the SymbiYosys runs of `formal/` and their SVA in Verilator (not run in CI) |
| `make model` | the Murphi protocol models in `model/` (needs rumur; not run in CI) |
| `make mutants` | every deliberate fault of `dv/mutants/mutants.tsv` applied to its own copy of the tree and run against its unit test (`dv/mutants/README.rst`) |
| `make all` | lint, test, elab and mutants |
| `make format` | Verible formatting of `rtl/` in place with the house settings |
| `make synth` | OpenROAD flow synthesis on ASAP7 and timing at the slow and fast corners before placement, `TOP=<unit>` for one unit (not run in CI) |
| `make pnr` | the flow through detailed routing with the routed checks, `TOP=<unit>` (not run in CI) |

`.ci/run` is what CI runs: it installs missing Debian packages, checks that
Verilator, slang and Yosys are on the path, and runs `make lint test elab mutants`.
Tests expected to fail are listed in `dv/known_issues.txt` as `name: reason`;
they still run and print `XFAIL`. Simulations use
`--x-assign unique --x-initial unique` and a fixed seed (`SIM_SEED=1`).
