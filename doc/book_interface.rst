Adamite-IPE order-book builder interface specification
======================================================

The order-book builder takes the feed handler's market-by-order messages for
one feed partition, keeps every resting order and every price level of every
book, and publishes the top of book of each instrument and side in the
engine's own update format. Its output port connects to the engine's
``s_axis`` with no glue. Because the whole depth is kept, the next level is
already in the book when the best one empties, so the published top of book
is always exact. When the builder cannot be sure of a book it marks the group
stale instead of publishing a wrong value.

The builder is a block of its own (``adm_book_top``). It shares the
instrument numbering, the group state machine and the update format with the
engine and nothing else. Everything runs on one clock (``clk``, 600 MHz in
the product) and one synchronous, active-high reset (``rst``). This document
defines everything that can be seen at the ports and registers, fully enough
to write a testbench and a reference model from it.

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
   * - ``BUCKET_BITS``
     - 12
     - Each of the two order-table banks has 2\ :sup:`BUCKET_BITS` buckets,
       4 to 12
   * - ``LEAF_BITS``
     - 10
     - The leaf pool has 2\ :sup:`LEAF_BITS` leaves, 4 to 10

The product has capacity for 16,384 orders, 1,024 leaves of 16 levels, 16
leaves per book side and 16 groups of 21 instruments. The reduced sizes serve
the proofs, the small layouts and the capacity tests.

Ports
-----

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
   * - ``s_axis_feed_tvalid``, ``s_axis_feed_tready``
     - in, out
     - 1, 1
     - Feed handshake
   * - ``s_axis_feed_tdata``
     - in
     - 128
     - Message beat, head or tail
   * - ``s_axis_feed_tlast``
     - in
     - 1
     - Low on a head beat, high on a tail beat
   * - ``s_axis_feed_tdest``
     - in
     - 4
     - Group, the same on both beats of a message
   * - ``m_axis_tob_tvalid``, ``m_axis_tob_tready``
     - out, in
     - 1, 1
     - Top-of-book handshake
   * - ``m_axis_tob_tdata``
     - out
     - 64
     - Update beat in the engine's format, head or tail
   * - ``m_axis_tob_tlast``
     - out
     - 1
     - Low on a head beat, high on a tail beat
   * - ``m_axis_tob_tdest``
     - out
     - 4
     - Group, the same on both beats of an update
   * - ``s_axil_*``
     - mixed
     - 12-bit address, 32-bit data
     - AXI4-Lite slave with ``awvalid``, ``awready``, ``awaddr``, ``awprot``,
       ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
       ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``,
       ``rvalid``, ``rready``, ``rdata`` and ``rresp``
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while a sticky status bit and its enable are
       both set

``m_axis_tob`` holds its beat stable while TVALID is high and TREADY low.
``s_axis_feed_tready``, ``m_axis_tob_tvalid``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``
and ``irq`` are low in every cycle in which ``rst`` is high.

Feed messages
-------------

A message is two beats, a head with TLAST low and a tail with TLAST high,
both carrying the group in TDEST. The head describes the order and the tail
says where it belongs and how it is sequenced.

.. list-table:: Head beat (TLAST low)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - id
     - Exchange order ID
   * - 95:64
     - price
     - Signed price in ticks
   * - 119:96
     - quantity
     - Unsigned quantity
   * - 122:120
     - opcode
     - 0 ``ADD``, 1 ``MODIFY``, 2 ``DELETE``, 3 ``EXECUTE``, 4 ``MARK``.
       5 to 7 make the message malformed.
   * - 123
     - snapshot
     - The message belongs to a snapshot
   * - 127:124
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
     - First message of a snapshot
   * - 33
     - end
     - Last message of a snapshot
   * - 34
     - error
     - Upstream error, the message must not be used
   * - 35
     - side
     - 0 bid, 1 ask
   * - 40:36
     - instrument
     - 0 to 20, the engine's numbering. A larger value makes the message
       malformed.
   * - 127:41
     - reserved
     - Ignored

