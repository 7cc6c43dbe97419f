Adamite-IPE microarchitecture
=============================

The engine is one pipeline around a per-group book. Ingress validates and
commits updates, the scheduler grants one group every six cycles, the store
loads that group's book into one half of a double-buffered image, the two
networks evaluate every path of the group's 42 entries in six cycles, qual
filters the winners and decides whether the launch may pass, and conflate
keeps the results and sends the changed ones. Only m_axis can stall, and only
egress waits for it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``adm_ingress``
     - Framing, validation, sequence check, group state machine, commits,
       group events, speculation open and resolve, drop events
   * - ``adm_store``
     - Direct book RAM (seven banks), book valid bits, image load with merge
       and forwarding
   * - ``adm_sched``
     - Pending bits, arrival times, weighted calendar, one grant per slot,
       speculation hold, launch descriptor
   * - ``adm_net_outright``
     - Two lanes (bid and ask) of 25 paths for one outright per cycle
   * - ``adm_net_spread``
     - Five lanes of 5 paths for five spread sides per cycle
   * - ``adm_qual``
     - Cross suppression, masks, withdraw launches, commit gate
   * - ``adm_conflate``
     - Latest-value and last-sent tables, dirty bits, egress arbitration,
       m_axis
   * - ``adm_csr``
     - AXI4-Lite registers, shadow configuration, counters, cycle stamp
   * - ``adm_ram_1r1w``
     - Every RAM: one read port with one cycle of latency, one write port

Placement of entries
--------------------

The RAMs and the networks work in rows of seven entries. Row *r* (0 to 5) and
bank *b* (0 to 6) hold the entry that network lane *b* produces in network
cycle *r*.

.. list-table::
   :header-rows: 1

   * - Bank
     - Entry in row *r*
     - Lane
   * - 0
     - 2 *r* (bid of outright *r*)
     - outright bid lane
   * - 1
     - 2 *r* + 1 (ask of outright *r*)
     - outright ask lane
   * - 2 to 6
     - 12 + 5 *r* + *b* − 2
     - spread lane *b* − 2

``rtl/adm_entry_map.vh`` holds this table and the instrument legs. Both the
direct book and the implied table use it, so one cycle's seven results always
fall in seven different banks of one row, and a load reads one row per cycle.
The book's RAM address is group × 6 + row. The conflation RAMs use
group × 8 + row, which saves an adder in front of the egress read.

Launch timing
-------------

Cycle numbers are relative to the grant cycle *G*, the cycle in which
``load_valid`` is high. *S* = *G* + 6 is the snapshot cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *G*
     - ``load_valid``, ``load_group``, ``load_half`` from the scheduler. The
       store reads row 0.
   * - *G* + 1 to *G* + 6
     - Rows land in the image half one per cycle. Row 5 is read in *G* + 5
       and lands in *G* + 6 = *S*.
   * - *S*
     - Snapshot. The image, the book valid bits, the group's state and stamp,
       its configuration and the speculation state are taken as they stand at
       the start of *S*, which reflects every event in cycles before *S*. An
       event in cycle *S* or later is not in the launch and leaves the
       group's pending bit set.
   * - *G* + 7
     - ``desc_valid`` pulses with the descriptor. The image half is complete
       and stays on the image outputs until *G* + 12. Network cycle 0 selects
       its operands.
   * - *G* + 7 + *c*
     - Network cycle *c* (0 to 5) selects operands for row *c*
   * - *G* + 15 + *c*
     - ``outright_valid`` and ``spread_valid`` with row *c* results
   * - *G* + 15 + *c*, *G* + 16 + *c*
     - Qual (cross, masks, withdraw). The gate is decided when row 0
       arrives, and its pass, re-pend and squash pulses come in *G* + 16.
   * - *G* + 17 + *c*
     - ``qual_valid`` with row *c* of a passed launch
   * - *G* + 17, *G* + 18
     - Conflate reads the last value sent for row 0, compares and writes it
   * - *G* + 24
     - Egress may pick the group, its last row being written
   * - *G* + 27
     - The first quote of the launch is offered on m_axis

