Protocol models
===============

Two parts of the upstream control plane keep state that several units read
and change at once, so we check them with small Murphi models before their
RTL is written. The registration model follows the MPCP messages between the
OLT and two ONUs and checks who owns an LLID and its epoch. The DBA model
follows the context pipeline cycle by cycle and checks that no REPORT and no
grant goes astray while REPORTs, completions, deregistrations and the sweep
meet on one context word. Both are explicit-state models checked with rumur.

Running the models
------------------

``make model`` (or ``make -C model``) runs ``model/Makefile``, which
translates each model with rumur (Debian package ``rumur``), compiles the
verifier with ``cc -O2 -mcx16 ... -lpthread`` and runs it in
``build/model/``. It runs outside CI. A run fails when the verifier reports an error, when a cover
point is never reached, or when it does not finish within 300 s. The same
Makefile has a ``counterexamples`` target that switches each decision below
off again and passes only if the verifier then finds the expected error.

==============================  =============================================
Target                          Runs
==============================  =============================================
``registration``                ``registration.m`` as shipped (one LLID)
``registration_two_llids``      ``registration.m`` with two LLIDs
``dba_pipeline``                ``dba_pipeline.m`` as shipped (one LLID)
``dba_pipeline_two_llids``      ``dba_pipeline.m`` with two LLIDs
``counterexamples``             the nine variants in `Counterexamples`_
``alternatives``                ``registration.m`` with REGISTER deregister
                                matched on the LLID alone (decision 1)
==============================  =============================================

Idle fields are undefined in both models (an ONU in discovery has no LLID, a
free context has no tag), so states that differ only in dead values are one
state.

Registration model
------------------

The model contains the OLT's LLID table (state, epoch, ONU,
phase of the handshake), the request bit of each free LLID, one GATE descriptor
per LLID in the GATE builder, the REGISTER queue in front of the mux, the
discovery window, and two ONUs, each with a one-frame queue per direction on
the fiber. The ONUs are a scalarset, so the verifier treats them as
interchangeable. In the RTL every action reads the LLID's word in one cycle
and writes it back in the next, so actions on one LLID follow each other,
and each rule of the model is one such action.

A normal registration goes like this. The OLT opens a window with a
discovery GATE. ONU A answers with REGISTER_REQ, the OLT takes the lowest
free LLID (0), raises its epoch from 0 to 1, marks it REGISTERING and queues
REGISTER (accept, LLID 0, epoch 1). Once the mux has sent it, registration
asks for one grant, and the GATE for (0, 1) goes out. A answers in it with
REGISTER_ACK (0, 1), and the OLT makes LLID 0 ACTIVE. From then on the DBA
grants LLID 0 and A sends a REPORT in every grant. When the LLID is
deregistered the OLT frees it and raises the epoch to 2 in the same step,
and sets the LLID's request bit, which now stands for the REGISTER it owes.
A later action reads the LLID's word and queues REGISTER (deregister, LLID
0, epoch 2), and A takes it as meant for the epoch before, 1.

Everything else happens nondeterministically at any time: frame loss in
either direction, collision of two REGISTER_REQs in one window, the window
closing, an ONU restarting while it waits for REGISTER, the ONU GATE timeout,
and deregistration by software, watchdog, drift alarm or ACK timeout (one
transition in the model, since all four do the same thing). In the RTL a
software command first sets the LLID's request bit and is served by a
later action, which only delays a deregistration that the model can take
at any moment anyway, so the model keeps the request bit of free LLIDs
only. An ONU can also refuse in its ACK grant or ask to deregister in a
normal grant. A REGISTER_REQ in a window that finds the REGISTER queue full is
refused without a frame, and one that would allocate waits while any
REGISTER is owed, because the owed REGISTER still needs its LLID's word.

=====================  ======  ======  ======================================
Constant               1 LLID  2 LLID  Meaning
=====================  ======  ======  ======================================
``ONU_COUNT``          2       2       ONUs
``LLID_COUNT``         1       2       LLIDs
``EPOCH_MOD``          4       2       epoch modulus (8 bits in the RTL)
``DS_DEPTH``           1       1       downstream frames on the fiber per ONU
``US_DEPTH``           1       1       upstream frames on the fiber per ONU
``REGISTER_DEPTH``     2       2       REGISTER frames waiting for the mux (4
                                       in the RTL)
=====================  ======  ======  ======================================