A *book side* is one instrument and side of one group, and its *entry* is
2 × instrument + side, from 0 to 41, as in the engine. The start, end and
snapshot flags have the engine's meanings: a message is a *snapshot start*
when its head has the snapshot flag and its tail the start flag, and a
*snapshot end* when its head has the snapshot flag and its tail the end flag.

.. list-table:: Opcodes
   :header-rows: 1

   * - Opcode
     - Fields used
     - Effect
   * - ``ADD``
     - id, price, quantity, instrument, side
     - A new order rests on the book side at its price
   * - ``MODIFY``
     - id, price, quantity, instrument, side
     - The order takes the new price and quantity
   * - ``DELETE``
     - id, instrument, side
     - The order leaves the book
   * - ``EXECUTE``
     - id, quantity, instrument, side
     - The order's quantity falls by the executed amount, and the order
       leaves the book when it reaches zero
   * - ``MARK``
     - instrument
     - Nothing. A mark carries sequence and snapshot flags, for example the
       start and end of a snapshot of an empty group.

An order is known by its group and its ID together, so two groups may use
the same ID. On ``MODIFY``, ``DELETE`` and ``EXECUTE`` the instrument and
side of the message must be those of the order. The builder does not model
priority within a level, so a ``MODIFY`` is only a change of price and
quantity.

Framing and validation
~~~~~~~~~~~~~~~~~~~~~~

