"""Unit tests of adm_sched: grant order, weighted share, pending and descriptor."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

GROUPS = 16
SLOT = 6
SNAPSHOT_DELAY = 6
DESC_DELAY = 7
CLOCK_NS = 10
WINDOW = 256
SHARE_BOUND = 2
STATE_LIVE = 2
TIME_MASK = 0xFFFF



class SchedBench:
    """Drives the scheduler one cycle per step and plays csr and ingress.

    Inputs are written and outputs read at the falling edge, so what is
    written in step n is sampled at the rising edge that ends cycle n, and
    registered outputs read in step n are the values of cycle n.
    """

    def __init__(self, dut, weights=None):
        # The weight mixes and bounds below are written for the product size
        groups = int(dut.GROUPS.value)
        assert groups == GROUPS, f"adm_sched must be built with GROUPS={GROUPS}, not {groups}"
        self.dut = dut
        self.cycle = 0
        self.weights = list(weights) if weights else [1] * GROUPS
        self.grants = []
        self.descs = []
        self.repend_policy = None
        self.flicker = None
        self.planned_events = {}
        self.event_log = []
        self.planned_writes = {}
        self.planned_repends = {}
        self.group_seq = [1000 + 17 * group for group in range(GROUPS)]
        self.group_state = [STATE_LIVE] * GROUPS
        self.spec = None
        self.release_at = None
        self.driven = set()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        dut.rst.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.cycle = 0

    def idle_inputs(self):
        dut = self.dut
        dut.timestamp.value = 0
        for name in ("event_valid", "cfg_write_valid", "repend_valid", "spec_open"):
            getattr(dut, name).value = 0
        for name in ("event_group", "event_arrival", "event_arrival_aged", "cfg_write_group",
                     "repend_group", "repend_arrival", "repend_arrival_aged", "spec_group", "spec_id",
                     "spec_entry", "spec_price", "spec_qty", "spec_arrival", "spec_arrival_aged"):
            getattr(dut, name).value = 0
        dut.launch_lookup_state.value = 0
        dut.launch_lookup_seq.value = 0
        dut.cfg_lookup_count.value = 6
        dut.cfg_lookup_genlim.value = 2
        dut.cfg_lookup_weight.value = 1
        dut.cfg_lookup_bid_mask.value = 0
        dut.cfg_lookup_ask_mask.value = 0

    def lookup_values(self, group):
        """Configuration and state that csr and ingress would show."""
        return {
            "count": 2 + (group % 5),
            "genlim": group % 3,
            "weight": self.weights[group],
            "bid_mask": (0x1F0F0F * (group + 1)) & 0x1FFFFF,
            "ask_mask": (0x0ABCDE + group) & 0x1FFFFF,
            "seq": self.group_seq[group],
            "state": self.group_state[group],
        }

    def plan_event(self, cycle, group, arrival=None):
        self.planned_events.setdefault(cycle, []).append(
            (group, cycle if arrival is None else arrival))

    async def step(self):
        """One cycle: read the outputs of this cycle, then drive its inputs."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        now = self.cycle

        if int(dut.load_valid.value):
            group = int(dut.load_group.value)
            self.grants.append((now, group, int(dut.load_half.value)))
            if self.repend_policy is not None:
                self.repend_policy(now, group)
        if int(dut.desc_valid.value):
            self.descs.append((now, {
                "group": int(dut.desc_group.value),
                "stamp": int(dut.desc_stamp.value),
                "live": int(dut.desc_live.value),
                "count": int(dut.desc_count.value),
                "genlim": int(dut.desc_genlim.value),
                "bid_mask": int(dut.desc_bid_mask.value),
                "ask_mask": int(dut.desc_ask_mask.value),
                "spec": int(dut.desc_spec.value),
                "spec_id": int(dut.desc_spec_id.value),
                "entry": int(dut.desc_overlay_entry.value),
                "price": int(dut.desc_overlay_price.value),
                "qty": int(dut.desc_overlay_qty.value),
                "arrival": int(dut.desc_arrival.value),
            }))

        # Lookups answer the group presented in this cycle
        lookup = self.lookup_values(int(dut.cfg_lookup_group.value))
        dut.cfg_lookup_count.value = lookup["count"]
        dut.cfg_lookup_genlim.value = lookup["genlim"]
        dut.cfg_lookup_weight.value = lookup["weight"]
        dut.cfg_lookup_bid_mask.value = lookup["bid_mask"]
        dut.cfg_lookup_ask_mask.value = lookup["ask_mask"]
        state = self.lookup_values(int(dut.launch_lookup_group.value))
        dut.launch_lookup_seq.value = state["seq"]
        dut.launch_lookup_state.value = state["state"]
        dut.timestamp.value = now & TIME_MASK
        if self.release_at == now:
            dut.rst.value = 0

        self.driven = set()

        # One event per cycle, as ingress gives
        events = self.planned_events.pop(now, [])
        if len(events) > 1:
            for group, arrival in events[1:]:
                self.plan_event(now + 1, group, arrival)
        if events:
            group, arrival = events[0]
            dut.event_valid.value = 1
            dut.event_group.value = group
            dut.event_arrival.value = arrival & TIME_MASK
            self.group_seq[group] += 1
            self.event_log.append((now, group))
            self.driven.add(group)
        else:
            dut.event_valid.value = 0

        write = self.planned_writes.pop(now, None)
        if write is not None:
            self.driven.add(write)
        dut.cfg_write_valid.value = 0 if write is None else 1
        dut.cfg_write_group.value = 0 if write is None else write
        repend = self.planned_repends.pop(now, None)
        if repend is not None:
            self.driven.add(repend[0])
        dut.repend_valid.value = 0 if repend is None else 1
        dut.repend_group.value = 0 if repend is None else repend[0]
        dut.repend_arrival.value = 0 if repend is None else repend[1] & TIME_MASK

        if self.spec is not None:
            dut.spec_open.value = 1
            dut.spec_group.value = self.spec["group"]
            dut.spec_id.value = self.spec["id"]
            dut.spec_entry.value = self.spec["entry"]
            dut.spec_price.value = self.spec["price"]
            dut.spec_qty.value = self.spec["qty"]
            dut.spec_arrival.value = self.spec["arrival"] & TIME_MASK
        else:
            dut.spec_open.value = 0

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def saturate(self, groups=None):
        """Keep the groups requesting: re-pend each one right after its snapshot."""
        members = set(range(GROUPS)) if groups is None else set(groups)

        def policy(cycle, group):
            if group in members:
                self.plan_event(cycle + SNAPSHOT_DELAY + 1, group)

        self.repend_policy = policy
        for group in sorted(members):
            self.plan_event(self.cycle + 1, group)


