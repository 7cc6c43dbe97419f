# Directed cases of the scheduler's service bound at four groups

import bisect
import itertools

import cocotb

from model.engine import LIVE
from tb import beats
from tb.helpers import bound_within, Feed, check_status, finish, full_book, new_rng, setup, write_cfg

GROUPS = 4
SLOT = 6

# Grant to snapshot
LOAD_CYCLES = 7

# A tail or register write accepted this many cycles or more after a grant
# is not in that launch's snapshot
LATE_TAIL = 5

# A held group is released this many cycles after its tail
HOLD_AFTER_TAIL = 2

# A dropped launch's group requests again from this cycle
# after its grant
RESTART_AFTER_GRANT = 17

# Saturated traffic after the weight writes. It covers the calendar rebuild
# and many rounds of the old calendar, so every wait measured afterwards is
# within the new one.
WARMUP_CYCLES = 400

OWED_WEIGHTS = [1, 2, 2, 2]
EQUAL_WEIGHTS = [1] * GROUPS
SWEEP_CYCLES = 15000
MIN_SWEEP_WAITS = 150

OPEN_TAIL_DELAY = 300
WRITE_OFFSETS = range(-1, 5)


def drift(rng, quote):
    instr, side, price, qty = quote
    return instr, side, price + rng.randint(-3, 3), max(1, qty + rng.randint(-50, 50))


class Requests:
    """Marks every framed packet with whether its head opened a speculation
    and with the cycle of the beat that ended it. Registered after the model,
    so the state it keeps is the group's state when the next head arrives."""

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.state = [model.state(group) for group in range(env.groups)]
        self.after_open = False
        env.on_packet(self.note)

    def note(self, packet):
        routed = packet.group < self.env.groups
        if packet.lone:
            packet.opened = False
            packet.end_cycle = packet.tail_cycle
            self.after_open = False
            return
        packet.opened = (routed and self.state[packet.group] == LIVE and not packet.snapshot
                         and packet.instr < beats.INSTRUMENTS and not self.after_open)
        if packet.tail_cycle < 0:
            # Ended by the head just accepted, which opens nothing
            packet.end_cycle = self.env.head_cycles[-1]
            self.after_open = packet.opened
        else:
            packet.end_cycle = packet.tail_cycle
            self.after_open = False
        if routed:
            self.state[packet.group] = self.model.state(packet.group)


class Bench:
    """Bench, model and scoreboard with every group LIVE, plus the writes
    whose acceptance cycles the wait measurement needs."""

    def __init__(self, env, model, board, rng):
        self.env = env
        self.model = model
        self.board = board
        self.rng = rng
        self.feed = Feed(env, groups=GROUPS, first=1)
        self.requests = Requests(env, model)
        self.books = {group: full_book(rng) for group in range(GROUPS)}
        self.writes = {group: [] for group in range(GROUPS)}

    def next_update(self, group):
        book = self.books[group]
        index = self.rng.randrange(len(book))
        book[index] = drift(self.rng, book[index])
        seq = self.feed.next[group]
        self.feed.next[group] = (seq + 1) & beats.MASK32
        return book[index], seq

    def push(self, group, head_delay=0, tail_delay=0):
        """Queue one in-sequence update without waiting, also from a launch
        callback. Pushed in the callback of a grant in cycle G, the head is
        accepted in G + 1 + head_delay if nothing is queued ahead of it."""
        (instr, side, price, qty), seq = self.next_update(group)
        self.env.push_update(group, instr, side, price, qty, seq, head_delay=head_delay,
                             tail_delay=tail_delay)

    async def quiet(self, cycles=150):
        await self.env.drain()
        await self.env.wait_quiet(cycles)

    async def write_same(self, group, offset=beats.BID_MASK, at=None):
        """A mask write with the value in force, which changes nothing but
        is an event of the group. Returns the acceptance cycle."""
        name = "bid_mask" if offset == beats.BID_MASK else "ask_mask"
        value = self.model.cfg(group)[name]
        bresp, _, _, cycles = await self.env.csr_raw(write=(beats.group_reg(group, offset), value), at=at)
        assert bresp == beats.RESP_OKAY, f"mask write of group {group}: resp {bresp}"
        self.writes[group].append(cycles["aw"])
        return cycles["aw"]