The next grant comes at *G* + 6 into the other image half, and the one after
at *G* + 12 reloads this half from *G* + 13, one cycle after network cycle 5
read it. A group is loading from *G* to *S* and is not granted meanwhile, so
it is never granted in two consecutive slots.

Idle latency with speculation: head accepted in cycle 0, ``spec_open`` in
cycle 1, grant in 2, descriptor in 9, row 0 results in 17 (the gate is
decided then), row 0 leaves qual in 19, conflate reads and writes it in 19
and 20, the last row is written in 25, egress picks from 26 and the first
beat is offered in 29. Every entry of the launch has the same first-quote
latency, because the group waits for its last row before egress serves it.

Internal buses
--------------

Every signal below is a registered output of the unit that drives it unless
it is called a lookup. A lookup is combinational from the owner's registers
(a group-indexed multiplexer) and reflects events of earlier cycles only.
``GROUP_W`` is ``$clog2(GROUPS)``.

Ingress to store, scheduler, qual and csr
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``commit_valid``, ``commit_group``, ``commit_entry``,
       ``commit_price``, ``commit_qty``
     - One committed update, in the cycle after its tail is accepted. At
       most one in two cycles.
   * - ``commit_clear``
     - With ``commit_valid``: the commit is a snapshot start, so the group's
       book is cleared before this entry is written
   * - ``event_valid``, ``event_group``, ``event_seq``, ``event_state``,
       ``event_arrival``, ``event_arrival_aged``
     - A group event (commit or gap), in the same cycle as the commit.
       ``event_seq`` is the new last-event sequence, ``event_state`` the
       state after the event, ``event_arrival`` the ``timestamp`` of the
       head's acceptance with its aged bit.
   * - ``drop_valid``, ``drop_group``, ``drop_cause``
     - One dropped packet (causes in ``adm_defs.vh``). A gap is reported
       here with cause ``GAP`` as well as an event. ``drop_group`` is
       meaningless for cause ``UNROUTED``.
   * - ``spec_open``, ``spec_group``, ``spec_id``, ``spec_entry``,
       ``spec_price``, ``spec_qty``, ``spec_arrival``,
       ``spec_arrival_aged``
     - An open speculation. Raised in the cycle after a head without the
       snapshot flag, with instrument 20 or below and TDEST below
       ``GROUPS``, is accepted for a ``LIVE`` group, and held through the
       cycle of its resolution. ``spec_id`` increments by one for each new
       speculation. When the next qualifying head is accepted in the cycle
       of a resolution, ``spec_open`` stays high into the next cycle with
       the new ``spec_id``. A head that breaks a packet which held a
       speculation does not open a new one, because its resolution and the
       new opening would need the same cycle.
   * - ``resolve_valid``, ``resolve_id``, ``resolve_commit``,
       ``resolve_seq``
     - The speculation's outcome, one cycle after its tail (or the beat that
       broke its packet) is accepted. A commit has ``resolve_commit`` high,
       comes in the same cycle as its ``commit_valid`` and gives the
       sequence. ``spec_open`` is still high in this cycle and, unless a new
       speculation opens, low in the next.
   * - ``launch_lookup_group`` → ``launch_lookup_state``,
       ``launch_lookup_seq``
     - Lookup of a group's state and last-event sequence, for the snapshot
   * - ``status_lookup_group`` → ``status_lookup_state``,
       ``status_lookup_expected``, ``status_lookup_last``
     - Lookup for the status registers. Every event, commit or gap, writes
       the expected sequence as its own sequence + 1, so after a gap it
       follows the last event and not the last commit.

Scheduler to store, networks and qual
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``load_valid``, ``load_group``, ``load_half``
     - A grant: load this group into this image half. Halves alternate.
       Also drives the launch trace port and the slot counter.
   * - ``desc_valid``
     - One-cycle pulse in *G* + 7 with the descriptor below
   * - ``desc_group``, ``desc_stamp``, ``desc_live``
     - Group, stamp (last-event sequence at *S*), group ``LIVE`` at *S*
   * - ``desc_count``, ``desc_genlim``, ``desc_bid_mask``,
       ``desc_ask_mask``
     - Configuration at *S*
   * - ``desc_spec``, ``desc_spec_id``, ``desc_overlay_entry``,
       ``desc_overlay_price``, ``desc_overlay_qty``
     - The launch carries this open speculation as an overlay
   * - ``desc_arrival``, ``desc_arrival_aged``
     - Arrival ``timestamp`` of the oldest event the launch newly reflects,
       with its aged bit
   * - ``cfg_lookup_group`` → ``cfg_lookup_*``
     - Lookup of the shadow configuration in csr