def share_errors(grant_groups, weights, start, stop, watched):
    """Worst deviation from 256 w / sum(w) per watched group over every window."""
    total = sum(weights)
    worst = {group: 0.0 for group in watched}
    lowest = {group: None for group in watched}
    highest = {group: None for group in watched}
    counts = [0] * GROUPS
    for index in range(start, start + WINDOW):
        counts[grant_groups[index]] += 1
    first = start
    while True:
        for group in watched:
            share = WINDOW * weights[group] / total
            worst[group] = max(worst[group], abs(counts[group] - share))
            lowest[group] = counts[group] if lowest[group] is None else min(lowest[group], counts[group])
            highest[group] = counts[group] if highest[group] is None else max(highest[group], counts[group])
        if first + WINDOW >= stop:
            break
        counts[grant_groups[first]] -= 1
        counts[grant_groups[first + WINDOW]] += 1
        first += 1
    return worst, lowest, highest


def check_slot_spacing(bench, start_index):
    """Saturated grants come exactly one slot apart."""
    cycles = [cycle for cycle, _, _ in bench.grants[start_index:]]
    gaps = {b - a for a, b in zip(cycles, cycles[1:])}
    assert gaps == {SLOT}, f"grant spacing {sorted(gaps)} under saturation"


def check_halves(bench):
    halves = [half for _, _, half in bench.grants]
    for index, half in enumerate(halves):
        assert half == index % 2, f"grant {index} used image half {half}"