The model runs in these two configurations, because two LLIDs with a 2-bit
epoch no longer finish inside the time limit (see the results). The
one-LLID run is the main one. It has the epoch wide enough for an LLID to
come back while an ONU still holds an older epoch, so it checks the epoch
wrap, ownership and the owed REGISTERs, but only one ONU can be registered
at a time. The two-LLID run has a 1-bit epoch, so every allocation hands out
the same epoch. It checks both ONUs registered side by side, the lowest free
LLID and owed REGISTERs of two LLIDs, but not an LLID reused while an ONU
holds an older epoch.

What it checks
~~~~~~~~~~~~~~

==============================================  ==========================
Property                                        Kind
==============================================  ==========================
At most one ONU acts on GATEs for one LLID      invariant
and epoch
An ONU that acts on a pair the OLT still        invariant
holds is the ONU the table names
An ACTIVE LLID's ONU, if it still holds the     invariant
pair, has acknowledged
No GATE on the fiber for a free LLID at its     invariant
current epoch
The mux never sends a GATE whose epoch is not   by construction, and the
current                                         invariant above
A frame that a state does not expect            assertion at every receive
Every ONU can always get back to registered     liveness
with the OLT agreeing
==============================================  ==========================

The unexpected frames are: REGISTER accept or refusal to an ONU that holds an
LLID, and at the OLT any REGISTER_ACK, REPORT or deregister REGISTER_REQ
that carries the current epoch but meets a state that cannot take it or
comes from an ONU the table does not name. None of them happens.

Epoch wrap
~~~~~~~~~~

An LLID's epoch rises once at allocation and once at deregistration, so it is
odd exactly while the LLID is allocated (the RTL can assert this), and a
pair (LLID, epoch) comes back after 2^(n-1) allocations of that LLID: two
in the main run, 128 with the RTL's 8 bits. Wrap is harmless only if, by the
time a pair comes back, no ONU still holds it and no frame carrying it is
still on the fiber. The model cannot measure time, so allocation waits while
the pair is still held or carried anywhere (``EPOCH_REUSE_WAITS``). Without
that wait the model finds two ONUs on one pair (counterexample 2).

The RTL has to make the wait true in time. Two things do it. An ONU that has
heard no GATE for its pair gives up after its GATE timeout. Registration
allocates a given LLID at most once per discovery window (see the decisions),
so the 128th allocation after a deregistration comes at least 127 discovery
periods later. The ONU GATE timeout, plus the longest frame latency, must
therefore stay below 127 discovery periods.

What it leaves out
~~~~~~~~~~~~~~~~~~

Times, RTTs, ranging values and the random delay are not modelled, and every
timer is a nondeterministic event. The backoff exponent, the pending-grant
count check, fixed grants and REGISTER_REQs landing on reserved bursts are
left out, as are more than one frame in flight per ONU and direction. The
DBA is reduced to "an ACTIVE LLID may be granted", with one GATE descriptor
per LLID. A GATE is put only on the fiber of the ONU the table names,
because the invariants already show that no other ONU would act on a current
GATE, and the copy it would filter out only adds states.

A software command is one more cause of "OLT deregisters LLID". In the RTL
it sets the LLID's request bit and a later action serves it, which only
delays a deregistration the model can take at any moment, so the model
keeps the request bit of free LLIDs only. A deregistering REGISTER is
queued in the same step as the deregistration when the queue has room and
no other REGISTER is owed, since nothing else can enter the queue in
between, and it stays owed otherwise. The one-LLID run's liveness property
asks that some ONU can always get back to registered, not each one, and
the cover "both ONUs registered" only counts in the two-LLID run.

DBA pipeline model
------------------

The context RAM has one port. An operation looks up its tables in the cycle
it issues, reads its LLID's context two cycles later, refills the buckets and
sizes the grant over the next stages, decides four cycles after the read and
writes back in the cycle after the decision. Operations issue only on even
cycles, so every read and every decision falls on an even cycle and every
write on an odd one:

=====  ======================  ======================
Cycle  Operation A (LLID 0)    Operation B (LLID 1)
=====  ======================  ======================
0      issue, look-up
2      read                    issue, look-up
3      data
4      refill                  read
5      refill                  data
6      decision                refill
7      write                   refill
8      split output            decision
9                              write
10                             split output
=====  ======================  ======================

