# Weighted scheduling under random traffic, weight rewrites and late tails

import bisect
import math
import random
import time

import cocotb

from model.engine import LIVE
from tb import beats
from tb.helpers import (Feed, check_status, fair_prices, finish, full_book, passed_switch,
                        passed_within, setup)

SLOT = 6
LOADING = 7
GROUPS = 16
WINDOW = 256
SHARE_TOLERANCE = 2

TRAFFIC_CYCLES = 11000
SATURATED_GRANTS = 700
REWRITE_SPACING = 1500

BAD_TAILS = ("error", "duplicate", "tdest")


class Calendars:
    """Every calendar the grants can follow, from the weight each launch
    picked up, and from when each can no longer be in force."""

    def __init__(self, grants, writes, groups):
        self.grant_cycles = [cycle for cycle, _ in grants]
        written = {group: [] for group in range(groups)}
        for accepted, group, weight in sorted(writes):
            written[group].append((accepted, weight))

        # A launch takes the weight of the last write accepted at least two
        # cycles before its snapshot (grant + 6).
        weights = [1] * groups
        self.versions = [(-1, tuple(weights))]
        for cycle, group in grants:
            taken = weights[group]
            for accepted, weight in written[group]:
                if accepted <= cycle + 4:
                    taken = weight
            if taken != weights[group]:
                weights[group] = taken
                self.versions.append((cycle, tuple(weights)))

        # Latest switch to each calendar. The rebuild may queue behind the
        # one before it, and the switch waits for a round boundary. We allow
        # one round of the largest calendar that may still be in force, the
        # two owed grants and one slot at either end.
        self.switched = [-1]
        rebuilt = -1
        for index in range(1, len(self.versions)):
            adopted, _ = self.versions[index]
            base = self.settled_index(adopted, upto=index)
            largest = max(sum(self.versions[k][1]) for k in range(base, index + 1))
            rebuilt = max(adopted + SLOT, rebuilt) + 3 * largest + 3
            first = bisect.bisect_left(self.grant_cycles, rebuilt)
            last = first + largest + 4
            if last < len(self.grant_cycles):
                self.switched.append(self.grant_cycles[last])
            else:
                self.switched.append(math.inf)

    def settled_index(self, cycle, upto=None):
        """Newest calendar surely in force by the cycle."""
        upto = len(self.versions) if upto is None else upto
        settled = 0
        for index in range(1, upto):
            if self.switched[index] <= cycle:
                settled = max(settled, index)
        return settled

    def candidates(self, first, last):
        """Calendars that may be in force at some cycle of [first, last]."""
        base = self.settled_index(first)
        return [index for index in range(base, len(self.versions))
                if self.versions[index][0] <= last]

    def bound(self, group, first, last):
        """D for a wait of the group over [first, last], and whether the
        calendar may switch in it. Where the switch time cannot be seen from
        the ports we take the largest D of every calendar that may be in force
        and every switch between two of them."""
        indices = self.candidates(first, last)
        weights = [self.versions[k][1] for k in indices]
        bound = max(passed_within(version, group) for version in weights)
        for a in range(len(weights)):
            for b in range(a + 1, len(weights)):
                bound = max(bound, passed_switch(weights[a], weights[b], group))
        return bound, len(indices) > 1

    def fixed(self, first, last):
        """The one calendar in force over [first, last], or None."""
        indices = self.candidates(first, last)
        return self.versions[indices[0]][1] if len(indices) == 1 else None


class GroupTrace:
    """What the ports show of one group: events, open speculations, grants."""

    def __init__(self):
        self.events = []
        self.flights = []
        self.grants = []


def collect(grants, packets, writes, groups):
    traces = [GroupTrace() for _ in range(groups)]
    for packet, live_at_head in packets:
        trace = traces[packet.group]
        if packet.outcome in ("commit", "gap"):
            trace.events.append(packet.tail_cycle)
        # A head without the snapshot flag on a LIVE group makes it request
        # until its tail is accepted.
        if live_at_head and not packet.snapshot and packet.head_cycle >= 0:
            trace.flights.append((packet.head_cycle, packet.tail_cycle))
    for accepted, group, _ in writes:
        traces[group].events.append(accepted)
    for trace in traces:
        trace.events.sort()
    for cycle, group in grants:
        traces[group].grants.append(cycle)
    return traces


