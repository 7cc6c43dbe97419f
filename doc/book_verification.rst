Order-book builder verification
===============================

We verify the order-book builder at the top level (``adm_book_top``) against
one transaction-level reference model, and its three hardest units (the
order table, the level stage and the ingress) on benches of their own. The
model and every top-level test were written from the Adamite-IPE order-book
builder interface specification without reading the RTL, and the bound
checkers of ``rtl/checkers/book_checkers.f`` run in every simulation.
Expected beats, register values and depth reads come only from the model.

Reference model
---------------

``dv/book/model.py`` takes the accepted feed beats in order and keeps what
the ports can show: the group state machine with its sequences and
counters, the orders of every group in a dictionary, and the levels of each
book side in leaves of up to 16, split and freed by the specification's
rules. It keeps the occupancy of every bucket of both banks and the stash
count only to know when an ``ADD`` fails with ``ORDER_FULL``, and the leaves
only to know when a level operation fails with ``LEVEL_FULL``. The bucket
index is the specification's hash of the ID with the group bits XORed into
its top bits, so the same ID of two groups lands in different buckets. A
snapshot start frees the places of its group at once. The model has no
epochs and no scrubber, because the ports show only that the freed places
are free.

For the publisher the model writes a log per group: the new value of every
entry that an applied message changed (after the whole message), and the
clear, ``LIVE``, ``STALE``, enable, disable, republish and ``OUT_SEQ``
events, in message order. Two events name an update owed beyond what the
state changes imply. A gap event follows the clear of a group that was
``LIVE`` with its publish enable set, and a snapshot event follows the
enable of a ``LIVE`` group. Register reads and writes go to the model as
well.

``dv/book/test_model.py`` checks the model on worked cases with pytest,
among them the specification's 256 levels built best first and 151 built
worst first, two full buckets and the stash, the reprices of the design
review, and the hash example of the specification (ID 1 at bucket 0x25D of
bank 0 in group 0 and 0xA5D in group 1). Other cases show that an aligned
run of IDs fills every bucket once in every group, that 16 groups which
number 1,024 orders from 1 need no stash, and that a ``MARK`` or an
unchanged ``MODIFY`` behind a level error counts in ``STALE``. A further
set feeds hand-made update streams to the scoreboard and requires it to
accept the specification's order and refuse the wrong one.

The model does not know when an order or level error reaches the group
state machine. The specification lets a message of the same group whose
tail arrives within 64 cycles (plus the epoch wait of the message that
found the error) be judged as if the group were still in its old state,
which changes the counter of a gap or an old message. The testbench
therefore holds back a message with a forced sequence (a gap or an old one)
until 72 cycles after the last tail of its group that found such an error.
The hold-back counts from the tail and adds no epoch wait. In-sequence
messages and new snapshot starts are not held, since the model and the
specification count them the same either way.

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
group's previous update where everything about it fits. The rules are
these.

.. list-table::
   :header-rows: 1

   * - Update
     - Where it fits
   * - Change
     - The group is ``LIVE`` and enabled, the entry holds the update's
       value, the entry changed since it was last picked, no gap update is
       owed, and the sequence is ``OUT_SEQ`` + 1.
   * - Gap (entry 0, price and quantity 0, no flags)
     - A gap update is owed and the sequence is ``OUT_SEQ`` + 2. One is owed
       after a fall to ``STALE`` of an enabled group that was ``SYNC`` or
       ``LIVE``, after the enable of a group that is not ``LIVE``, and after
       the clear of a ``LIVE`` enabled group. Only a disable cancels it, so
       a later clear leaves it owed.
   * - Snapshot entry 0
     - The group is ``LIVE`` and enabled with the entry's value, no gap
       update is owed, and a snapshot was started since the last one began.
       A snapshot starts when an enabled group goes ``LIVE``, when a
       ``LIVE`` group is enabled, and on a republish of a ``LIVE`` enabled
       group.
   * - Snapshot entries 1 to 41
     - In entry order, each at a point after the one before it with the
       entry's value, and none after a clear, a fall to ``STALE`` or a
       disable. The end flag is on entry 41 alone.

An owed gap update therefore has to leave ahead of any later update of its
group. The dirty bits of a group are taken as cleared by a clear, a fall to
``STALE``, ``LIVE``, a disable, the snapshot of an enable and a republish
of a ``LIVE`` enabled group, so a change that one of these covers may not
be sent again after it. Every published value is thus a value that the
model's book held after a whole message, since the entry was last sent.

