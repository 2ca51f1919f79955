=========
Registers
=========

Software reaches the block through one AXI4-Lite slave with 12-bit byte
addresses and 32-bit data. The slave takes one read and one write at a time,
and a write's address and data may arrive in either order. Each access is
applied to the register file one cycle after its last handshake, so a read
and a write accepted in the same cycle meet the registers in one state. The
read returns the value before the write. Address bits 1:0 are ignored, and
byte strobes are honoured byte by byte. An unmapped address gets SLVERR, a
write to it has no effect and a read returns zero. Every other access gets
OKAY, including writes to read-only bits, which are ignored.

The C header ``sw/mo_regs.h`` gives every address, field position, reset
value and enumeration below, and a unit test checks it against the RTL
packages and the register file.

Access types
============

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RW
     - read and write. Bits outside the fields read zero.
   * - RO
     - read only. Writes are ignored.
   * - WO
     - command. A write with a field bit set starts the command, and the
       register reads zero.
   * - W1C
     - a bit is set by its event and cleared by writing a one to it.

Register map
============

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 13 48

   * - Address
     - Name
     - Type
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4F4C54
     - block identifier, "MOLT" in ASCII
   * - 0x004
     - ``INFO``
     - RO
     - 0x00000100
     - build parameters (the reset value is that of the default TDMA build)
   * - 0x008
     - ``CTRL``
     - RW
     - 0x00000000
     - scheduler and discovery enables
   * - 0x00C
     - ``COMMAND``
     - WO
     - 0x00000000
     - time load and table swap
   * - 0x010
     - ``STATUS``
     - RO
     - 0x00000000
     - walks done, swap pending, scheduler running, configuration error
   * - 0x014
     - ``TIME_LOAD``
     - RW
     - 0x00000000
     - TQ value for a time load
   * - 0x018
     - ``TIME_NOW``
     - RO
     - 0x00000000
     - current MPCP time in TQ
   * - 0x01C
     - ``CYCLE_PERIOD``
     - RW, locked
     - 0x001E8480
     - service-cycle period in TQ, 16.8 fixed point (7,812.5 TQ, 125 us)
   * - 0x020
     - ``BURST_OVERHEAD``
     - RW, locked
     - 0x08202020
     - laser on, laser off, sync and guard times
   * - 0x024
     - ``PROC_MARGIN``
     - RW, locked
     - 0x00000400
     - ONU processing margin, 1,024 TQ
   * - 0x028
     - ``GATE_LEAD``
     - RW, locked
     - 0x00000080
     - GATE lead, 128 TQ
   * - 0x02C
     - ``CODING_MULT``
     - RW, locked
     - 0x00000D33
     - TQ per byte in 2.16 fixed point (about 19.4 bytes per TQ with 64b/66b
       and RS(255,223))
   * - 0x030
     - ``RELEASE_LEAD``
     - RW, locked
     - 0x00004000
     - fixed-grant release lead, 16,384 TQ
   * - 0x034
     - ``MIN_GRANT``
     - RW, locked
     - 0x000025D4
     - minimum grant, 9,684 bytes (one 9,600-byte frame and a REPORT)
   * - 0x040
     - ``BRX_LEAD``
     - RW, locked
     - 0x00000014
     - burst-receiver reset lead, 20 cycles
   * - 0x044
     - ``ON_TIME_TOL``
     - RW, locked
     - 0x00000005
     - on-time tolerance, 5 cycles
   * - 0x048
     - ``EARLY_WINDOW``
     - RW, locked
     - 0x0000000F
     - early window, 15 cycles
   * - 0x04C
     - ``LATE_WINDOW``
     - RW, locked
     - 0x0000000F
     - late window, 15 cycles
   * - 0x050
     - ``DRIFT_THRESHOLD``
     - RW
     - 0x0000000A
     - drift alarm threshold, 10 cycles
   * - 0x060
     - ``DISC_PERIOD``
     - RW
     - 0x0000F424
     - discovery period, 62,500 TQ (1 ms)
   * - 0x064
     - ``DISC_RTT_RANGE``
     - RW, locked
     - 0x000030D4
     - RTT range a discovery window covers, 12,500 TQ (20 km). It must
       cover the RTT of every ONU. An ONU beyond it is not refused, and in
       the OFDMA build its GATEs can be late, because the frame lead covers
       only the range.
   * - 0x068
     - ``DISC_RANDOM``
     - RW
     - 0x00040040
     - random delay base (64 TQ) and largest backoff exponent (4)
   * - 0x06C
     - ``DISC_REQ_LENGTH``
     - RW
     - 0x00000080
     - REGISTER_REQ burst length, 128 TQ
   * - 0x070
     - ``WATCHDOG_TIMEOUT``
     - RW, raise only
     - 0x002FAF08
     - LLID watchdog timeout, 3,125,000 TQ (50 ms)
   * - 0x074
     - ``ACK_TIMEOUT``
     - RW
     - 0x0000F424
     - REGISTER_ACK timeout, 62,500 TQ (1 ms). It must be longer than the
       longest discovery window (``DISC_RTT_RANGE`` + ``DISC_REQ_LENGTH`` +
       the largest random range) plus ``RELEASE_LEAD``, because a REGISTER
       sent early in a window gets its REGISTER_ACK grant only after the
       window.
   * - 0x078
     - ``OLT_MAC_LOW``
     - RW
     - 0x00000000
     - OLT MAC address, bits 31:0
   * - 0x07C
     - ``OLT_MAC_HIGH``
     - RW
     - 0x00000000
     - OLT MAC address, bits 47:32
   * - 0x080
     - ``DEREG_COMMAND``
     - WO
     - 0x00000000
     - deregisters one LLID
   * - 0x084
     - ``REG_STATUS``
     - RO
     - 0x00000100
     - free LLIDs and the discovery backoff exponent (the reset value is
       that of an empty 256-LLID pool)
   * - 0x090
     - ``SWEEP_STEP``
     - RW, locked
     - 0x00000010
     - sweep step, 16 cycles. The sweep visits one LLID every step rounded
       up to an even number, or every 8 cycles if that is longer, in the
       DBA slots the other operations leave free.
   * - 0x0A0
     - ``OFDMA_SYMBOL``
     - RW, locked
     - 0x00000000
     - OFDMA symbol time in TQ
   * - 0x0A4
     - ``OFDMA_BLOCK_RECIP``
     - RW, locked
     - 0x00000000
     - OFDMA block reciprocal
   * - 0x0A8
     - ``EQ_MARGIN``
     - RW, locked
     - 0x00000271
     - OFDMA equalization margin, 625 TQ (10 us)
   * - 0x0AC
     - ``OFDMA_FRAME``
     - RW, locked
     - 0x00000000
     - OFDMA frame length in symbols (8 bits)
   * - 0x0C0
     - ``IRQ_CAUSE``
     - W1C
     - 0x00000000
     - interrupt causes
   * - 0x0C4
     - ``IRQ_MASK``
     - RW
     - 0x00000000
     - interrupt enables, one bit per cause
   * - 0x100
     - ``TABLE_CTRL``
     - RW
     - 0x00000000
     - indirect table access control
   * - 0x104 to 0x110
     - ``TABLE_DATA0`` to ``TABLE_DATA3``
     - RW
     - 0x00000000
     - table entry, bits 31:0 in ``TABLE_DATA0`` up to bits 127:96 in
       ``TABLE_DATA3``
   * - 0x120
     - ``STAT_CTRL``
     - RW
     - 0x00000000
     - indirect counter read control
   * - 0x124
     - ``STAT_DATA``
     - RO
     - 0x00000000
     - value of the last counter read
   * - 0x140 to 0x194
     - ``COUNT0`` to ``COUNT21``
     - RO
     - 0x00000000
     - global event counters, one word each

