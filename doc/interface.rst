Adamite-IPE interface specification
===================================

Adamite-IPE turns a stream of direct top-of-book updates for Treasury futures
expirations and their calendar spreads into a stream of implied quotes. One
instance serves up to 16 product groups. Each group has six expirations and
the 15 calendar spreads among them, and the engine publishes the best implied
bid and ask for every one of those 21 instruments whenever its direct book
changes. This document defines everything that can be seen at the ports and
registers. A testbench and a reference model can be written from it alone.

Everything runs on one clock (``clk``, 600 MHz in the product) and one
synchronous, active-high reset (``rst``).

Ports
-----

The block has one parameter, ``GROUPS`` (number of product groups, 16 in the
product, 4 for the formal proofs). Group numbers run from 0 to ``GROUPS-1``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high
   * - ``instance_id``
     - in
     - 4
     - Instance number copied into every quote. Must be static.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - Update stream handshake
   * - ``s_axis_tdata``
     - in
     - 64
     - Update beat, head or tail
   * - ``s_axis_tlast``
     - in
     - 1
     - Low on a head beat, high on a tail beat
   * - ``s_axis_tdest``
     - in
     - 4
     - Group number, the same on both beats of an update
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - Quote stream handshake
   * - ``m_axis_tdata``
     - out
     - 128
     - One quote per beat
   * - ``m_axis_tlast``
     - out
     - 1
     - High on every beat
   * - ``s_axil_*``
     - mixed
     - 12-bit address, 32-bit data
     - AXI4-Lite slave with ``awvalid``, ``awready``, ``awaddr``, ``awprot``,
       ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
       ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``,
       ``rvalid``, ``rready``, ``rdata`` and ``rresp``
   * - ``launch_trace_valid``
     - out
     - 1
     - Pulses for one cycle on every launch grant
   * - ``launch_trace_group``
     - out
     - 4
     - Group of the grant, valid with ``launch_trace_valid``

``s_axis_tready`` is high in every cycle in which ``rst`` is low, so the
update stream is never stalled outside reset. ``m_axis_tvalid``,
``s_axis_tready``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid`` and ``s_axil_rvalid`` are low in every cycle in which
``rst`` is high.

Instruments and entries
-----------------------

Expirations are numbered 0 to 5, with 0 the front month. Outright *k* is
instrument *k*. The spread (*i*, *j*) with *i* < *j* buys expiration *i* and
sells expiration *j*, is priced front minus back, and is instrument 6 plus its
position in the list below.

.. list-table::
   :header-rows: 1

   * - Instrument
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
     - 17
     - 18
     - 19
     - 20
   * - Spread
     - 0-1
     - 0-2
     - 0-3
     - 0-4
     - 0-5
     - 1-2
     - 1-3
     - 1-4
     - 1-5
     - 2-3
     - 2-4
     - 2-5
     - 3-4
     - 3-5
     - 4-5

Side 0 is the bid and side 1 the ask. An entry is 2 × instrument + side, from
0 to 41. The same numbering names a direct quote in the book and an implied
quote on m_axis.

Update stream
-------------

An update is two beats: a head with TLAST low followed by a tail with TLAST
high, both carrying the group in TDEST.

.. list-table:: Head beat (TLAST low)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - price
     - Signed price in ticks
   * - 55:32
     - quantity
     - Unsigned quantity. Zero removes the quote.
   * - 60:56
     - instrument
     - 0 to 20. A larger value makes the packet malformed.
   * - 61
     - side
     - 0 bid, 1 ask
   * - 62
     - snapshot
     - The update belongs to a snapshot
   * - 63
     - reserved
     - Ignored

.. list-table:: Tail beat (TLAST high)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - sequence
     - Per-group sequence number
   * - 32
     - start
     - First update of a snapshot
   * - 33
     - end
     - Last update of a snapshot
   * - 34
     - error
     - Upstream error, the update must not be used
   * - 63:35
     - reserved
     - Ignored

