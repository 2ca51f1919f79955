=========================
Mellen-OLT specification
=========================

Mellen-OLT is the upstream scheduling and control plane of one 10 Gb/s PON
port of an OLT. It sits between the port's MAC-side frame streams and the
PCS, passes payload frames through in both directions, and inserts and
extracts the MPCP control frames of our house dialect. Every REPORT that
arrives from an ONU is turned into a grant size, a place on the upstream
timeline and a GATE on the downstream stream within a few hundred cycles,
with no firmware in the loop. The block also runs discovery and
registration, keeps every ONU's round-trip time, watches the upstream bursts
and keeps per-LLID statistics.

Two variants are built from one source tree and selected by the top-level
parameter ``VARIANT``. The TDMA build gives every grant a slot of time on the
upstream. The OFDMA build gives every grant a range of subcarrier blocks for
a number of symbol times and tells each ONU how long to wait so that the
symbols of all ONUs in a frame arrive together. What follows applies to both
builds unless a section says otherwise.

The ports, the message formats and the outcome of every pair of requests
that can meet are in the interface document. The register map is in the
register section. This document says what the block does and why, and it
rules over any other description of the design.

Units and what passes between them
==================================

The block is one clock domain. Each unit below is one module (or a few)
under ``rtl/``, and the shared definitions are in ``mo_pkg``,
``mo_mpcp_pkg`` and ``mo_reg_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Unit
     - Module
     - Job
   * - Time base
     - ``mo_time_base``
     - MPCP clock in TQ and cycle phase, software time load, service-cycle
       boundary
   * - Upstream parser
     - ``mo_us_parser``
     - payload pass-through to the MAC, MPCPDU removal, FCS check, decode,
       drops by reason, ingress stamp
   * - Registration
     - ``mo_registration``
     - discovery windows and backoff, registration handshake, LLID pool,
       epochs, deregistration, watchdog, REGISTER frames
   * - Ranging
     - ``mo_ranging``
     - RTT from every accepted MPCPDU, RTT table, drift alarm, RTT look-up
   * - DBA engine
     - ``mo_dba``
     - grant sizes from service levels and token buckets, limited service,
       excess pool, grants in service, pending requests, idle polling
   * - Timeline scheduler
     - ``mo_timeline``
     - bytes to TQ, placement on the upstream, the fixed-grant walkers,
       reservations, trimming, discovery windows, moves
   * - GATE builder
     - ``mo_gate_builder``
     - GATE and REGISTER frames, descriptor queues, epoch and deadline
       checks, moves and cancels
   * - Downstream mux
     - ``mo_ds_mux``
     - control frames into the data stream at frame boundaries, timestamp
       and wait-time fill, FCS
   * - Burst monitor
     - ``mo_burst_monitor``
     - expected-burst lists, burst classification, receiver reset strobe,
       completions, discovery window results
   * - Statistics
     - ``mo_statistics``
     - per-LLID counters in RAM
   * - Registers and tables
     - ``mo_registers``, ``mo_registers_derive``, ``mo_config_tables``,
       ``mo_config_check``, ``mo_config_calendar``,
       ``mo_config_calendar_check``
     - AXI4-Lite slave, configuration, enable and swap checks and their
       refusals, values computed at enable, locked registers, interrupt,
       global counters, shadowed tables and their swap, calendar banks and
       their hand-over
   * - OFDMA allocator
     - ``mo_ofdma_allocator``
     - OFDMA build only: frames, block ranges, member lists, wait-time
       targets

Inside the block an LLID is an index from 0 to ``NUM_LLIDS``-1 (``llid_t``).
On the wire the sideband LLID is 16 bits, a registered LLID is sent as its
index, and 0x7FFF is the broadcast LLID.

The structs of ``mo_pkg`` carry everything that passes between units. A path
marked as a pulse has no ready, and the flow-control section gives the
handshake, rate and buffering of every path.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Struct
     - From, to
     - What it carries
   * - ``mpcp_rx_t``
     - parser to registration (pulse)
     - one decoded MPCPDU that passed every parser check, with its arrival
       stamp, wire timestamp, sideband LLID, source MAC and message fields
   * - ``rx_frame_t``
     - parser to burst monitor (pulse)
     - one per received frame at its end, good or not, MPCPDU or not
   * - ``range_event_t``
     - registration to ranging
     - an accepted MPCPDU with its LLID resolved, and ``set_reference`` for
       a REGISTER_REQ
   * - ``report_t``
     - ranging to DBA
     - a REPORT after its RTT update
   * - ``drift_alarm_t``
     - ranging to registration (pulse)
     - an LLID whose RTT drifted by the threshold or more
   * - ``llid_ctrl_t``
     - registration to DBA
     - activation or deregistration of an LLID with its new epoch
   * - ``grant_req_t``
     - DBA and registration to timeline
     - a grant to place, with kind, epoch, tag, bitmap, force-report flags,
       per-queue lengths and total bytes
   * - ``refund_t``
     - timeline to DBA
     - bytes trimmed off a grant, returned with their tokens
   * - ``discovery_req_t``, ``discovery_window_t``
     - registration to timeline and back
     - a discovery window to place, and where it landed at the receiver
   * - ``gate_desc_t``
     - timeline to GATE builder, and builder to timeline as a move
     - a placed grant, with its ONU start time, burst length, arrival,
       latest egress time and expected-burst index
   * - ``expect_t``
     - timeline to burst monitor
     - an expected burst at the receiver
   * - ``cancel_t``
     - GATE builder to burst monitor (pulse)
     - an expected entry whose GATE will not be sent
   * - ``completion_t``
     - burst monitor to DBA
     - the result of an expected entry, with its tag
   * - ``discovery_result_t``
     - burst monitor to registration (pulse)
     - collision and activity of a discovery window, at its close
   * - ``register_desc_t``
     - registration to GATE builder
     - a REGISTER frame to send
   * - ``stat_event_t``
     - units to statistics (pulse)
     - one counter update for one LLID
   * - ``sla_entry_t``, ``llid_entry_t``, ``calendar_entry_t``
     - tables to DBA and timeline
     - the active service-level, LLID and calendar entries

Besides these, registration drives two flop vectors that every unit reads in
the same cycle: ``active`` (one bit per LLID) and ``epoch`` (eight bits per
LLID). The configuration struct ``cfg_t`` comes from the registers.

Three single-bit signals serve the moves of late GATEs.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Signal
     - From, to
     - Meaning
   * - ``cancel_refused``
     - burst monitor to GATE builder (pulse)
     - in the cycle after a cancel whose entry already had its result or
       had left the monitor
   * - ``move_pending``
     - GATE builder to timeline
     - a move is waiting for the monitor's answer to its cancel
   * - ``gate_waiting``
     - timeline to GATE builder
     - the timeline's output stage holds a placed GATE it has not pushed

Timing reference
================

MPCP clock
----------

There is one clock, ``clk_i`` at 312.5 MHz (3.2 ns). The 32-bit streams
carry 10 Gb/s at this clock, and a time quantum (TQ) of 16 ns is five
cycles. The time base holds ``now`` as a 32-bit TQ count and a
cycle phase from 0 to 4 (``time_t``). The phase advances every cycle and the
TQ count advances when the phase wraps from 4 to 0.

All time arithmetic is modulo 2^32 TQ and every comparison uses the signed
difference (``time_add``, ``time_sub`` and ``time_before`` in ``mo_pkg``), so
the design runs across a wrap of the clock, including a wrap inside a grant,
as long as no interval it compares reaches 2^31 TQ (34 s). The longest
intervals it compares are the watchdog and ACK timeouts and the discovery
period, which software keeps below 2^31 TQ.

Software can load the clock (``REG_TIME_LOAD``, then ``COMMAND.TIME_LOAD``)
only while the scheduler is stopped. The cycle after the command, ``now`` is
the loaded value with phase 0. A load while the scheduler runs is ignored.
Software should load the clock before any LLID registers, because the token
and poll times that the DBA keeps for registered LLIDs are not adjusted by a
load.

Service-cycle boundary
----------------------

``REG_CYCLE_PERIOD`` holds the service-cycle period in TQ as 16.8 fixed point
(125 us is 7,812.5 TQ, 0x1E8480). The time base accumulates the period in
cycles with the fraction kept, so boundary k falls in the cycle
``floor(5 * k * period)`` after the origin, which is within one cycle of the
exact time. The origin is reset or the last time load. ``cycle_boundary_o``
is a one-cycle pulse, and it runs whether or not the scheduler is enabled.
At a boundary a pending table swap takes place and the DBA's excess pool is
cleared. The fixed-grant walkers number the periods by the same
accumulation, so their period k starts at boundary k.

Downstream timestamps
---------------------

Every downstream MPCPDU starts on a TQ edge. The mux presents the first beat
of a control frame only in a cycle with phase 0, so the PCS accepts it
(``ds_out_valid_o``, ``ds_out_ready_i`` and ``ds_out_sof_o`` high together)
only in such a cycle. The timestamp field (bytes 16 to 19) is the TQ count
of that cycle plus ``PCS_TX_LATENCY_TQ`` (8). The PCS sends the first byte
onto the fiber that long after acceptance, so the timestamp is the
OLT time at which the frame leaves the OLT. An ONU loads its clock from the
timestamp when the first byte reaches it, so its clock runs behind the OLT's
by exactly its downstream propagation delay.

Upstream stamps and RTT
-----------------------

The house dialect requires every ONU to start each of its MPCPDUs on a TQ
edge of its own clock, and to write that TQ into the timestamp field. The
parser stamps each incoming frame with ``now`` in the cycle its first beat
is on ``us_in`` minus ``PCS_RX_LATENCY_CYCLES`` (37). That stamp is the
frame's arrival time at the OLT, in cycles.

The round-trip time of an ONU is its MPCPDU's arrival stamp minus the
timestamp the ONU wrote into it, taken as (timestamp, phase 0). It is kept in
cycles as ``rtt_t`` (14 bits of TQ and a phase), and it is exact to one
cycle because both ends work on TQ edges and the only rounding is the
arrival's cycle. The range of 0 to 20 km gives RTTs of at most 12,500 TQ.
The RTT does not include the ONU's processing time, because the ONU stamps
its MPCPDU when it sends it.

Arrival times at the receiver (the tail of the timeline, expected bursts,
reservations and discovery windows) are kept in cycles. ONU start times on
the wire are whole TQ of the ONU's clock.

A burst that an ONU starts at its time S arrives at the OLT at
``A = (S, 0) + RTT``. The PCS asserts ``us_burst_start_i`` at port time
``A + PCS_RX_LATENCY_CYCLES``, with the same latency as data.

Start times, leads and deadlines
--------------------------------

A grant is placed by choosing its arrival at the receiver first and deriving
the ONU start time from it. For a dynamic grant the ONU start time S is the
earliest arrival minus the RTT, rounded up to a whole TQ, so the burst
arrives at most one TQ after the earliest arrival and never before it. For a
fixed reservation S is rounded to the nearest TQ, so the burst arrives within
two cycles of its scheduled time.

Three configured leads govern the downstream side.

``gate_lead_tq``
   The time the timeline allows between placing a grant and the GATE's
   latest egress, on top of the ONU's processing margin. It covers the path
   through the builder and mux and the control frames that may be ahead.

``latest_egress_tq``
   The last TQ in which a GATE's first beat may be accepted by the PCS,
   ``S - proc_margin_tq - PCS_TX_LATENCY_TQ``. A GATE sent at or before it
   reaches its ONU at least ``proc_margin_tq`` before S. A GATE that would
   leave later is late (see moves).

``release_lead_tq``
   How far ahead of its arrival a fixed grant is released. A reservation
   with arrival A is released when ``now >= A - release_lead_tq``.

Example. An ONU at 10 km has an RTT of 6,250 TQ. With ``proc_margin_tq`` of
2,188 and ``gate_lead_tq`` of 64, a REPORT placed at ``now = 1000`` (phase 0)
on an idle upstream gets the earliest arrival
``1000 + 6250 + 2188 + 64 + 8 = 9510`` TQ. S is 3,260, the burst arrives at
9,510, and the latest egress is ``3260 - 2188 - 8 = 1064``, which leaves 64
TQ (320 cycles) for the GATE to reach the PCS.

The REPORT-to-GATE path
=======================

The main job of the block is the path from a REPORT to its GATE. We follow
one REPORT through the units here, and the later sections give each unit's
rules in full.

1. The parser sees the REPORT's last beat, checks its FCS and fields, and
   hands one ``mpcp_rx_t`` to registration. The frame never shows on the
   upstream MAC output.
2. Registration checks that the sideband LLID is active with the epoch the
   REPORT carries, updates the LLID's last-seen time and passes a
   ``range_event_t`` to ranging.
3. Ranging computes the RTT, updates the RTT table, checks drift and passes
   the REPORT to the DBA as ``report_t``.
4. The DBA reads the LLID's context and active table entries, refills the
   token buckets, sizes the grant, splits it over the queues and sends a
   ``grant_req_t`` to the timeline. If a grant is still in service, the
   REPORT is kept as the pending request instead, and if the output queue
   to the timeline is full it waits in the context until there is room.
5. The timeline converts the bytes to a burst length, looks up the RTT,
   places the burst after the tail and around the fixed reservations, and
   writes an expected entry to the burst monitor and a descriptor to the GATE
   builder.
6. The builder formats the GATE and offers it to the mux ahead of
   everything else. The mux takes it at the next frame boundary and phase 0,
   fills in the timestamp and appends the FCS.

Cycle budget
------------

Requirement: at most 300 cycles from the REPORT's last beat at ``us_in`` to
the GATE's first beat accepted at ``ds_out``, with 256 LLIDs active and an
idle downstream. The internal path may take at most 100 cycles. The rest is
for control frames already on the wire or queued ahead of the GATE, at most
nine of them at 21 cycles each (189 cycles).

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Unit
     - Cycles
     - Measured from, to, and what is included
   * - Parser
     - 6
     - last beat at ``us_in`` to ``mpcp_valid``, including the FCS check
   * - Registration
     - 4
     - ``mpcp_valid`` to ``range_valid``
   * - Ranging
     - 6
     - event accepted to ``report_valid``, one RTT read and write
   * - DBA
     - 16
     - REPORT accepted to ``grant_valid``, including one operation already
       issued, a same-LLID stall, the table look-up (4 cycles), refill and
       sizing
   * - Timeline
     - 18
     - grant accepted to ``gate_valid``, including one release or placement
       ahead, the RTT look-up, the bytes-to-TQ multiply and the placement
   * - GATE builder
     - 8
     - descriptor accepted to the first beat offered on the control stream
   * - Downstream mux
     - 8
     - first control beat offered to its acceptance at ``ds_out``, including
       up to 4 cycles of waiting for phase 0
   * - Timeline, lower-priority work in progress
     - 20
     - a discovery window placement already started, after which the
       placement walker skips up to 17 calendar periods and the
       reservations behind the window before it presents the next block
       (see discovery windows)
   * - Total
     - 86
     - limit 100

With the internal path at 86 cycles and nine frames ahead at 189 cycles, a
REPORT-driven GATE reaches the PCS within 275 cycles. Under downstream load
it also waits for the data frame in flight, at most 9,600 bytes
(2,400 cycles), because the mux switches only at frame boundaries. A GATE
that turns late behind that frame is moved, and no other data frame starts
before it is back, so it still goes out right after the frame.

Flow control and arbitration
============================