Framing is the engine's. The builder expects a head. A beat with TLAST low
is taken as a head, and the builder then expects a tail. In that state a
beat with TLAST high is the tail of the open message (malformed if its TDEST
differs from the head's), and a beat with TLAST low ends the open message as
malformed and is itself taken as the head of a new one. A beat with TLAST
high while a head is expected is malformed and dropped on its own. A message
whose head has a TDEST of ``GROUPS`` or above, and a lone tail with such a
TDEST, is dropped and counted in ``UNROUTED``. Every other malformed message
is counted in the ``FRAMING`` counter of the group of its head (of its only
beat, for a lone tail).

A complete message is checked in this order:

#. Malformed: a TDEST change, an opcode of 5 to 7, an instrument above 20,
   or a quantity of 0 on ``ADD``, ``MODIFY`` or ``EXECUTE``. Dropped,
   ``FRAMING``.
#. Upstream error flag: dropped, ``ERRORS``.
#. The group state machine below.

A message dropped here changes no state and consumes no sequence number.

Group state machine
~~~~~~~~~~~~~~~~~~~

Each group has a state (``STALE``, ``SYNC`` or ``LIVE``), and the state
machine, the sequence rules and the counters are the engine's, as its
interface specification gives them in its section on the group state
machine. A message that the engine would commit is *applied* here. In
short: after reset every group is ``STALE`` with no history. A snapshot
start that is new (the group has no history, or its sequence is after the
last event in 32-bit serial arithmetic) clears the group's books, is applied,
and leaves the group ``SYNC``, or ``LIVE`` if it is also a snapshot end. In
``SYNC`` and ``LIVE`` the message with the expected sequence is applied (a
snapshot end in ``SYNC`` makes the group ``LIVE``), an old one is dropped and
counted in ``DUPLICATES``, and a gap makes the group ``STALE`` and counts in
``GAPS``. A snapshot start that is not new is dropped and counted in
``DUPLICATES``. In ``STALE`` everything but a new snapshot start is dropped
and counted in ``STALE``.

The builder adds one transition. When the order or level stage finds an
error in an applied message (below), the group becomes ``STALE`` as of that
message.

Books
-----

A book side keeps its levels best first: the highest price first on the bid
side, the lowest first on the ask side. A level has a price and an
aggregate quantity, the sum of the quantities of its resting orders. The
aggregate is exact in 38 bits and is published saturated to 0xFFFFFF. A
level exists while its aggregate is above zero.

An applied message changes the book as follows.

.. list-table::
   :header-rows: 1

   * - Message
     - Order table
     - Level operations, in this order
   * - ``ADD`` *q* at *p*
     - new order
     - add *q* at *p*
   * - ``MODIFY`` to *q'* at *p'*, order at *q*, *p*, with *p'* ≠ *p*
     - order takes *q'*, *p'*
     - add *q'* at *p'*, then subtract *q* at *p*
   * - ``MODIFY`` to *q'* at *p*, order at *q*, *p*
     - order takes *q'*
     - add *q'* − *q* at *p* if positive, subtract *q* − *q'* if
       positive, none if equal
   * - ``DELETE``, order at *q*, *p*
     - order removed
     - subtract *q* at *p*
   * - ``EXECUTE`` *x*, order at *q*, *p*, *x* < *q*
     - order takes *q* − *x*
     - subtract *x* at *p*
   * - ``EXECUTE`` *x*, order at *q*, *p*, *x* = *q*
     - order removed
     - subtract *q* at *p*
   * - ``MARK``
     -
     -

The add of a price-changing ``MODIFY`` goes first, so the top of book
between its two operations is either the one before the message or the one
after it. The subtract can never fail, because the order's own quantity is
part of the level.

Errors
~~~~~~

The builder trusts nothing that would leave its books inconsistent. These
cases are found after the ingress, in the order stage or in the level stage.
Each counts in its group's counter and sets its sticky bit, and makes the
group ``STALE``.

.. list-table::
   :header-rows: 1

   * - Case
     - Counter
     - Effect on the order table
   * - ``ADD`` of an ID that is live in the group
     - ``DUPLICATE_ID``
     - none
   * - ``MODIFY``, ``DELETE`` or ``EXECUTE`` of an ID that is not live in
       the group, or whose instrument or side differ from the order's
     - ``UNKNOWN_ID``
     - none
   * - ``EXECUTE`` of more than the remaining quantity
     - ``OVER_EXECUTE``
     - the order is removed
   * - ``ADD`` when both buckets of the ID and the stash are full, or when
       the group already has as many live orders as its ``ORDER_CEILING``
     - ``ORDER_FULL``
     - none
   * - A level operation that needs a new leaf when every leaf is owned, when
       the book side already has 16 leaves, or when the group already owns
       as many leaves as its ``LEAF_CEILING``
     - ``LEVEL_FULL``
     - the order of the message keeps the change the order stage made

A message that finds an error changes no level. A price-changing ``MODIFY``
whose add fails also skips its subtract. From that message on, the group's
books stay as they were before it, and the builder publishes nothing of the
group until a new snapshot start rebuilds it. The frozen books can still be
read with depth reads.

An error in the order or level stage reaches the group state machine some
cycles after the message's tail was accepted, at most 64 cycles later plus
the time the message itself waited for an epoch. A
message of the same group whose tail arrives in that window is still judged
by the state machine as if the group were in its previous state:

* An in-sequence message is dropped later in the pipeline and counted in
  ``STALE``, as it would have been in ``STALE``. Its sequence becomes the
  group's last event. When the error was found in the level stage, the
  order stage may still judge such a message: its own order-stage error
  then counts under that error instead of ``STALE``, and its change to the
  order table stays (the group's next snapshot start clears it anyway).
* A gap counts in ``GAPS`` and an old message in ``DUPLICATES``, instead of
  ``STALE``.
* A new snapshot start is applied, as it would have been in ``STALE``.

Each error report carries the epoch of the message that found it, and the
state machine ignores a report from an epoch older than the group's current
one. A report that arrives in the cycle in which a new snapshot start of its
group is validated is judged against the new epoch, so it is ignored too.
So an error followed closely by a snapshot start never makes the rebuilt
group ``STALE``. The counter and the sticky bit count every report.

Order table
-----------

The order table holds every live order: its group, ID, instrument, side,
price and remaining quantity. It has two banks of 2\ :sup:`BUCKET_BITS`
buckets of four records each, and a stash of 16 records.

Each bank has its own hash of the 64-bit ID and the group. Bit *i* of the
bucket index in bank *b* is the parity of the ID ANDed with row *i* of matrix
*b*, for *i* from 0 to ``BUCKET_BITS``-1, so a reduced size takes the low
rows. Bit *k* of the group number is then XORed into bit
``BUCKET_BITS``-1-*k* of both indexes, for *k* from 0 to 3. Row *i* has bit
*i* set and bits *i*\ +1 to 11 clear, so any run of 2\ :sup:`BUCKET_BITS`
consecutive IDs of one group aligned to its size fills every bucket of a
bank exactly once. The group bits keep groups that number their orders
alike (1, 2, 3 and so on in every group) in different parts of the table.
For example, with ``BUCKET_BITS`` = 12, ID 1 of group 0 goes to bucket
0x25D of bank 0 and ID 1 of group 1 to bucket 0xA5D.

.. list-table:: Hash matrices
   :header-rows: 1

   * - Row
     - Bank 0
     - Bank 1
   * - 0
     - 0x2c62e4cf599c8001
     - 0x030b18b45aa41001
   * - 1
     - 0x853d4e4af80c5002
     - 0xaf908b0253faf002
   * - 2
     - 0xf070d0f857c5c007
     - 0x6b316134c5fee005
   * - 3
     - 0x6998836a2a93e00b
     - 0xe45c00fc47f5700b
   * - 4
     - 0x7968d8daccf02013
     - 0x709afbe3ff209011
   * - 5
     - 0x376a250bafb4803a
     - 0x8da1efd61e0b403d
   * - 6
     - 0xf8d37329249b4051
     - 0x66c346ade084c064
   * - 7
     - 0xb75ae8fc7656409e
     - 0x23dcd3b9db11b0d5
   * - 8
     - 0xf98700510f8f3136
     - 0x60489f412dc24152
   * - 9
     - 0x904b89eba96a928b
     - 0x649b1181d599a369
   * - 10
     - 0xf14898ccf78c5610
     - 0x1001635969c8b5ab
   * - 11
     - 0x42421561cde8c898
     - 0xdc24b3716a19cc81

A record *occupies* its place while it is live. An ``ADD`` goes into the
bucket of its two that has fewer occupied records, bank 0 on a tie, as long
as that bucket has a free record. When both buckets are full it goes into
the stash, and when the stash is full too the ``ADD`` fails with
``ORDER_FULL``. Records never move once placed. A removed order frees its
place at once, and a snapshot start frees every place of its group.

The stated capacity is 16,384 orders at the product size, half of the
32,768 records in the buckets. We chose it from an overflow analysis of the
insertion rule: with two independent choices the fraction of buckets that
reach four records falls off doubly exponentially with the load, so at two
orders per bucket on average only a few dozen buckets are full and both
choices of an ID are almost never full together. In 200 fills of 16,384
random IDs the stash held one record at the most, and in 40 fills each the
worst stash demand was 4 records at 20,000 orders, 25 at 22,000 and 83 at
24,000. The stash of 16 therefore first overflows near 21,000 orders, about
30% above the stated capacity. Runs of consecutive IDs, IDs in a stride
that is a power of two, and 16 groups that each number 1,024 orders from 1
needed no stash at all. Below 16,384 orders an
``ORDER_FULL`` can still occur in principle, with a probability far below
one in 200 fills, and software can set the per-group ceilings to keep any
single group from taking the whole table.

Levels and leaves
-----------------

Each book side keeps its levels in up to 16 leaves of up to 16 levels. The
leaves of a book side are in price order, each holds 1 to 16 levels sorted
best first, and every level of a leaf is better than every level of the
next. Leaves come from one pool of 2\ :sup:`LEAF_BITS` shared by all book
sides.

A level operation at price *p* works on the leaf chosen as follows: the
last leaf whose first level is better than *p* or equal to it, or the first
leaf when *p* is better than every first level.

* Add to an existing level: its quantity grows.
* Add of a new level to an empty book side: a new leaf holds it.
* Add of a new level to a leaf with fewer than 16 levels: it is inserted in
  order.
* Add of a new level to a full leaf: the leaf splits. If *p* is worse than
  all 16 levels of the leaf, a new leaf holds *p* alone. Otherwise the 17
  levels are sorted, the best 8 stay in the leaf and the other 9 move to a
  new leaf. Either way the new leaf is placed right after the old one.
* Subtract: the level's quantity falls, and the level is removed when it
  reaches zero. A leaf whose last level is removed is freed and leaves the
  book side.

Nothing else moves levels between leaves. An add that needs a new leaf fails
with ``LEVEL_FULL`` when every leaf of the pool is owned, when the book side
already has 16 leaves, or when the group owns as many leaves as its
``LEAF_CEILING``. Leaves freed by earlier messages count as free.

A book side built best first (each new level worse than all others) fills
every leaf before it opens the next, so it holds 256 levels. Built worst
first it splits its first leaf again and again and holds 151 levels, and in
random order it held between 153 and 206 in five trials.

Group clearing, epochs and the scrubber
---------------------------------------

A new snapshot start clears its group's books at once: every level and leaf
of the group's 42 book sides, and every order of the group. Orders are
cleared by epochs. Each group has a 6-bit epoch that every new snapshot
start advances, and a record of an older epoch is free. A scrubber walks the
order table in the slots that messages leave free, one bucket of each bank
per slot, and writes stale records back as free.

An epoch value is reused only when the table can no longer hold it. Each
sweep of the scrubber takes 2\ :sup:`BUCKET_BITS` slots. We keep per group
the epoch at the start of the sweep in progress and the epoch at the start
of the last complete one. A new snapshot start would advance the epoch to
the value of the latter only after 63 snapshot starts of the group since the
start of the last complete sweep, and that snapshot start waits at the
ingress, holding back every group. The rule is checked again each time the
scrubber completes a sweep, so the wait can span two sweeps. A
waiting ingress leaves every slot to the scrubber, so the wait lasts at most
two sweeps, 2\ :sup:`BUCKET_BITS + 2` cycles. A feed that starts fewer than 63
snapshots of one group per sweep never waits.

Publishing
----------

The output is the engine's update stream, and the engine's interface
specification defines its beats. The head carries the entry's instrument,
side, price, quantity and the snapshot flag, and the tail the group's output
sequence and the start and end flags. The error flag and every reserved bit
are 0. The tail follows its head at once (as soon as TREADY allows), and
TDEST is the group on both beats.

.. list-table:: Published value of a book side
   :header-rows: 1

   * - Book side
     - Price
     - Quantity
   * - has levels
     - price of the best level
     - aggregate of the best level, saturated to 0xFFFFFF
   * - empty
     - 0
     - 0

The publisher keeps, per group, its own view of the group's state (changed
in message order as applied messages reach it), the group's output sequence
(``OUT_SEQ``, the sequence of the last update sent), and a dirty bit per book
side. An update takes ``OUT_SEQ`` + 1 and sets ``OUT_SEQ`` to it.

* Changes. When an applied message changes the published value of a book
  side of a ``LIVE`` group, its dirty bit is set. A book side that changes
  again before it is sent is sent once, with its latest value. A book side
  that returns to the value last sent is still sent.
* Gap. When a group that was ``SYNC`` or ``LIVE`` becomes ``STALE``, its
  dirty bits clear, a snapshot in progress is abandoned, and one *gap
  update* is sent: entry 0 with price 0, quantity 0 and no flags, whose
  sequence is ``OUT_SEQ`` + 2. The engine sees a gap and withdraws the
  group's implieds.
* Snapshot. When a group becomes ``LIVE``, its dirty bits clear and the
  publisher sends its 42 entries in entry order as a snapshot: every update
  with the snapshot flag, the start flag on entry 0 and the end flag on
  entry 41, each with the value it has when it is sent. A book side that
  changes after its snapshot entry has gone out is sent again after the
  snapshot end. Nothing else of the group is sent while its snapshot is in
  progress.
* Clear. A new snapshot start makes the publisher's view ``SYNC`` (or
  ``LIVE``, when it is also a snapshot end), clears the group's dirty bits
  and abandons a snapshot in progress. When the view was ``LIVE`` it also
  sends a gap update, because the book the engine quotes from is gone. A
  clear never cancels a gap update that is still waiting. Gap updates
  triggered before the first is sent go out as one. Nothing else is sent
  for a group in ``SYNC``.