async def weighted_run(dut, weights, label, warm_slots=300, measure_slots=1024):
    # A group is never granted in two consecutive slots, so no mix may ask for more than half
    assert sum(weights) <= 128 and max(weights) * 2 <= sum(weights)
    bench = SchedBench(dut, weights)
    await bench.start()
    bench.saturate()
    await bench.run(warm_slots * SLOT)
    start = len(bench.grants)
    await bench.run(measure_slots * SLOT + SLOT)
    stop = len(bench.grants)
    assert stop - start >= measure_slots, f"only {stop - start} grants"
    check_slot_spacing(bench, start)
    check_halves(bench)
    groups = [group for _, group, _ in bench.grants]
    worst, lowest, highest = share_errors(groups, weights, start, stop, range(GROUPS))
    worst_group = max(worst, key=worst.get)
    dut._log.info("%s: worst share error %.3f slots (group %d, weight %d, counts %d..%d, share %.2f)",
                  label, worst[worst_group], worst_group, weights[worst_group],
                  lowest[worst_group], highest[worst_group],
                  WINDOW * weights[worst_group] / sum(weights))
    bad = {group: round(error, 3) for group, error in worst.items() if error > SHARE_BOUND}
    assert not bad, f"{label}: share error above {SHARE_BOUND} for {bad}"


@cocotb.test()
async def test_round_robin_equal_weights(dut):
    """All groups saturated at weight 1: every 16 grants hold each group once."""
    bench = SchedBench(dut)
    await bench.start()
    bench.saturate()
    await bench.run(200 * SLOT)
    groups = [group for _, group, _ in bench.grants]
    assert len(groups) >= 190
    check_slot_spacing(bench, 1)
    check_halves(bench)
    for first in range(len(groups) - GROUPS + 1):
        window = groups[first:first + GROUPS]
        assert sorted(window) == list(range(GROUPS)), f"grants {first}..: {window}"


@cocotb.test()
async def test_share_one_heavy(dut):
    await weighted_run(dut, [8] + [1] * 15, "weights 8,1x15")


@cocotb.test()
async def test_share_mixed(dut):
    await weighted_run(dut, [7, 1, 7, 3, 7, 3, 1, 5, 7, 7, 1, 1, 1, 1, 1, 1], "weights 7,1,7,3,7,3,1,5,7,7,1x6")


@cocotb.test()
async def test_share_owed_position(dut):
    """Group 15 at weight 2 lands on both ends of the lap, so its second slot is owed."""
    await weighted_run(dut, [1] * 15 + [2], "weights 1x15,2")


@cocotb.test()
async def test_share_release_times(dut):
    await weighted_run(dut, [8, 2] + [1] * 14, "weights 8,2,1x14")


