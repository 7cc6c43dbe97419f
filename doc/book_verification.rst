Order-book builder verification
===============================

We verify the order-book builder at the top level (``adm_book_top``) against
one transaction-level reference model. The model and every test were written
from the Adamite-IPE order-book builder interface specification without
reading the RTL, and the bound checkers of ``rtl/checkers/book_checkers.f``
run in every simulation. Expected beats, register values and depth reads
come only from the model.

Reference model
---------------

``dv/book/model.py`` takes the accepted feed beats in order and keeps what
the ports can show: the group state machine with its sequences and
counters, the orders of every group in a dictionary, and the levels of each
book side in leaves of up to 16, split and freed by the specification's
rules. It keeps the occupancy of every bucket of both banks and the stash
count only to know when an ``ADD`` fails with ``ORDER_FULL``, and the leaves
only to know when a level operation fails with ``LEVEL_FULL``. A snapshot
start frees the places of its group at once. The model has no epochs and no
scrubber, because the ports show only that the freed places are free.

For the publisher the model writes a log per group: the new value of every
entry that an applied message changed (after the whole message), and the
clear, ``LIVE``, ``STALE``, enable, disable, republish and ``OUT_SEQ``
events, in message order. Register reads and writes go to the model as
well. ``dv/book/test_model.py`` checks the model on worked cases with
pytest, among them the specification's 256 levels built best first, 151
built worst first, two full buckets and the stash, and the reprices of the
design review.

The model does not know when an order or level error reaches the group
state machine. The specification lets a message of the same group whose
tail arrives within 64 cycles be judged as if the group were still in its
old state, which changes the counter of a gap or an old message. The
testbench therefore holds back a message with a forced sequence (a gap or
an old one) until 72 cycles after the last tail of its group that found
such an error. In-sequence messages and new snapshot starts are not held,
since the model and the specification count them the same either way.

Testbench
---------

``dv/book/env.py`` holds the environment (``BookEnv``). The clock runs at a
10 ns period. Inputs are driven just after a rising edge and every port is
sampled at the falling edge, so each handshake has one edge number. Feed
messages are queued with their sequence numbers kept per group, and each
beat can have idle cycles before it and an earliest edge. The model takes
every accepted beat at its edge. A register read sees the model as it stood
at the read's AR handshake, and a write applies to it at its AW and W
handshake. Writes of ``PUBLISH_ENABLE``, ``REPUBLISH`` and ``OUT_SEQ`` reach
the publisher ahead of messages still in the pipeline, so the environment
drains the feed before each of them. ``m_axis_tob_tready`` can be always
high, random with a given probability, a function of the edge, or low for a
given number of cycles. A depth read writes ``DEPTH_SIDE`` and
``DEPTH_CTRL``, polls until it is no longer busy, and compares the level
with the model's book as the messages accepted before the ``DEPTH_CTRL``
write left it.

The monitors check these port rules at every edge, and a broken rule fails
the test at once.

.. list-table::
   :header-rows: 1

   * - Rule
     - How it is judged
   * - Nothing taken in reset
     - While ``rst`` is high, ``s_axis_feed_tready``, ``m_axis_tob_tvalid``,
       ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid`` and
       ``irq`` are low.
   * - Sweep after reset
     - ``s_axis_feed_tready`` stays low in the first
       2\ :sup:`BUCKET_BITS` + 2 cycles after ``rst`` falls, and is never
       unknown outside reset.
   * - Output beat held
     - A beat of ``m_axis_tob`` with TVALID high and TREADY low is offered
       unchanged at the next edge, and is known while TVALID is high.
   * - Whole updates
     - A tail follows its head in the next cycle that TREADY allows, with
       the same TDEST, and carries no error flag, reserved bit or
       instrument above 20.
   * - Register timing
     - AW and W are taken at one edge, B comes one cycle later and R two
       cycles later, with the response that the model gives.

Scoreboard
----------

``dv/book/scoreboard.py`` checks every update of ``m_axis_tob`` against the
model's log of its group. The model runs ahead of the builder, so each
update is placed at some point of the log at or after the point of the
group's previous update where everything about it fits:

* A change update needs the group ``LIVE`` and enabled at that point, the
  entry's value there equal to the update's, a change of the entry since
  it was last sent, and the sequence ``OUT_SEQ`` + 1.
* A gap update (entry 0, price and quantity 0, no flags) needs a pending
  fall to ``STALE`` or an enable of a group that is not ``LIVE``, and the
  sequence ``OUT_SEQ`` + 2.
* Snapshot entries go in entry order with the start flag on entry 0 and
  the end flag on entry 41, each at a point after the one before it, and
  none after a clear, a fall to ``STALE`` or a disable.

