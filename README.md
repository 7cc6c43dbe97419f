# Adamite-IPE

The repository holds three blocks, each with its own top, file list,
specification, tests and register header:

| Block | Top | File list | Release |
|---|---|---|---|
| Implied price engine | `adm_top` | `rtl/adm.f` | 1.0 |
| Pre-trade risk gate | `adm_risk_top` | `rtl/adm_risk.f` | 1.0 |
| Order-book builder | `adm_book_top` | `rtl/adm_book.f` | in development |

## Implied price engine

Adamite-IPE is an implied price engine for Treasury futures calendar spreads.
One instance serves 16 product groups, each with six expirations and the 15
calendar spreads among them. It reads top-of-book updates on a 64-bit
AXI4-Stream port, keeps a direct book per group, and publishes the best
first- and second-generation implied bid and ask of all 21 instruments of a
group on a 128-bit AXI4-Stream port, conflated and stamped with the input
sequence they reflect. An AXI4-Lite port holds the per-group configuration
and the status counters. The RTL is Verilog-2005 with bound SystemVerilog
checkers, and the reference flow is ASAP7 at 600 MHz.

```
 s_axis ─► adm_ingress ──commit──► adm_store ──image──► adm_net_outright ─┐
  64 b      │  │ seq, state        book RAM,            adm_net_spread  ──┼─► adm_qual ─► adm_conflate ─► m_axis
            │  └─ speculation ──►  double image                           │    gate        tables, RR      128 b
            └─ events, spec ────► adm_sched ──launch───► store, networks, qual (descriptor travels along)
 s_axil ◄─► adm_csr ── shadow config, counters ──► sched (weight), launch descriptor (count, limit, masks)
```

### Features

- Framing with resynchronisation on a lost tail, per-group sequence check in
  serial arithmetic, and a STALE, SYNC and LIVE state machine per group in
  which a complete snapshot rebuilds a group from any state.
- Speculative launch on the head beat, committed or squashed by the tail, so
  that nothing reaches the quote port before the tail validates.
- Banked direct book with row-per-cycle loads into a double-buffered image,
  with commits merged and forwarded during the load.
- Weighted scheduler: a calendar built by earliest deadline among released
  slots from the weights (1 to 8), one launch every six cycles, owed
  positions for groups skipped while loading, and a service bound for any
  weights in grants to other groups and in cycles, asserted in every
  simulation.
- Pricing networks with all 450 paths of a group (generation 1 and 2) in six
  cycles, exact 34-bit sums with overflow rejection, tie-break by price, leg
  count and leg key.
- Cross suppression against the direct opposite side, eligibility masks,
  generation limit and expiration count per group, applied at the group's
  next launch.
- Conflation tables in RAM with dirty bits, pick-is-send egress with an
  in-flight bypass, deletes for vanished implieds, and a quote order per
  group that does not depend on other groups' traffic.
- Per-group counters of slots, worst service time and drops by cause, and a
  C register header (`sw/adm_regs.h`).

The specification is `doc/interface.rst` (ports, formats, rules and
registers). `doc/microarchitecture.rst` describes the units and their
timing, and `doc/design_review.rst` lists the cases that broke the plan and
the tests that show their fixes.

### Measured results

Every figure names the make target that measured it. The targets are the
requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle latency, head beat to first quote beat, generation-2 group, tail one cycle behind | at most 32 cycles | 29 cycles for every one of the 42 entries | `make test` (`test_targets.test_idle_latency`) |
| Saturated latency, 16 groups at equal weights, full input rate, m_axis ready | at most 160 cycles | 131 cycles worst, 71.9 mean, over 1,968 heads | `make test` (`test_targets.test_saturated_latency`) |
| Weighted share, worst deviation over every 256-slot window | within 2 slots | 0.96 (8,1,...), 1.30 (7,1,7,3,7,3,1,5,7,7,1,...), 0.94 (1,...,1,2), 0.67 (8,2,1,...) | `make test` (`test_targets.test_weighted_share`) |
| Isolation, gap storm, bad tails and rewrites on group 5 | other groups' quote sequences unchanged | 0 of 15 groups differ (4,556 disturbing packets); service 29 cycles alone, 33 disturbed | `make test` (`test_targets.test_isolation`) |
| Service bound at weights (8, 1, ..., 1), all groups saturated, every head speculating | group 0 at most 6 other grants and 42 cycles, the others 24 and 150 | group 0 worst 1 grant and 11 cycles, the others 21 grants and 131 cycles (2,286 waits); with tails 0 to 12 cycles late, 2 and 13, 7 and 43 (1,921 waits, 441 held launches) | `make test` (`test_service`) |
| Service bound under random and rewritten weights, late and bad tails | every wait within its bound | closest: 53 of 56 grants and 322 of 342 cycles for a weight-1 group; 4,997 grants, 29 calendar changes | `make test` (`test_weights`) |
| Owed slots at weights (1, 2, 2, 2), four groups | group 0 at most 8 other grants and 54 cycles | 6 grants and 36 cycles | `make test` (`test_service_cases`) |
| Line and branch coverage of `rtl/` | 90% each | 100% of 1,686 lines and 348 branches after 4 exclusions (99.9% and 99.4% before) | `make coverage` |
| Required cover points | all bins | all 17 bins hit | `make coverage` |
| Formal proofs at four groups | | 16 proofs pass: 12 unbounded (abc pdr or k-induction), including the launcher walk on every calendar the builder places; the builder checked for all 4,096 weight vectors; the service bound in grants searched to depth 32 only; one cover | `make formal` |
| Mutants | 30 killed or proved, at most 2 waived | 16 killed, 12 proved equivalent, 2 waived | `make mutants` |