A launch carries the speculation only when it was granted on the
speculation's request alone (no pending event for the group at the grant) and
``spec_open`` is still high for that ``spec_id`` at *S*. While such a launch
is in flight and its speculation is open, the group is not granted again.

Store to networks
~~~~~~~~~~~~~~~~~

``image_price``, ``image_qty`` and ``image_valid`` present the most recently
completed image half, indexed by entry number (entry *e* at bits
*e* × width). ``image_valid`` is the book's valid bit at *S*, and the price
and quantity of an entry whose bit is clear are zero. They change only in
*G* + 7 of each launch. The networks treat quantity 0 as absent.

Both networks share ``adm_net_launch`` (row counter, descriptor hold, overlay
and expiration-count masking, valid and row pipeline) and ``adm_net_tree``
(a compare-select tree whose leaf position is the path number, the leaves
being in leg-key order).

Networks to qual
~~~~~~~~~~~~~~~~

``outright_*`` (two lanes, bid then ask) and ``spread_*`` (five lanes) are
valid together in *G* + 15 + *c* with ``*_row`` = *c*. Per lane: ``present``
(a valid path won), ``price``, ``qty``, ``gen``, ``legs``, and the direct
quote on the opposite side of the lane's target after the overlay and the
expiration count (``opp_valid``, ``opp_price``). Lane *b* of the full row is
bank *b*: outright lanes are banks 0 and 1, spread lanes banks 2 to 6.

Qual to conflate, scheduler and csr
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``qual_valid``, ``qual_row``, ``qual_first``, ``qual_last``,
       ``qual_group``, ``qual_stamp``, ``qual_present``, ``qual_price``,
       ``qual_qty``, ``qual_gen``, ``qual_legs``
     - Six rows of a passed launch in *G* + 17 to *G* + 22, seven banks
       each. ``qual_present`` low means absent (price and the rest are
       then 0).
   * - ``repend_valid``, ``repend_group``, ``repend_arrival``,
       ``repend_arrival_aged``
     - A dropped launch: set the group's pending bit again
   * - ``pass_valid``, ``pass_group``, ``pass_service``
     - A passed launch and its service time (16 bits, saturating)
   * - ``squash_valid``, ``squash_group``
     - A launch dropped at the gate

The gate passes a launch without ``desc_spec``. A speculative launch passes
when its speculation resolved as a commit, with the resolution's sequence as
its stamp. It is dropped when it was squashed or is still open (``spec_open``
with the same ``spec_id``). Qual keeps the last outcome of each speculation
identifier. Identifiers cannot alias: a new speculation needs two beats, and
a launch reaches the gate 9 cycles after its snapshot, so at most five newer
speculations exist by then.

Csr to the rest
~~~~~~~~~~~~~~~

``timestamp`` is a free-running 17-bit cycle counter. ``cfg_write_valid``
and ``cfg_write_group`` pulse in the cycle after every accepted ``CFG``,
``BID_MASK`` or ``ASK_MASK`` write and set the group's pending bit. The
shadow registers and the lookups change at the end of that cycle, so a write
accepted in *S* − 1 is not in the launch whose snapshot is *S*. Csr counts grants from
``grant_valid``, drops from ``drop_*``, passes and worst service from
``pass_*`` and gate drops from ``squash_*``.

Scheduler
---------

Pending bits are set by events, configuration writes and re-pends, and
cleared at the snapshot. A set in cycle *S* wins over the snapshot's clear.
Each pending group remembers the arrival of its oldest unreflected event. A
group requests when it is pending, or when an open speculation is for it and
has not yet been taken by a grant.

Grants follow a calendar of Σ*w* positions (at most 128), built from the
weights of the groups' last launches. Position *p* goes to the group whose
next slot has the earliest deadline among those already released: a group's
*c*-th slot in a round (from 0) is released at *c* · Σ*w* / *w* and due by
(*c* + 1) · Σ*w* / *w*, with ties to the lower group. This keeps every group
within one slot of its share after any prefix of a round. The comparisons use
cross-multiplied integers, so no division is needed.