One MPCPDU arrives on the upstream at most every 16 cycles (a 64-byte frame
is 16 beats). Every unit on the path from the parser to the DBA accepts one
event every 16 cycles without loss, and the DBA and the timeline each accept
one request every 2 cycles. Every arbiter on the path serves REPORT-driven
work first, then timed fixed grants, then polls, discovery and REGISTER_ACK
grants. The sweep and discovery may each have only one request in the path
at a time, so at most nine frames are ever ahead of a REPORT-driven GATE.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Path
     - Handshake
     - Rate, buffering and order
   * - PCS to parser
     - none
     - The upstream cannot be held. Payload frames reach the MAC at a fixed
       latency of 5 cycles (``US_PASS_LATENCY``).
   * - Parser to registration
     - pulse
     - At most one MPCPDU every 16 cycles. Registration holds up to four
       MPCPDUs and four range events. An MPCPDU waits only for room towards
       ranging, or towards the DBA for an activation or deregistration, and
       both take at least one event every 16 cycles. It never waits for the
       REGISTER path, so the input cannot overflow.
   * - Registration to ranging
     - valid/ready
     - Ranging takes one event at a time, at least one every 8 cycles while
       the timeline looks up RTTs at full rate, because a look-up uses one
       RAM cycle and has priority over event updates.
   * - Ranging to DBA
     - valid/ready
     - REPORTs in arrival order.
   * - Registration to DBA
     - valid/ready
     - activations and deregistrations, highest priority at the DBA.
   * - Burst monitor to DBA
     - valid/ready
     - Completions in the order of each list. The monitor keeps up to eight
       waiting. Only control requests, REPORTs and the same-LLID stall can hold a
       completion back in the DBA. Each operation ahead of it issues at most
       6 cycles after the one before, and REPORTs and control requests come
       at most one every 16 cycles each, so a completion taken by the DBA
       issues within 112 cycles.
   * - Timeline to DBA
     - valid/ready
     - refunds, at most one per placement.
   * - DBA issue
     - internal
     - One context operation every 2 cycles, in the order
       deregistration/activation, REPORT, completion, refund, issue, sweep.
       No operation waits for room in the output queue, so the DBA takes one
       REPORT every 16 cycles whatever the timeline does.
   * - DBA to timeline
     - valid/ready
     - A grant from a REPORT or a completion is never queued behind more
       than one poll.
   * - Timeline input
     - internal
     - moves, then DBA grants, then REGISTER_ACK grants, then discovery
       windows. Releases of fixed reservations take the release path and
       reach the output stage ahead of the placement stage.
   * - Timeline to burst monitor, to GATE builder
     - valid/ready
     - The timeline stalls while either is not ready. Grants then wait in
       the DBA's output queue (eight entries) and as waiting requests in its
       context words, and the DBA keeps taking requests.
   * - Timeline to ranging
     - request/response
     - RTT look-up, response 2 cycles after acceptance.
   * - Registration to GATE builder
     - valid/ready
     - REGISTER descriptors. The builder holds two and registration four
       more.
   * - GATE builder to mux
     - valid/ready
     - One frame at a time. The first beat may be withdrawn before the mux
       takes it, because the builder picks its head again every cycle. The
       mux takes a first beat only at phase 4 and shows it to the PCS at
       the next phase 0. In the cycle after that attempt it pulses
       ``ctl_started`` (the PCS accepted the beat, and beats 1 to 14
       follow with valid held) or ``ctl_refused`` (the mux has discarded
       the beat). The builder keeps the descriptor until ``ctl_started``,
       and after ``ctl_refused`` it picks again with the stale and late
       checks below, so a GATE held off by the PCS is moved or dropped
       exactly as one found late at selection. While a moved GATE is on
       its way back, ``ctl_coming`` holds off data (see the downstream
       mux).
   * - GATE builder to timeline
     - valid/ready
     - Moves, served first at the timeline. While a move waits for the
       monitor's answer, ``move_pending`` holds off the other requests at
       the timeline input.
   * - GATE builder to burst monitor
     - pulse
     - Cancels. A cancel takes effect unless its entry already has a
       result, and the monitor then pulses ``cancel_refused`` in the next
       cycle.
   * - MAC to mux, mux to PCS
     - valid/ready
     - control frames before data, switching only at frame boundaries.
   * - Units to statistics
     - pulse
     - one FIFO of depth 4 per source, served one event every 2 cycles.
   * - DBA to tables
     - fixed latency
     - look-up of the active banks (service-level entry, LLID entry and the
       LLID's number of entries in the active calendar), data after
       ``TABLE_READ_LATENCY`` (4) cycles, one look-up per cycle at most.
   * - Registers to tables and statistics
     - valid/ready, done
     - software table and counter access, served in cycles the DBA and
       the update pipeline leave free.

Grant sizing
============

The DBA keeps one 256-bit context word per LLID in a one-port RAM
(256 x 256) and runs one read-compute-write operation on it at most every 2
cycles. An operation whose LLID is still between its read and its write is
stalled until the write is done. There is no bypass.

An operation issues in an even cycle and looks up its table entries then.
It reads the context two cycles later, so that the entries arrive with the
refill multiply, and it writes back five cycles after the read, in an odd
cycle:

=====  ==============================================================
Cycle  Stage
=====  ==============================================================
0      issue, table look-up
2      context read
3      context data, elapsed time, request sums start
4      table entries, refill partial products
5      refill sum and clamp, request total against window and minimum
6      sizing with the pool, epoch check, decision, output credit
7      epoch checked again, context write, tokens and pool charged,
       queue split into the output queue's free entry
8      grant counted in the output queue, or dropped if withdrawn
=====  ==============================================================

A new operation is stalled only by one on the same LLID that would write
after its read, which is one in cycle 2 or 4 when it issues. The one in
cycle 6 writes first, so it holds back only an issue operation, whose
waiting mark that decision may still change. The grant is counted in the
output queue two cycles after the decision. With one operation on the same
LLID issued in the cycle a REPORT is accepted, the REPORT reaches
``grant_valid`` 15 cycles after its acceptance.

Because operations are at least two cycles apart, a register loaded as an
operation leaves one stage keeps it through the next two, so each pipeline
register serves a pair of stages (look-up and read, RAM data and multiply,
refill and decision, write and count). The RAM's read data holds until the
next read, so the multiply stage takes the context straight from the RAM
output. Only the 30 bits of state that the decision reads and changes
(epoch, flags, tag and last grant) travel with the operation. The refilled
buckets are registered once for the decision and the write, and the write
puts the word together again. The request lengths travel once as well. In
cycle 3 a REPORT for the context's epoch brings its own lengths and every
other operation takes the pending ones, and the write stores that request
as the pending lengths, which leaves them unchanged wherever no new request
is kept. A REPORT whose decision finds registration's epoch retired leaves
its lengths in the word with the pending flag as it was. No grant is sized
from them, because every sizing needs registration's epoch, and the
deregistration that follows clears the flag.

Registration can retire an epoch at any cycle, so the decision and the write
each compare the context's epoch with registration's ``active`` and
``epoch`` flops of the LLID. Decisions fall in even cycles and writes in odd
ones, so both use one 256-way look-up, addressed by the cycle's slot.

The split runs in the write cycle and its grant goes straight into the free
entry at the tail of the output queue (eight entries). Because a grant never
exceeds its request, the queues it passes keep their whole report and only
the queue it ends in is cut, so the split needs one compare per queue start
and one subtract. The entry is counted in the next cycle unless the write
found the epoch retired, and a withdrawn grant's entry is taken again by the
next write. Entries keep the lengths but no bitmap, which is rebuilt at the
head from the nonzero lengths.

The DBA has one output credit for each entry of its output queue to the
timeline. An operation takes a credit when it decides on a
grant, and the credit comes back when the timeline takes the grant. REPORTs,
completions, refunds and control requests never wait for a credit before
they issue. The issue operation and the sweep (see below) start only while
the credits exceed the operations in flight that may still take one, so
they always find a credit at their decision.

Service classes
---------------

Each LLID has an entry in the LLID table that names its service-level entry
(``sla_index``), and the service-level entry gives its class.

``CLASS_DISABLED``
   The LLID gets no grant. A disabled LLID entry (``enable`` clear) is
   treated the same way.

``CLASS_FIXED``
   The LLID gets only its calendar grants. Its REPORTs are accepted (they
   keep the watchdog and the RTT fresh) but size no grant. It is polled only
   while the calendar has no entry for it.

``CLASS_ASSURED``
   The LLID is granted what it reports, up to its maximum window and its
   committed (CIR) tokens.

``CLASS_BEST_EFFORT``
   The LLID is granted what it reports, up to its maximum window. The part
   above its committed tokens comes from the cycle's excess pool, and every
   byte is capped by its peak (PIR) tokens.

Queue reports and grant lengths are bytes on the wire, including each
frame's preamble and inter-frame gap. Every grant also carries one REPORT,
which the timeline adds as ``REPORT_WIRE_BYTES`` (84).

Token buckets
-------------

Each assured or best-effort LLID has a committed and a peak bucket. A rate
(``cir_rate``, ``pir_rate``) is 24 bits, in bytes per TQ as 8.16 fixed point,
so one unit is 2^-16 bytes per TQ (about 7.63 kb/s) and the line rate of
20 bytes per TQ is 0x140000. A depth (``cir_depth``, ``pir_depth``) is 20
bits of whole bytes.

Refill is lazy. At every operation on an active LLID the DBA computes the
time since the LLID's last refill, multiplies it by each rate and adds the
product to the bucket, clamped at the depth. This holds for every operation
that reads an active context, whatever it then does, so a dropped REPORT, an
ignored completion or a refund of an old epoch refill too. The refill time
is the TQ count in the cycle the operation issues, and the rates and depths
are those of the look-up. A depth lowered by a swap takes effect at the next
refill.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Quantity
     - Width
     - Format
   * - rate R
     - 24
     - unsigned integer, bytes per TQ times 2^16
   * - elapsed time e
     - 22
     - whole TQ, ``(now.tq - last_refill) mod 2^22``
   * - product e x R
     - 46
     - bytes times 2^16, exact
   * - tokens held
     - 36
     - 20.16 fixed point bytes
   * - sum before the clamp
     - 47
     - at most (2^36 - 1) + (2^46 - 1), below 2^47

The refill is exact for every legal rate. Any 24-bit value is a legal rate,
the elapsed time is a whole number of TQ below 2^22, and their product is an
integer below 2^46 that the 46-bit product holds without rounding. Because
the bucket keeps the same 16 fraction bits as the rate, the sum loses
nothing either, and the clamp at ``depth x 2^16`` is a compare. Nothing is
rounded anywhere, so a bucket filled in a hundred small refills holds exactly
what one refill over the same time would give. For example, 10 Mb/s is 0.02
bytes per TQ and software programs R = 1,311 (10.002 Mb/s). After 1,000 TQ
the bucket has gained 1,311,000 units, 20.004 bytes, whether that
took one refill or a thousand.

The elapsed time is kept modulo 2^22 TQ (67 ms). This is exact because the
sweep visits every active LLID at least once per pass, and a pass takes at
most ``NUM_LLIDS`` x 4,096 cycles with the largest legal sweep step, about
210,000 TQ, far below 2^22. An assertion checks that no active LLID goes
unvisited for 2^21 TQ while the scheduler runs. The multiply is split into
four 16 x 16 partial products in one stage and summed in the next.

The sweep rests while the scheduler is stopped and pauses while the timeline
is held. A stop or a hold longer than 2^22 TQ therefore loses whole multiples
of 67 ms from the next refill, and the bucket gains less than it should. It
never gains more, and the loss is at most one bucket's depth. A time load
moves the elapsed time the same way, like every time the DBA keeps.

A bucket starts full when its LLID is activated, at the depths of the
service-level entry that the activation looks up. A grant deducts its bytes
from the buckets at the moment it is sized, so no grant ever exceeds the
tokens available then. Tokens are deducted in whole bytes, and the
fraction stays in the bucket. A grant that is withdrawn in its write cycle,
because registration has retired the epoch, deducts nothing.

Sizing a grant
--------------

A grant is sized from a REPORT, or from the pending request when a
completion takes the previous grant out of service. Let Q be the sum of the
reported lengths, W the LLID's ``max_window``, C and P the whole bytes in the
committed and peak buckets after refill, X the ``excess_cap`` and E the
excess pool.

* Window part: ``Gw = min(Q, W)``.
* Assured: ``G = min(Gw, C)``. Nothing is drawn from the pool.
* Best effort: ``Gc = min(Gw, C, P)``, then the pool part
  ``Ge = min(Gw - Gc, X, E, P - Gc)``, and ``G = Gc + Ge``.
* Minimum grant: if G is less than ``min(Q, min_grant_bytes)``, the DBA
  issues a REPORT-only grant instead (zero bytes), deducts nothing and draws
  nothing.
* Otherwise the assured LLID loses G committed tokens, and the best-effort
  LLID loses Gc committed tokens, G peak tokens and Ge from the pool.
* Contribution: for an assured or best-effort LLID with Q less than W,
  ``W - Q`` is added to the pool (saturating at 2^24 - 1), whether the grant
  carries bytes or is REPORT-only.

These rules run only when the request is sized and its grant is issued, in
the operation that takes the output credit. A request that finds no credit
contributes nothing and is sized again, with the tokens and the pool of
that moment, by the issue operation that grants it. A REPORT with Q of zero
contributes nothing either.

For example, take a best-effort LLID with W = 20,000, C = 3,000,
P = 9,000, X = 4,000 and a pool of E = 10,000, which reports Q = 12,000.
Then Gw = 12,000, Gc = 3,000 and Ge = min(9,000, 4,000, 10,000, 6,000) =
4,000, so the grant is 7,000 bytes. The committed bucket drops to 0, the peak
bucket to 2,000, and the pool to 10,000 - 4,000 + 8,000 = 14,000.

Because Gc and Ge share their bounds, the hardware forms G as
``min(Gw, P, C + min(X, E))`` and Gc as ``min(Gw, P, C)``, which give the
same values, and it compares every bound in parallel so that the pool is
read and the size settled in one stage.

``min_grant_bytes`` is one longest upstream frame plus a REPORT, for example
1,538 + 84 = 1,622 bytes. The minimum-grant rule keeps a low-rate LLID from
spending its tokens on grants too small to carry a frame. The LLID keeps
sending REPORTs in REPORT-only grants until its buckets cover a frame, and
then gets one grant for it. A service-level entry whose depths or window are
below ``min_grant_bytes`` is refused at swap.

The granted bytes are split over the reported queues in strict priority,
queue 0 first. Queue n gets ``min(q_n, what is left)``. The grant bitmap has
a bit for each queue given a nonzero length, and the force-report flags are
the LLID entry's ``force_report``, or 0xFF if that is zero. A REPORT-only
grant has an empty bitmap. A REPORT with Q of zero (including one with all
eight bitmap bits set and zero lengths) marks the LLID idle and sizes no
grant.

Excess pool
-----------

The pool counts bytes of window that LLIDs did not ask for in the current
service cycle. It is cleared at every cycle boundary, between two DBA
operations, and it is served first come first served. Only best-effort LLIDs
draw from it, each at most ``excess_cap`` per grant. A table swap happens at
a boundary, so every swap also clears the pool.

An operation reads the pool in its sizing stage (cycle 6) and changes it in
its write stage (cycle 7). Operations are at least two cycles apart, so the
next one always reads the changed value. A boundary in the cycle of a
sizing clears the pool before that operation, which then draws from an
empty pool and keeps its contribution. A boundary in the cycle of a write
clears the pool after that operation, whose change is lost with the rest of
the old cycle's pool.

Grants in service
-----------------

A non-fixed LLID has at most one dynamic or poll grant in service, so an ONU
holds at most one such grant. Each grant carries a 2-bit tag, which the DBA
increments at every grant it issues for the LLID and which the expected
entry keeps.

* A grant leaves service only at the completion of its own expected entry,
  that is, a completion whose epoch and tag match the context. The results
  that count are on time, early, late, missing and dropped.
* A REPORT never takes a grant out of service. A REPORT that arrives while a
  grant is in service becomes the LLID's pending request, and a newer REPORT
  replaces it. No REPORT is dropped for lack of room.
* A completion that takes the grant out of service serves the pending
  request at once, in the same operation.
* A dynamic grant that finds no output credit when it is sized is not
  issued. Its request stays as the pending request with nothing in service,
  and the LLID is marked as waiting in a flop vector (one bit per LLID).
  The issue operation serves the marked LLIDs round robin as credits come
  back. It reads the context again and sizes the grant from the pending
  request then, so a newer REPORT replaces the waiting one (a REPORT with Q
  of zero clears it) and a deregistration clears it.
  The round-robin search takes two cycles over 16 groups of 16 marks. The
  first finds each group's first mark and, in the group of the next LLID
  after the last one served only, the first mark at or after it. The second
  picks the first group with a mark at or after that LLID, and wraps to the
  lowest LLIDs when there is none.
* A cancel caused by a move produces no completion, and the moved grant
  keeps its tag. A grant is moved only if the burst monitor has taken its
  cancel, so it completes exactly once.

The burst monitor completes an entry when its burst starts, so a REPORT
carried in that burst always finds the grant already out of service, or is
kept as the pending request and served by the completion. Two REPORTs in one
burst therefore give exactly one new grant.

The DBA acts only on completions of ``GRANT_DYNAMIC`` and ``GRANT_POLL``
entries. A completion whose epoch differs from the LLID's current epoch, or
whose tag differs from the context's, is ignored.

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Effect on the context
   * - Activation
     - epoch set, active, nothing in service or pending, tag 0, both
       buckets full, last refill now, poll due at once
   * - Any other operation on an active context
     - refill first, last refill now, then the effects below
   * - Deregistration
     - epoch set, inactive, nothing in service or pending
   * - REPORT
     - Dropped if the LLID is not active or the epoch differs from
       ``epoch_i``. Otherwise refill, then store it as pending if a grant
       is in service. If not, it replaces any waiting request and is sized
       and granted unless Q is zero or the class gives none. Without an
       output credit it is kept as the waiting request instead.
   * - Completion
     - If epoch and tag match and a grant is in service, refill, take it
       out of service, and size the pending request if there is one.
       Without an output credit the pending request is kept as the waiting
       request.
   * - Refund
     - If the epoch matches, add the bytes to the committed bucket
       (assured) or to both buckets (best effort), clamped at the depths.
       The hardware adds the refund into the refill sum and clamps once,
       which gives the same result. Fixed and disabled LLIDs gain
       nothing.
   * - Issue
     - If the LLID is still waiting (active, pending request, nothing in
       service), refill and size the pending request. The grant is issued
       if the class still gives one, the scheduler runs and registration's
       epoch still matches. Otherwise the request is cleared.
   * - Sweep visit
     - If active, refill, mark the poll due when
       ``now - last_grant >= poll_interval x 64`` TQ, and issue a poll when
       it is due, nothing is in service or pending, the LLID entry is
       enabled, and the class is assured, best effort, or fixed with no
       calendar entry. The calendar count comes with the table look-up
       from the active calendar bank. In a restart pass the poll is marked
       due whatever the interval.

Issuing any grant sets the LLID in service, increments the tag, clears the
poll-due mark and sets the last-grant time. Every issued grant also sends
``STAT_GRANT_BYTES`` with its total bytes, saturated at 16 bits.

A refund may add bytes that came from the pool to the committed bucket. We
accept this, because the bytes were never sent and the buckets stay bounded
by their depths.

Context word
------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Field
     - Bits
     - Meaning
   * - epoch
     - 8
     - the epoch of the last activation or deregistration
   * - active
     - 1
     - LLID active in the DBA
   * - in_service
     - 1
     - a dynamic or poll grant is in service
   * - tag
     - 2
     - tag of the last grant issued
   * - pending_valid
     - 1
     - a pending request is held. With ``in_service`` clear it is a request
       waiting for an output credit.
   * - pending lengths
     - 128
     - eight 16-bit queue reports of the pending request, or of the last
       request when ``pending_valid`` is clear
   * - poll_due
     - 1
     - the poll interval has passed since the last grant
   * - last_grant
     - 16
     - TQ bits 21:6 of the last grant time
   * - cir tokens, pir tokens
     - 36 each
     - 20.16 fixed point bytes
   * - last_refill
     - 22
     - TQ bits 21:0 of the last refill
   * - spare
     - 4
     - zero

The poll-due mark is set by the sweep, so the 16-bit last-grant time cannot
hide a due LLID after it wraps (every 67 ms).

An inactive word holds its epoch and zero buckets, tags, flags and times.
Only its pending lengths are left from the last request, and they mean
nothing while ``pending_valid`` is clear.

Idle polling
------------

The sweep visits one LLID every ``sweep_step_cycles`` (2 to 4,096) rounded
up to an even number, or every 8 cycles if that is longer, in the DBA slots
the other operations leave free, and a pass covers every LLID. The sweep
issues in even cycles only and keeps one operation in flight until its
decision, so a step of 2 gives a pass of 2,048 cycles at 256 LLIDs.
It issues a REPORT-only poll grant (``GRANT_POLL``, zero bytes,
force-report 0xFF) to an active LLID that has nothing in service, nothing
pending and no grant for its poll interval (``poll_interval`` x 64 TQ).
The comparison uses TQ bits 21:6 of the current time against the 16-bit
last-grant field, so a poll can fall up to 63 TQ before the exact interval.
Only one poll can be in the path at a time. The next poll waits until the
timeline has accepted the previous one. Because the sweep needs a spare
output credit, it also pauses while the timeline is held.

Every restart of the scheduler (``CTRL.SCHED_ENABLE`` falling and rising)
begins a restart pass of ``NUM_LLIDS`` visits, starting at the sweep's
current LLID. A visit in that pass polls every active LLID with nothing in
service or pending, whatever its poll interval, so an LLID whose REPORT was
discarded while the scheduler was stopped is polled within one pass. An
LLID that was busy at its visit is not stranded, because its grant carries
a REPORT or completes and is polled later. The first start after reset
makes no such pass, because every activation polls at once.

A fixed LLID is not polled while the active calendar has an entry for it,
because each of its calendar grants carries a REPORT. Idle LLIDs are polled
slower than busy ones are served, and an LLID whose REPORT or burst was lost
is never stranded, because its grant completes as missing and the sweep then
polls it.

Software keeps ``poll_interval`` below ``service_interval`` and the service
interval below the watchdog timeout, and the swap check refuses an LLID
entry that breaks this. The service interval is the bound within which every
registered LLID must be granted. The hardware does not act on it, and the
testbench checks it.

Fixed-grant calendar
--------------------

The calendar has up to 32 entries (``calendar_entry_t``), each an LLID, a
phase in whole TQ within the service cycle and a length in bytes. The valid
entries fill indexes 0 to count - 1 with no invalid entry between them, so
the walkers stop at the first invalid entry. They are sorted by phase, and
every phase is below the period. A reservation is one entry in one period. Period k starts at service-cycle
boundary k (in cycles, as the time base computes it), and the reservation's
scheduled arrival is ``A* = boundary k + 5 x phase`` cycles.

The walkers keep each period start as an exact time in TQ with 8 fraction
bits and add ``REG_CYCLE_PERIOD`` to step to the next period. The cycle of a
start is its whole TQ and the phase ``floor(5 x fraction / 256)``, which is
exactly the cycle in which the time base pulses that boundary. The time base
gives the exact time of its last boundary (``last_boundary_o``), from which
the walkers start, and an assertion in the timeline checks every period
start of a run against the pulses.

A fixed grant gives all its bytes to queue 0 (bitmap 0x01) and sets every
force-report flag (0xFF). A fixed LLID's REPORTs size no grant and only keep
its watchdog and RTT fresh, so a full report costs nothing, and the timeline
needs no look-up of the LLID table at release. Its burst length is computed
like any other grant's, including the REPORT.

The timeline runs two walkers over the calendar. Both step through
reservations in time order.

Placement walker
   presents the next block of reservations that has been neither released
   nor passed by the tail, however far ahead of ``now`` the tail is. It
   reads one reservation a cycle, computes its burst length and merges it
   into blocks, and keeps up to two closed blocks ready ahead of the tail.
   It reads every reservation of the period it is in and closes the
   period's last block at the period's end. While no block is ready it
   presents its frontier, the time before which it has read every
   reservation, and a placement that does not fit before the frontier
   waits for the walker. At the walkers' start and at the end of a period
   the frontier lies 2 cycles before the boundary of the next period to be
   read, because a reservation at phase 0 occupies the receiver from that
   cycle. After a skip it is the boundary itself, which is then behind the
   tail. The walker starts the next period once the later of the tail and
   ``now + release_lead_tq`` has reached the start of the current one, or
   earlier while a request waits on the frontier and the frontier after
   that period, 2 cycles before its end, still lies before the request's
   end (``tail'``, its burst and guard placed from its earliest time). It
   never starts a period 2^19 TQ or more beyond the later of the tail and
   ``now + release_lead_tq`` (``AHEAD_LIMIT_TQ``), which a request never
   needs, because its lead is at most about 2^18 TQ and its burst and guard
   at most 65,791 TQ. Periods that lie wholly behind the tail are skipped,
   four in a cycle while the period four ahead is still behind the tail
   and otherwise one. In the period under the tail the walker jumps over
   the reservations behind it, and it reads every block from its first
   reservation straight to its last, with the block ends the calendar
   check found for the bank (see discovery windows).

   A request placed from ``now + RTT + lead`` needs the early start. Its
   earliest arrival moves on with ``now``, and without it the frontier
   would stay within about two periods of ``now + release_lead_tq``, so a
   request whose burst and guard are longer than about ``2 x period +
   release_lead_tq - RTT - proc_margin_tq - gate_lead_tq`` would never fit,
   and nothing behind it would be placed. For example, at 1 TQ a byte with
   a period of 4,096 TQ and an empty calendar, a grant of 21,280 bytes has
   a burst of 21,388 TQ. While it waits, the walker starts a period every
   2 cycles until the frontier lies at or after the grant's end, and the
   grant is placed within about 30 cycles of its offer. The grants behind
   it are placed at the tail it leaves.

Release walker
   releases each reservation when ``now + release_lead_tq`` reaches its
   scheduled arrival. The release takes a path of its own through the
   timeline (see below), and the timeline sets
   ``S = round_nearest(A* - RTT)`` and the arrival
   ``A = (S, 0) + RTT``, writes the expected entry (``GRANT_FIXED``, to the
   reservation list) and sends a timed GATE descriptor with
   ``latest_egress_tq = S - proc_margin_tq - PCS_TX_LATENCY_TQ``. The tail
   becomes ``A* + 5 x (L + guard_tq) + 2`` cycles if it is not already past
   that. A reservation whose LLID is not active when it reaches the end of
   its path keeps its slot (the tail moves past it) but sends nothing. The
   release walker starts a period only after the placement walker has
   started it. The placement walker starts period n + 1 at the latest once
   the later of the tail and ``now + release_lead_tq`` has reached the
   start of period n, so it is there before the release walker is done
   with n, and an
   assertion in the release walker checks this in every test. The wait is
   kept all the same, because the bank hand-over rests on it. In the OFDMA
   build each release is handled as a member of its reservation frame
   instead, with the arrival, start time, entry and tail that the OFDMA
   section gives.

Because every reservation is released at its release time and not when a
placement passes it, the timed GATE queue and the reservation list only hold
what lies between ``now`` and ``now + release_lead_tq``.

A release does not queue behind dynamic requests. Its path has four stages
of its own beside the timeline's pipeline.

1. Stage A looks up the RTT. Its look-up goes to ranging ahead of the
   dynamic stage 1, except that a look-up of stage 1 that ranging has not
   yet accepted stays on the port until it is. The burst length of the
   reservation's bytes (in the OFDMA build its block count) is computed
   beside it by the same multiply as every other burst.
2. Stage B forms ``A* - RTT`` once the RTT and the length are both known.
3. Stage C rounds it to S, computes the reservation's end and, in the OFDMA
   build, the member's blocks.
4. Stage D offers the placed release to the output stage, with its
   arrival, latest egress and the new tail.

The output stage takes the release ahead of the placement stage whenever it
is not holding a trim or another release and nothing settles in that cycle,
and it holds the release until it settles. A dynamic request that it
displaces stays in the placement stage and is placed again from the tail the
release leaves, as after any other settle. Releases keep their order among
themselves, and so do the other requests, so both expected-burst lists are
still written in arrival order. A request that the placement stage
placed before a block stays ahead of that block's reservations, because the
walker drops the block only once the tail has passed it.

A trim that the output stage holds when a release reaches it delays the
release by the trim unit's 8 cycles at most. If the trim's receivers (the
burst monitor, the GATE builder and the DBA's refund port) are not ready
once its result is there, the trim is given up at once and placed again
after the release, so a release never waits for the refund port or for the
16 cycles a trim may otherwise hold.

From its release time to its push a release therefore takes at most 24
cycles (4.8 TQ) while ranging answers its look-up within two cycles and the
burst monitor and the GATE builder are ready. That is 3 cycles in the
release walker, about 7 on its path and one to push, at most 9 behind a
trim, and a few for a settle or a look-up of stage 1 ahead of it. With the
2 TQ the GATE builder keeps, this fits the 10 TQ of timeline and builder
latency in the minimum release lead (see the enable checks). The
``timeline`` unit test checks the 24 cycles on every release while
ranging, the monitor and the builder are ready, also with the refund port
held not ready behind a trim. Cycles in which ranging, the monitor or
the builder keep a release waiting add to it, and the rest of the 540 TQ
margin covers them. In the OFDMA build the members of one group are due
together and enter the path one after the other, so the last member of a
large group waits longer.

A fixed burst arrives within two cycles of A* because of the rounding, A*
is within one cycle of the exact schedule, and the RTT is exact to one
cycle, so the burst starts within four cycles, less than 1 TQ, of its
schedule.

Reservations whose gap is too small to hold a minimum grant are merged into
one block, so two fixed LLIDs can have adjacent phases. The gap between a
reservation of length L1 and the next one holds a minimum grant when the
next one's scheduled arrival is at least ``L1 + Lmin + 2 x guard_tq + 2``
TQ after its own, where Lmin is the burst length of ``min_grant_bytes``
(``min_grant_gap_tq`` in ``mo_pkg``). The swap check counts gaps by this
rule and the placement walker merges by it, so every gap the check counts
is one the walker leaves open. A reservation joins the block of the one
before it unless the gap between them holds a minimum grant. A block runs
from its first reservation's start to its last reservation's end plus the
guard time. The block a reservation belongs to does not change when the
tail passes part of it, and a block is dropped only once the tail is at or
past its end. A placement passes at most one block.

The 2 TQ cover the rounding at both ends of the gap. After the first
reservation the tail is ``A1* + 5 x (L1 + guard_tq) + 2`` cycles, a minimum
grant placed there arrives up to 4 cycles later, and its burst and guard
take ``5 x (Lmin + guard_tq)`` cycles, so it ends at or before the second
reservation's start ``A2* - 2`` when ``A2* - A1*`` is at least
``5 x (L1 + Lmin + 2 x guard_tq) + 8`` cycles. The rule asks 2 cycles more
than that. Within a period ``A2* - A1*`` is exactly 5 times the phase
difference, and across the period's end it is more than 5 times the exact
difference less one cycle, which the check compares with the fraction of
the period kept.

A block never reaches past the end of its period, because the walker
closes the last block of a period without reading the next one, whose bank
a swap may still change. A calendar whose last reservation ends closer to
the end of the period than the join distance allows for the next period's
first reservation therefore gives two blocks with a gap below a minimum
grant between them, and only there can a placement pass two blocks. The
swap checks allow such a calendar as long as another gap holds a minimum
grant.

For example, with a guard of 8 TQ and Lmin of 120 TQ the join distance is
138 TQ. Reservations of 100 TQ at phases 1,000 and 1,200 are merged, because
the second starts 100 TQ after the first ends. A third at phase 1,438 starts
exactly 138 TQ after the second ends, so it begins a new block, and the
gap between them holds one grant of 120 TQ.

Calendar bank hand-over
-----------------------

The calendar has an active and a shadow bank in flops, like the other
tables, and software writes the shadow bank. At a swap the banks trade
roles, but the walkers keep reading the old bank to the end of the period
they are in.

* The placement walker takes the active bank whenever it starts a period.
  The change therefore applies from the first period the placement walker
  had not started at the swap, and the timeline records that period's
  number. Because the walker reads ahead to close the blocks in front of
  the tail, that period can lie several periods after the swap when the
  tail is far ahead.
* The release walker takes the new bank when it reaches the recorded
  period, so both walkers always use one bank for one period. It drives
  the bank it reads on ``cal_release_bank_o``.
* Until the release walker has started a period on the new bank, the old
  bank is neither refreshed nor open to software writes. Then it is
  refreshed from the new active bank.
* A swap request stays pending (``STATUS.SWAP_PENDING``) until the release
  walker has started a period on the active bank and every shadow bank has
  been refreshed. Only then can another swap happen. A swap command while
  one is pending, during the hand-over and refresh too, is merged with it
  and has no further effect, so software commands a new swap once
  ``STATUS.SWAP_PENDING`` has cleared.

Without the last rule, a second swap could make the old calendar active
again before the walkers had ever used the new one.

The walkers go from their last period on the old bank straight to the first
period on the new one, so the new bank's first reservation must keep the
spacing rule to the old bank's last reservation one period earlier, as it
must to its own last one. The swap check compares the shadow bank's first
reservation with the active bank's last one and refuses the swap if they are
closer than the last one's burst length plus the guard time plus 1 TQ (see
the swap checks). Delaying the swap would not help, because the two are
equally close at every boundary. For example, with a period of 4,096 TQ, a
guard of 8 TQ and an active calendar whose last reservation of 120 TQ is at
phase 4,000, a new calendar must not begin before phase 33. Software that
needs such a change swaps in a calendar without those reservations first,
for example an empty one, and then the new calendar. The rule holds whether
or not the scheduler runs, because a swap checked while it is stopped can
still be waiting for its boundary when it starts.

While the scheduler is stopped the walkers do not run,
``cal_release_bank_o`` follows ``cal_active_bank_i``, and a swap completes
at the next boundary followed by its refresh. On enable both walkers start
at the first period that begins after ``now + release_lead_tq`` and at least
2 cycles after the tail, so that no reservation lands under a burst placed
before a stop. The 2 cycles are there for a reservation at phase 0, which
occupies the receiver from 2 cycles before its period's boundary. The start
steps one period per cycle from the time base's last boundary, and
placements wait until it is done. It ends only once the
output stage and the release path are empty, and it compares with the tail
as it stands then, because a request pushed or a release settled after the
enable moves the tail on. The timeline registers ``now + release_lead_tq``,
so an enable that is already high in the first cycle after reset is taken
one cycle later, once that value is known.

The tables give the timeline both banks (``cal_banks``), the number of valid
entries of each (``cal_counts``), the block starts the last check of each
bank found (``cal_block_starts``) and the bank the last swap made active
(``cal_active_bank``), and the timeline returns the bank its release walker
reads (``cal_release_bank``). While the scheduler is stopped that is always
the active bank. A bank's block starts are taken when its swap check passes
and when the enable's check of the active bank passes, and the refresh
copies them with the bank. The old bank is copied from the active bank in
the first cycle after the swap in which the two are equal, and
``STATUS.SWAP_PENDING`` clears two cycles after that copy or after the last
RAM refresh, whichever is later. For example, if the release
walker starts its first period on the new bank two boundaries after the
swap, the old calendar stays readable by the walkers for those two service
cycles and software table accesses wait for them.

The placement walker starts a period more than one period beyond the later
of the tail and ``now + release_lead_tq`` only for a request waiting on the
frontier, and then only a period whose start is less than 2 cycles after
the request's end. Once that request is placed, trimmed or passed, the
tail is no earlier than 2 cycles before the start of the last period
started for it. The period the new bank applies from therefore begins at
most two periods after the later of ``now + release_lead_tq`` and the tail,
and the release walker starts it when ``now + release_lead_tq`` reaches it.
The hand-over bound, counted from the boundary of the swap to the cycle in
which the release walker starts its first period on the new bank, is::

   T_handover <= 2 x period + max(0, tail - (now + release_lead_tq))

with ``now`` taken at the swap and the tail once every request that was in
the timeline at the swap has been placed, plus the cycles in which the
release walker waits for its last release of the old bank to be taken. An
assertion in the walker checks at every step that no period starts
``AHEAD_LIMIT_TQ`` or more beyond the later of the tail and
``now + release_lead_tq``.
``STATUS.SWAP_PENDING`` clears two cycles after the copy that follows, or
after the last RAM refresh if that is later. So when the tail, with those
requests placed, is no later than ``now + release_lead_tq`` at the swap,
the hand-over ends within two
service cycles of the boundary, and ``STATUS.SWAP_PENDING`` clears within
three. The ``timeline`` unit test checks the bound with 20 cycles for the
release walker's step, and under backpressure with the release lateness of
a loaded run. The top-level testbench waits three service cycles after the
boundary plus 20,000 cycles.

Two units count the entries of one LLID in the active bank. The DBA gets the
count with every table look-up, at the same latency and from the same bank
as the service-level entry. Registration presents an LLID and gets its count
the next cycle.

Timeline
========

The timeline owns the tail, the earliest arrival at the receiver at which
the next dynamic burst may start. Placement is one recurrence on the tail,
so the timeline places one request at a time, with the RTT look-up and the
multiply in stages ahead of it. Releases of the fixed-grant calendar reach
the output stage on a path of their own, as the fixed-grant calendar section
describes. The stages are separate modules: the input with stage 1
(``mo_timeline_input``), the multiply and lead stages
(``mo_timeline_lead``), the placement stage (``mo_timeline_place``), the
output stage with the tail and the pushes (``mo_timeline_output``) and the
release path (``mo_timeline_release_path``).

Bytes to TQ
-----------

The burst length of a TDMA grant in whole TQ is::

   L = laser_on_tq + sync_tq + ceil((total_bytes + 84) * coding_mult / 2^16)
       + laser_off_tq

``coding_mult`` is TQ per byte in 2.16 fixed point, including line coding
and FEC (for example 0x0D33 for about 19.4 bytes per TQ with 64b/66b and
RS(255,223)). A poll or REGISTER_ACK grant has ``total_bytes`` of zero. A
length above 65,535 TQ is held at 65,535. For trimming, the timeline needs
the inverse, bytes per TQ, which the registers compute once at enable as
``cfg.trim_bytes_per_tq = floor(2^32 / coding_mult)`` (16.16 bytes per TQ).
The floor guarantees that a trimmed grant always fits its room.

Placement
---------

For a request of LLID with RTT R (in cycles)::

   t0 = now + R + (proc_margin_tq + gate_lead_tq + PCS_TX_LATENCY_TQ) TQ
   E  = max(tail, t0)
   S  = ceil_tq(E - R)                   whole TQ
   A  = (S, 0) + R                       so E <= A < E + 1 TQ
   tail' = A + (L + guard_tq) TQ
   latest_egress_tq = S - proc_margin_tq - PCS_TX_LATENCY_TQ

The GATE carries S and L, and the expected entry has arrival A and length L.
The gap between consecutive dynamic bursts at the receiver is therefore at
least the guard time and less than the guard time plus one TQ, and an ONU
whose GATE leaves at or before ``latest_egress_tq`` receives it at least
``proc_margin_tq`` before S.

The recurrence sustains one request every 2 cycles. A differs from E by 0 to
4 cycles, and the difference depends only on the two phases, so
``tail'`` can be computed for both candidates (tail and t0) in parallel and
selected with one compare.

For placement a reservation with scheduled arrival A* and length L occupies
the receiver from ``A* - 2`` cycles to ``A* + L + 2`` cycles, and it needs
the guard time before and after it. A dynamic burst placed before a block
must end, guard time included, by the block's start. While the scheduler
runs, the placement stage compares every dynamic, poll, REGISTER_ACK and
moved request with the block the placement walker presents and decides one
of four outcomes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Outcome
     - When
   * - placed
     - ``tail'`` is at or before the block's start
   * - trimmed
     - it does not fit, and the room holds a trimmed grant (below)
   * - passed
     - it does not fit and cannot be trimmed. The tail moves to the
       block's end, the walker drops the block, and the request is placed
       again against the next block.
   * - waiting
     - the walker has no block ready, or only a frontier the request does
       not fit before

A stopped scheduler places every request at the tail, as the walkers do not
run then. Releases already on their way when it stops still settle, and
until the last of them has, requests wait in the placement stage, so that
the tail is past their reservations before anything is placed there.

Trimming and refunds
--------------------

A dynamic grant (new or moved) with ``total_bytes`` above
``min_grant_bytes`` is trimmed when it does not fit before the block and the
room holds a minimum grant, that is ``A + 5 x (Lmin + guard_tq)`` cycles is
at or before the block's start. Any other request that does not fit passes
the block. A request of at most ``min_grant_bytes`` fits in any gap after a
block, so it never needs trimming.

The trim unit computes, over about eight cycles while the output stage
holds the request:

1. The room ``floor((block start - A) / 5) - guard_tq`` in whole TQ, less the
   laser and sync overheads, held at 65,535 TQ.
2. The wire bytes that surely fit, ``floor(room x trim_bytes_per_tq /
   2^16)``, from two 16 x 16 products.
3. The grant G, the wire bytes less the REPORT's 84, or ``min_grant_bytes``
   if that is more (the minimum grant fits because the room holds Lmin).
4. The queue lengths. Queue n keeps ``min(q_n, G - (q_0 + ... + q_(n-1)))``,
   so bytes come off queue 7 first, and a queue left with nothing loses
   its bitmap bit.
5. The burst length of G, through the same multiply as every other burst.

The GATE and the expected entry carry G and its length, and ``refund_o``
carries ``total_bytes - G`` with the LLID and epoch. The three are pushed in
one cycle, so the push waits for ``refund_ready_i`` as well. The tail moves
to the block's end, because the leftover room is under a TQ or two. If the
receivers are not ready within 16 cycles of the trim's result, the request
is placed again from scratch so that its GATE never leaves on an old
placement. The same happens as soon as the result is there and the
receivers are not ready while a release waits behind the trim, so that the
release is taken first.

For example, with 0x0D33 as the multiplier (``trim_bytes_per_tq`` =
1,271,076, 19.4 bytes per TQ), no overheads and a guard of 8 TQ, a grant of
20,000 bytes that arrives 608 TQ before a block gets a room of 600 TQ, 11,637
wire bytes and G = 11,553, whose burst is exactly 600 TQ. The refund is 8,447
bytes.

A gap that holds a minimum grant always follows a block, so a placement
passes at most one block and a trimmed grant is never below the minimum
grant unless the request itself was smaller. A grant longer than every gap
is therefore still served, trimmed into the first gap that follows its
earliest arrival.

Reservations and the tail
-------------------------

Two invariants hold at every cycle. Every reservation whose scheduled
arrival is before ``now + release_lead_tq`` has been released into the
pipeline, and every reservation that has been neither released nor passed
lies at or after the tail. The minimum release lead (see the enable checks)
keeps ``t0`` below ``now + release_lead_tq`` for every LLID, moves included,
so a placement never lands before an unreleased reservation it has not
seen.

When the upstream is idle, releasing a reservation moves the tail past it,
and the idle time before it is not used by later placements. This costs
nothing under load, where the tail is already ahead.

Discovery windows
-----------------

A discovery window is placed like a request with R = 0 and a length
``disc_rtt_range_tq + disc_req_length_tq`` plus the current random range,
saturated at 65,535 TQ. In the OFDMA build its lead and its latest egress
also take ``eq_margin_tq`` (see the OFDMA section). The window at the receiver runs from A = (S, 0) for
L TQ, and the tail becomes ``A + L + guard``. The timeline reports the
window's open and close times to registration.

A window spans reservations instead of avoiding them, so its placement
ignores the blocks. The reservations inside it are released as usual and
keep their exact slots, the burst monitor matches in-window bursts to them
first, and no dynamic grant is placed inside the window. A block that starts
before the window's close plus the guard and ends after it stays in front of
the walker, and the next request that reaches it passes it, which moves the
tail to the block's end.

After a window the placement walker catches up with the tail in three
steps.

1. It skips the periods that lie wholly behind the window, four in a cycle
   while the period four ahead is still behind the tail and one otherwise.
   A window of at most 65,535 TQ spans at most 17 periods of the smallest
   legal period (4,096 TQ), which takes at most 6 cycles.
2. In the period under the tail it compares the phase of every
   reservation with the tail at once and jumps over each reservation whose
   successor starts at or before the tail. The result is ready three
   cycles after the walker enters the period.
3. It reads the block under the tail from its first reservation straight
   to its last, because it holds the block ends of the bank it reads. The
   calendar check marks every entry that begins a block (the first one,
   and each one whose gap before it holds a minimum grant), the tables keep
   these block starts with each bank, and the walker turns them into block
   ends whenever it takes a bank, at the start and at a bank change. The
   check splits blocks by the walker's own rule within one period, so for
   every calendar it accepts the two agree.

For example, with a full calendar of 32 reservations that form one block
and a window that ends inside it, a request behind the window reads the
block's first and last reservations instead of all 32. The timeline unit
test measures the wait of such a request from its offer to its push and
checks it against the timeline's 18 cycles plus the 20 the cycle budget
allows, in a period long after the start and in the first period of a bank
just swapped in.

A block end that does not match the entries costs time and never space.
One too early is followed by the next reservation, which joins by the rule,
and one too late merges a gap. An end past the last valid entry is not
used.

Other requests
--------------

A REGISTER_ACK grant and a poll grant carry zero bytes. A REGISTER_ACK grant
uses the current RTT, which at that point equals the reference RTT that
registration set for the new LLID.

A move from the GATE builder is placed again with the GATE lead extended by
``MAX_FRAME_CYCLES`` (480 TQ). It keeps its tag and epoch, has ``moved``
set and gets a new expected entry. It keeps its size unless a block forces a
trim, which a moved dynamic grant gets like a new one. Moves are served
first, and a move waiting for the monitor's answer already holds the
timeline input against every other request, so the builder's freed queue
slot is always usable. A move reaches the timeline three cycles after the
builder finds its GATE late, because it waits for that answer.

The timeline stalls while the burst monitor or the GATE builder is not
ready, and grants then wait in the DBA as the flow-control section
describes. In the OFDMA build the allocator sits between the DBA and the
timeline (see the OFDMA section).

GATE builder and downstream mux
===============================

Builder queues
--------------

The builder keeps four descriptor queues.

.. list-table::
   :header-rows: 1
   :widths: 22 18 10 50

   * - Queue
     - Kinds
     - Depth
     - Offered
   * - immediate
     - ``GRANT_DYNAMIC``
     - 8
     - first
   * - timed
     - ``GRANT_FIXED``
     - 32
     - second, once ``now >= A - release_lead_tq``
   * - small
     - ``GRANT_POLL``, ``GRANT_REG_ACK``, ``GRANT_DISCOVERY``
     - 4
     - third
   * - register
     - REGISTER frames
     - 2
     - last

A queue head within the urgency margin (64 TQ) of its latest egress time is
offered before everything else, the earliest deadline first. The builder
accepts a descriptor when its target queue has room. The timed queue keeps
the order of arrival, because release is keyed on the arrival time A and not
on the ONU start time, so a near ONU's fixed GATE never holds up a far
ONU's. The release walker releases reservations in order of their scheduled
arrival, and two reservations are more than 4 cycles apart, so the arrivals
A in the queue rise and only its head needs the release check. Because the
release walker sends a fixed descriptor at its release time, the timed
queue only holds GATEs waiting for the mux.

The timed queue has one place per calendar entry. The release lead is sized
so that a fixed GATE still leaves in time after waiting for one 9,600-byte
frame and nine control frames (540 TQ, see the enable checks). Within that
time, which is shorter than the smallest period of 4,096 TQ, each calendar
entry is released at most once, so at most 32 fixed GATEs wait for the mux
at once. The spacing rule gives no lower bound, because reservations need
only be their burst length plus the guard time plus 1 TQ apart, and 32
short fixed grants fit in 540 TQ. A fixed GATE can wait longer only while
REPORT-driven GATEs keep the mux busy. The timed queue may then fill, the
timeline stalls the release walker, and a GATE that turns late is dropped
and counted as below, so the cost is a counted drop and never a GATE sent
late.

Descriptor storage
------------------

Only what selection and the checks read is kept in flops. For the immediate
and small queues that is the kind, LLID, epoch, latest egress TQ,
expected-burst index and moved flag, and in the OFDMA build also the start
time, which the mux takes with the first beat as the wait target. The rest
of each GATE (tag, bitmap, force-report flags, queue lengths, total bytes,
start time, burst length, arrival and blocks) is written at the push into a
payload RAM. Its row follows the queue position, rows 0 to 7 for the
immediate queue and 8 to 11 for the small queue, so a row is free again
when its entry leaves the queue.

The payload RAM has one port, and it is read in two cases.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Read cycle
     - Use
   * - cycle after the mux takes the first beat of a frame from the
       immediate or small queue
     - The frame's row is read, and its payload is registered in the
       next cycle. It is in place three cycles after the first beat was
       taken, and beat 5, the first beat that needs it, follows five
       cycles after it at the earliest. After a refused start the next
       offer reads its own row.
   * - cycle after a move (``MOVE_CANCEL``)
     - The moved GATE's row is read, and the move queue takes it in
       ``MOVE_ANSWER``, before the move is offered to the timeline. The
       row cannot be overwritten before that read, because pushes wait
       in the read cycle.

The two cases never fall in one cycle, because a move is never made in the
cycle the mux takes a first beat. In both read cycles a push into the
immediate or small queue waits, and the builder holds ``gate_ready_o``
(for those queues) and ``member_ready_o`` low. Both cycles are known a
cycle ahead, so ready does not wait on selection. The reads fall in
consecutive cycles only when a start is refused in the cycle of a move, so
a push waits two cycles at most. After a frame start the wait costs a
REPORT-driven GATE nothing unless the start is refused, because the frame
keeps the mux busy for 15 beats, and the internal path of the cycle
budget has 14 cycles to spare. A held push does not count as a timeline blocked on a
full queue in the move rule below. In the OFDMA build a member GATE also
waits while the timeline pushes into the immediate or small queue, so the
RAM takes one write per cycle.

The timed queue keeps each fixed GATE whole in a RAM of its own, without
the fields a fixed GATE does not use (kind, tag, bytes and arrival, and in
the TDMA build the blocks), and with its release time worked out at the
push. The head is the RAM's read data. A push writes the RAM, and the next
entry is read in any cycle without a push in which the head is empty or
leaves. A fixed GATE pushed into an empty timed queue can therefore be
chosen two cycles after the push, one cycle later than from a flop queue,
and each further push in a row holds the next head back one more cycle.
Both delays are small against the release lead, which is sized for a
9,600-byte frame and nine control frames ahead of the GATE.

The RAMs sit behind ``mo_ram_sp``, which keeps an array of up to 4,096
bits in flops and builds a larger one from the platform macro that holds it
in the least area. The payload RAM (12 words of 261 bits) is therefore kept
in flops, and the timed queue (32 words of 284 bits, 296 in the OFDMA
build) is seven 32 x 46 macros side by side. In the TDMA build ``ctl_wait_target_o`` is zero, because
the start time is not kept in flops there and the mux ignores the target.

Checks at selection
-------------------

Every cycle the builder checks the head it is about to offer.

* Stale: if ``epoch_i[llid]`` differs from the descriptor's epoch, or the
  LLID is not active (for every kind except REGISTER_ACK and discovery
  grants), the descriptor is dropped and its expected entry cancelled with
  ``drop`` set.
* Late: if the frame's first beat could not be accepted at a TQ at or before
  ``latest_egress_tq`` (the next phase-0 cycle is already after it), the
  action depends on the kind.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Late descriptor
     - Action
   * - dynamic, poll or REGISTER_ACK, not moved
     - cancel the entry with ``drop`` clear and free the queue slot. If the
       monitor takes the cancel, issue the move and count ``gate_move``. If
       it refuses the cancel, the entry already has its result and the
       grant is not moved. A head whose move cannot go out is dropped
       instead (see below).
   * - dynamic, poll or REGISTER_ACK, already moved
     - drop, cancel with ``drop`` set, count ``late_gate_drop``
   * - fixed
     - drop, cancel with ``drop`` set, count ``fixed_gate_drop``
   * - discovery
     - drop, cancel with ``drop`` set, count ``late_gate_drop``

A grant moves at most once. A late fixed GATE is dropped and not moved,
because a moved fixed grant would be off its schedule. A fixed GATE that a
downstream frame in flight makes late is handled the same way. It is
dropped, its entry is cancelled with ``drop`` set, and ``fixed_gate_drop``
counts it. A drop cancel that the monitor refuses needs no action in the
builder, because its entry completes with its own result (on time, early,
late or missing instead of dropped).

Moves go to the timeline, or in the OFDMA build to the allocator, and we
call the unit that takes them the mover below. The mover takes a move only
when its input is free, and its input frees only as its pipeline pushes
into the builder. A queue is blocked while the timeline or the allocator
holds a GATE for it and it is full.

One move at a time sends its cancel (``MOVE_CANCEL``) and gets the
monitor's answer (``MOVE_ANSWER``). A move whose cancel was taken then
waits in a move queue of two entries until the mover takes it, oldest
first. We call a late head that must move *held* while its own queue is
blocked. A late head that must move is moved as soon as no cancel is out
and either the move queue is empty or the head is held and the move queue
has a free entry.

A late head is therefore cancelled within a few cycles of turning late,
also while the mover waits for a blocked queue. That is at least
``proc_margin_tq`` ahead of its burst's arrival, so the receiver reset for
the burst does not fire unless the margin is within a few cycles of the
reset lead. For example, while a 9,600-byte frame keeps the
small queue full of polls that are not late yet and the timeline holds one
more poll for it, a REPORT-driven GATE that the frame makes late is
cancelled at once. Its move waits in the queue until the frame ends, the
small queue's head goes out and the timeline pushes its poll, and the
GATE is then placed again and sent within the loaded REPORT-to-GATE bound.
The second entry is kept for a held head, because the move ahead of it may
wait for the very slot that the held head takes up. The held head moves
into it, its queue pops, the mover's pipeline pushes into the freed slot,
and the mover then takes the older move. While a 9,600-byte frame keeps the
small queue full of late polls, each late poll is moved this way.

A held head is dropped, with a drop cancel and a count in
``late_gate_drop``, only when its move cannot go out while it stays. That
is when the move queue is full, the oldest move has not been taken for 32
counted cycles (the drop wait), and the head's queue is one the move can
wait for. A move can wait for the queue that holds up the allocator's
output, when there is one. Otherwise it can wait for any blocked queue,
because the timeline's input frees only as its output pushes, and the
allocator's can wait for a frame from the timeline. The drop wait counts
the cycles in which the oldest move is offered and not taken and some head
is held in a queue the move can wait for, in a register. With the oldest
move stuck from cycle s and a head held throughout, cycles s to s + 31 are
counted, and the held head can be dropped from cycle s + 32 on if the
queue is full then. The count starts again from zero in any cycle in which
the oldest move is not stuck and in any cycle in which a blocked queue
pops, so after a drop the mover's pipeline moves up into the freed slot
before a second head is given up.

The timeline closes the gaps ahead of its input within about six cycles
and the allocator's sizer within one, and the assertion
``drop_wait_long_enough_a`` checks that no mover takes a move once the
count has reached 32. The allocator can also hold a move for a reason of
its own, a refund to the DBA for example. If that lasts past the drop wait
while its output is free, the move queue is full and the timeline holds up
a queue with a held head, that head is dropped although the move would
have gone out, and the assertion fails.

Without the drop the builder can stall for good. For example, a mover
whose output waits on a full queue does not take the two moves in the move
queue, and the head of that full queue is a late poll. The poll waits for
an entry, the moves for the mover's input and the mover for room in the
poll's queue. With the rule the poll is dropped after the drop wait, the
mover pushes into its slot, and its pipeline moves up and takes the oldest
move a few cycles later.

The builder cannot stall for good, because every wait in the loop ends.

* The move leaves ``MOVE_CANCEL`` and ``MOVE_ANSWER`` on its own, and the
  oldest move leaves the move queue as soon as the mover's input is free.
* The mover's input waits only for its pipeline, and the pipeline only for
  a push into a blocked queue, for the burst monitor, which never waits for
  the builder, and for placement work that ends on its own.
* A blocked queue's head leaves it. It is sent, or dropped as stale, or
  once it is late it is dropped or moved, because a held head moves while
  the move queue has a free entry and waits at most the drop wait for a
  full queue whose oldest move is stuck. In the OFDMA build a held head can
  also wait while the oldest move waits for the allocator's own blocked
  queue, whose head is sent when the mux takes it or held once it turns
  late.
* A head that is not late turns late at its latest egress TQ whatever the
  PCS does, and a fixed head is released by its release time.

The assertion ``late_blocked_head_leaves_a`` checks the third step. A late,
released head of a blocked queue leaves within 256 counted cycles. Cycles
in which a held head waits while the oldest move waits for the allocator's
blocked queue are not counted.

A late head of a queue that is not blocked waits while another cancel is
out or a move is already in the move queue. If that move waits for a
blocked queue whose head is not late, for example the small queue behind a
9,600-byte frame, the wait can last until the frame ends, and the head can
pass its burst's window meanwhile. The monitor then refuses its cancel,
the grant is not moved, and the entry ends as a missing burst. This needs
two late heads of queues that are not blocked within one such wait, for
example two REPORT-driven GATEs that one frame makes late.

Frame format and sending
------------------------

The builder formats each frame from the field offsets of ``mo_mpcp_pkg`` and
sends beats 0 to 14 (bytes 0 to 59) to the mux. The mux overwrites beat 4
with the timestamp and appends the FCS as beat 15. Beat 4 is sent as zero
by the builder. The interface document gives every field.

``register_sent_o`` pulses when the last beat of a REGISTER is accepted.
Each unicast GATE accepted by the mux adds one to the LLID's
``STAT_TX_GATES``.

Downstream mux
--------------

The mux switches only at frame boundaries and serves control frames before
data. A control frame can start only when no data frame is in flight and
``now.phase`` is 0 with ``ds_out_ready_i`` high. While a control frame is
waiting or going out, ``ds_in_ready_o`` is low, so no data frame starts.
Data frames pass unchanged with their own FCS. For a control frame the mux
writes the timestamp into beat 4, in the OFDMA build writes
``wait target - timestamp`` into beat 6 when the descriptor asks for it,
computes the CRC-32 over beats 0 to 14 as sent and appends it as beat 15.
``ds_out_ready_i`` may be low in any cycle, inside a frame too.

A moved GATE is placed again and comes back to the builder 10 cycles after
the move in the TDMA build and 20 in the OFDMA build when the mover is free,
and meanwhile the builder offers no control frame for it. So that it does
not wait behind a whole data frame, the builder raises ``ctl_coming`` from
the move until the cycle after the moved GATE is pushed back into a queue,
and the mux starts no data frame while it is high. The builder counts the
moves whose cancel was taken and the moved GATEs pushed back, and drops
``ctl_coming`` 255 cycles after the last move at the latest. A move held up
while the timeline is stopped or blocked, or one that never comes back,
therefore delays data by 255 cycles at most. A GATE that is dropped instead
of moved raises no ``ctl_coming``, and the next data frame may then go
first. For example, a GATE offered behind a
9,600-byte frame turns late as the frame ends and moves. The mux holds the
next data frame, and in the TDMA build the moved GATE is back in its queue
10 cycles later and starts at the next phase 0 after that, instead of
2,400 cycles later behind the next frame.

Upstream parser
===============

The parser classifies a frame with EtherType 0x8808 and an opcode from
0x0002 to 0x0006 as an MPCPDU and removes it from the MAC stream, whatever
its FCS or length. Every other frame passes to the MAC, beat for beat, at a
fixed latency of 5 cycles, with ``us_out_fcs_err_o`` set on its last beat
when its FCS is bad. A payload frame cut short by the end of its burst or by
a new start of frame is delivered with its last beat marked as the end and
``us_out_fcs_err_o`` set.

An MPCPDU is dropped for the first reason that applies, in this order.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reason
     - Condition
   * - ``DROP_TRUNCATED``
     - the burst ended, or a new frame started, before its last beat
   * - ``DROP_LENGTH``
     - not 64 bytes
   * - ``DROP_FCS``
     - bad FCS
   * - ``DROP_OPCODE``
     - GATE or REGISTER, which only the OLT sends
   * - ``DROP_LLID``
     - REPORT and REGISTER_ACK need a sideband LLID below ``NUM_LLIDS``. A
       REGISTER_REQ with the register flag needs 0x7FFF, and one with the
       deregister flag needs an LLID below ``NUM_LLIDS``.
   * - ``DROP_FIELDS``
     - REPORT: queue count not equal to the bitmap's population count, or a
       nonzero length in a slot whose bit is clear. REGISTER_REQ: flags
       other than 0x01 or 0x03, or zero pending grants with the register
       flag. REGISTER_ACK: flags other than 0x00 or 0x01, or an echoed LLID
       that differs from the sideband LLID.

A decoded MPCPDU (``mpcp_rx_t``) is valid within 4 cycles of its last beat.
The parser also reports every frame at its end to the burst monitor (good
means FCS correct, not truncated and, for an MPCPDU, not dropped).

Counters from the parser are a good payload frame to ``STAT_RX_FRAMES`` of
its sideband LLID with its byte count as the amount (the statistics unit
adds one frame and the bytes), a good MPCPDU to ``STAT_RX_MPCPDUS``, and a
dropped MPCPDU or bad payload frame to ``STAT_ERRORS``. A per-LLID counter
is only updated when the sideband LLID is below ``NUM_LLIDS``.

The parser and the mux fold the FCS a beat at a time with ``crc32_step`` of
``mo_crc32_pkg``. ``rtl/lib`` also holds ``mo_crc32``, the same step behind
a register, which neither build instantiates and the ``crc32`` unit test
checks.

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, asynchronous reset (active low)
   * - ``start_i``
     - in
     - 1
     - with a frame's first valid beat, restarts the CRC. Ignored while
       ``valid_i`` is low.
   * - ``valid_i``
     - in
     - 1
     - a beat is taken
   * - ``data_i``
     - in
     - 32
     - beat, first byte in bits 7:0
   * - ``keep_i``
     - in
     - 4
     - byte enables. Only enabled bytes are taken, and they must be
       contiguous from byte 0, as on a frame's last beat.
   * - ``crc_o``
     - out
     - 32
     - FCS of the bytes taken so far, first byte on the wire in bits 7:0.
       Registered, held while ``valid_i`` is low, zero after reset.
   * - ``residue_ok_o``
     - out
     - 1
     - the bytes taken end with their own correct FCS. Registered, held
       while ``valid_i`` is low, low after reset.

Ranging
=======

The RTT table holds two RTTs per LLID, the current one and the reference
set at registration, 17 bits each, in a 256 x 34 one-port RAM.

* An event with ``set_reference`` (a REGISTER_REQ) writes both.
* Any other event (a REPORT or a REGISTER_ACK) reads the entry, compares
  the measured RTT with the reference, and writes the current RTT. When
  ``|measured - reference|`` is ``drift_threshold_cycles`` or more, ranging
  raises one drift alarm for the LLID and epoch.
* REPORT events go on to the DBA after the update.

Ranging keeps one alarmed bit per LLID in flops, set by an alarm and cleared
by ``set_reference``, so an LLID raises at most one alarm per registration
even if MPCPDUs are still in flight when registration deregisters it.

The threshold is in cycles with a default of 10 (32 ns). A 40 ns drift is
12.5 cycles and raises the alarm, and the one-cycle quantization of the
stamps never does.

The timeline's RTT look-up returns the current RTT 2 cycles after the
request is accepted. Look-ups have priority over event updates.

Burst monitor
=============

Expected-burst lists
--------------------

The monitor keeps two expected-burst lists, each a FIFO of 256 entries in
one 256 x 64 RAM. The main list holds the timeline's dynamic, poll,
REGISTER_ACK and discovery entries, and the reservation list holds the
release walker's fixed entries (``GRANT_FIXED``). Each list is written in
arrival order. Bit 8 of an expected-burst index selects the list (1 for the
reservation list) and bits 7:0 the entry. ``expect_index_o`` is the index
that the entry offered on ``expect_i`` will get, so the timeline can put it
in the GATE descriptor before the GATE exists, and ``expect_ready_o`` is the
room of the list that the offered entry's kind selects. A list writes its
RAM in the cycle of a push and reads ahead in the others, so its ready is
low for one cycle after each push. Pushes to the two lists can come in
consecutive cycles.

Each list also has a cancel RAM of 256 words, one per entry, that holds the
cancel and drop bits of entries not read yet. Its 512 bits are kept in
flops. The list RAM cannot take these bits, because a cancel can come in
the cycle of a push and the macros have no bit write enables. A cancel for
an entry still in the list RAM writes its word and has the cancel RAM's port
first. A read takes the entry from both RAMs in the same cycle, so the
cancel RAM adds no cycle to the read-ahead. A cancel that comes after the
read is marked in the read-ahead stage that holds the entry. A word that
has been read is cleared in a later cycle in which the port is free, oldest
first. The words read and not yet cleared count against the room of the
list, so an entry is always pushed onto a clear word. After reset every
word counts as read and the clears start in the first cycle, so ready still
rises in the first cycle after reset and the clears stay ahead of the
pushes. In normal operation a word is cleared within a few cycles of its
read, so this never lowers ready.

The read-ahead has four stages after the RAM read. They rebuild the upper
TQ bits of the arrival against ``now``, convert it to cycles at the port
(A plus the receive latency), and for the main list work out the close and
strobe of a discovery window. Each list then feeds four slots that hold its
oldest entries with these arrivals. The monitor registers the window edges
once per cycle for both lists (``now + early_window``,
``now + on_time_tol``, ``now - on_time_tol``, ``now - late_window`` and
``now + 1 + brx_lead``, with ``now`` in port cycles), and each check
compares an arrival with one edge. For example, an entry has passed its
late window once its arrival is before ``now - late_window``. Every slot is
checked for expiry, while only the head is checked for its early, on-time
and late windows and only the oldest slot waiting for its strobe is checked
for it. The edges follow the window registers one cycle late, and those
registers are locked while the scheduler runs. The head of a list is its
oldest slot entry that is neither resolved nor past its late window.
Because both heads are in registers, the monitor classifies a burst start
in the cycle after ``us_burst_start_i``.

Entries leave each list from its front, once they have a result and their
strobe has gone out. One entry retires per cycle, and when both fronts are
ready the one with the earlier arrival goes first. Completions, statistics
events and the events below therefore keep the order of each list, while
the two lists interleave. Completions wait for the DBA in an eight-entry
FIFO, and a front that needs a completion waits while the FIFO is full.
The front that goes is picked before its epoch is looked up, so there is a
single look-up of ``epoch_i`` for both lists.

Classification
--------------

A burst start at ``t = now - PCS_RX_LATENCY_CYCLES`` is compared with a
head's arrival A.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Result
   * - ``|t - A| <= on_time_tol``
     - on time
   * - ``A - early_window <= t < A - on_time_tol``
     - early
   * - ``A + on_time_tol < t <= A + late_window``
     - late
   * - anything else, outside a discovery window
     - rogue, with ``rogue_burst_o`` pulsing in the cycle after
       ``us_burst_start_i``, and no head is consumed

A start that falls in the window of one head only goes to that head. When it
falls in the windows of both heads, the head it is on time for wins. If it
is on time for both or for neither, the head with the earlier arrival wins,
and the reservation head on equal arrivals. The other head keeps waiting
and is missing if no later start falls in its window. For example, with a
tolerance of 2, an early window of 12 and a late window of 15 cycles, a
dynamic head at A = 1,000 and a fixed head at A = 1,010, a start at 1,009 is
on time for the fixed head and goes to it. A start at 1,004 is late for the
dynamic head and early for the fixed head, so the dynamic head takes it. In
normal operation the windows of the two heads never overlap, because a
dynamic burst ends a guard time before a reservation and the windows
together are shorter than the guard. The rule decides the rare start that
still lands in both.

A head whose late window passes without a start is missing. Every consumed
entry that was not cancelled gives a completion (on time, early, late or
missing) with its tag, and a statistics event (``STAT_BURSTS_OK`` for on
time, ``STAT_BURSTS_BAD`` otherwise). Fixed entries complete like any other
kind, and the DBA ignores their completions. An entry with ``drop`` set in
its cancel is consumed as soon as it reaches the front, with the completion
``BURST_DROPPED``. An entry cancelled with ``drop`` clear is consumed
silently. The completion for a burst is sent when the burst starts.

A cancel names its entry by the full index, so it works on either list. A
cancel that arrives once the entry's burst has been matched or its late
window has passed, or in that same cycle, is refused with
``cancel_refused``, and the entry completes with its own result. We keep the
first result rather than turning a resolved entry into ``BURST_DROPPED``,
because a completion may already be on its way to the DBA and a matched
burst is the real outcome of the grant.

The on-time tolerance is at most each window, and the early plus late
windows are less than the guard time, so the windows of consecutive entries
of one list never overlap (the enable check refuses other values).

Damaged fixed bursts
--------------------

``damaged_fixed_o`` is a one-cycle pulse for a fixed burst that did not
arrive as reserved. It pulses in two cases.

* A reservation entry that is neither cancelled nor stale retires early,
  late or missing. The pulse comes with the entry's statistics event, in
  the cycle after it retires.
* A burst matched to a live reservation entry is damaged. Either the
  parser reports a bad frame while the burst lies in an open discovery
  window, or another burst starts before this one's ``us_burst_end_i`` (an
  overlap, inside a window or not). The pulse comes two cycles after the
  bad frame or the overlapping start. A burst gives at most one such pulse,
  so an overlap after a bad frame of the same burst adds nothing.

Only live entries raise the pulse. At each burst start that matches the
reservation head, the monitor keeps the entry's LLID and epoch, and it looks
that epoch up in ``epoch_i`` in the cycle of the bad frame or of the
overlapping start. A burst in an entry of an older epoch is damaged without
a pulse, and its entry is counted as a stale burst when it retires. The
damage and the retirement look the epoch up in different cycles, a few
apart. If the LLID is deregistered between the two, the damage is judged
live and the retirement stale, which is the order in which they happened.

A damaged burst sends no statistics event of its own. Its entry keeps the
result of its start (an on-time start still counts in ``STAT_BURSTS_OK``),
because the monitor keeps the first result of an entry everywhere, and the
damage is counted in ``COUNT_DAMAGED_FIXED`` and as a collision.

A retirement that would pulse waits one cycle while a pulse of the second
kind is due in the next cycle, so every pulse counts one event. When that
reservation front is the earlier of two ready fronts, the main front waits
the same cycle with it, because the order is picked before the look-up that
tells whether the reservation front is stale. An early
fixed burst that also carries a bad frame in a window therefore gives two
pulses. The overlapping start itself is classified as usual, mostly as a
rogue or a discovery burst.

Stale entries
-------------

An entry of either list whose epoch differs from ``epoch_i[llid]`` when it
retires keeps its window until then. A burst in it is counted as a stale
burst and is not flagged as rogue. A stale entry gives no completion, no
statistics event, no missing-burst or early-or-late event and no
damaged-fixed pulse, neither for its result nor for damage to its burst.
The ONU of a deregistered LLID can still send in GATEs it received before it
heard the deregistration, and those bursts land in such windows. The
timeline writes an entry only for an epoch that registration has already
made, so an entry of the current epoch is never judged stale.

Discovery windows
-----------------

A discovery entry covers ``[A, A + length)``. It leaves the main list as
soon as it is read ahead, and the next discovery entry waits there until
the window has closed. Inside the window, a burst start goes to the
reservation head when it falls in that head's window, and is otherwise a
discovery burst. The main list's head is not tried there, because the
timeline places nothing of its own inside a window. A bad frame in the
window, or a discovery burst with no good frame before its end, is a
collision. A reserved burst in the window that carries a bad frame is a
collision and a damaged fixed burst. At the window's close the monitor
sends ``{collision, any_burst}`` to registration. A burst that starts
inside the window is judged at its end, so the close waits for it.

Receiver reset strobe
---------------------

``brx_reset_o`` is a one-cycle strobe for each expected entry of either list
that is not cancelled, asserted exactly ``brx_lead_cycles`` before the
entry's predicted ``us_burst_start_i``, that is in the cycle where
``now - PCS_RX_LATENCY_CYCLES + brx_lead_cycles == A``. For a discovery
window the strobe is at its open. The lead must be less than the guard time
in cycles, so the strobes of one list never collide. A reservation that
starts exactly at a discovery window's open shares its strobe with the
window, and the two give one pulse. The predicted arrival differs from the
real one by at most one cycle of RTT quantization, so the strobe is exact
to one cycle.

Discovery and registration
==========================

Each LLID is ``FREE``, ``REGISTERING`` or ``ACTIVE``. Registration keeps
one word per LLID in the LLID table (256 x 128 RAM).

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Content
   * - state
     - 2
     - ``FREE``, ``REGISTERING`` or ``ACTIVE``
   * - armed
     - 1
     - the REGISTER has gone out and the ACK timeout runs
   * - epoch
     - 8
     - the LLID's epoch, the same value as its ``epoch_o`` flops
   * - MAC, pending grants
     - 48, 8
     - from the REGISTER_REQ that took the LLID
   * - last seen
     - 32
     - time of the last accepted MPCPDU, or of the REGISTER going out while
       the LLID waits for REGISTER_ACK
   * - allocated in
     - 16
     - number of window closes counted when the LLID was taken

Every other unit reads the active bits and epochs of all 256 LLIDs at once,
so ``active_o`` and ``epoch_o`` stay flops. They are written together with
the table and are never read inside registration, which only reads the
table.

One arbiter takes the work: the head of the MPCPDU queue, REGISTER-sent
pulses, drift alarms, the request bits of software commands and owed
REGISTERs, and deregistrations asked for by the watchdog walk. An action
takes two cycles. In the first the arbiter picks a source and reads the
LLID's word. In the second it decides on the word, writes the word back
together with the flops and the pool, and pushes into the output queues.
Only the arbiter writes, and it starts the next action only after the
decision, so every action sees the word the one before it left. A REPORT
goes through as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - 0
     - ``mpcp_valid`` from the parser, the MPCPDU enters the MPCPDU queue
       in a compact form (flags and LLID range checked, the REPORT's queue
       fields and a REGISTER_REQ's MAC share one field)
   * - 1
     - the arbiter picks the queue head and reads the LLID's word
   * - 2
     - state and epoch checked, last-seen time written, range event queued
   * - 3
     - ``range_valid``

A head that meets a decision in progress is picked a cycle later, so a
REPORT reaches ranging 3 or 4 cycles after ``mpcp_valid``, inside the
4 cycles of the cycle budget. The table read costs one cycle on the
REPORT-to-GATE path compared with look-ups in flops, and the arbiter takes
one action every two cycles, eight in the 16 cycles between two MPCPDUs.

Discovery windows
-----------------

While ``discovery_enable`` is set and the scheduler runs, registration asks
the timeline for a discovery window every ``disc_period_tq``. Only one
request is in the path at a time, and the next waits until the previous
window has closed and every REGISTER of that window has gone out, so no
REGISTER meets the next window's discovery GATE in the queue. The random range advertised in the discovery GATE is
``disc_random_base_tq << E``, saturated at 16 bits. The backoff exponent E
rises by one after a window with a collision, up to ``disc_max_exponent``,
and falls by one after a window without one, down to 0. A window whose
discovery GATE was dropped late counts as one without a collision.

Registration handshake
----------------------

1. An unregistered ONU receives the discovery GATE, waits a random delay
   below the advertised range and sends a REGISTER_REQ (register flag, its
   MAC as source, its pending-grant count) with sideband LLID 0x7FFF.
2. A REGISTER_REQ whose arrival lies in ``[open, close)`` of the current or
   last placed window takes the lowest free LLID from the pool, increments
   its epoch, sets it ``REGISTERING``, records the MAC and the pending-grant
   count, sends a range event with ``set_reference`` and queues a REGISTER
   (accept, LLID, epoch, pending grants echoed, sync time).
3. When ``register_sent_i`` pulses, registration asks the timeline for a
   ``GRANT_REG_ACK`` grant for the LLID and epoch and starts the ACK
   timeout.
4. The ONU sends its REGISTER_ACK in that grant. An ACK (flag 0x01) from a
   ``REGISTERING`` LLID with the right epoch makes it ``ACTIVE``, sends an
   activation to the DBA and raises the registration event.

With no free LLID the OLT answers with a REGISTER that refuses (LLID field
0x7FFF) and counts a refusal. A REGISTER_REQ outside a window is dropped and
counted. A rebooted ONU that registers again is not matched by its MAC, and
its old LLID ages out through the watchdog.

A REGISTER_REQ that finds registration's four REGISTER slots full, for
example while the downstream is busy with a 9,600-byte frame, is refused
without a frame. It is counted as a refusal and takes no LLID, and the ONU
tries again in a later window, as it would after a collision. We refuse
rather than size the queue for the worst case, because refusals with a
frame have no bound (every REGISTER_REQ of a window can be refused) and a
held request would block the REPORTs behind it.

The slots are counted in the decision cycle. A REGISTER_REQ that can take
an LLID waits at the head of the MPCPDU queue until the range queue has room
for its range event, as a REPORT does, and is picked then. A slot comes free
in time when the builder takes a REGISTER from the queue in the pick cycle or
earlier, because the queue shows the room in the next cycle, which is the
decision cycle. The REGISTER_REQ is then served. A slot that frees in the
decision cycle comes too late and the REGISTER_REQ is refused. For example,
a REGISTER_REQ that arrives with both the REGISTER and range queues full
takes an LLID if the builder takes a REGISTER before ranging takes the next
range event. A REGISTER_REQ that finds no free LLID does not wait for range
room. If a window close returns LLIDs to the pool between its pick and its
decision while the range queue is full, it is refused without a frame.

At registration the declared pending-grant count is checked against the
fixed grants the ONU will hold. An ONU holds at most
``ceil(release_lead_tq / period)`` fixed grants per calendar entry for its
LLID, plus one dynamic or poll grant. The ratio is ``cfg.release_periods``,
which the enable checks compute. In the cycle after an allocation,
registration presents the new LLID on ``cal_lookup_llid_o``, and the tables
return the number of its entries in the active calendar bank on
``cal_lookup_count_i`` one cycle later. A count below
``entries x release_periods + 1`` raises the configuration error in the
cycle after that, three cycles after the allocation, and the LLID is
registered either way. For example, an ONU with two calendar entries and a
release lead of 2.5 periods (``release_periods`` of 3) must declare at least
7 pending grants. A bound above 255 cannot be met by the 8-bit count, so
such an ONU always raises the error.

Accepted MPCPDUs
----------------

A REPORT or REGISTER_ACK is accepted only from an LLID in the right state
with the epoch it carries equal to the LLID's epoch. Otherwise it is dropped
as unregistered (LLID not in the right state) or stale (epoch differs). A
deregistering REGISTER_REQ is checked the same way against an active LLID.
An accepted MPCPDU updates the LLID's last-seen time and goes to ranging.

Deregistration
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cause
     - Trigger
   * - ``DEREG_ONU_REQUEST``
     - an accepted REGISTER_REQ with the deregister flag
   * - ``DEREG_SOFTWARE``
     - a write to ``REG_DEREG_COMMAND`` with the LLID
   * - ``DEREG_WATCHDOG``
     - an ``ACTIVE`` LLID with no accepted MPCPDU for
       ``watchdog_timeout_tq``
   * - ``DEREG_DRIFT``
     - a drift alarm for the LLID's current epoch
   * - ``DEREG_ACK_TIMEOUT``
     - no REGISTER_ACK within ``ack_timeout_tq`` after the REGISTER was sent
   * - ``DEREG_ACK_NACK``
     - a REGISTER_ACK with flag 0x00

The watchdog and the ACK timeout are checked by a walk that visits one LLID
at a time. It reads the LLID's word, takes the time since the last-seen
time, compares it with the timeout that applies and asks the arbiter to
deregister an LLID whose timeout has run out. A write to the LLID after the
read cancels the request, so a REPORT that lands in between keeps its LLID.
The walk's read goes ahead of every source but an MPCPDU.

A visit takes 4 cycles (read, elapsed time, compare, request). An action
that the arbiter picks in the cycle the walk wants the port costs the walk
that cycle and the decision cycle after it, and one picked in the cycle
before costs the decision cycle only, so each action delays the walk by at
most 2 cycles. Actions picked while the walk computes cost nothing.
The bound counts from the first cycle in which the LLID's timeout has run
out to the cycle that decides its deregistration. The walk takes the time
in the cycle after its read, so in the worst case it read the LLID 2 cycles
before the timeout ran out. It reads the LLID again after a full lap of
``NUM_LLIDS`` visits, takes 3 more cycles to request, and the arbiter picks
the request in that cycle and decides it in the next, with the DBA's queue
not full.
With A the number of actions taken in that time, the bound is
``4 x NUM_LLIDS + 2 + 2 x A`` cycles. On an idle unit (A = 0) it is 1,026
cycles at 256 LLIDs.

Under a REPORT flood the MPCPDUs are the only actions, and the parser
delivers at most one every 16 cycles, so an interval of T cycles holds at
most ``floor(T / 16) + 1`` of them. The time T from the walk's last read of
the LLID to the decision therefore meets
``T <= 4 x 256 + 4 + 2 x (floor(T / 16) + 1)``, which holds up to
T = 1,176 and for no larger T, and the timeout runs out 2 cycles after that
read at the earliest. At 256 LLIDs the bounds are:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Load
     - Timeout to deregistration decision
   * - idle
     - at most 1,026 cycles
   * - one MPCPDU every 16 cycles, no other work
     - at most 1,174 cycles

``deregistration_o`` and the deregistration on ``llid_ctrl`` follow one
cycle after the decision. A silent LLID whose last accepted MPCPDU was
decided in cycle c is deregistered by cycle c + 5 x ``watchdog_timeout_tq``
+ 1,174 under the flood, because its last-seen time is the TQ of cycle c.
REGISTER-sent pulses, drift alarms, commands and owed REGISTERs taken during
the lap add up to 2 cycles each to this bound, and a backlog in the MPCPDU
queue (after ranging held it) adds 2 cycles per queued MPCPDU.

A software command does not wait for the walk. It is applied after any MPCPDU,
REGISTER-sent pulse or drift alarm already waiting, and with nothing else
waiting and the DBA ready, its deregistration reaches the DBA 5 cycles
after the command, or 6 when it meets a read of the walk (the unit test
allows 8).

Deregistration, whatever its cause, moves the LLID from ``ACTIVE`` or
``REGISTERING`` to ``FREE``, clears the active bit and increments the epoch
in the same cycle, owes a REGISTER with the deregister flag (DA the stored
MAC, the LLID, the new epoch), sends a deregistration with the new epoch to
the DBA, returns the LLID to the pool (at the close of the open discovery
window, if one is open or the LLID was allocated in it, as the Epochs section
explains) and raises the deregistration event. A
cause that finds the LLID ``FREE`` is ignored. Causes that meet in one cycle
are applied one after another, so the first wins and the others find the
LLID ``FREE``.

Software commands and owed REGISTERs share one request bit per LLID. A
command is only taken for an LLID in use and a REGISTER is only owed by a
free LLID, so the state in the LLID's word tells what a bit stands for. A
commanded LLID that another cause frees keeps its bit, which then stands
for its REGISTER. The lowest requested LLID whose output queue has room is
offered to the arbiter a cycle after its bit is set, and owed REGISTERs are
queued whenever the REGISTER queue has room, so a deregistration never
waits for the downstream. No LLID is allocated while any deregistering
REGISTER is owed, because the owed REGISTER still takes the MAC and epoch
from its LLID's word, and commands are held back while an allocation waits
for the owed REGISTERs.

Epochs
------

An LLID's epoch increments at allocation and at deregistration. Every item
in flight carries the epoch it was created for, and each unit that could act
on it checks it against ``epoch_i``.

* The DBA drops REPORTs, completions and refunds of another epoch.
* The GATE builder drops a GATE of another epoch and cancels its entry.
* The burst monitor counts a burst in an entry of another epoch as stale.

So a GATE is never sent and a missing burst is never alarmed for an LLID
that has gone. The epoch is 8 bits and wraps. An item would have to stay in
flight across 128 registrations of its LLID to be mistaken, which the
watchdog and ACK timeouts rule out.

Registration allocates a given LLID at most once per discovery window. A
window counts as open from its placement until the burst monitor reports its
close, which comes once the close time has passed at the receiver. An LLID
freed while a window is open, or allocated since the last window closed, is
held out of the pool and goes back when the window closes, and the lowest
free LLID is taken from the rest. For example, an ONU that nacks LLID 0 in
mid-window and sends a new REGISTER_REQ in the same window is given LLID 1 if
that is free. The rule bounds how fast an epoch can wrap. A pair (LLID,
epoch) comes back only after 128 allocations of that LLID, which span at
least 128 discovery periods, and at least 127 of them follow the
deregistration that retired the pair. An ONU whose deregistering REGISTER was
lost still acts on the old pair, so its GATE timeout plus the longest frame
latency must stay below 127 discovery periods.

Registration counts window closes and writes the count into the LLID's
word when the LLID is taken (an allocation in a close cycle takes the count
after the close), so a freed LLID was allocated since the last close
exactly when its word holds the current count. The count is 16 bits wide
and wraps. An LLID that stays allocated across a multiple of 65,536 closes
is therefore held once more when it is freed, which only delays its return
to the pool.

OFDMA variant
=============

In the OFDMA build the upstream is a sequence of OFDMA frames. A frame is 64
subcarrier blocks held for N symbol times (``ofdma_frame_symbols``), and its
length at the receiver is ``N x ofdma_symbol_tq`` with no laser on or off
time and no sync time. The timeline places frames like bursts, with the
guard time after each. Each grant in a frame is a contiguous block range
from SC-INI to SC-FIN, and all the ONUs of a frame send at the same time.

Allocation
----------

The allocator (``mo_ofdma_allocator``) sits between the DBA and the
timeline and keeps one open frame. REGISTER_ACK grants from registration
pass through it too, because a newly registered ONU already sends in OFDMA
frames, and so do the moves of the GATE builder. It takes one request every
2 cycles, moves first, then DBA grants, then REGISTER_ACK grants, and while
``move_pending`` is high it takes no other request.

* A grant needs ``ceil((total_bytes + 84) x ofdma_block_recip / 2^16)``
  blocks. ``ofdma_block_recip`` is 2^16 divided by the bytes one block
  carries in one frame, rounded up, so a grant never gets too few blocks.
* A grant larger than 64 blocks is trimmed to the
  ``64 x ofdma_block_bytes - 84`` bytes that 64 blocks hold, with
  ``ofdma_block_bytes = floor((2^16 - 1) / ofdma_block_recip)`` as the
  enable computes it. That is never more than a block carries, and it is
  one byte short only when the reciprocal divides 2^16, which keeps the
  value in 16 bits for every reciprocal. A trimmed grant takes all 64 blocks. The bytes are kept from queue 0 upwards, so the
  lowest-priority queues lose first, and a queue cut to zero loses its
  bitmap bit. The trimmed bytes go back to the DBA as one refund with the
  LLID and epoch, sent with the grant's GATE descriptor.
* If the open frame has enough free blocks the grant takes the next range,
  so ranges follow grant order from block 0 and never overlap. Otherwise
  the allocator closes the frame and asks the timeline for a new one, and
  the grant that asked takes blocks from 0 in it.
* A new frame is placed at ``E = max(tail, now + frame lead)`` with
  ``frame lead = disc_rtt_range_tq + 1 + proc_margin_tq + eq_margin_tq +
  PCS_TX_LATENCY_TQ + gate_lead_tq``, and its arrival A is E rounded up to a
  whole TQ. The tail becomes ``A + L + guard + 1 TQ``, the extra TQ
  covering the rounding of the members' start times.
* The open frame stops taking grants once ``now`` reaches
  ``A - frame lead``, the deadline of a member with the largest RTT. The
  allocator sees this one cycle late, which the GATE lead covers. The grant
  that asked for the frame always joins it, even if its answer arrived
  after that time, so a grant never chases new frames.

Each member's GATE carries SC-INI, SC-FIN, the grant time ``N x
ofdma_symbol_tq`` and a wait-time target ``S = round_nearest(A - RTT)``. A is
on a TQ edge, so with the RTT as whole TQ and a phase, S is
``A - RTT.tq`` for a phase of 0 to 2 and one TQ less for a phase of 3 or 4.
The mux turns the target into the wait time at egress by subtracting the
timestamp. The ONU starts sending when the wait time has passed after the
GATE's arrival, which is at its own time S, so its symbols arrive at
``(S, 0) + RTT``, within two cycles (6.4 ns) of A.

A member's latest egress is ``S - proc_margin_tq - eq_margin_tq -
PCS_TX_LATENCY_TQ``, so every wait time is at least the nominal processing
time plus the equalization margin. Software must set ``eq_margin_tq`` no
smaller than the largest variation of the ONUs' processing time, as the
reference method requires (OFDMA PON MAC proposal, control mechanism and
ONU registration, section 4.3.1). The reference method holds back the GATEs
of near ONUs instead. We send every GATE as early as the mux allows and
let the wait time absorb the difference, which keeps the REPORT-to-GATE
path the same as in TDMA.

Two ONUs with equal RTTs in one frame get the same target S. Their GATEs
leave at different TQ, so their wait times differ by exactly the spacing of
their GATEs.

The member's RTT comes from ranging's RTT look-up, the one path to the RTT
table. In the OFDMA build the allocator shares that look-up port with the
timeline's releases of reservations, and it is served first (see the other
units below). The allocator issues the look-up when it takes a request, and
the response comes two cycles after the look-up is accepted, as for the
timeline.
A grant is placed without looking at ``active`` or ``epoch``, because the
builder drops the GATE of a stale member and the DBA ignores completions of
another epoch. The allocator reads ``epoch`` only when a frame completes, to
tell its live members (see below).

The latency from a grant taken to its GATE descriptor offered to the
builder is 8 cycles when the grant joins the open frame, plus the timeline's
placement of a frame when it opens one. We measure 8 to 24 cycles in the
unit test with no backpressure.

Allocator interface
-------------------

The frame request and answer (``ofdma_frame_req_t``,
``ofdma_frame_placed_t``) and ``GRANT_FRAME`` are in ``mo_pkg``, like every
other struct that passes between units. ``mo_ofdma_pkg`` keeps the
allocator's own types.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Struct or signal
     - From, to
     - What it carries
   * - ``grant_req_t``
     - DBA and registration to allocator
     - grants to place, as in TDMA
   * - ``gate_desc_t`` (move)
     - builder to allocator
     - a member whose cancel the allocator took, to place again
   * - ``ofdma_frame_req_t``
     - allocator to timeline (valid/ready)
     - a frame to place: the frame record index, the length
       ``N x ofdma_symbol_tq`` (saturated at 65,535 TQ) and ``moved``,
       set when the grant that asks is a move
   * - ``ofdma_frame_placed_t``
     - timeline to allocator (pulse)
     - the frame record index and the arrival A, one answer for each
       request, at most one request outstanding
   * - ``gate_desc_t`` (member)
     - allocator to builder (valid/ready)
     - a member GATE, fields below
   * - ``cancel_t``, ``cancel_refused``
     - builder to allocator, and back one cycle later
     - a member cancel, with the member slot as its index and the slot's
       generation
   * - ``refund_t``
     - allocator to DBA (valid/ready)
     - the bytes trimmed off a grant
   * - ``completion_t``
     - monitor to allocator, allocator to DBA (valid/ready)
     - frame completions in, member completions and every other
       completion out
   * - ``frame_verdict_t``
     - allocator to monitor (pulse)
     - for each completed frame, dynamic or reservation, in the order of
       their completions: whether it was a reservation frame, whether any
       member was live, and the frame's result
   * - ``reservation_member_t``
     - timeline's GATEs to allocator (valid/ready)
     - each reservation member GATE on its way to the builder: the frame's
       entry in the monitor's reservation list, the LLID and the epoch
   * - ``stat_event_t``
     - allocator to statistics (valid/ready)
     - the result of each live member for its LLID's counters
   * - ``stale_cancel``
     - allocator to registers (pulse)
     - a member cancel refused as stale, counted in
       ``COUNT_STALE_CANCELS``
   * - ``epoch``
     - registration to allocator
     - every LLID's epoch, read when a member completes
   * - ``rtt_req``, ``rtt_rsp``
     - allocator to ranging and back
     - RTT look-up, as the timeline's in TDMA
   * - ``gate_waiting``
     - allocator to builder
     - the allocator holds a member GATE the builder has not taken

A member GATE descriptor fills ``gate_desc_t`` as follows. The other fields
are those of the grant, trimmed where it was trimmed.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Member value
   * - ``start_tq``
     - the wait-time target S, which the builder passes to the mux as
       ``ctl_wait_target``
   * - ``length_tq``
     - the grant time ``N x ofdma_symbol_tq``
   * - ``arrival``
     - the frame's arrival A
   * - ``latest_egress_tq``
     - ``S - proc_margin_tq - eq_margin_tq - PCS_TX_LATENCY_TQ``
   * - ``expect_index``
     - the member's slot in the member list (0 to 511), not an index of the
       monitor's lists
   * - ``generation``
     - the slot's generation, which the builder returns in the member's
       cancel
   * - ``block_first``, ``block_last``
     - SC-INI and SC-FIN
   * - ``moved``
     - set for a grant that came back as a move

A frame's expected entry has kind ``GRANT_FRAME`` (code 5 of
``grant_kind_e``), the frame record index in its ``llid`` field, epoch and
tag zero, arrival A and length L.