The scheduler checker asserts the service bound of every wait of every group
in every test, from the weights of the calendar in force. Over the whole of
`make test` the closest waits were 14 of 17 grants at 16 equal weights and
21 of 24 at weights (8, 1, ..., 1).

Synthesis of the full design at the ASAP7 slow corner with the register-file
macros (`make synth`) gives 168,047 cells, 42,342 flops and 28
`fakeregfile_128x64` macros. The tool's estimate after layout meets the
1,667 ps clock with 2 ps to spare. The per-unit slack below is taken before
any repair (ideal clocks, wires by fan-out). The reset is not buffered before
placement, so paths from `rst` are listed apart.

| Unit | Cells | Flops | Macros | Worst setup slack before repair (ps) | Worst from `rst` (ps) |
|---|---|---|---|---|---|
| `adm_net_outright` (two lanes) | 48,885 | 13,107 | 0 | -48.7 | 655.8 |
| `adm_net_spread` | 34,743 | 9,444 | 0 | -0.8 | 734.0 |
| `adm_store` | 19,699 | 5,743 | 7 | 329.3 | 244.4 |
| `adm_sched` | 17,795 | 3,764 | 0 | 146.0 | -69.7 |
| `adm_csr` | 16,880 | 3,306 | 0 | 225.4 | 182.2 |
| `adm_conflate` | 16,752 | 3,285 | 21 | -47.0 | 182.0 |
| `adm_ingress` | 7,625 | 1,908 | 0 | 98.0 | 183.0 |
| `adm_qual` | 5,629 | 1,785 | 0 | 293.3 | 554.7 |

The `rst` path of `adm_sched` fans out to 143 loads before the calendar's
progress registers, and the layouts buffer it.

### Layout

The release layout of the block runs unit by unit. The units talk to each
other register to register, so each unit can be timed on its own, with port
budgets standing for its neighbours. The whole engine is also laid out once
at full size (below), which times the paths between the units after wires
and clock tree. `make pnr` takes every unit through synthesis
and the router from one config (`syn/config.mk`) and one SDC
(`syn/adm.sdc`), with `adm_net_outright_lane` standing for the outright
network, which is two copies of it. `make equiv` then proves each routed
netlist equal to its RTL.

Every port of a unit faces a register of a neighbouring unit on the same
clock tree. The SDC therefore counts the port delays from the clock pin of
one of the unit's own flops, which stands for that register: the input
minimum is the fastest clock-to-output of a flop (32 ps), the output minimum
the negative of the largest hold time (-17 ps), and the maxima are the
550 ps budget outside the unit. Hold has its own clock uncertainty (25 ps),
because launch and capture share one edge and the period jitter of the
50 ps setup figure drops out. Hold repair then adds buffers only on short
paths, and the cap on hold buffers no longer needs to be lifted.

The table gives the last run of each unit (`make pnr-<unit>` and
`make equiv-<unit>`, the two steps that `make pnr` runs for each unit).
Cells are standard cells, fill excluded. "Before" is an earlier release
candidate, with the input minimum at 40 ps from the clock port and 50 ps of
uncertainty on hold. Every unit has every net routed, no router DRC
violation, and its routed netlist proved equal to its RTL. The rows of
`adm_qual`, `adm_csr`, `adm_ingress` and `adm_sched` are runs on the RTL of
this release, with the 17-bit arrival times. The last three were laid out
from RTL that differed from it only in a comment of `rtl/adm_arrival.vh`,
and their equivalence was proved again against the final RTL. `adm_store`
and `adm_conflate` last ran on the present config, and `adm_net_spread`
and `adm_net_outright_lane` before the settings of the whole-engine and
whole-gate layouts joined it, which leave every unit's settings as they
were.

| Unit | Cells before | Cells after synthesis | Cells after layout | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) |
|---|---|---|---|---|---|
| `adm_qual` | 14,541 | 5,724 | 9,337 | 128.9 / 34.1 | 606.0 / 13.4 |
| `adm_csr` | 23,318 | 17,438 | 18,935 | 102.3 / 31.9 | 314.9 / 15.3 |
| `adm_ingress` | 11,979 | 7,491 | 8,923 | 99.1 / 30.1 | 311.0 / 14.8 |
| `adm_sched` | 26,305 | 18,166 | 20,674 | 126.8 / 40.7 | 613.0 / 14.2 |
| `adm_net_spread` | 82,588 | 37,960 | 49,655 | 201.0 / 42.8 | 661.3 / 10.9 |
| `adm_net_outright_lane` | 52,550 | 25,444 | 33,132 | 211.4 / 26.9 | 724.4 / 13.5 |
| `adm_store` | 47,298 | 25,699 | 34,846 | 288.3 / 28.6 | 689.7 / 14.4 |
| `adm_conflate` | 48,325 | 16,248 | 30,783 | 376.3 / 42.2 | 449.2 / 14.3 |