async def live_bench(dut, seed, weights):
    env, model, board = await setup(dut, seed=seed)
    assert env.groups == GROUPS, f"the cases are written for {GROUPS} groups, the design has {env.groups}"
    bench = Bench(env, model, board, new_rng(seed))
    for group, weight in enumerate(weights):
        if weight != model.cfg(group)["weight"]:
            responses = await write_cfg(env, model, board, group, weight=weight)
            assert responses == [beats.RESP_OKAY], f"CFG write of group {group}: {responses}"
    for group in range(GROUPS):
        await bench.feed.snapshot(group, bench.books[group])
    await bench.quiet(200)
    for group in range(GROUPS):
        board.close_window(group)
        state = await env.group_reg(group, beats.STATE)
        assert state == beats.STATE_LIVE, f"group {group} in state {state} after its snapshot"
        cfg = await env.group_reg(group, beats.CFG)
        assert cfg == beats.cfg_word(weight=weights[group]), f"group {group} CFG reads {cfg:#x}"
    return bench


# The ports show grants, beats and register writes, but not snapshots,
# holds or drops. Where they cannot tell, we take these readings:
#  * an update whose head opened a speculation requests from its head until
#    its packet ends, and a commit, gap or register write requests from the
#    cycle it is accepted until a snapshot reflects it;
#  * a snapshot reflects what was accepted up to four cycles after its grant;
#  * a grant carries speculation when an update in flight opened one, no
#    event was waiting in the grant's cycle, and its packet ends five or more
#    cycles after the grant. Such a launch is dropped when its update is;
#  * a grant answers a request seen in either of the two cycles before it,
#    because a head reaches the trace port two cycles after it is accepted.
class GroupWaits:
    """One group's waits between two cycles."""

    def __init__(self, group, packets, writes, grants, begin, end):
        self.group = group
        self.grants = grants
        self.begin = begin
        self.end = end
        self.flights = [p for p in packets if p.group == group and getattr(p, "opened", False)]
        self.events = sorted([p.tail_cycle for p in packets
                              if p.group == group and p.outcome in ("commit", "gap") and p.tail_cycle >= 0]
                             + [cycle for cycle in writes])
        self.spans = [(p.head_cycle, p.end_cycle) for p in self.flights]
        self.busy = []
        self.holds = []
        self.dropped = []
        self.waits = []
        self.broken = []
        self.unrequested = []
        self.held_grants = []
        self.close_grants = []
        self.open_wait = None
        self.reflect()
        self.measure()

    def reflect(self):
        pending = []
        arrivals = list(self.events)
        for grant in self.grants:
            self.busy.append((grant, grant + LOAD_CYCLES))
            while arrivals and arrivals[0] <= grant + LATE_TAIL - 1:
                pending.append(arrivals.pop(0))
            event_waiting = any(start <= grant for start in pending)
            carried = None
            if not event_waiting:
                for packet in self.flights:
                    if packet.head_cycle < grant < packet.end_cycle and packet.end_cycle >= grant + LATE_TAIL:
                        carried = packet
            if carried is not None:
                self.holds.append((grant, carried.end_cycle + HOLD_AFTER_TAIL))
                self.busy.append(self.holds[-1])
            for start in pending:
                self.spans.append((start, grant))

            # A dropped launch requests again, with or without events
            if carried is not None and carried.outcome != "commit":
                self.dropped.append((grant, carried.end_cycle, len(pending)))
                arrivals = sorted(arrivals + [grant + RESTART_AFTER_GRANT])
            pending = []
        for start in arrivals:
            self.spans.append((start, self.end + 1))

    def measure(self):
        begin, end = self.begin, self.end
        size = end - begin + 2
        requesting = [0] * size
        busy = [0] * size

        def mark(marks, first, stop):
            first = max(first, begin)
            stop = min(stop, end + 1)
            if first < stop:
                marks[first - begin] += 1
                marks[stop - begin] -= 1

        for first, stop in self.spans:
            mark(requesting, first, stop)
        for first, stop in self.busy:
            mark(busy, first, stop)
        for grant, release in self.holds:
            self.held_grants += [other for other in self.grants if grant < other < release]
        for before, after in zip(self.grants, self.grants[1:]):
            if after - before < LOAD_CYCLES:
                self.close_grants.append(after)

        granted = set(self.grants)
        start = None
        level_request = level_busy = 0
        history = [0, 0]
        for cycle in range(begin, end + 1):
            level_request += requesting[cycle - begin]
            level_busy += busy[cycle - begin]
            if cycle in granted:
                if start is not None:
                    self.waits.append((start, cycle))
                    start = None
                elif any(history):
                    self.waits.append((cycle, cycle))
                else:
                    self.unrequested.append(cycle)
            waiting = level_request > 0 and level_busy == 0
            if waiting and start is None:
                start = cycle
            elif not waiting and start is not None:
                self.broken.append((start, cycle))
                start = None
            history = [history[1], int(level_request > 0)]
        self.open_wait = start


