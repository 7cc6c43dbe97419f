Adamite-IPE risk gate interface specification
=============================================

The risk gate sits between the strategy logic and order entry. Every order
from the strategy is checked against its product group's limits and either
passed on unchanged or rejected with a reason. Execution reports from order
entry pass through the gate on their way back to the strategy. Each report
releases open quantity and moves positions before it leaves the gate, so the
strategy sees a report only after the gate has applied it. A top-of-book feed
in the engine's update format gives every instrument a reference price for
the price collar. This document defines everything that can be seen at the
ports and registers, fully enough to write a testbench and a reference model
from it.

The gate is a block of its own (``adm_risk_top``). It shares the instrument
numbering and the update format with the implied price engine and nothing
else. Everything runs on one clock (``clk``, 600 MHz in the product) and one
synchronous, active-high reset (``rst``). ``kill_in`` is the only
asynchronous input.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Product
     - Meaning
   * - ``GROUPS``
     - 16
     - Product groups, 1 to 16. Groups run from 0 to ``GROUPS-1``.
   * - ``SLOTS``
     - 1024
     - Order slots, a power of two from 2 to 1024. Slots run from 0 to
       ``SLOTS-1``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1, 1
     - Clock, synchronous reset (active high)
   * - ``s_axis_order_tvalid``, ``s_axis_order_tready``
     - in, out
     - 1, 1
     - Order handshake
   * - ``s_axis_order_tdata``
     - in
     - 128
     - One order per beat
   * - ``m_axis_order_tvalid``, ``m_axis_order_tready``
     - out, in
     - 1, 1
     - Passed order handshake
   * - ``m_axis_order_tdata``
     - out
     - 128
     - A passed order, its beat unchanged
   * - ``m_axis_reject_tvalid``, ``m_axis_reject_tready``
     - out, in
     - 1, 1
     - Reject handshake
   * - ``m_axis_reject_tdata``
     - out
     - 64
     - One beat per rejected order
   * - ``s_axis_exec_tvalid``, ``s_axis_exec_tready``
     - in, out
     - 1, 1
     - Execution report handshake
   * - ``s_axis_exec_tdata``
     - in
     - 64
     - One report per beat
   * - ``m_axis_exec_tvalid``, ``m_axis_exec_tready``
     - out, in
     - 1, 1
     - Applied report handshake
   * - ``m_axis_exec_tdata``
     - out
     - 64
     - Every report after it has been applied, with the gate's flags
   * - ``s_axis_ref_tvalid``, ``s_axis_ref_tready``
     - in, out
     - 1, 1
     - Reference feed handshake
   * - ``s_axis_ref_tdata``, ``s_axis_ref_tlast``, ``s_axis_ref_tdest``
     - in
     - 64, 1, 4
     - Update beat, head or tail, and its group
   * - ``s_axil_*``
     - mixed
     - 12-bit address, 32-bit data
     - AXI4-Lite slave with ``awvalid``, ``awready``, ``awaddr``, ``awprot``,
       ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
       ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``,
       ``rvalid``, ``rready``, ``rdata`` and ``rresp``
   * - ``kill_in``
     - in
     - 1
     - Asynchronous kill request, level sensitive
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while an enabled status bit is set

The order, reject and report streams carry one message per beat and have no
TLAST. Every output port holds its beat stable while TVALID is high and
TREADY low. ``s_axis_ref_tready`` is high in every cycle in which ``rst`` is
low, so the feed is never stalled outside reset.

We number clock edges. The *handshake edge* of a transfer is the rising edge
at which its valid and ready are both high. The timing rules below are given
as distances between such edges.

Instruments and legs
--------------------

Instruments 0 to 20 are numbered as in the Adamite-IPE interface
specification, section "Instruments and entries". Outright *k* is
expiration *k*, and spread (*i*, *j*) with *i* < *j* buys expiration *i* and
sells expiration *j*. An order therefore touches one or two *legs*, each a
group and an expiration with a direction.