An ``OUT_SEQ`` write takes effect for the picks from two cycles after its
handshake, and the port does not show when an update was picked. The
monitor therefore notes the edge at which each head was first offered. An
update first offered no later than the cycle after the write was picked
before the write took effect, so it must fit a point ahead of the write and
keep the old numbering. The first update of the group offered later may fit
either side, because its pick can meet the write. Every update after that
one must fit behind the write and count from the written value, and once an
update has taken the written numbering the old one never returns. This
takes an update to reach the port within two cycles of its pick while the
port is ready, which the specification does not state. After a stall of
``m_axis_tob`` in the 256 cycles up to the write we allow two such updates,
the one picked behind the update held on the port and the one that meets
the write.

After quiescence the scoreboard reports changes, gap updates and snapshots
still owed and last values that differ from the model's top. ``check_all``
then reads every counter, ``STATE``, ``ORDER_COUNT``, ``LEAF_COUNT``, the
ceilings, ``FREE_LEAVES``, ``RECOVERY``, ``STICKY`` and ``irq`` and compares
them with the model, compares ``OUT_SEQ`` with the updates seen, and reads
every level of the chosen book sides and the one past the last.

Directed tests add three checks of their own from ``dv/book/directed.py``.
``publish_one`` sends one message with the publisher idle and requires
exactly one change update with the model's new top of its entry within 64
cycles when the top moved, and no update of the group within 48 cycles when
it did not. ``EngineView`` runs the engine's group state machine on the
updates that leave the builder, so a test can check that a connected engine
ends ``LIVE`` on the model's top of book, or ``STALE``. ``colliding_ids``
finds IDs of a given group whose two buckets are given ones. Each bucket
bit is a parity of the ID, XORed with a group bit in the top four, so the
IDs of one bucket pair are the solutions of 2 × ``BUCKET_BITS`` linear
equations over GF(2), and every ID found is checked with the model's hash.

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
       and of a ``STALE`` group, an order error in a snapshot with the port
       stalled and ready, and ``OUT_SEQ`` writes. Publish enables: disabled
       groups send nothing, the enable of a ``LIVE`` group sends one whole
       snapshot from entry 0 with the model's current tops (also after
       changes dropped while it was disabled), a write that leaves an
       enable set sends nothing, and the enable of a ``STALE`` and of a
       ``SYNC`` group sends one gap update each.
   * - ``test_out_seq_race``
     - product
     - ``OUT_SEQ`` written 2 to 22 cycles after a ``REPUBLISH`` of a
       ``LIVE`` group with a book on all 42 sides, so that the write meets
       every phase of the snapshot's picks. The written value is 0x2c with
       the group at 0x2a before the republish, the sequence of the last
       update seen, the one after it, one 5 older and one 0x80000000 away.
       The updates picked before the write keep their numbers, the later
       ones count from the written value, and ``OUT_SEQ`` reads the last
       one sent.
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
       Throughput on twelve book sides that each hold one full leaf, with
       ``ADD`` messages at existing prices and quantity-only ``MODIFY``
       messages back to back, 1,200 in all.
   * - ``test_mutants_gaps``
     - product
     - Directed cases for faults that the drawn tests let through: a
       quantity-only ``MODIFY`` downwards on a level of two orders, a
       snapshot start over a bid side of three leaves, the order in which
       dirty book sides leave after a stall, and ``DEPTH_CTRL`` read in the
       cycle after the start and while busy, with bit 1 clear until the
       result is in.
   * - ``test_end_to_end``
     - 4, 8, 8
     - The builder into the engine through a wrapper that holds both, with
       random traffic and then the steps after a reset of the builder alone
       and after a reset of the engine alone. A second test resets the
       builder alone and lets the feed rebuild half the groups before
       ``PUBLISH_ENABLE`` is written. Those groups must send their
       snapshots first and the others a gap update. The engine's quotes
       are checked against its own model.
   * - ``test_capacity``
     - 16, 12, 6
     - 16,384 random IDs and 16,384 consecutive IDs with no ``ORDER_FULL``,
       each followed by 2,048 lookups and replacements at the full table,
       and the random IDs by a ``DELETE`` of every order. 16 groups that
       each number 1,024 orders from 1, with no stash and no ``ORDER_FULL``,
       then 512 replacements and a ``DELETE`` of every order of two groups.
       Two buckets and the stash filled by colliding IDs of group 0 up to
       the first ``ORDER_FULL``, which groups 0 and 1 each receive for IDs
       chosen to reach the same two buckets in their own group, and
       removals that free a place for an ``ADD`` in the next slot. The order
       ceiling. The leaf pool emptied, a book side at 16 leaves and the leaf
       ceiling, each failing with ``LEVEL_FULL``.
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
     - The cases of the first design review, below.
   * - ``test_review_fixes``
     - 16, 6, 10
     - The cases of the second design review, below.

