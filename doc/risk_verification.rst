Risk gate verification
======================

We verify the risk gate at the top level (``adm_risk_top``) against one
transaction-level reference model. The model and every test were written
from the Adamite-IPE risk gate interface specification without reading the
RTL, and the bound checkers of ``rtl/checkers/risk_checkers.f`` run in every
simulation. Expected beats and register values come only from the model.

Reference model
---------------

``dv/risk/model.py`` keeps the slots, the exposure of every leg, the
configuration, the token buckets, the counters and the reference book of
every group. The testbench numbers the rising clock edges and calls the
model once per event with the edge at which it happened. At one edge the
calls come in this order: register writes, reference beats, ``kill_in``
samples, and then the one order or report taken there. The model applies the
distances of the specification's "Acceptance order and timing" table itself,
so a register write whose later AW or W handshake is at edge *H* is seen by
an order at *H* + 1 and not by one at *H*. A reset empties the model and
holds its ``kill_in`` synchronizer at 0 until ``reset_end`` names the first
edge at which ``rst`` is sampled low. The synchronizer samples the pin again
at that edge, so with ``kill_in`` held high through a reset, ``STATUS`` bit 3
and the kill come back one edge after it. ``dv/risk/test_model.py`` checks
the model on worked cases with pytest.

Testbench
---------

``dv/risk/env.py`` holds the environment (``RiskEnv``). The clock runs at a
10 ns period. Inputs are driven just after a rising edge and every port is
sampled at the falling edge, so a transfer sampled there is counted at the
edge that follows. ``s_axis_order``, ``s_axis_exec`` and ``s_axis_ref`` are
driven beat by beat with optional idle gaps and an earliest edge, so a test
can offer an order and a report in one cycle or a given number of cycles
apart. A beat stays offered through a reset of the gate, because the
strategy and order entry are not reset with it. ``s_axil`` is driven by the
cocotbext-axi ``AxiLiteMaster``, and for accesses that must start at an
exact edge the environment drives the channels itself. ``kill_in`` changes
only just after an edge, and the first edge that samples the new level is
passed to the model, as is the first edge after every reset.

Two timings are not fixed by the specification, and the tests judge them
as follows. A register read that meets a change returns the state that an
order accepted at the read's AR handshake edge would see. The ``irq`` level sampled for edge *N*
is that of the ``STATUS`` bits left by edge *N* − 1, so an error counted at
*X* + 5 shows on ``irq`` from the sample for *X* + 6.

The monitors also check the port rules below at every edge. A broken rule
fails the test at once.

.. list-table::
   :header-rows: 1

   * - Rule
     - How it is judged
   * - Output beat held while stalled
     - On ``m_axis_order``, ``m_axis_reject`` and ``m_axis_exec``, a beat
       with TVALID high and TREADY low must be offered unchanged at the next
       edge, and its data must be known.
   * - Nothing accepted in reset
     - While ``rst`` is high, every TREADY and TVALID of the gate,
       ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid`` and
       ``irq`` must be low.
   * - Reference feed never stalled
     - ``s_axis_ref_tready`` must be high whenever ``rst`` is low.
   * - One transaction per edge
     - An order and a report never both complete at one edge, and neither
       completes at the edge where a position adjustment is accepted.
   * - Alternation
     - When both streams are valid, the one taken must be the one that was
       not taken at the last handshake of either stream. After reset the
       order goes first. We judge this only for the first handshake after a
       reset and after every master TREADY has been high for 24 edges, since
       only then can the ports show that both streams could be taken.
   * - Write responses
     - Every ``bresp`` must equal the model's answer to the write.

Scoreboard
----------

``dv/risk/scoreboard.py`` keeps one queue of expected beats per master
port. When an order is taken, the model's result goes to the queue of
``m_axis_order`` or ``m_axis_reject``, and a report's expected beat, flags
included, goes to that of ``m_axis_exec``. Every beat that leaves is compared
in full with the head of its queue. A mismatch names the stimulus and its
acceptance edge, the expected beat and the observed beat, each decoded, and
says so when the gate chose the other port for the order. A reset empties the
queues, as beats accepted but not yet sent are lost.

At quiescence ``check_state`` reads over ``s_axil`` the position, open buy
and open sell quantity of every group and expiration, every counter, the
configuration, ``CONTROL``, ``STATUS`` and ``IRQ_ENABLE``, and compares them
and the ``irq`` pin with the model. ``finish`` fails a test that still
expects beats or broke a port rule.