def other_grants(launch_cycles, start, stop):
    return bisect.bisect_left(launch_cycles, stop) - bisect.bisect_left(launch_cycles, start)


def check_waits(env, begin, end, weights, skip=(), packets_from=0, writes=None):
    """Rebuilds every group's waits in [begin, end] and checks them against
    the bound. Returns (failures, rows) with one row per group."""
    launches = [(cycle, group) for cycle, group in env.launches if begin <= cycle <= end]
    launch_cycles = [cycle for cycle, _ in launches]
    packets = env.packets[packets_from:]
    failures = []
    rows = []
    for group in range(GROUPS):
        if group in skip:
            continue
        limit = bound_within(weights, group)
        trace = GroupWaits(group, packets, (writes or {}).get(group, []),
                           [cycle for cycle, g in launches if g == group], begin, end)
        row = dict(group=group, bound=limit, waits=0, worst_grants=0, worst_cycles=0, held=len(trace.holds),
                   dropped=len(trace.dropped), grants=len(trace.grants), trace=trace)
        for start, grant in trace.waits:
            others = other_grants(launch_cycles, start, grant)
            cycles = grant - start
            row["waits"] += 1
            row["worst_grants"] = max(row["worst_grants"], others)
            row["worst_cycles"] = max(row["worst_cycles"], cycles)
            if others > limit[0] or cycles > limit[1]:
                failures.append(f"group {group}: wait from cycle {start} to its grant in {grant}, {others} other "
                                f"grants and {cycles} cycles, bound {limit[0]} and {limit[1]}")

        # A request that ends without a grant, because its packet was
        # dropped, must still have kept the bound while it lasted
        for start, stop in trace.broken:
            others = other_grants(launch_cycles, start, stop)
            if others > limit[0] or stop - start > limit[1]:
                failures.append(f"group {group}: waited from cycle {start} to {stop} without a grant, {others} "
                                f"other grants, bound {limit[0]} and {limit[1]}")
        if trace.open_wait is not None:
            failures.append(f"group {group}: waiting since cycle {trace.open_wait} and not granted by {end}")
        for cycle in trace.unrequested:
            text = f"group {group}: granted in cycle {cycle} without a request"
            earlier = [drop for drop in trace.dropped if drop[0] < cycle]
            if earlier:
                grant, ended, reflected = earlier[-1]
                text += (f", after its launch granted in {grant} was dropped (packet ended in {ended}, "
                         f"{reflected} events reflected)")
            failures.append(text)
        for cycle in trace.held_grants:
            failures.append(f"group {group}: granted in cycle {cycle} while held")
        for cycle in trace.close_grants:
            failures.append(f"group {group}: granted in cycle {cycle} while loading")
        rows.append(row)
    return failures, rows