The sizes of ``test_capacity`` keep the product's order table, which the
stated capacity needs, with a pool of 64 leaves so that the pool empties
after 64 book sides. A fill of 16,384 ``ADD`` messages takes 32,848 cycles,
35 to 80 seconds of wall time with four modules running at once.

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

``test_review_fixes`` runs at ``BUCKET_BITS`` 6 for the opposite reason.
Its test of a report racing a snapshot start sends 52 rounds, each with two
new snapshot starts of group 7, and reads ``STATE`` after each round. At the
product's sweep of 4,096 slots the 64th start within one sweep waits for
its epoch, as the specification requires, and while it waits the group
reads ``STALE``. That is what a report wrongly applied to the
rebuilt group would show, so waiting for the epoch instead would hide the
fault the test looks for. With a sweep of 64 slots and rounds about 330
cycles apart, no start waits. The module's other tests need group 9 but no
particular table or pool size, and they show the same cases at this size.

Unit benches
------------

``make test-book-units`` runs three plain SystemVerilog benches, each
against a model of its own written from the specification's rules and each
ending on a ``PASSED`` line. The unit's checker is bound in every one.

.. list-table::
   :header-rows: 1

   * - Bench
     - Size
     - Contents
   * - ``orders``
     - 4 groups, ``BUCKET_BITS`` 4
     - 12,000 random messages back to back through the order table, with
       scrubber slots and clears. Narrow ID pools chosen through each
       group's hash crowd every group into the same buckets, and a wide
       pool keeps one ID live in several groups at once. Outputs are checked
       cycle by cycle, and 64 clears of one group with a sweep after each
       bring its epoch back to the first value.
   * - ``levels``
     - 2 groups, ``LEAF_BITS`` 5
     - The level stage against sorted leaves, with the leaf allocator
       replaced by a stub written from its port contract. Directed splits
       and reprices, random traffic, a full book side, the empty pool, the
       leaf ceiling, clears, and timed runs on full leaves that must take
       two cycles per operation plus one slot per real split.
   * - ``ingress``
     - 16 groups, ``BUCKET_BITS`` 12
     - Every issued message checked against the specification's hash with
       the group, and error reports of the old epoch from the order and the
       level stage that meet the validation of a new snapshot start, which
       must leave the group ``SYNC``. A report of the current epoch alone
       must make the group ``STALE``.

Design-review findings
----------------------

The fixes of the builder's two design reviews are shown by these tests.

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
   * - R1, a new snapshot start of a ``LIVE`` group leaves the engine
       quoting a cleared book
     - ``test_review_fixes.test_clear_of_a_live_group``
     - Snapshots of ``LIVE`` enabled groups with ``m_axis_tob`` ready and
       stalled. Exactly one gap update goes ahead of the new snapshot, with
       at most the two updates already picked before it, the engine view
       goes ``STALE``, ``SYNC`` and ``LIVE`` on the new tops, and two
       one-message snapshots back to back send one gap update.
   * - R2, an enable after a feed snapshot sends nothing
     - ``test_review_fixes.test_enable_after_a_feed_snapshot``,
       ``test_end_to_end.test_builder_reset_snapshot_before_enable``
     - After a reset of the builder alone, a group that the feed made
       ``LIVE`` sends its whole snapshot on the enable, from the written
       ``OUT_SEQ`` + 1, and a group that is still ``STALE`` sends one gap
       update.
   * - R3, groups that number their orders alike crowd one bucket pair
     - ``test_capacity.test_fill_groups_numbered_alike``
     - 16 groups of IDs 1 to 1,024 fill the stated capacity with no stash.
   * - R4, every add to a full leaf costs a slot
     - ``test_targets.test_throughput_full_leaves``
     - One message every two cycles on book sides of full leaves.
   * - R5, an epoch reused before the sweep reached its records
     - ``test_snapshots``
     - The epoch wait and cleared orders invisible behind the start.
   * - R7, an applied message behind a level error is not counted
     - ``test_review_fixes.test_no_level_operation_after_a_level_error``
     - A ``MARK`` and an unchanged ``MODIFY`` 0 to 25 idle cycles behind a
       ``LEVEL_FULL`` each count in ``STALE``, and a depth read shows the
       frozen book.