The publisher takes the groups that have something to send round robin, in
group order from the one after the last group served. Within a group a gap
update goes first, then the next snapshot entry, then the dirty book sides
in entry order from the one after the last entry sent. Snapshot entries
count as entries sent, gap updates do not. It reads the value of an update
when it picks it, clears that book side's dirty bit at the same time, and
sends at most one update every two cycles. It never holds back the rest of
the builder: while ``m_axis_tob`` is stalled, changes pile up in the dirty
bits.

Publish enables and republish
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A group publishes only while its bit of ``PUBLISH_ENABLE`` is set (all clear
after reset). While it is clear the group sends nothing and keeps nothing to
send: its dirty bits stay clear and gaps and snapshots are dropped, but its
view of the group state is kept up to date. A bit is *set* when a write
changes it from 0 to 1. Setting the bit of a group that is not ``LIVE``
sends a gap update, so the engine drops whatever it still quotes for the
group. Setting the bit of a ``LIVE`` group starts a snapshot of it, so the
engine is rebuilt from the builder's book. Bits at or above ``GROUPS`` are
ignored.

A write of ``REPUBLISH`` starts a fresh snapshot, from entry 0, of every
group named in it that is ``LIVE`` and enabled, clears its dirty bits and
abandons the snapshot in progress of such a group. It does nothing for the
other groups, which send a snapshot when they next become ``LIVE``.