Every published value is thus a value that the model's book held after a
whole message, since the entry was last sent. After quiescence the
scoreboard reports changes, gap updates and snapshots still owed and last
values that differ from the model's top. ``check_all`` then reads every
counter, ``STATE``, ``ORDER_COUNT``, ``LEAF_COUNT``, the ceilings,
``FREE_LEAVES``, ``RECOVERY``, ``STICKY`` and ``irq`` and compares them with
the model, compares ``OUT_SEQ`` with the updates seen, and reads every level
of the chosen book sides and the one past the last.

Directed tests add three checks of their own from ``dv/book/directed.py``.
``publish_one`` sends one message with the publisher idle and requires
exactly one change update with the model's new top of its entry within 64
cycles when the top moved, and no update of the group within 48 cycles when
it did not. ``EngineView`` runs the engine's group state machine on the
updates that leave the builder, so a test can check that a connected engine
ends ``LIVE`` on the model's top of book, or ``STALE``. ``colliding_ids``
finds IDs whose two buckets are given ones. Each bucket bit is a parity of
the ID, so the IDs of one bucket pair are the solutions of
2 × ``BUCKET_BITS`` linear equations over GF(2), and every ID found is
checked with the model's hash.

Test modules
------------

Every test has a watchdog in simulated time. A module runs at the product
size (16 groups, ``BUCKET_BITS`` 12, ``LEAF_BITS`` 10) unless the table
gives another.

.. list-table::
   :header-rows: 1

   * - Module
     - Size
     - Contents
   * - ``test_opcodes``
     - product
     - Every opcode at the edges of its fields (quantities 1 and 0xFFFFFF,
       prices at both 32-bit limits, reprices up and down across the book).
       Every malformed case, the upstream error flag, lone and unrouted
       beats and the sequence rules. Every order and level error with its
       counter, sticky bit, ``irq`` under its enable, ``STATE``,
       ``RECOVERY`` and the frozen book read back.
   * - ``test_publish``
     - product
     - A long stall of ``m_axis_tob`` with changes on every group, random
       ``TREADY`` patterns, ``REPUBLISH`` of a ``LIVE`` group, in a snapshot
       and of a ``STALE`` group, publish enables, an order error in a
       snapshot with the port stalled and ready, and ``OUT_SEQ`` writes.
   * - ``test_registers``
     - product
     - Reset values, access types and refusals, a counter clear in the
       cycle of an increment, and the depth read protocol.
   * - ``test_reset``
     - product
     - The sweep length after resets of several lengths, a transfer on
       every port in the first cycle after reset, and a reset in
       mid-traffic followed by the steps for software.
   * - ``test_random``
     - product
     - 20,000 cycles of random traffic on each of three seeds (every group,
       four hot groups with ``m_axis_tob`` stalled half the time, and many
       errors and snapshots with order ceilings), with depth reads in
       traffic.
   * - ``test_targets``
     - product
     - Throughput on different book sides with IDs that share buckets, the
       rate on one book side, and the latency of one-operation messages.
   * - ``test_end_to_end``
     - 4, 8, 8
     - The builder into the engine through a wrapper that holds both, with
       random traffic and then the steps after a reset of the builder alone
       and after a reset of the engine alone. The engine's quotes are
       checked against its own model.
   * - ``test_capacity``
     - 16, 12, 6
     - 16,384 random IDs and 16,384 consecutive IDs with no ``ORDER_FULL``,
       each followed by 2,048 lookups and replacements at the full table,
       and the random IDs by a ``DELETE`` of every order. Two buckets and
       the stash filled by colliding IDs up to the first ``ORDER_FULL``, in
       whichever group sends it, and removals that free a place for an
       ``ADD`` in the next slot. The order ceiling. The leaf pool emptied, a
       book side at 16 leaves and the leaf ceiling, each failing with
       ``LEVEL_FULL``.
   * - ``test_deep``
     - 4, 10, 8
     - 256 levels built best first and taken from the top by 768 messages,
       each publishing its new best, with depth reads of every level at
       four points. 151 levels built worst first and the 152nd refused.
       7,500 random messages building books of about 100 levels on both
       sides of three instruments of two groups.
   * - ``test_snapshots``
     - 4, 9, 6
     - 25 snapshots of one group back to back in four forms, recovery from
       a gap and from an order error, orders of a cleared group invisible
       right behind the start, and the epoch wait with its length.
   * - ``test_review``
     - 4, 8, 6
     - The cases of the design review, below.

The sizes of ``test_capacity`` keep the product's order table, which the
stated capacity needs, with a pool of 64 leaves so that the pool empties
after 64 book sides. A fill of 16,384 ``ADD`` messages takes 32,912 cycles,
about 35 seconds of wall time.