The synthesized netlist of `make synth` leaves reset with every control
output known when started from unknown values, and passes
all nine cases of `test_pricing` in 1,292 s of simulation (`make gate-sim`).

### Whole-engine layout

`make pnr-top` lays out `adm_top` whole at full size (16 groups, 28
register-file macros) with the flow, config and SDC of the units, and
`make equiv-top` proves the routed netlist equal to its RTL. The seven store
macros stand in one column at the left of the core and the 21 conflate
macros in three columns at the right, each with its pins on the routing
tracks.

The engine's ports face the feed handler and the strategy logic. On the chip
the clock tree is balanced to the engine's insertion delay, as for any
macro, so the registers on the other side of a port see the clock at about
the time ours do. The SDC therefore counts the top's port delays from the
clock pin of one of its flops (`u_conflate.a_group_reg[0]` in this layout),
as it does for the units, with the skew to the outside registers in the
clock uncertainty. The specification (Clock integration) gives the
integrator the window that the chip must match at each corner. An earlier
layout that counted from the clock port with the outside clock ideal needed
43,948 hold buffers, because hold repair padded every input by the engine's
own insertion delay. The tables give the layout of this release.

| Figure (`make pnr-top`) | WC | BC |
|---|---|---|
| Worst setup / hold slack (ps) | 180.0 / 57.4 | 356.0 / 12.2 |
| Worst path through a port, setup / hold (ps) | 217.0 / 59.0 | 356.0 / 20.8 |
| Worst setup / hold slack between two units (ps) | 273.1 / 58.0 | 964.3 / 18.0 |
| Clock insertion delay (ps) | 273.3 to 345.6 | 162.8 to 209.3 |
| Clock at the reference flop, early and late (ps) | 280.0 and 308.6 | 168.8 and 186.6 |

| Figure | Value |
|---|---|
| Cells after synthesis (`make pnr-top`) | 174,536 |
| Standard cells after layout, fill excluded (`make pnr-top`) | 234,347 |
| Hold buffers, from the repair's report (`make pnr-top`) | 29,284 |
| Taps (`make pnr-top`) | 16,976 |
| Core (`make pnr-top`) | 333.4 by 333.2 um (111,099 um²) |
| Equivalence of the routed netlist (`make equiv-top`) | proved in 95 s |

The worst slow-corner setup path is the adder stage of the outright lane
(180.0 ps), and the worst one through a port runs from `rst` to
`s_axil_bvalid` with no register (`m_axis_tvalid` at the fast corner). The
worst setup paths between two units run from `u_net_outright` to `u_qual`
at both corners, and the worst hold paths from `u_net_spread` to `u_qual`.
Every net is routed with no router DRC violation, and every port carries a
minimum and a maximum delay, `instance_id` included.

The hold buffers are the sum of what the repair reports having inserted
(28,688 after the clock tree and 596 after global routing). The split below
goes by the names the repair gives them, which add up to the same 29,284. A
buffer counts for the unit of the nearest register or macro downstream of
it, and for a port path when the nearest start point upstream is an input
port. Only 63 buffers pad paths from input ports (8 of them on the way to
an output), and 6 more pad register paths to the outputs. The rest pad
short register-to-register paths, which need the 25 ps hold uncertainty and
the 25 ps repair margin of the top beyond a flop's clock-to-output. That
padding is left as it is. It takes 9,400 buffers in `u_net_spread` and
7,195 in the two lanes of `u_net_outright`, more than the unit layouts
(about 5,100 and 3,200 a lane), which repair with a 15 ps margin.

| Unit the buffers feed | From registers | From input ports |
|---|---|---|
| `u_net_spread` | 9,400 | 0 |
| `u_net_outright` (two lanes) | 7,195 | 0 |
| `u_store` | 5,258 | 0 |
| `u_conflate` | 2,497 | 0 |
| `u_qual` | 1,512 | 0 |
| `u_sched` | 1,367 | 0 |
| `u_ingress` | 1,049 | 28 |
| `u_csr` | 937 | 27 |
| output ports | 6 | 8 |

### Known issues

- The engine's port timing holds only on a chip whose clock tree reaches
  the registers outside the engine within the window of the specification's
  clock integration rule (255.0 to 333.6 ps at the slow corner and 143.8 to
  211.6 ps at the fast one in this layout). A chip that clocks them from an
  unbalanced point sees the insertion delay again on every port path.
- In the whole-engine layout the register clock pins spread over 46.5 ps at
  the fast corner, more than the 25 ps of hold uncertainty that the unit
  layouts allow for the neighbour register. The paths between units still
  meet hold there (18.0 ps at the worst), but the unit figures hold only for
  a top whose trees are balanced as well as this one.
- The service bound for any weights is not proved unbounded, after two
  attempts. At four groups the launcher is proved to follow the walk on
  every calendar the builder can place, and the builder is checked for
  every weight vector, but the step from the walk to *D* + 2 grants is the
  counting argument of the specification, checked directly only to depth 32
  (about five grant decisions). Waits across a calendar switch, the cycle
  bound and the snapshot bound are not proved. The scheduler checker
  asserts all of them in every simulation.