The scoreboard also records the latency of every order as the edge at which
TVALID of its output beat was first sampled high, less its handshake edge.

Order-entry emulator
--------------------

``dv/risk/emulator.py`` plays order entry behind the gate. It takes every
beat that leaves on ``m_axis_order`` and answers on ``s_axis_exec`` after a
random delay. A NEW is filled in parts and ended by a done fill, expires with
an OUT, or rests until it is cancelled. A REPLACE gets exactly one REPLACED
or REPLACE_REJECTED, also when the order has ended meanwhile, and a CANCEL of
a live order gets one OUT. Fills that arrive while a replace is pending lower
the requested quantity as well, as the specification has it. The emulator
keeps its orders through a reset of the gate, so their fills then land on
unknown slots.

On request, or at a set rate per answer, it injects errors: an overfill, a
report on a free slot, a report whose instrument, side or group differs from
the order's, a replace answer with no replace pending, and a malformed
report.

Test modules
------------

Every test has a watchdog in simulated time, so a hang fails in a few
seconds of wall-clock time.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``test_flow``
     - replaces up and down with fills in between and each answer, a done
       fill and an OUT with a replace pending (slot closing, fills and stale
       answers on it, reuse after the answer), every slot reused the moment
       its release leaves ``m_axis_exec`` with orders offered in every cycle,
       and a report and an order on one slot in the same cycle and one or two
       cycles apart
   * - ``test_stalls``
     - a stalled ``m_axis_reject`` stopping orders while reports flow, a
       stalled ``m_axis_exec`` stopping reports while orders flow, random
       backpressure on every master port with the emulator answering
   * - ``test_reset``
     - reset alone, reset in mid-traffic with open orders followed by fills
       on unknown slots, cancels, a position load racing fills and orders
       rejected until the kill is cleared, a transfer on every port in
       the first cycle after a reset, and ``kill_in`` held high through a
       reset with an order in every cycle from the first one after it, a
       ``STATUS`` read at each of the first four edges after it, the
       same reads and orders around the edge that first samples
       ``kill_in`` low, and ``kill_in`` rising inside a reset or pulsing
       wholly inside one
   * - ``test_random``
     - four fixed seeds of 20,000 cycles with orders biased to ten slots and
       a few legs, the emulator answering with errors injected, reference
       updates with gaps, errors and snapshots, register writes,
       adjustments, ``kill_in`` pulses and backpressure, then
       ``check_state``; the fourth seed drives a position to its minimum
   * - ``test_targets``
     - worst latency over many orders, one order per cycle with
       ``s_axis_exec`` idle including back-to-back orders on one leg where
       the second fits only if the first was rejected, and at least one
       order every two cycles with ``s_axis_exec`` valid in every cycle
   * - ``test_checks``
     - every reject reason at its boundary and the check order, and
       ``POS_SELECT`` writes naming a group past ``GROUPS`` or an expiration
       past 5, which must be refused and leave position reads and
       adjustments on the leg selected before, at 12 groups and 256 slots
       (the only size with spare group codes)
   * - ``test_limits``
     - lowered limits, replaces after an overfill, back-to-back orders on one
       leg, shared legs of spreads and outrights
   * - ``test_kill``
     - each kill source and the first order that sees it, and an unexpected
       report whose error kill falls at *X* + 5 against a write that sets
       or clears ``KILL_ON_ERROR`` and takes effect at *X* + 4, *X* + 5 or
       *X* + 6, with orders in every cycle after the report and ``irq`` at
       every edge, then ``CONTROL``, ``STATUS`` and the ``UNEXPECTED``
       counter
   * - ``test_reference``
     - reference group states, gaps, snapshots, framing and the distance
       from a tail to the first order that sees it

The stall tests pass when no order is taken in the last 200 of 400 stalled
cycles of ``m_axis_reject`` and reports are taken in at least half of them,
and the same with the ports swapped for ``m_axis_exec``. The target tests
assert the figures of the specification's "Performance" table, and each
prints a line starting with ``FIGURE`` with the measured value. The README
gives these figures.

Coverage
--------

``make coverage-risk`` builds an instrumented Verilator model of
``adm_risk_top`` for each size that the modules run at (16 groups and 1,024
slots, and 12 groups and 256 slots for ``test_checks``), runs every module on
it and merges the line and branch counts of ``rtl/adm_risk_*.v``. The target
fails below 90% of lines or of branches, when a module fails or leaves no
data, and when a bin of the table below is missed. The lines and arms left
out, each with its reason, are listed in ``dv/coverage/risk_exclusions.txt``.
``test_coverage`` holds the cases that the other modules do not reach: reads
of ``POS_SELECT`` and of every hole in the register map, and old tails and
stale snapshot starts on a ``LIVE`` and on a ``SYNC`` group.

