Order-book builder microarchitecture
====================================

The builder is a pipeline of four stages (ingress, order, level, publish)
with a register block beside it. It takes one message per two-cycle slot.
Every large array is a single-port RAM behind ``adm_book_ram``, and the slot
gives each of them one read and one write per message: reads happen in the
first cycle of a slot and writes in the second. The ingress is the only
place where the feed can be held back, and the publisher never holds back
anything.

::

   s_axis_feed ─► ingress ──msg──► orders ──lvl──► [FIFO] levels ──top, event──► publish ─► m_axis_tob
                  framing, state,   order table      roots, leaves      top table, dirty,
                  hash, slot issue  stash, epochs    alloc ◄──►         snapshots, sequences
                  ▲  ▲                 │ credits        │ credits
                  │  └──── reports ────┴────────────────┘
   s_axil ◄──► csr (counters, ceilings, enables, depth reads) ──► irq

Slots and phases
----------------

The ingress owns ``slot_phase``, which is 0 in the reset cycle and toggles
every cycle after it. A cycle with ``slot_phase`` low is a *read cycle* and
the next one a *write cycle*. Every unit keeps this rule for its
single-port RAMs: a read only in a read cycle, a write only in a write
cycle. The order stage starts a message in a read cycle (``msg_valid`` is
high only there), the level stage starts an operation only in a read cycle,
and the publisher reads the top table only in a read cycle. The reset sweep
is the one exception: it writes the order table in every cycle while no
message can be in flight.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Unit
     - Words × bits (product)
     - Read
     - Write
   * - Order bank 0 and bank 1
     - orders
     - 4,096 × 548 each
     - O0
     - O3
   * - Roots
     - levels
     - 672 × 1,365
     - L0
     - L5
   * - Leaves
     - levels
     - 1,024 × 1,120
     - L2
     - L5, and L7 for the second half of a split
   * - Top table
     - publish
     - 672 × 56
     - pick
     - with ``top_valid``

``adm_book_ram`` is a single-port RAM with a registered read (one cycle of
latency) and no write mask. In the macro build it tiles the array with the
platform's 256 × 256 single-port macros and picks the read word by the
registered address. Otherwise it is a plain array, so the simulation and
the lint builds see the same timing. A book side's row number is
group × 42 + entry.

Ingress
-------

The ingress registers each beat, frames it with the engine's rules and
hashes the head's ID with both matrices while the tail is on its way. On the
tail it validates the message against the group's state in one cycle, so two
messages of one group that arrive back to back see each other's state
changes without forwarding. An applied message then waits in the issue
register for a read cycle, and it issues when the level FIFO has credits for
it (two for a ``MODIFY``, one otherwise) and no epoch wait is pending. While
the issue register is full ``s_axis_feed_tready`` is low for tails.

A read cycle without a message goes to a depth read when one is waiting and
otherwise to the scrubber. A waiting depth read blocks further tails until
it has issued, which fixes its place among the messages. The ingress keeps
the group epochs, the epoch at the start of the sweep in progress and the
epoch at the start of the last complete sweep. A new snapshot start whose
next epoch equals the latter waits before validation, holding back the feed,
and is checked again at every wrap of the scrubber.

Error reports from the order and level stages carry their message's epoch.
A report of an error code (5 to 9) whose epoch is the group's current one
makes the group ``STALE``. The ingress sends nothing down the pipeline for
it, because the stage that found the error already did.

Order stage
-----------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - O0 (read)
     - Both banks read the message's buckets
   * - O1 (write)
     - Bucket forwarding, compare of the eight records and the stash with
       the ID and group, occupied counts, all registered
   * - O2 (read)
     - Decision, errors, new record, new rows and stash, level entries,
       report, credits
   * - O3 (write)
     - Both banks write their rows

A message reads its buckets in O0 and writes them in O3, so the next
message reads in the cycle before that write. In O1 each bank compares the
next message's bucket with the row being written and takes the written row
when they match. The stash and the epochs are flops updated at the end of
O2, in time for the next message's O1. A scrub slot and a depth read pass
through the same stages, and a depth read only produces its level entry.

A group has a *dead* bit in the order stage, set by an error it finds and
cleared by the group's next clear. A message of a dead group is dropped in
O2 and reported with code ``STALE``.

The order stage pushes at most one level entry per cycle. A
price-changing ``MODIFY`` pushes its add in the cycle after O2 and its
subtract in the cycle after that. Credits not used (a message that needs
fewer entries than it reserved) return in the cycle after O2.

Level stage
-----------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - L0 (read)
     - Hazard check, FIFO pop, root read, a clear applied
   * - L1
     - Root row with the root bypass, leaf choice, potential split, depth
       leaf search
   * - L2 (read)
     - Leaf read
   * - L3
     - Leaf row with the leaf bypass, compare of the 16 levels, the sums
   * - L4 (read)
     - Commit: dead check, update, insert or removal, split or free, leaf
       allocation, capacity errors, new root row, new best
   * - L5 (write)
     - Root and leaf writes, top table write, publisher event, report
   * - L7 (write)
     - Second leaf write of a split