.. list-table::
   :header-rows: 1

   * - Instrument
     - Side
     - Legs
   * - outright *k*
     - buy (0)
     - *k* bought
   * - outright *k*
     - sell (1)
     - *k* sold
   * - spread (*i*, *j*)
     - buy (0)
     - *i* bought, *j* sold
   * - spread (*i*, *j*)
     - sell (1)
     - *i* sold, *j* bought

An execution report moves the legs of its own instrument and side in the
same way.

Orders
------

.. list-table:: Order beat (s_axis_order, m_axis_order)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - price
     - Signed limit price in ticks
   * - 55:32
     - quantity
     - Unsigned quantity, 1 or more
   * - 60:56
     - instrument
     - 0 to 20
   * - 61
     - side
     - 0 buy, 1 sell
   * - 63:62
     - reserved
     - Ignored, passed unchanged
   * - 66:64
     - opcode
     - 1 NEW, 2 REPLACE, 3 CANCEL. Every other value is unknown.
   * - 67
     - reserved
     - Ignored, passed unchanged
   * - 71:68
     - group
     - 0 to ``GROUPS-1``
   * - 81:72
     - slot
     - 0 to ``SLOTS-1``
   * - 95:82
     - reserved
     - Ignored, passed unchanged
   * - 127:96
     - tag
     - Returned in a reject, otherwise ignored

The strategy owns the slot numbers. A NEW names a free slot and opens an
order there, and every later REPLACE and CANCEL of that order names the same
slot. A REPLACE changes the price and the quantity of an open order and must
name the same group, instrument and side. A CANCEL uses only its opcode,
slot and tag, and its other fields are ignored.

A passed order leaves on ``m_axis_order`` with its beat unchanged. A
rejected order leaves one beat on ``m_axis_reject``.

.. list-table:: Reject beat (m_axis_reject)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - tag
     - The order's tag
   * - 41:32
     - slot
     - The order's slot field
   * - 43:42
     - reserved
     - 0
   * - 46:44
     - opcode
     - The order's opcode field
   * - 47
     - reserved
     - 0
   * - 51:48
     - group
     - The order's group field
   * - 55:52
     - reserved
     - 0
   * - 60:56
     - reason
     - Reject reason, from the table in "Checks"
   * - 63:61
     - reserved
     - 0

Execution reports
-----------------

.. list-table:: Report beat (s_axis_exec, m_axis_exec)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - quantity
     - Filled quantity of a FILL, ignored otherwise
   * - 24
     - done
     - On a FILL, the order has ended with this fill
   * - 26:25
     - type
     - 0 FILL, 1 OUT, 2 REPLACED, 3 REPLACE_REJECTED
   * - 31:27
     - flags
     - Ignored on s_axis_exec. On m_axis_exec the gate's flags below.
   * - 41:32
     - slot
     - Slot of the order
   * - 51:48
     - group
     - Group of the order
   * - 60:56
     - instrument
     - Instrument of the order
   * - 61
     - side
     - Side of the order
   * - other bits
     - reserved
     - Ignored, passed unchanged

A FILL reports a trade of the order, OUT says that the order has ended
without one (cancelled or expired), and REPLACED and REPLACE_REJECTED answer
a REPLACE. Order entry sends exactly one REPLACED or REPLACE_REJECTED for
every REPLACE that the gate passed, even when the order has ended meanwhile.

Every report leaves on ``m_axis_exec`` after it has been applied, with its
beat unchanged except for bits 31:27.

.. list-table:: Flags on m_axis_exec
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 27
     - release
     - the report freed its slot
   * - 28
     - unexpected
     - the report did not fit the slot's state (see "Reports")
   * - 29
     - overfill
     - a FILL that fits an ``OPEN`` or ``CLOSING`` slot was larger than
       the slot's reservation before it (see "Reports")
   * - 30
     - saturated
     - a position saturated while the report was applied
   * - 31
     - malformed
     - the report's group is ``GROUPS`` or above, its instrument above
       20, or its slot ``SLOTS`` or above

A slot may be named by a NEW once its release has left on ``m_axis_exec``.

Slots and exposure
------------------