The one-LLID configuration has exactly these stages. The two-LLID one reads
in the issue cycle and decides two cycles later, which keeps the even
decision and the odd write one cycle apart but shortens the refill (see the
constants below).

The selector picks by fixed priority (control, REPORT, completion, refund,
issue, sweep). The selected operation issues unless an operation on its LLID
would write after the new one reads, which is one issued two or four cycles
earlier. One issued six cycles earlier decides in the issue cycle and writes
in the cycle before the new read, so the new operation may issue beside it.
The issue operation is the exception and waits for every operation on its
LLID, because the decision of that operation may still change the mark the
issue operation was chosen by. A selected operation that cannot issue holds
the slot, so nothing of lower priority goes ahead of it.

Output credits are counted apart from the queue. A grant takes a credit at
its decision, and the credit comes back when the timeline takes the grant
or when the split output drops it. The issue operation and the sweep are
selected only while the credits exceed the operations in flight before
their decision that may take one. The sweep also waits while a poll is in
the path, which holds from the sweep's issue until its decision makes no
grant, the timeline takes the poll or the split output drops it. The issue
operation takes the first LLID marked as waiting, round robin from the one
after the last it served.

==================  =========================================================
Operation           Write-back
==================  =========================================================
Activate            active, given epoch, nothing in service or pending, tag 0
Deregister          inactive, new epoch, nothing in service or pending
REPORT              dropped if inactive or the epoch differs, held as the
                    pending request if a grant is in service (a newer one
                    replaces it), otherwise a grant if it asks for bytes, or
                    a waiting request if the output queue is full
Completion          if epoch and tag match a grant in service, takes it out
                    of service and serves a pending request at once, or
                    keeps it waiting if the output queue is full
Refund              nothing the model keeps, since buckets are left out
Issue               grants the waiting request of its LLID
Sweep               a poll grant if active, nothing in service, nothing
                    pending and the poll interval has passed
==================  =========================================================

Every write marks the LLID in the waiting vector if the context it writes
is active with a pending request and nothing in service, and clears the
mark otherwise. The issue operation clears the mark when it issues.

The decision and the write share one look-up of registration's active and
epoch flops, the decision in even cycles and the write in odd ones. A
REPORT is taken and a grant is decided only while registration still holds
the context's epoch. A grant sets ``in_service``, increments the tag and
takes its credit at the decision. The write looks at the flops again, and if
registration has retired the epoch in between it stores the word without
the grant, so the split output drops the grant in the next cycle and gives
its credit back. Otherwise the grant enters the output queue in that cycle.
A poll grant is tracked in service like a dynamic grant.

The environment around the DBA is modelled too. Registration activates and
deregisters LLID 0 at any moment and writes its epoch flops. The timeline
moves grants from the output queue into a two-entry expected-burst list, and
it may trim a dynamic grant as it places it, which sends a refund with the
grant's LLID and epoch to the DBA's one-entry refund input. The
GATE builder drops a GATE whose epoch is stale (its entry completes with the
old epoch), sends it, or moves it once when it is late (no completion, same
tag, re-placed at the tail) and drops it the second time (completion). The
burst monitor completes the head entry when its burst starts or is missing.
A burst start may bring a REPORT from the ONU, with or without bytes, which
reaches the DBA's REPORT input later or is lost on the way.

=======================  ======  ======  ==========================================
Constant                 1 LLID  2 LLID  Meaning
=======================  ======  ======  ==========================================
``LLID_COUNT``           1       2       LLIDs
``CHURN_COUNT``          1       1       LLIDs that registration deregisters and
                                         activates (the others stay registered)
``EPOCH_MOD``            4       2       epoch modulus
``TAG_MOD``              4       2       tag modulus (2 bits in the RTL)
``READ_AGE``             2       0       cycles from issue to read
``DECIDE_AGE``           6       2       cycles from issue to the decision
``WRITE_AGE``            7       3       cycles from issue to write
``CONTROL_DEPTH``        2       2       control FIFO
``OUTPUT_DEPTH``         1       1       output queue to the timeline (8 in
                                         the RTL)
``LIST_DEPTH``           2       2       expected-burst list
``COMPLETION_DEPTH``     2       2       completion FIFO
=======================  ======  ======  ==========================================

