Verification
============

The engine is verified at the top level against one transaction-level
reference model, written from ``interface.rst`` without reading the RTL. The
hardest units also have benches of their own, the bound checkers run in
every simulation, and a few properties are proved formally at four groups.

Reference model and scoreboard
------------------------------

``dv/model/pricing.py`` lists every leg path of every entry explicitly (25
per outright side, 5 per spread side) from the rules of "Implied quotes",
and picks the winner by price, leg count and leg key. ``dv/model/engine.py``
replays the framing rules and the group state machine, and keeps each
group's book and state after every event, so the implied of any entry at any
stamp can be asked for. ``dv/model/test_model.py`` checks the model on worked
examples and against a second, sort-based choice of the winner.

The scoreboard (``dv/tb/scoreboard.py``) checks the three invariants of the
requirements on every quote:

* the quote equals the model's implied at its stamp,
* per entry, a quote never carries the stamp of an earlier event of its
  group than the quote before it (stamps are placed by their event's
  position in the model's log of the group, because serial order is not
  transitive across jumps of 2^31 or more),
* after quiescence every entry's last value equals the model's final state,
  and no quote repeated the value last sent for its entry.

While a configuration write is in flight for a group, a quote priced with
either the old or the new configuration is accepted. After quiescence only
the new one is.

Testbench
---------

``dv/tb/env.py`` drives s_axis beat by beat (so framing errors can be
made), uses cocotbext-axi for AXI4-Lite, monitors m_axis with a ready
pattern, and records the launch trace. Every accepted update goes to the
model in acceptance order, and every quote goes to the scoreboard. The
environment also flags port rule breaches (a stalled beat that changes,
ready or valid high in reset, reserved bits set).

.. list-table:: Top-level test modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``test_pricing``
     - every pricing rule on both sides, spread leg signs, quantity minimum,
       cross suppression, masks, tie-breaks, overflow at the price limits,
       absent legs, expiration counts 2 to 6, generation limits, withdraw
   * - ``test_protocol``
     - framing and resynchronisation, every row of the state table,
       snapshots after gaps and losses, duplicates
   * - ``test_speculation``
     - late tails squashed by each cause with and without a grant, a late
       commit with a configuration write, a snapshot during its own load
   * - ``test_random``
     - three seeds of about 20,000 cycles with random traffic, errors,
       gaps, tail delays, ready and configuration
   * - ``test_stress``
     - long m_axis stalls with results for held entries, random ready, reset
       in mid-traffic, transfers in the first cycle after reset, random
       start state
   * - ``test_registers``, ``test_counters``
     - reset values, access rules, range checks, clear and read against
       hardware updates cycle by cycle, saturation, slot and worst-time
       counters
   * - ``test_config``
     - configuration rewrites under traffic, counts, limits, masks and
       weights, writes swept across a launch
   * - ``test_soak``
     - 40,000 cycles with resets, sequence wrap, storms and stalls, at 4 and
       16 groups
   * - ``test_targets``
     - idle and saturated latency, weighted share, isolation, expiration
       count cut with unsent quotes (each prints a ``FIGURE:`` line)
   * - ``test_service``
     - the service bound at weights (8, 1, ..., 1), all groups saturated with
       every head speculating, tails on time and late, each group's worst
       wait in grants and cycles against its bound
   * - ``test_weights``
     - random and rewritten weights under traffic, late and bad tails, gaps
       and stalls, every wait against the service bound (across calendar
       switches too) and the weighted share over every 256-slot window
   * - ``test_service_cases``
     - at four groups, owed slots that must not pile up (weights 1, 2, 2, 2),
       a head that ends a packet and opens no speculation, and a
       configuration write inside a dropped launch
   * - ``test_recovery``
     - ``EXPECTED`` after a gap in ``LIVE`` and in ``SYNC``, and a group
       rebuilt by a snapshot that starts at ``EXPECTED``
   * - ``test_stamp_order``
     - quotes whose stamps look serially older than the entry's last one
       after snapshots 2^31 or more apart, around the whole sequence ring,
       and after a gap of 2^31 - 1
   * - ``test_worst``
     - at four groups, ``WORST`` for tails held back 65,400 cycles to
       2^18 + 500 cycles, and for each path that carries an old arrival to
       the gate (a gap, a commit behind a late speculation, configuration
       writes while held)

The unit benches in ``dv/unit/`` cover the networks against the model, the
store against a dictionary of the book, the scheduler's shares and grant
rules, and the conflation rules against a small model of latest and sent
values.

The scheduler checker states the service bound of "Scheduling" as
concurrent assertions at any size and any weights, from the weights of the
calendar in force. It counts every wait of every group in grants to other
groups and in cycles, restarts a wait when the group's own hold ends, and
checks that every calendar in force places each group's positions inside
their windows. Its ``final`` block prints the wait that came closest to each
bound.

Cover points
------------

The scoreboard samples these with cocotb-coverage, and ``make coverage``
fails if a bin is missed.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``adm.tail_delayed_squash``
     - a late tail squashed by an error, a duplicate, a gap and a framing
       fault
   * - ``adm.only_leg_removed``
     - the only leg of a best implied removed, generation 1 and 2, implied
       gone or replaced
   * - gen-1 and gen-2 price tie
     - outright and spread
   * - leg sum at the price limits
     - two and three legs at either limit
   * - expiration count reduced with unsent quotes
     - one bin

Other checks
------------

``make coverage`` runs the top-level tests on Verilator with line and branch
coverage and fails below 90% of either. The exclusions, each with its
reason, are in ``dv/coverage/exclusions.txt``. ``make formal`` runs the
proofs in ``formal/`` (see its README). ``make mutants`` applies each row of
``dv/mutants/mutants.tsv`` to a copy of the RTL and runs its test. These are
deliberate test bugs, never switches in the product. A survivor passes only
with an equivalence proof or a waiver in ``dv/mutants/survivors.tsv``, and
the ones still open are listed as known issues.