def show_rows(env, title, rows):
    env.log.info("%s", title)
    for row in rows:
        env.log.info("  group %d: %d waits, worst %d other grants and %d cycles (bound %d and %d), %d grants, "
                     "%d held, %d dropped", row["group"], row["waits"], row["worst_grants"], row["worst_cycles"],
                     row["bound"][0], row["bound"][1], row["grants"], row["held"], row["dropped"])


async def saturate(bench, cycles):
    """Every group requesting, so the walk runs whole rounds."""
    env = bench.env
    stop = env.cycle + cycles
    group = 0
    while env.cycle < stop:
        while env.queued() > 2:
            await env.edge()
        bench.push(group)
        group = (group + 1) % GROUPS
        await env.edge()


# Owed slots

class OwedPattern:
    """Makes each of the given groups owed in turn and then starts group 0's
    wait with the walk just past group 0's position.

    Group 0 is granted, then the next group alone, whose grant lands on its
    first position after group 0's. An update during that group's load
    keeps it requesting while the next slot's walk runs from there round to
    group 0, past the group's second position. That makes it owed, and the
    next grant, made while it is idle, clears the debt. The last group's
    debt stands, because no grant follows until group 0 waits again."""

    def __init__(self, bench, order, rounds=12):
        self.bench = bench
        self.order = list(order)
        self.rounds = rounds
        self.expected = [0]
        for group in self.order:
            self.expected += [group, 0]
        self.steps = len(self.expected)
        self.grants = []
        self.write = None

    def on_grant(self, cycle, group):
        bench = self.bench
        if len(self.grants) >= self.steps:
            return
        self.grants.append((cycle, group))
        index = len(self.grants) - 1
        if group != self.expected[index]:
            return
        if index == self.steps - 1:
            # Nothing can be granted in the next slot, so the last debt
            # stands. Group 0's write and the first head land in G + 5, too
            # late for that slot, and group 0 waits from G + 7, so every
            # debt still kept would be served inside its wait.
            self.write = cocotb.start_soon(bench.write_same(0, at=cycle + LATE_TAIL))
            bench.push(self.order[0], head_delay=4)
            for turn in range(1, 3 * self.rounds):
                bench.push(self.order[turn % 3])
        elif group == 0:
            bench.push(self.expected[index + 1])
        else:
            bench.push(group)
            bench.push(0)


async def owed_pattern(bench, order):
    env = bench.env
    await bench.quiet(100)

    # Two grants of group 0 from idle. The first may serve a debt left by
    # earlier traffic, so only the second surely moves the walk past group
    # 0's position.
    first = len(env.launches)
    bench.push(0)
    await env.wait_for(lambda: len(env.launches) > first, limit=200, what="grant of group 0")
    assert env.launches[-1][1] == 0, f"idle engine granted group {env.launches[-1][1]} for group 0"
    await bench.quiet(40)
    pattern = OwedPattern(bench, order)
    env.on_launch(pattern.on_grant)
    bench.push(0)
    await env.wait_for(lambda: len(pattern.grants) >= pattern.steps, limit=400, what="owed pattern grants")
    await bench.quiet(150)
    env.off_launch(pattern.on_grant)
    written = await pattern.write if pattern.write is not None else None

    cycles = [cycle for cycle, _ in pattern.grants]
    groups = [group for _, group in pattern.grants]
    spacing = [after - before for before, after in zip(cycles, cycles[1:])]
    problems = []
    if groups != pattern.expected:
        problems.append(f"grant order {groups}, the pattern needs {pattern.expected}")
    elif any(gap != SLOT for gap in spacing):
        problems.append(f"grants {pattern.grants} are not one slot apart")

    # Group 0's wait that the pattern set up
    last_grant = cycles[-1]
    if written != last_grant + LATE_TAIL:
        problems.append(f"group 0's write accepted in {written}, wanted in {last_grant + LATE_TAIL}")
    zero = [cycle for cycle, group in env.launches if group == 0 and cycle > last_grant]
    wait = None
    if not zero:
        problems.append(f"group 0 not granted after cycle {last_grant}")
    else:
        launch_cycles = [cycle for cycle, _ in env.launches]
        start = last_grant + LOAD_CYCLES
        between = [(cycle, group) for cycle, group in env.launches if start <= cycle < zero[0]]
        wait = (start, zero[0], other_grants(launch_cycles, start, zero[0]), between)
    return pattern, wait, problems