The one-LLID configuration is the main one. The second LLID is there only for
what one LLID cannot show, namely two operations in flight at once, their
claims on the output queue, the sweep pointer, and the single poll in the
path. The two-LLID run reads in the issue cycle, decides two cycles later
and has no refunds and no moved GATEs, to stay inside the time limit. With
moves it had explored 2.48 million states after 216 s without finishing.
So the look-up two cycles ahead of the read, the refill stages between read
and decision, their hazard rule, refunds and moves are checked with one
LLID only, and the claims of a third operation in flight are not checked.
The output queue has one entry, so that two LLIDs can fill it and
grants wait for a credit in the two-LLID run. With a 1-bit epoch the second
configuration reactivates an LLID only
after all work of its previous registration has drained. Stale work meeting
a new registration is left to the first configuration. The 1-bit tag loses
nothing, because the model shows that no two live grants of one LLID share
an epoch, so two tags are never compared against each other.

What it checks
~~~~~~~~~~~~~~

===================================================  ======================
Property                                             Kind
===================================================  ======================
At most one grant of an LLID's current epoch is      invariant
live (queued, placed, or completed but not yet
taken by the DBA)
The ONU holds at most one dynamic grant              invariant
A REPORT with bytes that the DBA has taken for the   invariant, and an
current epoch is held (input, pipeline or pending)   assertion where a
until it is served or replaced by a newer one        REPORT is dropped
A pending request exists only with a grant in        invariant
service or with its LLID marked as waiting
(otherwise the sweep and the issue operation would
both skip the LLID and strand it)
An LLID is marked only while its request waits       invariant
A REPORT or completion is never held back for        assertion at every
output room                                          clock
The issue operation and the sweep always find a      assertion
credit at their write
No request waits for a credit for ever               liveness
No grant enters the output queue for an epoch        assertion at the write
registration has retired
No context is written from a read older than         assertion
another write to it
At most one RAM access per cycle                     assertion
No output queue overflow, at most one poll in the    assertion
path
The output credits equal the queue's free entries    invariant
less the grants between decision and queue
A completion for the current epoch always finds      assertion
its grant in service with the same tag
The pipeline can always drain                        liveness
Every registered LLID can always get a grant placed  liveness
===================================================  ======================

What it leaves out
~~~~~~~~~~~~~~~~~~

Grant sizing, token buckets, the excess pool, service levels and fixed
grants are left out, and a REPORT is reduced to "asks for bytes" or "asks
for none". A REPORT-only grant of the minimum-grant rule behaves like any
other grant here, and a REPORT of a fixed LLID, which sizes nothing, is not
modelled. A refund only takes its slot. Time is
left out. The last grant time is replaced by a free choice, at each sweep
decision, of whether the poll interval has passed. The expected-burst list is a
FIFO with moves re-placed at its tail, and the GATE builder's queues and
priorities are not modelled.

The model lets the REPORT input and the burst monitor wait when the DBA's
inputs are full. The real upstream path and burst monitor cannot wait,
since bursts come at their own times. The model shows that nothing but the
slot and the same-LLID hazard holds a REPORT or a completion back, and the
``dba`` unit test shows the rate. With the timeline held for 8,000 cycles
and one REPORT every 16 cycles, no REPORT waits and no completion waits
more than 4 cycles. The restart pass of the sweep is not modelled, because
the model has no scheduler enable.

Results
-------

Both models were brought to the reworked pipelines of this version: the
registration model to the LLID table with its owed REGISTERs and the
REGISTER_REQ refused when the REGISTER queue is full, and the DBA model to
the RTL's stages, the look-up shared by decision and write, the credits
taken at the decision and the split output. Measured with rumur 2025.02.02
through ``make model`` on an 8-thread machine heavily loaded by other jobs
(load average 35 to 45), so the times vary with load. The state count
includes every state reached and the rule count includes the rules fired
again while the liveness properties are proved.

===================================  ==========  ==========  ============  ========
Run                                  State bits  States      Rules fired   Time
===================================  ==========  ==========  ============  ========
``registration``                     86          39,044      269,480       4 s
``registration_two_llids``           96          227,214     1,769,747     29 s
``dba_pipeline``                     228         954,792     3,763,732     177 s
``dba_pipeline_two_llids``           192         1,450,872   5,307,128     194 s
``registration_deregister_by_llid``  86          39,044      269,480       4 s
===================================  ==========  ==========  ============  ========