@cocotb.test()
async def test_share_flicker(dut):
    """One group requests in bursts, the rest are saturated."""
    rng = random.Random(cocotb.RANDOM_SEED)
    weights = [8, 1, 1, 1] + [2] * 4 + [1] * 8
    flicker_group = 3
    bench = SchedBench(dut, weights)
    await bench.start()
    steady = [group for group in range(GROUPS) if group != flicker_group]
    bench.saturate(steady)
    burst = {"on": False, "until": 0}

    def flicker(cycle, group):
        if cycle >= burst["until"]:
            burst["on"] = not burst["on"]
            burst["until"] = cycle + SLOT * rng.randint(3, 60)
        if burst["on"]:
            bench.plan_event(cycle + 1, flicker_group)

    await bench.run(300 * SLOT)
    start = len(bench.grants)
    for _ in range(1024 * SLOT):
        if bench.cycle % 7 == 0:
            flicker(bench.cycle, flicker_group)
        await bench.step()
    stop = len(bench.grants)
    groups = [group for _, group, _ in bench.grants]
    flicker_count = groups[start:stop].count(flicker_group)
    assert 0 < flicker_count < (stop - start) * weights[flicker_group] / sum(weights) * 2
    check_slot_spacing(bench, start)

    # Steady groups get at least their share, and at most their share of the steady set
    steady_sum = sum(weights[group] for group in steady)
    worst_low = 0.0
    worst_high = 0.0
    for index in range(start, stop - WINDOW + 1, 1):
        window = groups[index:index + WINDOW]
        for group in steady:
            count = window.count(group)
            floor = WINDOW * weights[group] / sum(weights) - SHARE_BOUND
            ceiling = WINDOW * weights[group] / steady_sum + SHARE_BOUND
            worst_low = max(worst_low, floor + SHARE_BOUND - count)
            worst_high = max(worst_high, count - (ceiling - SHARE_BOUND))
            assert floor <= count <= ceiling, \
                f"group {group} got {count} in window {index}, bounds {floor:.2f}..{ceiling:.2f}"
    dut._log.info("flicker: group %d got %d of %d grants, worst shortfall %.3f, worst excess over steady share %.3f",
                  flicker_group, flicker_count, stop - start, worst_low, worst_high)