- The property that no beat equal to the last value sent is sent again is
  checked in simulation only (its proof did not finish).
- The equivalence proofs of the proved mutants run by their own command
  (`dv/mutants/eqy/prove.py`, about 22 minutes), not in `make mutants`, so a
  change to a proved row's RTL must be followed by a rerun by hand.
- The register-file macros of `adm_store` and `adm_conflate` are placed by
  `syn/macro_place.tcl`, which assumes the platform's M5 supply pairs repeat
  every 5.4 um from 0.3 um inside the core. A change of the power grid must
  change that script too.
- The port delays count from one flop of the unit, so they hold only if the
  top balances the clock trees of all units at their registers, with what
  is left inside the clock uncertainty. The 550 ps maxima are our own
  budget, not the integrator's.
- Hold repair still adds about 5,100 buffers to `adm_net_spread` and 3,200
  to the outright lane, on short register-to-register paths that need
  40 ps (uncertainty and repair margin) beyond the flop's clock-to-output.
  In the whole-engine layout, with its 25 ps repair margin, the same paths
  take 9,400 and 7,195 (both lanes) of its 29,284 hold buffers.
- `make synth` reports negative setup slack before repair on the adder stage
  of the outright lane (-48.7 ps), in conflate (-47.0 ps), in the spread
  network (-0.8 ps), and from the unbuffered `rst` into the scheduler's
  calendar (-69.7 ps). The tool's layout estimate meets the clock with 2 ps,
  and after layout the outright lane meets it with 211.4 ps, conflate with
  376.3 ps, the spread network with 201.0 ps and the scheduler with
  126.8 ps.
- A group is loading for seven cycles after its grant and a slot is six, so
  a group is never granted in two consecutive slots and a weight share above
  one half cannot be given.
- The commit of a speculation that a launch carried is launched once more
  (its quotes are unchanged), and a launch dropped at the gate is always
  followed by one more launch of its group, so a late tail costs its group
  one extra slot. A grant can also be decided on a speculation whose tail
  was accepted one cycle earlier, which then launches with nothing new.

## Pre-trade risk gate

`adm_risk_top` is the pre-trade risk gate, a block of its own that shares
only the instrument numbering, the update format and the RAM wrapper with
the engine. It sits between the strategy and order entry on the same clock.
Every order is checked against its group's limits and passed on unchanged or
rejected with a reason, and every execution report from order entry is
applied to the slot table and the exposure before it goes back to the
strategy, so the two never disagree about which slots are free.

```
 s_axis_order ─┐                                                  ┌─► m_axis_order  128 b
 s_axis_exec ──┼─► adm_risk_intake ─► read ─► fetch ─► prepare ─► decide ─► adm_risk_egress ─┼─► m_axis_reject 64 b
 adjustments ──┘   one per cycle       adm_risk_slots, adm_risk_exposure,   adm_risk_check   └─► m_axis_exec   64 b
 s_axis_ref ─► adm_risk_ref (framing, sequence, reference table) ─► collar
 s_axil ◄─► adm_risk_csr (limits, kill, counters, positions) ─► irq       kill_in ─► synchronizer ─► kill
```

### Features

- One transaction per cycle across orders, execution reports and software
  position adjustments, in a fixed acceptance order that a testbench can
  rebuild from the ports, with output credits so nothing behind the intake
  stalls.
- 1,024 order slots (`FREE`, `OPEN`, `CLOSING` with a pending replace) in the
  RAM wrapper, with every decided record forwarded until the RAM holds it.
- Position, open buy and open sell quantity per group and expiration, worst
  cases for a transaction's one or two legs, saturating positions.
- Checks in priority order with 17 reason codes: format, slot state, global
  and group kill, instrument mask, maximum quantity, a price collar computed
  exactly in 34 bits around the direct quote of a live reference feed,
  position on raised legs only, and a token-bucket throttle per group. A
  CANCEL always passes.
- Decisions forwarded rather than values, so back-to-back orders on one leg
  run at one per cycle.
- Execution reports flagged on their way out (release, unexpected, overfill,
  saturated, malformed), with sticky status, error counters, kill on error
  and `irq`.
- The gate's own reference feed receiver with the engine's framing, sequence
  and group-state rules, and no speculation.
- A C register header (`sw/adm_risk_regs.h`).

The specification is `doc/risk_interface.rst`, the microarchitecture
`doc/risk_microarchitecture.rst`, and the verification plan
`doc/risk_verification.rst`. The gate's design review is the last section
of `doc/design_review.rst`.

### Measured results