The cover points live in ``dv/risk/cover.py``. In a coverage run they are
attached to every environment and sampled from its monitors, from the model's
state at acceptance and from the master beats that matched the scoreboard.
They only read, so a test behaves the same with them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``risk.reject_reason``
     - every reject reason from 1 to 17 on ``m_axis_reject``
   * - ``risk.report_flag``
     - release, unexpected, overfill, saturated and malformed on
       ``m_axis_exec``
   * - ``risk.report_on_state``
     - each report type on a ``FREE``, an ``OPEN`` and a ``CLOSING`` slot, as
       the slot stood before the report (malformed reports are not sampled)
   * - ``risk.same_slot_close``
     - an order then a report, and a report then an order, on one slot and
       accepted one, two and three edges apart (orders past the format
       checks), which are the three decisions that fetch forwards
   * - ``risk.both_streams_valid``
     - the order taken and the report taken at an edge where both streams
       are valid
   * - ``risk.stall_full``
     - each master port stalled while its FIFO is full, which we take as
       eight beats of that port outstanding with the newest accepted at
       least six edges earlier
   * - ``risk.refill_at_order``
     - a token refill at the acceptance edge of an order that reaches the
       throttle, and one at the edge after it
   * - ``risk.kill_source``
     - a ``KILL`` reject while ``CONTROL.KILL`` was set by a write, left set
       by reset or set by an error, or while ``kill_in`` is high, and a
       ``GROUP_KILL`` reject

Synthesized netlist
-------------------

``make gate-sim-risk`` runs the netlist of ``make synth-risk`` in the
simulator with the PDK's cell models and the register-file model behind its
16 macros, without timing. Every flop and every RAM word starts unknown. The
bound checkers stay out, because none of the signals they bind to is left in
the netlist. The netlist has also lost its parameters, so the testbench reads
the size from a thin wrapper (``dv/gate/adm_risk_gate_tb.v``) that must match
the size the netlist was synthesized at. The reset test compares it with
``INFO``.

``dv/gate/test_gate_risk_reset.py`` holds ``rst`` for eight cycles from the
unknown state and offers an order, a report, a reference snapshot and a
register write and read, so every slave port has a transfer waiting while
reset is held (the test fails if one of their valids was never high in
reset). It checks that:

* every TREADY and TVALID, ``awready``, ``wready``, ``arready``, ``bvalid``,
  ``rvalid`` and ``irq`` are low at every edge in reset;
* the order (which has the turn after reset) and the reference beat are taken
  at the first edge after reset, and the report and both register accesses
  complete, each with the model's result (a ``KILL`` reject, an unexpected
  report, ``INFO``);
* every control output (the signals above with ``bresp`` and ``rresp``) is
  known at every edge after reset, and every data output is known while its
  valid is high.

The last check runs to the end of the test, through two more resets (a
report with a write, then a read, each offered in reset and taken at the
first edge after it), a ``check_state`` of the group after each, and 20
passed orders. Before the first edge ``bresp`` and ``rresp`` are unknown at
the ports, which shows that the run did start from X. Every other control
output is already held low by ``rst`` then.

The netlist then runs the whole of one test module, ``test_limits`` by
default (``RISK_GATE_TEST`` names another). We chose it because it runs at
the product size, reaches the gate through its ports only, and drives most
of the datapath: the quantity, collar and position checks with lowered
limits and overfills, spreads and outrights sharing a leg, back-to-back
orders whose outcome hangs on the one before, and 15,000 orders at one per
cycle near the limits with order entry answering. ``test_checks`` cannot run
on the netlist, because it needs 12 groups and 256 slots. A gate-level run
is slow (the README gives its time), so the target runs one module.

Running the tests
-----------------

``make test-risk`` runs every module at the product size (16 groups, 1,024
slots) and the model's pytest cases. ``RISK_TESTS`` picks modules by name and
``BUILD`` names the output folder, for example::

   make test-risk RISK_TESTS="test_flow test_reset" BUILD=build/mine

A module runs at another size through a ``RISK_SIZE.<module>`` line in the
Makefile, and from a random initial state through an ``ARGS.<module>`` line
that calls ``sim_random_init``. ``test_reset`` also runs from a random
initial state. Each module writes its log and ``results.xml`` to its own folder
under the build folder. The simulator and its options are described in
``tools/README.rst``.