@cocotb.test()
async def test_owed_slots_do_not_pile_up(dut):
    limit = bound_within(OWED_WEIGHTS, 0)
    assert limit == (8, 54), f"group 0's bound at weights {OWED_WEIGHTS}: {limit}"
    bench = await live_bench(dut, seed=71, weights=OWED_WEIGHTS)
    env = bench.env

    # The new calendar is in force after a few rounds under load
    await saturate(bench, WARMUP_CYCLES)
    await bench.quiet(150)

    begin = env.cycle
    first_packet = len(env.packets)
    failures = []
    patterns = []
    for order in itertools.permutations([1, 2, 3]):
        pattern, wait, problems = await owed_pattern(bench, order)
        failures += [f"order {order}: {text}" for text in problems]
        if wait is not None:
            start, grant, others, between = wait
            patterns.append((order, start, grant, others))
            env.log.info("order %s: grants %s, then %s, group 0 granted in %d, %d other grants and %d cycles "
                         "from %d", order, pattern.grants, between, grant, others, grant - start, start)
            if others > limit[0] or grant - start > limit[1]:
                failures.append(f"order {order}: group 0 waited from {start} to {grant}, {others} other grants, "
                                f"bound {limit[0]} and {limit[1]}")
    pattern_end = env.cycle

    # Random traffic that often follows a grant with an update of the
    # granted group, so debts keep arising
    rng = bench.rng
    recent = []

    def note(cycle, group):
        recent.append(group)

    env.on_launch(note)
    stop = env.cycle + SWEEP_CYCLES
    while env.cycle < stop:
        for _ in range(rng.choice([1, 2])):
            while env.queued() > 2:
                await env.edge()
            group = recent[-1] if recent and rng.random() < 0.4 else rng.randrange(GROUPS)
            bench.push(group, tail_delay=rng.choice([0, 0, 0, 0, 0, 0, 1, 3, 6, 10]))
        await env.cycles(SLOT)
    env.off_launch(note)
    await bench.quiet(300)
    end = env.cycle

    found, rows = check_waits(env, begin, end, OWED_WEIGHTS, packets_from=first_packet, writes=bench.writes)
    failures += found
    show_rows(env, f"Waits at weights {OWED_WEIGHTS} from cycle {begin} to {end}", rows)
    waits = sum(row["waits"] for row in rows)
    in_patterns = sum(1 for row in rows for start, _ in row["trace"].waits if start < pattern_end)
    sweep_waits = waits - in_patterns
    for row in rows:
        if row["waits"] < MIN_SWEEP_WAITS // 4:
            failures.append(f"group {row['group']}: only {row['waits']} waits measured")
    if len(patterns) != 6:
        failures.append(f"group 0's wait measured in {len(patterns)} of 6 patterns")
    if sweep_waits < MIN_SWEEP_WAITS:
        failures.append(f"only {sweep_waits} waits in the random traffic")
    light = bound_within(OWED_WEIGHTS, 1)
    print(f"FIGURE: owed slots at weights {tuple(OWED_WEIGHTS)}: after the six patterns group 0 saw at most "
          f"{max((p[3] for p in patterns), default=-1)} other grants and "
          f"{max((p[2] - p[1] for p in patterns), default=-1)} cycles (bound {limit[0]} and {limit[1]}); "
          f"random traffic {SWEEP_CYCLES} cycles, {sweep_waits} waits, worst group 0 {rows[0]['worst_grants']} "
          f"grants and {rows[0]['worst_cycles']} cycles, groups 1 to 3 "
          f"{max(r['worst_grants'] for r in rows[1:])} grants and {max(r['worst_cycles'] for r in rows[1:])} "
          f"cycles (bound {light[0]} and {light[1]})")
    for text in failures[:20]:
        env.log.error(text)
    await check_status(env, bench.model, range(GROUPS), "owed slots")
    await finish(env, bench.board)
    assert not failures, f"{len(failures)} service failures, first: {failures[0]}"