Registers marked locked keep their value while ``STATUS.SCHED_RUNNING`` is
set, and writes to them are then ignored with an OKAY response.
``WATCHDOG_TIMEOUT`` is marked raise only. While ``STATUS.SCHED_RUNNING``
is set, a write that would lower it is ignored with an OKAY response and a
write that raises it takes effect. The enable checks compared every active
LLID's service interval with it, and a lower value would not be checked
again, while a higher one cannot break that check. To lower it, stop the
scheduler, write it and enable again. The OFDMA registers reset to zero and must be programmed before the
scheduler is enabled in the OFDMA build, where a zero symbol time, frame
length or block reciprocal refuses the enable. Their scaling is given with
the OFDMA allocator.

Fields
======

Every field not listed here is a single field at bit 0 that fills the width
of its ``cfg_t`` member (24 bits for ``CYCLE_PERIOD``, 18 for
``CODING_MULT``, 20 for ``RELEASE_LEAD``, 32 for ``TIME_LOAD``,
``DISC_PERIOD``, ``WATCHDOG_TIMEOUT``, ``ACK_TIMEOUT`` and ``OLT_MAC_LOW``,
8 for ``OFDMA_FRAME``, 16 for the others). The header names such a field
``VALUE``.

.. list-table::
   :header-rows: 1
   :widths: 20 22 10 48

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``INFO``
     - ``NUM_LLIDS``
     - 15:0
     - number of LLIDs of the build
   * -
     - ``VARIANT``
     - 16
     - 0 TDMA, 1 OFDMA
   * - ``CTRL``
     - ``SCHED_ENABLE``
     - 0
     - the scheduler runs
   * -
     - ``DISCOVERY_ENABLE``
     - 1
     - discovery windows are opened while the scheduler runs
   * - ``COMMAND``
     - ``TIME_LOAD``
     - 0
     - load ``TIME_LOAD`` into the MPCP clock. Ignored while
       ``CTRL.SCHED_ENABLE`` is set.
   * -
     - ``TABLE_SWAP``
     - 1
     - swap the active and shadow table banks at the first service-cycle
       boundary at which the swap checks have passed
   * - ``STATUS``
     - ``INIT_DONE``
     - 0
     - every reset walk is done
   * -
     - ``SWAP_PENDING``
     - 1
     - a swap has been commanded and is not yet complete, refresh included
   * -
     - ``SCHED_RUNNING``
     - 2
     - the enable checks have passed and ``CTRL.SCHED_ENABLE`` is still
       set
   * -
     - ``CONFIG_ERROR``
     - 3
     - reads ``IRQ_CAUSE.CONFIG_ERROR``
   * -
     - ``STAT_OVERFLOW``
     - 4
     - a counter event was lost because its queue was full (sticky until
       reset)
   * - ``BURST_OVERHEAD``
     - ``LASER_ON``
     - 7:0
     - laser on time, TQ
   * -
     - ``LASER_OFF``
     - 15:8
     - laser off time, TQ
   * -
     - ``SYNC``
     - 23:16
     - synchronization time, TQ
   * -
     - ``GUARD``
     - 31:24
     - guard time, TQ
   * - ``DISC_RANDOM``
     - ``BASE``
     - 15:0
     - random delay base, TQ
   * -
     - ``MAX_EXPONENT``
     - 19:16
     - largest backoff exponent
   * - ``OLT_MAC_HIGH``
     - ``VALUE``
     - 15:0
     - OLT MAC address bits 47:32, the first two bytes on the wire
   * - ``DEREG_COMMAND``
     - ``LLID``
     - 7:0
     - LLID to deregister. A write with byte strobe 0 clear, or an LLID at
       or above ``NUM_LLIDS``, does nothing.
   * - ``REG_STATUS``
     - ``FREE_COUNT``
     - 8:0
     - LLIDs in the free pool
   * -
     - ``BACKOFF``
     - 19:16
     - current discovery backoff exponent
   * - ``IRQ_CAUSE``, ``IRQ_MASK``
     - ``VALUE``
     - 11:0
     - one bit per cause, below
   * - ``TABLE_CTRL``
     - ``INDEX``
     - 7:0
     - entry index
   * -
     - ``SELECT``
     - 9:8
     - 0 service-level table, 1 LLID table, 2 calendar, 3 reserved (the
       access completes with no effect, and a read returns zero)
   * -
     - ``WRITE``
     - 12
     - 1 write, 0 read
   * -
     - ``GO``
     - 31
     - write 1 to start. Reads 1 while the access is busy.
   * - ``STAT_CTRL``
     - ``LLID``
     - 7:0
     - LLID
   * -
     - ``COUNTER``
     - 10:8
     - counter, below
   * -
     - ``GO``
     - 31
     - write 1 to start. Reads 1 until the value is in ``STAT_DATA``.