The start and end flags have a meaning only when the head's snapshot flag is
set. We call an update a *snapshot start* when its head has the snapshot flag
and its tail the start flag, and a *snapshot end* when its head has the
snapshot flag and its tail the end flag. One update can be both.

A direct quote with quantity 0 is absent. An update replaces the entry's
price and quantity, so an update with quantity 0 removes the quote.

Framing
~~~~~~~

Ingress expects a head. A beat with TLAST low is taken as a head and ingress
then expects a tail. In that state:

* A beat with TLAST high is the tail of the open packet. If its TDEST differs
  from the head's, the packet is malformed.
* A beat with TLAST low ends the open packet as malformed and is itself taken
  as the head of a new packet. A lost tail in one group therefore never
  swallows another group's update.

A beat with TLAST high while a head is expected is malformed and dropped on
its own. A head whose instrument is above 20 makes its packet malformed.
A beat whose TDEST is ``GROUPS`` or above cannot be attributed to a group: a
packet whose head has such a TDEST is dropped at its tail and counted in the
``UNROUTED`` register, as is a lone TLAST-high beat with such a TDEST and a
packet whose head has such a TDEST and is broken by the next head. Every
other malformed packet is counted in the ``FRAMING`` register of the group of
its head (of its only beat, for a lone tail).

Validation of a complete packet, in this order:

#. Malformed (TDEST change, instrument above 20): dropped, ``FRAMING``.
#. Upstream error flag: dropped, ``ERRORS``.
#. The group state machine below.

A dropped packet never consumes a sequence number and never changes the
group's state or book. If the update was real, the next one shows a gap.

Group state machine
~~~~~~~~~~~~~~~~~~~

Each group has a state (``STALE``, ``SYNC`` or ``LIVE``), an expected
sequence, the sequence of its last commit and the sequence of its last
event. An event is a commit, or a gap that makes the group leave ``LIVE`` or
``SYNC``. After reset every group is ``STALE``, its book is empty, its
sequences are 0 and it has *no history*. The first event gives it history.

Sequences compare in 32-bit serial arithmetic. A sequence *s* is *after*
the group's last event *l* when (*s* − *l*) mod 2^32 is non-zero with bit 31
clear. In ``LIVE`` and ``SYNC`` a tail is *in sequence* when *s* is *l* + 1,
a *gap* when *s* is after *l* but not in sequence, and *old* otherwise. A
snapshot start is *new* when the group has no history or *s* is after *l*.
Every event's sequence is therefore after the one before it. For example,
with *l* = 0x72 a tail of 0x80000071 is a gap and one of 0x80000072 is old.

A committed update writes its entry to the group's book and sets the last
commit and last event to *s*. A snapshot start that commits first clears the
whole book of its group and then writes its own entry.

.. list-table:: Transitions for a validated packet
   :header-rows: 1

   * - State
     - Packet
     - Action
     - Next state
     - Counter
   * - any
     - snapshot start, new
     - clear the book, commit
     - ``LIVE`` if it is also a snapshot end, else ``SYNC``
     -
   * - any
     - snapshot start, not new
     - drop
     - unchanged
     - ``DUPLICATES``
   * - ``LIVE``
     - in sequence
     - commit
     - ``LIVE``
     -
   * - ``LIVE``
     - old
     - drop
     - ``LIVE``
     - ``DUPLICATES``
   * - ``LIVE``
     - gap
     - drop, last event = *s*
     - ``STALE``
     - ``GAPS``
   * - ``SYNC``
     - in sequence, snapshot end
     - commit
     - ``LIVE``
     -
   * - ``SYNC``
     - in sequence, not a snapshot end
     - commit
     - ``SYNC``
     -
   * - ``SYNC``
     - old
     - drop
     - ``SYNC``
     - ``DUPLICATES``
   * - ``SYNC``
     - gap
     - drop, last event = *s*
     - ``STALE``
     - ``GAPS``
   * - ``STALE``
     - anything but a snapshot start
     - drop
     - ``STALE``
     - ``STALE``

