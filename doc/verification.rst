=========================
Mellen-OLT test plan
=========================

We verify the block with self-checking tests on fixed seeds, run by
``make test``. The hardest units have SystemVerilog testbenches of their own
under ``dv/unit/<name>``, and the whole block is tested through its ports by
a C++ Verilator harness under ``dv/top``. Expected values come from the
reference model, the ONU population model or an independent calculation in
the test, never from the design. The models and the tests are written from
the specification and the interface document, not from the RTL, and where a
test and the RTL disagree, the specification decides which one is fixed.

This plan lists the tests. Which of them run and pass is stated in the
README's results, and a test that fails stays in the suite and is listed
there as a known issue with its reason.

Top-level testbench
===================

Models
------

The harness drives every port of ``mo_top`` through models.

PCS, downstream
   A sink that accepts beats with ready gaps between and inside frames,
   decodes every control frame, and keeps the 8 TQ transmit latency, so it
   knows when each frame's first byte leaves the OLT.

PCS, upstream
   A source that delivers each ONU's burst with ``us_burst_start_i`` and
   ``us_burst_end_i`` at the arrival times its fiber distance gives, with the
   37-cycle receive latency. Where two bursts overlap it corrupts the data.
   It checks ``brx_reset_o`` against the arrival of every expected burst.

MAC
   A downstream source of random frames up to 9,600 bytes, and an upstream
   sink that checks every payload frame arrives unchanged, in order and 5
   cycles after it entered, and that no MPCPDU ever appears.

Software
   An AXI4-Lite driver that uses the C register header, and an interrupt
   monitor that reads and clears the causes.

ONU population
   ONUs at distances from 0 to 20 km with sub-TQ fractions, processing time
   with jitter, and bursty arrivals into eight queues. Each ONU follows the
   house dialect as the interface document gives it: clock loaded from
   timestamps, MPCPDUs on its TQ edges, discovery with random delay,
   REGISTER_REQ and REGISTER_ACK, a pending-grant queue of its declared
   depth, transmission at the granted start (or after the wait time) with
   the granted bytes from each queue, and a REPORT first in every burst. It
   checks that each GATE arrives before its processing deadline. In both
   builds a test can step an ONU's upstream delay, add frames behind its
   REPORT, or have it send a second REPORT or fill its grant with REPORTs.

Reference model
   A transaction-level model of the scheduler in C++, with the sizing,
   token, placement, reservation and OFDMA rules of the specification. It is
   fed with the REPORTs, completions and times the harness observes, and its
   GATE contents, start times and wait times are compared with the design's.
   Where the specification leaves an order free, the model accepts every
   outcome it lists.

Calendar
   The calendar model turns the active calendar into a scheduled arrival
   ``A* = boundary k + 5 x phase`` cycles for every reservation of every
   period the walkers serve, and checks that each owed reservation gets
   exactly one GATE with the start time ``round_nearest(A* - RTT)``. In the
   OFDMA build each equal-phase group is one frame at ``A*``, its members
   take blocks in entry order from block 0, each member GATE carries the
   wait-time target ``round_nearest(A* - RTT)``, and the frame must keep
   every dynamic frame out of its receiver time. The TDMA and OFDMA builds
   have a model each (``calendar_model`` and ``ofdma_calendar``).

Checks in every top-level test
------------------------------

* No two bursts overlap at the receiver, guard time included.
* Every GATE reaches its ONU before the processing deadline: ``S - T`` is
  at least ``proc_margin_tq`` in the TDMA build, and the wait time, or for a
  discovery GATE its start time less its timestamp, is at least
  ``proc_margin_tq + eq_margin_tq`` in the OFDMA build.
* No grant exceeds the tokens its LLID had when it was sized.
* Every registered LLID is granted within its service-level interval.
* No non-fixed ONU holds more than one dynamic or poll grant, and no ONU
  holds more grants than it declared.
* No GATE is sent for a stale epoch.
* Every control frame has a good FCS and every field the model expects.
* Every expected burst gets its receiver strobe within one cycle of
  ``brx_lead_cycles`` before its real arrival.
* Payload frames pass unchanged at a fixed latency in both directions.
* The per-LLID and global counters equal the model's counts at the end.
* Assertions are on, and a failed assertion fails the test.

Each test prints the figures it measures, such as the worst REPORT-to-GATE
latency, the worst gap error and the granted fraction.