Each slot is ``FREE``, ``OPEN`` or ``CLOSING``. A slot that is not free
holds the group, instrument and side of its order, its *leaves* quantity *L*
as order entry last confirmed it, a *replace pending* flag, and while a
replace is pending the requested quantity *P*. The slot's *reservation* is

* *R* = *L* while ``OPEN`` without a pending replace,
* *R* = max(*L*, *P*) while ``OPEN`` with a pending replace,
* *R* = 0 while ``CLOSING`` or ``FREE``.

A ``CLOSING`` slot always has a replace pending. Its order has ended, and the
slot waits for the answer to the replace so that a late answer can never
land on a reused slot.

For every group and expiration the gate keeps the position *p* (signed,
40 bits), the open buy quantity *B* and the open sell quantity *S*
(unsigned, 34 bits). *B* is the sum of *R* over the slots whose order
buys that expiration, and *S* the same for the slots that sell it. The
worst-case long of an expiration is *p* + *B*, and its worst-case short
*S* − *p*.

A buy fill of *f* on a leg adds *f* to its position and a sell fill
subtracts it. A position saturates at −2^39 and 2^39 − 1 instead of
wrapping, and a saturation is an error.

Orders
~~~~~~

The effect of a passed order. A rejected order changes no state.

.. list-table::
   :header-rows: 1

   * - Order
     - Effect when passed
   * - NEW *q*
     - The slot becomes ``OPEN`` with *L* = *q* and no replace pending, and
       each leg reserves *q*.
   * - REPLACE *q*
     - The replace becomes pending with *P* = *q*. *R* rises from *L* to
       max(*L*, *q*), and each leg reserves the rise.
   * - CANCEL
     - Nothing. The slot closes when order entry reports OUT.

So a replace that raises the quantity reserves the increase at once, and one
that lowers it releases the difference only when order entry confirms it.

Reports
~~~~~~~

A report *fits* its slot when the slot is not ``FREE`` and the report's
group, instrument and side equal the slot's. A malformed report (see the
flags) changes nothing and is unexpected. Otherwise:

.. list-table::
   :header-rows: 1

   * - Report
     - Slot state
     - Effect
     - Flags
   * - FILL *f*
     - ``OPEN``, fits
     - Positions move by *f*. *L* becomes max(*L* − *f*, 0) and a pending
       *P* becomes max(*P* − *f*, 0), and the legs release the fall of *R*.
       With done set the fill is then followed by OUT below.
     - overfill if *f* > *R* before the fill
   * - FILL *f*
     - ``CLOSING``, fits
     - Positions move by *f*. The slot does not change and done is ignored.
     - overfill if *f* > 0
   * - FILL *f*
     - ``FREE``, or does not fit
     - Positions move by *f*. No slot changes.
     - unexpected
   * - OUT
     - ``OPEN``, fits
     - The legs release *R*. The slot becomes ``FREE`` (release), or
       ``CLOSING`` with a replace pending.
     -
   * - REPLACED
     - ``OPEN``, fits, replace pending
     - *L* = *P*, the pending flag clears, the legs release the fall of *R*
       (max(*L*, *P*) − *P*).
     -
   * - REPLACED
     - ``CLOSING``, fits
     - The slot becomes ``FREE`` (release).
     -
   * - REPLACE_REJECTED
     - ``OPEN``, fits, replace pending
     - The pending flag clears, the legs release the fall of *R*
       (max(*L*, *P*) − *L*).
     -
   * - REPLACE_REJECTED
     - ``CLOSING``, fits
     - The slot becomes ``FREE`` (release).
     -
   * - OUT, REPLACED, REPLACE_REJECTED
     - any other case
     - Nothing.
     - unexpected

Positions always follow the report's own instrument and side, because a
fill is real even when the gate does not expect it. A done FILL on an
``OPEN`` slot with a replace pending leaves it ``CLOSING``. A FILL on an
``OPEN`` slot can leave *L* = 0 with the slot still ``OPEN``; it frees on
OUT. A report whose position saturates also gets the saturated flag.

Software position adjustments
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software adds a signed 32-bit amount to the position of one group and
expiration through ``POS_SELECT`` and ``POS_ADJUST``. The adjustment is a
transaction like an order or a report and takes effect in acceptance order,
so a fill that races a start-of-day load is never lost. Its saturation is an
error like a report's.

