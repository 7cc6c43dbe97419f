# Adamite-IPE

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

## Features

- Framing with resynchronisation on a lost tail, per-group sequence check in
  serial arithmetic, and a STALE, SYNC and LIVE state machine per group in
  which a complete snapshot rebuilds a group from any state.
- Speculative launch on the head beat, committed or squashed by the tail, so
  that nothing reaches the quote port before the tail validates.
- Banked direct book with row-per-cycle loads into a double-buffered image,
  with commits merged and forwarded during the load.
- Weighted scheduler: a calendar built by earliest deadline among released
  slots from the weights (1 to 8), one launch every six cycles, owed
  positions for groups skipped while loading.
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

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `adm.f` file list, shared include files, `checkers/` bound checkers, `macros/` simulation model of the register-file macro |
| `dv/` | reference model (`model/`), testbench (`tb/`), top-level tests (`tests/`), unit benches (`unit/`), coverage, mutants |
| `formal/` | SymbiYosys proofs at four groups |
| `syn/` | timing constraints and layout settings |
| `sw/` | C register header |
| `tools/` | everything that names the simulator, synthesis, the router and the equivalence checker (see `tools/README.rst`) |

## Building and testing

The test command is

    make ci

which runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`.
`.ci/run` installs the Python packages (cocotb 2.1, cocotbext-axi,
cocotb-coverage, pytest) and then runs it. `make synth` and `make pnr` run
outside CI.

## Measured results

Every figure names the make target that measured it. The targets are the
requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Idle latency, head beat to first quote beat, generation-2 group, tail one cycle behind | at most 32 cycles | 29 cycles for every one of the 42 entries | `make test` (`test_targets.test_idle_latency`) |
| Saturated latency, 16 groups at equal weights, full input rate, m_axis ready | at most 160 cycles | 131 cycles worst, 71.9 mean, over 1,968 heads | `make test` (`test_targets.test_saturated_latency`) |
| Weighted share, worst deviation over every 256-slot window | within 2 slots | 0.96 (8,1,...), 1.30 (7,1,7,3,7,3,1,5,7,7,1,...), 0.94 (1,...,1,2), 0.67 (8,2,1,...) | `make test` (`test_targets.test_weighted_share`) |
| Isolation, gap storm, bad tails and rewrites on group 5 | other groups' quote sequences unchanged | 0 of 15 groups differ (4,556 disturbing packets); service 29 cycles alone, 33 disturbed | `make test` (`test_targets.test_isolation`) |
| Line and branch coverage of `rtl/` | 90% each | 100% of 1,613 lines and 340 branches after 4 exclusions | `make coverage` |
| Required cover points | all bins | all 17 bins hit | `make coverage` |
| Formal proofs at four groups | | 9 properties proved unbounded (abc pdr) | `make formal` |
| Mutants | 30 killed or proved, at most 2 waived | 16 killed, 9 proved equivalent, 2 waived, 3 open (see known issues) | `make mutants` |

Synthesis of the full design at the ASAP7 slow corner with the register-file
macros (`make synth`) gives 170,083 cells, 42,259 flops and 28
`fakeregfile_128x64` macros. The tool's estimate after layout meets the
1,667 ps clock with 16 ps to spare. The per-unit slack below is taken before
any repair (ideal clocks, wires by fan-out).

| Unit | Cells | Flops | Macros | Worst setup slack before repair (ps) |
|---|---|---|---|---|
| `adm_net_outright` (two lanes) | 49,209 | 13,107 | 0 | -58.0 |
| `adm_net_spread` | 35,005 | 9,444 | 0 | -6.4 |
| `adm_store` | 20,585 | 5,743 | 7 | 152.9 |
| `adm_sched` | 17,705 | 3,726 | 0 | 181.3 |
| `adm_csr` | 17,498 | 3,305 | 0 | 118.5 |
| `adm_conflate` | 17,004 | 3,285 | 21 | -41.7 |
| `adm_ingress` | 7,585 | 1,904 | 0 | 136.9 |
| `adm_qual` | 5,455 | 1,745 | 0 | 133.4 |

The design is past 40,000 cells, so `make pnr` lays it out unit by unit from
one config (`syn/config.mk`) and one SDC (`syn/adm.sdc`), with
`adm_net_outright_lane` standing for the outright network. Every unit routes
with no router DRC violation and positive setup and hold slack at both
corners, and its routed netlist is proved equal to its RTL (`make pnr`,
`make equiv`). The table gives the last run of each unit on the final RTL.
Cells are the standard cells after layout, fill excluded.

| Unit | Cells | Routed | Router DRC | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) | Routed netlist equal to RTL |
|---|---|---|---|---|---|---|
| `adm_qual` | 14,541 | yes | 0 | 87.7 / 76.5 | 623.4 / 13.7 | yes |
| `adm_csr` | 23,318 | yes | 0 | 112.6 / 76.0 | 317.9 / 12.7 | yes |
| `adm_ingress` | 11,979 | yes | 0 | 123.2 / 86.8 | 322.7 / 14.7 | yes |
| `adm_sched` | 26,305 | yes | 0 | 60.7 / 83.4 | 606.8 / 13.6 | yes |
| `adm_net_spread` | 82,588 | yes | 0 | 113.8 / 80.0 | 608.6 / 10.4 | yes |
| `adm_net_outright_lane` | 52,550 | yes | 0 | 177.7 / 81.6 | 683.7 / 12.5 | yes |
| `adm_store` | 47,298 | yes | 0 | 58.3 / 47.2 | 628.1 / 15.0 | yes |
| `adm_conflate` | 48,325 | yes | 0 | 63.4 / 81.2 | 317.5 / 7.0 | yes |

The synthesized netlist leaves reset with every control output known when
started from unknown values, and passes `test_pricing.test_path_rules`
(`make gate-sim`).

## Known issues

- The register-file macros of `adm_store` and `adm_conflate` are placed by
  `syn/macro_place.tcl`, which assumes the platform's M5 supply pairs repeat
  every 5.4 um from 0.3 um inside the core. A change of the power grid must
  change that script too. Fast-corner hold on `adm_conflate` has only 7.0 ps
  of margin.
- The minimum input delay of `syn/adm.sdc` is below the clock insertion
  delay, so hold repair adds about 135 ps of buffers per input bit and the
  units grow 1.3 to 2.5 times in layout.
- `make synth` reports negative setup slack before repair on the adder stage
  of the outright lane (-58 ps) and in conflate (-42 ps). The tool's layout
  estimate meets the clock with 16 ps, and after layout the outright lane
  meets it with 177.7 ps and conflate with 63.4 ps.
- Mutants M21, M31 and M32 survive with no finished equivalence proof
  (defaults and a reset value that no reachable state reads, reasons in
  `dv/mutants/survivors.tsv`). With the two waivers (M06, M16) that is more
  than the two waivers the requirements allow.
- The formal proofs of the launch bound assume equal weights and no
  speculation, and the property that no beat equal to the last value sent is
  sent again is checked in simulation only (the proof did not finish).
- On the gate-level netlist only `test_pricing.test_path_rules` runs; the
  whole module exceeds the 3,000 s limit.
- A group is loading for seven cycles after its grant and a slot is six, so
  a group is never granted in two consecutive slots and a weight share above
  one half cannot be given.
- The service-time counter is 16 bits, so a service time of more than 65,535
  cycles is not measured correctly.
- The port delays of `syn/adm.sdc` (550 ps maximum, 40 ps minimum input) are
  our own budget, not the integrator's.