For example, the MAC address 00-11-22-33-44-55 is written as 0x0011 to
``OLT_MAC_HIGH`` and 0x22334455 to ``OLT_MAC_LOW``.

Timing
======

Every latency below counts from the cycle of the access's last handshake
(for a write, the later of its address and data handshakes) or from the
cycle of an event pulse at the register file.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Result
   * - read and write of one register accepted in one cycle
     - the read returns the value before the write
   * - read in the first cycle after reset
     - accepted, returns the reset value
   * - global counter read in the cycle of its event
     - returns the value before the increment. A read one cycle later
       returns the value after it.
   * - ``IRQ_CAUSE`` bit cleared in the cycle of its event
     - the bit stays set
   * - write of a configuration register
     - ``cfg_o`` carries the new value from two cycles later
   * - write of ``COMMAND`` or ``DEREG_COMMAND``
     - the command pulse goes to its unit two cycles later
   * - write setting ``CTRL.SCHED_ENABLE``
     - ``STATUS.SCHED_RUNNING`` and ``cfg_o.sched_enable`` rise, or
       ``CTRL.SCHED_ENABLE`` clears with a configuration error, at most
       1,024 cycles after the write or after ``INIT_DONE``, whichever is
       later
   * - write clearing ``CTRL.SCHED_ENABLE``
     - ``cfg_o.sched_enable`` falls two cycles later, as for any
       configuration register
   * - event, or write of ``IRQ_CAUSE`` or ``IRQ_MASK``
     - ``irq_o`` follows three cycles later
   * - ``TIME_NOW`` read
     - the TQ count one cycle after the read is accepted