Unit tests
==========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``ram_sp``
     - write and read at every address, read data held after cycles that
       are not reads, and the same results through the macro models, with
       one shape kept in flops at the 4,096-bit limit and one shape for
       each macro of the platform table, whose tiles are checked to hold
       the written words
   * - ``fifo``
     - push and pop in random order against a queue model, full and empty
       flags, handshake rules, ready low in and just after reset
   * - ``reset_sync``
     - asynchronous assertion and release after two edges, for releases at
       every point of the clock period
   * - ``crc32``
     - the FCS of random frames of every length against an independent
       bitwise CRC, the standard check value, and the residue of good and
       corrupted frames
   * - ``us_parser``
     - classification, every drop reason and their priority, truncation by
       burst end and by a new start of frame, the 5-cycle pass-through, the
       arrival stamp and its 37-cycle offset, decode of every message field
   * - ``ds_mux``
     - control before data at frame boundaries, starts only at phase 0,
       withdrawal of an unaccepted first beat, timestamp and wait-time fill,
       FCS, ready low inside frames, discard after reset until a start of
       frame, no data frame started while a moved GATE is coming, and 20
       control frames offered 45 beats before the end of a 9,600-byte
       frame that turn late and move before it ends, each starting at the
       PCS before the next data frame and within 68 cycles of its move (a
       return after 60 cycles plus the mux's 8)
   * - ``time_base``
     - TQ and phase counting, time load only while stopped, boundaries
       within one cycle of k periods over a long run at 125 us, wrap of the
       clock, the exact last boundary (origin plus k periods in TQ with 8
       fraction bits) and its pulse in the cycle that time falls in
   * - ``timeline``
     - the placement formulas against an independent calculation, gaps of
       guard to guard plus 1 TQ, rounding, moves, stalls and the input
       priority with the calendar off. With random calendars, RTTs, LLID
       states and load: each reservation released once and in arrival
       order, its GATE and entry field by field, A within 2 cycles of A*
       with S rounded to nearest, pushed at most 500 cycles after its
       release time (2,700 under backpressure), nothing sent for an
       inactive LLID, no two bursts at the receiver closer than the guard
       (a reservation inside a discovery window excepted), every dynamic
       placement, trim and refund against a block model written from the
       specification, at most one pass per placement, grants longer than
       every gap served, placements far beyond ``now + release_lead_tq``,
       bank changes taken from one recorded period by both walkers, the
       hand-over bound, idle latency with the calendar running, and a reset
       with the scheduler left enabled (the release walker on the active
       bank from the first cycle after it, and grants placed afterwards).
       Directed cases: a stop with a release in flight, the walker bound at
       a swap, a request behind a discovery window over a full calendar,
       both long after the start and right after a swap to a full bank (38
       cycles from offer to push), a calendar whose only gap is at the swap
       check's minimum (a grant in it in every period), the release walker
       held at a period's end while the placement walker cannot close its
       last block, an enable high after reset, a release behind a trim, a
       reservation at phase 0 of the walkers' first period (a grant whose
       burst and guard would end at that boundary, and a tail 1 cycle before
       a boundary) and a grant longer than two periods and the release lead
       over an empty calendar with six grants behind it (from now, at a
       tail ahead of now, saturated with the 125 us period, and across a
       swap to an empty bank with the hand-over bound). The test runs as four tests of its own, ``timeline_basic`` (no
       calendar), ``timeline_directed``, ``timeline_calendar`` (random
       calendars) and ``timeline_calendar_windows`` (tail far ahead,
       discovery windows, bank changes, hand-over, light load, reset while
       enabled), each with the coverage goals of its part
   * - ``ranging``
     - RTT in cycles, reference and current RTT, drift at and below the
       threshold, one alarm per registration, look-up latency and priority
   * - ``us_path``
     - the parser, registration and ranging together at the worst MPCPDU
       rate. Back-to-back 64-byte MPCPDUs arrive one every 16 cycles for
       480,000 cycles, mostly REPORTs from registered LLIDs, with
       REGISTER_REQs inside discovery windows, REGISTER_ACKs, nacks and
       software deregistrations mixed in. The timeline looks up RTTs every 2
       cycles, and the DBA takes a REPORT at most every 16 cycles (a
       one-cycle window on a fixed grid, 16 cycles after each, a random wait
       or at once). Every MPCPDU is decoded with its arrival stamp exactly
       37 cycles before its first beat, every REPORT reaches the DBA in
       order with its fields, every activation, deregistration, REGISTER and
       REGISTER_ACK grant comes out as the model gives, and every look-up
       returns the RTT last written or one on its way, with every entry
       exact at the end.
   * - ``gate_builder``
     - queue priority and the urgency margin, epoch and active checks,
       lateness and the action for every kind, moves and cancels, a move
       held for the monitor's answer and dropped after a refusal, random
       traffic with refused cancels, a late dynamic head moved at once
       while the small queue holds up the timeline and a second one waiting
       for that move, the stall between a full queue and the move queue, a
       held late poll moved into the move queue's second entry, dropped and
       counted when both entries are stuck past the drop wait, and moved
       when the timeline takes the oldest move within it,
       ``ctl_coming_o`` every cycle against the testbench's count of moves
       out (held from a move until the moved GATE is offered again, 255
       cycles for a lost move, 2 for a refused cancel), every frame field
       of every message,
       ``register_sent_o``, a near and a far ONU's fixed GATEs each leaving
       within the builder's latency of its release in arrival order, 32
       fixed GATEs held in the timed queue while the mux is busy and a 33rd
       refused, fixed GATEs made late by a downstream frame dropped and
       counted, never moved, and in the OFDMA build every cancel of a
       dynamic, poll or REGISTER_ACK GATE sent to the allocator and its
       answer taken from there, and a member GATE and a timeline GATE for
       one queue in one cycle, where the member waits a cycle and leaves
       second
   * - ``burst_monitor``
     - fixed and other entries interleaved on both lists against the
       testbench's model, on time, early, late, missing, rogue and stale
       for every kind, starts in the windows of both heads, missing and
       rogue bursts and their timing, cancels on both lists with and
       without drop, cancels at, after and one cycle before a match, an
       expiry or a retirement (taken or refused, one completion per grant),
       stale entries, discovery windows with reservations inside,
       collisions, damaged fixed bursts from results, bad frames and
       overlaps, strobes of both lists to the cycle, completions in the
       order of each list, both lists full, entries of a new epoch held
       until the epoch change has reached the monitor, an overlap that is
       early for the next fixed entry, which waits a cycle for the overlap's
       pulse (with a main front that waits with it), an overlap after a bad
       frame that adds no second pulse, and cancels in the cycle after the
       push while the cancel words are cleared after reset and in the cycle
       after a read ahead, with both lists then filled past their depth
   * - ``registers``
     - AXI4-Lite handshakes with address and data in either order, reset
       values, read and write of one register in one cycle, write-one-to-
       clear with a set in the same cycle, ``irq_o``, SLVERR, an access in
       the first cycle after reset (an enable among them, which then waits
       for the reset walks), the table and counter protocols, each enable
       check failing alone with its boundary value passing, a checked
       register written during the checks, an enable cleared during its
       checks, every read-write register written while the scheduler runs
   * - ``config_tables``
     - the swap checks rule by rule with their boundary values, refusals
       leaving both banks as they were, a limit changed during the check
       walk, swap and refresh with look-ups at the DBA's highest rate,
       software access during a swap, second swap commands merged while
       checking and while waiting and taken after a refresh, the
       active-bank walk of the enable (its bound, a limit changed mid-walk,
       a restart by a swap), and on the check walk of the OFDMA build six
       frames at the smallest spacing with the one gap that takes a dynamic
       frame (2L + 2 guards + 3 TQ) across the period's end and in mid-period,
       each accepted, and each refused when 1/256 TQ or 1 TQ short. In both
       builds a shadow bank whose first reservation is exactly at the
       spacing from the active bank's last one is accepted, and refused
       1 TQ closer. A swap that has passed and waits for its boundary is
       refused when laser on rises from 8 to 108 TQ, in the OFDMA build
       when the frame grows from 64 to 128 symbols, and when the scheduler
       starts and the reservation count no longer fits. A re-check still
       running at a boundary lets that boundary pass, and the swap takes
       the next one with the block starts of the new limits
   * - ``statistics``
     - read-modify-write against a counter model, forwarding for
       back-to-back events of one LLID, consistent reads during updates,
       the reset walk
   * - ``reg_header``
     - the C register header against ``mo_reg_pkg``, address by address and
       field by field
   * - ``dba``
     - limited-service sizing and the strict-priority split, grants in
       service and the pending request, completions with stale tags and
       epochs, moves, deregistration meeting REPORTs and completions, the
       sweep, the same-LLID stall, refunds, throughput, the REPORT-to-grant
       latency, the timeline held for 8,000 cycles with REPORTs at the full
       MPCPDU rate, grants waiting for an output credit and served by the
       issue operation, restart passes. Its model refills both buckets at
       every operation on an active context, sizes assured and best-effort
       grants with the minimum-grant rule and keeps the excess pool, with
       service-cycle boundaries every 100 to 40,000 cycles, slow rates and
       shallow depths in the random tables, and calendar counts for the
       fixed class. Every grant is compared field by field and every
       context word, buckets included, after each drain.
   * - ``dba_cases``
     - directed cases at the ports of ``mo_dba``: counterexamples 4 to 8 of
       the DBA pipeline model, the output held full for 5,000 cycles while
       REPORTs and completions keep arriving, and the polls after a restart
       (the protocol models document lists each case), then the service
       levels, listed below
   * - ``registration``
     - LLID states, the pool, epochs, every deregistration cause and their
       meetings, the watchdog walk, discovery backoff, the REPORT-to-range
       latency, a software deregistration within 8 cycles wherever the walk
       is, a software deregistration meeting a REGISTER_ACK (both orders
       seen) and a watchdog expiry at every offset, REGISTER_REQs refused
       without a frame while the builder is stopped and REPORTs keep
       flowing, a REGISTER_REQ served by a REGISTER slot that frees while it
       waits for range room, a silent LLID deregistered within its timeout
       and the walk bound while every other LLID sends a REPORT every 16
       cycles, the protocol models' registration counterexamples, and the
       pending-grant check below, at and above the bound, with the calendar
       count driven right only in the cycle after the look-up
   * - ``ofdma_allocator``
     - block counts and trims with their refunds against an independent
       calculation, block ranges contiguous from block 0 and never
       overlapping in a frame, a new frame only for lack of room, a passed
       close or a move leaving its frame, wait-time targets and latest
       egress from random RTTs, the worked example's targets (9,136, 6,011
       and 2,886 TQ at A = 15,386, a fourth ONU at 6,011, ONU 3's latest
       egress at TQ 65) with the frame opened just before the TQ wrap,
       member completions with each member's tag and the frame's result,
       frames with no start, drops completed at once, moves placed in a
       later frame with their tag, cancels refused for resolved members and
       in the completion's own cycle, passed-through completions, 256 frame
       records and 512 members in use with allocation stalled for 400
       cycles, random backpressure on every output, resets in mid-traffic,
       the rate (at least 0.45 grants a cycle with 1-block grants), the
       grant-to-GATE latency, and three trimmed grants with the refund port
       held, where only the first GATE leaves until its refund is taken.
       Reservation frames of one to six members,
       some of another epoch, enter the reservation ring between the dynamic
       traffic, and their completions (by entry) interleave with the frame
       completions. Each live member's result reaches its LLID, each verdict
       has ``reservation`` set with the frame's liveness and result (at
       least 10 frames live only through a member after the first), and the
       ring holds 256 members and then refuses more for 400 cycles
   * - ``timeline_ofdma``
     - the timeline in the OFDMA build: 4,000 frame requests with random
       lengths, leads and moves, placed from now or at the tail, each
       frame's entry of kind ``GRANT_FRAME`` with its record index, arrival
       on a TQ edge at ``max(tail, now + frame lead)`` rounded up, the tail
       at ``A + L + guard + 1 TQ``, the answer in the push cycle and no GATE,
       discovery windows behind frames with a latest egress of
       ``S - proc_margin_tq - eq_margin_tq - 8``, expected-list backpressure,
       and no
       RTT look-up, refund or TDMA input ever ready. Then, after a reset,
       eight service cycles of reservations with the scheduler running: a
       group of two entries, a group of one, a group of three with an
       inactive member and a group whose only member is inactive, beside
       3,000 dynamic frames. Each member GATE is checked against the
       specification's rules worked out in the testbench (A as A* with its
       cycle phase, block ranges in entry order from ``ofdma_block_recip``,
       ``S = round_nearest(A* - RTT)`` over RTT phases 0 to 4, latest egress,
       grant time, ``expect_index``), one ``GRANT_FIXED`` entry per group
       from its first active member, nothing for inactive members, every
       dynamic frame clear of every reservation's extent, RTT look-ups only
       for releases with the port busy at random, and the release-to-push
       wait is measured. Last, over an empty calendar with the scheduler
       running, a frame of 255 symbols of 64 TQ and six short frames behind
       it are placed, with a period of 4,096 TQ and with the 125 us period
   * - ``ofdma_rtt_arbiter``
     - the RTT look-up arbiter of the OFDMA build: 200,000 cycles of
       look-ups from the allocator (at most every other cycle) and the
       timeline, with ranging answering two cycles after it accepts and not
       ready during its reset walk. The allocator goes first, every response
       reaches the unit that asked in order, and a timeline look-up waits
       exactly one cycle at most while ranging is ready
   * - ``burst_monitor_ofdma``
     - frame entries in the OFDMA build: on time, missing, late and early
       frames whose record index names an LLID of another epoch complete
       with the frame index and are never stale, raise the missing and
       early-or-late events and no statistics event, and a dynamic entry
       behind them still counts. Reservation frame entries (``GRANT_FIXED``)
       go to the reservation list, complete with their entry even when the
       epoch of the member that pushed them has moved on, send no
       statistics event, and take their events from the verdict, so a live
       frame that was missing, late or early pulses ``damaged_fixed_o`` in
       the cycle after its verdict and a started frame with no live member
       counts a stale burst. A drop cancel of a reservation frame's entry, as
       the builder sends for a late member, is refused and the frame
       completes on time. One frame's verdict is held until a missing
       dynamic entry is ready to retire, which then waits one cycle

The ``dba_cases`` service-level cases check values worked out by hand from
the specification.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Stimulus and expected outcome
   * - ``dba_refill_clock_wrap``
     - An assured LLID at R = 1,311 is granted 60,000 of its 1,000,000
       tokens just before the MPCP clock wraps, then refunded 0 bytes about
       767 TQ later, after the wrap. The bucket holds exactly
       ``940,000 x 2^16 + e x 1,311`` units, with e from the two look-up
       times.
   * - ``dba_bucket_depth_clamp``
     - A 5,000-byte bucket at line rate grants 5,000 of a 60,000-byte
       request, refills in proportion to the time, stops at 5,000 x 2^16
       units and grants 5,000 again.
   * - ``dba_refund_clamp``
     - Refunds of 3,000 and 20,000 bytes after grants of 8,000. The
       committed bucket gains them (assured) and both buckets do (best
       effort), clamped at 10,000 and 30,000. A refund of an old epoch
       changes nothing.
   * - ``dba_minimum_grant``
     - With refunds setting the committed bucket: 300 tokens for a
       500-byte request give a REPORT-only grant that takes nothing, 500
       tokens give 500 bytes, 1,621 tokens for 5,000 bytes give a
       REPORT-only grant, 1,622 give 1,622 bytes.
   * - ``dba_best_effort_excess``
     - An assured LLID leaves 64,000 bytes in the pool. Best-effort grants
       of 12,000 (capped by ``excess_cap``), 5,000 (capped by the peak
       bucket), 10,000 (pool part only), a REPORT-only grant after a
       boundary empties the pool, and 2,000 (capped by the pool). The pool
       is checked after each.
   * - ``dba_pool_saturation``
     - 270 one-byte grants with a 65,535-byte window fill the pool to
       2^24 - 1, and a boundary empties it.
   * - ``dba_fixed_class``
     - Two fixed LLIDs with a 128 TQ poll interval, one with three calendar
       entries. Only the other is polled. REPORTs of both are taken and size
       no grant. The first is polled once its calendar count drops to
       zero.

Top-level tests
===============