No run found an error, and every cover point below was reached. The whole
``make model`` took 8 min 17 s, each run inside its 300 s limit. Before the
split, the registration model with two LLIDs and a 2-bit epoch had explored
4.09 million states after 275 s without finishing, and with a one-entry
REGISTER queue 5.31 million after 412 s, so it was split into the two
configurations above. The DBA's one-LLID run grew from 532,410 to 954,792
states with the RTL's refill stages, the decision apart from the write and
the split output.

All ten counterexample runs found their error again on the reworked models.
The tenth switch, ``ISSUE_WAITS_FOR_DECISION``, is still checked by hand,
since it needs two LLIDs with the one-LLID timing (``LLID_COUNT`` 2,
``EPOCH_MOD`` 2, ``TAG_MOD`` 2 and ``READ_AGE`` 2). With it off the
verifier stops with "issue operation found nothing waiting" after 135,965
states (counterexample 10). The run without the ONU GATE timeout needs the
whole state space of the one-LLID configuration because it is a liveness
failure, and the window counterexample runs with two LLIDs.

=========================================  ======  ==================================
Counterexample run                         States  Error found
=========================================  ======  ==================================
``registration_no_onu_timeout``            35,312  every ONU can get back to
                                                   registered (liveness)
``registration_early_epoch_reuse``         5,143   OLT table agrees with the acting
                                                   ONU
``registration_window_before_register``    10,132  REGISTER accept while holding an
                                                   LLID
``dba_push_without_epoch_check``           93      grant issued for a stale epoch
``dba_issue_on_odd_cycles``                9       context RAM read and write in one
                                                   cycle
``dba_credit_ignores_in_flight``           2,160   low-priority operation found no
                                                   output credit
``dba_two_sweeps``                         581     second poll grant in the path
``dba_reuse_before_deregister``            2,705   second completion for one grant
``dba_waiting_not_marked``                 2,076   pending request only with a grant
                                                   in service or marked waiting
=========================================  ======  ==================================

The main runs gave no counterexample, so no unit test case was added for
them.

=====================================================  ==================
Cover point                                            Model
=====================================================  ==================
REGISTER_REQs collided                                 registration
REGISTER_REQ outside a window dropped                  registration
REGISTER refused, no free LLID                         registration
REGISTER accept ignored after restart                  registration
LLID reused while an ONU still holds an older epoch    registration, one LLID only
stale MPCPDU dropped                                   registration
GATE builder drops stale GATE                          registration
LLID deregistered by nack                              registration
LLID deregistered at the ONU's request                 registration
ONU deregistered by REGISTER                           registration
ONU holds an epoch the OLT has retired                 registration
both ONUs registered                                   registration, two LLIDs only
REGISTER_REQ refused with the REGISTER queue full      registration
deregistering REGISTER owed                            registration
REPORT held as pending                                 both DBA runs
pending request replaced by a newer REPORT             both DBA runs
completion serves pending request                      both DBA runs
zero-byte REPORT issues no grant                       both DBA runs
stale REPORT dropped                                   both DBA runs
stale completion dropped                               both DBA runs
REPORT dropped for an epoch registration has retired   both DBA runs
grant withdrawn at the split output                    both DBA runs
poll grant issued                                      both DBA runs
moved grant completes                                  one LLID only
issue stalled by a same-LLID hazard                    both DBA runs
issue next to the same LLID's decision                 one LLID only
refund in flight for the current epoch                 one LLID only
refund in flight with another operation on its LLID    one LLID only
grant waits for an output credit                       both DBA runs
waiting request replaced by a newer REPORT             both DBA runs
issue operation serves a waiting request               both DBA runs
REPORT issued with the output queue full               both DBA runs
two operations in flight                               two LLIDs only
=====================================================  ==================

In the one-LLID DBA run four cover points are counted as reached by
design: the first three on output credits, and two operations in flight.
One LLID never has two operations in flight, and it never finds the queue
full when it wants a grant, because the only other grant would have to be
its own grant in service. The points marked for one run only are counted
as reached by design in the other, in the same way.

Decisions
---------

The rules the models started from left these points open. We settled them
as follows, and each belongs in the specification. Where a decision names a
counterexample, switching it off in the model gives that counterexample.

Registration
~~~~~~~~~~~~