``irq_o`` is high when any cause bit is set and enabled in ``IRQ_MASK``, and
it comes from a flop. It is low in reset.

Interrupt causes
================

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Cause
     - Set by
   * - 0
     - ``ROGUE_BURST``
     - a burst start that matches no expected burst
   * - 1
     - ``DRIFT``
     - a drift alarm from ranging
   * - 2
     - ``MISSING_BURST``
     - an expected burst that never started
   * - 3
     - ``EARLY_LATE``
     - a burst that started early or late
   * - 4
     - ``DEREGISTERED``
     - a deregistration, any cause
   * - 5
     - ``REGISTERED``
     - an LLID made active by its REGISTER_ACK
   * - 6
     - ``CONFIG_ERROR``
     - a configuration error
   * - 7
     - ``COLLISION``
     - a collision in a discovery window
   * - 8
     - ``MALFORMED``
     - an MPCPDU dropped by the parser, any reason
   * - 9
     - ``GATE_LATE``
     - a GATE moved or dropped for being late
   * - 10
     - ``POOL_EMPTY``
     - a REGISTER_REQ refused for want of a free LLID or of room in the
       REGISTER queue
   * - 11
     - ``STALE_BURST``
     - a burst in the window of a deregistered LLID

A typical handler reads ``IRQ_CAUSE``, writes the same value back to clear
the causes it will handle, and reads the global counters to learn how many
events there were.