The first row is checked before the sequence. A complete snapshot that starts
right after a loss therefore rebuilds the group in every state, and a
snapshot broken by a gap is ignored until the next one starts. In ``LIVE`` an
in-sequence update with the snapshot flag but without the start flag is an
ordinary commit, and a snapshot end has no further effect. Feeds keep a
group's sequence increasing across a gap and the snapshot that follows it.

Implied quotes
--------------

Prices are signed 32-bit ticks and quantities 24-bit. The engine computes,
for every entry of every group, the best implied quote from the group's
direct book.

Candidate paths
~~~~~~~~~~~~~~~

The table uses bid(*x*) and ask(*x*) for direct quotes. For a spread leg we
write conv(*a*→*b*) for the price of converting a position in expiration *a*
into one in *b* on the side being built. For an implied bid (buying),
conv(*a*→*b*) = −ask(*a*, *b*) when *a* < *b* and +bid(*b*, *a*) when *a* >
*b*. For an implied ask (selling), conv(*a*→*b*) = −bid(*a*, *b*) when *a* <
*b* and +ask(*b*, *a*) when *a* > *b*.

.. list-table::
   :header-rows: 1

   * - Target
     - Generation
     - Paths
     - Legs
     - Price of the implied bid (ask: swap bid and ask)
   * - Outright *i*
     - 1
     - each *j* ≠ *i* (5)
     - outright *j*, spread of *j* and *i*
     - bid(*j*) + conv(*j*→*i*)
   * - Outright *i*
     - 2
     - each *j* ≠ *i*, *k* ∉ {*i*, *j*} (20)
     - outright *j*, spread of *j* and *k*, spread of *k* and *i*
     - bid(*j*) + conv(*j*→*k*) + conv(*k*→*i*)
   * - Spread (*i*, *j*)
     - 1
     - one
     - outrights *i* and *j*
     - bid(*i*) − ask(*j*)
   * - Spread (*i*, *j*)
     - 2
     - each *k* ∉ {*i*, *j*} (4)
     - spread of *i* and *k*, spread of *k* and *j*
     - sbid(*i*, *k*) + sbid(*k*, *j*)

For the spread's implied ask the generation-1 price is ask(*i*) − bid(*j*).
In the generation-2 row, sbid(*a*, *b*) is bid(*a*, *b*) when *a* < *b* and
−ask(*b*, *a*) when *a* > *b*, and for the implied ask sask(*a*, *b*) is
ask(*a*, *b*) when *a* < *b* and −bid(*b*, *a*) when *a* > *b*.

Examples with outright 2's implied bid: through outright 4 it is bid(4) +
bid(2,4), through outright 0 it is bid(0) − ask(0,2), and through 0 and 3 it
is bid(0) − ask(0,3) + bid(2,3).

Validity and choice
~~~~~~~~~~~~~~~~~~~

A path is valid when every leg is present, its generation is within the
group's generation limit, and its exact price lies within the signed 32-bit
range (−2^31 to 2^31 − 1). The sum is formed exactly, so the outcome never
depends on the order of the additions. A leg is present when its quote is in
the book with non-zero quantity and its instrument lies within the group's
expiration count *n*: an outright *k* needs *k* < *n*, a spread (*i*, *j*)
needs *j* < *n*.

The quantity of a path is the minimum of its legs' quantities. Implieds are
built only from direct quotes.

Among the valid paths of an entry the best one wins: the highest price for a
bid, the lowest for an ask, then fewer legs, then the lower *leg key*. The
leg key is the list of the legs' instrument numbers in ascending order,
compared element by element. With this numbering a generation-1 path always
beats a generation-2 path at the same price.

The winner becomes the entry's implied quote unless one of these holds, in
which case the entry is absent. A suppressed winner is never replaced by the
next path.

* It locks or crosses the direct opposite side of its own instrument: an
  implied bid at or above the direct ask, or an implied ask at or below the
  direct bid, where that direct quote is present in the sense above.