Depth reads
-----------

Software reads level *k* of a book side (0 is the best) by writing
``DEPTH_SIDE`` and then ``DEPTH_CTRL``. The read travels through the builder
behind every message whose tail was accepted no later than the cycle in
which the ``DEPTH_CTRL`` write was accepted, and ahead of every later one, so
it sees the book as those messages left it. ``DEPTH_CTRL`` reads busy until the result is in
``DEPTH_PRICE`` and ``DEPTH_QTY``, and then shows whether the level exists.
The read takes the book side and level that ``DEPTH_SIDE`` held when
``DEPTH_CTRL`` was written. It waits behind a snapshot start that waits for
its epoch, and it reads the frozen books of a ``STALE`` group like any
other.

Registers
---------

The AXI4-Lite port accepts a write when AWVALID and WVALID are both high and
no write response is waiting, and answers it with one B beat one cycle
later. It accepts a read when ARVALID is high and no read response is
waiting, and answers it two cycles later. One write and one read can be in
progress at once. Address bits 1:0, WSTRB, AWPROT and ARPROT are ignored,
and a write always writes the whole register. A read returns the registers
as they stood when it was accepted. RO registers, unmapped addresses and
out-of-range values refuse writes with SLVERR and change nothing, and a read
of an unmapped address returns 0 with SLVERR. RC registers are 16-bit
saturating counters that a write of any value clears. A clear in the cycle
of an increment applies first, so the counter reads 1.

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
     - 0x41444D30
     - Block identifier
   * - 0x004
     - ``INFO``
     - RO
     - see text
     - Bits 7:0 ``GROUPS``, bits 11:8 ``BUCKET_BITS``, bits 15:12
       ``LEAF_BITS``
   * - 0x008
     - ``UNROUTED``
     - RC
     - 0
     - Messages and lone tails with TDEST of ``GROUPS`` or above
   * - 0x00C
     - ``STATUS``
     - RO
     - 1
     - Bit 0 the order table sweep after reset is running
   * - 0x010
     - ``STICKY``
     - W1C
     - 0
     - Bit *c* set by every case of code *c* (table below), in any group
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bit *c* lets sticky bit *c* raise ``irq``. Bits 31:11 read 0.
   * - 0x018
     - ``RECOVERY``
     - RO
     - all groups
     - Bit *g* set while group *g* is ``STALE`` and needs a snapshot
   * - 0x01C
     - ``PUBLISH_ENABLE``
     - RW
     - 0
     - Bit *g* lets group *g* publish. Bits at or above ``GROUPS`` read 0.
   * - 0x020
     - ``REPUBLISH``
     - WO
     - 0
     - A write starts a snapshot of every group whose bit is set. Reads 0.
   * - 0x024
     - ``FREE_LEAVES``
     - RO
     - 2\ :sup:`LEAF_BITS`
     - Leaves owned by no book side
   * - 0x030
     - ``DEPTH_SIDE``
     - RW
     - 0
     - Bits 3:0 group, bits 13:8 entry, bits 23:16 level *k*. A group of
       ``GROUPS`` or above or an entry above 41 is refused.
   * - 0x034
     - ``DEPTH_CTRL``
     - RW
     - 0
     - A write starts a depth read, refused while one is running. Reads
       bit 0 busy, bit 1 the level exists (0 while busy).
   * - 0x038
     - ``DEPTH_PRICE``
     - RO
     - 0
     - Price of the level read
   * - 0x03C
     - ``DEPTH_QTY``
     - RO
     - 0
     - Bits 31:0 of the level's aggregate quantity
   * - 0x040
     - ``DEPTH_QTY_HI``
     - RO
     - 0
     - Bits 37:32 of the level's aggregate quantity