Global counters
===============

Counter n is at 0x140 + 4n. Each counts its event pulses in 32 bits and
wraps.

.. list-table::
   :header-rows: 1
   :widths: 8 10 32 50

   * - n
     - Address
     - Counter
     - Event
   * - 0
     - 0x140
     - ``COUNT_DROP_FCS``
     - MPCPDU dropped for a bad FCS
   * - 1
     - 0x144
     - ``COUNT_DROP_LENGTH``
     - MPCPDU dropped for its length
   * - 2
     - 0x148
     - ``COUNT_DROP_TRUNCATED``
     - MPCPDU dropped as truncated
   * - 3
     - 0x14C
     - ``COUNT_DROP_OPCODE``
     - MPCPDU dropped for its opcode
   * - 4
     - 0x150
     - ``COUNT_DROP_FIELDS``
     - MPCPDU dropped for its fields
   * - 5
     - 0x154
     - ``COUNT_DROP_LLID``
     - MPCPDU dropped for its sideband LLID
   * - 6
     - 0x158
     - ``COUNT_UNREGISTERED``
     - MPCPDU from an LLID that is not registered
   * - 7
     - 0x15C
     - ``COUNT_REQ_OUTSIDE_WINDOW``
     - REGISTER_REQ outside a discovery window
   * - 8
     - 0x160
     - ``COUNT_REGISTER_REFUSALS``
     - REGISTER_REQs refused, with a REGISTER frame (no free LLID) or
       without one (REGISTER queue full)
   * - 9
     - 0x164
     - ``COUNT_COLLISIONS``
     - discovery window collisions
   * - 10
     - 0x168
     - ``COUNT_ROGUE_BURSTS``
     - rogue bursts
   * - 11
     - 0x16C
     - ``COUNT_STALE_BURSTS``
     - stale bursts
   * - 12
     - 0x170
     - ``COUNT_GATE_MOVES``
     - GATEs moved for being late
   * - 13
     - 0x174
     - ``COUNT_FIXED_GATE_DROPS``
     - late fixed GATEs dropped
   * - 14
     - 0x178
     - ``COUNT_DRIFT_ALARMS``
     - drift alarms
   * - 15
     - 0x17C
     - ``COUNT_DEREGISTRATIONS``
     - deregistrations
   * - 16
     - 0x180
     - ``COUNT_REGISTRATIONS``
     - registrations
   * - 17
     - 0x184
     - ``COUNT_MISSING_BURSTS``
     - missing bursts
   * - 18
     - 0x188
     - ``COUNT_DAMAGED_FIXED``
     - fixed bursts not received as reserved: early, late or missing, or
       damaged by a bad frame in a discovery window or an overlapping start
   * - 19
     - 0x18C
     - ``COUNT_STALE_MPCPDUS``
     - MPCPDUs with a stale epoch
   * - 20
     - 0x190
     - ``COUNT_LATE_GATE_DROPS``
     - late discovery GATEs, and late GATEs that were moved before or
       whose move could not go out
   * - 21
     - 0x194
     - ``COUNT_STALE_CANCELS``
     - OFDMA member cancels refused because the member's slot has been
       given to a later member (always zero in the TDMA build)

Table access
============

The service-level, LLID and calendar tables each have an active bank, which
the DBA and the timeline read, and a shadow bank, which software reads and
writes. To write an
entry, software puts it into ``TABLE_DATA0`` to ``TABLE_DATA3``, writes
``TABLE_CTRL`` with the index, the table, ``WRITE`` and ``GO``, and polls
``TABLE_CTRL`` until ``GO`` reads 0. A read is the same with ``WRITE`` clear,
and the entry is then in the data registers. Writing LLID 5's entry, for
example, takes two data writes (``TABLE_DATA0`` and ``TABLE_DATA1``) and then
0x80001105 to ``TABLE_CTRL``.