Every figure names the make target that measured it. The targets are the
requirements' figures, as the specification states them.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Latency, order handshake to TVALID on `m_axis_order` or `m_axis_reject`, both ready | at most 8 cycles | 6 cycles for every one of 1,500 orders | `make test-risk` (`test_targets.test_latency`) |
| Throughput, `s_axis_exec` idle, random slots and instruments, back-to-back orders on one leg | one order per cycle | 1.000 orders per cycle, worst of 8 bursts, 622 same-leg pairs | `make test-risk` (`test_targets.test_order_throughput`) |
| Shared throughput, both streams valid in every cycle | at least one order every two cycles | 0.500 orders and 0.500 reports per cycle over 2,000 cycles | `make test-risk` (`test_targets.test_shared_throughput`) |
| Stalled `m_axis_reject` / `m_axis_exec` | orders stop and reports flow / the reverse | 0 orders and 200 reports / 200 orders and 0 reports in the last 200 of 400 cycles | `make test-risk` (`test_stalls`) |
| Slots, groups | 1,024 and 16 | 1,024 and 16 (every module but `test_checks`, which runs at 12 and 256) | `make test-risk` |
| Line and branch coverage of the gate's RTL | 90% each | 100% of 1,247 lines and 347 branches after 1 exclusion (99.1% of branches before) | `make coverage-risk` |
| Cover points of the gate's test plan | all bins | all 52 bins of 8 cover points hit | `make coverage-risk` |
| Formal proofs at two groups and four slots | | 12 proofs pass: 10 unbounded (credits, delivery five edges after acceptance in order, FIFO order, slot ownership, slot and leg forwarding, the stage and forwarding invariants at two groups and at one, the reservation step on every leg, and the reservation sums at one group), the reservation sums at two groups and the limit property bounded to depth 8 | `make formal-risk` |
| Mutants | 30 killed or proved, at most 2 waived | 42 rows: 31 killed, 11 proved equivalent, 0 waived | `make mutants-risk` |

Synthesis of the whole gate at the ASAP7 slow corner with the register-file
macros (`make synth-risk`, timing-first goal) gives 115,779 cells, 23,347
flops and 16 `fakeregfile_128x64` macros (eight for the slot table, eight
for the reference prices). Every unit meets the 1,667 ps clock before
repair, and the tool's estimate after layout is 1,067 ps. The three paths
that the architecture watches have these slacks before repair: the decide
loop through `decide_pass` into the exposure state 419.7 ps, prepare (the
slot candidates into the position compare) 408.9 ps, and the reference
table lookup into the collar's valid bits 338.2 ps.

| Unit | Cells | Worst setup slack before repair (ps) |
|---|---|---|
| `adm_risk_exposure` | 62,266 | 408.9 |
| `adm_risk_csr` | 22,462 | 542.9 |
| `adm_risk_slots` | 8,732 | 312.2 |
| `adm_risk_egress` | 7,664 | 379.3 |
| `adm_risk_ref` | 6,926 | 338.2 |
| `adm_risk_check` | 6,251 | 460.6 |
| `adm_risk_intake` | 858 | 248.3 |

### Layout

The gate is laid out whole at full size (16 groups, 1,024 slots, its 16
macros) by `make pnr-risk`: synthesis with the timing-first goal, then the
router under the stock flow from `syn/config.mk` and `syn/adm_risk.sdc` at
the slow and fast corners. The macros stand in three columns with every pin
on a routing track. `make equiv-risk` proves the routed netlist equal to the
RTL, macros compared at their pins.

The gate's ports face the strategy, order entry, the feed and the register
bus. On the chip the clock tree is balanced to the gate's insertion delay,
as for any macro, so the registers on the other side of a port see the
clock at about the time ours do. The SDC therefore counts the port delays
from the clock pin of one of the gate's flops (`u_check.burst_reg[0]` in
this layout), with the skew to the outside registers in the clock
uncertainty, as the engine's units do. The specification (Clock
integration) gives the integrator the window that the chip must match at
each corner. The previous layout counted from the clock port with the
outside clock ideal, so hold repair padded every input by the gate's own
insertion delay, and the repair needed 50 ps of setup margin to survive
detailed routing. From the reference flop the layout met both corners at the
first attempt with no setup margin, and the margin is gone. The table gives
both layouts of `make pnr-risk`.

| Figure | WC, clock port | WC, reference flop | BC, clock port | BC, reference flop |
|---|---|---|---|---|
| Worst setup / hold slack (ps) | 100.6 / 56.6 | 143.1 / 36.1 | 320.5 / 11.8 | 313.9 / 13.3 |
| Worst path through a port, setup / hold (ps) | not reported | 143.1 / 36.1 | not reported | 313.9 / 14.3 |
| Decide loop, decide stage into the exposure state, setup / hold (ps) | 437.0 / 261.0 | 417.1 / 278.1 | 1,035.3 / 112.9 | 1,037.0 / 109.1 |
| Exposure read into prepare, setup / hold (ps) | 210.4 / 121.4 | 239.1 / 99.1 | 686.3 / 45.6 | 684.8 / 29.7 |
| Clock insertion delay (ps) | 230.5 to 289.8 | 273.7 to 337.8 | 134.4 to 179.3 | 163.8 to 209.6 |
| Clock at the reference flop, early and late (ps) | | 287.1 and 316.4 | | 173.1 and 191.8 |

