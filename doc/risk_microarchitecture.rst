Adamite-IPE risk gate microarchitecture
=======================================

The gate is one pipeline that takes one transaction per cycle: an order, an
execution report or a software position adjustment. The intake picks one,
the slot table and the reference table are read, the state that the
transaction ahead has not yet written is forwarded, and the decide stage
applies every check and writes the new slot, exposure and token state in one
cycle. Nothing behind the intake ever stalls. The intake only takes a
transaction while the output FIFO it may need has room for it.

.. code-block:: text

   s_axis_order ─┐                                              ┌─► m_axis_order
   s_axis_exec ──┼─► intake ─► read ─► fetch ─► prepare ─► decide ─► egress ─┼─► m_axis_reject
   adjustments ──┘     │          │        │        │        │               └─► m_axis_exec
                       │       slots     slots  exposure   check
                       │       ref, csr   ref     slots
   s_axil ◄─► csr ─────┘ (config, kill, adjustments, counters, positions) ─► irq
   s_axis_ref ─► ref (framing, sequence, reference table)
   kill_in ─► sync ─► check

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``adm_risk_intake``
     - Handshakes of both streams, round robin, adjustment slots, output
       credits, leg decode, format check, the transaction register
   * - ``adm_risk_ref``
     - Reference feed framing, sequence and group state, reference table
       (RAM wrapper, valid bits in flops), lookup port
   * - ``adm_risk_slots``
     - Slot RAM and in-use flops, forwarding, record candidates, slot codes
       and report flags
   * - ``adm_risk_exposure``
     - Positions and open quantities in flops, position checks for both
       outcomes of the transaction ahead, state update, saturation, software
       read port
   * - ``adm_risk_check``
     - Early checks (mask, maximum quantity, collar, kill), token buckets,
       the decision and its reason, the decision register, events
   * - ``adm_risk_egress``
     - Three output FIFOs and the master ports, pop pulses
   * - ``adm_risk_csr``
     - AXI4-Lite registers, configuration read port, adjustments, counters,
       status and ``irq``
   * - ``adm_risk_ram``
     - RAM of any depth from 128-word banks of ``adm_ram_1r1w``
   * - ``adm_risk_sync``
     - Two-flop synchronizer for ``kill_in``

Stages
------

A transaction accepted at edge *E* moves through one stage per cycle, and
every stage register advances in every cycle. Each unit keeps the fields it
needs in its own stage registers, with a valid bit per stage that reset
clears.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - *E* to *E* + 1
     - read
     - The intake's transaction register drives ``rd_*``. Slot RAM and
       in-use bit read, reference lookup, configuration read port, kill.
       The check subtracts or adds the band to the price here.
   * - *E* + 1 to *E* + 2
     - fetch
     - Slot RAM data and forwarding into the base record. Reference prices
       arrive and the collar compares.
   * - *E* + 2 to *E* + 3
     - prepare
     - Record candidates for both outcomes of the transaction ahead,
       position compares for both outcomes, deltas.
   * - *E* + 3 to *E* + 4
     - decide
     - Every check, ``decide_pass``, the new slot record, exposure and
       tokens, written at *E* + 4. The decision register is loaded at
       *E* + 4.
   * - *E* + 4 to *E* + 5
     - egress
     - The decision is written into its FIFO at *E* + 5.
   * - *E* + 5 to *E* + 6
     - out
     - TVALID is high, so an order's beat is first seen at edge *E* + 6.

Forwarding decisions
--------------------

The decide loop is the one that sets the clock: a transaction's decision
needs the state that the transaction just ahead of it writes in the same
cycle. We forward decisions, not values. When transaction *Y* is in prepare,
the one ahead (*X*) is in decide and every earlier one has been written.
Prepare therefore computes *Y*'s results twice, for *X* taking effect and for
*X* not taking effect, and decide picks one by *X*'s registered
``decide_pass``. Reports and adjustments always take effect, so their
``decide_pass`` is 1.