def group_activity(trace, end):
    """Per-cycle requesting and blocked (loading or held) flags, the rule
    breaks seen on the way and a few counts.

    Events: a tail or configuration write accepted in cycle a makes the group
    request from a + 1 until the snapshot that reflects it, the first one
    whose grant G has a <= G + 4 (snapshot in G + 6). We count an event as
    reflected even when that launch is later dropped at the commit gate,
    which the specification does not settle.

    Speculation: the specification leaves open how long before the trace
    port a grant is decided, so an event counts as waiting at a grant only
    when it was accepted a whole slot before it (a <= G - 7). A grant with an
    update in flight (head before G, tail at G + 5 or later) and no such
    event is taken as speculative, which holds the group from G to two cycles
    after the tail and never lengthens a measured wait. The committed tail
    comes after that launch's snapshot, so the group requests again once the
    hold ends, until a later snapshot reflects it.

    The hold itself is checked where the grant is surely speculative, with
    no event accepted by the grant. Whether the group may be granted again
    in the second cycle after the tail is left open, so only a grant by one
    cycle after the tail breaks the hold."""
    requesting = bytearray(end + 2)
    blocked = bytearray(end + 2)
    problems = []
    reflected = [None] * len(trace.events)
    counts = {"speculative": 0, "hold checked": 0}

    for grant in trace.grants:
        waiting = [i for i, a in enumerate(trace.events)
                   if reflected[i] is None and a <= grant - SLOT - 1]
        flight = next((f for f in trace.flights if f[0] < grant and f[1] >= grant + 5), None)
        if flight is not None and not waiting:
            head, tail = flight
            counts["speculative"] += 1
            for cycle in range(grant, min(tail + 3, end + 2)):
                blocked[cycle] = 1

            unreflected = [a for i, a in enumerate(trace.events)
                           if reflected[i] is None and a <= grant]
            if not unreflected:
                counts["hold checked"] += 1
                again = [g for g in trace.grants if grant < g <= tail + 1]
                if again:
                    problems.append(f"granted in cycle {again[0]} while held by the speculative launch "
                                    f"of cycle {grant} (head {head}, tail {tail})")
        for cycle in range(grant, min(grant + LOADING, end + 2)):
            blocked[cycle] = 1
        for i, accepted in enumerate(trace.events):
            if reflected[i] is None and accepted <= grant + 4:
                reflected[i] = grant

    for i, accepted in enumerate(trace.events):
        if reflected[i] is None:
            problems.append(f"event in cycle {accepted} reflected by no launch")
        stop = end if reflected[i] is None else reflected[i] + SLOT - 1
        for cycle in range(accepted + 1, min(stop, end) + 1):
            requesting[cycle] = 1
    for head, tail in trace.flights:
        for cycle in range(head + 1, min(tail, end) + 1):
            requesting[cycle] = 1
    return requesting, blocked, problems, counts


def waits_of(requesting, blocked, start, end):
    """Runs [first, last] of waiting cycles within [start, end]."""
    runs = []
    first = None
    for cycle in range(start, end + 1):
        if requesting[cycle] and not blocked[cycle]:
            if first is None:
                first = cycle
        elif first is not None:
            runs.append((first, cycle - 1))
            first = None
    if first is not None:
        runs.append((first, end))
    return runs