Checks
------

A CANCEL always passes, whatever its fields and its slot's state, because
cancels only remove risk and the gate may not know an order that order entry
still holds. A NEW or a REPLACE is checked in the order of the table, and the
first failing check gives the reason. Each check sees the state left by every
transaction accepted before it.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Rejected when
   * - 1
     - ``OPCODE``
     - the opcode is unknown (also for a beat with opcode 0 or 4 to 7)
   * - 2
     - ``GROUP``
     - the group field is ``GROUPS`` or above
   * - 3
     - ``INSTRUMENT``
     - the instrument is above 20
   * - 4
     - ``ZERO_QTY``
     - the quantity is 0
   * - 5
     - ``SLOT_RANGE``
     - the slot field is ``SLOTS`` or above
   * - 6
     - ``SLOT_BUSY``
     - a NEW names a slot that is not ``FREE``
   * - 7
     - ``NOT_OPEN``
     - a REPLACE names a slot that is not ``OPEN``
   * - 8
     - ``MISMATCH``
     - a REPLACE's group, instrument or side differ from its slot's
   * - 9
     - ``PENDING``
     - a REPLACE names a slot with a replace pending
   * - 10
     - ``KILL``
     - the global kill is on (see "Kill")
   * - 11
     - ``GROUP_KILL``
     - the group's kill bit is set
   * - 12
     - ``DISABLED``
     - the instrument's bit in the group's mask is clear
   * - 13
     - ``MAX_QTY``
     - the quantity is above the group's maximum order quantity
   * - 14
     - ``COLLAR``
     - the price is outside the collar around the reference
   * - 15
     - ``NO_REF``
     - the group has no reference for the instrument and requires one
   * - 16
     - ``POSITION``
     - a leg whose reservation the order raises would pass its limit
   * - 17
     - ``THROTTLE``
     - the group's token bucket is empty

Price collar
~~~~~~~~~~~~

The reference for a buy is the direct ask of the order's instrument, or the
direct bid when there is no ask. For a sell it is the direct bid, or the ask
when there is no bid. A direct quote exists when the reference feed has
committed it with a quantity above 0 and the group's feed state is ``LIVE``.
A buy passes at a price at or below the reference plus the group's band, and
a sell at or above the reference minus the band, computed exactly (34-bit
signed). With no reference, the order fails with ``NO_REF`` when the group
requires a reference and skips the collar when it does not.

For example, with a direct ask of 100, no bid and a band of 5, a buy at 105
passes and one at 106 fails, and a sell is collared against the ask too, so
it passes at 95 and fails at 94.

Position
~~~~~~~~

A NEW raises each leg's reservation by *q*. A REPLACE raises it by
max(*q* − *L*, 0), and one that lowers the quantity or changes only the
price raises nothing. On every leg with a rise *r* above 0, a bought leg
needs *p* + *B* + *r* ≤ long limit and a sold leg *S* − *p* + *r* ≤ short
limit, with the group's limits (unsigned 32 bits) and exact arithmetic. A
leg without a rise is not checked, so an order that lowers risk passes even
above a lowered limit.

Throttle
~~~~~~~~

Each group has a token bucket with a burst size (0 to 255 tokens) and a
refill period (cycles, 0 to 65,535). A period of 0 turns the throttle off.
A NEW or REPLACE that passes every other check takes one token and is
rejected with ``THROTTLE`` when the bucket is empty. A write of the group's
``G_THROTTLE`` register that takes effect at edge *W* fills the bucket to the
burst size at *W* and adds one token at every edge *W* + *k* × period
(*k* ≥ 1). An order accepted at edge *E* sees every refill at an edge up
to *E* and every token taken by orders accepted before it. A refill that
would lift the bucket above the burst size is lost, and an order accepted at
edge *E* takes its token before the refill at *E* + 1 is added. After reset
the period is 0 and the bucket is empty.

Kill
~~~~