An operation on another book side can start in every read cycle. The loop
on one book side runs from an operation's leaf choice in L1 through its new
root row in L4 to the next operation's leaf choice, four cycles, so the
next operation on the same book side waits one slot when the one ahead is
in L2. It then takes the root row from the L5 register (the root bypass).
Its leaf read comes after the first leaf write, and when it picks the leaf
whose write is still waiting for L7 it takes that row instead (the leaf
bypass). A split is known in L4, from the compares of L3. The operation
then in L2 is cancelled, having read but written nothing, and starts again
at L0 in that same read cycle from its L1 register, while the FIFO is held. Its own
L5 write cycle is thereby left to the split's second leaf write in L7. A
split costs one slot, and an add to an existing level of a full leaf costs
none.

A clear waits in L0 until the stages behind it are empty. It then clears
the group's root valid bits and dead bit, frees the group's leaves in
``adm_book_alloc`` and sends the clear event to the publisher. An add waits
in L0 while the prefetch queue would be empty at its L4 and a free leaf
still exists or may yet appear (a leaf freed in flight), so a
``LEVEL_FULL`` means that every leaf was owned.

L4 is the commit point. An entry of a dead group changes nothing, and the
first entry of a message dropped there is reported with code ``STALE``. A
capacity error sets the dead bit, is reported, and sends a ``STALE`` event
to the publisher in L5.

Leaf allocation
---------------

``adm_book_alloc`` keeps an owned bit and an owning group per leaf in flops,
and a count of owned leaves per group. A pipelined scan of the free bits
fills a prefetch queue of four leaves. A queued leaf is neither free nor
owned, so the scan never queues it twice. ``take`` makes the head owned by a
group, ``release`` frees one leaf, and ``clear`` frees every leaf of a group
in one cycle.

Publisher
---------

The publisher takes the level stage's top writes (in write cycles) and
events. It owns the top table, the present and dirty bits, and the
per-group view of the state, the output sequence and the snapshot position.
In a write cycle it picks the next group round robin, and in the following
read cycle it picks the entry, reads the top table, clears the dirty bit and
takes the sequence. The beats go out of a two-entry output register, and a
pick waits while that register is not free.

Unit interfaces
---------------

The ports of every unit are those of its instance in ``adm_book_top``. The
buses use the fields of ``adm_book_defs.vh``.

.. list-table:: Message bus (``msg``), one per read cycle with ``msg_valid``
   :header-rows: 1

   * - Kind
     - Fields
     - Meaning
   * - ``MESSAGE``
     - all
     - An applied message. ``clear`` marks a new snapshot start, whose
       ``epoch`` is the new one. ``event`` with ``state`` ``LIVE`` marks a
       message that makes the group ``LIVE``. ``credits`` is 2 for a
       ``MODIFY`` and 1 otherwise.
   * - ``EVENT``
     - group, epoch, event, state, credits
     - The group became ``STALE`` at the ingress (a gap). One credit.
   * - ``SCRUB``
     - hash0, hash1
     - Scrub bucket ``hash0`` of both banks. No credit.
   * - ``DEPTH``
     - group, entry, side index, level
     - A depth read. One credit.

.. list-table:: Level entries (``lvl``), at most one per cycle with ``lvl_valid``
   :header-rows: 1

   * - Op
     - Meaning
   * - ``ADD``, ``SUB``
     - Add or subtract ``qty`` at ``price`` on the book side
   * - ``DEPTH``
     - Read level ``level`` of the book side
   * - ``NONE``
     - Carries only ``clear`` or an event

``clear`` is set on the first entry of a new snapshot start, and ``event``
with ``state`` (``LIVE`` or ``STALE``) on the last. ``last`` marks the last
entry of a message. An applied message that needs no level operation still
produces one ``NONE`` entry, so that the level stage can count it in
``STALE`` when its group is dead there. An error found in the order stage produces
one ``NONE`` entry with the ``STALE`` event, and keeps the ``clear`` of a
snapshot start.

.. list-table:: Other unit interfaces
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning
   * - ``sweep_valid``, ``sweep_addr``
     - ingress, orders
     - Write bucket ``sweep_addr`` of both banks empty, in every cycle of
       the reset sweep
   * - ``order_credit_return``
     - orders, ingress
     - Credits of a message that produced fewer entries than it reserved
   * - ``level_credit_return``
     - levels, ingress
     - One credit per entry popped from the level FIFO
   * - ``*_report_*``
     - orders and levels, ingress and csr
     - One counted case with its group, code and the message's epoch
   * - ``count_*``
     - ingress, csr
     - One counted case found at the ingress, at most one per cycle
   * - ``alloc_*``, ``group_leaves``, ``free_leaves``
     - levels and alloc
     - Queue count and head, ``pending`` (a free leaf outside the queue),
       take, release, clear, owned counts
   * - ``top_*``
     - levels, publish
     - New published value of a book side, only when it changes, only in
       write cycles
   * - ``event_*``
     - levels, publish
     - ``CLEAR`` (the group becomes ``SYNC``), ``LIVE`` or ``STALE``. An
       event in the cycle of a top write applies after it.
   * - ``depth_req_*``, ``depth_*``
     - csr, ingress and levels
     - Depth request and its result
   * - ``group_state``, ``sweep_busy``
     - ingress, csr
     - Group states at the ingress and the reset sweep
   * - ceilings, counts, enables, ``republish_*``, ``seq_write_*``,
       ``out_seq``
     - csr and the units
     - Register values