Shared frames, completions and moves
------------------------------------

A frame has one expected entry in the main list, and the allocator keeps
the frame's member list (LLID, epoch, tag and kind of each, in a RAM of 512
members, with a cancel bit for each in flops). Members sit in a ring in
allocation order, so each frame owns one contiguous run of it, and the
frame record (first member and count, in a RAM of 256 records) is written
when the frame closes. Frames complete in the order they were placed,
because the monitor completes its main list in order.

The completion of a frame's entry completes every member that is not
cancelled, each with its own kind, LLID, epoch and tag and the frame's
result, and the allocator sends those completions to the DBA one per cycle.
A frame with no start completes its members as missing. Every completion of
another kind passes through the allocator to the DBA unchanged.

Reservation frames keep their members in a second ring of 256, each with
its LLID, its epoch at release and its frame's entry in the monitor's
reservation list. ``mo_top`` takes every reservation member GATE from the
timeline on its way to the builder, and the timeline pushes such a GATE
only in a cycle in which the ring has room too. The monitor completes a
reservation frame's entry to the allocator with the entry in the ``llid``
field. Members come in release order and the entries complete in list
order, so a frame's members are always the run at the ring's tail. The
walk reads one member a cycle ahead and ends at the first member of another
entry, or at the head, one cycle after the frame's last member. It sends
the statistics events and the verdict as for a dynamic frame, with
``reservation`` set in the verdict, and no completion to the DBA, which
takes none for a fixed grant. The two kinds of walk take turns, one frame
at a time, in the order in which the completions arrive.