In every slot the launcher grants the first position from its pointer whose
group is requesting and grantable, and moves the pointer past it. A position
skipped because its group is loading is owed to that group, which is granted
at its next requesting slot before the search from the pointer. The debt is
one flag per group, cleared at any grant where its group is not requesting,
so at most the held group and the loading group are owed after a calendar
grant. That, and the window of each calendar position, give the service
bound that the specification states under "Scheduling". A weight
change rebuilds the calendar in a second buffer, a position every three
cycles, and the launcher switches buffers at the first end of a round after
the rebuild. A change made during a rebuild waits for that rebuild's switch
and then one more. The search is pipelined over the six cycles of the slot.
Reset loads the calendar for equal weights directly, so no rebuild follows
it, and a request in the first cycle after reset is granted one cycle later
than usual.

A launch carries the speculation only when the group had no pending event in
the cycle of the grant decision and in *G*, and the same ``spec_id`` is still
open at *S*.

Arrival times and service time
------------------------------

An arrival time is the 17-bit ``timestamp`` of the cycle in which the work
came in, and it travels and is held together with an aged bit. That covers
the head and speculation arrivals in ingress, each group's oldest arrival,
the speculation and launch registers and the descriptor in the scheduler,
and qual's descriptor queue and re-pend. A new stamp (a head, a speculation
or a configuration write) starts with the bit clear. We split time into
blocks of 2^16 cycles. In the last cycle of a block (``timestamp[15:0]`` all
ones), every one of these registers sets its aged bit if the arrival's bit 16
differs from ``timestamp[16]``, whether it holds the arrival or loads it in
that cycle, and the bit never clears while the arrival is held. An arrival
from two or more blocks back is therefore always aged, and one that is not
aged is less than 2^17 cycles old, so the 17-bit difference
``timestamp`` − arrival is exact for it.

At the gate qual sets ``pass_service`` to 0xFFFF when the arrival is aged or
the difference is 65,536 or more, and to the difference otherwise. The
service time is therefore exact up to 65,534 cycles and reads 0xFFFF from
65,535 on, however long the wait. ``WORST`` keeps the largest, so it
saturates in the same way. For example, a head accepted at ``timestamp``
0x00010 whose launch passes 131,088 cycles later sees ``timestamp`` 0x00020
again, and the bare difference would say 16 cycles. Its arrival became aged
at the end of the second block, so the service time is 0xFFFF.

Qual keeps the subtract off its head select. Each of the two queue entries
registers its arrival's age for the next cycle, ``timestamp`` − arrival + 1,
and the gate only picks the head's age and saturates it. A descriptor is
queued at least 8 cycles before its row 0, so the registered age is always
ready in the gate cycle.

Conflate
--------

The latest-value RAM (price, quantity, generation, legs, stamp) is written by
the result path and read by egress. The last-sent RAM (price, quantity,
generation, legs) is read by the result path and written by egress. Latest
valid, sent valid and dirty bits are flops. A result row reads the last-sent
row in its first cycle, compares in the second, and writes the latest row and
the bits. The egress pick is the send: it clears the dirty bit and marks the
value as sent, and until the last-sent RAM is written that value is bypassed
into the result compare. A result that differs from the in-flight value sets
the dirty bit again. A group is not picked from the first row write of its
launch until the last row is written.

RAMs
----

``adm_ram_1r1w`` has parameters ``WIDTH`` and ``DEPTH``, one write port
(``wr_en``, ``wr_addr``, ``wr_data``) and one read port (``rd_en``,
``rd_addr``, ``rd_data`` registered, one cycle of latency). A read of the
address being written in the same cycle returns the old data. Contents are
never reset. In the ASAP7 flow the wrapper instantiates ``fakeregfile_128x64``
macros (one per 64 bits of width), otherwise a behavioural array.

.. list-table::
   :header-rows: 1

   * - RAM
     - Instances
     - Words × bits
   * - Direct book
     - 7
     - 96 × 56
   * - Latest value
     - 7
     - 128 × 92
   * - Last sent
     - 7
     - 128 × 60