The global kill is on while ``CONTROL.KILL`` is set or ``kill_in`` is high.
Reset sets ``CONTROL.KILL``, and only software clears it. When
``CONTROL.KILL_ON_ERROR`` is set, every error (overfill, unexpected,
saturation, by a report or an adjustment) also sets ``CONTROL.KILL`` at
the edge given in "Acceptance order and timing", judged by the value of
``KILL_ON_ERROR`` in force just before that edge.

Acceptance order and timing
---------------------------

The gate takes at most one transaction per cycle across ``s_axis_order``,
``s_axis_exec`` and software position adjustments, and transactions take
effect in the order of their acceptance. When both streams are valid and
can be taken, they alternate: the one not taken at the last handshake of
either stream goes first, and after reset an order goes first. An order can be taken while both ``m_axis_order``
and ``m_axis_reject`` have room for every order in flight, and a report
while ``m_axis_exec`` has room for every report in flight, so a stalled
``m_axis_reject`` stops orders and lets reports flow, and a stalled
``m_axis_exec`` stops reports and lets orders flow. The exact cycle in which
a stream is stopped is not specified.

The choice between the streams is made in the cycle itself, so
``s_axis_order_tready`` depends on ``s_axis_exec_tvalid`` and
``s_axis_exec_tready`` on ``s_axis_order_tvalid`` with no register between.
Both valids must therefore arrive early enough in the cycle for the source
of the other stream to see its ready.

Every passed order leaves on ``m_axis_order`` and every rejected one on
``m_axis_reject`` in acceptance order. Every report leaves on
``m_axis_exec`` in acceptance order.

The following distances fix what an order accepted at edge *E* sees.

.. list-table::
   :header-rows: 1

   * - Event
     - The order sees it when
   * - an order, report or adjustment accepted at edge *A*
     - *A* < *E*
   * - a register write whose later AW or W handshake is at edge *H*
     - *H* + 1 ≤ *E* (the write takes effect at edge *H* + 1)
   * - a reference update whose tail handshake is at edge *T*
     - *T* + 1 ≤ *E*
   * - ``kill_in`` first sampled high (or low) at edge *K*
     - *K* + 1 ≤ *E*
   * - the error kill of a report accepted at edge *X*
     - *X* + 5 ≤ *E*
   * - the error kill of an adjustment accepted at edge *J*
     - *J* + 5 ≤ *E*

The counters and sticky ``STATUS`` bits of a transaction accepted at edge
*X* change at edge *X* + 5, with its error kill, and ``irq`` changes at the
same edge, so it is first seen high at edge *X* + 6. ``STATUS`` bit 3
follows ``kill_in`` at the distance of the table. Reset clears the
``kill_in`` synchronizer, and the first edge with ``rst`` low samples the
pin again. So ``kill_in`` held high through a reset whose first edge with
``rst`` low is *F* is first sampled at *K* = *F*, and bit 3 reads 0 until
then.

A read whose AR handshake is at edge *E* returns a written register as an
order accepted at *E* sees it, so with the new value from *H* + 1. A
``STATUS`` read whose AR handshake is at edge *E* returns in bit 3 the
level that an order accepted at *E* sees. In the case above a read at *F*
returns bit 3 clear and one at *F* + 1 returns it set.

A position adjustment whose write takes effect at edge *H* + 1 is accepted
at that edge, and neither stream is accepted there. Its write response comes
after it has been applied. Register writes never meet an order on one state
otherwise: an order reads the configuration of its group as it stands at its
acceptance.

Reference feed
--------------

``s_axis_ref`` carries the engine's two-beat update, with the formats,
framing, sequence check and group state rules of the Adamite-IPE interface
specification, sections "Update stream", "Framing" and "Group state
machine". The gate does not speculate. A committed update sets the direct
quote of its instrument and side to its price, or removes it when its
quantity is 0, and a snapshot start that commits first clears every quote of
its group. After reset every group is ``STALE`` with no quotes. A group that
is not ``LIVE`` has no reference.

Per group the gate counts every dropped packet in ``REF_DROPS``, whatever
the cause. A packet dropped by the beat handshaken at edge *T* counts for
reads whose AR handshake is at *T* + 2 or later. A packet that cannot be
attributed to a group is dropped and not counted.