While ``GO`` reads 1, writes to ``TABLE_CTRL`` and to the data registers are
ignored. An access also waits, with ``GO`` set, while the reset walks run,
while a swap is pending and while the shadow banks are being refreshed, and
then goes to the new shadow bank. An LLID table index at or above
``NUM_LLIDS``, or a calendar index at or above 32, ends at once with no
effect and reads zero.

When the shadow banks are ready, software writes ``COMMAND.TABLE_SWAP`` and
waits for ``STATUS.SWAP_PENDING`` to clear. The swap checks first walk the
shadow banks. If they pass, the banks trade places at the next service-cycle
boundary between two DBA look-ups, and then the new shadow banks are
refreshed from the new active banks in cycles the DBA leaves free. If they
fail, ``SWAP_PENDING`` clears, ``IRQ_CAUSE.CONFIG_ERROR`` is set and both
banks stay as they were, so software can read the shadow entries back,
correct them and command the swap again. Note these cases:

* A write to a register the checks read while the swap waits for its
  boundary, or an enable that passes then, makes the checks walk the shadow
  banks again. The swap takes the first boundary after that walk passes,
  and is refused as above if it fails. For example, raising
  ``BURST_OVERHEAD`` after the checks passed can refuse a calendar whose
  reservations no longer keep the spacing with the longer bursts.

* A swap command written while a table access is busy is held until that
  access is done, so the entry always lands in the bank the swap brings in.
  ``SWAP_PENDING`` reads 1 while the command is held.
* A swap command while a swap is being checked or waits for its boundary
  is merged with it.
* A swap command during a refresh waits for the refresh and is taken at the
  first boundary after it. ``SWAP_PENDING`` stays set until its own refresh
  is done.
* A boundary that meets a table access in flight is let pass. This cannot
  happen behind the register file, because a swap is held while an access
  is busy.
* While the scheduler runs, the timeline's walkers keep reading the old
  calendar to the end of the period they are in. ``SWAP_PENDING`` stays set,
  and table accesses wait, until the release walker runs on the new
  calendar bank and the old one has been refreshed. That takes up to two
  service cycles, and longer by as much as the timeline's tail, once the
  requests in the timeline at the swap are placed, lies beyond
  ``now + release_lead_tq`` (see the calendar bank hand-over in the
  specification).

An entry is a packed struct of ``mo_pkg``, with bit 0 of the struct in bit 0
of ``TABLE_DATA0``. Bits beyond the struct are ignored on writes and read
zero. A field may span two data registers.

.. list-table:: Service-level entry (``sla_entry_t``, 128 bits)
   :header-rows: 1
   :widths: 22 14 24 40

   * - Field
     - Entry bits
     - Data bits
     - Meaning
   * - ``max_window``
     - 15:0
     - DATA0 15:0
     - largest grant, bytes
   * - ``cir_rate``
     - 39:16
     - DATA0 31:16, DATA1 7:0
     - committed rate, bytes per TQ in 8.16 fixed point
   * - ``pir_rate``
     - 63:40
     - DATA1 31:8
     - peak rate, bytes per TQ in 8.16 fixed point
   * - ``cir_depth``
     - 83:64
     - DATA2 19:0
     - committed bucket depth, bytes
   * - ``pir_depth``
     - 103:84
     - DATA2 31:20, DATA3 7:0
     - peak bucket depth, bytes
   * - ``excess_cap``
     - 119:104
     - DATA3 23:8
     - most bytes one grant may draw from the excess pool
   * - ``sla_class``
     - 121:120
     - DATA3 25:24
     - 0 disabled, 1 fixed, 2 assured, 3 best effort
   * - reserved
     - 127:122
     - DATA3 31:26
     - write zero