* The entry's bit in the group's eligibility mask is clear (``BID_MASK`` for
  bids, ``ASK_MASK`` for asks, bit *x* for instrument *x*).
* The group is not ``LIVE``.

The quote carries the generation (1 or 2) and the leg count (2 or 3) of its
path. A spread from two outrights is generation 1 with 2 legs, a spread from
two spreads generation 2 with 2 legs.

With the generation limit at 0 every entry is absent. Instruments outside the
expiration count have no implied quote. Direct updates to them are still
stored, so raising the count again brings them back.

Launches and stamps
~~~~~~~~~~~~~~~~~~~

The engine recomputes a group in a *launch*. A launch reads the group's book,
state and configuration at one instant (its snapshot) and produces all 42
entries. Any number of events between two snapshots coalesce into one launch,
and no event is lost: every commit, gap and configuration write is followed
by a launch whose snapshot reflects it. The launch's *stamp* is the sequence
of the group's last event at the snapshot.

An update is reflected in quotes only after its tail has been validated. A
dropped update never influences a quote, even though the engine may start
work on it when its head arrives.

The reference model's implied for entry *e* of group *g* at stamp *s* is the
result of the rules above applied to *g*'s book and state just after its
event with sequence *s*, with the configuration in force at the snapshot. For
a gap, the state is ``STALE`` and every entry is absent.

Quote stream
------------

.. list-table:: Quote beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - price
     - Implied price, 0 on a delete
   * - 55:32
     - quantity
     - Implied quantity, at least 1, 0 on a delete
   * - 60:56
     - instrument
     - 0 to 20
   * - 61
     - side
     - 0 bid, 1 ask
   * - 62
     - delete
     - The entry's implied quote is withdrawn
   * - 63
     - reserved
     - 0
   * - 67:64
     - group
     -
   * - 71:68
     - instance
     - ``instance_id``
   * - 73:72
     - generation
     - 1 or 2, 0 on a delete
   * - 75:74
     - legs
     - 2 or 3, 0 on a delete
   * - 95:76
     - reserved
     - 0
   * - 127:96
     - stamp
     - Stamp of the launch the quote comes from

Conflation
~~~~~~~~~~

The engine keeps, for every entry, the latest value a launch produced and
the last value it sent. A quote is sent only for an entry whose latest value
differs from its last sent value in price, quantity, generation, legs or
presence. An entry never sent, or last sent as a delete, counts as absent.
Then:

* A changed entry is sent once with its latest value. If a newer launch
  changes it again before it is sent, only the newer value is sent.
* If a newer launch brings it back to the last sent value before it is sent,
  nothing is sent.
* An entry that was last sent present and becomes absent is sent as a
  delete. This includes every sent entry of a group that leaves ``LIVE``, of
  an instrument outside a reduced expiration count, and of a mask bit
  cleared.
* A quote's stamp is the stamp of the launch whose value it carries. Per
  entry, a quote never carries the stamp of an earlier event of its group
  than the quote before it.
* Once the input stops, every entry's last sent value equals its latest
  value, which is the model's implied at the group's last event with the
  configuration in force.

A quote counts as sent when egress picks it, which is a few cycles before it
is offered on m_axis. Egress picks only while ``m_axis_tready`` is high or
nothing waits for the port, so when the port stalls at most five picked
quotes (the one offered and four behind it) wait, and nothing more is picked
until ``m_axis_tready`` returns. A picked quote goes out unchanged even if a
newer value for its entry arrives meanwhile. The newer value is then sent
after it, or nothing is sent if the newer value equals the picked one. A
beat offered on m_axis is held until accepted. The engine never drops or
reorders a picked quote.

Order of quotes
~~~~~~~~~~~~~~~

Groups with unsent entries are served round robin, one quote per turn. A
group is not served while a launch is writing its results, so the entries one
launch changes are all known before the first of them is sent. Within a group
the unsent entries are sent in ascending entry number, cyclically, starting
after the entry the group sent last (from entry 0 after reset). With updates
paced so that each group's quotes are all sent before its next update, a
group's quote sequence therefore does not depend on the traffic of other
groups.

