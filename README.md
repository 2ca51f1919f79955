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
| Registration | `mo_registration`, `mo_discovery`, `mo_llid_pool` | periodic discovery windows with backoff, lowest free LLID with a new epoch, REGISTER, REGISTER_ACK grant and timeout, watchdog, every deregistration cause |
| Ranging | `mo_ranging` | RTT in cycles from every MPCPDU, reference RTT, drift alarm, RTT look-up |
| DBA | `mo_dba` | context RAM, plain limited service with a strict-priority queue split, one grant in service with its tag, pending request, completions, idle polling sweep |
| Timeline | `mo_timeline` | bytes to TQ, burst overheads, placement on the tail with the ONU start rounded up to a whole TQ, discovery windows, moves |
| GATE builder | `mo_gate_builder` | descriptor queues, epoch and latest-egress checks, moves and drops, GATE, discovery GATE and REGISTER frames |
| Downstream mux | `mo_ds_mux` | frame-boundary insertion at phase 0, timestamp, CRC-32 and FCS |
| Burst monitor | `mo_burst_monitor` | expected-burst list, on-time, early, late, missing, rogue and stale bursts, discovery windows and collisions, `brx_reset_o` |
| Statistics | `mo_statistics` | per-LLID counters in RAM with one read-modify-write pipeline |
| Registers and tables | `mo_registers`, `mo_config_tables` | AXI4-Lite slave, configuration, global counters, interrupts, shadowed service-level and LLID tables with swap and refresh |

The software register header is `sw/mo_regs.h`. The documents are in `doc/`:
the specification, the interface (ports, messages, registers and the outcome
wherever two requests meet), the design review table, the test plan and the
protocol models.

## Results

Figures printed by `make test` (top-level tests in `dv/top`, fixed seeds):

| Figure | Target | Measured | Test |
|---|---|---|---|
| REPORT last byte to GATE first byte, idle downstream | at most 300 cycles | min 28, mean 30.1, max 33 cycles over 67 REPORTs, 8 ONUs | `fast_grant_idle` |
| Same, 256 LLIDs registered, REPORTs during runs of 224 to 256 poll GATEs | at most 300 cycles | max 154 cycles over 387 REPORTs | `fast_grant_256` |
| Same, 9,600-byte downstream frames | 300 cycles plus the rest of the frame in flight | 0 cycles beyond the bound, max 2,397 cycles over 67 REPORTs | `fast_grant_loaded` |
| Gap between bursts, 64 backlogged LLIDs over 2 ms | guard within 1 TQ (5 cycles) | guard + 0 to 4 cycles, 381 bursts | `saturated_upstream` |
| Granted time, same run | at least 97% of the guard-limited ideal | 99.86% | `saturated_upstream` |
| Drift alarm | 40 ns drift raises it, none without drift | 41.6 ns raises it, 9.98 ms without drift raises none | `drift_alarm` |
| Rogue burst | flagged within one cycle | rogue event 1 cycle after `us_burst_start_i`, `irq_o` 3 cycles later | `rogue_burst` |
| Registration, 0 to 20 km, colliding windows | every ONU registers | 16 ONUs, 6 windows, 2 collisions, backoff up and down | `registration_20km` |
| One ONU end to end | at least 1 ms | 37 bursts in 1.1 ms, MPCP clock wrap inside the run | `one_onu_end_to_end` |

Synthesis with the OpenROAD flow on ASAP7 at 3.2 ns, before placement and
without wire delay (`make synth`, and `make synth TOP=<unit>` for one unit;
`syn/README.rst` has every unit):

| Block | Cells | Worst setup slack, slow corner | Worst setup slack, fast corner |
|---|---|---|---|
| `mo_top` | 173,325 | 1,286.2 ps | 1,979.9 ps |

The worst path at the slow corner runs through the GATE builder's queue
pointers. The per-unit figures in `syn/README.rst` were measured before the
last changes to the GATE builder, mux, burst monitor, statistics and
registration. Only `mo_ranging` has been taken through layout
(`make pnr TOP=mo_ranging`): every net routed, no router DRC violation, and
positive setup and hold slack at both corners.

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
- The enable checks, the swap checks and their refusals. `SCHED_RUNNING` means
  enabled with every reset walk done.
- The coverage, formal and mutant CI targets, layout of every unit but
  `mo_ranging`, and the gate-level run from X.

Tests not yet written: use cases 3, 5 and 6, the corner case of a discovery
window colliding with fixed grants, and the other planned tests of
`doc/verification.rst` (most need the calendar, the token buckets or OFDMA).
The DBA counterexamples of the protocol models are planned as directed tests.

Weaknesses found by reading the design and not yet fixed:
- A cancel from the GATE builder can reach a burst-monitor entry whose
  result is already decided: a late head waits while the builder's move
  register is full, or a stray burst matches the entry early. The cancel is
  then lost, and for a move the grant's tag completes twice. A stall loop
  between the timeline, a full builder queue and the move register is
  possible and not confirmed.
- In the DBA a REPORT waiting for room in the output queue blocks the
  completions behind it, so timeline backpressure also holds back the burst
  monitor's completions.
- The registration input queue holds four MPCPDUs. Long backpressure from
  the REGISTER path, or from ranging, the DBA and the timeline during a
  downstream stall at the full MPCPDU rate, overflows it. Only an assertion
  reports the loss, and no counter.
- Registration sends no per-LLID counter events, and a software
  deregistration is served by the watchdog walk, up to 1,024 cycles later.
- After the scheduler is restarted the DBA forces no poll, so an LLID whose
  REPORT was discarded while stopped waits for its poll interval.
- The macro path of `mo_ram_sp` has two read-select flops without reset, so
  its read data is unknown until the first read after reset.

## Building and testing

Every check runs from the repository root and writes to `build/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` (waivers with reasons in `rtl/lint/verilator.vlt`) and slang on each shipped file list, top `mo_top` |
| `make test` | every unit test in `dv/unit/` and the top-level tests in `dv/top/`, ending with `N passed, N failed` |
| `make elab` | Yosys `read_slang` of the whole design with the RAM macros as black boxes, failing on any latch, combinational loop, undriven or multiply driven net |
| `make model` | the Murphi protocol models in `model/` (needs rumur; not run in CI) |
| `make all` | lint, test and elab |
| `make synth` | OpenROAD flow synthesis on ASAP7 and timing at the slow and fast corners before placement, `TOP=<unit>` for one unit (not run in CI) |
| `make pnr` | the flow through detailed routing with the routed checks, `TOP=<unit>` (not run in CI) |

`.ci/run` is what CI runs: it installs missing Debian packages, checks that
Verilator, slang and Yosys are on the path, and runs `make lint test elab`.
Tests expected to fail are listed in `dv/known_issues.txt` as `name: reason`;
they still run and print `XFAIL`. Simulations use
`--x-assign unique --x-initial unique` and a fixed seed (`SIM_SEED=1`).
