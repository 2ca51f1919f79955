======================
Mellen-OLT interface
======================

The block has five interfaces: a 32-bit frame stream from the MAC and one to
the PCS on the downstream side, one from the PCS and one to the MAC on the
upstream side, and an AXI4-Lite slave with one interrupt for software. A
one-cycle strobe resets the burst-mode receiver. This document gives what is
seen at those ports and what every control frame carries, fully enough to
verify the block from them. The design behind it is in the specification.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Values
     - Meaning
   * - ``NUM_LLIDS``
     - 2 to 16, or 256 (default)
     - number of LLIDs. The formal runs use 4.
   * - ``VARIANT``
     - ``VARIANT_TDMA`` (default), ``VARIANT_OFDMA``
     - selects the TDMA or OFDMA build. The default is ``VARIANT_OFDMA``
       when ``MO_VARIANT_OFDMA`` is defined, as ``rtl/mo_ofdma.f`` does,
       and ``INFO.VARIANT`` reads the value.

Ports
=====

Every signal is synchronous to the rising edge of ``clk_i``. Inputs are
sampled at the edge, and outputs change only after it. No output depends
combinationally on an input. All handshakes are valid/ready, and a
transfer happens at an edge where both are high.

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``clk_i``
     - in
     - 1
     - 312.5 MHz, one TQ (16 ns) is five cycles
   * - ``rst_ni``
     - in
     - 1
     - Active low. Asserted asynchronously, its release is synchronized
       inside, and the internal reset ends on the second rising edge after
       ``rst_ni`` rises. The cycle after that edge is the first cycle
       after reset.

Downstream from the MAC
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``ds_in_valid_i``
     - in
     - 1
     - a beat is offered
   * - ``ds_in_ready_o``
     - out
     - 1
     - Low in reset and possibly in the first cycle after it. Low at a
       frame boundary while a control frame is waiting or going out, and
       while a moved GATE is on its way back, for at most 255 cycles after
       the move.
   * - ``ds_in_data_i``
     - in
     - 32
     - beat data, first byte on the wire in bits 7:0
   * - ``ds_in_keep_i``
     - in
     - 4
     - byte enables
   * - ``ds_in_sof_i``
     - in
     - 1
     - first beat of a frame
   * - ``ds_in_eof_i``
     - in
     - 1
     - last beat of a frame
   * - ``ds_in_llid_i``
     - in
     - 16
     - sideband LLID of the frame, passed through

Downstream to the PCS
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``ds_out_valid_o``
     - out
     - 1
     - Low in reset. Held until accepted, except on the first beat of a
       control frame (see the stream rules).
   * - ``ds_out_ready_i``
     - in
     - 1
     - may be low in any cycle, inside a frame too
   * - ``ds_out_data_o``
     - out
     - 32
     - beat data
   * - ``ds_out_keep_o``
     - out
     - 4
     - byte enables, 4'hF on every beat of a control frame
   * - ``ds_out_sof_o``
     - out
     - 1
     - first beat, low while ``ds_out_valid_o`` is low
   * - ``ds_out_eof_o``
     - out
     - 1
     - last beat, low while ``ds_out_valid_o`` is low
   * - ``ds_out_llid_o``
     - out
     - 16
     - sideband LLID (see the messages for control frames)

Upstream from the PCS
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``us_in_valid_i``
     - in
     - 1
     - a beat is present, no backpressure
   * - ``us_in_data_i``
     - in
     - 32
     - beat data
   * - ``us_in_keep_i``
     - in
     - 4
     - byte enables
   * - ``us_in_sof_i``
     - in
     - 1
     - first beat of a frame
   * - ``us_in_eof_i``
     - in
     - 1
     - last beat of a frame
   * - ``us_in_llid_i``
     - in
     - 16
     - sideband LLID, sampled with the first beat
   * - ``us_burst_start_i``
     - in
     - 1
     - One-cycle pulse at a burst's start, ``PCS_RX_LATENCY_CYCLES`` (37)
       after the burst reaches the OLT, before its first beat.
   * - ``us_burst_end_i``
     - in
     - 1
     - One-cycle pulse in the cycle of the burst's last beat or the cycle
       after it, before the next burst start.

Upstream to the MAC
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``us_out_valid_o``
     - out
     - 1
     - Low in reset. Every beat of a payload frame appears exactly 5
       cycles (``US_PASS_LATENCY``) after it was on ``us_in``. No beat of
       an MPCPDU ever appears. No backpressure.
   * - ``us_out_data_o``
     - out
     - 32
     - beat data, unchanged
   * - ``us_out_keep_o``
     - out
     - 4
     - byte enables, unchanged
   * - ``us_out_sof_o``
     - out
     - 1
     - first beat
   * - ``us_out_eof_o``
     - out
     - 1
     - last beat, also forced on the last beat of a truncated frame
   * - ``us_out_llid_o``
     - out
     - 16
     - sideband LLID, unchanged
   * - ``us_out_fcs_err_o``
     - out
     - 1
     - on the last beat, high when the FCS is bad or the frame was
       truncated