Scheduling
----------

The engine grants at most one launch every six cycles, a *slot*. While any
group can be granted, grants follow each other exactly six cycles apart, so
under load a slot and a grant are the same thing. A group is *requesting*
when it has an event (commit, gap or configuration write) not yet reflected
by a snapshot, or when it has an update in flight that opened a
speculation and the group has not been granted since that head. An update
opens a speculation when its head has
no snapshot flag, an instrument of 20 or below and a group below
``GROUPS``, arrives while the group is ``LIVE``, and does not itself end a
packet that had opened one (a head where a tail was expected). The update
stays in flight until its tail, or the beat that ends its packet, is
accepted. Every grant is shown on the launch trace port. A head accepted two
or more cycles before a grant shows on the trace port is in flight at that
grant, and one accepted later may or may not be. Grants are work-conserving
and weighted by each group's weight *w* (1 to 8).

* With equal weights the grants are round robin, so a requesting group is
  granted within ``GROUPS`` slots.
* Over any 256 consecutive slots in which every group is continuously
  requesting, each group is granted within 2 slots of 256 × *w* / Σ*w*,
  where Σ*w* is the sum of all weights, provided no group's share is above
  one half. A group is never granted in two consecutive slots, so a share
  above one half cannot be given. When only some groups request, the others'
  positions are skipped and the requesting groups get more than their share,
  and the service bound below is what holds.
* A weight change takes effect from the group's next launch. The calendar is
  then rebuilt, which takes at most 3 × Σ*w* + 3 cycles with the new weights,
  and the order of grants changes at the first round boundary after the
  rebuild. A change made during a rebuild waits for that rebuild's switch and
  is applied by the next one.

Service bound
~~~~~~~~~~~~~

The grants follow the calendar in force, of *W* = Σ*w* positions in which
each group holds *w* positions. The group's *c*-th position (counting from
0) lies at or after *c* × *W* / *w* and before (*c* + 1) × *W* / *w*. In
every slot the walk grants the first position from its pointer whose group
can be granted, and moves the pointer past it.

A group is *loading* from its grant to its snapshot, seven cycles in all,
and is never granted then. A group that is loading and requesting when the
walk passes its position is *owed* a slot. An owed group is granted before
the walk, the lowest group number first, as soon as it can be granted. The
debt is a flag, not a count, and it is cleared when the group is granted or
is not requesting at a grant, so at most two groups are owed at once.

A launch carries its group's speculation when it was granted for an update
in flight while the group had no event waiting, and that update's tail is
accepted five or more cycles after the grant shows on the trace port. The
group is then *held* from the grant until two cycles after the tail is
accepted, and cannot be granted meanwhile. The commit of that update comes
after the launch's snapshot, so it is an event of its own, and the group is
launched once more with the same book (its quotes are then unchanged and
nothing is sent). A grant while the group had an event waiting does not
carry the speculation but takes it all the same, so the update asks for
nothing more until its tail, whose commit is then an event like any other. A group is *waiting* in every
cycle in which it is requesting and is neither loading nor held.

While a group of weight *w* waits, at most *D* + 2 launches are granted to
other groups before its own grant, where

* *D* = min(*W* − *w*, ⌈2*W* / *w*⌉ − 2) for a wait within one calendar, and
* *D* = ⌊*W* / *w*⌋ + ⌈*W*′ / *w*′⌉ − 2 for a wait in which the calendar
  switches from weights (*W*, *w*) to (*W*′, *w*′).

*D* counts the other groups' positions that the walk can pass before it
reaches the group, and the two further grants are the owed groups. The
switch cannot be seen at the ports, so where it is unknown whether a wait
crossed it, the larger bound applies.