Registers
---------

The register block is 4 KiB of 32-bit registers, accessed by aligned 32-bit
reads and writes. ``wstrb``, ``awprot`` and ``arprot`` are ignored. A read
of an address that is not in the map, or a write to one that is not
writable, returns ``SLVERR`` and changes nothing, as does a write of a value
outside a field's range where the table gives one. Counters are 32 bits,
wrap, and are cleared only by reset.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - R
     - 0x52534B31
     - Block identifier
   * - 0x004
     - ``INFO``
     - R
     -
     - ``GROUPS`` in 7:0, log2(``SLOTS``) in 11:8
   * - 0x008
     - ``CONTROL``
     - RW
     - 0x1
     - 0 ``KILL``, 1 ``KILL_ON_ERROR``
   * - 0x00C
     - ``STATUS``
     - R, W1C
     - 0x0
     - Sticky: 0 overfill, 1 unexpected, 2 saturation. Bit 3 is the
       synchronized ``kill_in`` level (read only).
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - Bits 2:0 enable the sticky bits of ``STATUS`` onto ``irq``
   * - 0x014
     - ``CANCELS``
     - R
     - 0
     - CANCELs passed
   * - 0x018
     - ``REPORTS``
     - R
     - 0
     - Reports accepted, malformed ones included
   * - 0x01C
     - ``OVERFILLS``
     - R
     - 0
     - Reports with the overfill flag
   * - 0x020
     - ``UNEXPECTED``
     - R
     - 0
     - Reports with the unexpected flag
   * - 0x024
     - ``SATURATIONS``
     - R
     - 0
     - Reports and adjustments that saturated a position
   * - 0x030
     - ``POS_SELECT``
     - RW
     - 0x0
     - Group in 3:0 (below ``GROUPS``), expiration in 10:8 (0 to 5)
   * - 0x034
     - ``POS_ADJUST``
     - W
     -
     - Signed amount added to the selected position
   * - 0x038, 0x03C
     - ``POS_LO``, ``POS_HI``
     - R
     -
     - Selected position, bits 31:0 and sign-extended bits 63:32
   * - 0x040, 0x044
     - ``BUY_LO``, ``BUY_HI``
     - R
     -
     - Selected *B*, bits 31:0 and 63:32
   * - 0x048, 0x04C
     - ``SELL_LO``, ``SELL_HI``
     - R
     -
     - Selected *S*, bits 31:0 and 63:32
   * - 0x080 + 4 × *r*
     - ``REJECTS`` *r*
     - R
     - 0
     - Orders rejected with reason *r* (1 to 17)

.. list-table:: Group registers at 0x100 + 0x40 × group
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x00
     - ``G_CTRL``
     - RW
     - 0x0
     - 0 ``KILL``, 1 ``REF_REQUIRED``
   * - 0x04
     - ``G_MASK``
     - RW
     - 0x1FFFFF
     - Bit *i* enables instrument *i*
   * - 0x08
     - ``G_MAX_QTY``
     - RW
     - 0
     - Maximum order quantity (24 bits)
   * - 0x0C
     - ``G_BAND``
     - RW
     - 0
     - Collar band in ticks (unsigned)
   * - 0x10
     - ``G_LONG``
     - RW
     - 0
     - Long limit (unsigned)
   * - 0x14
     - ``G_SHORT``
     - RW
     - 0
     - Short limit (unsigned)
   * - 0x18
     - ``G_THROTTLE``
     - RW
     - 0x0
     - Burst in 7:0, period in 31:16
   * - 0x1C
     - ``G_REF_STATE``
     - R
     - 0
     - Reference feed state: 0 ``STALE``, 1 ``SYNC``, 2 ``LIVE``
   * - 0x20
     - ``G_PASSED``
     - R
     - 0
     - NEWs and REPLACEs passed
   * - 0x24
     - ``G_REJECTED``
     - R
     - 0
     - NEWs and REPLACEs rejected (with a group field below ``GROUPS``).
       Orders with an unknown opcode are not counted.
   * - 0x28
     - ``G_REF_DROPS``
     - R
     - 0
     - Reference packets dropped