@cocotb.test()
async def test_bounded_launch_random(dut):
    """Sparse random requests at equal weights: each is granted within GROUPS slots."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    bench = SchedBench(dut)
    await bench.start()
    waiting = {}
    last_grant = [-100] * GROUPS
    worst = 0
    for _ in range(4000):
        if rng.random() < 0.3:
            bench.plan_event(bench.cycle + 1, rng.randrange(GROUPS))
        before = len(bench.grants)
        logged = len(bench.event_log)
        await bench.step()
        for cycle, group, _ in bench.grants[before:]:
            last_grant[group] = cycle
            if group in waiting:
                worst = max(worst, len(bench.grants) - 1 - waiting.pop(group))
        # An event before the snapshot of a launch in flight is already covered
        for cycle, group in bench.event_log[logged:]:
            if last_grant[group] + SNAPSHOT_DELAY <= cycle:
                waiting.setdefault(group, len(bench.grants))
        for group, since in waiting.items():
            assert len(bench.grants) - since <= GROUPS - 1, f"group {group} waited past {GROUPS} slots"
    assert len(bench.grants) > 300
    dut._log.info("bounded launch: %d grants, worst %d other grants before a waiting group",
                  len(bench.grants), worst)


@cocotb.test()
async def test_idle_grant_and_descriptor(dut):
    """An idle request is granted in the next cycle and the descriptor follows at G + 7."""
    bench = SchedBench(dut, [3] + [1] * 15)
    await bench.start()
    await bench.run(10)
    bench.group_state[5] = 1
    event_cycle = bench.cycle + 1
    bench.plan_event(event_cycle, 5, arrival=event_cycle - 4)
    await bench.run(30)
    assert len(bench.grants) == 1
    grant_cycle, group, _ = bench.grants[0]
    assert group == 5 and grant_cycle == event_cycle + 2, (grant_cycle, event_cycle)
    assert len(bench.descs) == 1
    desc_cycle, desc = bench.descs[0]
    assert desc_cycle == grant_cycle + DESC_DELAY
    expected = bench.lookup_values(5)
    assert desc["group"] == 5
    assert desc["stamp"] == expected["seq"]
    assert desc["live"] == 0
    for field in ("count", "genlim", "bid_mask", "ask_mask"):
        assert desc[field] == expected[field], field
    assert desc["spec"] == 0
    assert desc["arrival"] == (event_cycle - 4) & TIME_MASK


@cocotb.test()
async def test_pending_set_at_snapshot_survives(dut):
    """An event in the snapshot cycle leaves the bit set, one before it does not."""
    bench = SchedBench(dut)
    await bench.start()
    await bench.run(5)
    bench.plan_event(bench.cycle + 1, 2, arrival=bench.cycle + 1)
    await bench.run(3)
    grant_cycle = bench.grants[0][0]
    snapshot = grant_cycle + SNAPSHOT_DELAY
    bench.plan_event(snapshot - 1, 2, arrival=snapshot - 1)
    await bench.run(60)
    assert [g for _, g, _ in bench.grants] == [2], "event before the snapshot caused a second launch"
    first_desc = bench.descs[0][1]
    assert first_desc["arrival"] == (grant_cycle - 2) & TIME_MASK

    bench.plan_event(bench.cycle + 1, 2, arrival=bench.cycle + 1)
    await bench.run(3)
    grant_cycle = bench.grants[1][0]
    snapshot = grant_cycle + SNAPSHOT_DELAY
    bench.plan_event(snapshot, 2, arrival=snapshot)
    await bench.run(60)
    cycles = [c for c, g, _ in bench.grants]
    assert len(cycles) == 3, f"event in the snapshot cycle was lost: {bench.grants}"
    assert cycles[2] == snapshot + 2
    assert bench.descs[2][1]["arrival"] == snapshot & TIME_MASK


@cocotb.test()
async def test_speculation_alone_and_hold(dut):
    """A launch on a speculation alone carries it and holds its group until it resolves."""
    bench = SchedBench(dut)
    await bench.start()
    await bench.run(5)
    open_cycle = bench.cycle + 1
    bench.spec = {"group": 9, "id": 4, "entry": 17, "price": 0x7FFF0001, "qty": 55, "arrival": open_cycle - 1}
    await bench.run(3)
    assert len(bench.grants) == 1
    grant_cycle, group, _ = bench.grants[0]
    assert group == 9 and grant_cycle == open_cycle + 1
    # Work arrives after the snapshot while the speculative launch is in flight
    bench.plan_event(grant_cycle + SNAPSHOT_DELAY + 2, 9)
    await bench.run(30)
    desc_cycle, desc = bench.descs[0]
    assert desc_cycle == grant_cycle + DESC_DELAY
    assert desc["spec"] == 1 and desc["spec_id"] == 4
    assert (desc["entry"], desc["price"], desc["qty"]) == (17, 0x7FFF0001, 55)
    assert desc["arrival"] == (open_cycle - 1) & TIME_MASK
    assert len(bench.grants) == 1, "held group granted while its speculation is open"
    bench.spec = None
    await bench.run(20)
    assert len(bench.grants) == 2 and bench.grants[1][1] == 9
    assert bench.descs[1][1]["spec"] == 0


@cocotb.test()
async def test_speculation_with_pending_work(dut):
    """A group with committed work pending is launched without the overlay."""
    bench = SchedBench(dut)
    await bench.start()
    await bench.run(5)
    bench.plan_event(bench.cycle + 1, 11)
    bench.plan_event(bench.cycle + 1, 3)
    await bench.run(2)
    bench.spec = {"group": 3, "id": 7, "entry": 2, "price": 10, "qty": 1, "arrival": bench.cycle}
    await bench.run(40)
    assert [g for _, g, _ in bench.grants] == [3, 11] or [g for _, g, _ in bench.grants] == [11, 3]
    for _, desc in bench.descs:
        assert desc["spec"] == 0
    # The speculation was taken by the grant, so it causes no second launch
    assert len(bench.grants) == 2
    bench.spec = None
    await bench.run(10)


@cocotb.test()
async def test_speculation_outlives_plain_launch(dut):
    """A speculation taken by a plain launch asks for nothing more until its commit.

    The group had work pending at the grant, so that launch is plain, and it
    takes the speculation all the same. The update then stays in flight long
    after the snapshot. The group must not be granted again for it, and once
    the tail commits, the commit is an event that must be granted within
    6 (D + 3) cycles.
    """
    group = 3
    bench = SchedBench(dut)
    await bench.start()
    bench.saturate([g for g in range(GROUPS) if g != group])
    await bench.run(40 * SLOT)
    bench.plan_event(bench.cycle + 1, group)
    await bench.run(2)
    bench.spec = {"group": group, "id": 5, "entry": 9, "price": 77, "qty": 3, "arrival": bench.cycle}
    start = len(bench.grants)
    for _ in range(GROUPS * SLOT * 2):
        await bench.step()
        if any(g == group for _, g, _ in bench.grants[start:]):
            break
    plain = [cycle for cycle, g, _ in bench.grants[start:] if g == group]
    assert plain, f"group {group} not granted for its pending work"
    await bench.run(DESC_DELAY + 1)
    first_desc = [desc for cycle, desc in bench.descs if cycle == plain[0] + DESC_DELAY]
    assert first_desc and first_desc[0]["spec"] == 0, "launch with work pending carried the overlay"

    # Equal weights at 16 groups: D = min(W - w, ceil(2W / w) - 2) = 15
    bound = SLOT * (min(GROUPS - 1, 2 * GROUPS - 2) + 3)
    await bench.run(plain[0] + 3 * bound - bench.cycle)
    again = [cycle for cycle, g, _ in bench.grants if g == group and cycle > plain[0]]
    assert not again, f"group {group} granted again in {again[:1]} for a speculation its plain launch took"

    # The tail commits
    bench.spec = None
    commit = bench.cycle + 1
    bench.plan_event(commit, group)
    await bench.run(bound + DESC_DELAY + 2)
    again = [cycle for cycle, g, _ in bench.grants if g == group and cycle > plain[0]]
    assert again and again[0] - (commit + 1) <= bound, \
        f"commit of group {group} in {commit}, next grant {again[:1]}, bound {bound} cycles"
    desc = [d for cycle, d in bench.descs if cycle == again[0] + DESC_DELAY]
    assert desc and desc[0]["spec"] == 0


@cocotb.test()
async def test_speculation_closed_before_snapshot(dut):
    """A speculation that closes during the load leaves the launch unmarked."""
    bench = SchedBench(dut)
    await bench.start()
    await bench.run(5)
    bench.spec = {"group": 6, "id": 1, "entry": 0, "price": 5, "qty": 5, "arrival": bench.cycle}
    await bench.run(3)
    bench.spec = None
    await bench.run(20)
    assert len(bench.grants) == 1 and len(bench.descs) == 1
    assert bench.descs[0][1]["spec"] == 0


@cocotb.test()
async def test_write_and_repend_arrivals(dut):
    """A configuration write stamps its own cycle, a re-pend keeps the arrival it carries."""
    bench = SchedBench(dut)
    await bench.start()
    await bench.run(5)
    write_cycle = bench.cycle + 1
    bench.planned_writes[write_cycle] = 12
    await bench.run(20)
    assert [g for _, g, _ in bench.grants] == [12]
    assert bench.grants[0][0] == write_cycle + 2
    assert bench.descs[0][1]["arrival"] == write_cycle & TIME_MASK

    # A re-pend and a younger event in one cycle: the re-pend's arrival wins
    repend_cycle = bench.cycle + 1
    bench.planned_repends[repend_cycle] = (7, repend_cycle - 40)
    bench.plan_event(repend_cycle, 7, arrival=repend_cycle - 3)
    await bench.run(20)
    assert [g for _, g, _ in bench.grants] == [12, 7]
    assert bench.descs[1][1]["arrival"] == (repend_cycle - 40) & TIME_MASK


@cocotb.test()
async def test_weight_change_back_to_round_robin(dut):
    """Weights change from a mix back to all ones: grants return to plain round robin."""
    bench = SchedBench(dut, [8, 2] + [1] * 14)
    await bench.start()
    bench.saturate()
    await bench.run(300 * SLOT)
    mixed = [g for _, g, _ in bench.grants[-64:]]
    assert mixed.count(0) > 12, "weights never took effect"
    bench.weights = [1] * GROUPS
    # Each group picks up its new weight at its next launch, then the calendar is rebuilt
    await bench.run(200 * SLOT)
    start = len(bench.grants)
    await bench.run(160 * SLOT)
    check_slot_spacing(bench, start)
    groups = [g for _, g, _ in bench.grants[start:]]
    for first in range(len(groups) - GROUPS + 1):
        window = groups[first:first + GROUPS]
        assert sorted(window) == list(range(GROUPS)), f"grants {first}..: {window}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under saturation clears every request, and work in the first cycle after reset is served."""
    bench = SchedBench(dut, [8, 2] + [1] * 14)
    await bench.start()
    bench.saturate()
    await bench.run(150 * SLOT + 3)
    bench.repend_policy = None
    bench.planned_events.clear()
    bench.spec = {"group": 4, "id": 2, "entry": 1, "price": 1, "qty": 1, "arrival": 0}
    await bench.run(2)
    dut.rst.value = 1
    bench.spec = None
    await bench.run(3)
    dut.rst.value = 0
    before = len(bench.grants)
    await bench.run(60)
    assert len(bench.grants) == before, "grant after reset without any request"
    assert int(dut.desc_valid.value) == 0

    # An event in the first cycle after reset ends, with csr back at its reset weights
    bench.weights = [1] * GROUPS
    dut.rst.value = 1
    await bench.run(2)
    reset_end = bench.cycle + 1
    bench.release_at = reset_end
    bench.plan_event(reset_end, 9)
    before = len(bench.grants)
    await bench.run(30)
    grants = bench.grants[before:]
    assert [g for _, g, _ in grants] == [9], grants
    assert grants[0][2] == 0, "first grant after reset must load image half 0"
    dut._log.info("first grant %d cycles after reset ended", grants[0][0] - reset_end)
    assert grants[0][0] - reset_end <= 3

    # Saturated grants are plain round robin again
    bench.saturate()
    await bench.run(100 * SLOT)
    groups = [g for _, g, _ in bench.grants[before + 1:]][8:]
    for first in range(len(groups) - GROUPS + 1):
        window = groups[first:first + GROUPS]
        assert sorted(window) == list(range(GROUPS)), f"grants {first}..: {window}"