The grant of the waiting group, seen on the launch trace port, comes at most
6 × (*D* + 3) cycles after the first cycle of its wait. An event of the group
in cycle *t* is reflected by a snapshot by cycle *t* + 6 × (*D* + 4) + 1,
unless the group's own speculation holds it meanwhile. For example, with weights
(8, 1, 1, …, 1) at 16 groups *W* is 23, so group 0 waits for at most 6 other
grants and 42 cycles, and every other group for at most 24 grants and 150
cycles.

A group's own held speculation adds the time until its tail arrives, and
the wait starts again when the hold ends. When the commit gate drops a
launch (its update dropped, or its tail still outstanding when the first
results reach the gate), the group requests again from the seventeenth
cycle after that launch's grant, and the wait starts again there. Its events
taken by the dropped snapshot count as not reflected again from that cycle.
The group requests then even when that snapshot took no event, so a dropped
launch is always followed by one more launch of its group. Only a launch that carries a speculation can be dropped,
so this too is part of the group's own hold. Another group's speculation changes nothing in this bound, because a
speculative launch takes that group's own calendar position like any other
launch.

Configuration and status registers
----------------------------------

The AXI4-Lite port accepts a write when AWVALID and WVALID are both high and
BVALID is low, and answers it with one B beat. It accepts a read when ARVALID
is high, RVALID is low and no read was accepted in the cycle before. One
write and one read can be in progress at once. Address bits 1:0, WSTRB,
AWPROT and ARPROT are ignored, and a write always writes the whole register.
Responses are OKAY or SLVERR. A refused write changes nothing. A read of an
unmapped address returns 0 with SLVERR.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x41444D10
     - Block identifier
   * - 0x004
     - ``INFO``
     - RO
     - see text
     - Bits 7:0 ``GROUPS``, bits 11:8 ``instance_id``
   * - 0x008
     - ``UNROUTED``
     - RC
     - 0
     - Packets and lone tails with TDEST of ``GROUPS`` or above

Group *g* has a block of registers at 0x100 + 0x40 × *g*.

.. list-table:: Group registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``CFG``
     - RW
     - 0x00000126
     - Bits 2:0 expiration count (2 to 6), bits 5:4 generation limit (0 to
       2), bits 11:8 weight (1 to 8). Other bits read 0 and are ignored on
       a write.
   * - 0x04
     - ``BID_MASK``
     - RW
     - 0x001FFFFF
     - Bit *x* allows the implied bid of instrument *x*. Bits 31:21 read 0.
   * - 0x08
     - ``ASK_MASK``
     - RW
     - 0x001FFFFF
     - Bit *x* allows the implied ask of instrument *x*
   * - 0x0C
     - ``STATE``
     - RO
     - 0
     - Bits 1:0 state: 0 ``STALE``, 1 ``SYNC``, 2 ``LIVE``
   * - 0x10
     - ``EXPECTED``
     - RO
     - 0
     - Expected sequence, the last event + 1
   * - 0x14
     - ``LAST``
     - RO
     - 0
     - Sequence of the last commit
   * - 0x18
     - ``SLOTS``
     - RC
     - 0
     - Launches granted, 32 bits, wraps
   * - 0x1C
     - ``WORST``
     - RC
     - 0
     - Worst service time in cycles, 16 bits, 0xFFFF for 65,535 or more
   * - 0x20
     - ``DUPLICATES``
     - RC
     - 0
     - Old updates dropped, 16 bits, saturates
   * - 0x24
     - ``GAPS``
     - RC
     - 0
     - Gaps, 16 bits, saturates
   * - 0x28
     - ``STALE``
     - RC
     - 0
     - Updates dropped in ``STALE``, 16 bits, saturates
   * - 0x2C
     - ``ERRORS``
     - RC
     - 0
     - Updates with the upstream error flag, 16 bits, saturates
   * - 0x30
     - ``FRAMING``
     - RC
     - 0
     - Malformed packets, 16 bits, saturates
   * - 0x34
     - ``SQUASHES``
     - RC
     - 0
     - Launches dropped at the commit gate, 16 bits, saturates