def check_waits(traces, calendars, start, end):
    """Every wait against the service bound. Returns the violations, the
    worst wait per group, the number of waits across a possible switch, the
    speculation counts and the per-cycle activity."""
    grant_cycles = calendars.grant_cycles
    violations = []
    worst = []
    across = 0
    counts = {"speculative": 0, "hold checked": 0}
    activity = []
    for group, trace in enumerate(traces):
        requesting, blocked, problems, group_counts = group_activity(trace, end)
        for name, value in group_counts.items():
            counts[name] += value
        activity.append((requesting, blocked))
        violations += [f"group {group}: {text}" for text in problems]
        granted = set(trace.grants)
        most = {"fixed": (0, 0, 0, 0, None), "switch": (0, 0, 0, 0, None), "waits": 0}
        for first, last in waits_of(requesting, blocked, start, end):
            bound, switch = calendars.bound(group, first, last)
            across += switch
            others = bisect.bisect_right(grant_cycles, last) - bisect.bisect_left(grant_cycles, first)
            length = last + 1 - first
            own = last + 1 if last + 1 in granted else None
            most["waits"] += 1
            kind = "switch" if switch else "fixed"
            # Worst wait is the one closest to its own bound
            closest = most[kind]
            if closest[4] is None or bound + 2 - others < closest[1] - closest[0]:
                most[kind] = (others, bound + 2, length, 6 * (bound + 3), first)
            where = (f"group {group} waits from cycle {first} to {last} "
                     f"({'granted in ' + str(own) if own else 'no grant'}, D {bound}"
                     f"{', calendar may switch' if switch else ''})")
            if others > bound + 2:
                violations.append(f"{where}: {others} grants to other groups, bound {bound + 2}")
            if length > 6 * (bound + 3):
                violations.append(f"{where}: {length} cycles, bound {6 * (bound + 3)}")
        worst.append(most)
    return violations, worst, across, counts, activity


def check_grant_rules(grants):
    """At most one grant every six cycles, and never one group in two
    consecutive slots. Slots lie on no fixed grid in the specification, so
    two grants of one group are in consecutive slots only when they are six
    cycles apart."""
    problems = []
    last_of = {}
    previous = None
    for cycle, group in grants:
        if previous is not None and cycle - previous < SLOT:
            problems.append(f"grants in cycles {previous} and {cycle}")
        if group in last_of and cycle - last_of[group] <= SLOT:
            problems.append(f"group {group} granted in cycles {last_of[group]} and {cycle}")
        last_of[group] = cycle
        previous = cycle
    return problems


