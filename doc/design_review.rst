=============
Design review
=============

Before any design work the architecture plan was reviewed independently,
against the requirements alone. The review worked concrete cases through the
plan and reported only faults it could show. A second review of the plan
later added six cases, and cases found later by reading the design or its
synthesis, and by directed tests, follow from RD-1. The table keeps each
failing case, its severity, the fix now in the specification (or the reason
for none) and the test or run that covers it. A test marked planned is not
written yet. Which tests run and pass is stated in the README's results.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 35 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - At a swap the walker is in mid-period on the old calendar bank. The
       refresh copies the new calendar into that bank, and the walker's
       next entry lands behind the tail, overlapping placed bursts or
       losing fixed grants.
     - critical
     - The old bank is neither refreshed nor open to software until the
       release walker has started a period on the new bank. Both walkers
       use one bank for one period, and the change applies from the first
       period not yet scheduled. The placement walker takes the active bank
       at each period it starts and records the period of a change, the
       release walker takes the new bank at that period, and the release
       walker never starts a period before the placement walker. The
       placement walker stays within one period of the later of the tail
       and ``now + release_lead_tq``, or of the end of a request waiting
       on its frontier (RD-51), so the hand-over ends within two service
       cycles of the boundary plus the tail's distance beyond
       ``now + release_lead_tq``, counted with that request placed.
     - ``config_tables`` unit test for the tables side (old bank held and
       unrefreshed while the release walker reads it), ``timeline`` unit
       test (bank changes at boundaries while the walkers run, each checked
       against the recorded period, and the hand-over time on idle
       one-entry and empty calendars), ``calendar_swap_mid_period``,
       ``fixed_20km``
   * - DR-2
     - A GATE made late by a jumbo frame is moved. The cancelled entry
       completes and frees the grant, a pending REPORT is granted, and the
       moved entry completes again, so the ONU holds two grants and a count
       underflows.
     - critical
     - Every grant carries a tag that its entry keeps. A cancel caused by
       a move gives no completion, and the moved grant keeps its tag. A
       grant leaves service only at its own entry's completion.
     - ``jumbo_move``, the ``dba`` unit test (moves with a pending
       REPORT), the DBA pipeline model
   * - DR-3
     - Many idle LLIDs fall due in one sweep pass, and tens of poll GATEs
       queue ahead of a REPORT-driven GATE, which leaves hundreds of
       cycles late.
     - critical
     - Every arbiter serves REPORT-driven work first, then fixed grants,
       then polls, discovery and REGISTER_ACK grants. The sweep and
       discovery each have one request in the path at most, so at most
       nine frames are ahead. The internal path is budgeted at 86 cycles.
     - ``fast_grant_idle``, ``fast_grant_256``
   * - DR-4
     - With whole-TQ timestamps an ONU's RTT reads as n or n+1 TQ. Gaps
       vary by 1.7 TQ, fixed grants land over 1 TQ off, the receiver strobe
       is up to 4 cycles off, and no whole-TQ drift threshold both catches
       40 ns and ignores quantization.
     - critical
     - MPCPDUs start on TQ edges at both ends, and stamps, RTTs, the tail
       and arrivals are kept in cycles. ONU starts are rounded up to a TQ
       (to nearest for reservations). The drift threshold is in cycles,
       default 10.
     - ``fast_grant_idle`` and ``registration_20km`` (sub-TQ distances,
       receiver strobe to the cycle), ``drift_alarm``
   * - DR-5
     - A discovery window for 0 to 20 km needs over 12,500 TQ, longer
       than every gap of a 125 us calendar. Every window would be skipped
       and no ONU could register while a fixed LLID exists.
     - critical
     - A discovery window spans reservations, which keep their slots. The
       burst monitor keeps reservations on their own list and matches
       in-window bursts to that list's head first. A REGISTER_REQ that
       lands on a reserved burst is a collision and counts a damaged fixed
       burst, whether it shows as a bad frame or as an overlapping start.
       The timeline places a window without looking at the blocks, and the
       next dynamic request passes a block that straddles the window's
       close.
     - ``burst_monitor`` unit test (windows with reservations inside, bad
       frames and overlaps on reserved bursts), ``timeline`` unit test
       (windows over reservations, no dynamic burst inside a window),
       ``discovery_fixed_collision``
   * - DR-6
     - Timed GATEs released by ONU start time leave queue order. A near
       ONU's GATE ahead of a far ONU's is released later than the far one
       needs, and the far ONU misses its slot every period.
     - critical
     - A fixed GATE is released at ``A - release_lead_tq``, keyed on the
       arrival time, so the queue stays in order. The release lead has a
       minimum that the enable check enforces. The release walker steps
       through reservations by A*, and the timeline's pipeline keeps that
       order to the builder. The timed queue holds one GATE per calendar
       entry.
     - ``gate_builder`` unit test (``test_near_far``, ``test_timed_depth``),
       ``timeline`` unit test (releases in arrival order with RTTs from 0
       to 20 km), ``fixed_near_far``
   * - DR-7
     - With 20 evenly spread fixed entries every gap is under 391 TQ, and
       a full window of 480 TQ or more fits none. Placement passes one
       reservation after another and stops serving every dynamic LLID.
     - critical
     - A request is trimmed to the room before the next block, lowest
       priority queues first, with a refund. Reservations too close for a
       minimum grant are merged into one block, so a placement passes at
       most one. A calendar with overlapping entries or no gap for a
       minimum grant is refused at swap. A moved dynamic grant is trimmed
       like a new one, because it could otherwise pass blocks forever.
     - ``timeline`` unit test (grants longer than every gap trimmed and
       served, one pass at most), ``trim_and_refund``
   * - DR-8
     - A fixed reservation at 20 km is released over 13,000 TQ before its
       arrival, more than a 125 us period, so an ONU that declared one
       pending grant could never receive its next one in time.
     - major
     - Only a non-fixed LLID's one dynamic or poll grant is tracked in
       service. Fixed grants are bounded by the release lead, and
       registration checks the declared pending grants against the LLID's
       calendar entries times ``ceil(release_lead_tq / period)`` plus one.
     - ``registration`` unit test (``test_pending_grants`` and random
       traffic), ``fixed_20km``
   * - DR-9
     - The OLT deregisters an LLID while its GATEs are out, the ONU sends
       in them before it hears of it, and the unmatched bursts raise rogue
       alarms.
     - major
     - An entry keeps its window whatever the epoch. A burst in a stale
       entry is counted as stale, not rogue, and gives no completion and
       no missing alarm. This holds on both expected lists.
     - ``burst_monitor`` unit test (stale entries of every kind),
       ``deregistration_outstanding`` (failing, see the README)
   * - R2-1
     - With 255 saturated LLIDs the tail runs about 2 ms ahead, but the
       walker looks only two periods ahead. Grants beyond it take the
       fixed slots, or REPORTs wait over 1 ms for a GATE.
     - critical
     - The placement walker always presents the next block not yet
       released or passed, however far ahead. A separate release walker
       releases each reservation at its release time, so the timed queue
       and the reservation list hold only what lies within the release
       lead, and the swap check keeps that within the list.
     - ``timeline`` unit test (tail many periods ahead of ``now``),
       ``fixed_grants_loaded``
   * - R2-2
     - A 10 Mb/s assured LLID with an empty bucket is granted 312 bytes per
       REPORT, too little for a frame, spends them, and never sends data.
     - major
     - Until the tokens cover ``min(request, min_grant_bytes)`` the DBA
       issues a REPORT-only grant and deducts nothing. Depths and windows
       below the minimum grant are refused at swap.
     - ``dba_minimum_grant`` in ``dba_cases``, the ``dba`` unit test in
       random traffic, ``low_rate_tokens`` at the top
   * - R2-3
     - Two REPORTs in one burst. The second releases the next grant before
       it is used, and grants double every round.
     - critical
     - A REPORT never releases a grant. A grant leaves service only at its
       own entry's completion, which the monitor sends at burst start, and
       a REPORT during service becomes the pending request.
     - ``two_reports_one_burst``, the ``dba`` unit test
   * - R2-4
     - In the OFDMA build two grants share one burst. Per-grant entries
       report one as missing, and a move cancels the whole frame's entry,
       so the other member's burst looks rogue.
     - critical
     - One expected entry per frame with a member list in the allocator.
       Members complete and cancel one by one, a member cancel goes to the
       allocator and never to the monitor, and a moved grant goes back
       through the allocator to a later frame with its tag.
     - ``ofdma_allocator`` (unit), ``ofdma_shared_frame_move``
   * - R2-5
     - At the plan's minimum release lead a 9,600-byte frame started just
       before a fixed GATE's release makes it late, and it is dropped.
     - critical
     - The minimum adds the PCS latency and gap, TQ alignment, the RTT's
       phase, nine control frames ahead, the timeline and builder latency
       and the GATE lead. Enabling the scheduler with less is refused.
     - ``enable_refused`` (one TQ below the minimum),
       ``jumbo_fixed_release``
   * - R2-6
     - A second swap while the walker still reads the old calendar bank
       makes the never-refreshed old calendar active again, silently.
     - major
     - A swap stays pending until the release walker runs on the active
       calendar bank and every shadow bank is refreshed. A swap command
       while one is pending is merged.
     - ``config_tables`` unit test for the tables side (swap pending
       through the hand-over, and commands during the hand-over and during
       the refresh merged, so one swap each). ``second_swap_calendar`` for
       the walkers
   * - RD-1
     - A late GATE's cancel reaches its burst-monitor entry after the entry
       has its result, because the late head waited for the move register
       or a stray burst matched the entry early. The cancel is lost, the
       grant is moved anyway, and its tag completes twice (missing and
       missing, or early and missing).
     - critical
     - The monitor decides each cancel against its entry in the same update
       that records a match or an expiry, and refuses a cancel that finds a
       result or comes in that cycle. The builder holds the move until the
       answer and drops it after a refusal, so every grant completes once.
     - ``burst_monitor`` unit test (race cases), ``gate_builder`` unit test
       (``test_move_answer``)
   * - RD-2
     - The timeline's output holds a poll for the full small queue when a
       late dynamic head takes the move register. The timeline can take the
       move only after a push, which needs room in the small queue, and the
       late poll at that queue's head waits for the register. The builder
       deadlocks.
     - critical
     - A move waiting for the monitor's answer holds the timeline input.
       A held late poll takes the move queue's entry kept for it, and is
       dropped only when the queue is full and stuck (RD-48, RD-52,
       RD-53).
     - ``gate_builder`` unit test (``test_stall_loop``)
   * - RD-3
     - In the OFDMA build a reservation group is one frame. A per-member
       entry reports every member but one as missing, a late member's drop
       cancel removes the entry the other members still send in, and a
       dynamic frame placed at the tail lands on a reservation that the
       release walker has not reached.
     - critical
     - One ``GRANT_FIXED`` entry per reservation frame, pushed by its first
       sending member. The monitor refuses every cancel of a reservation
       frame's entry and judges the entry like a frame (never stale, no
       per-LLID event). Dynamic frames are held against the placement
       walker's blocks like requests that cannot be trimmed.
     - ``timeline_ofdma`` and ``burst_monitor_ofdma`` unit tests
   * - RD-4
     - The DBA's sweep step runs from the register file through a clamp, a
       decrement and a 16-bit compare into the issue decision and the table
       look-up port. Before placement the path keeps 690 ps of slack at the
       slow corner, below the quarter period (800 ps) every path must keep.
     - major
     - The sweep compares its count plus one with the step as the registers
       give it, and the sweep's same-LLID stall is worked out apart from the
       other requests and picked last.
     - ``make -C syn synth TOP=mo_dba`` (slack at both corners), ``dba``
       and ``dba_cases`` unit tests (sweep spacing against the step)
   * - RD-5
     - With the scheduler stopped, a request already in the timeline is
       placed at the tail without looking at the reservations. A release
       still on its path settles after it, so the request lands on the
       released reservation.
     - critical
     - While stopped, the placement stage waits until no release is on its
       way, and the walkers start again only once the release path and the
       output stage are empty, against the tail as it stands then.
     - ``timeline`` unit test (stop with a release in flight)
   * - RD-6
     - A request waiting on the frontier makes the placement walker read on
       and start periods more than one period beyond the later of the tail
       and ``now + release_lead_tq`` (38,453 cycles with a period of 29,631
       in the ``timeline`` unit test), so a swap takes up to a period longer
       to hand over than the specification states.
     - major
     - The walker reads a whole period and closes its last block at the
       period's end, but starts the next period only once the later of the
       tail and ``now + release_lead_tq`` has reached the current one, or
       as far as a request waiting on the frontier needs (RD-51). The
       hand-over bound is stated in the specification, and the unit test
       no longer allows a third period beyond the tail the waiting requests
       leave.
     - ``timeline`` unit test (walker bound at a swap, and the hand-over
       checks of the bank-change runs)
   * - RD-7
     - After a discovery window the placement walker reads up to 32
       reservations one a cycle, so a REPORT behind the window waits longer
       than the 20 cycles the cycle budget allows.
     - major
     - Periods behind the tail are skipped four at a time, the
       reservations behind the tail are passed over in one jump, and a
       block read in full before is read from its first reservation to its
       last. The same case showed the release walker's five-bit index
       wrapping on a full bank of 32 entries, so that it released the
       period's entries again. The index now counts to 32. The block ends
       now come with the bank (RD-45).
     - ``timeline`` unit test (window over a full calendar)
   * - RD-8
     - The timeline's horizon register resets to zero, so a scheduler
       enable already high in the first cycle after reset starts the
       walkers at the last boundary, and reservations due before
       ``now + release_lead_tq`` are released late or land under placed
       bursts.
     - major
     - The horizon carries a valid bit, and the walker start waits for it.
     - ``timeline`` unit test (enable high after reset)
   * - RD-9
     - A trim whose receivers stay not ready holds the output stage, and a
       release behind it, for up to 16 cycles plus the trim, beyond what
       the release lead allows the timeline.
     - major
     - A release waiting behind a trim ends the trim's wait for its
       receivers at once. The release-to-push bound (24 cycles) is in the
       specification and the wait at the output stage is asserted.
     - ``timeline`` unit test (release behind a trim)
   * - RD-20
     - A fixed burst in an entry of an older epoch (its LLID deregistered
       after the GATE left) is damaged by a bad frame in a discovery window
       or by an overlapping start. The monitor pulses ``damaged_fixed_o``
       although the entry is stale at retirement and gives no other event.
     - minor
     - The monitor keeps the LLID and epoch of the entry that the running
       fixed burst matched and looks the epoch up in the cycle of the
       damage. Damage to a burst in an entry of an older epoch raises no
       pulse.
     - ``burst_monitor`` unit test (overlaps of stale fixed entries, and bad
       frames of stale fixed entries in windows)
   * - RD-21
     - OFDMA: a dynamic frame whose members were all cancelled keeps its
       entry and is counted missing. A reservation frame whose only sending
       member was deregistered after its GATE left is never stale, so it is
       counted missing and raises the damaged-fixed pulse.
     - major
     - A frame with no live member raises no event, and its start counts
       as a stale burst. The allocator judges a dynamic frame's members
       when its completion walk reads them and sends the monitor a verdict,
       which carries the frame's events. A reservation frame's entry is
       judged by the member that pushed it, like a TDMA fixed entry. The
       group's other members are not known to the monitor, so a group
       whose first sending member was deregistered while others still send
       raises no event (open).
     - ``burst_monitor_ofdma`` unit test (frames with no live member, stale
       reservation frames), ``ofdma_allocator`` unit test (verdicts)
   * - RD-22
     - OFDMA: a member slot is used again once its frame completes. A
       cancel that the builder sends after the frame's arrival, for a GATE
       held past its latest egress, cancels or drops the later member now
       in the slot.
     - major
     - Member GATEs and their cancels carry the slot's generation, the four
       ring pointer bits above the slot. A cancel whose generation differs
       from the slot's is refused and counted in ``COUNT_STALE_CANCELS``.
     - ``ofdma_allocator`` unit test (drop cancel after the slot went to a
       later member), ``gate_builder`` unit test (generation returned in the
       cancel)
   * - RD-23
     - OFDMA: members of frames update no per-LLID burst counters, so
       ``STAT_BURSTS_OK`` and ``STAT_BURSTS_BAD`` stay at zero for every
       LLID that sends only in frames.
     - major
     - Each live member of a dynamic frame counts the frame's result for
       its own LLID, and each dropped member counts a bad burst, from the
       allocator's completion walk through a statistics source of its own
       that waits for room. A reservation frame counts for the member that
       pushed its entry.
     - ``ofdma_allocator`` unit test (member results against the model),
       ``burst_monitor_ofdma`` unit test (reservation frame events)
   * - RD-30
     - A REGISTER_REQ is picked as soon as the REGISTER slots are full,
       even while the range queue is full, and refused at its decision. A
       slot the builder frees while the range queue drains comes too late,
       so an ONU that could be served waits for a later window. The
       watchdog walk's bound under load was given as one figure without
       the way it was worked out.
     - minor
     - A REGISTER_REQ that can take an LLID waits for range room as a
       REPORT does, and its slot is counted at the decision, so a slot
       freed by the pick cycle serves it. The specification defines when a
       slot is in time and works out the walk's bound in cycles (1,026
       idle and 1,174 under a REPORT flood at 256 LLIDs).
     - ``registration`` unit test (``reg_slot_frees_before_pick`` and
       ``reg_watchdog_under_flood``)
   * - RD-40
     - In the OFDMA build a reservation frame arrives at A* rounded up to a
       TQ edge, and its members arrive within 2 cycles of that edge. An A*
       at cycle phase 1 and a member whose RTT has phase 2 start 6 cycles
       after A*, beyond the 1 TQ of use case 3.
     - major
     - The frame keeps A* with its cycle phase as its arrival and each
       member's start is ``round_nearest(A* - RTT)``, as for a TDMA fixed
       grant, so every member starts within 2 cycles of A*. The walker's
       reservation extent is the frame length, and the tail after a
       release is ``A* + 5 x (L + guard) + 2`` cycles. Two frames at the
       swap check's smallest spacing are at least ``5 x guard_tq + 1``
       cycles apart at the receiver, which the specification works out.
     - ``ofdma_fixed_frames`` (every phase of A*, the 1 TQ bound at every
       frame), ``ofdma_reservation_spacing`` (receiver gap at every pair of
       neighbouring frames), ``timeline_ofdma`` unit test, assertion
       ``start_within_two_a`` of the release path
   * - RD-41
     - In the OFDMA build the swap check counts a gap of ``2L + 2 x guard +
       2`` TQ as holding a minimum grant, but the placement walker merges
       such a gap into one block and a dynamic frame needs 1 TQ and 4
       cycles more. A calendar that passes can hold dynamic frames,
       REGISTER_ACK grants included, back for ever.
     - critical
     - The check's minimum grant in the OFDMA build is a dynamic frame, one
       frame plus 1 TQ, so it asks ``2L + 2 x guard + 3`` TQ, and the
       walker's reservation extent no longer adds a TQ, so it leaves every
       such gap open.
     - ``config_tables`` unit test (OFDMA cases at the limit),
       ``ofdma_reservation_spacing``
   * - RD-42
     - An OFDMA discovery GATE leaves only the processing margin before
       its window. An unregistered ONU whose processing takes up to
       ``eq_margin_tq`` longer starts late in its random range, and its
       REGISTER_REQ can run past the window's close.
     - major
     - The discovery GATE's latest egress takes ``eq_margin_tq`` off as a
       member's does, and the window's lead grows by the same amount.
     - every OFDMA top-level test (model check of each discovery GATE),
       ``timeline_ofdma`` unit test
   * - RD-43
     - In the OFDMA build a reservation frame is judged, and counted per
       LLID, only by the member that pushed its entry. The group's other
       members count in no per-LLID counter, and a frame whose first
       sending member was deregistered after its GATE left while the others
       still send is taken as stale, so a missing frame raises no
       missing-burst or damaged-fixed event.
     - major
     - Every member that sends enters a reservation ring in the allocator
       with its frame's entry. The monitor completes each reservation entry
       to the allocator, which walks the frame's members, counts every live
       member's result for its own LLID and sends the monitor a verdict,
       from which the monitor raises the frame's events and damaged-fixed
       pulse.
     - ``ofdma_reservation_group_deregistered``,
       ``ofdma_reservation_deregistered`` (per-LLID counters now checked),
       ``burst_monitor_ofdma`` and ``ofdma_allocator`` unit tests, assertion
       ``reserved_member_found_a`` of the member list
   * - RD-44
     - In the TDMA build the swap check counts a gap of ``L1 + Lmin + 2 x
       guard + 2`` TQ between scheduled arrivals as holding a minimum grant,
       but the placement walker merged a gap up to 4 cycles longer into one
       block. A calendar whose only gap is at the check's minimum passes,
       and every REPORT-driven request then passes block after block and is
       never placed while the calendar is active.
     - critical
     - The gap rule is defined once (``min_grant_gap_tq`` in ``mo_pkg``).
       The swap check counts gaps by it in both builds, across the period's
       end included, and the walker merges a reservation into the block
       before it only when its A* is less than that far after the last one's
       A* plus its burst. A gap at the minimum leaves 2 cycles to spare.
     - ``timeline_directed`` (case ``gap``: a grant in the gap in every
       period), ``calendar_gap_at_minimum``, ``config_tables`` unit test
       (a gap at the minimum and 1 TQ or 1/256 TQ below it, block starts of
       each accepted calendar)
   * - RD-45
     - After a start or a swap the placement walker knew no block end of
       the bank until it had read a block of it in full. A discovery window
       placed then makes the walker take the bank behind the window, and it
       reads the block under the tail one reservation a cycle, so a REPORT
       behind the window waits up to 31 cycles beyond the 20 the cycle
       budget allows (56 cycles against 38 in the unit test).
     - major
     - The calendar check marks the entries that begin a block, by the
       walker's gap rule. The tables keep these block starts with each bank
       (taken when the swap check or the enable's check passes, copied by
       the refresh) and give them to the timeline, and the walker turns
       them into block ends whenever it takes a bank. A wrong block end can
       only lengthen a block, so the placement stays clear of every
       reservation whatever the block starts say.
     - ``timeline_directed`` (case ``window_swap``, 22 cycles against 38),
       ``discovery_after_swap`` (which passes on the earlier RTL as well,
       as no REPORT met the window there), ``config_tables`` unit test
       (block starts of the new active bank), ``timeline_overlap_calendar``
       with the block starts left free
   * - RD-46
     - A reservation at phase 0 of the walkers' first period. The placement
       walker showed the start period's boundary as its first frontier, and
       the search let the walkers start at a boundary just after the tail,
       while the reservation's fixed burst can arrive 2 cycles before the
       boundary. A grant placed against that frontier, or the burst before
       the tail, could end up to 2 cycles short of the guard time before
       the fixed burst (``reservation_seen_a`` of the walker proof failed
       at step 5).
     - major
     - The first frontier lies 2 cycles before the start period's
       boundary, like the frontier at the end of a period, and the walkers
       start only at a boundary at least 2 cycles after the tail. The walker
       proof no longer assumes that no entry has phase 0.
     - ``timeline_directed`` (case ``phase0``: a grant whose burst and guard
       end at the first boundary is trimmed or passed, and a tail 1 cycle
       before a boundary moves the start one period on), ``timeline_walkers``
   * - RD-47
     - Spacing across a bank swap. The swap checks looked at one bank at a
       time, so the new bank's first reservation could lie closer to the
       old bank's last one, one period earlier, than the spacing rule, and
       their fixed bursts closer than the guard time
       (``release_order_a`` of the walker proof failed at step 7).
     - major
     - The swap check takes the active bank's last reservation through
       its length multiply ahead of the shadow bank's entries and refuses
       the swap if the shadow bank's first reservation, one period later,
       is closer to it than its burst length plus the guard time plus 1 TQ.
       A refused swap is reported like any other. The walker proof assumes
       the rule only at a swap, between the new active bank and the old.
     - ``config_tables`` unit test (a first reservation at the spacing from
       the active bank's last one and 1 TQ closer, in both builds),
       ``timeline_walkers``
   * - RD-48
     - Move register against a blocked timeline. After a long PCS stall a
       late dynamic head takes the move register while no queue is
       blocked, and the timeline's output stage, with its input, multiply
       and placement stages full, then holds a poll for the full small
       queue. The small queue's late poll waits for the register, the move
       for the timeline's input and the timeline for room in the small
       queue, so no dynamic, poll, REGISTER_ACK or discovery GATE is sent
       again, even after the scheduler is stopped and started.
     - critical
     - A late head that must move is dropped and counted in
       ``late_gate_drop`` when its own queue is blocked and its move cannot
       go out while it stays (see RD-52 and RD-53 for when that is). The
       specification argues why every wait then ends, and
       ``late_blocked_head_leaves_a`` bounds how long a late head of a
       blocked queue stays in it.
     - ``gate_builder`` unit test (the move register loop)
   * - RD-49
     - GATE moved behind a data frame. A GATE that turns late as a
       9,600-byte frame ends is moved, and until the moved GATE is back in
       a builder queue no control frame is offered, so the mux starts the
       next data frame and the GATE waits for it too (2,754 cycles from
       the REPORT in TDMA and 2,809 in OFDMA, against 648). A GATE found
       late after a refused start fares the same.
     - major
     - The builder raises ``ctl_coming`` from the move until the cycle
       after the moved GATE is pushed back, for 255 cycles after the last
       move at most, and the mux starts no data frame while it is high.
     - ``ds_mux`` unit test (moves behind a jumbo frame), ``gate_builder``
       unit test (the return hold, a lost move and a refused cancel)
   * - RD-50
     - A swap checked while the scheduler is stopped waits for its
       boundary, and the burst overheads (or in the OFDMA build the frame
       length) then grow. The swap was not checked again, and the enable's
       check walks only the active banks, so an enable before the boundary
       passed with an empty active calendar. Two reservations at phases
       1,000 and 1,041 with bursts of 32 TQ became active with bursts of
       132 TQ and overlapped at the receiver in every period, and the walker
       took block starts found with the old settings.
     - critical
     - The swap checks stay on from the command to the boundary, so a
       change of any limit they read, the reservation-count rule and
       ``release_periods`` of an enable included, walks the shadow banks
       again. The banks flip only at a boundary in which the walk has
       passed with the limits of that cycle, so a boundary during a new walk
       is let pass. A swap that fails the new walk is refused like any
       other, with ``STATUS.SWAP_PENDING`` cleared and a configuration
       error.
     - ``config_tables`` unit test (laser on from 8 to 108 TQ while
       waiting, frames from 64 to 128 symbols in the OFDMA build, the
       reservation count at the enable, a boundary during the new walk and
       the block starts it brings)
   * - RD-51
     - A request placed from ``now + RTT + lead`` whose burst and guard are
       longer than about ``2 x period + release_lead_tq - RTT -
       proc_margin_tq - gate_lead_tq`` is never placed, and nothing behind
       it is. The placement walker started a period only once the tail or
       ``now + release_lead_tq`` had reached the one before, so its
       frontier moved on with ``now`` as the request's earliest arrival
       did. At 1 TQ a byte with a period of 4,096 TQ and an empty calendar
       a grant of 21,280 bytes (21,388 TQ) got no GATE, and in the OFDMA
       build a frame of 255 symbols of 64 TQ was never placed with a
       period of 4,096 TQ or 7,812.5 TQ.
     - critical
     - The placement stage gives the walker the end the waiting request
       needs, and the walker starts the next period early while the
       frontier after it lies before that end, one period every 2 cycles.
       No period starts 2^19 TQ or more beyond the later of the tail and
       ``now + release_lead_tq`` (``period_bound_a``), a limit no request
       reaches (``need_near_a``). The hand-over bound counts the tail with
       the waiting request placed, and the walker proof takes the
       request's end as a free input.
     - ``timeline_directed`` (case ``long``: 21,280 bytes with a period of
       4,096 TQ, a saturated burst with the 125 us period, a grant at a
       tail ahead of now and a swap to an empty bank while it waits, each
       with six grants behind it), ``timeline_ofdma`` (a frame of 16,320 TQ with periods of
       4,096 TQ and 7,812.5 TQ, six frames behind it), ``timeline_walkers``
   * - RD-52
     - Late poll dropped a cycle before its move could go out. The fix of
       RD-48 dropped a held head whenever the mover did not take the move
       in the register in that one cycle. While a 9,600-byte frame kept
       the small queue full of late polls, the timeline's input was busy
       for one cycle when the first poll's move reached it, and the next
       late poll was dropped although the timeline took the move a cycle
       later with the small queue still full. An LLID whose first poll
       after activation was dropped that way was not polled again for a
       whole poll interval.
     - major
     - A held head is dropped only after the oldest move has been stuck
       for the 32-cycle drop wait, which starts again whenever a blocked
       queue pops, and only while the move queue is full (RD-53).
       ``drop_wait_long_enough_a`` checks that no mover takes a move after
       the drop wait is over.
     - ``jumbo_late_polls``, ``gate_builder`` unit test (a stuck move
       that frees within the drop wait, one that does not)
   * - RD-53
     - Late GATE held back by another blocked queue. A late head that must
       move waited while any other queue was blocked. While a 9,600-byte
       frame kept the small queue full of polls that were not late, a
       REPORT-driven GATE that the frame made late waited with the move
       register idle until the frame ended. For a near ONU the receiver
       reset fired for a burst whose GATE was never sent, the late window
       passed, the cancel was refused, and the grant was lost as a missing
       burst. In the OFDMA build a held head waited the same way for
       another blocked queue's head.
     - critical
     - A late head that must move is moved as soon as no cancel is out and
       the move queue is empty, whatever the other queues do, so its entry
       is cancelled within a few cycles. Moves whose cancel was taken wait
       for the mover in a queue of two entries, and the second entry is
       kept for a held head, whose move lets the mover go on. A second late
       head of a queue that is not blocked still waits for the first move,
       which the specification lists as a limit.
     - ``jumbo_late_polls_near``, ``jumbo_late_polls``, ``gate_builder``
       unit test