1. An ONU acts on REGISTER deregister when its MAC and LLID match its own,
   whatever the epoch, and the field carries the new epoch. This is the
   ``registration_deregister_by_llid`` run, which passes because REGISTER
   frames to one ONU leave in queue order (decision 9), so no later accept
   for the same LLID can overtake a deregister. The main run matches the
   retired epoch as well (the field's epoch minus one), which does not
   depend on that order, and passes too. The design follows the first form, and the interface document
   states it.
2. The REGISTER_ACK grant is an ordinary GATE for the LLID and epoch. The
   ONU knows it by its own state, since it is the first GATE after REGISTER.
3. An ONU that is refused, that nacks, or that sends a deregister
   REGISTER_REQ goes back to discovery at once. It does not wait for the
   OLT's REGISTER, which it will ignore.
4. A deregister REGISTER_REQ is sent in a grant of the LLID, carries LLID and
   epoch, and is taken outside discovery windows after the epoch check. Only
   a REGISTER_REQ that asks for registration is bound to a window.
5. An ONU takes REGISTER accept or refusal only while it has a REGISTER_REQ
   outstanding. After a restart it ignores one, and the OLT's LLID falls to
   the ACK timeout. A REGISTER accept or refusal to an ONU that holds an LLID
   is an error.
6. The ONU GATE timeout is needed (counterexample 1). It covers an ONU
   waiting for its REGISTER_ACK grant and a registered ONU. It must be
   longer than the longest gap between GATEs to an active LLID (the poll
   interval plus the GATE path) and than the delay from REGISTER to the ACK
   grant, and shorter than the epoch wrap time above.
7. Registration allocates a given LLID at most once per discovery window. An
   LLID freed while a window is open goes back to the pool when that window
   closes, to bound how fast an epoch can wrap (counterexample 2).
8. The discovery scheduler opens no window while a REGISTER is owed or
   waiting for the mux (counterexample 3).
9. REGISTER frames leave in queue order. A queued accept is not withdrawn
   when its LLID is deregistered, and the deregister REGISTER follows it.
   A deregistration does not wait for room in the REGISTER queue. It sets
   the LLID's request bit, and the REGISTER is queued from the LLID's word
   once there is room, so the word keeps the ONU's MAC until then and no
   allocation is made while a REGISTER is owed.

DBA pipeline
~~~~~~~~~~~~

10. The look-up is in the issue cycle, the read two cycles later, the
    decision four cycles after the read and the write one cycle after the
    decision. Operations issue only on even cycles, not merely two cycles
    apart (counterexample 5).
11. A new operation is held back by one on its LLID only if that one
    writes after the new read. The issue operation is held back by any
    operation on its LLID in flight (counterexample 10).
12. When the selected operation cannot issue, the slot is lost, and no
    lower-priority operation goes ahead of it.
13. No operation waits for output room before it issues. A REPORT or a
    completion that wants a grant takes an output credit at its decision,
    and without one it keeps the request as decision 21 describes. The
    issue operation and the sweep issue only while the credits exceed the
    operations in flight that may take one, so they always find a credit
    at their decision (counterexample 6).
14. The decision checks registration's active and epoch flops, and the
    write checks them again through the same look-up. If registration has
    retired the epoch by the write, the context is written as if no grant
    was issued and the split output drops the grant in the next cycle,
    which returns its credit. The Deregister that follows clears the rest
    (counterexample 4).
15. The sweep does not issue while a poll is in the path, from another
    sweep's issue until its decision makes no grant, the timeline takes
    its poll or the split output drops it. Its pointer moves on when it
    issues (counterexample 7).
16. A poll grant is in service with a tag like a dynamic grant, and is moved
    and dropped like one.
17. A pending request with no bytes is cleared at completion without a
    grant.
18. Activate starts the tag at 0. Older entries carry another epoch, so the
    tag's value there does not matter.
19. An entry cancelled because its GATE's epoch is stale still ends with a
    completion, which carries the old epoch and is dropped by the DBA.
20. An epoch is reused only after the DBA context has taken the Deregister
    of its previous use (counterexample 8). In the RTL this follows from
    decision 7, since the Deregister arrives within cycles.
21. A grant that finds no credit leaves its request in the context as the
    pending request with nothing in service, and its LLID is marked in a
    flop vector. Every write sets or clears the mark to match the context
    it writes (counterexample 9).
22. The issue operation ranks below refunds and above the sweep. It serves
    marked LLIDs round robin, clears the mark when it issues, and reads the
    context again, so a newer REPORT, a deregistration or a stop in between
    is respected. It still passes the epoch check of decision 14.
23. The sweep is held like the issue operation while no spare credit is
    left. With a one-entry queue this alone keeps a second sweep from
    issuing, so counterexample 7 runs with a two-entry queue.
24. Every restart of the scheduler, but not the first start after reset,
    begins a restart pass of ``NUM_LLIDS`` sweep visits that poll every
    idle active LLID whatever its poll interval. This is not modelled.

The model also shows that a completion whose epoch matches the context
always finds its grant in service with the same tag. The RTL still drops
such a completion, but a mismatch there is a design error and gets an
assertion.

Counterexamples
---------------

The verifier's traces are longer than needed. Each entry below gives what
the trace comes down to.

1. ONU GATE timeout removed (``registration_no_onu_timeout``, liveness).
   ONU A registers LLID 0 at epoch 1. Software deregisters the LLID, the OLT
   raises the epoch to 2 and sends REGISTER deregister for epoch 1, and the
   frame is lost. A still holds (0, 1). The GATE builder drops every GATE
   for epoch 1, A ignores discovery GATEs because it believes it is
   registered, and nothing else is addressed to it, so A never registers
   again.

2. Epoch reused at once (``registration_early_epoch_reuse``, ownership).
   A is given LLID 0 at epoch 1, software deregisters it (epoch 2), and the
   deregister REGISTER is lost, so A waits on (0, 1). B is given LLID 0 at
   epoch 3, is deregistered (epoch 0) and is given LLID 0 again at epoch 1.
   The table names B while A still acts on (0, 1).

3. Window opened over a queued REGISTER
   (``registration_window_before_register``, unexpected frame). A answers
   window 1 and is given LLID 0, but its REGISTER is still queued when
   window 2 opens. The discovery GATE passes it in the mux, A answers window
   2 too and is given LLID 1, and A receives two REGISTER accepts.

4. Grant pushed without the epoch check (``dba_push_without_epoch_check``,
   one LLID). LLID 0 is active at epoch 1 and idle. The sweep reads its
   context in cycle 4. Registration deregisters it after cycle 6 (epoch 2), and
   the Deregister waits behind the sweep for the hazard. The sweep writes in
   cycle 7 and pushes a poll grant for epoch 1.

5. Issue two cycles apart on any cycle (``dba_issue_on_odd_cycles``, two
   LLIDs). The sweep for LLID 1 reads in cycle 6 and writes in cycle 9.
   Nothing issues in cycle 8, and a REPORT for LLID 0 arrives in time for
   cycle 9. It is two cycles after the last issue, so it issues, and its
   read meets the sweep's write on the one RAM port.

6. Spare credit counted without operations in flight
   (``dba_credit_ignores_in_flight``, two LLIDs, one-entry output queue). A
   REPORT for LLID 0 issues while the queue is empty. Two cycles later the
   sweep for LLID 1 also sees the queue empty and issues. The REPORT takes
   the only credit at its decision, and the sweep finds none at its own.

7. Sweep issued while another sweep is in flight (``dba_two_sweeps``, two
   LLIDs, two-entry output queue). Both LLIDs are active and idle, and the
   sweep does not look at the poll in the path. The sweep issues for LLID 0
   in cycle 0 and for LLID 1 in cycle 2, both find the interval passed, and
   the second poll grant is decided while the first is still in the path.

8. Epoch reused while the DBA still holds it
   (``dba_reuse_before_deregister``, two LLIDs, found before the wait for
   reuse looked at the context epoch). With a 1-bit epoch, LLID 0
   is deregistered and activated again while a sweep operation on it is in
   flight. The sweep writes with the context still at the old epoch, which
   equals the new one, so the epoch check passes and a poll grant goes out.
   After Activate the poll's completion meets a context with nothing in
   service and the same epoch, a second completion for one grant.

9. Waiting LLID not marked (``dba_waiting_not_marked``, two LLIDs). A poll
   grant for LLID 1 fills the one-entry output queue. A REPORT for LLID 0
   finds no credit and is kept as its pending request with nothing in
   service, but the LLID is not marked. The issue operation never visits
   it, and the sweep skips it because it holds a request, so it gets no
   grant and sends no further REPORT.

10. Issue operation beside a decision (``ISSUE_WAITS_FOR_DECISION`` off,
    two LLIDs with the one-LLID timing, by hand). LLID 0 waits for a credit
    and is marked. Registration deregisters it, and the Deregister is one
    cycle from its write when the issue operation is selected for the mark.
    The Deregister's write clears the request and the mark, and the issue
    operation reads the context after it and finds nothing waiting.

Planned tests
~~~~~~~~~~~~~

Each counterexample is a directed case in a unit test. The three
registration cases run in the ``registration`` unit test. The DBA cases run
in ``dba_cases``, which drives the ports of ``mo_dba`` with a model of the
table look-up, together with two cases the model cannot give: counterexample
9 under a long hold of the output, and the restart pass of decision 24. The
``dba`` unit test covers the same ground in random traffic, with the
one-port RAM checked every cycle, a completion met by a deregistration 0 to
9 cycles later, one poll in the path and the output queue never
overflowing.

===================================  =====================================  =====================================  ================
Test                                 Stimulus                               Expected outcome                       Unit test
===================================  =====================================  =====================================  ================
``reg_lost_deregister_recovers``     Register one ONU, deregister it by     No GATE for the old epoch leaves the   ``registration``
                                     software command, and drop the         OLT. The ONU model's GATE timeout
                                     REGISTER deregister in the fiber       fires, it answers a later window and
                                     model.                                 its new LLID becomes ACTIVE.
``reg_epoch_reuse_spacing``          An ONU holds LLID 0 with its           LLID 0 is allocated at most once per   ``registration``
                                     deregister REGISTER lost. A second     window and is not reallocated in the
                                     ONU registers and nacks on LLID 0 in   window that freed it. The old pair
                                     every window, with software            recurs no sooner than 127 discovery
                                     deregistrations in mid-window, for     periods later, after the first ONU's
                                     130 windows.                           timeout. No two ONU models act on one
                                                                            LLID and epoch.
``reg_window_waits_for_register``    Hold the downstream (PCS ready low     The discovery GATE goes out only       ``registration``
                                     and a 9,600-byte frame) so that a      after the REGISTER. No ONU model
                                     REGISTER is still queued when the      receives a second accept.
                                     next window is due.
``dba_deregister_during_sweep``      Registration retires the epoch of an   No grant with the old epoch reaches    ``dba_cases``
                                     active LLID 0 to 9 cycles after the    the timeline once the new epoch is in
                                     look-up of its sweep visit or of its   the flops by the write. The context
                                     REPORT.                                is cleared by the Deregister, and the
                                                                            next activation is polled.
``dba_odd_cycle_issue``              A REPORT for one LLID arrives while    The REPORT issues on the parity of     ``dba_cases``
                                     the sweep visit of another is between  the visit, and the later grants and
                                     its read and its write.                pending requests of both LLIDs show
                                                                            both contexts whole.
``dba_output_credit``                Timeline stalled with 0 to 9 grants    The REPORT is taken and issued at      ``dba_cases``
                                     in the output queue. A sweep visit     once. Once the timeline takes grants
                                     for one LLID and a REPORT for another  again, every grant comes out exactly
                                     issue 0 to 3 cycles apart.             once and in order, and the queue
                                                                            never overflows.
``dba_single_poll_in_path``          Two active idle LLIDs next to each     One poll grant is in the path. No      ``dba_cases``
                                     other in sweep order come due          sweep visit falls between a poll's
                                     together, with the first poll held at  visit and the timeline taking that
                                     the output for 0 to 300 cycles.        poll.
``dba_back_to_back_reregistration``  Deregister and activate one LLID in    No completion of the old               ``dba_cases``
                                     consecutive cycles while a sweep or    registration's grant takes a grant of
                                     REPORT operation on it is in flight,   the new one out of service. The new
                                     then reuse the retired epoch value     registration is polled once.
                                     once the DBA has taken the
                                     Deregister.
``dba_output_held_full``             The timeline takes nothing for 5,000   No REPORT or completion waits more     ``dba_cases``
                                     cycles while REPORTs for 200 LLIDs     than 16 cycles at its input. Once
                                     arrive every 16 cycles and             grants flow again every LLID is
                                     completions keep coming.               granted its latest REPORT, so no
                                                                            waiting request is stranded
                                                                            (counterexample 9).
``dba_restart_polls``                Stop the scheduler while 16 of 48      No grant while stopped, and            ``dba_cases``
                                     active LLIDs hold grants, send         completions are still taken. After
                                     REPORTs while it is stopped, then      the restart every active idle LLID is
                                     start it again.                        polled within one sweep pass, and
                                                                            none is granted from a discarded
                                                                            REPORT.
===================================  =====================================  =====================================  ================