For example, a group of LLIDs 3, 4 and 5 has entry 17. LLID 3 is
deregistered after its GATE left, and the frame arrives late. The walk of
entry 17 reads the three members, LLIDs 4 and 5 count ``STAT_BURSTS_BAD``,
LLID 3 counts nothing, and the verdict (live, late) makes the monitor raise
one early-or-late event and one ``damaged_fixed_o`` pulse.

Live members
~~~~~~~~~~~~

A member is live when it was not cancelled and its epoch still equals
``epoch[llid]`` when the completion walk reads it, which is a few cycles
after the frame's completion is taken. A member that was moved or dropped,
or whose LLID was deregistered (or registered again) after its grant, is
not live. The allocator judges the frame by its live members, as the
monitor judges an entry in TDMA. A reservation member is never cancelled in
the allocator, so it is live while its epoch is its LLID's, and this holds
for a member whose GATE the builder dropped late as well (see fixed
reservations below).

* Each live member sends one statistics event for its own LLID,
  ``STAT_BURSTS_OK`` when the frame was on time and ``STAT_BURSTS_BAD``
  when it was early, late or missing. A member that is not live sends
  none, and neither does the frame.
* A member taken by a drop cancel sends ``STAT_BURSTS_BAD`` for its LLID
  when its drop is read, if its epoch is still its LLID's then, like a
  dropped TDMA entry. A member taken by a move cancel counts nothing here,
  because its grant is counted from the frame it moves to.