``test_snapshots`` runs at ``BUCKET_BITS`` 9 for the epoch wait. In a long
run of snapshot starts the builder takes about one every 10 cycles, which
leaves the scrubber about four free slots per start. A sweep of
2\ :sup:`BUCKET_BITS` slots is outrun by 63 starts only when it is longer
than about 250 slots, so at smaller sizes no start ever needs to wait. Each
of four rounds places orders in one epoch, sends 64 or 65 snapshot starts in
a row (single ``MARK`` messages, single ``ADD`` messages, or with four
messages of another group between starts) and then checks that an old ID
can be added again and that a ``DELETE`` of another finds ``UNKNOWN_ID``.
The test requires that the epoch of the placed orders is reused only after
at least one sweep's worth of free slots, counted from the tail edges, and
that no stall is longer than 2\ :sup:`BUCKET_BITS + 2` cycles. A round whose
starts alone would leave less than a sweep free must stall the feed, and at
least one round must be of that kind, or the size no longer exercises the
wait.

Design-review findings
----------------------

Each finding of the builder's design review has a test that shows its fix.

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
     - What it shows
   * - B1, a price-changing ``MODIFY`` publishes a book that never existed
     - ``test_review.test_b1_reprices``,
       ``test_review.test_b1_reprice_add_fails``
     - 15 reprices of top and other orders, up, down, across the opposite
       best and quantity only, on both sides, one at a time with the
       publisher idle, each publishing exactly the model's top after the
       message or nothing. A reprice of the top order whose add needs a
       leaf past the ``LEAF_CEILING`` (better than a full leaf on the bid
       side, inside one on the ask side) publishes only the gap update, and
       the frozen book keeps the order at its old price.
   * - B2, a snapshot start's clear races the level stage
     - ``test_review.test_b2_snapshot_behind_operations``,
       ``test_review.test_b2_empty_sides``
     - Snapshot starts one and two slots behind an ``ADD``, a ``DELETE`` and
       a leaf split of the same group, on the same book side, with another
       group taking leaves right after. Both books, ``LEAF_COUNT`` and
       ``FREE_LEAVES`` match the model, and the engine view ends ``LIVE`` on
       the model's tops. Snapshots that empty 12 sides, a 40-level side
       among them, and one of a single ``MARK`` publish quantity 0 on every
       empty side.
   * - B3, late errors and ``STALE`` during a snapshot are applied out of
       order
     - ``test_review.test_b3_error_then_snapshot``,
       ``test_review.test_b3_error_during_snapshot``
     - ``ORDER_FULL``, ``LEVEL_FULL`` and ``UNKNOWN_ID`` followed one and two
       slots later by a snapshot start and end. The group ends ``LIVE`` on
       the new book and every report counts. An ``UNKNOWN_ID`` is sent when
       entry 2 of a republished snapshot has left, with ``m_axis_tob`` ready
       and with it stalled for 300 cycles. No snapshot end goes out, the gap
       update follows the last entry, and the engine view ends ``STALE``.
   * - B4, a reset of one block alone leaves the two out of step
     - ``test_end_to_end``
     - The steps after each reset, with the engine's quotes checked.
   * - B5, a single hash fills the order table early
     - ``test_capacity.test_fill_random_ids``,
       ``test_capacity.test_fill_sequential_ids``,
       ``test_capacity.test_two_buckets_and_stash``
     - The stated capacity with random and consecutive IDs, and the exact
       point of the first ``ORDER_FULL`` for one bucket pair.

In the stalled case of B3 we allow up to two snapshot entries after the
error, the one held on the port and one picked behind it, because the
specification lets an update already picked keep its values. In the ready
case we take it that the fall to ``STALE`` reaches the publisher within the
64 cycles that the specification gives an error report, so the 39 entries
still to go (78 cycles) must not all leave.

Not covered
-----------

We have not run line and branch coverage, cover points, formal proofs or
the builder's mutants, and its synthesized netlist has not been
simulated. ``test_capacity`` fills the order table at the product's
``BUCKET_BITS`` but with 64 leaves, so the product's pool of 1,024 leaves is
emptied by no test. Ceilings are changed only while their group is quiet,
as the specification asks, so a ceiling write racing messages in flight is
not tested. The epoch wait is shown at ``BUCKET_BITS`` 9 only.

Running the tests
-----------------

``make test-book`` runs every module and the model's pytest cases.
``BOOK_TESTS`` picks modules by name and ``BUILD`` names the output folder,
for example::

   make test-book BOOK_TESTS="test_capacity test_review" BUILD=build/mine

A ``BOOK_SIZE.<module>`` line in the Makefile gives a module's
``GROUPS``, ``BUCKET_BITS`` and ``LEAF_BITS``, and ``BOOK_SEED.<module>`` its
seed. ``test_reset`` and ``test_registers`` also run from a random initial
state. Each module writes its log and ``results.xml`` to its own folder
under the build folder. The simulator and its options are described in
``tools/README.rst``.