class RequestModel:
    """Pending bits, speculation and hold rules, stepped one cycle at a time.

    Checks each grant against the requests of the cycle before it, that no
    slot is left empty while a group is grantable, and the descriptor's
    speculation flag.
    """

    def __init__(self):
        self.pending = [False] * GROUPS
        self.taken = None
        self.held = None
        self.grants = {}
        self.spec_only = {}
        self.last_grant = -100
        self.last_group = None
        self.previous = None
        self.snapshot_spec = {}
        self.checked_grants = 0
        self.checked_idle = 0

    def observe(self, now, grant, desc_spec):
        """Outputs of cycle now against the model state of cycle now - 1."""
        previous = self.previous
        if previous is not None:
            if grant is not None:
                assert previous["slot_free"], f"grant at {now} inside a slot"
                assert previous["grantable"][grant], \
                    f"grant of group {grant} at {now} that was not grantable: {previous}"
                self.checked_grants += 1
            elif previous["slot_free"] and any(previous["grantable"]) and now > 6:
                raise AssertionError(f"slot left empty at {now} with {previous['grantable']}")
            else:
                self.checked_idle += 1
        if desc_spec is not None:
            expected = self.snapshot_spec.pop(now - 1, False)
            assert desc_spec == expected, f"desc_spec {desc_spec} at {now}, model {expected}"

        # Registered speculation state for this cycle
        if previous is not None:
            spec = previous["spec"]
            if grant is not None and previous["spec_request"][grant]:
                self.taken = spec["id"]
                self.spec_only[now] = not self.pending[grant]
            elif spec is None or spec["id"] != self.taken:
                self.taken = None
            if previous["snapshot_spec"] is not None:
                self.held = previous["snapshot_spec"]
            elif self.held is not None and (spec is None or spec["id"] != self.held[1]):
                self.held = None
        if grant is not None:
            self.grants[now] = (grant, previous["spec"]["id"] if previous and previous["spec"] else None)
            self.last_grant = now
            self.last_group = grant

    def drive(self, now, sets, spec):
        """Inputs of cycle now: update the state the next decision sees."""
        snapshot = None
        launch = self.grants.pop(now - SNAPSHOT_DELAY, None)
        if launch is not None:
            snapshot = launch[0]
        spec_request = [False] * GROUPS
        if spec is not None and spec["id"] != self.taken:
            spec_request[spec["group"]] = True
        requesting = [(self.pending[g] and g != snapshot) or spec_request[g] for g in range(GROUPS)]

        snapshot_spec = None
        if snapshot is not None and self.spec_only.pop(now - SNAPSHOT_DELAY, False):
            if spec is not None and spec["id"] == launch[1]:
                snapshot_spec = (snapshot, spec["id"])
                self.snapshot_spec[now] = True
        held = set()
        if self.held is not None:
            held.add(self.held[0])
        if snapshot_spec is not None:
            held.add(snapshot)
        loading = self.last_group if now - self.last_grant == SLOT - 1 else None
        grantable = [requesting[g] and g not in held and g != loading for g in range(GROUPS)]
        self.previous = {
            "slot_free": now - self.last_grant >= SLOT - 1,
            "grantable": grantable,
            "spec_request": spec_request,
            "spec": spec,
            "snapshot_spec": snapshot_spec,
        }
        for g in range(GROUPS):
            self.pending[g] = (g in sets) or (self.pending[g] and g != snapshot)