* When the walk has read the frame's last member, the allocator sends the
  monitor the frame's verdict (``frame_verdict_t``), with ``live`` set if
  any member was live and the frame's result. The monitor then raises the
  missing-burst or early-or-late event of a live frame, with one
  ``damaged_fixed_o`` pulse for a reservation frame, counts a stale burst
  for a frame with no live member that had a start, and raises nothing
  else. A frame whose members were all cancelled therefore raises
  no event.

The DBA's ``STAT_GRANT_BYTES`` event is sent when the grant is issued, in
both builds, and the allocator's trim does not change it. For example, a
frame at A with members of LLIDs 4, 9 and 12 completes late after LLID 9
was deregistered and LLID 12's GATE was moved. LLID 4 counts one
``STAT_BURSTS_BAD``, LLIDs 9 and 12 count nothing, the frame raises one
early-or-late event, and the completions of LLIDs 4 and 9 go to the DBA,
which ignores the one of an old epoch.

The member results wait for room in their statistics FIFO, because the walk
can read one member every cycle and the counters take one event every two
cycles. The walk and the drops stop while four results are on their way.

Cancels
~~~~~~~

A late member GATE cancels that member only, and the frame's entry stays.
The builder sends the cancel to the allocator, which takes it unless the
member is already resolved. The cancel names the member by its slot and the
slot's generation. The ring pointers carry four bits above the slot, which
change each time the ring wraps, and the generation of a member is those
bits of the pointer it was given. A slot in use has the generation of the
pointer that reaches it from the ring's tail, and a free slot the one before
it, its last member's.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cancel
     - Outcome
   * - move, member not resolved
     - taken. The member completes nothing, and the builder sends the
       grant back as a move, which the allocator places in a later frame
       with the same tag, so the other members of the frame are not
       affected.
   * - drop, member not resolved
     - taken, and the member completes at once as dropped.
   * - any, member resolved
     - refused with ``cancel_refused`` in the next cycle. The member
       completes with its frame's result.
   * - drop, four drops already waiting
     - refused in the same way, to avoid a queue without back-pressure.
   * - any, generation differs from the slot's
     - stale. The slot has gone to a later member since, which keeps it.
       The cancel is refused and counted in ``COUNT_STALE_CANCELS``, and
       the named member has already completed with its frame.