A depth read of a level that does not exist returns price 0 and quantity 0.

Group *g* has a block of registers at 0x100 + 0x40 × *g*. The counters of a
group are at 0x18 + 4 × *c* for code *c* from 0 to 9.

.. list-table:: Group registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``STATE``
     - RO
     - 0
     - Bits 1:0 state: 0 ``STALE``, 1 ``SYNC``, 2 ``LIVE``
   * - 0x04
     - ``OUT_SEQ``
     - RW
     - 0
     - Sequence of the group's last update sent
   * - 0x08
     - ``ORDER_CEILING``
     - RW
     - 16,384
     - Live orders the group may hold, 0 to 16,384
   * - 0x0C
     - ``LEAF_CEILING``
     - RW
     - 2\ :sup:`LEAF_BITS`
     - Leaves the group may own, 0 to 2\ :sup:`LEAF_BITS`
   * - 0x10
     - ``ORDER_COUNT``
     - RO
     - 0
     - Live orders of the group, as the order stage has counted them
   * - 0x14
     - ``LEAF_COUNT``
     - RO
     - 0
     - Leaves owned by the group's book sides, as the level stage has
       counted them
   * - 0x18 to 0x3C
     - counters
     - RC
     - 0
     - One per code 0 to 9, below

.. list-table:: Codes, counters and sticky bits
   :header-rows: 1

   * - Code
     - Counter
     - Counts
   * - 0
     - ``GAPS``
     - Gaps
   * - 1
     - ``DUPLICATES``
     - Old messages and snapshot starts that are not new
   * - 2
     - ``STALE``
     - Messages dropped because their group is ``STALE``
   * - 3
     - ``FRAMING``
     - Malformed messages
   * - 4
     - ``ERRORS``
     - Messages with the upstream error flag
   * - 5
     - ``DUPLICATE_ID``
     - ``ADD`` of a live ID
   * - 6
     - ``UNKNOWN_ID``
     - Unknown ID, or instrument or side not the order's
   * - 7
     - ``OVER_EXECUTE``
     - ``EXECUTE`` of more than the remaining quantity
   * - 8
     - ``ORDER_FULL``
     - Order table or order ceiling full
   * - 9
     - ``LEVEL_FULL``
     - Leaf pool, book side or leaf ceiling full
   * - 10
     - ``UNROUTED`` (global)
     - Messages with TDEST of ``GROUPS`` or above