| Figure (`make pnr-risk`) | Clock port, 50 ps setup margin | Reference flop, no margin |
|---|---|---|
| Cells after synthesis | 116,136 | 116,136 |
| Standard cells after layout, fill excluded | 146,951 | 138,096 |
| Hold buffers | 9,219 (counted by name) | 2,172 (repair's report) |
| Taps | 9,020 | 9,020 |
| Core | 232.47 by 232.20 um (53,979.5 um², 40%) | the same |
| Equivalence of the routed netlist (`make equiv-risk`) | proved in 109 s | proved in 118 s |

The hold buffers are now the sum of what the repair reports having inserted
in the logs of the flow (100 in the floorplan's repair, 1,711 after the
clock tree and 361 after global routing), not a count of the names it gives
them. Every net is routed with no router DRC violation, and every port
carries a minimum and a maximum delay. The worst path through a port at the
slow corner runs from `rst` to `s_axil_arready` with no register, and the
worst hold path from `s_axil_wdata[19]` into the register unit.

The netlist of `make synth-risk` also runs in the simulator from unknown
values, with the register-file model behind its macros. The times are wall
clock on a machine shared with other jobs, and the whole of
`make gate-sim-risk` took 1,290 s.

| Run on the synthesized gate (115,779 cells, 16 macros) | Result | Time | Make target |
|---|---|---|---|
| Reset from X with a transfer waiting on every port, control outputs checked for 1,390 cycles after it | every handshake low in reset, every control output known after it, a transfer on each port taken at the first edge after a reset | 85 s | `make gate-sim-risk` |
| `test_limits`, all six cases | pass, 3,038 passed orders, 12,042 rejects and 2,543 reports compared with the model | 1,199 s | `make gate-sim-risk` |
| `test_reference`, all four cases | pass | 246 s | `make gate-sim-risk RISK_GATE_TEST=test_reference` |

### Known issues

- The gate's port timing holds only on a chip whose clock tree reaches the
  registers outside the gate within the window of the specification's clock
  integration rule (262.1 to 341.4 ps at the slow corner and 148.1 to
  216.8 ps at the fast one in this layout). A chip that clocks them from an
  unbalanced point sees the insertion delay again on every port path.
- The worst slow-corner setup path of the gate's layout runs from `rst` to
  `s_axil_arready` with no register (143.1 ps), and the paths from each
  stream's valid to the other's ready have none either. The specification
  states them, and they meet the 550 ps budgets at both ends, but the
  integrator must time them.
- With the default synthesis goal the slack before repair of the exposure,
  register and slot units came out between -49 ps and -11 ps, and two RTL
  attempts at prepare (one-hot picks in the slot unit, folded negations in
  the exposure sums) did not make it reliably positive, so the gate is
  synthesized with the timing-first goal, at about 4% more area.
- After two attempts, the open quantities equal to the sum of the
  reservations and a passed order never leaving a raised leg past its limit
  are searched only 8 cycles deep from reset at two groups and four slots.
  The second attempt proved about 70 invariants of the stage and forwarding
  registers and the reservation step of every decided transaction
  unbounded, and the sums unbounded at one group, but at two groups neither
  property closed in runs of 2 to 14 minutes with bitwuzla, yices or z3
  (`formal/README.rst` lists them). The proofs keep
  the sums as running totals that the harness updates at each slot write,
  and that these equal the sum over the slot table holds by construction, not
  by proof. Both properties and every helper invariant are also bound
  assertions that run in every gate test.
- The gate-level run of `make gate-sim-risk` takes `test_limits`, which does
  not reach the throttle, the instrument mask, the group kill, `kill_in`,
  position adjustments, saturation or malformed reports on the netlist.
  Before the first edge only `bresp` and `rresp` show unknown values at the
  ports, because `rst` holds every other output low, so the check of the
  start from X rests on those two and on the control outputs after reset.
- The port-level race of an error kill with a write of `KILL_ON_ERROR`
  (`test_kill`) uses an unexpected report. Overfills, saturated fills and
  saturating adjustments take the same kill path but are not raced against
  the write at the ports.
- In the simulator, a function called from an assertion that reads module
  signals directly, not through its arguments, sees the values after the
  clock edge and gives false failures. All 17 bound checkers of both blocks
  were searched for the pattern. They declare 20 functions (in the
  exposure, stage, top and scheduler checkers and the include of slot
  records), and every one reads only its arguments, its own variables and
  constants, so none was found and none rewritten. A new checker must pass
  every value as an argument. Of the builder's checkers, one assertion
  (leaf ownership in the level checker) called a function that read the
  checker's ownership shadow directly. It now passes the shadow as
  arguments and still fires on a planted fault (no leaf ever taken) in a
  copy of the RTL. The register checker's `hits` reads module signals but
  is called only from a clocked block, where the values are those before
  the edge.
- A slot that held an order before a reset must not be reused until that
  order's end has come back, which the gate cannot check. The specification
  states the rule for the strategy.

## Order-book builder

`adm_book_top` is the full-depth order-book builder that feeds the engine,
a block of its own that shares only the instrument numbering, the group
state machine and the update format with it. It takes the feed handler's
market-by-order messages for one feed partition (16 groups of 21
instruments), keeps every resting order and every price level of every
book, and publishes the top of book of each instrument and side in the
engine's own update format, so `m_axis_tob` connects to the engine's
`s_axis` with no glue. When it cannot be sure of a book it marks the group
stale and sends the engine a gap, never a wrong value.

```
 s_axis_feed ─► adm_book_ingress ─msg─► adm_book_orders ─lvl─► FIFO ─► adm_book_levels ─top─► adm_book_publish ─► m_axis_tob
  128 b, 2 beats  framing, state,        two-choice hash         credits   roots, leaves,   events  top table, dirty   64 b, engine's
                  hashes, epochs,        table, stash, epochs,             splits, frees,           bits, snapshots,   s_axis format
                  scrubber, slots        scrubber                          bypasses ◄─► adm_book_alloc  gaps, sequences
 s_axil ◄─► adm_book_csr (counters, ceilings, recovery, enables, republish, depth reads) ─► irq
```

### Features

- The engine's framing, sequence rules and STALE, SYNC and LIVE machine per
  group, with ADD, MODIFY, DELETE, EXECUTE and MARK, and every malformed
  case counted.
- An order table of two banks of 4,096 buckets of four records with
  independent hashes of the ID and group, two-choice insertion into the
  emptier bucket, a 16-record stash, and bucket forwarding so that
  back-to-back messages on one bucket keep the rate. Groups are cleared by
  6-bit epochs, and a scrubber frees stale records in idle slots.
- Per book side a root row of up to 16 leaves and leaves of up to 16
  levels from a shared pool of 1,024, with splits, frees, the two
  same-book-side bypasses and a replay behind a split. Aggregates are exact
  in 38 bits and published saturated to 24.
- A price-changing MODIFY adds at the new price before it subtracts at the
  old one, so no book that never existed is published.
- Order, order-stage and level-stage errors (duplicate and unknown IDs,
  over-executes, a full table or leaf pool, per-group order and leaf
  ceilings) make only their own group stale, with a counter per group and
  case, sticky status, `irq` and a recovery register. Late error reports
  carry their message's epoch, so a snapshot close behind an error is
  never spoiled.
- A publisher with dirty bits, round robin over groups, per-group output
  sequences that software can write, gap updates, 42-entry snapshots that
  abort and restart, publish enables and republish, and full backpressure
  on `m_axis_tob` that never stops the pipeline. The specification gives
  the steps after a reset of the builder alone and of the engine alone.
- Depth reads of any level of any book side through the register port,
  ordered with the messages.
- A C register header (`sw/adm_book_regs.h`).

The specification is `doc/book_interface.rst`, the microarchitecture
`doc/book_microarchitecture.rst` and the verification plan
`doc/book_verification.rst`. The builder's design review, of the plan
(B1 to B5) and again of its specification and microarchitecture (R1 to
R7), is the last section of `doc/design_review.rst`.

### Measured results

Every figure names the make target that measured it. The targets are the
requirements' figures as the specification states them.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Throughput, ADD, DELETE, EXECUTE and quantity-only MODIFY on different book sides, runs of six messages sharing a bucket | one message every two cycles | 0.500 messages per cycle, 1,135 messages in 2,270 cycles | `make test-book` (`test_targets.test_throughput_different_sides`) |
| The same on book sides whose leaves are all full | one message every two cycles | 0.500 messages per cycle, 1,135 messages in 2,270 cycles | `make test-book` (`test_targets.test_throughput_full_leaves`) |
| Every message on one book side, with and without price-changing MODIFYs | at least one level operation every four cycles | 4.00 cycles per level operation | `make test-book` (`test_targets.test_same_book_side`) |
| Latency, tail handshake to the head of the update, idle, one-operation messages | at most 24 cycles | 17 cycles worst over 252 messages | `make test-book` (`test_targets.test_latency`) |
| Orders | 16,384 | 16,384 with random IDs, with sequential IDs, and with 16 groups each numbering 1,024 from 1, no `ORDER_FULL` and an empty stash | `make test-book` (`test_capacity`) |
| Levels of one book side, 16 leaves of 16 | 256 | 256 built best first and swept from the top, 151 built worst first, as the specification states | `make test-book` (`test_deep`) |
| Leaf pool, book side and ceilings | `LEVEL_FULL` exactly when full | each at its boundary, with a pool of 64 leaves | `make test-book` (`test_capacity`) |
| Epoch wait after 64 snapshot starts of a group within one sweep | at most 2^(`BUCKET_BITS`+2) cycles | 1,333 to 1,615 cycles against 2,048 at `BUCKET_BITS` 9 | `make test-book` (`test_snapshots.test_epoch_wait`) |
| Mutants | 30 killed or proved, at most 2 waived | 30 rows: 29 killed, 1 proved equivalent, 0 waived | `make mutants-book` |

`make test-book` also runs the end-to-end test, which drives the builder
into the engine under random traffic, resets each block alone in
mid-traffic and follows the specification's steps, and checks the engine's
quotes against the engine's model fed from the builder's updates.
`make test-book-units` runs the unit benches of the order table, the level
stage and the ingress against their own models.

Synthesis of the whole builder at the product size at the ASAP7 slow corner
with the macros (`make synth-book`, timing-first goal) gives 163,121 cells,
26,996 flops and 137 `fakeram7_256x256` macros (96 for the order table,
38 for roots and leaves, 3 for the top table). The tool's estimate after
layout is 1,152 ps against the 1,667 ps clock. The paths that the
architecture watches have these slacks before repair: the level loop (the
root bypass into the leaf choice, `p5_root_reg` to `r1_ptr_reg`) 248.1 ps,
and the order-stage compare (the bucket rows into the hit registers,
`s2_hit_*`) 422.8 ps.

| Unit | Cells | Flops | Macros | Worst setup slack before repair (ps) | Worst without the macro pins (ps) |
|---|---|---|---|---|---|
| `adm_book_levels` | 57,480 | 7,472 | 38 | -19.7 | 234.7 |
| `adm_book_orders` | 33,395 | 5,394 | 96 | -1,601.9 | -6.1 |
| `adm_book_alloc` | 30,365 | 6,457 | 0 | 449.5 | 449.5 |
| `adm_book_csr` | 19,299 | 3,292 | 0 | 212.9 | 212.9 |
| `adm_book_publish` | 14,514 | 2,598 | 3 | 255.6 | 255.6 |
| `adm_book_ingress` | 8,022 | 1,783 | 0 | 333.2 | 333.2 |

The two misses before repair are fan-out, not logic depth. The address of
an order bank goes to 48 macros and passes a select that the reset sweep
drives (`u_ingress/sweep_busy_reg` to every bank macro's `addr_in`), and the
leaf address goes to 20 macros. Synthesis times them with unbuffered wires,
and its layout estimate, which buffers them, meets the clock. They have not
been pipelined in the RTL, and the builder has not been laid out.

### Known issues

- The builder is not released. It has no line and branch coverage run, no
  formal proofs, no layout, no equivalence check and no gate-level run.
  `make ci` runs its lint, design rules, unit benches, tests and mutants.
- The order-bank and leaf address paths miss the clock before repair by
  1,601.9 ps and 19.7 ps on fan-out to the macros' address pins, as the
  synthesis table shows. The layout estimate meets the clock, but the RTL
  does not register the macro addresses per macro row.
- A split still costs one slot of the level stage, so a stream of new
  levels that each split a leaf runs below one message every two cycles.
  The specification states that a split may take one more slot.
- The leaf pool at the product size (1,024 leaves) is never emptied by a
  test. The pool limits run at 64 leaves.
- The error window is not modelled cycle by cycle. Tests keep a group's
  messages in sequence for 72 cycles after a message that finds an error,
  so the window's other counts (a gap or an old message counted as such
  instead of `STALE`, order-stage errors of messages behind a level-stage
  error) are stated in the specification but not checked.
- The scoreboard places each update at the earliest point of the model's
  log that fits, so an entry that changes and changes back while the output
  lags can be sent once more unnoticed. The final values and the owed
  updates are checked exactly.
- The throughput test keeps its book sides free of splits, and the
  performance of a burst of new leaves against the leaf scan is not
  measured.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL of the three blocks, the file lists `adm.f`, `adm_risk.f` and `adm_book.f`, shared include files (`adm_defs.vh`, `adm_risk_defs.vh`, `adm_book_defs.vh`, and `adm_book_hash.vh` with its generator `adm_book_hash.py`), `checkers/` bound checkers (`checkers.f`, `risk_checkers.f`, `book_checkers.f`), `macros/` simulation models of the register-file and single-port RAM macros |
| `dv/` | the engine's reference model (`model/`), testbench (`tb/`), top-level tests (`tests/`) and unit benches (`unit/`); the gate's model, testbench and tests (`risk/`); the builder's model, testbench, tests, unit benches and end-to-end wrapper (`book/`); coverage of the engine and the gate, and mutants of all three |
| `formal/` | SymbiYosys proofs of the engine at four groups and of the gate at small sizes |
| `syn/` | timing constraints and layout settings |
| `sw/` | C register headers (`adm_regs.h`, `adm_risk_regs.h`, `adm_book_regs.h`) |
| `tools/` | everything that names the simulator, synthesis, the router and the equivalence checker (see `tools/README.rst`) |

## Building and testing

The test command is

    make ci

which runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` for
the engine, `lint-risk`, `elab-risk`, `test-risk`, `coverage-risk`,
`formal-risk` and `mutants-risk` for the gate, and `lint-book`,
`elab-book`, `test-book-units`, `test-book` and `mutants-book` for the
builder. `.ci/run` installs the
Python packages (cocotb 2.1, cocotbext-axi, cocotb-coverage, pytest) and
then runs it. All seventeen steps run in one make call whose `JOBS` slots (the
core count) are shared through make's jobserver, so the proofs overlap the
simulations. Each block's mutants follow its tests and take their outcomes
of whole modules for the unmutated runs of the same jobs on the same inputs,
and every step prints its wall and CPU time. On a clean clone here with
8 cores, `make ci` took 1,566 s of wall clock and about 191 minutes of CPU,
a little over the half hour it aims at, with the engine's `coverage` the
last step to end. On two cores it would need at least 95 minutes, half that
CPU time.

`make synth`, `make synth-risk`, `make synth-book`, `make pnr`, `make equiv`, `make pnr-top`,
`make equiv-top`, `make gate-sim` and `make gate-sim-risk` run outside CI,
and so do the equivalence proofs of the proved mutants
(`dv/mutants/eqy/prove.py`). `make pnr` lays out every engine unit and then
the whole gate, and fails unless each one passes its layout and its
equivalence check. That aggregate call has not been run as such. Its steps
have (`make pnr-<unit>` and `make equiv-<unit>`, `make pnr-risk` and
`make equiv-risk`).
`tools/README.rst` says which tool runs each step.