RO registers and unmapped addresses refuse writes with SLVERR. RC registers are counters that a
write of any value clears. ``UNROUTED`` is 16 bits and saturates. A ``CFG``
write with any field out of range is refused with SLVERR and changes nothing.
Offsets 0x38 and 0x3C of a group block, group blocks at or above ``GROUPS``,
and every other offset are unmapped.

The service time of a launch is the number of cycles from the acceptance of
the head of the oldest update it newly reflects (or the configuration write or
gap that caused it) to the launch passing the commit gate. ``WORST`` keeps the
largest since it was last cleared.

A configuration write takes effect at the group's next launch and never in
the middle of one, and it always causes that launch, even when the value is
unchanged. A read returns the registers as they stood when it was accepted.
A read accepted three or more cycles after a tail is accepted sees that
update in the counters and in ``STATE``, ``EXPECTED`` and ``LAST``. The B
response comes one cycle after a write is accepted and the R response two
cycles after a read is accepted.

Accesses that meet hardware activity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``CFG`` or mask write near the group's snapshot
     - A write reaches the shadow registers in the cycle after it is
       accepted. A launch whose snapshot falls in that cycle or earlier uses
       the old value, and the write causes another launch, which uses the new
       value.
   * - Counter clear in the cycle of an increment or a new worst time
     - The clear applies first, so the counter reads 1 (``WORST`` reads the
       new time).
   * - Read in the cycle of an update of the register
     - The read returns the value before the update.
   * - Read and write of one register completing in the same cycle
     - The read returns the value before the write.
   * - Weight write while the group is launched
     - The running round keeps its order, the new weight applies from the
       group's next launch.

Reset
-----

There is one clock domain, so ``rst`` returns the whole engine to its initial
state. Every group is ``STALE`` with no history and an empty book, every
register has its reset value, the conflation table is empty with nothing
unsent, and no update is in flight. While ``rst`` is high the ready and valid
outputs listed under Ports are low. A transfer offered in the first cycle
after ``rst`` falls is accepted and handled normally, on s_axis and on
s_axil alike. An update whose head was accepted before reset is forgotten.

Clock integration
-----------------

The port timing of the block counts from the clock at its own registers,
not at its ``clk`` pin, as for any hard macro. The chip's clock tree must
therefore be balanced to the block's clock insertion delay, which the
block's timing model publishes. Every register outside the block that drives
one of its inputs or takes one of its outputs must see each clock edge
within 25 ps of the block's reference register, which is one of its own
registers. The 25 ps are the clock uncertainty on hold. On setup they are
half of the 50 ps uncertainty, and the other half is jitter.

The figures of the reference layout (``make pnr-top``) are below. Those of
a delivered layout come with its timing model.

.. list-table::
   :header-rows: 1

   * - Corner
     - Block registers, earliest to latest (ps)
     - Reference register, early and late (ps)
     - Outside registers must see the clock within (ps)
   * - Slow (WC)
     - 273.3 to 345.6
     - 280.0 and 308.6
     - 255.0 to 333.6
   * - Fast (BC)
     - 162.8 to 209.3
     - 168.8 and 186.6
     - 143.8 to 211.6

Within that window every path through a port has 550 ps outside the block
at the slow corner: from the outside register's clock edge to the input pin,
or from the output pin to the outside register's setup time. The outside
registers must have a clock-to-output of at least 32 ps and a hold time of
at most 17 ps at the fast corner. ``instance_id`` is timed like the other
inputs, although it must be static.

Performance
-----------

These targets are measured by the tests.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Idle latency, head beat to first quote beat, generation-2 group, tail
       one cycle behind the head, m_axis ready
     - at most 32 cycles
   * - Saturated latency, all 16 groups saturated at equal weights, m_axis
       ready, any head to the first quote that reflects it
     - at most 160 cycles
   * - Weighted share, every 256-slot window, continuously requesting groups
     - within 2 slots of the weight share
   * - Isolation, gap storm, bad tails and configuration rewrites on one
       group, other groups paced
     - other groups' quote sequences unchanged