Tests without a mark come with the top-level harness. Tests marked planned
are not written yet. Use cases (UC) and corner cases are those of
the requirements, and DR and R2 are the findings of the design review.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Stimulus and pass condition
     - Covers
   * - ``one_onu_end_to_end``
     - One ONU through discovery and registration, then REPORT, GATE, burst
       and REPORT again for at least 1 ms.
     - UC4, main path
   * - ``fast_grant_idle``
     - Eight ONUs, idle downstream, REPORT-to-GATE latency on every REPORT
       at most 300 cycles.
     - UC1, DR-3
   * - ``fast_grant_loaded``
     - As above with 9,600-byte data frames, at most 300 cycles plus the
       remainder of the frame in flight.
     - UC1
   * - ``jumbo_move``
     - A jumbo frame makes a GATE late. The grant moves once and completes
       once.
     - corner case 3, DR-2
   * - ``moved_gate_one_frame``
     - One ONU at an RTT of 3,954 cycles, a processing margin of 600 TQ
       and an idle PCS. For each REPORT two 9,600-byte frames are queued
       back to back, the first ending at a swept offset from -30 to +90
       cycles (step 3) around the latest egress of the REPORT's GATE, run
       with a GATE lead of 64 TQ and again at the reset value (128 TQ).
       Every REPORT-to-GATE latency is at most 300 cycles plus what was
       left of the data frame on ``ds_out`` at the REPORT's last beat, so
       a GATE moved as the frame ends must leave before the frame queued
       behind it. At least one GATE must move at each lead. It prints the
       largest latency, its bound and the moves.
     - UC1, corner case 3
   * - ``report_all_bits_zero``
     - A REPORT with all eight bitmap bits set and zero lengths marks the
       LLID idle and it is polled later.
     - corner case 2
   * - ``malformed_mpcpdus``
     - MPCPDUs for every drop reason, with the global and per-LLID counters.
     - parser errors
   * - ``reset_mid_traffic``
     - Reset asserted in mid-traffic, then an AXI access in the first cycle
       after reset ends, then registration and traffic again.
     - reset
   * - ``random_initial_state``
     - Flops and RAMs start from random values (Verilator
       ``--x-initial unique``), then a normal run with assertions on.
     - reset
   * - ``ds_backpressure``
     - PCS ready low at random, inside frames and at phase 0.
     - mux
   * - ``ds_stall_long``
     - 20 ONUs within an RTT range of 800 TQ, assured LLIDs with a
       3,000-byte window polled every 256 TQ and a light load, a
       processing margin of 2,000 TQ, a GATE lead of 64 TQ and the release
       lead 64 TQ above its minimum. The PCS holds ready low twelve times
       for 20,000 to 40,000 cycles, with 3,000 to 10,000 ready cycles
       between, and each stall starts inside the first control frame after
       the ready time. No GATE leaves after its latest egress and no bursts
       overlap. Within the drain bound after the last stall (the RTT
       range, the lead, the 480 TQ move lead and two longest bursts of
       every LLID on the tail, then one poll interval and the GATE lead,
       plus 300 cycles, 55,460 cycles here) every LLID gets a GATE, and
       REPORT-driven GATEs then leave within 300 cycles. Moves and late
       drops are counted: ``COUNT_GATE_MOVES`` is nonzero and at least
       ``COUNT_LATE_GATE_DROPS``, ``IRQ_CAUSE.GATE_LATE`` is set, and the
       ``STAT_BURSTS_BAD`` counts above the model add up to the late drops
       plus the missing bursts the model did not expect. The model retires
       a grant whose GATE never comes as dropped and does not judge how
       late a burst is placed, because a dropped grant keeps its place on
       the timeline. A GATE held inside its frame past its start time is
       ignored by its ONU, and its burst may go missing.
     - mux, GATE builder
   * - ``jumbo_late_polls``
     - 16 ONUs at RTTs of 0 to 3,906 cycles, idle assured LLIDs polled
       every 16 x 64 TQ, a processing margin of 128 TQ, a GATE lead of
       64 TQ, an RTT range of 800 TQ, a release lead of 1,596 TQ and a
       period of 4,096 TQ, with the PCS always ready. The MAC sends data
       frames back to back for 6 ms, four in five of 9,600 bytes and the
       rest of 64 to 9,600 bytes, and every 500 to 3,000 cycles one ONU
       gets one to four upstream frames. Behind a 9,600-byte frame the
       polls fill the small queue and turn late, and every late poll must
       be moved: ``COUNT_LATE_GATE_DROPS`` stays 0, ``COUNT_GATE_MOVES``
       is nonzero, ``STAT_BURSTS_BAD`` matches the model for every LLID,
       and each LLID gets its next GATE within 7,163 cycles of the later
       of its last GATE plus the poll interval and the start of its last
       burst (one sweep pass, a data frame holding the sweep, 300 cycles,
       the data frame in flight and the move). The model judges neither
       moves nor placement, because polls placed ahead of a REPORT-driven
       grant can leave after it and a moved grant leaves its first place
       on the tail.
     - GATE builder
   * - ``jumbo_late_polls_near``
     - ``jumbo_late_polls`` on another seed, where LLID 4 (RTT 246 cycles)
       reports while a 9,600-byte frame is on ``ds_out`` and its grant is
       placed with a burst inside that frame. Its GATE turns late while
       the small queue, full of polls that are not late, holds up the
       timeline. It must be cancelled and moved before ``brx_reset_o``
       fires for its burst, and the harness fails a strobe for a burst
       whose GATE no ONU received.
     - GATE builder
   * - ``two_reports_one_burst``
     - An ONU sends two REPORTs in one burst, and exactly one new grant
       follows.
     - R2-3
   * - ``saturated_upstream``
     - 64 LLIDs backlogged for 2 ms. No overlap, every gap equal to the
       guard within 1 TQ, and granted burst time at least 97% of the
       elapsed time minus one guard time per burst. Committed rates are
       250 Mb/s, and the test checks that each rate refills a full window
       within one round of every LLID's burst, so the buckets never hold
       the upstream idle.
     - UC2
   * - ``fixed_grants_loaded``
     - Four fixed LLIDs at random distances, one calendar entry each at a
       125 us period, for 10 ms while the other 252 LLIDs report full
       queues. Every fixed burst arrives within 1 TQ of its calendar time,
       every period's reservations are served, and every REPORT-driven GATE
       leaves within 300 cycles. It prints the largest deviation, the
       bursts checked and the largest latency.
     - UC3, R2-1
   * - ``registration_20km``
     - ONUs at 0 to 20 km register through colliding discovery windows,
       and the backoff rises and falls.
     - UC4
   * - ``drift_alarm``
     - A 40 ns drift raises the alarm and the LLID re-registers. 10 ms
       without drift raise none.
     - UC4, DR-4
   * - ``rogue_burst``
     - A burst outside every window is flagged in the cycle after its
       start.
     - UC4
   * - ``sub_tq_distances`` (planned)
     - ONUs at random sub-TQ distances. Gaps, fixed grants and strobes as
       in the every-test checks, over many RTT phases.
     - DR-4
   * - ``ofdma_three_onu``
     - The reference method's three ONUs at RTTs of 6,250, 9,375 and
       12,500 TQ, with the specification's settings and a processing time
       drawn from 35 us +/- 10 us for every GATE, lightly loaded for 3 ms
       beside 29 backlogged ONUs. Frames stay open only while the tail is
       ahead of the frame lead. The backlogged grants are trimmed to 64
       blocks and fill the frames they open, so discovery windows keep
       running (no ONU answers them) and the three meet in the frames
       placed behind a window. The model
       first reproduces the worked example (2,858, 5,978 and 9,098 TQ). Every
       wait time equals the model's ``round_nearest(A - RTT) - T`` for its
       frame, and every member's symbols arrive within two cycles of the
       frame time. At least one frame must hold all three ONUs. The receiver
       model gives a frame one burst start and delivers its blocks in block
       order, each in 1/64 of the frame time, and each ONU stamps its
       MPCPDUs with the TQ at which its first block's share starts. A
       registering ONU gives up on its REGISTER only if none has arrived,
       because with a 35 us processing time it may still be processing it.
     - UC5
   * - ``ofdma_equal_rtt``
     - Two ONUs with equal RTTs of 9,375 TQ and 3 cycles beside 29
       backlogged ones, with discovery windows running as in
       ``ofdma_three_onu``.
       In every frame they share, both targets are equal and the wait times
       differ by exactly the spacing of their GATEs. They must share at
       least one frame.
     - UC5
   * - ``live_reconfiguration``
     - 32 loaded LLIDs. The shadow service-level and LLID tables are
       rewritten and the swap commanded in mid-cycle, then a second command
       and a table write follow while the swap is pending. Every grant sized
       before the boundary uses the old entries and every grant after it the
       new ones, and every REPORT is granted, found idle or held as pending.
       The second command is merged and the waiting write lands in the new
       shadow bank.
     - UC6
   * - ``restart_poll``
     - 16 LLIDs with poll intervals longer than the test, half of them
       loaded. The scheduler is stopped at a quiet moment and started again
       once every grant has completed. REPORTs in the stop are discarded, no
       GATE leaves later than 3,000 cycles into the stop, and every idle
       LLID gets a poll as its first GATE within 1,024 +
       ``NUM_LLIDS x sweep_step_cycles`` + 300 cycles of the restart. The
       loaded LLIDs are granted again.
     - idle polling
   * - ``mpcpdu_flood_ds_stall``
     - ``NUM_LLIDS`` registered LLIDs send REPORTs at the highest rate the
       upstream allows for 200,000 cycles, while back-to-back 9,600-byte
       frames and PCS ready gaps hold the downstream. No drop counter rises,
       no counter event is lost, every REPORT is accounted for, and every
       REPORT-to-GATE latency stays within 300 cycles plus the downstream
       holds. The upstream reaches one MPCPDU every 20 cycles only, because
       ONUs start MPCPDUs on TQ edges, so the 16-cycle rate is tested in
       ``us_path``.
     - flow control
   * - ``enable_refused``
     - Ten bad configurations, eight that each break one enable check at
       its boundary and two that break a swap check of the active tables,
       are each refused with ``CTRL.SCHED_ENABLE`` cleared, the
       configuration error raised and no control frame sent. The good
       configuration then runs within 1,100 cycles and registers its
       ONUs.
     - configuration
   * - ``random_mix``, ``random_mix_2``, ``random_mix_3``,
       ``random_mix_4``
     - 20 ONUs from 0 to 19.5 km, some at equal distances so that the
       first windows collide, run 5 ms of random events on four seeds: late
       joins, load changes with all-zero REPORTs and random bitmaps, runs of
       9,600-byte frames with ready gaps, every malformed MPCPDU, every
       deregistration cause, drift, rogue bursts, table swaps, stops and
       restarts, interrupt clears and counter reads in traffic. Several
       events overlap on purpose. A swap is commanded just before a stop or
       during one, a software deregistration is written while a 9,600-byte
       frame holds the downstream, and an ONU reboots with grants
       outstanding, which complete as missing until the watchdog frees its
       old LLID. One new ONU answers its REGISTER with a nack, and another
       registers alone under a 3,000 TQ ACK timeout. Stops are written only
       in a gap between bursts, so every REPORT reaches the DBA plainly
       before or after the stop. One phase runs between two stops with a
       100 TQ GATE lead and starts a 9,600-byte frame just ahead of a burst
       of the farthest ONU, while the other ONUs report empty queues. The
       reference model calls a GATE moved when a data frame that started
       before its grant was sized holds the downstream past the latest
       egress of every placement the sizing time, the lead and the tail
       allow. For that phase the idle LLIDs are polled every 32,000 TQ,
       with the service interval and the watchdog timeout raised to match,
       because at the mix's interval an idle LLID as far as the target is
       always in service beside it. The restart poll pass then leaves
       every other LLID idle around a later burst of the target. Each event
       of the mix is a phase that waits for the state it needs (a quiet
       moment and a gap between bursts for a stop, no window open, an LLID
       without bursts near, fewer than three ONUs offline), trying again
       every 2,000 cycles for at most 3 ms, and then brings the event
       about. A malformed set counts once the burst that carries it has
       been sent. Every event is played once, even when that takes the mix
       past 5 ms, and more at random until 5 ms have passed. The test fails
       when a phase does not reach its event. Every check of the
       harness stays on, and each seed must reach a GATE move, a missing
       burst, an ACK timeout and a nack.
     - all
   * - ``timestamp_wrap_grant``
     - The clock is loaded just below 2^32 TQ so that a granted burst spans
       the wrap. Reservations and a discovery window across the wrap are
       planned with the calendar.
     - corner case 1
   * - ``deregistration_outstanding``
     - Deregistration by each of the six causes while GATEs are out. No
       rogue alarm, no GATE after deregistration, no missing alarm for the
       old epoch, stale bursts counted.
     - corner case 4, DR-9
   * - ``deregistration_fixed``
     - A fixed LLID deregistered by software while its fixed GATEs are out
       and one waits in the timed queue behind a 9,600-byte frame. Nothing
       is sent for the old epoch, its slots stay empty while it is free,
       and its fixed grants come back with the new epoch once the ONU
       registers again.
     - corner case 4
   * - ``discovery_fixed_collision``
     - Fixed LLIDs at 20 and 14 km on a 125 us calendar, then six ONUs at
       20 km that register through windows spanning the reservations. No
       overlap, no fixed grant lost, and every window opens within the
       release lead plus one period of its discovery GATE. One
       REGISTER_REQ is steered to start just after a reserved burst and hit
       its REPORT, which counts a collision and a damaged fixed burst. The
       other requests keep off the reserved bursts, so a request that
       starts before a reserved burst and hides its start is not covered.
     - corner case 5, DR-5
   * - ``calendar_swap_mid_period``
     - 16 loaded LLIDs and a swap commanded in mid-period to a calendar
       with other phases and LLIDs. No overlap, no lost or duplicated fixed
       grant, one bank per period and the new one from a single period on,
       which is no earlier than the first period after the boundary plus
       the release lead. ``SWAP_PENDING`` clears once the release walker
       can have reached that period, and the shadow bank then reads back
       the new calendar.
     - DR-1
   * - ``move_with_pending_report`` (planned)
     - A moved grant while the LLID has a pending REPORT. One grant in
       service at every moment, one completion, the LLID keeps being
       served.
     - DR-2
   * - ``fast_grant_256``
     - 256 registered LLIDs, most idle and polled, with REPORTs arriving
       during poll bursts. Every REPORT-to-GATE latency at most 300 cycles.
       The idle LLIDs have committed rates of 50 and 125 Mb/s, and the busy
       ones 2 Gb/s, which refills their 2,000-byte window within one GATE
       loop.
     - DR-3
   * - ``fixed_near_far``
     - Fixed LLIDs at 20 km and 2 km on adjacent phases (one burst length
       plus the guard and 1 TQ apart, so they form one block), the near one
       first in one block and last in the other, with four loaded dynamic
       LLIDs for 2 ms. Both within 1 TQ every period, none missed.
     - UC3, DR-6
   * - ``trim_and_refund``
     - 20 evenly spread fixed entries of 200 bytes (gaps of about 360 TQ)
       and saturated dynamic LLIDs with 8,000-byte windows. Every grant below
       what its tokens give is a legal trim: queues cut from queue 7 down,
       at least the minimum grant, ending before the block with less than
       4 TQ to spare, and only when the whole grant would not fit. Two assured LLIDs have a 60,000-byte bucket that never
       refills. The token model gives back each refund before the next
       sizing, so every later grant of theirs must show it, and each is
       granted more than its depth less one minimum grant and never more
       than its depth. Passing at most one block per placement is not
       checked directly.
     - DR-7
   * - ``fixed_20km``
     - A fixed LLID at 20 km with one entry at a 125 us period, whose ONU
       declares exactly ``ceil(release_lead_tq / period) + 1`` pending
       grants, for 2 ms. No period missed, and the ONU never holds more
       grants than it declared.
     - UC3, DR-8
   * - ``low_rate_tokens``
     - An assured LLID at 10 Mb/s (rate 1,311) and a best-effort LLID at a
       20 Mb/s peak (rate 2,621), both backlogged with 1,518-byte frames,
       with every depth equal to the 1,622-byte minimum grant, beside a
       light assured LLID that leaves excess, for 20 ms. Every data grant
       is exactly 1,622 bytes and carries one frame, and REPORT-only grants
       fill the gaps. Data grants are at least one refill apart (81,083 TQ
       or 1.297 ms for the assured LLID, 40,557 TQ for the best-effort one)
       and at most one GATE loop more. The best-effort LLID may wait up to
       four loops, because the pool is empty until the first contribution
       of each service cycle.
     - R2-2
   * - ``ofdma_shared_frame_move``
     - Three loaded ONUs at 400, 6,250 and 12,450 TQ share frames while
       9,600-byte frames hold the downstream, until GATEs of the far ONU
       turn late and move. Every frame the model knows still starts and
       completes its other members, and every moved grant is served once in
       a later frame.
     - R2-4
   * - ``jumbo_fixed_release``
     - The release lead at its minimum, a fixed LLID at 20 km with two
       entries per period and back-to-back 9,600-byte downstream frames for
       3 ms. No fixed GATE dropped or late, every period served. The
       refusal one TQ below the minimum is in ``enable_refused``.
     - R2-5
   * - ``second_swap_calendar``
     - Two calendar swaps, one under load and one idle, each with a second
       command written after its boundary and a table read while it is
       pending. The second command is merged, so ``SWAP_PENDING`` clears
       once, the read waits and returns the new shadow entry, and the
       calendar that was replaced is never used again.
     - R2-6
   * - ``token_conformance``
     - Four assured and four best-effort LLIDs at 20 to 500 Mb/s, offered
       1.5 times their limiting rate, two light assured LLIDs and two idle
       ones, measured over 21 ms. Each LLID's granted bytes stay within its
       committed rate (assured) or peak rate (best effort) plus one bucket
       depth, the backlogged assured LLIDs get at least 90% of their rate,
       and every LLID is granted within its service interval.
     - grant sizing
   * - ``excess_redistribution``
     - Four light assured LLIDs leave window unused for 6 ms while four
       backlogged best-effort LLIDs with a 20 Mb/s committed rate and caps
       of 1,000 to 8,000 bytes take it. Then the assured LLIDs turn
       backlogged for 6 ms. With excess, each best-effort LLID gets more
       than its committed bucket allows, within its peak, and no grant
       above its committed depth plus its cap. Without excess, it gets no
       more than its committed bucket allows.
     - grant sizing
   * - ``token_refunds`` (planned)
     - Trimmed grants before fixed blocks give their bytes back, and the
       buckets stay within their depths.
     - grant sizing
   * - ``idle_polling`` (planned)
     - Idle LLIDs polled at their interval. A lost REPORT and a lost burst
       are recovered by the sweep.
     - grant sizing
   * - ``registration_errors`` (planned)
     - Empty pool, REGISTER queue full, REGISTER_REQ outside a window, ACK
       timeout, nack, stale and unregistered MPCPDUs, each with its counter
       and cause.
     - registration
   * - ``config_checks`` (planned)
     - The pending-grant check and the calendar and OFDMA swap checks, each
       refused once. The enable checks, the other swap checks and the
       locked registers are covered by the ``registers`` and
       ``config_tables`` unit tests and by ``enable_refused``.
     - configuration
   * - ``request_meetings`` (planned)
     - Each meeting of the interface document that the ports can reach:
       table writes during a swap and a refresh, counter reads during
       updates, software deregistration against a REGISTER_ACK and a
       watchdog expiry, a cause cleared as it is set, a read and write of
       one register in one cycle.
     - interface
   * - ``burst_results`` (planned)
     - Early, late and missing bursts with their counters, causes and
       completions.
     - burst monitor
   * - ``ofdma_saturated``
     - 64 backlogged ONUs from 0 to 20 km, half with a window beyond what
       64 blocks hold. Over 1 ms at least 90% of the frames that start are
       placed on the tail, oversized grants are trimmed with a refund, and
       REPORT-to-GATE latency stays within 300 cycles. The 32 trimmed grants
       of one loop open a frame each, more than the 22 frames that fit in
       the 14,034 TQ frame lead, so the tail stays ahead under backlog. The
       blocks used per frame are reported and not checked, because the
       polls that race the REPORTs of backlogged LLIDs add one-block
       members.
     - UC2, UC5
   * - ``ofdma_fast_grant_256``
     - 256 ONUs register and are polled, 32 of them loaded, for 2 ms.
       Every REPORT-to-GATE latency is at most 300 cycles, and at least one
       must be measured. The number of REPORT-driven grants is reported and
       not checked, because it depends on how far the polls of the idle
       LLIDs push the tail ahead.
     - UC1, UC5
   * - ``ofdma_registration``
     - 16 ONUs in four groups of equal RTT from 0 to 20 km register
       through colliding windows, with the backoff rising and falling, and
       then send in OFDMA frames.
     - UC4, UC5
   * - ``ofdma_enable_refused``
     - Each OFDMA enable rule broken once (zero symbol time, zero frame
       symbols, zero block reciprocal, frames of 65,536 and 65,790 TQ, the
       release lead 1 TQ below the OFDMA minimum) is refused with the
       enable cleared, the configuration error raised and nothing sent.
       A 65,535 TQ frame starts the scheduler.
     - configuration, OFDMA
   * - ``ofdma_fixed_frames``
     - A calendar of two equal-phase groups at a period of 7,812 + 52/256
       TQ, which moves the boundary by one cycle phase a period so that A*
       takes every phase of a TQ, one entry for an ONU at 20 km and three
       for ONUs at 0, 9 and 17 km whose RTTs have phases of 0, 2 and 4
       cycles, for 10 ms while 29 other LLIDs report full queues. The fixed
       ONUs register one at a time, so ONU n gets LLID n. The reservation
       model gives each group one frame at its scheduled arrival A*, cycle
       phase included, with blocks in entry order from block 0 (0 to 8,
       then 0 to 17, 18 to 22 and 23 to 34 with a reciprocal of 365). Every
       owed reservation has exactly one member GATE, with queue 0 holding
       the entry's bytes, force-report 0xFF, the frame's grant time, the
       model's blocks and the target ``round_nearest(A* - RTT)``, sent at
       its release and by its latest egress, which includes
       ``eq_margin_tq``. A target 1 TQ off is matched to its reservation so
       that its symbols are judged, and fails the test at its end. A group
       with no active member sends nothing. At every frame, every member's
       symbols must start within 5 cycles (1 TQ) of A* and within two
       cycles of the frame's arrival, every cycle phase of A* must have been
       received, and each reservation frame has one ``brx_reset_o`` strobe,
       exactly at A* less the lead, and no missing or damaged fixed burst,
       so each group has one expected entry. The offsets from A* and from
       the exact schedule are reported. No dynamic, poll or REGISTER_ACK
       member joins a reservation frame. No dynamic frame lies inside a
       reservation block, where a reservation takes L and blocks merge as
       in the placement walker, and none is placed later than the frame
       lead, the tail, the
       release of each reservation and the blocks it passes allow. Around
       the enable and the swap to the empty bank, where the walkers may or
       may not serve a period, the model counts a period's blocks once a
       reservation GATE shows that the bank served it. That is a GATE of
       the period itself, of an earlier period after the enable or of a
       later period before the swap. A group without an active member
       then still holds its block. Once
       the calendar is emptied a fixed LLID may be polled. The model's
       checks of every other OFDMA test apply too. REGISTER_REQs keep
       clear of the reservation frames. Late and stale reservation members,
       whose drop cancels the monitor refuses, are not provoked here.
     - UC3, UC5
   * - ``ofdma_discovery_reservations``
     - Two fixed LLIDs at 20 and 14 km in a calendar with a two-member
       group and a single entry, and six ONUs at 20 km registering through
       windows of 20,000 TQ period that span reservation frames. The ONUs
       keep their REGISTER_REQs clear of the reservation frames. Every
       reservation frame, inside a window or not, is checked as in
       ``ofdma_fixed_frames``, at least two windows hold reservation
       frames, windows still run once every ONU is registered, and no
       window opens later than the release lead and one period after its
       GATE. The smallest time from a discovery GATE's timestamp to its
       window's open is printed beside ``proc_margin_tq + eq_margin_tq``,
       which every test checks.
     - corner case 5, UC4
   * - ``ofdma_reservation_spacing``
     - Six single-entry reservation groups of two fixed LLIDs at the
       smallest spacing the swap check takes (L + guard + 1 TQ, 649 TQ),
       and the one gap that takes a dynamic frame (2L + 2 guards + 3 TQ,
       1,299 TQ) across the end of a 4,544 + 52/256 TQ period, with six
       backlogged ONUs for 3 ms. The receiver's gap between neighbouring
       reservation frames, from the last member's end to the next frame's
       first symbol, must be at least the guard time at every frame, and
       the smallest is printed. There must be at least one dynamic frame
       for every two periods (members of several ONUs share frames, so
       frames are fewer than gaps), and every check of
       ``ofdma_fixed_frames`` applies, including the placement of each
       dynamic frame in the first gap it fits.
     - UC3, UC5
   * - ``ofdma_fast_grant_loaded``
     - Eight loaded ONUs in pairs of equal RTT with 9,600-byte downstream
       frames for 800 us. Every REPORT-to-GATE latency is at most 300
       cycles plus the rest of the data frame in flight, with at least 40
       samples and 50 data frames.
     - UC1, UC5
   * - ``ofdma_ds_backpressure``
     - Four loaded ONUs, PCS ready low at random inside frames and at phase
       0, random downstream data and a GATE lead of 1,200 TQ, for 500 us,
       with at least 20 data frames. Latency is bounded by the GATE
       deadline only, as in ``ds_backpressure``.
     - mux, UC5
   * - ``ofdma_timestamp_wrap_frame``
     - Eight backlogged ONUs with one RTT of 900 TQ and 2 cycles and an RTT
       range of 2,000 TQ, so that trimmed 64-block grants keep the frames
       back to back, with the MPCP clock loaded to wrap 200,000 TQ later.
       At least one frame spans the wrap at the receiver, one member grant
       spans the wrap of its ONU's clock, and one GATE leaves before the
       wrap for a target after it. Every frame, wait time and counter is
       checked by the model across the wrap.
     - corner case 1
   * - ``ofdma_report_all_bits_zero``
     - One ONU whose GATEs force every bitmap bit empties its queues, so its
       REPORT has all eight bits set and zero lengths. The next GATE is a
       poll, no earlier than the poll interval (25,600 TQ, beyond the
       frame lead) less 63 TQ after the GATE before the REPORT, and grants
       return with the traffic.
     - corner case 2
   * - ``ofdma_jumbo_move_tag``
     - One ONU at 12,450 TQ, whose member GATE has about 110 TQ before its
       latest egress, and a 9,600-byte frame queued at the end of its
       REPORT. The grant moves once, and the frame it left keeps its entry
       and strobe (found as the one strobe with no member GATE) and goes
       missing. The moved grant's frame is a different, later one, at least
       the frame lead plus 480 TQ after the REPORT. The REPORT the ONU sends
       in the moved frame gets its GATE within 300 cycles, which needs the
       moved member's completion to carry the grant's own tag. The move and
       the missing frame are counted.
     - corner case 3, R2-4
   * - ``ofdma_moved_gate_one_frame``
     - As ``moved_gate_one_frame`` on the OFDMA build, with the RTT range
       at 800 TQ so that a member GATE has about the GATE lead before its
       latest egress. The latency bound and the required move are the
       same.
     - UC1, UC5, corner case 3
   * - ``ofdma_deregistration_outstanding``
     - Six loaded ONUs. Software deregisters one LLID whose member GATE is
       out and whose ONU sends in it before hearing the deregistering
       REGISTER, and another whose ONU hears it first and leaves its blocks
       empty. Both REGISTERs are checked, the REPORT sent in the first
       frame is dropped as unregistered, a frame left with no member that
       sent is counted as missing, no GATE of the old epoch leaves more
       than 300 cycles after the command, and the other LLIDs are served
       within their service interval.
     - corner case 4
   * - ``ofdma_reset_mid_traffic``
     - Reset asserted with frames and downstream data in flight, then an
       AXI read and write in the first cycle after reset ends, both taken
       then. Registers, OFDMA settings and global counters read their reset
       values, and the ONUs register and send in frames again.
     - reset
   * - ``ofdma_live_reconfiguration``
     - 32 loaded ONUs. New windows, a new service level for a quarter of the
       LLIDs and new force-report flags are written to the shadow tables
       and swapped in the middle of a service cycle, with a second command
       merged. Every grant sized more than 200 cycles before the boundary
       uses the old tables and every one after it the new ones, with at
       least 10 of each, ``SWAP_PENDING`` clears after the boundary, the
       refreshed shadow reads back, and every REPORT is granted, found idle
       or kept as pending and served, with none left.
     - UC6
   * - ``ofdma_rogue_burst``
     - Two bursts with no expected entry, placed clear of every known frame
       and window. ``irq_o`` rises 4 cycles after the first start with only
       the rogue cause enabled, and ``COUNT_ROGUE_BURSTS`` counts both.
     - UC4
   * - ``sched_stop_fixed``
     - Sixteen ONUs within 2 km, so that the release lead can be its
       minimum of 2,640 TQ, two fixed LLIDs with three calendar entries
       each, and six backlogged LLIDs that keep the tail near
       ``now + release_lead_tq``. ``CTRL.SCHED_ENABLE`` is cleared 24 times
       with fixed and REPORT-driven grants out, the stop landing from 8
       cycles before to 15 cycles after a release (the cycle in which
       ``cfg_o.sched_enable`` falls, two cycles after the write). After each
       stop the grants out complete, and the scheduler is enabled again
       once no burst is on the wire and no REPORT has come for 3,000
       cycles, so that no REPORT reaches the DBA during the enable checks
       (where it would be discarded and the restart pass poll the LLID). No
       two bursts overlap or come within the guard of each other at the
       receiver, no reservation released more than 8 cycles after a stop
       and before the walkers start again is sent, every other owed
       reservation is sent, and the REPORT, poll and token checks of the
       model apply. A grant sized in the last 200 cycles before a stop may
       be discarded with its request.
     - Timeline, fixed-grant calendar
   * - ``calendar_handover_loaded``
     - The load of ``fixed_grants_loaded`` (256 ONUs, four fixed LLIDs,
       every other LLID backlogged), then three calendar swaps between two
       banks, each commanded in the middle of a period. The hand-over is
       measured from the boundary of the swap to the cycle in which the
       first ``STATUS`` read that finds ``SWAP_PENDING`` clear was taken
       (reads back to back). It must end within the bound of the calendar
       bank hand-over section, two periods plus the tail's distance beyond
       ``now + release_lead_tq`` at the boundary, plus the release walker's
       wait for its last release of the old bank and 3 cycles for the copy
       and ``STATUS``. The tail is the model's in the boundary cycle, from
       the GATEs sent by then, so a grant placed just before the boundary
       whose GATE leaves after it can only tighten the bound. The wait is
       worked out from the old bank's last release, the longest release to
       GATE wait seen and the start of the first period on the new bank,
       and is zero with these calendars. The RAM refresh is not added,
       on the reasoning that its few hundred entries are done long before
       the walkers change banks (not measured). The test
       prints each hand-over with its bound and margin, and the calendar
       checks of ``calendar_swap_mid_period`` apply to every swap.
     - calendar hand-over
   * - ``discovery_full_calendar``
     - 256 ONUs, 32 fixed LLIDs with one entry each in a full calendar of
       32 entries, and the other 224 LLIDs backlogged. The ONUs register
       under a calendar of one entry, and the full calendar is swapped in
       after. Then 1.2 million cycles of load with every ONU registered and
       windows of 13,656 TQ due every 20,000 TQ. A window is placed on the
       tail, which the releases keep about the release lead ahead of
       ``now``, and the next one waits for its close, so the windows follow
       one another's closes. Each discovery GATE must leave after the window
       before it has closed at the receiver, and less than a period after it
       was due (one period after the last discovery GATE, or that window's
       close if later), so no window is skipped. Every REPORT-to-GATE
       latency in that time, idle downstream, must be at most 300 cycles.
       The test prints the max and mean, the number of windows and how far
       ahead of its GATE each window opened.
     - UC1, discovery windows over reservations
   * - ``calendar_gap_at_minimum``
     - 24 ONUs, 16 fixed LLIDs with two entries each in a calendar of 32
       entries whose only gap that holds a minimum grant is exactly the
       swap check's minimum (the minimum grant's burst, two guards and
       2 TQ) after entry 15, with the gap across the period's end shorter.
       The ONUs register under a one-entry calendar and the calendar is
       swapped in. Then 5 ms with the eight other LLIDs backlogged. Every
       period whose gap lies between the first and the last dynamic
       arrival of the load must hold a dynamic burst in that gap, at least
       20 periods are checked, and the receiver's overlap and guard checks
       and the calendar checks apply.
     - fixed-grant calendar, gap rule
   * - ``discovery_after_swap``
     - 256 ONUs, 32 fixed LLIDs in a calendar of 32 entries whose gaps are
       each 1 TQ short of a minimum grant, so they form one block, and the
       other LLIDs backlogged with grants of the minimum size. Eight swaps
       between two such banks, each commanded in mid-period. Discovery is
       enabled 10 cycles after each swap's boundary, so a window is asked
       for at once and the placement walker takes the new bank behind it,
       and disabled once its GATE is seen. Every REPORT-to-GATE latency from
       the start of the load must be at most 300 cycles. The test prints the
       max and mean. Whether a REPORT reaches the timeline while the walker
       reads the new bank's block is left to chance, and the wait itself is
       measured by the ``timeline_directed`` case ``window_swap``.
     - UC1, calendar bank hand-over, discovery windows over reservations
   * - ``deregistration_fixed_rogue``
     - Two fixed LLIDs, each deregistered by software once its fixed GATE
       has left, and a burst with no GATE started in the reserved slot
       after the late window. The first ONU hears of the deregistration in
       time and sends nothing, and the second still sends its stale burst,
       which the rogue follows after that burst's ``us_burst_end_i``. Each
       time ``COUNT_ROGUE_BURSTS`` rises by one and sets
       ``IRQ_CAUSE.ROGUE_BURST``, ``COUNT_MISSING_BURSTS`` and
       ``COUNT_DAMAGED_FIXED`` do not rise, ``MISSING_BURST`` and
       ``EARLY_LATE`` stay clear, ``COUNT_STALE_BURSTS`` and
       ``STALE_BURST`` follow the model, and the LLID's ``BURSTS_OK`` and
       ``BURSTS_BAD`` do not change.
     - burst monitor, stale entries
   * - ``watchdog_under_load``
     - 256 ONUs registered, every one flooding the upstream with REPORTs
       at the rate the line allows, with a watchdog timeout of 300,000 TQ.
       A 64-byte MPCPDU with its preamble and gap is 84 bytes, 21 beats of
       the 32-bit stream, and the next one starts on the following TQ edge,
       so MPCPDUs back to back are 25 cycles apart. Grants of up to 10,000
       bytes keep the burst overheads small. The service interval is not
       checked, because the long discovery windows that register 256 ONUs
       hold idle LLIDs ungranted for longer. Three ONUs go silent 3,000
       cycles apart. Each LLID's deregistration event (``irq_o`` on the
       deregistration cause, less its three cycles) must come at most the
       timeout plus the walk bound of the deregistration section, plus 1 TQ
       and 5 cycles, after the last beat of its last MPCPDU at ``us_in``.
       The walk bound is 4 x 256 + 2 + 2 x A with A the MPCPDUs that ended
       in the 1,192 cycles before the decision, and at most 1,174 cycles.
       The flood must reach one MPCPDU every 27.5 cycles or better (10% of
       the line's rate), and no LLID that still sends is deregistered.
     - watchdog
   * - ``ofdma_cancelled_frame``
     - As ``ofdma_shared_frame_move``, jumbo frames make member GATEs late
       until some frames have lost every member to a move or drop (found
       as the strobes no GATE explains). Such a frame has no live member
       and retires without an event, so ``COUNT_MISSING_BURSTS`` and
       ``IRQ_CAUSE.MISSING_BURST`` follow the frames the model knows, none
       of which goes missing.
     - corner case 3
   * - ``ofdma_reservation_deregistered``
     - A reservation frame of LLID 0 alone and one of LLIDs 1 and 2. LLIDs
       0 and 1 are each deregistered just after a reservation GATE has
       left, so their ONUs drop the grants. The first frame then has no
       live member and retires without a missing-burst or damaged-fixed
       event, and the second is judged by LLID 2, which sends on time. The
       calendar checks of ``ofdma_fixed_frames`` apply, and every member's
       burst counters must equal the model's at the end.
     - corner case 4, UC3
   * - ``ofdma_reservation_group_deregistered``
     - LLIDs 0, 1 and 2 in one reservation group. LLID 0, the first
       sending member, is deregistered just after its reservation GATE has
       left while LLIDs 1 and 2 still send, and the frames already granted
       raise no missing-burst event. Then LLID 1 is deregistered the same
       way while LLID 2's ONU stays silent through the frames already
       granted, which must raise their missing-burst and damaged-fixed
       events, judged by LLID 2. Over each step the two events and
       ``BURSTS_OK`` and ``BURSTS_BAD`` of all three LLIDs, read over AXI,
       rise as the model's do.
     - corner case 4, UC3, statistics, OFDMA
   * - ``ofdma_member_counters``
     - Eight loaded ONUs sharing frames, one of them kept from sending for
       600 us so that its frames go missing. Every live member's result
       reaches its LLID's ``BURSTS_OK`` (frame on time) or ``BURSTS_BAD``
       (missing), as a TDMA entry's does, and the counters read over AXI
       equal the model's count of what the receiver saw.
     - statistics, OFDMA
   * - ``ofdma_jumbo_fixed_release``
     - LLID 0 at 20 km alone in a reservation frame twice a period, the
       release lead at the OFDMA minimum (the TDMA minimum plus
       ``eq_margin_tq``), three loaded ONUs and back-to-back 9,600-byte
       downstream frames for 2 ms. ``COUNT_FIXED_GATE_DROPS`` stays 0,
       every owed reservation gets its GATE, and every member arrives
       within 1 TQ of A*. The test prints the least slack of a reservation
       GATE to its latest egress.
     - R2-5, OFDMA
   * - ``ofdma_drift_alarm``
     - Three loaded ONUs, 1 ms without drift and no alarm. Then one ONU's
       upstream delay steps by 13 cycles (41.6 ns) and another's by 9. The
       first raises exactly one drift alarm, ``IRQ_CAUSE.DRIFT`` and a
       deregistration with the drift cause, and the second stays registered
       with no alarm for 3 ms more. The member each sends on a GATE of the
       old RTT is judged early or late with the step taken out of its
       arrival, and every later GATE of the second ONU must carry the wait
       time of the RTT measured after the step.
     - UC4, DR-4, OFDMA
   * - ``ofdma_mpcpdu_flood_ds_stall``
     - 48 LLIDs within 5 km fill their member shares with REPORTs, one
       every 4 TQ, for 200,000 cycles, while back-to-back 9,600-byte frames
       and PCS ready gaps hold the downstream. At least one REPORT every 40
       cycles, no drop counter rises, every REPORT is accounted for, and
       every REPORT-driven GATE, and every GATE for a pending request
       counted from its frame's start, leaves within 300 cycles plus the
       downstream holds.
     - flow control, OFDMA
   * - ``ofdma_two_reports_one_burst``
     - An ONU sends a second REPORT behind the data of every member. The
       second REPORTs become pending requests, and the LLID never holds two
       grants.
     - R2-3, OFDMA
   * - ``ofdma_malformed_mpcpdus``
     - The MPCPDUs of ``malformed_mpcpdus`` sent after the REPORT of one
       ONU's members. Every drop reason is counted, and the global and
       per-LLID counters equal the model's.
     - parser errors, OFDMA
   * - ``swap_settings_change``
     - Two fixed LLIDs registered under an empty calendar, then the
       scheduler stopped. A calendar of LLID 0 at phase 1,000 and LLID 1 at
       phase 1,041, 64 bytes each, is swapped in 10 cycles after a boundary
       of a 30,000 TQ period. With laser on, laser off, sync and guard of
       8 TQ each the bursts are 32 TQ, so the entries are exactly the
       spacing rule apart. 3,000 cycles later the checks have passed and
       ``SWAP_PENDING`` is still set, and the laser on time is raised to
       108 TQ (bursts of 132 TQ) and the scheduler enabled, both before the
       boundary. The documents do not yet say which outcome the design
       gives, so the test accepts the swap refused, the enable refused or
       the overhead write refused, each with the error bits of the register
       document. It fails when two bursts overlap at the receiver, when two
       fixed bursts arrive closer than the spacing rule of the overheads in
       force, or when the swap neither becomes active nor is refused. The
       test prints what happened.
     - fixed-grant calendar, swap checks, locked registers
   * - ``long_request``
     - A coding multiplier of 0x10000 (1 TQ a byte), a period of 4,096 TQ
       and an empty calendar. An ONU at 15 km reports 21,280 bytes with a
       30,000-byte window, a burst of 21,388 TQ, while another reports
       small amounts. The enable may refuse the settings as a
       configuration error. Otherwise the long grant's GATE must carry the
       model's size and leave, and every LLID must be granted again within
       the long burst plus its service interval (170,940 cycles). A long
       request with no GATE and no refusal within that bound fails.
     - UC4, bytes-to-TQ, placement
   * - ``ofdma_swap_settings_change``
     - ``swap_settings_change`` on the OFDMA build, with two groups 649 TQ
       apart in frames of 64 symbols of 10 TQ, and ``OFDMA_FRAME`` raised
       from 64 to 128 symbols after the checks. Reservation frames must
       never arrive closer than a frame, the guard and 1 TQ of the frame
       length in force.
     - fixed-grant calendar, swap checks, OFDMA
   * - ``ofdma_long_frame``
     - Frames of 255 symbols of 64 TQ (16,320 TQ), first with a period of
       4,096 TQ and then with the reset value of 7,812.5 TQ. The enable may
       refuse the settings as a configuration error. Otherwise both ONUs
       must register within 1,000,000 cycles, each through a REGISTER_ACK
       frame of that length, the first GATE after a REGISTER_ACK (the poll
       at activation) must leave within 3,000 cycles, and both LLIDs must be
       granted at least twice in two frames and service intervals of light
       load.
     - UC4, OFDMA allocator, placement
   * - ``ofdma_ds_stall_long``
     - ``ds_stall_long`` on the OFDMA build: 20 ONUs within an RTT range
       of 800 TQ, assured LLIDs with a 3,000-byte window polled every
       256 TQ and a light load, a processing margin of 2,000 TQ, a GATE
       lead of 64 TQ and the release lead 64 TQ above the OFDMA minimum,
       which gives a frame lead of 3,498 TQ (17,490 cycles). The PCS holds
       ready low twelve times for 20,000 to 40,000 cycles, each stall longer
       than the frame lead and starting inside the first control frame after
       the ready time, with 3,000 to 10,000 ready cycles between. In a stall
       every member GATE the builder offers turns late. The allocator holds
       a poll for the full small queue, so the move of a late dynamic head
       waits in the move queue and the next late poll's move fills it, and a
       moved GATE that turns late again is dropped. No GATE leaves after its
       latest egress and no frames overlap, and a GATE held inside its frame
       past its start time is ignored by its ONU. Within the drain bound
       after the last stall (the frame lead, the 480 TQ move lead and two
       frames of every LLID on the tail, then one poll interval and the GATE
       lead, plus 300 cycles, 151,590 cycles here) every LLID gets a GATE.
       For 300 us after that the model judges moves and placement again,
       and every REPORT-driven GATE, and every GATE for a pending request
       counted from its frame's start, leaves within 300 cycles.
       ``COUNT_GATE_MOVES`` is nonzero, ``IRQ_CAUSE.GATE_LATE`` is set, no
       LLID's ``STAT_BURSTS_OK`` or ``STAT_BURSTS_BAD`` is below the
       model's, and what they add above it over all LLIDs equals
       ``COUNT_LATE_GATE_DROPS``. The two counters are read every 50 cycles
       or so through each stall. A drop beyond the moves counted 2,600
       cycles earlier must be of a held head dropped from a full move queue,
       because a moved GATE turns late again no sooner than 543 TQ after its
       move, and the test prints how many there were. The move queue itself
       is not visible at the ports.
     - mux, GATE builder, OFDMA allocator
   * - ``ofdma_deregistration_fixed``
     - LLIDs 0 and 1 fixed, LLID 0 at 12 km alone in a group at phase 1,000
       and first in a group with LLID 1 at phase 5,000 (blocks 0 to 7 and 8
       to 15), LLID 1 alone at phase 3,000, and six loaded ONUs. A 9,600-byte
       frame is queued 100 cycles before the shared group's release, and
       software deregisters LLID 0 300 cycles after it, while the group's
       two member GATEs wait in the timed queue and earlier reservation
       GATEs of LLID 0 are out. No GATE leaves for the old epoch, LLID 1's
       GATE leaves with its own blocks, and for 600 us the group of LLID 0
       alone sends nothing and gives no strobe, at least two of its
       reservations pass unsent and at least two shared frames arrive with
       blocks 0 to 7 unused. The ONU then registers again and must get
       LLID 0, with a new epoch, and at least 8 reservation GATEs in 1 ms.
       The calendar checks of ``ofdma_fixed_frames`` apply throughout.
     - corner case 4, UC3, OFDMA
   * - ``ofdma_discovery_full_calendar``
     - 256 ONUs within 5 km (an RTT range of 3,200 TQ), 32 fixed LLIDs with
       one 200-byte entry each in a full calendar of six groups of 6, 6, 5,
       5, 5 and 5 entries, 1,302 TQ apart, so that each gap just holds the
       1,299 TQ of one dynamic frame, and the other 224 LLIDs loaded at
       0.002 bytes a cycle. The ONUs register under an empty calendar, and
       the full calendar is swapped in after. Then 1.2 million cycles with
       windows of 4,256 TQ due every 20,000 TQ. Each discovery GATE must
       leave after the window before it has closed at the receiver and less
       than a period after it was due, every window must hold reservation
       frames, and every REPORT-to-GATE latency, idle downstream, must be at
       most 300 cycles. The calendar checks of ``ofdma_fixed_frames`` apply
       to every reservation frame, inside a window or not. The test prints
       the max and mean latency, the windows and the reservation frames
       they held, and how far ahead of its GATE each window opened.
     - UC1, UC5, discovery windows over reservations
   * - ``ofdma_jumbo_late_polls``
     - ``jumbo_late_polls`` on the OFDMA build, with the release lead 64 TQ
       above the OFDMA minimum. Every late poll must be moved through the
       allocator to a later frame: ``COUNT_LATE_GATE_DROPS`` stays 0,
       ``COUNT_GATE_MOVES`` is nonzero, no grant's GATE is lost or reaches
       the PCS after its frame's time, every REPORT-driven GATE leaves
       within 300 cycles plus the data frame in flight, the burst counters
       of every LLID equal the model's, and each LLID gets its next GATE
       within 7,173 cycles of the later of its last GATE plus the poll
       interval and the start of the frame its last grant was in (the TDMA
       allowance with the 20 cycles an OFDMA move takes to come back).
     - GATE builder, OFDMA allocator

Each counterexample of the protocol models is a directed case in the
``registration`` or ``dba_cases`` unit test, listed with the models in the
protocol models document.

TDMA tests on the OFDMA build
-----------------------------

The OFDMA tests use the same environment base (``env_base``) as the TDMA
tests, with OFDMA ONUs, receiver and model on top. The table gives, for
every TDMA test, the OFDMA test that runs its checks on the OFDMA build, or
why none does. Units without a ``VARIANT`` parameter (parser, ranging,
registration, DBA, statistics, mux) are the same RTL in both builds.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - TDMA test
     - On the OFDMA build
   * - ``one_onu_end_to_end``
     - Not run, no OFDMA twin is written. Registration, sending in frames
       and the clock wrap are checked on the OFDMA build by
       ``ofdma_registration`` and ``ofdma_timestamp_wrap_frame``.
   * - ``fast_grant_idle``
     - ``ofdma_fast_grant_256``, with 256 LLIDs instead of eight.
   * - ``fast_grant_loaded``
     - ``ofdma_fast_grant_loaded``.
   * - ``jumbo_move``
     - ``ofdma_jumbo_move_tag``.
   * - ``report_all_bits_zero``
     - ``ofdma_report_all_bits_zero``.
   * - ``malformed_mpcpdus``
     - ``ofdma_malformed_mpcpdus``.
   * - ``reset_mid_traffic``
     - ``ofdma_reset_mid_traffic``.
   * - ``random_initial_state``
     - Not run as a test of its own. Every top-level test of both builds
       starts from random flop and RAM values (``--x-initial unique`` and
       ``+verilator+rand+reset+2``) with assertions on.
   * - ``ds_backpressure``
     - ``ofdma_ds_backpressure``.
   * - ``moved_gate_one_frame``
     - ``ofdma_moved_gate_one_frame``.
   * - ``ds_stall_long``
     - ``ofdma_ds_stall_long``. Its stalls are longer than the frame lead,
       so every GATE of a stall turns late and moves through the
       allocator, which holds a poll for the full small queue, and the
       drain bound counts frames on the tail instead of bursts. A member
       dropped late counts ``STAT_BURSTS_BAD`` when the allocator takes its
       cancel and its frame's result when it refuses it, so the burst
       results above the model must add up to the late drops, where the
       TDMA test adds the missing bursts. ``COUNT_GATE_MOVES`` need not
       reach ``COUNT_LATE_GATE_DROPS``, because a held head is dropped
       without a move once the move queue is full and stuck. With a poll
       interval shorter than the loop most grants are served from a
       pending REPORT, so the 300-cycle bound after the drain covers those
       from their frame's start too.
   * - ``jumbo_late_polls``, ``jumbo_late_polls_near``
     - ``ofdma_jumbo_late_polls`` for ``jumbo_late_polls``, with the 20
       cycles an OFDMA move takes to come back in the allowance and each
       poll completed at its frame's start. The model takes a poll-shaped
       GATE as the poll that raced the LLID's REPORT however late it leaves,
       so the test checks the REPORT-driven latency itself.
       ``jumbo_late_polls_near`` is not run. The frame a moved member leaves
       keeps its entry and strobe in the OFDMA build, so the strobe check it
       aims at does not apply.
   * - ``two_reports_one_burst``
     - ``ofdma_two_reports_one_burst``.
   * - ``fast_grant_256``
     - ``ofdma_fast_grant_256``.
   * - ``saturated_upstream``
     - ``ofdma_saturated``. The TDMA gap and granted-fraction figures do
       not apply to frames, so it checks placement at the tail and trims.
   * - ``registration_20km``
     - ``ofdma_registration``, 16 ONUs from 0 to 20 km through colliding
       windows with the backoff rising and falling.
   * - ``drift_alarm``
     - ``ofdma_drift_alarm``. The drifted ONU is not registered again,
       because the OFDMA model gives a new ONU only an LLID that was never
       used. The run without drift is 1 ms before the step and 3 ms after
       it, against 10 ms in TDMA.
   * - ``rogue_burst``
     - ``ofdma_rogue_burst``.
   * - ``deregistration_outstanding``
     - ``ofdma_deregistration_outstanding``.
   * - ``timestamp_wrap_grant``
     - ``ofdma_timestamp_wrap_frame``.
   * - ``live_reconfiguration``
     - ``ofdma_live_reconfiguration``.
   * - ``restart_poll``
     - Not run, no OFDMA twin is written. The restart pass is in the DBA,
       which has no OFDMA arm.
   * - ``mpcpdu_flood_ds_stall``
     - ``ofdma_mpcpdu_flood_ds_stall``, with 48 LLIDs instead of 256, so
       that registration stays short.
   * - ``enable_refused``
     - ``ofdma_enable_refused`` for the OFDMA rules. The rules shared with
       TDMA are not run on the OFDMA top.
   * - ``random_mix``, ``random_mix_2``, ``random_mix_3``,
       ``random_mix_4``
     - Not run, no OFDMA twin is written. The OFDMA ONU model now has the
       injection and delay steps the mix uses.
   * - ``low_rate_tokens``, ``token_conformance``,
       ``excess_redistribution``
     - Not run. They measure DBA token behaviour, which has no OFDMA arm.
       The OFDMA model's token check (no grant above the tokens) runs in
       every OFDMA test.
   * - ``fixed_grants_loaded``, ``fixed_near_far``, ``fixed_20km``
     - ``ofdma_fixed_frames`` (near and far members in one group, one
       entry at 20 km, 29 backlogged LLIDs) and
       ``ofdma_reservation_spacing``.
   * - ``discovery_fixed_collision``
     - ``ofdma_discovery_reservations`` runs windows over reservation
       frames. A REGISTER_REQ that hits a reservation frame is not
       provoked, because the OFDMA ONUs keep their requests clear of them.
   * - ``jumbo_fixed_release``
     - ``ofdma_jumbo_fixed_release``, for 2 ms instead of 3.
   * - ``calendar_swap_mid_period``, ``second_swap_calendar``,
       ``calendar_handover_loaded``
     - Not run. The calendar hand-over is the same RTL in both builds, and
       the OFDMA calendar model follows only a swap to or from an empty
       bank.
   * - ``trim_and_refund``
     - Not run. The OFDMA timeline trims nothing. The allocator's trim to
       64 blocks and its refund are checked in ``ofdma_saturated``.
   * - ``deregistration_fixed``
     - ``ofdma_deregistration_fixed``. LLID 0 shares a group with LLID 1,
       so the frame of the held GATE is still sent by LLID 1 at its own
       blocks, while LLID 0's group of its own must send nothing. The model
       gives the returning ONU the lowest free LLID, as the pool does, where
       the other OFDMA tests give a new ONU only an LLID never used.
   * - ``deregistration_fixed_rogue``
     - Not run, no OFDMA twin is written. In the OFDMA build a reservation
       frame with no live member is judged by the allocator's verdict, and
       a start in it counts as a stale burst.
       ``ofdma_reservation_deregistered`` checks that such a frame raises
       no missing-burst or damaged-fixed event, but no OFDMA test sends a
       rogue burst into its slot.
   * - ``sched_stop_fixed``
     - Not run, no OFDMA twin is written. The OFDMA calendar model follows
       the enable and swaps to and from an empty bank, but not a scheduler
       stop and restart.
   * - ``discovery_full_calendar``
     - ``ofdma_discovery_full_calendar``. A reservation frame takes 649 TQ
       of the receiver whatever its bytes, and dynamic frames fit only in
       the gaps between groups, so the full calendar is 32 entries in six
       groups with one dynamic frame's gap between neighbours. The ONUs are
       within 5 km, so that the windows take 4,256 TQ instead of 13,656 TQ
       of every 20,000, and the 224 LLIDs are loaded lightly rather than
       backlogged. Each grant takes at least one block, and with TDMA's
       load and windows the tail, and the windows placed on it, would run
       many periods ahead of ``now``.
   * - ``watchdog_under_load``
     - Not run, no OFDMA twin is written. The watchdog is in registration,
       which is the same RTL in both builds.
   * - ``calendar_gap_at_minimum``
     - ``ofdma_reservation_spacing`` runs a calendar whose only dynamic
       gap is the OFDMA minimum, and ``config_tables`` checks the block
       starts of the OFDMA check walk.
   * - ``discovery_after_swap``
     - Not run. The walker's block ends come from the same RTL in both
       builds, and the OFDMA calendar model follows only a swap to or from
       an empty bank.
   * - ``swap_settings_change``
     - ``ofdma_swap_settings_change``, with the frame length changed
       instead of the laser on time.
   * - ``long_request``
     - ``ofdma_long_frame``, where a frame longer than the period is the
       long request.

Cover points
============

Each cover point is a ``MO_COVER`` in the RTL or a cover record of a unit
testbench, and the coverage target reports every one that is never hit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Cover points
   * - parser
     - each drop reason, two reasons in one frame, truncation by burst end
       and by a new start, a payload frame with a bad FCS
   * - registration
     - each deregistration cause, two causes in one cycle, the pool empty,
       a REGISTER_REQ refused with the REGISTER queue full, an allocation
       waiting for an owed REGISTER, the last free LLID taken, backoff at 0
       and at its maximum
   * - ranging
     - drift exactly at the threshold, one below it, a second alarm
       suppressed
   * - DBA
     - each class, a REPORT stored as pending, a pending request replaced,
       a completion serving a pending request, a same-LLID stall, a
       REPORT-only grant for low tokens, a bucket clamped at its depth, an
       excess draw limited by the cap and by the pool, a refund, a poll
       held back by the one in the path, a grant waiting for an output
       credit, a waiting request replaced, the issue operation serving a
       waiting request, a restart poll
   * - timeline
     - placement at the tail and at ``t0``, every value of the rounding
       delta, a trim, a trim given up after its hold, a passed block, a
       release moving the tail, a silent release, a merged block, a period
       skipped behind the tail, a bank change, a discovery window spanning
       reservations, a move, a stall on each output, a grant whose burst
       spans the clock wrap
   * - GATE builder
     - each queue offered, an urgent head jumping the order, each late
       action, a move refused by the monitor, a stale drop, every queue
       full, a late head dropped because its move cannot go out, a stuck
       move freed while a head waits and that head moved
   * - mux
     - a control frame waiting for the data frame in flight, a first beat
       withdrawn, ready low inside a control frame, a data frame waiting
       for a moved GATE
   * - burst monitor
     - each result, a start in both heads' windows, a rogue burst, a stale
       burst, a refused cancel, a collision, a damaged fixed burst, a strobe
       in the cycle before a start, both lists full
   * - tables
     - a swap, a merged swap command, a refused swap, a table access
       waiting on a swap, the calendar refresh held by the release walker
   * - statistics
     - back-to-back events for one LLID, a read during an update, each
       source FIFO full
   * - registers
     - each interrupt cause set as it is cleared, a read and write of one
       register in one cycle, each locked register written while running

``dv/coverage/plan`` names what counts each point of this table, and the
coverage target prints every point of the plan with its hits. Points about
RTL state are ``MO_COVER`` points (``mo_dba:pending_replaced_c``). Points
about the stimulus or the outcome the testbench expects are cover records
of a unit testbench (``tb_us_parser:two_reasons_c``), immediate ``cover``
statements placed where the testbench has checked the case against the
design. Verilator counts them in the same coverage file as the RTL points,
under the testbench's file in ``dv/unit/``, so they need no file of their
own. A point about every member of a set is one record, made once the
testbench has seen the last member (``tb_registers:every_locked_written_c``
once every locked register has been written and read back while running).

The cover records are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - Records
   * - ``us_parser``
     - each of the six drop reasons as checked at the drop output, a
       dropped frame with more than one fault, a payload frame with a bad
       FCS
   * - ``ranging``
     - drift exactly at the threshold, one below it, a drift at or over the
       threshold while the LLID's alarm is already raised
   * - ``dba``
     - a REPORT or sweep operation on an active LLID of each class, a REPORT
       stored as pending, a refund for the current epoch
   * - ``timeline``
     - each rounding delta from 0 to 4 cycles between the earliest time and
       the placed arrival, a discovery window over a reservation, a moved
       grant placed, a burst across the clock wrap
   * - ``gate_builder``
     - a frame started from each queue, a stale GATE dropped
   * - ``burst_monitor``
     - each completion result, a rogue burst, a stale burst
   * - ``statistics``
     - every source FIFO seen full (the test fills all of them at once at
       the end of its overflow case)
   * - ``registers``
     - every locked register written and read back while the scheduler runs

Coverage
========

CI builds every test once with Verilator's line and user coverage
(``make test COVERAGE=1``) and takes both the results and the coverage data
from that run, so the tests are not run twice. ``make coverage COVERAGE=1``
then merges the data of every unit test and every top-level test of both
builds and checks it. Run on its own, ``make coverage`` first runs the tests
again with coverage under ``build/coverage/``. Either way the reports go to
``build/coverage/``: the merged data, the annotated sources and
``uncovered.txt``, which lists every point that was missed.

The data holds both builds, and the line and branch figures are given for
each build apart as well as for both together. A build's figure counts the
points of the files in its list (``rtl/mo_tdma.f`` or ``rtl/mo_ofdma.f``)
with the data of the tests that run that build's configuration. The
top-level tests named ``ofdma_`` run the OFDMA model and the others the
TDMA model. A unit test counts for both builds unless
``dv/coverage/builds`` names the one it runs, which it does for the tests
whose modules take the build as a parameter (the four ``timeline`` runs
and ``timeline_ofdma``, for example) and for ``ofdma_allocator``.
``config_tables`` and ``gate_builder`` instantiate both builds' modules and
count for both.
The line points are block bodies, case items and ``else if`` arms, and the
branch points are both arms of every ``if`` (a missing ``else`` included)
and of every ``?:``. A point counts as hit when any instance hits it. Package
functions carry no points in Verilator 5.052, so the package files are
listed as not measured.

The target fails when any of these holds:

* fewer than 90% of the points of either build's files are hit by that
  build's tests (macro models left out)
* a test left no coverage data, or a module of ``rtl/`` has no points
* an ``MO_COVER`` point or a testbench cover record is never hit and is
  not a known miss, or a known miss is hit
* a point of the test plan is not collected, names a point that is not in
  the data, or has fewer hits than it asks for
* an exclusion matches no point, matches more than one line, or names a
  point that a test hits

Each line of ``dv/coverage/exclusions`` gives the file, the text of the
line, the point on it (``if``, ``else``, ``case``, a cover name or ``*``)
and the reason it cannot be reached. The line is found by its text, so an
exclusion follows its line when the file above it changes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - measured by
     - ``make test COVERAGE=1`` and ``make coverage COVERAGE=1`` in the
       last run of ``.ci/run``, on a clean clone of the current RTL
   * - lines and branches of ``rtl/``
     - 99.0% of 2,257 points, both builds together
   * - lines and branches per build
     - 96.8% for the TDMA build's files and 95.5% for the OFDMA build's
   * - ``MO_COVER`` points and cover records
     - every one hit but the excluded ones, with no known miss
   * - exclusions
     - 9 (``dv/coverage/exclusions``)
   * - test plan cover points
     - all 74 of ``dv/coverage/plan`` collected
   * - tests in the data
     - the 27 unit test runs (the four ``timeline`` runs and the two
       ``ram_sp`` variants counted apart) and the 50 TDMA and 35 OFDMA
       top-level tests of ``dv/top/Makefile``, 112 in all

Every unit test now runs instrumented, and ``dv/coverage/uninstrumented``
is empty. The timeline unit test used to fail only in its instrumented
build, because Verilator 5.052 merges neighbouring inline ``$urandom``
calls differently in the plain and the coverage build, so one seed gave
two different stimuli. Its testbench now draws every value through
out-of-line functions, and the two builds run the same stimulus. The other
unit testbenches that used ``$urandom`` draw the same way and print a count
and checksum of their draws at the end, and the rest use xorshift
generators of their own. The registers testbench gives each process that
draws a stream of its own, because the two builds also wake the processes
of one time step in different orders. Each of these testbenches printed
the same counts and checksums in its plain and its coverage build.

The cover points that no test reaches yet are listed with their reasons in
``dv/coverage/known_misses``. They are printed as known misses and do not
fail the target, but one that a test hits fails it until it leaves the
list. A known miss of a testbench cover record names the testbench file
(``dv/unit/<test>/tb.sv``) in place of the RTL file.

Formal checks
=============

``make formal`` runs the proof task of each of the ten ``.sby`` files of
``formal/`` at ``NUM_LLIDS`` = 4, and the cover task named ``reach`` where a
file has one, and for each proof the same properties as concurrent SVA in a
Verilator run with random legal inputs (seeds 1 and 2). It prints every
property with its mode, depth and result, and fails on a property that does
not reach the result its proof states. ``formal/README.rst`` describes the
wrappers, their assumptions and what each proof leaves out. The README's
results list every proof with its result and the run time of ``make
formal`` in the last CI run.

The DBA's netlist keeps some x constants after techmap, which the AIGER
writer refuses, so ``dba_grant.sby`` turns them into free inputs, which
covers every value they could take. The running timeline check reaches the
walkers' start and bank swaps but no fixed burst, pass or trim, and the DBA
check reaches the grants that leave in steps 23 and 24, so those events are
checked in the Verilator runs only. ``registers_derive`` proves that the
walk over the active tables is never done before the derived values of the
scheduler enable (``derive_first_a``).

CI targets
==========

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - Target
     - When
     - What it runs
   * - ``lint``
     - every landing
     - Verilator ``-Wall`` and slang on each shipped build, every waiver
       with its reason
   * - ``test``
     - every landing
     - every unit and top-level test, each printing its result, ending with
       ``N passed, N failed``
   * - ``elab``
     - every landing
     - Yosys reads the whole design and finds no latch, combinational loop,
       undriven or multiply driven net
   * - ``model``
     - outside CI
     - the registration and DBA pipeline models with rumur
   * - ``coverage``
     - every landing
     - the coverage data of the ``test`` run, which CI builds with coverage,
       against 90% of the RTL's lines and branches, every exclusion with
       its reason, and every ``MO_COVER`` point hit (Coverage, above)
   * - ``formal``
     - every landing
     - SymbiYosys at ``NUM_LLIDS`` = 4 and the same properties in Verilator
       (Formal checks, above). Still planned: no GATE for a stale epoch,
       nothing lost or duplicated in the expected lists and descriptor
       queues, a REPORT granted within a bound, and an unbounded proof with
       the calendar.
   * - ``mutants``
     - every landing
     - the 50 one-line RTL faults of ``dv/mutants/mutants.tsv``, drawn
       across the units with 24 in control logic, each with the unit test
       that catches it. Each runs on its own copy of the tree, and a kill
       counts only when the same test passes without the fault. A survivor
       gets a new test or an equivalence proof, and at most two are waived
       with a reason. In the last CI run ``make mutants`` killed 46, and 2
       were proved equivalent and 2 waived.
   * - ``synth``, ``pnr``
     - release
     - synthesis and timing before placement of the whole top
       (``make synth``), and layout unit by unit over the layout
       partition (``make pnr``, or ``make -C syn pnr TOP=<unit>`` for
       one unit), on ASAP7 at 312.5 MHz at both corners