Group blocks at or above ``GROUPS`` and every offset not listed are
unmapped.

Counters, ``STICKY``, ``RECOVERY``, ``ORDER_COUNT``, ``LEAF_COUNT`` and
``FREE_LEAVES`` follow a message at most 64 cycles after its tail is
accepted, plus its own epoch wait.

.. list-table:: Register writes and their first effect
   :header-rows: 1

   * - Register
     - Takes effect
   * - ``PUBLISH_ENABLE``, ``REPUBLISH``, ``OUT_SEQ``
     - For the publisher's next pick, two cycles after the write is
       accepted. An update already picked keeps the old values.
   * - ``ORDER_CEILING``, ``LEAF_CEILING``
     - For messages whose tail is accepted after the write's B response.
       Messages in flight may see either value, so software changes a
       ceiling while the group is quiet.
   * - ``IRQ_ENABLE``, ``STICKY``
     - ``irq`` in the cycle after the write is accepted
   * - ``DEPTH_CTRL``
     - The read is ordered as the depth read section says, and
       ``DEPTH_CTRL`` reads busy from the cycle after the write is accepted

Reset
-----

There is one clock domain, so ``rst`` returns the whole builder to its
initial state. Every group is ``STALE`` with no history and empty books,
every leaf is free, the publish enables are clear and every register has its
reset value. A message whose head was accepted before reset is forgotten.