A member is resolved once its frame's completion has been taken, and a
cancel in the same cycle as the completion is refused. A move never joins
the frame it left. It joins an open frame only up to 480 TQ
(``MAX_FRAME_CYCLES``) before that frame's close, and a frame opened for a
move is placed with its lead extended by the same 480 TQ, as the timeline
does for a TDMA move.

The allocator holds up to 256 frame records and 512 members. It asks for no
frame while 256 records are in use and allocates no member while 512 are,
and a record and its members are freed as the completion walk passes them.
A member slot is used again once its frame has completed, so a cancel that
the builder sends after its frame's arrival A, for a GATE it held past its
latest egress, can find the slot given to a later member. The generation
tells the two apart unless the ring has wrapped 16 times since the GATE was
made, which takes at least 8,192 members and 16,384 cycles.

Other units in the OFDMA build
------------------------------

The timeline, GATE builder and burst monitor take the ``VARIANT``
parameter, and ``mo_top`` passes its own to them. The OFDMA file list
``rtl/mo_ofdma.f`` defines ``MO_VARIANT_OFDMA``, which makes
``VARIANT_OFDMA`` the default of ``mo_top``, so a build from that list is
the OFDMA build without a parameter override. ``INFO.VARIANT`` reads 1 in
it. The ports of ``mo_top`` are the same in both builds.