# Heads that end a packet

class Writer:
    """Same-value mask writes to some groups, which keep them requesting
    while the update stream is held by an open packet."""

    def __init__(self, bench, groups):
        self.bench = bench
        self.groups = groups
        self.running = True
        self.count = 0

    async def run(self):
        rng = self.bench.rng
        while self.running:
            group = rng.choice(self.groups)
            await self.bench.write_same(group)
            self.count += 1
            await self.bench.env.cycles(rng.randint(0, 8))


async def open_packet(bench, beats_list, gaps, writer_groups):
    """Sends the beats while same-value writes to other groups run, until
    60 cycles after the last beat. Returns the queued beats."""
    env = bench.env
    writer = Writer(bench, writer_groups)
    task = cocotb.start_soon(writer.run())
    queued = await env.send_beats(beats_list, gaps=gaps)
    await env.drain()
    await env.cycles(60)
    writer.running = False
    await task
    assert writer.count > 10, f"only {writer.count} register writes while the packet was open"
    return queued


@cocotb.test()
async def test_head_ending_packet_opens_nothing(dut):
    bench = await live_bench(dut, seed=72, weights=EQUAL_WEIGHTS)
    env = bench.env
    limit = bound_within(EQUAL_WEIGHTS, 0)
    assert limit == (5, 36), f"bound at equal weights: {limit}"
    begin = env.cycle
    first_packet = len(env.packets)
    failures = []
    checked = 0

    # The first group's head opens a speculation, the second group's head
    # ends that packet and opens none, and its tail comes much later
    for first, second, gap in ((1, 2, 0), (3, 0, 0), (0, 3, 10), (2, 1, 25)):
        await bench.quiet(100)
        (instr, side, price, qty), _ = bench.next_update(first)
        bench.feed.next[first] -= 1
        head_first = beats.head(instr, side, price, qty)
        (instr, side, price, qty), seq = bench.next_update(second)
        others = [g for g in range(GROUPS) if g not in (first, second)]
        queued = await open_packet(bench, [(head_first, 0, first), (beats.head(instr, side, price, qty), 0, second),
                                           (beats.tail(seq), 1, second)], [0, gap, OPEN_TAIL_DELAY - 1], others)
        head_cycle, tail_cycle = queued[1].cycle, queued[2].cycle
        packet = env.packets[-1]
        assert packet.group == second and packet.outcome == "commit", f"update of group {second}: {packet.outcome}"
        assert not packet.opened and env.packets[-2].opened, "the bench's reading of the speculation rule"
        early = [cycle for cycle, group in env.launches if group == second and head_cycle <= cycle <= tail_cycle]
        if early:
            failures.append(f"group {second} granted in cycles {early} between its head in {head_cycle} and its "
                            f"tail in {tail_cycle}, after its head ended group {first}'s packet")
        after = [cycle for cycle, group in env.launches if group == second and cycle > tail_cycle]
        if not after or after[0] - tail_cycle > limit[1]:
            failures.append(f"group {second}: commit in cycle {tail_cycle}, next grant {after[:1]}")
        else:
            checked += 1
            ended = [cycle for cycle, group in env.launches if group == first and cycle >= queued[0].cycle]
            env.log.info("group %d's head in %d, next grant %d, group %d's head in %d ended that packet, its tail "
                         "in %d, granted in %d", first, queued[0].cycle, ended[0], second, head_cycle, tail_cycle,
                         after[0])

    # A head with an instrument above 20 opens nothing, and its packet is
    # dropped at the tail
    for group, instr in ((2, 21), (1, 31)):
        await bench.quiet(100)
        granted_before = len(env.launches)
        others = [g for g in range(GROUPS) if g != group]
        queued = await open_packet(bench, [(beats.head(instr, beats.BID, 100000, 7), 0, group),
                                           (beats.tail(bench.feed.next[group]), 1, group)],
                                   [0, OPEN_TAIL_DELAY - 1], others)
        await env.cycles(100)
        head_cycle, tail_cycle = queued[0].cycle, queued[1].cycle
        assert env.packets[-1].outcome == "framing", f"instrument {instr}: {env.packets[-1].outcome}"
        own = [cycle for cycle, g in env.launches[granted_before:] if g == group]
        if own:
            failures.append(f"group {group} granted in cycles {own} for a head with instrument {instr} in "
                            f"{head_cycle} and its tail in {tail_cycle}")
        else:
            checked += 1
    await bench.quiet(200)
    end = env.cycle

    found, rows = check_waits(env, begin, end, EQUAL_WEIGHTS, packets_from=first_packet, writes=bench.writes)
    failures += found
    show_rows(env, f"Waits at equal weights from cycle {begin} to {end}", rows)
    waits = sum(row["waits"] for row in rows)
    if waits < 100:
        failures.append(f"only {waits} waits measured")
    if checked != 6:
        failures.append(f"{checked} of 6 open packets checked")
    print(f"FIGURE: heads that end a packet: {checked} of 6 cases as specified, {waits} waits measured, worst "
          f"{max(r['worst_grants'] for r in rows)} other grants and {max(r['worst_cycles'] for r in rows)} cycles "
          f"(bound {limit[0]} and {limit[1]})")
    for text in failures[:20]:
        env.log.error(text)
    await check_status(env, bench.model, range(GROUPS), "open packets")
    await finish(env, bench.board)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