Burst receiver and interrupt
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``brx_reset_o``
     - out
     - 1
     - One-cycle strobe ``brx_lead_cycles`` before the predicted
       ``us_burst_start_i`` of each expected burst, fixed or not, exact to
       one cycle. Two strobes due in one cycle give one pulse. Low in
       reset.
   * - ``irq_o``
     - out
     - 1
     - Level, active high, registered from the interrupt cause and mask
       registers. Low in reset.

AXI4-Lite
---------

The AXI signals follow AXI4-Lite with 12-bit byte addresses and 32-bit
data. ``s_axil_awprot_i`` and ``s_axil_arprot_i`` are ignored.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Timing
   * - ``s_axil_awvalid_i``
     - in
     - 1
     - write address valid
   * - ``s_axil_awready_o``
     - out
     - 1
     - low in reset, high from the first cycle after reset when no write
       is in progress
   * - ``s_axil_awaddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_axil_awprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid_i``
     - in
     - 1
     - write data valid
   * - ``s_axil_wready_o``
     - out
     - 1
     - as ``s_axil_awready_o``
   * - ``s_axil_wdata_i``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - byte strobes, honoured byte by byte
   * - ``s_axil_bvalid_o``
     - out
     - 1
     - write response valid, held until accepted
   * - ``s_axil_bready_i``
     - in
     - 1
     - write response ready
   * - ``s_axil_bresp_o``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped address
   * - ``s_axil_arvalid_i``
     - in
     - 1
     - read address valid
   * - ``s_axil_arready_o``
     - out
     - 1
     - low in reset, high from the first cycle after reset when no read is
       in progress
   * - ``s_axil_araddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_axil_arprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid_o``
     - out
     - 1
     - read data valid, held until accepted
   * - ``s_axil_rready_i``
     - in
     - 1
     - read data ready
   * - ``s_axil_rdata_o``
     - out
     - 32
     - read data, zero for an unmapped address
   * - ``s_axil_rresp_o``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped address

Frame streams
=============

All four streams carry Ethernet frames as 32-bit beats.

* The first byte on the wire is in bits 7:0 of the first beat. There is no
  preamble on the streams.
* ``sof`` marks the first beat and ``eof`` the last, and a one-beat frame
  has both. Every beat but the last has ``keep`` 4'hF. The last beat's
  enabled bytes are contiguous from byte 0.
* The sideband LLID is constant over a frame.
* A frame's FCS is carried in its last four bytes, in the usual Ethernet
  order.

Downstream
----------

Payload frames from the MAC pass to the PCS unchanged and in order, each
with its own FCS. Frames up to 9,600 bytes are supported. The MAC does not
send MPCPDUs, and any frame it sends is passed as data.