In the OFDMA build ``mo_top`` places the allocator between the DBA and
registration on one side and the timeline on the other. The allocator takes
the DBA's grants, registration's REGISTER_ACK grants and the builder's
moves, member cancels and ``move_pending``, sends the only refunds to the
DBA, and carries every completion from the monitor to the DBA. It also
reads every LLID's epoch, takes the timeline's reservation member GATEs,
and sends the monitor its frame verdicts, the statistics unit its members'
results and the registers its stale cancels.

The allocator and the timeline share ranging's RTT look-up port through
``mo_ofdma_rtt_arbiter`` in ``mo_top``. The allocator goes first, because it
carries the REPORT-driven grants. It asks at most every other cycle, so a
look-up of the timeline waits at most one cycle. Ranging answers exactly two
cycles after it accepts a look-up, so the arbiter keeps a two-entry record
of who asked and sends each response back to that unit alone.

The timeline works as follows in the OFDMA build.

* It takes no DBA grants, REGISTER_ACK grants or moves. In their place it
  takes frame requests from the allocator, ahead of discovery windows.
* It places a frame with an RTT of zero at ``E = max(tail, now + frame
  lead)``, adding 480 TQ to the lead when ``moved`` is set, with A = E
  rounded up to a whole TQ and the tail moved to ``A + L + guard + 1 TQ``.
  The ``now`` here is that of the cycle before the push, so at the push A
  is at least ``now + frame lead`` less one cycle.
* While the scheduler runs, a frame is compared with the block of
  reservations that the placement walker presents, like a TDMA request
  that cannot be trimmed. It is placed when its new tail is at or before
  the block's start, passes the block otherwise, and waits while the
  walker has no block ready or only a frontier it does not fit before.
* It pushes the frame's expected entry to the monitor's main list and no
  GATE descriptor, and pulses the answer to the allocator in the push cycle.
  Frames leave in request order, and a frame does not wait for the
  builder.
* It looks up RTTs only for releases, on their own path, and it trims no
  dynamic grant, so only the allocator refunds.
* It sends every reservation as a member of a reservation frame, as
  described under fixed reservations below.

The GATE builder takes member descriptors from the allocator beside the
discovery and fixed descriptors from the timeline. A member goes to the
queue of its kind as in TDMA, and when both sources push into the same
queue in one cycle the timeline goes first and the member waits a cycle.
The move rule treats a member the allocator cannot push like a GATE the
timeline cannot push. The cancel of a member GATE (dynamic, poll or
REGISTER_ACK) goes to the allocator, which answers in the next cycle as the
monitor does, and cancels of discovery and fixed GATEs still go to the
monitor. Moves go to the allocator, and their ``expect_index`` is the member
slot the builder received. A reservation member (``GRANT_FIXED``) that is
stale or late is dropped with a drop cancel and counted exactly as in TDMA.
The builder asks the mux to fill the wait time from
``start_tq`` for every GATE it sends except discovery GATEs, so dynamic,
poll, REGISTER_ACK and reservation members all carry a wait time.

The burst monitor treats the entries of OFDMA frames as follows.

* A ``GRANT_FRAME`` entry belongs to no LLID and is never stale in the
  monitor. Its completion carries the frame record index in ``llid`` and
  always goes to the allocator. It sends no statistics event and no
  missing-burst or early-or-late event when it retires. Those follow the
  allocator's verdict on the frame's members (see live members above).
  The monitor retires no entry in the cycle of a verdict, so the verdict's
  event and an entry's event never share a cycle.
* A reservation frame's ``GRANT_FIXED`` entry carries the LLID and epoch of
  the member that pushed it, the first member of the group that sends. It
  is treated like a ``GRANT_FRAME`` entry. It is never stale, its
  completion carries its entry (bits 7:0 of its index) in ``llid`` and
  always goes to the allocator, and its statistics and events follow the
  allocator's verdict on the frame's members. A live reservation frame that
  was missing, early or late raises its event and ``damaged_fixed_o`` once.
  The verdict cannot wait, so when its pulse meets the pulse of a damaged
  burst (below) it goes out in the next cycle.
* The damage of a running reservation burst, a bad frame inside a
  discovery window or an overlapping start, is still judged by the member
  that pushed the entry, because the monitor decides it within two cycles
  and holds no member list. A frame whose first sending member was
  deregistered while the others still send gives no pulse for such
  damage.
* Neither takes a cancel, so a frame's entry is consumed by its burst start
  or as missing. A ``GRANT_FRAME`` entry never sees one. A cancel of a
  reservation frame's entry (bit 8 of the index set) is always refused with
  ``cancel_refused``, because the frame's other members still send in it.

At the ports an OFDMA frame is one burst. The PCS raises
``us_burst_start_i`` once at the frame's start and ``us_burst_end_i`` once
at its end, and the frame's entry is matched with the same windows as a
TDMA burst. ``brx_reset_o`` pulses ``brx_lead_cycles`` before each frame.

Inside the burst the PCS delivers the members' data in block order, so the
member whose range starts at block b shows its first beat on ``us_in``
``b x L / 64`` TQ after the frame's arrival, where L is the frame length
``N x ofdma_symbol_tq``. An ONU writes ``S + SC-INI x L / 64`` into the
timestamp of an MPCPDU it sends in a frame, so that ranging, which stamps
the first beat, measures the ONU's real RTT. Software must program a frame
length that is a multiple of 64 TQ, and the block does not check it. For
example, a 640 TQ frame gives each block 10 TQ, and a member at blocks 12
to 20 stamps its REPORT ``S + 120``.

Fixed reservations
------------------

In the OFDMA build every reservation is sent in an OFDMA frame. Calendar
entries with equal phases form one reservation group, and because the
calendar is sorted by phase a group is a run of consecutive entries. A
group is one frame of length ``L = ofdma_frame_symbols x ofdma_symbol_tq``
(held at 65,535 TQ), and its arrival A is the group's scheduled arrival A*
itself, cycle phase included. Unlike a dynamic frame's, it is not rounded to
a TQ edge (see the start bound below). Each entry gets a contiguous block
range in entry order from block 0, with
``ceil((length_bytes + 84) x ofdma_block_recip / 2^16)`` blocks, the count
with which the swap check refuses a group past 64 blocks. An entry keeps its
range when its LLID is not active, and the range then stays unused. Dynamic
grants never join a reservation frame.

For example, with ``ofdma_block_recip`` of 365 a group of LLID 3 with 2,000
bytes and LLID 4 with 500 bytes gives LLID 3 the 12 blocks 0 to 11
(2,084 x 365 / 2^16 = 11.6) and LLID 4 the 4 blocks 12 to 15
(584 x 365 / 2^16 = 3.3).

The walkers run as in TDMA, with two differences in the placement walker.
A reservation's length is L whatever its bytes, and the minimum grant in
the gap rule is a dynamic frame, one frame plus 1 TQ. The entries of a
group have one scheduled arrival, so they always fall into one block. The release walker
releases each entry on its own, and the members of a group go through the
timeline one after the other.

Each release looks up its LLID's RTT, and the multiply of its path turns its
bytes into its block count with ``ofdma_block_recip`` in place of
``coding_mult`` and no burst overheads. The release path then handles it as
a member of its group's frame.

1. A release whose A equals that of the release before it continues that
   release's group at the next free block. Any other release starts a new
   group at block 0. The path keeps this running count for every release,
   sent or not.
2. The wait-time target is ``S = round_nearest(A* - RTT)``, taken over
   cycles exactly as for a TDMA fixed grant, and the latest egress is
   ``S - proc_margin_tq - eq_margin_tq - PCS_TX_LATENCY_TQ``.
3. If the LLID is active, a GATE descriptor goes to the builder's timed
   queue, which releases it at ``A - release_lead_tq`` like a TDMA fixed
   GATE. Its fields are in the table below.
4. The first member of the group that sends also pushes the group's one
   expected entry to the reservation list, with kind ``GRANT_FIXED``, the
   LLID and epoch of that member, tag zero, arrival A and length L. The
   later members push only their GATE. Every member that sends also enters
   the allocator's reservation ring with its GATE. A group none of whose
   members is active sends nothing and pushes no entry, and its time stays
   reserved.
5. The tail becomes ``A* + 5 x (L + guard_tq) + 2`` cycles if it is not
   already past that, as after a TDMA fixed grant.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Reservation member value
   * - ``kind``, ``llid``, ``epoch``, ``tag``
     - ``GRANT_FIXED``, the entry's LLID, its epoch at release, zero
   * - ``bitmap``, ``force_report``, ``lengths``, ``total_bytes``
     - as for a TDMA fixed grant: 0x01, 0xFF, every byte in queue 0
   * - ``start_tq``
     - the wait-time target S, which the builder passes to the mux as
       ``ctl_wait_target``
   * - ``length_tq``
     - the grant time L
   * - ``arrival``
     - the frame's arrival, A*
   * - ``latest_egress_tq``
     - ``S - proc_margin_tq - eq_margin_tq - PCS_TX_LATENCY_TQ``
   * - ``expect_index``
     - the index of the group's entry in the reservation list (bit 8 set),
       the one the first sending member got
   * - ``block_first``, ``block_last``
     - SC-INI and SC-FIN of the entry's range
   * - ``moved``
     - zero

For example, with the group above in a period whose boundary falls at TQ
100,000 and phase 2, a phase of 1,000 gives ``A* = (101,000, 2)``, which is
also the frame's arrival. An RTT of 6,250 TQ and 3 cycles for LLID 3 gives
``A* - RTT = (94,749, 4)`` and S = 94,750, and with ``proc_margin_tq`` of
2,188 and ``eq_margin_tq`` of 625 a latest egress of 91,929. LLID 3's
symbols arrive at ``(101,000, 3)``, one cycle after A*.

A reservation frame starts within 1 TQ of its schedule, as a TDMA fixed
burst does, and the bound holds by construction:

* S rounds ``A* - RTT`` to the nearest TQ, so ``5 x S`` is within 2 cycles
  of ``A* - RTT`` and each member's symbols, which arrive at
  ``(S, 0) + RTT``, are within 2 cycles of A*.
* A* is the cycle of boundary k, ``floor(5 x k x period)``, plus
  ``5 x phase``, which is at most one cycle before the exact schedule.
* The RTT is exact to one cycle.

So every member starts between A* - 2 and A* + 2 cycles, and within 4
cycles (12.8 ns) of the exact schedule. Had A been A* rounded up to a TQ
edge, as for a dynamic frame, the rounding would add up to 4 cycles to the
members' own 2. For example, an A* at phase 1 rounds up by 4 cycles, and a
member whose RTT has phase 2 then arrives 2 cycles after that edge, 6
cycles after A*. The frame's entry is matched with the same windows as any
other entry and judged by the frame's live members, as the burst monitor
section above says. A missing, early or late reservation frame with a live
member raises ``damaged_fixed_o`` once, with the missing-burst or
early-or-late event, and each live member counts the result for its own
LLID. The allocator ends the frame's completion there.

A member GATE that the builder finds late is dropped and counted in
``fixed_gate_drop`` as in TDMA, and it is never moved. Its drop cancel names
the frame's entry, and the monitor refuses it, because the other members
still send in the frame and the entry must stay. The builder needs no answer
to a drop cancel, so the refusal changes nothing there. A stale member is
dropped in the same way. The dropped member stays in the allocator's
reservation ring, because the cancel goes to the monitor, so a member
dropped late is still live and counts its frame's result. A frame whose
members were all dropped late is therefore missing and raises the
damaged-fixed pulse. A frame all of whose members were deregistered, before
their GATEs left or after, has no live member. It raises nothing, and a
start in it counts as a stale burst.

A release makes one RTT look-up, which waits at most one cycle behind the
allocator's, and otherwise takes its own path as in TDMA, so the 540 TQ
margin of the release lead covers it as the fixed-grant calendar section
describes. The release lead in the OFDMA build already includes
``eq_margin_tq``, which the member's latest egress takes off.

Two rules of the swap check are measured between scheduled arrivals. Two
groups at the smallest spacing the check allows (L + guard + 1 TQ) are at
least ``5 x guard_tq + 1`` cycles apart at the receiver. The first ends by
``A1* + 5 x L + 2`` cycles and the second starts at ``A2* - 2`` or later.
Within a period ``A2* - A1*`` is exactly ``5 x (L + guard + 1)`` cycles.
Across the period's end it is at least that, because boundary k + 1 is at
least ``floor(5 x period)`` cycles after boundary k and the check compares
the exact period.

A dynamic frame takes ``L + guard + 1`` TQ of the timeline, one TQ more
than a reservation frame, because its arrival is rounded up to a TQ edge and
its members add their own 2 cycles. In the OFDMA build the check's gap rule
therefore counts a gap between two groups only when their scheduled
arrivals are at least ``2L + 2 x guard_tq + 3`` TQ apart, with one frame
plus 1 TQ as the minimum grant. Such a gap takes one dynamic frame. After
the first group the tail is ``A1* + 5 x (L + guard) + 2`` cycles, the
dynamic frame arrives on the next TQ edge, at most 4 cycles later, and its
tail is ``5 x (L + guard + 1)`` cycles after that. That tail must be at or
before the second group's block start, ``A2* - 2``, so the frame fits when
``A2* - A1*`` is at least ``5 x (2L + 2 x guard + 3) - 2`` cycles. The
placement walker leaves the gap open (does not merge the second group into
the first one's block) by the same rule as the check, when ``A2* - A1*``
is at least ``5 x (2L + 2 x guard + 3)`` cycles. For example, with L =
640 TQ and a guard of 8 TQ the spacing rule asks 649 TQ, and a dynamic
frame needs a gap of 1,299 TQ between scheduled arrivals.

Discovery windows are placed as in TDMA. The discovery GATE carries a start
time and no wait time, because an unregistered ONU's RTT is not known. Its
latest egress is ``S - proc_margin_tq - eq_margin_tq - PCS_TX_LATENCY_TQ``,
as a member GATE's, and the window is placed with ``eq_margin_tq`` added to
its lead, so the GATE reaches every ONU at least the processing margin plus
the equalization margin before the window opens. The reference method
registers ONUs as 10G EPON does and differs from it only in the wait time
and the subcarriers (OFDMA PON MAC proposal, control mechanism and ONU
registration, section 4.3.2), and the equalization margin of section 4.3.1
covers the variation of every ONU's processing time. An unregistered ONU
varies as much as a registered one. Without the margin, an ONU that took
longer than ``proc_margin_tq`` would start late in its random range, and
its REGISTER_REQ could reach the receiver after the window's close, over
the frame placed after the window.

Worked example
--------------

The reference method's example (OFDMA PON MAC proposal, control mechanism
and ONU registration, section 4.3.1) has three ONUs on drops of 0, 5 and 10
km after a 10 km feeder. Their propagation round trips are 100, 150 and 200
us, and each ONU takes 35 us +/- 10 us to process a GATE. The reference
counts the processing time in the RTT, which gives 135, 185 and 235 us, a
largest RTT of 235 us and differences of 100 and 50 us. Our RTT is measured
from timestamps and leaves the processing time out, which changes no
difference.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Quantity (TQ)
     - ONU 1
     - ONU 2
     - ONU 3
   * - RTT as the block measures it
     - 6,250
     - 9,375
     - 12,500
   * - target S = A - RTT
     - 9,136
     - 6,011
     - 2,886
   * - GATE egress TQ
     - 30
     - 25
     - 20
   * - timestamp T = egress + 8
     - 38
     - 33
     - 28
   * - wait time S - T
     - 9,098
     - 5,978
     - 2,858
   * - arrival S + RTT
     - 15,386
     - 15,386
     - 15,386

The settings are ``proc_margin_tq`` 2,188 (35 us), ``eq_margin_tq`` 625
(10 us, the largest variation), ``gate_lead_tq`` 64 and
``disc_rtt_range_tq`` 12,500. A frame opened at ``now = 0`` has a frame
lead of ``12,501 + 2,188 + 625 + 8 + 64 = 15,386`` TQ, so A is 15,386. The
three GATEs leave back to back, ONU 3 first, 5 TQ apart (16 beats plus the
PCS gap, aligned to the next TQ edge).

The wait times differ by 3,120 and 6,240 TQ, which is 50 and 100 us less
one and two GATE spacings. The reference method would instead hold back ONU
2's GATE by 50 us and ONU 1's by 100 us. The smallest wait, ONU 3's 2,858
TQ (45.7 us), is above the 2,813 TQ (45 us) of nominal processing plus
margin, and ONU 3's latest egress is TQ ``2,886 - 2,813 - 8 = 65``, so its
GATE at TQ 20 is in time. Every ONU starts at its own time S and every
arrival is 15,386 TQ, within the two cycles of rounding that an RTT with a
sub-TQ part adds, far inside the cyclic prefix.

If ONU 2 and a fourth ONU both had an RTT of 9,375 TQ and their GATEs left
at TQ 25 and 30, both targets would be 6,011 and the wait times 5,978 and
5,973, differing by exactly the 5 TQ between the GATEs.