@cocotb.test()
async def test_random_traffic_against_model(dut):
    """Random events, writes, re-pends, speculations and weights, checked cycle by cycle."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    bench = SchedBench(dut, [rng.randint(1, 8) for _ in range(GROUPS)])
    await bench.start()
    model = RequestModel()
    next_id = 0
    opened = 0
    spec_close = 0
    for cycle in range(1, 9001):
        # Stimulus for this cycle
        draining = cycle > 8000
        # Commits keep ten groups busy, and the quiet ones mostly see speculations
        if not draining and rng.random() < 0.2:
            bench.plan_event(cycle, rng.randrange(10))
        if not draining and rng.random() < 0.04:
            bench.planned_writes[cycle] = rng.randrange(GROUPS)
        if not draining and rng.random() < 0.04:
            bench.planned_repends[cycle] = (rng.randrange(GROUPS), cycle - rng.randint(0, 50))
        # A new speculation may open in the cycle the last one resolves
        back_to_back = False
        if bench.spec is not None and cycle >= spec_close:
            bench.spec = None
            back_to_back = rng.random() < 0.3
        if bench.spec is None and not draining and (back_to_back or rng.random() < 0.08):
            bench.spec = {"group": rng.randrange(GROUPS), "id": next_id, "entry": rng.randrange(42),
                          "price": rng.getrandbits(32), "qty": rng.getrandbits(24), "arrival": cycle}
            next_id = (next_id + 1) % 16
            opened += 1
            spec_close = cycle + rng.randint(1, 30)
        if not draining and rng.random() < 0.002:
            bench.weights = [rng.randint(1, 8) for _ in range(GROUPS)]

        before = len(bench.grants)
        descs = len(bench.descs)
        await bench.step()
        assert bench.cycle == cycle
        grant = bench.grants[before][1] if len(bench.grants) > before else None
        desc_spec = bench.descs[descs][1]["spec"] if len(bench.descs) > descs else None
        model.observe(cycle, grant, desc_spec)

        model.drive(cycle, bench.driven, dict(bench.spec) if bench.spec else None)

    assert not any(model.pending), f"work never launched: {model.pending}"
    assert model.checked_grants > 1000
    carried = sum(desc["spec"] for _, desc in bench.descs)
    assert carried > 10, "too few launches carried a speculation"
    dut._log.info("model: %d grants and %d idle cycles checked, %d speculations, %d carried by a launch",
                  model.checked_grants, model.checked_idle, opened, carried)