The order table is not reset. After ``rst`` falls the builder writes every
bucket of both banks free, one per cycle, and ``s_axis_feed_tready`` stays
low in the first 2\ :sup:`BUCKET_BITS` + 2 cycles in which ``rst`` is low
(4,098 cycles in the product) and can rise in the next one. ``STATUS``
bit 0 reads 1 in exactly those cycles. The register port accepts a transfer
in the first cycle after ``rst`` falls, and ``m_axis_tob`` has nothing to
send until a group goes ``LIVE``.

The builder and the engine can be reset apart. These are the steps for
software.

After a reset of the builder alone:

#. For every group, read the engine's ``EXPECTED`` register and write
   ``OUT_SEQ`` with it minus 1, so that the builder's updates follow the
   engine's last event.
#. Write ``PUBLISH_ENABLE`` with every group. A group that is not ``LIVE``
   sends a gap update and the engine withdraws its implieds. A group that a
   feed snapshot has already made ``LIVE`` since the reset sends its
   snapshot, which rebuilds the engine's book.
#. Ask the feed handler for a snapshot of every group that ``RECOVERY``
   shows. As each group's snapshot ends, the builder publishes the group's
   snapshot and the engine goes ``LIVE``.

After a reset of the engine alone:

#. Write ``REPUBLISH`` with every group. Each ``LIVE`` group sends its
   snapshot, which is new for an engine group with no history, and the
   engine goes ``LIVE``. The other groups send theirs when they next become
   ``LIVE``.

Timing
------

.. list-table::
   :header-rows: 1

   * - Distance
     - Cycles
   * - Tail handshake of a one-operation message to the head beat of the
       update it causes, idle builder, ``m_axis_tob`` ready
     - at most 24
   * - Tail handshake of the message that finds an order or level error to
       the ingress state change, not counting the message's own epoch wait
     - at most 64
   * - Cycles with ``rst`` low before ``s_axis_feed_tready`` can rise
     - 2\ :sup:`BUCKET_BITS` + 2

Performance
-----------

These targets are measured by the tests.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Throughput, any mix of ``ADD``, ``DELETE``, ``EXECUTE`` and
       quantity-only ``MODIFY`` on different book sides, back-to-back
       messages in one bucket included
     - one message every two cycles
   * - Every message on one book side
     - at least one level operation every four cycles, a price-changing
       ``MODIFY`` counting as two
   * - Latency, as in the timing table
     - at most 24 cycles
   * - Capacity
     - 16,384 orders, 1,024 leaves of 16 levels, 16 leaves per book side,
       16 groups of 21 instruments
   * - Clock, ASAP7 slow corner
     - 600 MHz