def check_share(grants, traces, activity, calendars, first, last, groups):
    """Weighted share over every 256-slot window inside [first, last] in
    which every group requests and one calendar is in force. A group counts
    as requesting for eleven cycles after each of its grants, because its
    re-arming update comes after its snapshot and, with a grant every slot,
    it cannot be granted before the slot after next anyway."""
    recent = []
    for trace in traces:
        marks = bytearray(last + 2)
        for grant in trace.grants:
            for cycle in range(grant, min(grant + 2 * SLOT, last + 1)):
                marks[cycle] = 1
        recent.append(marks)
    covered = first
    for cycle in range(first, last + 1):
        for (requesting, _), marks in zip(activity, recent):
            if not (requesting[cycle] or marks[cycle]):
                covered = cycle + 1
                break

    # Windows start once the last weight change has surely switched in
    if calendars.switched[-1] > covered:
        covered = calendars.switched[-1]
    weights = calendars.fixed(covered, last) if covered <= last else None
    span_grants = [(cycle, group) for cycle, group in grants if covered <= cycle <= last]
    if weights is None or not span_grants:
        return [f"no span with every group requesting and one calendar in force in cycles {first} to {last}"], \
            0, 0.0, None

    # A pause longer than a slot between two grants leaves empty slots
    series = []
    previous = None
    for cycle, group in span_grants:
        if previous is not None:
            series += [None] * ((cycle - previous) // SLOT - 1)
        series.append(group)
        previous = cycle
    origin = span_grants[0][0]
    total = sum(weights)
    problems = []
    worst = 0.0
    windows = 0
    for begin in range(len(series) - WINDOW + 1):
        window = series[begin:begin + WINDOW]
        windows += 1
        for group in range(groups):
            share = WINDOW * weights[group] / total
            error = abs(window.count(group) - share)
            worst = max(worst, error)
            if error > SHARE_TOLERANCE and len(problems) < 10:
                problems.append(f"window from slot {begin} after cycle {origin}: group {group} granted "
                                f"{window.count(group)}, share {share:.2f}")
    empty = series.count(None)
    if empty:
        problems.append(f"{empty} slots without a grant while every group requested")
    return problems, windows, worst, weights


# Stimulus

class Stalls:
    """m_axis ready with stalls of random length."""

    def __init__(self, rng, rate):
        self.rng = rng
        self.rate = rate
        self.left = 0

    def __call__(self, cycle):
        if self.left:
            self.left -= 1
            return 0
        if self.rng.random() < self.rate:
            self.left = self.rng.randint(0, 30)
            return 0
        return 1


class Traffic:

    def __init__(self, env, feed, rng, groups):
        self.env = env
        self.feed = feed
        self.rng = rng
        self.groups = groups
        self.fair = [fair_prices(rng, base=rng.randint(-50000, 150000)) for _ in range(groups)]
        self.heat = [rng.randint(1, 4) for _ in range(groups)]
        self.stale_since = {}
        self.counts = {"updates": 0, "bad tails": 0, "gaps": 0, "snapshots": 0}

    def quote(self, group):
        rng = self.rng
        instr = rng.randrange(beats.INSTRUMENTS)
        side = rng.randrange(2)
        legs = beats.instr_legs(instr)
        fair = self.fair[group]
        mid = fair[legs[0]] if len(legs) == 1 else fair[legs[0]] - fair[legs[1]]
        offset = rng.randint(-1, 4)
        price = mid - offset if side == beats.BID else mid + offset
        qty = 0 if rng.random() < 0.1 else rng.randint(1, 400)
        return instr, side, price, qty

    async def recover(self, group):
        await self.feed.snapshot(group, full_book(self.rng, self.fair[group]))
        self.stale_since.pop(group, None)
        self.counts["snapshots"] += 1

    async def one(self, tail_delay):
        rng = self.rng
        env = self.env
        feed = self.feed
        group = rng.choices(range(self.groups), weights=self.heat)[0]
        instr, side, price, qty = self.quote(group)

        # Recovery snapshot some time after a gap
        for stale, since in list(self.stale_since.items()):
            if env.cycle - since > 600:
                await self.recover(stale)
                return

        draw = rng.random()
        if draw < 0.09:
            kind = rng.choice(BAD_TAILS)
            seq = feed.next[group]
            if kind == "duplicate":
                seq = (seq - rng.randint(1, 3)) & beats.MASK32
            other = (group + rng.randint(1, self.groups - 1)) % self.groups
            await env.send_update(group, instr, side, price, qty, seq, error=kind == "error",
                                  tail_dest=other if kind == "tdest" else None, tail_delay=tail_delay)
            self.counts["bad tails"] += 1
        elif draw < 0.095 and not self.stale_since:
            feed.skip(group, rng.randint(1, 4))
            await feed.update(group, instr, side, price, qty, tail_delay=tail_delay)
            self.stale_since[group] = env.cycle
            self.counts["gaps"] += 1
        else:
            if rng.random() < 0.02:
                self.fair[group][rng.randrange(beats.OUTRIGHTS)] += rng.choice((-1, 1))
            await feed.update(group, instr, side, price, qty, tail_delay=tail_delay)
            self.counts["updates"] += 1


class WeightWriter:
    """CFG writes that change only the weight, each with its accept cycle."""

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.writes = []

    async def write(self, group, weight):
        cfg = self.model.cfg(group)
        word = beats.cfg_word(cfg["count"], cfg["genlim"], weight)
        bresp, _, _, cycles = await self.env.csr_raw(write=(beats.group_reg(group, beats.CFG), word))
        assert bresp == beats.RESP_OKAY, f"CFG write of group {group}: resp {bresp}"
        self.model.configure(group, weight=weight)
        self.writes.append((max(cycles["aw"], cycles["w"]), group, weight))

    async def follow(self, plan):
        for at, group, weight in plan:
            if self.env.cycle < at:
                await self.env.cycles(at - self.env.cycle)
            await self.write(group, weight)


def rewrite_plan(rng, start, weights, heavy):
    """A few weight changes spaced through the traffic phase. With a heavy
    group every change to a light group is undone later, so the share phase
    sees the starting mix again."""
    plan = []
    current = list(weights)
    at = start + rng.randint(300, 900)
    stop = start + TRAFFIC_CYCLES - 2 * REWRITE_SPACING - 800
    light = [group for group, weight in enumerate(weights) if weight == 1]
    while at < stop:
        if heavy:
            group = rng.choice(light)
            weight = rng.randint(2, 8)
            plan.append((at, group, weight))
            at += REWRITE_SPACING + rng.randint(0, 400)
            plan.append((at, group, 1))
        else:
            group = rng.randrange(len(weights))
            weight = rng.choice([w for w in range(1, 9) if w != current[group]])
            current[group] = weight
            plan.append((at, group, weight))
        at += REWRITE_SPACING + rng.randint(0, 400)
    return plan


async def saturate(env, feed, traffic, writer, grants_wanted, rewrites):
    """Every group re-armed right after the snapshot of each of its grants,
    with prompt tails, until the wanted number of grants. Each rewrite
    (grants, group, weight) is written once that many grants have passed."""
    due = []

    def rearm(cycle, group):
        due.append((cycle + SLOT + 1, group))

    env.on_launch(rearm)
    first = len(env.launches)
    start = env.cycle
    pending = sorted(rewrites)
    writes = []
    for group in range(traffic.groups):
        await feed.update(group, *traffic.quote(group))
    while len(env.launches) - first < grants_wanted:
        if pending and len(env.launches) - first >= pending[0][0]:
            _, group, weight = pending.pop(0)
            writes.append(cocotb.start_soon(writer.write(group, weight)))
        ready = sorted(item for item in due if item[0] <= env.cycle + 2)
        if ready and not env.queued():
            due.remove(ready[0])
            group = ready[0][1]
            await feed.update(group, *traffic.quote(group))
        else:
            await env.edge()
    env.off_launch(rearm)
    for write in writes:
        await write
    return start, env.cycle


def saturated_rewrites(rng, weights, heavy):
    """Two weight changes while every group requests. With a heavy group a
    light one takes weight 8 and gives it back."""
    if heavy:
        group = rng.choice([g for g, weight in enumerate(weights) if weight == 1])
        return [(60, group, 8), (180, group, 1)]
    first, second = rng.sample(range(len(weights)), 2)
    return [(60, first, rng.choice([w for w in range(1, 9) if w != weights[first]])),
            (180, second, rng.choice([w for w in range(1, 9) if w != weights[second]]))]


async def run_case(dut, seed, weights, heavy):
    wall = time.time()
    rng = random.Random(seed)
    env, model, board = await setup(dut, seed=seed)
    groups = env.groups
    assert groups == GROUPS, f"this test runs at {GROUPS} groups, the design has {groups}"

    # Group state at the head of every packet
    state = [None] * groups
    packets = []

    def note(packet):
        if packet.group < groups:
            packets.append((packet, state[packet.group] == LIVE))
            state[packet.group] = model.state(packet.group)

    env.on_packet(note)
    env.set_ready(Stalls(random.Random(seed + 1), 0.01))
    feed = Feed(env, groups=groups, first=rng.randrange(1 << 32))
    traffic = Traffic(env, feed, rng, groups)
    writer = WeightWriter(env, model)

    # Weights, then a snapshot of every group
    for group, weight in enumerate(weights):
        await writer.write(group, weight)
    for group in range(groups):
        await traffic.recover(group)
    await env.drain()
    await env.wait_quiet(100)

    # Random traffic with weight rewrites
    start = env.cycle
    plan = rewrite_plan(rng, start, weights, heavy)
    rewrites = cocotb.start_soon(writer.follow(plan))
    burst_until = 0
    upcoming = [at for at, _, _ in plan]
    while env.cycle < start + TRAFFIC_CYCLES:
        if env.cycle >= burst_until and rng.random() < 0.01:
            burst_until = env.cycle + rng.randint(100, 600)

        # A burst around every rewrite, so that long waits cross a switch
        if upcoming and env.cycle >= upcoming[0] - 150:
            upcoming.pop(0)
            burst_until = max(burst_until, env.cycle + rng.randint(500, 900))
        bursting = env.cycle < burst_until
        if bursting and rng.random() < 0.7:
            delay = 0
        else:
            delay = rng.randint(0, 15)
        await traffic.one(delay)
        if not bursting:
            if rng.random() < 0.01:
                await env.cycles(rng.randint(50, 300))
            else:
                await env.cycles(rng.choice((0, 0, 1, 2, 4, 8)))
    await rewrites
    for group in list(traffic.stale_since):
        await traffic.recover(group)
    await env.drain()
    await env.cycles(200)

    # Every group requesting, two weight changes, then the weights fixed
    in_force = [model.cfg(group)["weight"] for group in range(groups)]
    share_start, share_end = await saturate(env, feed, traffic, writer, SATURATED_GRANTS,
                                            saturated_rewrites(rng, in_force, heavy))
    env.set_ready(1.0)
    await env.drain()
    await finish(env, board)
    await check_status(env, model, range(groups), "after the traffic")
    end = env.cycle

    # Service bound for every wait
    grants = list(env.launches)
    calendars = Calendars(grants, writer.writes, groups)
    traces = collect(grants, packets, writer.writes, groups)
    violations, worst, across, counts, activity = check_waits(traces, calendars, 0, end)
    violations += check_grant_rules(grants)

    print(f"FIGURE: weights case seed {seed}, starting weights {weights}, {len(calendars.versions) - 1} "
          f"calendar changes, {len(writer.writes)} weight writes, {len(grants)} grants, "
          f"{traffic.counts}, {across} waits across a possible calendar switch")
    print(f"FIGURE: {counts['speculative']} grants taken as speculative, "
          f"{counts['hold checked']} of them surely so and checked for the hold")
    final = calendars.versions[-1][1]
    for group, most in enumerate(worst):
        line = f"FIGURE: group {group:2d} weight {weights[group]}, at the end {final[group]}: {most['waits']:4d} waits"
        for kind, title in (("fixed", "one calendar"), ("switch", "calendar may switch")):
            others, other_bound, cycles, cycle_bound, at = most[kind]
            if at is None:
                line += f", {title}: none"
            else:
                line += (f", {title}: worst {others} other grants of {other_bound}, "
                         f"{cycles} cycles of {cycle_bound} (wait from {at})")
        print(line)

    share_problems, windows, share_worst, share_weights = check_share(
        grants, traces, activity, calendars, share_start, share_end, groups)
    print(f"FIGURE: weighted share, weights {share_weights}: worst deviation {share_worst:.2f} slots "
          f"over {windows} windows of {WINDOW} slots (target {SHARE_TOLERANCE})")
    if windows < 64 and not share_problems:
        share_problems.append(f"only {windows} share windows could be checked")

    env.log.info("%d cycles, wall time %.0f s", env.cycle, time.time() - wall)
    for text in violations[:20] + share_problems:
        env.log.error(text)
    assert not violations, f"{len(violations)} service bound violations, first: {violations[0]}"
    assert not share_problems, f"weighted share: {share_problems[0]}"
    assert across > 0, "no wait fell where the calendar may switch"


@cocotb.test()
async def test_heavy_group(dut):
    rng = random.Random(61)
    weights = [1] * GROUPS
    weights[rng.randrange(GROUPS)] = 8
    await run_case(dut, 61, weights, heavy=True)


@cocotb.test()
async def test_random_weights(dut):
    rng = random.Random(62)
    weights = [rng.randint(1, 8) for _ in range(GROUPS)]
    await run_case(dut, 62, weights, heavy=False)
