Design review
=============

The architecture was reviewed twice before the RTL was written, by readers
who had not written it and who worked concrete cases through it. Each row
below is a case that broke the plan, the fix now in the design, and the test,
checker or run that shows the fix. Severity is high where quotes at the port
would be wrong, lost or duplicated, or a target missed.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Egress holds entry *e* (sent value A, held value B) while m_axis is
       stalled, and a result C, A or absent arrives. Marking *e* clean when B
       leaves loses C, loses the revert to A, or resends an unchanged value.
     - high
     - The pick is the send. It clears the dirty bit and makes the picked
       value the last value sent, which is bypassed into the result compare
       until the last-sent RAM is written. A later differing result sets the
       dirty bit again.
     - ``test_conflate.test_held_beat_races``,
       ``test_conflate.test_result_meets_pick``,
       ``test_stress.test_long_stalls``, conflate checker (no clean pick, no
       unchanged value resent)
   * - A launch takes an overlay, a second launch of the group snapshots
       before the tail without it, and passes after the first with an older
       stamp.
     - high
     - The overlay rides only on a launch granted on the speculation alone,
       and the group is not granted again while that launch's speculation is
       open.
     - ``test_speculation.test_delayed_tail_with_cfg_write``,
       ``test_sched.test_speculation_alone_and_hold``, top checker (launches
       and quotes never go back in the group's event order)
   * - A late tail drops a launch that also carried committed work, and the
       committed update misses the saturated latency target.
     - high
     - A launch with pending work never carries the speculation.
     - ``test_sched.test_speculation_with_pending_work``,
       ``test_targets.test_saturated_latency``
   * - Cross suppression reads the image half after it was reloaded with
       another group's book.
     - high
     - Each lane carries its target's opposite direct quote down the
       pipeline.
     - ``test_net.test_sweep`` (back-to-back launches of different books),
       ``test_random``
   * - A recovery snapshot broken by a gap is resumed by the next
       snapshot-flagged update and the group goes live with half a book.
     - high
     - ``STALE`` takes only a snapshot start.
     - ``test_protocol.test_gap_inside_snapshot``
   * - A lost tail makes the next group's head the tail of a broken packet,
       so that group shows a gap.
     - high
     - A TLAST-low beat where a tail is expected ends the open packet and
       starts a new one.
     - ``test_protocol.test_framing``, ``test_targets.test_isolation``
   * - A one-update snapshot clears the book while a withdraw launch of the
       group is loading, and the rows already loaded publish old entries
       under the new stamp.
     - high
     - Image validity comes from the book's valid bits at the snapshot, and
       a snapshot-flagged head never opens a speculation.
     - ``test_speculation.test_snapshot_during_own_load``,
       ``test_store.test_commit_at_every_load_cycle``, store checker (image
       equals a shadow of the committed book)
   * - Deficit counters that follow the requesting set are not round robin
       under saturation, and one group waited 23 slots.
     - high
     - A calendar built from the configured weights, walked with skips.
     - ``test_sched.test_round_robin_equal_weights``,
       ``test_targets.test_saturated_latency``
   * - The weighted-share bound of the counter scheduler was wrong (1.08
       slots per prefix, and 70, 30 and 48 launches for three equal groups
       with one flickering).
     - high
     - The calendar places slots by earliest deadline, which keeps every
       prefix within one slot.
     - ``test_sched.test_share_*``, ``test_targets.test_weighted_share``
   * - Entry-order RAM layout puts two results of one network cycle in the
       same bank.
     - high
     - One constant table places each network cycle's seven results in seven
       banks of one row.
     - store and conflate checkers (one access per RAM port per cycle),
       ``test_random``
   * - The area was under-counted and a whole-block layout is impossible.
     - medium
     - Layout runs unit by unit, and ``adm_net_outright`` is two identical
       lane modules.
     - ``make synth`` (cell count per unit in the README)
   * - A delete after a gap carried the last commit's stamp, at which the
       group was still live.
     - medium
     - A launch's stamp is the sequence of the group's last event, the gap
       included.
     - ``test_protocol.test_state_table`` (the scoreboard checks delete
       stamps)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A group in ``SYNC`` expects 205, loses the rest of the snapshot, and
       a complete snapshot starts at 230. The sequence check calls it a gap,
       the group goes ``STALE`` and drops the rest of the snapshot. The same
       happens in ``LIVE`` when 104 is lost and a snapshot starts at 105.
     - high
     - A new snapshot start is checked before the sequence in every state.
     - ``test_protocol.test_snapshot_after_loss``
   * - Group A's deletes take the egress turn in the cycle after group B's
       first changed row is written, so B's two changed entries leave in the
       other order and B's quote sequence depends on A.
     - high
     - A group is not served while its launch writes its rows, and a group's
       entries go in ascending order from the one after its last sent entry.
     - ``test_targets.test_isolation``,
       ``test_conflate.test_order_and_rate``
   * - With group 15 at weight 2 and the others at 1, group 15's two
       positions are adjacent across the round boundary. The second is
       skipped because the group is still loading, and its share halves.
     - high
     - A position skipped because its group is loading is owed and granted at
       the group's next requesting slot, before the search from the pointer.
     - ``test_sched.test_share_owed_position``,
       ``test_targets.test_weighted_share``
   * - With weights 8, 2 and fourteen 1s, earliest deadline alone puts seven
       of the heavy group's slots in the first eight positions, and a window
       starting at position 8 misses the share by 4.3 slots.
     - high
     - A group's *c*-th slot is released at *c* · Σ*w* / *w*, and the
       earliest deadline is chosen among released slots.
     - ``test_sched.test_share_release_times``,
       ``test_targets.test_weighted_share``

Found in verification
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With m_axis stalled, egress had picked up to five quotes ahead of the
       port, so values superseded during the stall still went out, and
       entries never sent went out once before their deletes.
     - high
     - Egress picks only while ``m_axis_tready`` is high or nothing waits,
       and the specification states that a stall holds at most five picked
       quotes.
     - ``test_stress.test_long_stalls``,
       ``test_targets.test_count_reduced_with_unsent``

Release review
--------------

Before release the scheduling guarantee was widened from round robin at equal
weights to a service bound for any weights, so the change was reviewed as
the architecture was, by a reader who had not written it and who worked cases
through the specification and the microarchitecture. The rows below also
hold what the new checker and tests found.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The scheduler checker's cycle bounds stopped for the rest of a run
       once any weight left its reset value or any speculation opened, and
       the proofs assumed equal weights and no speculation. Every test with
       live traffic opens a speculation early, so no test or proof covered
       the weighted scheduler that ships.
     - high
     - The specification states the bound for any weights, in grants to
       other groups and in cycles, with owed slots, the calendar switch and
       the group's own hold. The checker asserts it at any size from the
       weights of the calendar in force, and the proofs leave the weights and
       the speculation inputs free.
     - scheduler checker (every test), ``test_service``, ``test_weights``,
       ``make formal`` (the launcher walk on every calendar the builder
       places, the builder for every weight vector, the bound itself only
       to depth 32, see the README's known issues)
   * - If an owed slot were kept while its group is idle, debts pile up. With
       weights (1, 2, 2, 2) groups 1, 2 and 3 are each owed once, and group 0
       then sees 9 other grants against a bound of 8. At 16 groups with
       weights (1, 2, ..., 2), 14 groups can be owed at once.
     - high
     - The design keeps a debt as a flag and clears it when the group is
       granted or is not requesting at a grant, so at most two groups are
       owed. The specification now says so.
     - ``test_service_cases.test_owed_slots_do_not_pile_up``, scheduler
       checker
   * - The specification counted every update in flight for a ``LIVE`` group
       as a request, but a head that ends a packet holding a speculation, or
       a head with a bad instrument, opens none. Group 2's head ends group
       1's packet and its tail comes 400 cycles later, and the bound promised
       a grant by cycle 109.
     - medium
     - The specification defines the request at the ports, by the heads that
       open a speculation.
     - ``test_service_cases.test_head_ending_packet_opens_nothing``
   * - A configuration write taken by a speculative launch that the gate then
       drops was not covered by the bound, and read literally its snapshot
       reflected the write.
     - medium
     - The specification says a dropped launch's group requests again from
       the seventeenth cycle after the grant and the wait starts there. The
       test then showed that the design requests again even when the dropped
       snapshot took no event, and the specification says that too.
     - ``test_service_cases.test_dropped_launch_requests_again``,
       ``test_service_cases.test_head_ending_packet_opens_nothing``
   * - The weighted-share rule used the sum of all weights, so with only two
       of four groups requesting each got 128 of 256 slots against 64.
     - medium
     - The two-sided share is stated only while every group requests and no
       share is above one half. Otherwise the service bound holds.
     - ``test_targets.test_weighted_share``, ``test_weights``
   * - With weights (1, 1, 1, 6) group 3 had work pending and a speculation
       open, was granted for the work, and then stayed without a grant for
       33 cycles while its tail was outstanding, past its 24-cycle bound.
     - medium
     - The grant takes the speculation even though the launch cannot carry
       it, as the microarchitecture intends, and the commit at the tail is a
       new event. The specification now says that an update in flight
       requests only until its group's next grant. A unit test first written
       to the earlier wording expected a second grant and now checks the
       stated rule.
     - ``test_soak.test_soak``,
       ``test_sched.test_speculation_outlives_plain_launch``
   * - The minimum input delay (40 ps from the clock port) was below the
       clock insertion delay, so hold repair added buffers on every input
       bit, and 50 ps of uncertainty on hold added more on every short
       register path. The units grew 1.3 to 2.5 times in layout.
     - medium
     - Port delays count from the clock pin of one of the unit's flops, which
       stands for the neighbouring register on the same tree, with the
       neighbour's clock-to-output and hold time. Hold has its own 25 ps
       uncertainty, and the script that lifted the cap on hold buffers is
       gone.
     - ``make pnr`` (cells before and after in the README)
   * - The whole-engine layout counted its port delays from the clock port
       with the outside clock ideal, so hold repair padded every input by
       the engine's insertion delay (172 to 219 ps at the fast corner): 43,948
       hold buffers, 18% of the cells, and the worst slow-corner setup path
       an input behind about 40 of them.
     - medium
     - The chip balances its tree to the engine's insertion delay, as for any
       macro, so the top's port delays count from one of its flops as the
       units' do. The specification states the window that the chip must
       match at each corner.
     - ``make pnr-top`` (29,284 hold buffers, figures in the README)
   * - Mutants M21, M31 and M32 survived with no finished proof, so with the
       two waivers five rows were neither killed nor proved, and
       ``make mutants`` still passed.
     - medium
     - Each is proved equivalent from reset, M21 and M32 on all five spread
       lanes with the launch row counter proved to stay on rows 0 to 5, M31
       on the whole of ``adm_ingress``. Each new proof fails on a second,
       behaviour-changing fault. ``make mutants`` fails on an open row or a
       third waiver.
     - ``make mutants``, ``dv/mutants/eqy/prove.py``


Risk gate
---------

The gate's plan was reviewed before any of its RTL was written, by a reader
who had not written it, in ordinary operation, at limits, errors and mode
changes, and against the budgets (G1 to G5). Its specification and
microarchitecture were then reviewed in the same way by another reader who
had written neither, with the plan's fixes in place. The last three rows
came up later, in the gate's port-level kill tests and in its layout.
Severity is high where a wrong order passes, a correct one is rejected, a
message is lost, or a target cannot be met.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - NEW 10 on slot 5, REPLACE to 20, a done FILL of 10 frees the slot,
       then the late REPLACE_REJECTED lands on the reused slot and drops its
       open quantity below what order entry holds.
     - high
     - An OUT or done FILL with a replace pending leaves the slot
       ``CLOSING``, reserving nothing, until the one answer that order entry
       always sends.
     - ``test_flow.test_closing_slot``,
       ``test_risk_model.test_done_fill_with_replace_pending_then_answer``,
       slot checker (``CLOSING`` only with a replace pending)
   * - With orders valid in every cycle the gate frees slot 20 many cycles
       after the strategy saw its done fill, so the strategy's NEW on slot 20
       is rejected as busy.
     - high
     - Reports reach the strategy through the gate, after they have taken
       effect, and a slot may be reused once its release has left on
       ``m_axis_exec``.
     - ``test_flow.test_reuse_at_full_rate``
   * - A REPLACE down, a price-only REPLACE or a CANCEL is rejected after the
       long limit was lowered below the exposure, and a CANCEL of quantity 0
       fails the format check under a kill.
     - high
     - The position check applies only to legs whose reservation rises, and
       a CANCEL always passes.
     - ``test_limits.test_lowered_limit``,
       ``test_limits.test_replace_after_overfill``,
       ``test_checks.test_cancel_under_kill``
   * - After a reset slot 7 is free while order entry still holds its buy of
       100. Its fill hits a free slot, the position never moves, and a NEW of
       100 passes against a real worst case of 200.
     - high
     - Reset sets the global kill until software clears it, fills move
       positions by their own instrument and side on any slot, a CANCEL
       always passes, and software adjusts positions by signed amounts.
     - ``test_reset.test_reset_in_mid_traffic``,
       ``test_kill.test_reset_sets_kill``,
       ``test_reset.test_kill_in_through_reset``
   * - Orders of 60 and 50 on one leg in consecutive cycles. Forwarding the
       first one's new exposure into the second one's decide needs about
       1.9 ns.
     - medium
     - Decisions are forwarded, not values. Prepare computes the position
       check for both outcomes of the transaction ahead, and decide picks
       one by that transaction's registered pass.
     - ``test_limits.test_back_to_back_on_one_leg``,
       ``test_targets.test_order_throughput``. The decide loop has 419.7 ps
       of setup slack before repair (``make synth-risk``) and 437.0 ps at
       the slow corner after layout (``make pnr-risk``).
   * - Two orders on one leg. Prepare reads the 96-entry exposure flops,
       selects the delta of the transaction ahead and forms a sum of six or
       seven operands with the compare, longer than the path that G5 already
       found too slow.
     - high
     - The exposure flops of a transaction's legs are read in fetch, with a
       leg that the transaction in decide writes taken from its write
       values, so prepare starts from registers. A two-cycle prepare is the
       fallback if the gate's synthesis shows a miss.
     - ``make synth-risk`` (prepare 408.9 ps of setup slack before
       repair) and ``make pnr-risk`` (the exposure read into prepare
       210.4 ps at the slow corner after layout), so the one-cycle prepare
       stands.
   * - A throttle write at edge *W* and refills at *W* + *k* × period are
       defined at acceptance, but the buckets were read and written in
       decide, three cycles later, so an order accepted just before a refill
       takes its token and the one at the refill finds the bucket empty.
     - high
     - The check unit delays the throttle write by three cycles and runs the
       refill timers from the delayed write.
     - ``test_checks.test_throttle_edges``,
       ``test_risk_model.test_throttle_refill_edges``
   * - A NEW on slot 9 and a REPLACE of slot 9 three transactions later. The
       REPLACE's RAM read meets the NEW's write at one edge, returns the old
       word, and the REPLACE is rejected as not open. A reference valid bit
       sampled in fetch pairs a new quote with an old price.
     - medium
     - Every decided record that the RAM has not taken is forwarded into the
       base record, and in-use bits, reference valid bits and group states
       are sampled at the edge of their RAM read.
     - ``test_flow.test_report_and_order_on_one_slot``,
       ``test_limits.test_full_rate_near_limits``,
       ``test_reference.test_tail_plus_one``
   * - A FILL of 10 on a free slot is an overfill by the flags table and only
       unexpected by the report table.
     - medium
     - Only a FILL that fits an ``OPEN`` or ``CLOSING`` slot can be an
       overfill.
     - ``test_risk_model.test_unexpected_reports``, ``test_random``
   * - An error accepted at 500 and a write of ``KILL_ON_ERROR`` taking
       effect at 502. The specification did not say which value decides the
       kill at 505.
     - medium
     - The value in force just before the kill's own edge decides.
       Counters, sticky status bits and ``irq`` change at the same edge.
     - ``test_kill.test_error_kill_meets_kill_on_error_write`` (the write
       one edge before, at and after the kill's edge, setting and clearing),
       ``test_risk_model.test_kill_on_error_judged_at_its_edge``,
       ``test_risk_model.test_status_set_meets_clear``
   * - After a reset the strategy reuses slot 7 for a new NEW, and the OUT of
       the order that slot 7 held before the reset fits the new record and
       releases its reservation.
     - medium
     - The specification forbids a NEW on such a slot until the report that
       ends the old order has left on ``m_axis_exec``.
     - A rule for the strategy. ``test_reset.test_reset_in_mid_traffic``
       follows it.
   * - ``G_MAX_QTY`` above 0xFFFFFF was both ignored and refused, and reads
       of ``POS_ADJUST``, writes of ``STATUS`` bit 3 and malformed reports in
       ``REPORTS`` were not defined.
     - low
     - Each is stated once in the register section.
     - ``test_risk_model`` register cases
   * - ``kill_in`` held high through a reset, and a ``STATUS`` read at the
       first edge after it. The specification did not say which edge samples
       the pin again after reset, which edge a read sees bit 3 at, or in
       which cycle ``irq`` rises after its sticky bit.
     - low
     - The first edge with ``rst`` low samples the pin, a ``STATUS`` read
       sees bit 3 as an order accepted at its AR edge would, and ``irq``
       changes at the edge of its sticky bits.
     - ``test_reset.test_kill_in_through_reset``,
       ``test_reset.test_kill_in_changes_in_reset``,
       ``test_kill.test_error_kill_meets_kill_on_error_write``
   * - The layout's worst setup path runs from ``s_axis_exec_tvalid`` to
       ``s_axis_order_tready`` with no register, which the specification
       did not tell the integrator.
     - low
     - The specification states that each input stream's ready depends on
       the other stream's valid within the cycle.
     - ``make pnr-risk`` times the path within the port budgets at both
       ends.
   * - The gate's layout counted its port delays from the clock port with
       the outside clock ideal, so hold repair padded every input by the
       gate's insertion delay, and only a 50 ps setup margin in the repair
       kept detailed routing from failing the short input paths.
     - medium
     - As in the engine, the port delays count from one of the gate's flops,
       the specification states the window that the chip must match, and
       the setup margin is gone.
     - ``make pnr-risk`` (2,172 hold buffers, figures in the README)

Order-book builder
------------------

The builder's plan was reviewed before any of its RTL was written, by a
reader who had not written it, in ordinary operation, at limits, errors,
snapshots and resets, and against the budgets (B1 to B5). Writing the
specification and the microarchitecture changed the plan in places: a
credit-managed FIFO between the order and level stages, a snapshot start's
clear applied when the level pipeline has drained, a new level worse than
a whole full leaf going alone into the new leaf, the window rule for
errors found after the ingress, and the publisher's enable and gap rules.
The two documents were therefore reviewed again in the same way by another
reader who had written neither of them and who did not read the unit RTL
(R1 to R7). Severity is high where a wrong top of book is published, the
book and the engine disagree, or a target cannot be met.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1. The bid holds 100 × 5 (order A alone) and 99 × 10. MODIFY A to
       101 subtracts at 100 first, an idle publisher sends 99 × 10, and the
       engine prices from a book the feed never showed.
     - high
     - The add at the new price goes first, so the top between the two
       operations is the old one or the final one, and the subtract cannot
       fail. The same-book-side target counts such a MODIFY as two.
     - ``test_review.test_b1_reprices``,
       ``test_review.test_b1_reprice_add_fails``,
       ``test_book_model`` reprice cases
   * - B2. An ADD of group 5 two slots ahead of its snapshot start writes
       its leaf and top entry after the clear, and a side that the new
       snapshot leaves empty still publishes its old best.
     - high
     - The clear applies as the snapshot start leaves the level FIFO with
       the level pipeline empty, and a present bit per book side makes an
       empty side publish quantity 0.
     - ``test_review.test_b2_snapshot_behind_operations``,
       ``test_review.test_b2_empty_sides``, the level checker's leaf
       ownership shadow and the publisher checker's present bits
   * - B3. A capacity error found after the group's snapshot start and end
       have passed the ingress makes the rebuilt group ``STALE``, and an
       error during a publisher snapshot lets the engine go ``LIVE`` on a
       book known to be wrong.
     - high
     - Error reports carry their message's epoch and an older one is
       ignored. A ``STALE`` abandons the snapshot in progress and its gap
       update goes out next, and every ``LIVE`` starts a fresh snapshot.
     - ``test_review.test_b3_error_then_snapshot``,
       ``test_review.test_b3_error_during_snapshot``
   * - B4. After a reset of the builder alone its output sequences restart
       behind the engine's last event, and after a reset of the engine alone
       its groups wait for a snapshot that a healthy feed never sends.
     - high
     - Software writes each group's ``OUT_SEQ`` and sets its publish
       enable, and ``REPUBLISH`` sends a group's snapshot from the top
       table. The specification gives the steps after each reset.
     - ``test_end_to_end.test_builder_into_engine``,
       ``test_end_to_end.test_builder_reset_snapshot_before_enable``,
       ``test_reset.test_reset_in_mid_traffic``
   * - B5. With one hash, 4,096 buckets of four and a stash of 16 overflow
       near 4,000 random orders.
     - high
     - Two banks with independent hashes, each ADD into the emptier of its
       two buckets, and a capacity stated from an overflow analysis.
     - ``test_capacity.test_fill_random_ids``,
       ``test_capacity.test_fill_sequential_ids``,
       ``test_capacity.test_two_buckets_and_stash``
   * - R1. Group 2 is ``LIVE`` in both blocks, and a new snapshot start
       arrives. The publisher goes to ``SYNC`` and sends nothing, so for
       the whole feed snapshot the engine quotes from a book the builder has
       cleared.
     - high
     - A clear of a group whose view is ``LIVE`` sends a gap update, and a
       clear never cancels a waiting one.
     - ``test_review_fixes.test_clear_of_a_live_group``
   * - R2. After a reset of the builder alone a feed snapshot makes group 3
       ``LIVE`` before software sets its publish enable. The enable sends
       nothing and the engine applies later updates to its pre-reset book.
     - high
     - Setting the enable of a ``LIVE`` group starts a snapshot of it.
     - ``test_review_fixes.test_enable_after_a_feed_snapshot``,
       ``test_end_to_end.test_builder_reset_snapshot_before_enable``
   * - R3. Sixteen groups that each number their orders from 1 put up to 16
       records on one pair of buckets, and ``ORDER_FULL`` comes at 40 live
       orders.
     - high
     - Bit *k* of the group is XORed into bit ``BUCKET_BITS``-1-*k* of both
       bucket indexes.
     - ``test_capacity.test_fill_groups_numbered_alike``,
       ``test_book_model`` hash cases
   * - R4. Every add to a full leaf held the next level slot, including adds
       to an existing level, so a book built best first ran at one message
       every four cycles.
     - high
     - A split is known in L4, and the operation behind it is cancelled and
       started again in that cycle, so only a real split costs a slot.
     - ``test_targets.test_throughput_full_leaves``, the level bench's full
       leaf and mixed split cases, the level checker's replay assertions
   * - R5. A snapshot start that waited for one scrubber wrap could reuse an
       epoch whose records the sweep had not yet reached, and stash records
       were not freed by any rule.
     - medium
     - The epoch rule is checked again at every wrap, so the wait can span
       two sweeps, and a snapshot start frees its group's stash records at
       once.
     - ``test_snapshots.test_epoch_wait``,
       ``test_snapshots.test_cleared_orders_invisible``, the order checker's
       stash assertion
   * - R6. A snapshot start that waited thousands of cycles for its epoch
       and then found an error reached the state machine far outside the
       stated 64-cycle window.
     - medium
     - The window is counted from the end of the message's own epoch wait.
     - Specification, timing table
   * - R7. A MARK or a no-op MODIFY behind a level-stage error produced no
       level entry and was never counted in ``STALE``.
     - medium
     - Every applied message makes at least one level entry.
     - ``test_review_fixes.test_no_level_operation_after_a_level_error``

The second review also listed ten readings that a verifier could take two
ways (a clear meeting a waiting gap update, what counts as setting an
enable, dirty bits at a republish, a report in the cycle of a new snapshot
start, a depth read behind an epoch wait, ``DEPTH_SIDE`` changed during a
read, enable bits above ``GROUPS``, when the counts show a clear, and depth
reads of a ``STALE`` group). The specification now states each of them,
and ``test_review_fixes.test_report_racing_a_snapshot_start`` covers the
race of a report with a new snapshot start.