The mux inserts control frames only between data frames. A control frame is
16 beats with ``keep`` 4'hF on all of them. Its first beat is offered only in
a cycle whose cycle phase is 0 (the MPCP clock's TQ edge). If the PCS does
not accept it in that cycle, valid drops and the first beat is offered again
at the next phase 0, because the timestamp must name the TQ in which the
frame starts. A GATE that has turned late or stale by then is moved or
dropped as at selection instead. No data frame starts while a moved GATE is
on its way back, but after a drop the next data frame may go first. From the
first beat on, the frame's beats follow with valid held until each is
accepted. The PCS sends the first byte onto the fiber exactly
``PCS_TX_LATENCY_TQ`` (8 TQ) after it accepts the first beat, and the
testbench's PCS model must keep that latency.

After reset the mux discards MAC beats until a start of frame.

Upstream
--------

Within a burst the PCS delivers each frame's beats in consecutive cycles,
from the first beat to the last. A frame is cut short only by the end of
its burst or by a new start of frame, and such a frame is truncated.
After a frame's last beat the PCS leaves at least three idle cycles before
the next start of frame, for the preamble and the shortest inter-frame gap,
so whole frames of 64 bytes or more start at least 19 cycles apart. The
statistics unit keeps up with frames that start at least 16 cycles apart.
Fragments that follow each other more closely are parsed as usual, but
while the other units send events too the parser's statistics FIFO can
fill, and a counter event that finds it full is lost.

A burst is framed by ``us_burst_start_i`` and ``us_burst_end_i``. The start
pulse comes 37 cycles after the burst reaches the OLT, which is the same
latency the PCS applies to data. The end pulse comes in the cycle of the
burst's last beat or in the next cycle. If it comes with the last beat, that
beat still belongs to the burst. A burst start before the previous burst's
end ends the previous burst.

Beats received in reset are ignored, and after reset the parser waits for a
start of frame.

MPCP messages
=============

Every MPCPDU of the house dialect is 64 bytes including the FCS, 16 beats.
Multi-byte fields are sent most significant byte first. Bytes not listed are
sent as zero and ignored on receipt. All times are in TQ.

Common header
-------------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 0 to 5
     - destination address
     - 01-80-C2-00-00-01, except REGISTER, which goes to the ONU's MAC
   * - 6 to 11
     - source address
     - the OLT's MAC (``REG_OLT_MAC_LOW``, ``REG_OLT_MAC_HIGH``), or the
       ONU's MAC
   * - 12 to 13
     - EtherType
     - 0x8808
   * - 14 to 15
     - opcode
     - 0x0002 GATE, 0x0003 REPORT, 0x0004 REGISTER_REQ, 0x0005 REGISTER,
       0x0006 REGISTER_ACK
   * - 16 to 19
     - timestamp
     - sender's MPCP time in TQ when the first byte leaves it
   * - 60 to 63
     - FCS
     - CRC-32 over bytes 0 to 59

The OLT's timestamp is the TQ in which the PCS accepted the first beat plus
8. An ONU's timestamp is the TQ of its own clock at which it starts sending
the frame. The parser does not check the destination address.

GATE, TDMA build
----------------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20
     - grant count
     - number of bits set in the grant bitmap
   * - 21
     - grant bitmap
     - bit n set when queue n is granted a nonzero length
   * - 22
     - force-report flags
     - bit n set asks the ONU to report queue n
   * - 23
     - flags
     - 0x00
   * - 24 to 27
     - start time
     - ONU start time S
   * - 28 to 29
     - length
     - burst length L, including laser on and off, sync and the REPORT
   * - 30
     - epoch
     - the LLID's epoch
   * - 31
     - reserved
     - 0
   * - 32 to 47
     - queue lengths
     - eight 16-bit lengths in bytes, queue n at bytes ``32 + 2n`` and
       ``33 + 2n``, zero where the bitmap bit is clear
   * - 48 to 59
     - pad
     - 0

A REPORT-only grant (a poll, a REGISTER_ACK grant, or a grant the DBA could
not cover with tokens) has bitmap 0 and grant count 0, and its length covers
the REPORT or REGISTER_ACK alone.

GATE, OFDMA build
-----------------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20 to 23
     - count, bitmap, force-report, flags
     - as in the TDMA build
   * - 24 to 27
     - wait time
     - TQ the ONU waits after the GATE's timestamp before it starts sending
   * - 28 to 29
     - grant time
     - N symbol times, in TQ (N x ``ofdma_symbol_tq``)
   * - 30
     - epoch
     - the LLID's epoch
   * - 31
     - reserved
     - 0
   * - 32 to 47
     - queue lengths
     - as in the TDMA build
   * - 48
     - SC-INI
     - first subcarrier block, 0 to 63
   * - 49
     - SC-FIN
     - last subcarrier block, inclusive, SC-INI to 63
   * - 50 to 59
     - pad
     - 0

The wait time is written by the mux at egress as the target S minus the
timestamp. The ONU starts sending when its clock reaches timestamp plus wait
time.

Discovery GATE
--------------

The discovery GATE has the same layout in both builds. In the OFDMA build
it leaves by ``S - proc_margin_tq - eq_margin_tq - PCS_TX_LATENCY_TQ``, as a
member GATE does, so its start time is at least
``proc_margin_tq + eq_margin_tq`` after its timestamp.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20
     - grant count
     - 0x01
   * - 21
     - grant bitmap
     - 0x00
   * - 22
     - force-report flags
     - 0x00
   * - 23
     - flags
     - 0x01, discovery
   * - 24 to 27
     - start time
     - start of the window S
   * - 28 to 29
     - length
     - window length L
   * - 30
     - epoch
     - 0
   * - 32 to 33
     - random range
     - an unregistered ONU delays its REGISTER_REQ burst by a uniformly
       chosen whole number of TQ below this value
   * - 34 to 35
     - sync time
     - sync time the ONU sends at the start of its burst
   * - 36 to 59
     - pad
     - 0

REPORT
------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20
     - queue count
     - number of bits set in the report bitmap
   * - 21
     - report bitmap
     - bit n set when queue n is reported
   * - 22
     - epoch
     - the epoch the ONU received in its REGISTER
   * - 23
     - reserved
     - 0
   * - 24 to 39
     - queue reports
     - eight 16-bit lengths in bytes on the wire (preamble and
       inter-frame gap included), queue n at bytes ``24 + 2n`` and
       ``25 + 2n``, zero where the bitmap bit is clear
   * - 40 to 59
     - pad
     - 0

A REPORT with all lengths zero, whatever its bitmap, says the ONU has
nothing to send.

REGISTER_REQ
------------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20
     - flags
     - 0x01 register, 0x03 deregister
   * - 21
     - pending grants
     - how many grants the ONU can hold at once, at least 1 with the
       register flag
   * - 22
     - epoch
     - with the deregister flag, the ONU's epoch. With the register flag, 0.
   * - 23 to 59
     - pad
     - 0

The source address is the ONU's MAC.

REGISTER
--------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20 to 21
     - LLID
     - the assigned LLID, or 0x7FFF in a refusal
   * - 22
     - flag
     - 0x02 deregister, 0x03 accept, 0x04 refuse
   * - 23
     - pending grants
     - echoed from the REGISTER_REQ
   * - 24 to 25
     - sync time
     - ``sync_tq``
   * - 26
     - epoch
     - the LLID's epoch after the change, 0 in a refusal
   * - 27 to 59
     - pad
     - 0

The destination address is the ONU's MAC from its REGISTER_REQ.

REGISTER_ACK
------------

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Value
   * - 20
     - flag
     - 0x01 ack, 0x00 nack
   * - 21
     - epoch
     - echoed from the REGISTER
   * - 22 to 23
     - LLID
     - echoed from the REGISTER, equal to the sideband LLID
   * - 24 to 25
     - sync time
     - echoed from the REGISTER
   * - 26 to 59
     - pad
     - 0

Sideband LLID
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Message
     - Sideband LLID
   * - GATE to one LLID (dynamic, poll, fixed, REGISTER_ACK grant)
     - the LLID
   * - discovery GATE
     - 0x7FFF
   * - REGISTER (accept, refuse, deregister)
     - 0x7FFF
   * - REPORT
     - the ONU's LLID
   * - REGISTER_REQ with the register flag
     - 0x7FFF
   * - REGISTER_REQ with the deregister flag
     - the ONU's LLID
   * - REGISTER_ACK
     - the ONU's LLID

ONU behaviour
-------------

The house dialect asks the following of an ONU. The testbench's ONU model
follows it, and the block depends on it.

* The ONU loads its MPCP clock from the timestamp of every MPCPDU it
  receives, at the moment the first byte arrives.
* The ONU starts each MPCPDU on a TQ edge of its own clock and writes that
  TQ into the timestamp.
* In the TDMA build the ONU starts its burst (laser on) at its time S and
  sends within the granted length. In the OFDMA build it sends on the
  granted blocks from timestamp plus wait time for the grant time, and the
  PCS reports each OFDMA frame as one burst (one ``us_burst_start_i`` and
  one ``us_burst_end_i``). Inside it the PCS delivers the members in block
  order, and an ONU stamps an MPCPDU it sends in a frame with
  ``S + SC-INI x L / 64``, L being the frame length in TQ (a multiple of
  64).
* After laser on and sync, the first frame of every burst is a REPORT that
  gives each queue's bytes left after this burst's granted frames, and
  includes at least the queues whose force-report flag is set. The ONU then
  sends whole frames from each granted queue that fit its queue length.
* In the OFDMA build the ONU acts on a GATE, the discovery GATE included,
  within ``proc_margin_tq + eq_margin_tq`` of its arrival, which every GATE
  leaves it before its start time.
* The first unicast GATE after a REGISTER is the REGISTER_ACK grant, and the
  ONU sends its REGISTER_ACK in it instead of a REPORT.
* The ONU acts on a unicast GATE only if its epoch equals its own.
* A REGISTER with the deregister flag, its own MAC and its own LLID
  deregisters the ONU, whatever the epoch.

Registers
=========

The register map is given in full in the register section. Here we describe
the access rules and the three protocols that software follows.

Access rules
------------

* One write and one read can be in progress at a time. A write's address
  and data may arrive in either order, and the write takes effect when both
  have arrived.
* Read-only bits ignore writes, and writes to a locked register while
  ``STATUS.SCHED_RUNNING`` is set are ignored. Both get OKAY.
* An unmapped address gets SLVERR. A write to it has no effect and a read
  returns zero.
* Global counters are 32 bits and wrap, and a read of one in the cycle of
  an increment returns the value before the increment.

Interrupts
----------

``IRQ_CAUSE`` has one bit per cause (``irq_cause_e``). A cause bit is set by
its event and stays set until software writes a one to it. ``IRQ_MASK``
enables each cause, and ``irq_o`` is the OR of the enabled cause bits,
registered, so it follows a change one cycle later. Software reads
``IRQ_CAUSE``, handles the causes it finds, writes the same value back to
clear them, and reads the global counters for how many events there were.
Several events of one cause while its bit is set leave one bit set. An event
in the cycle its bit is cleared leaves the bit set, so no event is lost.

Indirect table access
---------------------

The service-level, LLID and calendar tables are reached through
``TABLE_CTRL`` and ``TABLE_DATA0`` to ``TABLE_DATA3``. An entry is the packed
struct of ``mo_pkg`` (``sla_entry_t`` 128 bits, ``llid_entry_t`` 64 bits,
``calendar_entry_t`` 48 bits), with bits 31:0 in ``TABLE_DATA0``, bits 63:32
in ``TABLE_DATA1`` and so on. Unused data bits read zero.

1. For a write, software writes the entry into the data registers.
2. Software writes ``TABLE_CTRL`` with the index, the table select, the
   write bit and GO set.
3. GO reads 1 while the access is busy. Software polls ``TABLE_CTRL`` until
   GO reads 0.
4. For a read, software then reads the entry from the data registers.

Writes go to the shadow bank and reads come from the shadow bank. An access
waits while the reset walk runs, while a swap is pending and while a shadow
bank is being refreshed, and then goes to the new shadow bank. A write to
``TABLE_CTRL`` while GO reads 1 is ignored. An index beyond the table (32 or
more for the calendar, ``NUM_LLIDS`` or more for the LLID table) completes
with no effect and reads zero. Software then writes ``COMMAND.TABLE_SWAP``
and waits for ``STATUS.SWAP_PENDING`` to clear. A refused swap clears it too
and raises the configuration error cause.

Counter access
--------------

A per-LLID counter is read through ``STAT_CTRL`` and ``STAT_DATA``.

1. Software writes ``STAT_CTRL`` with the LLID, the counter
   (``stat_counter_e``) and GO set.
2. GO reads 1 until the value is captured. Software polls until GO reads 0.
3. Software reads ``STAT_DATA``.

The value is the counter before or after any concurrent update, never a
mix. A write to ``STAT_CTRL`` while GO reads 1 is ignored. A request during
the reset walk waits until the walk is done and returns zero.

In the OFDMA build a frame's result counts in ``STAT_BURSTS_OK`` or
``STAT_BURSTS_BAD`` of every live member, the members that were not moved
or dropped and whose LLID was not deregistered since their grant. A dropped
member counts in ``STAT_BURSTS_BAD``. The frame raises the missing-burst or
early-or-late cause once, and only with a live member, and a start in a
frame without one counts as a stale burst. Reservation frames follow the
same rule, with every member whose LLID was not deregistered since its
release counting for its own LLID, and a live reservation frame that was
not on time also counts once in ``COUNT_DAMAGED_FIXED``. A reservation
member whose GATE was dropped late is still live there and counts its
frame's result. A member cancel refused because the member's slot has gone to a later member
counts in ``COUNT_STALE_CANCELS`` and raises no cause.

Requests that meet
==================

Wherever two requests can meet on one address or resource, the table gives
the outcome or says that the order is free. Where the order is free, every
outcome listed is correct, and the reference model accepts each.

Software and the block
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - AXI read and write of one register in one cycle
     - The read returns the value before the write.
   * - any access in the first cycle after reset
     - Accepted. A register read returns its reset value. A table or
       counter access stays busy until the reset walks are done.
   * - software write or read of a shadow table during a swap or a refresh
     - Waits (GO reads 1) until the swap and every refresh are done, then
       goes to the new shadow bank.
   * - swap command while a swap is pending, its checks, calendar
       hand-over and refresh included
     - Merged with the pending swap, so it has no further effect.
       ``STATUS.SWAP_PENDING`` clears once. Software that wants the later
       shadow contents swapped in commands a new swap after it clears.
   * - swap command in the cycle of a service-cycle boundary
     - That boundary does not take it. The swap happens at the first
       boundary after its checks pass.
   * - DBA look-up in the cycle of a swap
     - A look-up issued before the swap uses the old banks and one issued
       after it the new banks, because the bank select travels with the
       look-up.
   * - swap and the calendar walkers
     - The walkers keep the old calendar to the end of their current
       periods. The old bank is refreshed only after the release walker
       has left it, and the swap stays pending until then.
   * - swap of a calendar whose first reservation is closer to the active
       calendar's last one, one period earlier, than the spacing rule
       allows
     - Refused like a swap that breaks any other check.
       ``STATUS.SWAP_PENDING`` clears, the configuration error cause is
       raised and both banks stay as they were, whether or not the
       scheduler runs. Software can swap in an empty calendar first and
       then the new one.
   * - swap command while the release walker still reads the old calendar
     - Merged with the pending swap like any other command while
       ``STATUS.SWAP_PENDING`` is set, so the old calendar never becomes
       active again before the walkers have used the new one.
   * - register read by an enable check written in the cycle before the
       decision
     - The checks and the derived values start again, and the decision
       comes a whole walk later with the new value.
   * - swap pending when the scheduler is stopped
     - Completes at the first boundary at which its checks have passed with
       the limits then in force, followed by its refresh.
   * - write to a limit of the swap checks while a swap waits for its
       boundary (burst overheads, cycle period, coding multiplier,
       ``MIN_GRANT``, ``WATCHDOG_TIMEOUT``, OFDMA settings)
     - The checks walk the shadow banks again with the new value, and a
       boundary during that walk does not take the swap. If the walk fails,
       the swap is refused like any other. ``STATUS.SWAP_PENDING`` clears,
       the configuration error cause is raised and both banks stay as they
       were.
   * - enable that passes while a swap waits for its boundary
     - The enable checks only the active banks. Once the scheduler runs,
       the swap checks walk the shadow banks again with the
       reservation-count rule and the new ``release_periods``, with the
       same outcomes as for a limit written while the swap waits.
   * - ``TABLE_CTRL`` or ``STAT_CTRL`` written while GO reads 1
     - Ignored.
   * - data register written while a table access is busy
     - A write access uses the data captured when GO was set. A read
       access overwrites the data registers when it completes.
   * - counter read during an update of that counter
     - Returns the value before or after the update, never a mix.
   * - counter read during the reset walk
     - Waits until the walk is done and returns zero.
   * - global counter read in the cycle it increments
     - Returns the value before the increment.
   * - interrupt cause cleared in the cycle a new event sets it
     - The bit stays set.
   * - ``IRQ_MASK`` written in the cycle a cause is set
     - ``irq_o`` follows the new mask and the new cause one cycle later.
   * - write to a locked register while the scheduler runs
     - Ignored, with an OKAY response.
   * - write to ``WATCHDOG_TIMEOUT`` while the scheduler runs
     - Taken if it raises the timeout, ignored with an OKAY response if it
       would lower it.
   * - time load command while the scheduler runs
     - Ignored.
   * - time load in the cycle of a service-cycle boundary
     - The boundary fires. The next cycle ``now`` is the loaded value and
       the boundary origin restarts there.
   * - enable written while its checks run, then cleared
     - The checks stop and the scheduler stays stopped.
   * - register read by an enable check written while the checks run
     - The checks start again and use the new value.
   * - table swap while the enable checks run
     - The table walk starts again on the banks the swap brings in.

Registration
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - software deregistration meets a REGISTER_ACK for the same LLID
     - Order free. If the ACK is applied first, the LLID becomes active and
       is then deregistered (a registration and a deregistration event).
       If the command is applied first, the LLID is deregistered from
       ``REGISTERING`` and the ACK is dropped as unregistered. Either way
       the LLID ends ``FREE`` with exactly one deregistration.
   * - software deregistration meets a watchdog expiry, a drift alarm, an
       ACK timeout or an ONU's deregistering REGISTER_REQ
     - Order free. The first cause applied deregisters the LLID and the
       others find it ``FREE`` and are ignored. Exactly one deregistration
       event and one deregistering REGISTER.
   * - two causes in one cycle
     - Applied one after the other, with the same result.
   * - software deregistration of a ``FREE`` LLID or of an LLID at or
       above ``NUM_LLIDS``
     - Ignored, with no event.
   * - REPORT meets the watchdog check of its LLID
     - Order free. Either the REPORT refreshes the last-seen time and the
       LLID stays, or the LLID expires and the REPORT is dropped as
       unregistered.
   * - REGISTER_ACK after the ACK timeout
     - The LLID is already ``FREE``, and the ACK is dropped as
       unregistered.
   * - two REGISTER_REQs for the last free LLID
     - They are handled in arrival order. The first gets the LLID and the
       second is refused.
   * - REGISTER_REQ while registration's four REGISTER slots are full
     - It waits for room in the range queue as a REPORT does. It is served
       if the builder has taken a REGISTER by the cycle it is picked, and
       is otherwise refused without a REGISTER frame and counted as a
       refusal. The ONU then hears nothing and answers a later window.
   * - REGISTER_REQ at a window's edge
     - Its arrival stamp decides. The open time is inside the window and
       the close time is not.
   * - drift alarm for an epoch that has since changed
     - Ignored.
   * - REGISTER_REQ meets a calendar swap
     - Order free. The count is that of the active bank in the cycle after
       the allocation, the old or the new one.

DBA, timeline and builder
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - completion meets deregistration in the DBA
     - Deregistration is served first when both wait. A completion of the
       old epoch is then ignored. If the completion was served first and
       issued a grant from the pending request, that grant carries the old
       epoch, the builder drops its GATE and cancels its entry. No GATE is
       ever sent for the old epoch.
   * - REPORT meets completion for one LLID
     - Order free, serialized by the same-LLID stall. If the REPORT comes
       first it becomes pending and the completion serves it. If the
       completion comes first the grant leaves service and the REPORT is
       sized. Either way one grant is in service after both, or the request
       waits for an output credit with none in service.
   * - REPORT meets a sweep visit of one LLID
     - Order free. If the sweep comes first it may issue a poll, and the
       REPORT then becomes pending.
   * - REPORT, deregistration or scheduler stop meets a request waiting for
       an output credit
     - A newer REPORT replaces the waiting request, and one with Q of zero
       clears it. A deregistration clears it. After a stop the issue
       operation clears it when it reaches the LLID, and no grant is
       issued.
   * - refund meets completion or REPORT for one LLID
     - Served in the DBA's priority order, the REPORT and the completion
       first when both wait. A refund taken before a grant is sized adds
       its tokens to that sizing, and one taken after adds them to what
       the grant left. Because of the clamp at the depth the two orders can
       leave different token counts.
   * - cycle boundary meets DBA operations
     - The pool is cleared between two operations. An operation sizing in
       the boundary cycle finds it empty and keeps its contribution. The
       change of one writing in that cycle is lost with the old pool.
   * - deregistration meets a grant in its write cycle
     - The grant is withdrawn. It takes no tokens, neither draws from nor
       adds to the pool, and its output credit comes back two cycles after
       the write.
   * - REPORT of a fixed LLID meets its poll in service
     - The REPORT is kept as the pending request, and the poll's completion
       clears it without a grant, because a fixed LLID sizes none.
   * - activation meets a REPORT of the new epoch
     - The activation is applied first, because it has priority at the DBA
       and the REPORT passes through ranging.
   * - move meets deregistration
     - The move is placed, and its new GATE is dropped by the builder's
       epoch check and its new entry cancelled with ``drop`` set. No GATE
       is sent.
   * - move meets a full expected list
     - The move waits at the timeline. The builder's queue slot is already
       free, so nothing waits on it.
   * - fixed release meets a placement
     - Serialized in the timeline, the release first at the input. A
       placement that reaches the stage later sees the tail past the
       reservation, and one already there sees the reservation's block.
   * - fixed release meets a move waiting for the monitor's answer
     - The release is taken first. The move then takes the next free input
       cycle, and its freed builder slot is in another queue than the
       release's.
   * - release of an LLID that is not active
     - The tail moves past the reservation and nothing is pushed. A GATE
       already released for an LLID that is then deregistered is dropped by
       the builder's epoch check.
   * - trimmed grant meets a receiver or the DBA not ready
     - The trimmed GATE, entry and refund wait together for up to 16
       cycles. After that the request is placed again from scratch, which
       may trim it again or pass the block.
   * - trimmed grant waiting for its receivers meets a release
     - The trim is given up at once and the release taken. The request is
       placed again from scratch after the release has settled.
   * - scheduler stopped with a release on its path
     - The release still settles. Requests wait in the placement stage
       until it has, and are then placed at the tail beyond its
       reservation.
   * - scheduler enable high in the first cycle after reset
     - The timeline takes the enable one cycle later, once it knows
       ``now + release_lead_tq``, and starts its walkers after it.
   * - calendar swap meets the walkers in mid-period
     - The placement walker takes the new bank, with the block starts its
       swap check found, at the next period it starts and records its
       number. The release walker reads the old bank
       until it reaches that period, and ``cal_release_bank_o`` shows the
       bank it reads.
   * - discovery window meets reservations
     - The window is placed over them. Their releases keep their slots, and
       the next dynamic request passes a block that runs past the window's
       close.
   * - GATE selected in the cycle its LLID is deregistered
     - The builder checks ``epoch_i`` in the selection cycle. If the change
       is already visible the GATE is dropped, otherwise it is sent and a
       burst in it is counted as stale.
   * - cancel meets its entry's burst or the end of its late window
     - The first one wins in the monitor. If the burst was matched or the
       window ended first, or in the same cycle, the cancel is refused and
       no move is made, and the entry completes with its own result. A late
       head that waited for the move queue, or a stray burst matched
       early, leads here.
   * - burst start in the windows of both list heads
     - The head it is on time for wins. If it is on time for both or for
       neither, the earlier head wins, and the reservation head on equal
       arrivals. Inside a discovery window the reservation head is the
       only one tried.
   * - both list fronts ready to retire in one cycle
     - The earlier arrival retires first and the other in a later cycle.
       Completions and events keep the order of each list.
   * - fixed result to report while a damaged fixed burst is about to be
       reported
     - The retirement waits one cycle, and ``damaged_fixed_o`` pulses once
       for each.
   * - bad frame in a fixed burst in a window and an overlapping start
     - One pulse for the burst, from whichever comes first.
   * - damage to a fixed burst meets its LLID's deregistration
     - The damage is judged with ``epoch_i`` in the cycle of the bad frame
       or the overlapping start. A burst in an entry of an older epoch
       raises no pulse, and its entry retires as stale.
   * - fixed release meets a full reservation list or a full timed queue
     - The release waits at the timeline, which stalls. A fixed GATE that
       turns late while it waits is dropped by the builder and counted.
   * - fixed GATE made late by a downstream frame
     - Dropped, its entry cancelled with ``drop`` set, counted in
       ``fixed_gate_drop``. It is never moved.
   * - GATE push into the immediate or small queue meets a read of the
       builder's payload RAM
     - The push waits. A read comes in the cycle after the mux
       takes a first beat from those queues or after a move, and
       ``gate_ready`` (and ``member_ready`` in the OFDMA build) is low for
       that cycle even with room in the queue. A fixed GATE is not held.
   * - OFDMA: member cancel meets its frame's completion
     - The completion wins in the allocator. A cancel in the cycle the
       completion is taken, or later, is refused, no move is made and the
       member completes with the frame's result.
   * - OFDMA: member cancel comes after its frame has completed and its
       slot has gone to a later member
     - The generation in the cancel differs from the slot's. The cancel is
       refused and counted in ``COUNT_STALE_CANCELS``, and the later member
       keeps its slot and completes with its own frame.
   * - OFDMA: frame verdict meets an entry ready to retire in the monitor
     - The entry waits one cycle, so their events never share a cycle.
   * - OFDMA: damaged-fixed pulse of a reservation frame's verdict meets
       the pulse of a damaged burst
     - The verdict's pulse goes out in the next cycle, so each counts once
       in ``COUNT_DAMAGED_FIXED``.
   * - OFDMA: reservation member GATE meets a full reservation ring (256
       members waiting for their frames to complete)
     - The timeline holds the GATE, and the release behind it, until a
       frame's walk frees room. No member is lost.
   * - OFDMA: reservation frame's completion meets the walk of a dynamic
       frame
     - The completion waits at the allocator until that walk has sent its
       verdict, and the reverse. One frame is walked at a time, in the
       order of the completions.
   * - OFDMA: member result meets a full statistics FIFO
     - The allocator's completion walk and drop reads wait. No result is
       lost.
   * - OFDMA: drop cancel meets four drops waiting for their member read
     - The drop is refused, and the member completes with its frame's
       result, most often missing because its GATE was not sent.
   * - OFDMA: move meets the open frame it left
     - The move does not join it. The allocator closes the frame and asks
       for a new one, placed with the lead extended by 480 TQ.
   * - OFDMA: grant meets 256 frame records or 512 members in use
     - The grant waits at the allocator's input until a frame completion
       has been walked, and the DBA keeps its grants in its output queue.
   * - OFDMA: frame completion meets a frame that is still open
     - The completion waits at the allocator until the frame has closed at
       ``A - frame lead`` and its record is written, which is long before A.
   * - OFDMA: frame answer arrives after the frame's close time
     - The grant that asked still joins the frame, and later grants open a
       new one.
   * - OFDMA: allocator and a release look up an RTT in one cycle
     - The allocator's look-up is taken and the release's waits one cycle.
       Each response goes back to the unit that asked, two cycles after
       its look-up was taken.
   * - OFDMA: dynamic frame meets a reservation block
     - The frame is placed if its tail is at or before the block's start,
       and otherwise passes the block, which moves the tail to the block's
       end. It never joins the reservation frame.
   * - OFDMA: dynamic frame meets the gap between two reservation groups
     - The frame is placed in the gap when the groups' scheduled arrivals
       are at least ``2L + 2 x guard_tq + 3`` TQ apart, the gap the swap
       check asks for at least once per period. A group closer than that
       joins the block of the one before, and the frame passes the block.
   * - OFDMA: reservation frame scheduled between two TQ edges
     - The frame's arrival and expected entry keep A* with its cycle phase,
       and each member's start time is A* - RTT rounded to the nearest TQ,
       so the members arrive within 2 cycles of A*.
   * - OFDMA: reservation member whose LLID is not active at release
     - It sends no GATE and keeps its block range unused. The next member
       of the group pushes the frame's entry if none is pushed yet, and a
       group with no active member pushes nothing.
   * - OFDMA: reservation member GATE late or stale
     - The builder drops it, counts a late one in ``fixed_gate_drop`` and
       sends its drop cancel, which the monitor refuses because the frame's
       entry stays for the other members.

Frame streams
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - data frame from the MAC while a control frame waits
     - The data frame in flight finishes. No new data frame starts until
       the control frame is out. A GATE that turns late meanwhile is moved
       or dropped as at selection, and no new data frame starts while a
       moved GATE is on its way back.
   * - PCS not ready at phase 0 for a control frame
     - The first beat is withdrawn and offered again at the next phase 0,
       unless the GATE has turned late or stale meanwhile. It is then moved
       or dropped as at selection. A moved GATE still goes ahead of the next
       data frame, and after a drop a data frame may go first.
   * - ``us_burst_end_i`` in the cycle of a frame's last beat
     - The frame is complete.
   * - ``us_burst_end_i`` or a new start of frame before a frame's last
       beat
     - The frame is truncated.
   * - ``us_burst_start_i`` before the previous burst's end
     - The previous burst ends.