Group registers of groups ``GROUPS`` and above are not in the map. Bits
outside a field read as 0 and are ignored on a write, with two exceptions
that return ``SLVERR`` and change nothing: a ``G_MAX_QTY`` write above
0xFFFFFF and a ``POS_SELECT`` write whose group or expiration is out of
range. Writing ``STATUS`` bit 3 has no effect.

Reading ``POS_LO``, ``BUY_LO`` or ``SELL_LO`` captures the whole value of
the selected leg, and the matching ``_HI`` register returns the upper half
of that capture (0 before the first capture after reset). A read of
``POS_ADJUST`` returns ``SLVERR``. A position read returns the state after every transaction
decided before it, so it is exact once the gate is quiet.

When a hardware set and a software write meet on ``CONTROL.KILL`` or a
``STATUS`` bit at one edge, the bit ends set. An error at the edge at which a
write of ``KILL_ON_ERROR`` takes effect is judged by the old value. A counter read in the cycle it
counts returns either value.

Reset
-----

A reset frees every slot, clears every position and open quantity, sets
``CONTROL.KILL``, returns every register to its reset value, empties every
bucket, clears every counter and makes every reference group ``STALE``
with no quotes. Orders, reports and adjustments accepted but not yet sent
are lost, and so is a register write not yet answered. The gate cannot know
what order entry still holds after a reset, so software loads the
positions, the strategy cancels what it had open, and trading resumes once
software clears the kill. A slot that may have held an order before the
reset must not be named by a NEW until the report that ends that order
(an OUT or a done FILL, which arrives flagged unexpected) has left on
``m_axis_exec``, because that report would otherwise release the new
order's reservation.

While ``rst`` is high every TREADY and TVALID of the gate, ``awready``,
``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low, and ``irq`` is
low. A transfer offered in the first cycle after reset is accepted and
handled normally.

Clock integration
-----------------

The port timing of the gate counts from the clock at its own registers, not
at its ``clk`` pin, as for any hard macro. The chip's clock tree must
therefore be balanced to the gate's clock insertion delay, which the gate's
timing model publishes. Every register outside the gate that drives one of
its inputs or takes one of its outputs must see each clock edge within 25 ps
of the gate's reference register, which is one of its own registers. The
25 ps are the clock uncertainty on hold. On setup they are half of the 50 ps
uncertainty, and the other half is jitter.

The figures of the reference layout (``make pnr-risk``) are below. Those of
a delivered layout come with its timing model.

.. list-table::
   :header-rows: 1

   * - Corner
     - Gate registers, earliest to latest (ps)
     - Reference register, early and late (ps)
     - Outside registers must see the clock within (ps)
   * - Slow (WC)
     - 273.7 to 337.8
     - 287.1 and 316.4
     - 262.1 to 341.4
   * - Fast (BC)
     - 163.8 to 209.6
     - 173.1 and 191.8
     - 148.1 to 216.8

Within that window every path through a port has 550 ps outside the gate at
the slow corner: from the outside register's clock edge to the input pin, or
from the output pin to the outside register's setup time. A path from an
input to an output with no register between, such as the one from
``s_axis_exec_tvalid`` to ``s_axis_order_tready``, has both budgets. The
outside registers must have a clock-to-output of at least 32 ps and a hold
time of at most 17 ps at the fast corner. ``kill_in`` is asynchronous and
goes only to its synchronizer, so it has no timing relation to ``clk``.

Performance
-----------

These are the targets. The README gives the measured figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Clock
     - 600 MHz in the ASAP7 reference flow
   * - Latency
     - at most 8 cycles from an order's handshake to TVALID of its beat on
       ``m_axis_order`` or ``m_axis_reject``, with both ready
   * - Throughput
     - one order per cycle while ``s_axis_exec`` is idle, for any mix of
       slots and instruments, back-to-back orders on one leg included
   * - Shared throughput
     - at least one order every two cycles while ``s_axis_exec`` is valid in
       every cycle and software adjusts no position
   * - Size
     - 1,024 slots and 16 groups