.. list-table:: LLID entry (``llid_entry_t``, 64 bits)
   :header-rows: 1
   :widths: 22 14 24 40

   * - Field
     - Entry bits
     - Data bits
     - Meaning
   * - ``sla_index``
     - 7:0
     - DATA0 7:0
     - service-level entry of this LLID
   * - ``force_report``
     - 15:8
     - DATA0 15:8
     - force-report flags of its grants
   * - ``poll_interval``
     - 31:16
     - DATA0 31:16
     - idle poll interval, units of 64 TQ
   * - ``service_interval``
     - 47:32
     - DATA1 15:0
     - service-level interval, units of 64 TQ
   * - ``enable``
     - 48
     - DATA1 16
     - the LLID may be granted
   * - reserved
     - 63:49
     - DATA1 31:17
     - write zero

.. list-table:: Calendar entry (``calendar_entry_t``, 48 bits)
   :header-rows: 1
   :widths: 22 14 24 40

   * - Field
     - Entry bits
     - Data bits
     - Meaning
   * - ``length_bytes``
     - 15:0
     - DATA0 15:0
     - bytes granted each period, REPORT not included
   * - ``phase_tq``
     - 38:16
     - DATA0 31:16, DATA1 6:0
     - scheduled arrival in whole TQ after the period's start
   * - ``llid``
     - 46:39
     - DATA1 14:7
     - LLID of the reservation
   * - ``valid``
     - 47
     - DATA1 15
     - the entry is a reservation

The valid calendar entries must fill indexes 0 upwards in phase order, and
the swap checks refuse a calendar that breaks this or any of the other
calendar rules of the specification. To write three reservations, for
example, software writes entries 0, 1 and 2 with ``valid`` set and clears
``valid`` in entries 3 to 31.

Every bank of every table is zero after reset, so every LLID is disabled
with class disabled and the calendar is empty until software writes its
entries and swaps them in.

Counter access
==============

Each LLID has eight 32-bit counters, which wrap. To read one, software
writes ``STAT_CTRL`` with the LLID, the counter and ``GO``, polls until
``GO`` reads 0 and reads ``STAT_DATA``. The value is the counter before or
after any update in flight, never a mix. While ``GO`` reads 1, writes to
``STAT_CTRL`` are ignored. A read made during the reset walk waits until the
walk is done and returns the count of the events since reset, and an LLID
at or above ``NUM_LLIDS`` reads zero.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Counter
     - Name
     - Counts
   * - 0
     - ``STAT_RX_FRAMES``
     - good payload frames received
   * - 1
     - ``STAT_RX_BYTES``
     - bytes of those frames
   * - 2
     - ``STAT_RX_MPCPDUS``
     - good MPCPDUs received
   * - 3
     - ``STAT_TX_GATES``
     - unicast GATEs sent
   * - 4
     - ``STAT_GRANT_BYTES``
     - bytes of the DBA's dynamic and poll grants when they are issued,
       before any trim and whether or not their GATE is sent. Fixed and
       REGISTER_ACK grants are not counted.
   * - 5
     - ``STAT_BURSTS_OK``
     - bursts on time, and in the OFDMA build frames on time for each live
       member
   * - 6
     - ``STAT_BURSTS_BAD``
     - bursts early, late, missing or dropped, and in the OFDMA build
       frames early, late or missing for each live member and dropped
       members
   * - 7
     - ``STAT_ERRORS``
     - MPCPDUs dropped and payload frames with a bad FCS or truncated, with
       a valid unicast LLID, and drift alarms

Reset
=====

The ready outputs are low while the block is in reset, and a transfer
offered then is accepted in the first cycle after it. A transfer in progress
when reset is asserted is lost, and the master must not expect its
response. Every register returns to its reset value, the counters and
interrupt causes clear, and the table and counter walks start.
``STATUS.INIT_DONE`` rises when every walk is done, and table and counter
accesses made before that stay busy until then.