The slot unit writes a decided record into the RAM through a write
register one cycle after decide, and the RAM returns the old word when a
read meets a write at one edge. Fetch therefore collects, newest first, the
record decided in the same cycle (the late select by ``decide_pass``), the
one in the write register, and the one the RAM takes at the edge of the
read, on top of the RAM data. The in-use bits, the reference valid bits and the
reference group states are sampled at the edge of their RAM read (*E* + 1),
so a record and its valid bit always belong to the same moment.

So the slot unit's base record of *Y* at the start of prepare holds every
transaction up to the one two ahead, including the one decided in the cycle
*Y* was in fetch (its record is the late select by ``decide_pass``). In
prepare, if *X* names the same slot, the two candidates are *X*'s records
after and without its effect, which *X*'s own prepare computed for both
outcomes of its predecessor and which are chosen by that predecessor's
registered pass. Otherwise both candidates are the base. The exposure unit
does the same with *X*'s deltas on each of *Y*'s legs. It reads the
exposure flops of *Y*'s legs already in fetch and takes a leg that the
transaction in decide writes at the end of that cycle from its write values
instead, which keeps the 96-way read out of prepare.

The token buckets run three cycles behind acceptance. The check unit
delays the throttle write by three cycles and runs the refill timers from
the delayed write, so the bucket that an order's decide cycle reads holds
exactly the state after its acceptance edge, and its take lands on the
same edge as the delayed refill of the next acceptance edge.

Arithmetic is placed so that prepare and decide each hold about one
carry-propagate add. The position compare of a REPLACE folds the rise into
one multi-operand sum, *p* + *B* + Δ\ *X* + *q* − *L* − limit ≤ 0, beside a
separate *q* ≤ *L* compare, instead of computing the rise first. Decide only
adds registered deltas to the state and selects by ``decide_pass`` at the
end. A saturated position changes no compare outcome, because at ±2^39 the
sum is far outside every 32-bit limit either way.

Interfaces
----------

Widths use ``GROUP_W`` = 4 and ``SLOT_W`` = log2(``SLOTS``). Every
interface below runs on ``clk`` with the timing given in the stage column.
Field and code values are those of ``rtl/adm_risk_defs.vh``.

Transaction bus, intake to every unit (read stage)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rd_valid``
     - 1
     - A transaction is in the read stage
   * - ``rd_kind``
     - 2
     - ``RISK_KIND_ORDER``, ``_EXEC`` or ``_ADJUST``
   * - ``rd_beat``
     - 128
     - The order beat, or the report beat in bits 63:0
   * - ``rd_op``
     - 3
     - Order opcode field
   * - ``rd_exec_type``, ``rd_done``
     - 2, 1
     - Report type and done flag
   * - ``rd_format``
     - 5
     - Order: the first format reason (codes 1 to 5) or 0. A CANCEL always
       has 0.
   * - ``rd_malformed``
     - 1
     - Report: group, instrument or slot out of range
   * - ``rd_slot``
     - ``SLOT_W``
     - Slot index (low bits of the slot field)
   * - ``rd_group``
     - 4
     - Group field (report, order) or the adjusted group
   * - ``rd_instr``, ``rd_side``
     - 5, 1
     - Instrument and side
   * - ``rd_qty``
     - 24
     - Order quantity or fill quantity
   * - ``rd_two_legs``
     - 1
     - The instrument is a spread
   * - ``rd_leg0_exp``, ``rd_leg1_exp``
     - 3, 3
     - Expiration of each leg (leg 1 only for a spread). An adjustment names
       its expiration in leg 0.
   * - ``rd_leg0_buy``
     - 1
     - Leg 0 is bought by this order or fill. Leg 1 always goes the other
       way.
   * - ``rd_adjust``
     - 32
     - Signed adjustment amount