Two more tests of ``test_review_fixes`` cover readings that the second
review asked the specification to state. In
``test_republish_clears_dirty_bits`` six book sides change while
``m_axis_tob`` is stalled, and after a republish none of them is sent again
behind the snapshot. In ``test_report_racing_a_snapshot_start`` a
``LEVEL_FULL`` (41 rounds) or an ``UNKNOWN_ID`` (11 rounds) is followed
after 0 to 40 idle cycles by a new snapshot start of the same group, and the
group must end ``SYNC`` or ``LIVE`` as the start made it, never ``STALE``.
R6, the error window counted from the epoch wait, changes the timing table
of the specification only, and no test measures it.

In the stalled case of B3 we allow up to two snapshot entries after the
error, the one held on the port and one picked behind it, because the
specification lets an update already picked keep its values. In the ready
case we take it that the fall to ``STALE`` reaches the publisher within the
64 cycles that the specification gives an error report, so the 39 entries
still to go (78 cycles) must not all leave.

Results
-------

The figures are from one run of ``make test-book`` with four jobs and one
of ``make test-book-units``, on the design as it stands with this document.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Outcome
   * - ``make test-book``
     - 153 tests: 68 in 14 modules (two of them also from a random
       initial state) and 85 model cases
     - all passed
   * - ``make test-book-units``
     - ``orders``, ``levels`` and ``ingress`` benches
     - passed

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Throughput on different book sides
     - one message every 2 cycles
     - 1,135 messages in 2,270 cycles
   * - Throughput on full leaves
     - one message every 2 cycles
     - 1,135 messages in 2,270 cycles
   * - One book side, without price changes, with 30% price-changing
       ``MODIFY`` and with price-changing ``MODIFY`` only
     - one level operation every 4 cycles
     - 4.0002, 4.0001 and 4.0000 cycles per operation
   * - Latency, tail to update head, 252 messages
     - at most 24 cycles
     - 16 or 17 cycles
   * - Epoch wait at ``BUCKET_BITS`` 9, four rounds, beyond the usual
       spacing of snapshot starts
     - at most 2,048 cycles
     - 1,559 to 1,623 cycles
   * - Level bench, full leaves without and with splits
     - 2 cycles per operation plus one slot per split
     - 2.00 and 2.17 cycles per operation, both at their limit

The order bench ran 12,000 messages with the stash at its peak of 16 and
11 epoch wraps, and the ingress bench checked the hash of 421 messages.

Not covered
-----------

We have not run line and branch coverage, cover points or formal proofs on
the builder, and its synthesized netlist has not been simulated. The
builder's mutants have their own table and runner (``make mutants-book``),
and their run is not among the results above. ``test_capacity`` fills the
order table at the product's ``BUCKET_BITS`` but with 64 leaves, so the
product's pool of 1,024 leaves is emptied by no test. Ceilings are changed
only while their group is quiet, as the specification asks, so a ceiling
write racing messages in flight is not tested. The epoch wait is shown at
``BUCKET_BITS`` 9 only.

Running the tests
-----------------

``make test-book`` runs every module and the model's pytest cases, and
``make test-book-units`` the unit benches. ``BOOK_TESTS`` picks modules by
name and ``BUILD`` names the output folder, for example::

   make test-book BOOK_TESTS="test_capacity test_review" BUILD=build/mine

A ``BOOK_SIZE.<module>`` line in the Makefile gives a module's
``GROUPS``, ``BUCKET_BITS`` and ``LEAF_BITS``, and ``BOOK_SEED.<module>`` its
seed. ``test_reset`` and ``test_registers`` also run from a random initial
state. Each module writes its log and ``results.xml`` to its own folder
under the build folder, and each bench its log to ``test-book-units``. The
simulator and its options are described in ``tools/README.rst``.