# Dropped launches

@cocotb.test()
async def test_dropped_launch_requests_again(dut):
    bench = await live_bench(dut, seed=73, weights=EQUAL_WEIGHTS)
    env, model, board = bench.env, bench.model, bench.board
    rng = bench.rng
    limit = bound_within(EQUAL_WEIGHTS, 0)
    group = 1
    others = [g for g in range(GROUPS) if g != group]
    begin = env.cycle
    first_packet = len(env.packets)
    failures = []

    # Grant latency of an idle engine, from a head that opens a speculation
    await bench.quiet(100)
    granted_before = len(env.launches)
    (instr, side, price, qty), seq = bench.next_update(group)
    queued = await env.send_update(group, instr, side, price, qty, seq, tail_delay=20)
    await bench.quiet(60)
    own = [cycle for cycle, g in env.launches[granted_before:] if g == group]
    assert own, "idle group not granted on a head that opens a speculation"
    latency = own[0] - queued[0].cycle
    env.log.info("head in %d, grant in %d", queued[0].cycle, own[0])

    # Outright bids off, then all on again
    done = {}
    masks = [0x1FFFFF & ~0x3F, 0x1FFFFF]
    trial = 0
    while len(done) < len(WRITE_OFFSETS) and trial < 4 * len(WRITE_OFFSETS):
        wanted = [offset for offset in WRITE_OFFSETS if offset not in done]
        offset = wanted[0]
        tail_after = LATE_TAIL + (trial % 3) * 6
        trial += 1
        await bench.quiet(100)
        squashes = await env.group_reg(group, beats.SQUASHES)

        # Head, timed mask write and error tail
        old = model.cfg(group)
        new = dict(old, bid_mask=masks[0] if old["bid_mask"] == masks[1] else masks[1])
        board.reconfig_window(group, [old, new])
        head_at = env.cycle + 12
        grant_at = head_at + latency
        (instr, side, price, qty), seq = bench.next_update(group)
        bench.feed.next[group] = seq
        granted_before = len(env.launches)
        write = cocotb.start_soon(env.csr_raw(write=(beats.group_reg(group, beats.BID_MASK), new["bid_mask"]),
                                              at=grant_at + offset))
        queued = await env.send_beats([(beats.head(instr, side, price, qty), 0, group),
                                       (beats.tail(seq, error=True), 1, group)],
                                      gaps=[0, latency + tail_after - 1], at=head_at)
        bresp, _, _, cycles = await write
        assert bresp == beats.RESP_OKAY, f"mask write: resp {bresp}"
        model.configure(group, **new)
        bench.writes[group].append(cycles["aw"])
        await env.drain()
        head_cycle, tail_cycle = queued[0].cycle, queued[1].cycle

        # Other groups load the scheduler once the stream is free
        for _ in range(12):
            bench.push(rng.choice(others), head_delay=rng.randint(0, 2))
        await bench.quiet(100)
        board.close_window(group)
        board.check_final()

        own = [cycle for cycle, g in env.launches[granted_before:] if g == group]
        if not own:
            failures.append(f"offset {offset}: group {group} not granted on its head in {head_cycle}")
            continue
        grant = own[0]
        actual = cycles["aw"] - grant
        dropped = await env.group_reg(group, beats.SQUASHES) - squashes
        text = (f"head {head_cycle}, grant {grant}, write accepted {cycles['aw']} (offset {actual}), error tail "
                f"{tail_cycle}, launches dropped {dropped}, later grants {own[1:3]}")
        env.log.info("%s", text)
        if actual not in WRITE_OFFSETS or tail_cycle < grant + LATE_TAIL or head_cycle >= grant:
            continue
        # A write accepted in the cycle before the grant may count as an event
        # waiting at the grant, and then the launch carries no speculation
        if dropped != 1:
            if actual >= 0:
                failures.append(f"offset {actual}: the launch carrying the speculation was not dropped: {text}")
            done[actual] = (grant, None, None, dropped)
            continue
        restart = max(grant + RESTART_AFTER_GRANT, tail_cycle + HOLD_AFTER_TAIL)
        launch_cycles = [cycle for cycle, _ in env.launches]
        if len(own) < 2:
            failures.append(f"offset {actual}: no grant after the dropped launch: {text}")
            done[actual] = (grant, restart, None, dropped)
            continue
        again = own[1]
        seen = other_grants(launch_cycles, restart, again)
        if again < tail_cycle + HOLD_AFTER_TAIL:
            failures.append(f"offset {actual}: granted again in {again} while held: {text}")
        elif again < restart:
            failures.append(f"offset {actual}: granted again in {again}, before its wait restarts in {restart}: "
                            f"{text}")
        elif again - restart > limit[1] or seen > limit[0]:
            failures.append(f"offset {actual}: wait from {restart} to {again}, {seen} other grants and "
                            f"{again - restart} cycles, bound {limit[0]} and {limit[1]}: {text}")
        done[actual] = (grant, restart, again, dropped)
    await bench.quiet(200)
    end = env.cycle

    # Other groups' waits through it all
    found, rows = check_waits(env, begin, end, EQUAL_WEIGHTS, skip=(group,), packets_from=first_packet,
                              writes=bench.writes)
    failures += found
    show_rows(env, f"Waits of the other groups from cycle {begin} to {end}", rows)
    missing = [offset for offset in WRITE_OFFSETS if offset not in done]
    if missing:
        failures.append(f"write offsets {missing} not reached in {trial} trials")
    regrants = [(offset, value[2] - value[1]) for offset, value in sorted(done.items()) if value[2] is not None]
    waits = sum(row["waits"] for row in rows)
    if waits < 30:
        failures.append(f"only {waits} waits of the other groups measured")
    print(f"FIGURE: dropped launches: offsets and restart-to-grant cycles {regrants} (bound {limit[1]}), "
          f"{waits} waits of the other groups, worst {max(r['worst_cycles'] for r in rows)} cycles")
    for text in failures[:20]:
        env.log.error(text)
    await check_status(env, model, range(GROUPS), "dropped launches")
    await finish(env, board)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