Slots (``adm_risk_slots``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, the transaction bus, ``decide_pass``.

.. list-table:: Outputs
   :header-rows: 1

   * - Signal
     - Width
     - Stage
     - Meaning
   * - ``pre0_state``, ``pre1_state``
     - 2, 2
     - prepare
     - Slot state of *Y* without and with *X*'s effect
   * - ``pre0_pend``, ``pre1_pend``
     - 1, 1
     - prepare
     - Replace pending
   * - ``pre0_leaves``, ``pre1_leaves``
     - 24, 24
     - prepare
     - *L*
   * - ``pre0_pending_qty``, ``pre1_pending_qty``
     - 24, 24
     - prepare
     - *P*
   * - ``pre0_fits``, ``pre1_fits``
     - 1, 1
     - prepare
     - The slot is not free and its group, instrument and side equal *Y*'s
   * - ``slot_code``
     - 5
     - decide
     - ``RISK_REASON_NONE``, ``_SLOT_BUSY``, ``_NOT_OPEN``, ``_MISMATCH``
       or ``_PENDING`` for an order (NONE for a CANCEL, a report, or an
       order with a format reason)
   * - ``rep_release``, ``rep_unexpected``, ``rep_overfill``
     - 1 each
     - decide
     - Report flags

The ``pre*`` outputs come from registers through at most a small select, so
the exposure unit can use them early in prepare. ``slot_code`` and the report
flags are selected by *X*'s registered pass.

Exposure (``adm_risk_exposure``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, the transaction bus, ``cfg_data`` (read stage, the
group's limits), the ``pre*`` outputs of the slots, ``decide_pass``,
``pos_rd_group`` (4), ``pos_rd_exp`` (3).

.. list-table:: Outputs
   :header-rows: 1

   * - Signal
     - Width
     - Stage
     - Meaning
   * - ``position_ok``
     - 1
     - decide
     - Every leg with a rise stays within its limit (1 for anything but a
       NEW or REPLACE)
   * - ``saturated``
     - 1
     - decide
     - A report or adjustment saturates a position
   * - ``pos_rd_position``
     - 40
     - any
     - *p* of the selected group and expiration, combinational
   * - ``pos_rd_buy``, ``pos_rd_sell``
     - 34, 34
     - any
     - *B* and *S* of the selected group and expiration

Check (``adm_risk_check``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, the transaction bus, ``cfg_data`` (read stage),
``control_kill``, ``kill_sync``, the reference lookup outputs (fetch),
``slot_code`` and the report flags, ``position_ok``, ``saturated``, the
throttle write (``thr_write``, ``thr_group``, ``thr_burst``,
``thr_period``, a pulse in the cycle before the write takes effect).

.. list-table:: Outputs
   :header-rows: 1

   * - Signal
     - Width
     - Stage
     - Meaning
   * - ``decide_pass``
     - 1
     - decide
     - Combinational. The order passes, or the transaction is a report or
       adjustment.
   * - ``dec_valid``, ``dec_port``
     - 1, 2
     - after decide
     - A beat for egress and its port (0 order, 1 reject, 2 exec),
       registered at *E* + 4. Adjustments load no beat.
   * - ``dec_data``
     - 128
     - after decide
     - The beat (reject and exec beats in bits 63:0)
   * - ``ev_valid``, ``ev_kind``, ``ev_op``, ``ev_group``, ``ev_pass``,
       ``ev_reason``, ``ev_release``, ``ev_unexpected``, ``ev_overfill``,
       ``ev_saturated``
     - 1, 2, 3, 4, 1, 5, 1, 1, 1, 1
     - after decide
     - The decided transaction for the counters and status, registered at
       *E* + 4

Reference (``adm_risk_ref``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, ``s_axis_ref_*``, ``lk_group`` (4) and
``lk_instr`` (5) in the read stage.

.. list-table:: Outputs
   :header-rows: 1

   * - Signal
     - Width
     - Stage
     - Meaning
   * - ``lk_bid_price``, ``lk_ask_price``
     - 32, 32
     - fetch
     - Direct prices of the instrument
   * - ``lk_bid_valid``, ``lk_ask_valid``
     - 1, 1
     - fetch
     - The quote exists and the group is ``LIVE``
   * - ``ref_state``
     - 2 × ``GROUPS``
     - any
     - Group states for ``G_REF_STATE``
   * - ``ref_drop_valid``, ``ref_drop_group``
     - 1, 4
     - any
     - A packet of the group was dropped

A committed tail handshaken at edge *T* writes the table at *T* + 1, so the
lookup of an order accepted at *T* + 1 sees it.

Egress (``adm_risk_egress``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, ``dec_valid``, ``dec_port``, ``dec_data``, and the
three master TREADYs. Outputs: the three master ports, and ``order_pop``,
``reject_pop``, ``exec_pop``, each high in a cycle in which its port hands
over a beat. Each FIFO holds ``RISK_FIFO_DEPTH`` beats and never overflows
while the intake keeps its credits.

Intake (``adm_risk_intake``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, the two slave streams, ``adj_valid``,
``adj_group``, ``adj_exp``, ``adj_amount``, ``dec_valid``, ``dec_port``
(the kind of each decided order tells which credit to return),
``order_pop``, ``reject_pop``, ``exec_pop``. Outputs: the two TREADYs,
``adj_accept`` (a pulse at the edge that takes the adjustment) and the
transaction bus.

An order is taken only while both order FIFOs have room for every order in
flight, and a report while the exec FIFO has room for every report in
flight. ``adj_valid`` rises in the cycle after the write's last handshake
and is taken at the next edge, with both TREADYs low in that cycle.

Configuration and status (``adm_risk_csr``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs: ``clk``, ``rst``, ``s_axil_*``, ``cfg_group`` (read stage),
``adj_accept``, the ``ev_*`` outputs of the check, ``ref_state``,
``ref_drop_*``, ``kill_sync``, ``pos_rd_position``, ``pos_rd_buy``,
``pos_rd_sell``. Outputs: ``s_axil_*``, ``cfg_data``
(``RISK_CFG_W`` bits, combinational for ``cfg_group``), ``control_kill``,
``thr_write`` and its fields, ``adj_valid`` and its fields,
``pos_rd_group``, ``pos_rd_exp``, ``irq``.

A write whose last handshake is at edge *H* takes effect at *H* + 1. An
adjustment is answered on B once its event has come back from the check.
The check's events reach the counters, ``STATUS`` and the error kill at the
edge after the decision register is loaded (*E* + 5).

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Form
   * - Slot table
     - ``SLOTS`` × 60 bits
     - ``adm_risk_ram``, eight banks of 128 words at 1,024 slots. In-use
       bits in flops.
   * - Reference prices
     - two tables of 16 groups × 32 instruments × 32 bits
     - ``adm_risk_ram``. Valid bits in flops.
   * - Exposure
     - 16 × 6 × (40 + 34 + 34) bits
     - Flops
   * - Buckets, configuration
     - per group
     - Flops

Layout
------

The gate is laid out whole by ``make pnr-risk``, from the engine's layout
config (``syn/config.mk``) and the gate's own constraints
(``syn/adm_risk.sdc``), at 40% utilization on a core of about 232 um square.
Its synthesis for layout keeps the timing-first goal of ``make synth-risk``.
A layout from the default goal also closed, on fewer cells, but with less
setup slack at the slow corner and more hold buffers, and that goal's slack
before repair has moved from one build to the next on unchanged RTL.

The 16 register file macros are placed by ``syn/macro_place.tcl``, as in the
engine's macro units: in columns, with every signal pin on an M4 and an M5
track and an M5 blockage over the pin edge. The macros are taken in order of
their names, so the reference banks fill the left column and the bottom of
the middle one, and the slot banks the rest. Both tables are read in the read
stage and registered in fetch, with a whole cycle for the wires, so we did
not give each unit columns of its own.

The port delays count from the clock pin of one of the gate's flops, which
stands for the registers outside the gate on the chip's balanced tree (the
specification's clock integration rule). An earlier layout counted them from
the clock port, so hold repair padded every input for the clock insertion
delay (up to about 180 ps at the fast corner). That padding used up the
setup slack of the short input paths, and the repair needed a 50 ps setup
margin to keep detailed routing from taking it back. From the reference
flop the repair added 2,172 hold buffers, against 9,219 before, and the
layout met both corners with no setup margin (``make pnr-risk``).

Every data port must start or end a timed path at its minimum and its
maximum delay, and the gate report fails the layout otherwise. The ports
that reach no register (the AXI4-Lite address bits 1 and 0, ``*prot``,
``wstrb``, bit 0 of ``bresp`` and ``rresp``, and bit 63 of
``s_axis_ref_tdata``) have no path to time and are listed apart.