Configuration, tables and statistics
====================================

Enable checks
-------------

Software starts the scheduler by setting ``CTRL.SCHED_ENABLE``. Once the
reset walks are done, the block checks the configuration and computes three
values it keeps while the scheduler runs:

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - ``cfg_t`` field
     - Value
     - Computed by
   * - ``trim_bytes_per_tq``
     - ``floor(2^32 / coding_mult)``, bytes per TQ in 16.16, saturated to
       32 bits
     - shift and subtract, one quotient bit a cycle (33 cycles)
   * - ``release_periods``
     - ``ceil(release_lead_tq / period)``, at most 256
     - adding the period once a cycle (at most 256 cycles)
   * - ``ofdma_block_bytes``
     - OFDMA build: ``floor((2^16 - 1) / ofdma_block_recip)``. TDMA
       build: 0.
     - shift and subtract (16 cycles)

The register checks run in a short pipeline, the derived values are
computed alongside the table walk, and the table check walks the 256 entries
of both active banks in cycles the DBA leaves free and the 32 calendar
entries of the active bank, so the whole takes at most 1,024 cycles after
``STATUS.INIT_DONE``. If every check passes, ``STATUS.SCHED_RUNNING``
rises, and in the same cycle the units see the scheduler enabled and the
three new values. They keep their reset values (those of the reset
registers) until the first start. If one check fails,
``CTRL.SCHED_ENABLE`` is cleared again, a configuration error is raised and
the three values stay as they were.

The decision always uses the values in the registers. A write that changes
a register one of the checks reads (those named below, the burst overheads,
``MIN_GRANT``, ``WATCHDOG_TIMEOUT`` and in the OFDMA build the OFDMA
settings) while the checks run starts them again, together with the
derived values, and a table swap while they run starts the table walk again
on the new active banks. A write in the cycle before the decision therefore
delays it by a whole walk.
The checks are:

* ``release_lead_tq >= disc_rtt_range_tq + proc_margin_tq + gate_lead_tq +
  540`` TQ, and in the OFDMA build also plus ``eq_margin_tq``. The 540 TQ
  is the longest downstream frame (480), nine control frames ahead (38),
  the timeline and builder latency (10), the PCS transmit latency (8), the
  PCS gap (2), alignment to a TQ edge (1) and the phase part of the RTT
  (1). At this lead a fixed GATE released next to a 9,600-byte frame still
  leaves in time, and a moved grant's earliest arrival stays below
  ``now + release_lead_tq``.
* ``sweep_step_cycles`` from 2 to 4,096.
* ``brx_lead_cycles`` less than five times ``guard_tq``.
* ``on_time_tol_cycles`` at most each window, and
  ``early_window_cycles + late_window_cycles`` less than five times
  ``guard_tq``.
* A cycle period of at least 4,096 TQ and a nonzero ``coding_mult``.
* The active tables pass the swap checks below. The reservation count is
  checked with the ``release_periods`` just computed.
* OFDMA build: a nonzero block reciprocal and a frame length
  ``ofdma_frame_symbols x ofdma_symbol_tq`` from 1 to 65,535 TQ, the range
  of a frame request's length.

Registers that the running scheduler depends on are locked while
``STATUS.SCHED_RUNNING`` is set, and writes to them are ignored. They are
the cycle period, burst overheads, processing margin, GATE lead, coding
multiplier, release lead, minimum grant, receiver lead and burst windows,
discovery RTT range, sweep step and the OFDMA settings. The watchdog
timeout can only be raised while the scheduler runs, and a write that would
lower it is ignored, because the active LLID table was checked against it
and a lower value would not be checked again. Clearing
``CTRL.SCHED_ENABLE`` stops the scheduler at once. Grants already accepted
by the timeline are still placed and sent, but the DBA issues no new grant,
the sweep and discovery stop and the walkers release nothing. REPORTs that
reach the DBA while the scheduler is stopped are discarded, and so are
requests still waiting for an output credit when the issue operation
reaches them. After a restart the sweep makes a restart pass, which polls
every idle active LLID (see idle polling).

Tables and the swap
-------------------

The service-level table (two banks of 256 x 128) and the LLID table (two
banks of 256 x 64) are one-port RAMs, and the calendar (two banks of 32
entries of 48 bits) is in flops. Software reads and writes the shadow banks
through the indirect access registers, and the DBA and the walkers read the
active banks. A calendar access never waits for the DBA, because the
calendar is not a RAM, and an index of 32 or more has no effect and reads
zero.

1. ``COMMAND.TABLE_SWAP`` sets ``STATUS.SWAP_PENDING``. Once any software
   access accepted before the command has finished, the swap checks walk
   the shadow banks, one entry pair a cycle in cycles the DBA leaves
   free.
2. At the first service-cycle boundary at which the checks have passed
   with the limits then in force, the service-level and LLID banks trade
   places between two DBA look-ups. The bank select travels with each
   look-up, so every grant sized before the boundary uses the old entries
   and every grant after it the new ones. The calendar banks trade places
   at the same boundary and are handed over to the walkers as described
   above.
3. The new shadow banks are refreshed from the new active banks, in cycles
   the DBA leaves free. The calendar's refresh waits until the release
   walker has left the old bank.
4. ``STATUS.SWAP_PENDING`` clears when the release walker runs on the
   active calendar bank and every refresh is done.

While a swap is pending, software table accesses wait (the access stays
busy) and then go to the new shadow bank. A swap command while one is
pending is merged with it.

The swap checks refuse the whole swap, clear ``STATUS.SWAP_PENDING`` and
raise a configuration error, leaving every bank as it was, when any of these
holds:

* an assured or best-effort service-level entry with a bucket depth or a
  maximum window below ``min_grant_bytes``
* a valid calendar entry after an invalid one
* an enabled LLID entry whose poll interval is not below its service
  interval, or whose service interval times 64 is not below the watchdog
  timeout
* valid calendar entries out of phase order, a phase not below the period,
  or two reservations (within the period or across its end) closer than
  the first one's burst length plus the guard time plus 1 TQ
* a first reservation closer than that to the last reservation of the
  active calendar bank, one period earlier (see the calendar bank
  hand-over)
* a calendar in which no gap, the one across the period's end included,
  holds a minimum grant (by the rule of the fixed-grant calendar section)
* more reservations within the release lead than the reservation list
  holds, that is ``valid entries x (ceil(release_lead_tq / period) + 1)``
  above 256, checked while the scheduler runs
* in the OFDMA build, an equal-phase group that needs more than 64 blocks.

A reservation's burst length is the one of the bytes-to-TQ section, with the
REPORT included, and the calendar walk computes it with the timeline's split
multiply, one entry a cycle. In the OFDMA build a reservation occupies a
whole frame (``ofdma_frame_symbols x ofdma_symbol_tq``), the minimum grant
is a dynamic frame, one frame plus 1 TQ, and the entries of an equal-phase
group are one reservation, so the spacing and gap rules apply between
groups. Ahead of the entries the swap check's walk takes the active bank's
last reservation through the same multiply, for the spacing across the
hand-over. The enable's check of the active bank has no such step. The
walk also marks the entries that begin a block of the
placement walker, which the tables keep with the bank (see the calendar
bank hand-over).

The limits are taken from the registers while the walk runs (``MIN_GRANT``,
``WATCHDOG_TIMEOUT``, the cycle period, burst overheads, coding multiplier
and the OFDMA settings), from the held ``release_periods`` and from whether
the scheduler runs, which decides the reservation-count rule. A change of
any of them starts the walk again, and that holds after the walk has passed
too, because the checks stay on until the swap's boundary. A swap therefore
only becomes active with banks that pass under the limits in force in the
boundary cycle, and the calendar brings the block starts found under those
limits. While the scheduler is stopped the limits can still change, and an
enable that passes also changes the count rule and ``release_periods``, so
both start the walk of a waiting swap again.

A walk started again takes as long as the first one, about 260 cycles for
the service-level and LLID tables and under 50 for the calendar. A boundary
that comes while it runs does not take the swap, which waits for the first
boundary after the walk passes. If the walk fails, the swap is refused like
a swap that fails its first walk. ``STATUS.SWAP_PENDING`` clears, a
configuration error is raised and both banks stay as they were, so software
corrects the shadow banks or the setting and commands the swap again.

For example, a swap of two 64-byte reservations at phases 1,000 and 1,041
passes with laser on, laser off and sync of 8 TQ and a guard of 8 TQ,
because the first burst is 32 TQ and the second starts 41 TQ after it. If
laser on is then raised to 108 TQ while the swap waits, the first burst
becomes 132 TQ, the walk starts again and refuses the swap. In the OFDMA
build two groups 649 TQ apart pass with frames of 64 symbols of 10 TQ and
are refused in the same way once ``OFDMA_FRAME`` gives 128 symbols.

Statistics
----------

Each LLID has one 256-bit word in the counter RAM, eight 32-bit counters in
the order of ``stat_counter_e``. ``STAT_RX_FRAMES`` adds one to the frame
count and the amount to ``STAT_RX_BYTES``, and every other counter adds its
amount. Counters wrap. Five units (parser, ranging, DBA, builder, burst
monitor) send events, and in the OFDMA build the allocator sends its
members' results as a sixth. Each source has a FIFO of depth 4, and one
read-modify-write pipeline applies one event every 2 cycles, forwarding the
result when two events for one LLID follow each other. With upstream frames
at least 16 cycles apart, the rates of the first five keep their FIFOs
from filling. If one ever does, the event is
lost, the sticky overflow flag is set and an assertion fires. The
allocator's completion walk can send one result a cycle, so that source
waits for a ready that the statistics unit raises while its FIFO has room
for one more event behind the one in its input register. The unit takes an
event in every cycle its valid is high, so ``mo_top`` offers a result only
in a cycle in which ready is high, and the allocator lets it go in that
cycle. The arbiter serves the allocator only in a slot that no other source
asks for. A walk of a full frame would otherwise take every other slot, and
the five sources without back-pressure would fill their FIFOs behind it. A software read returns the
counter's value before or after a concurrent update, never a mix.

Errors and counters
===================

Every error below is counted, and most raise an interrupt cause. The global
counters (``global_counter_e``) are 32 bits and wrap. Per-LLID counters are
updated only for an LLID below ``NUM_LLIDS``.

.. list-table::
   :header-rows: 1
   :widths: 28 16 20 18 18

   * - Condition
     - Action
     - Global counter
     - Per-LLID counter
     - Interrupt cause
   * - MPCPDU with bad FCS
     - dropped
     - ``COUNT_DROP_FCS``
     - ``STAT_ERRORS``
     - ``IRQ_MALFORMED``
   * - MPCPDU not 64 bytes
     - dropped
     - ``COUNT_DROP_LENGTH``
     - ``STAT_ERRORS``
     - ``IRQ_MALFORMED``
   * - MPCPDU truncated
     - dropped
     - ``COUNT_DROP_TRUNCATED``
     - ``STAT_ERRORS``
     - ``IRQ_MALFORMED``
   * - GATE or REGISTER received
     - dropped
     - ``COUNT_DROP_OPCODE``
     - ``STAT_ERRORS``
     - ``IRQ_MALFORMED``
   * - sideband LLID unsuitable
     - dropped
     - ``COUNT_DROP_LLID``
     - ``STAT_ERRORS``
     - ``IRQ_MALFORMED``
   * - inconsistent fields
     - dropped
     - ``COUNT_DROP_FIELDS``
     - ``STAT_ERRORS``
     - ``IRQ_MALFORMED``
   * - payload frame with bad FCS
     - passed, flagged
     - none
     - ``STAT_ERRORS``
     - none
   * - MPCPDU from an LLID in the wrong state
     - dropped
     - ``COUNT_UNREGISTERED``
     - none
     - none
   * - MPCPDU with a stale epoch
     - dropped
     - ``COUNT_STALE_MPCPDUS``
     - none
     - none
   * - REGISTER_REQ outside a window
     - dropped
     - ``COUNT_REQ_OUTSIDE_WINDOW``
     - none
     - none
   * - empty LLID pool, or REGISTER queue full
     - REGISTER_REQ refused
     - ``COUNT_REGISTER_REFUSALS``
     - none
     - ``IRQ_POOL_EMPTY``
   * - collision in a discovery window
     - backoff raised
     - ``COUNT_COLLISIONS``
     - none
     - ``IRQ_COLLISION``
   * - fixed burst not received as reserved: early, late or missing, or
       damaged by a bad frame in a discovery window or an overlapping start
     - counted
     - ``COUNT_DAMAGED_FIXED``
     - none beyond the entry's own result
     - none
   * - drift at or above threshold
     - deregistration
     - ``COUNT_DRIFT_ALARMS``
     - ``STAT_ERRORS``
     - ``IRQ_DRIFT``
   * - any deregistration
     - LLID freed
     - ``COUNT_DEREGISTRATIONS``
     - none
     - ``IRQ_DEREGISTERED``
   * - registration completed
     - LLID active
     - ``COUNT_REGISTRATIONS``
     - none
     - ``IRQ_REGISTERED``
   * - dynamic GATE late
     - moved once
     - ``COUNT_GATE_MOVES``
     - none
     - ``IRQ_GATE_LATE``
   * - moved GATE or discovery GATE late
     - dropped
     - ``COUNT_LATE_GATE_DROPS``
     - ``STAT_BURSTS_BAD``
     - ``IRQ_GATE_LATE``
   * - fixed GATE late
     - dropped
     - ``COUNT_FIXED_GATE_DROPS``
     - ``STAT_BURSTS_BAD``
     - ``IRQ_GATE_LATE``
   * - early or late burst
     - completed
     - none
     - ``STAT_BURSTS_BAD``
     - ``IRQ_EARLY_LATE``
   * - missing burst
     - completed
     - ``COUNT_MISSING_BURSTS``
     - ``STAT_BURSTS_BAD``
     - ``IRQ_MISSING_BURST``
   * - OFDMA member cancel for a slot given to a later member
     - refused
     - ``COUNT_STALE_CANCELS``
     - none
     - none
   * - rogue burst
     - flagged
     - ``COUNT_ROGUE_BURSTS``
     - none
     - ``IRQ_ROGUE_BURST``
   * - burst in a stale entry
     - counted
     - ``COUNT_STALE_BURSTS``
     - none
     - ``IRQ_STALE_BURST``
   * - enable refused, swap refused, too few pending grants
     - configuration error
     - none
     - none
     - ``IRQ_CONFIG_ERROR``
   * - expected list or GATE queue full
     - placement stalls
     - none
     - none
     - none

In the OFDMA build the per-LLID counters of the burst rows count each live
member of a frame for its own LLID, as the live members section describes,
and the global counters and causes count each frame once, and only when it
has a live member. A reservation frame counts for the member that pushed
its entry.

The watchdog, the ACK timeout and a nack are counted as deregistrations,
and a configuration error also sets ``STATUS.CONFIG_ERROR``. A late GATE
whose cancel the burst monitor refuses is neither moved nor counted,
because its entry has already completed. Ranging sends the ``STAT_ERRORS``
event of a drift alarm when it raises the alarm, and the parser counts
every good MPCPDU in ``STAT_RX_MPCPDUS``, so registration sends no per-LLID
counter event.

Reset
=====

The block has one clock domain, so a reset of that domain is a reset of the
whole block while the MAC, the PCS and software keep running. ``rst_ni`` is
asserted asynchronously and its release is synchronized by two flops in
``mo_reset_sync``, so the internal reset ends on the second rising edge of
``clk_i`` after ``rst_ni`` rises. The first cycle after reset is the cycle
after that edge.

Reset clears all control state. That includes the time base (``now``
restarts at 0 with the boundary origin there), every queue and pointer, the
LLID states, the active and epoch vectors, the backoff exponent, the excess
pool, the registers (to their reset values, with the scheduler stopped) and
the interrupt causes. RAM contents are not reset. Each RAM owner walks its table
once after reset, one entry a cycle, and accepts no work until the walk is
done.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - RAM
     - Walk after reset
   * - registration's LLID table
     - every LLID cleared
   * - RTT table
     - every entry zero
   * - DBA context
     - every LLID inactive, epoch 0
   * - service-level and LLID tables
     - both banks zero (class disabled, LLID disabled)
   * - counter RAM
     - every counter zero, and events that arrive during the walk are
       counted from zero
   * - burst monitor's cancel RAMs
     - cleared in free cycles of their ports, starting in the first cycle,
       while the list pointers keep pushes behind the clears
   * - expected lists, the GATE builder's timed queue and payload RAM,
       OFDMA frame records and member lists
     - not walked, because pointers reset and no entry is read before it is
       written

``STATUS.INIT_DONE`` rises when every walk is done, 256 cycles plus a few
after reset, and up to two cycles more for each counter event that the
statistics walk serves meanwhile. The scheduler stays stopped until software enables it.

No port accepts a transfer while the logic behind it is in reset.

* ``ds_in_ready_o`` and the AXI ready outputs are low while the internal
  reset is asserted. The AXI ready outputs are high from the first cycle
  after reset, and an access then is accepted and sees reset values. A
  table or counter access made before the walks are done stays busy until
  they are.
* Upstream beats during reset are ignored. After reset the parser waits for
  a start of frame, so a frame that was in progress is discarded.
* After reset the mux discards data beats from the MAC until a start of
  frame, so no headless frame reaches the PCS.
* ``ds_out_valid_o``, ``us_out_valid_o``, ``brx_reset_o`` and ``irq_o``
  are low in reset. A frame that was going out when reset was asserted ends
  without its last beat, and the PCS and MAC discard it.

After a reset every ONU has lost its registration, because its LLID is
``FREE`` at the OLT. The ONUs get no more grants, time out on their side and
register again through discovery.

Protocol models
===============

The registration protocol and the DBA pipeline were model-checked in Murphi
before their RTL was written (``make model``, outside CI). The protocol
models document gives each model's contents, its size, what it leaves out,
the measured runs and the counterexamples. No run finds an error in the
rules above, and every counterexample came from switching off one of the
rules below, which the models made us settle:

* ONUs keep a GATE timeout of their own, longer than the poll interval plus
  the GATE path and shorter than 127 discovery periods. Without it an ONU
  whose deregister REGISTER is lost stays registered for ever.
* An LLID is allocated at most once per discovery window, and one freed
  while a window is open returns to the pool when the window closes, so an
  (LLID, epoch) pair cannot come back while a stale ONU still holds it.
* No discovery window is requested while a REGISTER of the previous window
  is queued or unsent, and REGISTER frames leave in queue order.
* The DBA issues only on even cycles, with the read in the issue cycle and
  the write in an odd cycle. It checks the active and epoch flops again
  before it pushes a grant, and keeps one sweep operation in flight at a
  time.
* The issue operation and the sweep start only while the output credits
  exceed the operations in flight that may take one, and every context
  write marks or clears its LLID as waiting for a credit, so no request is
  left in a context that nothing visits.

Each counterexample is also a directed test in the ``registration`` or
``dba_cases`` unit test, as the protocol models document lists.
