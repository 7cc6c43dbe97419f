# Service bound of the scheduler at weights (8, 1, ..., 1) under saturation

import bisect

import cocotb

from tb import beats
from tb.helpers import ceil_div, bound_within, bound_switch, Feed, finish, full_book, new_rng, setup, write_cfg

WEIGHTS = [8] + [1] * 15
RESET_WEIGHTS = [1] * 16
SLOT = 6
SATURATED_CYCLES = 14000
MAX_TAIL_DELAY = 12

# Grant to snapshot
LOAD_CYCLES = 7

# A tail accepted this many cycles or more after a grant is not in that
# launch's snapshot
LATE_TAIL = 5

# A held group is released this many cycles after its tail
HOLD_AFTER_TAIL = 2

# The new order starts at the first round boundary after the rebuild. A round
# of the old calendar has 16 positions, so we give it three rounds of grants
# under saturation and hold earlier waits to the largest bound that applies.
WARMUP_GRANTS = 48

SHARE_WINDOW = 256
SHARE_TOLERANCE = 2


def bound_warmup(group):
    """Waits that may straddle the calendar change get the largest bound
    that can apply to them."""
    candidates = [bound_within(RESET_WEIGHTS, group), bound_switch(RESET_WEIGHTS, WEIGHTS, group),
                  bound_within(WEIGHTS, group)]
    return max(grants for grants, _ in candidates), max(cycles for _, cycles in candidates)


def drift(rng, quote):
    instr, side, price, qty = quote
    return instr, side, price + rng.randint(-3, 3), max(1, qty + rng.randint(-50, 50))


class Saturator:
    """Back-to-back updates without the snapshot flag. A group is re-armed
    with the first head that its last grant can no longer reflect, and the
    remaining updates go to random groups."""

    def __init__(self, env, feed, books, rng, max_delay=0, repeat_held=0.0, favor_heavy=0.0):
        self.env = env
        self.feed = feed
        self.books = books
        self.rng = rng
        self.max_delay = max_delay
        self.repeat_held = repeat_held
        self.favor_heavy = favor_heavy
        self.groups = len(books)
        self.due = {}
        self.rearms = [0] * self.groups
        self.sent = [0] * self.groups
        self.late_heads = 0
        self.active = False
        env.on_launch(self.granted)

    def granted(self, cycle, group):
        if self.active:
            self.due[group] = cycle

    def pick(self, head_cycle, last):
        ready = sorted((cycle, group) for group, cycle in self.due.items()
                       if head_cycle >= cycle + LATE_TAIL - 1)
        if not ready:
            return self.rng.randrange(self.groups), False

        # A group granted while its update was in flight gets the next head
        # now and then, so it is requesting when its hold ends
        if last is not None and self.rng.random() < self.repeat_held:
            group, head = last
            granted = self.due.get(group)
            if granted is not None and granted >= head and head_cycle >= granted + LATE_TAIL - 1:
                return group, True

        # Group 0 jumps the queue now and then, so the heavy group competes
        # with the others when the input cannot keep every group requesting
        if self.rng.random() < self.favor_heavy and any(group == 0 for _, group in ready):
            return 0, True
        return ready[0][1], True

    async def run(self, cycles):
        env = self.env
        stop = env.cycle + cycles
        last = None
        self.active = True
        for group in range(self.groups):
            self.due[group] = env.cycle - LATE_TAIL
        while env.cycle < stop:
            # Pushed at this falling edge, the head is accepted two edges on
            head_cycle = env.cycle + 2
            group, rearm = self.pick(head_cycle, last)
            if rearm:
                del self.due[group]
                self.rearms[group] += 1
            self.sent[group] += 1
            book = self.books[group]
            index = self.rng.randrange(len(book))
            book[index] = drift(self.rng, book[index])
            instr, side, price, qty = book[index]
            seq = self.feed.next[group]
            self.feed.next[group] = (seq + 1) & beats.MASK32
            delay = self.rng.randint(0, self.max_delay) if self.max_delay else 0
            queued = await env.send_beats([(beats.head(instr, side, price, qty), 0, group),
                                           (beats.tail(seq), 1, group)], gaps=[0, delay])
            while queued[0].cycle < 0:
                await env.edge()
            if queued[0].cycle != head_cycle:
                self.late_heads += 1
            last = (group, queued[0].cycle)

            # The next head follows this tail without a gap
            while env.cycle < queued[0].cycle + delay:
                await env.edge()
        self.active = False
        self.due.clear()
        env.off_launch(self.granted)


# The ports show grants, heads and tails but not snapshots, commits or holds.
# Where the outside view cannot tell, we take the reading that makes a wait
# longer:
#  * an update is in flight from the cycle its head is accepted, and its
#    commit is an event from the cycle its tail is accepted;
#  * a snapshot reflects tails accepted up to four cycles after its grant,
#    the last ones for which the launch cannot carry speculation;
#  * a grant carries speculation only for a head accepted before the grant's
#    cycle, and not if a tail of the group accepted by then is unreflected;
#  * a held group is free again two cycles after its tail.
class GroupTrace:
    """One group's waits, rebuilt from its accepted beats and its grants."""

    def __init__(self, group, packets, grants):
        self.group = group
        self.packets = packets
        self.grants = grants
        self.reflected = {}
        self.holds = []
        self.waits = []
        self.broken = []
        self.unrequested = []
        self.open_wait = None
        self.held_grants = []
        self.near_tails = 0

    def classify_grants(self):
        """Which packets each grant's snapshot reflects, and which grants
        carry speculation."""
        pending = []
        following = 0
        for grant in self.grants:
            while following < len(self.packets) and self.packets[following].head_cycle <= grant + LATE_TAIL - 1:
                pending.append(following)
                following += 1

            # Speculation
            event_waiting = any(self.packets[i].outcome == "commit" and self.packets[i].tail_cycle <= grant
                                for i in pending)
            speculation = None
            if not event_waiting:
                for i in pending:
                    packet = self.packets[i]
                    in_flight = not packet.snapshot and packet.head_cycle < grant < packet.tail_cycle
                    if in_flight and packet.tail_cycle >= grant + LATE_TAIL:
                        speculation = i
            self.near_tails += sum(1 for i in pending if self.packets[i].head_cycle < grant
                                   < self.packets[i].tail_cycle < grant + LATE_TAIL)
            if speculation is not None:
                release = self.packets[speculation].tail_cycle + HOLD_AFTER_TAIL
                self.holds.append((grant, release))
            # The speculative snapshot comes before the commit, so the
            # commit is still an event to reflect and the wait starts again
            # when the hold ends
            kept = []
            for i in pending:
                if self.packets[i].tail_cycle <= grant + LATE_TAIL - 1:
                    self.reflected[i] = grant
                else:
                    kept.append(i)
            pending = kept

    def measure(self, begin, end):
        span = end - begin + 2
        requesting = [0] * span
        busy = [0] * span

        def mark(marks, first, stop):
            first = max(first, begin)
            stop = min(stop, end + 1)
            if first < stop:
                marks[first - begin] += 1
                marks[stop - begin] -= 1

        # Requesting
        for i, packet in enumerate(self.packets):
            first = packet.tail_cycle if packet.snapshot else packet.head_cycle
            stop = self.reflected.get(i, end + 1)
            if packet.outcome != "commit":
                stop = min(stop, packet.tail_cycle)
            mark(requesting, first, stop)

        # Loading and held
        for grant in self.grants:
            mark(busy, grant, grant + LOAD_CYCLES)
        for grant, release in self.holds:
            mark(busy, grant, release)
            self.held_grants += [other for other in self.grants if grant < other < release]

        granted = set(self.grants)
        start = None
        level_request = level_busy = 0
        was_requesting = False
        for cycle in range(begin, end + 1):
            level_request += requesting[cycle - begin]
            level_busy += busy[cycle - begin]
            if cycle in granted:
                if start is not None:
                    self.waits.append((start, cycle))
                    start = None
                elif was_requesting:
                    self.waits.append((cycle, cycle))
                else:
                    self.unrequested.append(cycle)
            waiting = level_request > 0 and level_busy == 0
            if waiting and start is None:
                start = cycle
            elif not waiting and start is not None:
                self.broken.append((start, cycle))
                start = None
            was_requesting = level_request > 0
        self.open_wait = start

    def restarts(self):
        releases = {release for _, release in self.holds}
        return sum(1 for start, _ in self.waits if start in releases)


def other_grants(launch_cycles, start, grant):
    return bisect.bisect_left(launch_cycles, grant) - bisect.bisect_left(launch_cycles, start)


async def service_case(dut, seed, max_delay, repeat_held, favor_heavy):
    env, model, board = await setup(dut, seed=seed)
    groups = env.groups
    assert groups == len(WEIGHTS), f"the case is written for {len(WEIGHTS)} groups, the design has {groups}"
    rng = new_rng(seed)
    feed = Feed(env, groups=groups, first=1)

    # Weights, then every group LIVE so each launches with its new weight
    for group, weight in enumerate(WEIGHTS):
        responses = await write_cfg(env, model, board, group, weight=weight)
        assert responses == [beats.RESP_OKAY], f"CFG write of group {group}: {responses}"
    written = env.cycle
    books = {group: full_book(rng) for group in range(groups)}
    for group in range(groups):
        await feed.snapshot(group, books[group])
    await env.drain()
    await env.wait_quiet(200)
    for group in range(groups):
        board.close_window(group)
        state = await env.group_reg(group, beats.STATE)
        assert state == beats.STATE_LIVE, f"group {group} in state {state} after its snapshot"
        cfg = await env.group_reg(group, beats.CFG)
        assert cfg == beats.cfg_word(weight=WEIGHTS[group]), f"group {group} CFG reads {cfg:#x}"
    relaunched = {group for cycle, group in env.launches if cycle > written}
    assert relaunched == set(range(groups)), f"groups {set(range(groups)) - relaunched} not launched since the write"

    # Calendar rebuild
    rebuilt = env.launches[-1][0] + 3 * sum(WEIGHTS) + 3
    while env.cycle <= rebuilt:
        await env.edge()

    saturator = Saturator(env, feed, books, rng, max_delay=max_delay, repeat_held=repeat_held,
                          favor_heavy=favor_heavy)
    begin = env.cycle
    first_packet = len(env.packets)
    await saturator.run(SATURATED_CYCLES)
    stop = env.cycle
    await env.drain()
    await env.wait_quiet(300)
    end = env.cycle

    window = env.packets[first_packet:]
    dropped = [packet for packet in window if packet.outcome != "commit"]
    assert not dropped, f"{len(dropped)} saturating updates did not commit, first group {dropped[0].group}"
    launches = [(cycle, group) for cycle, group in env.launches if cycle >= begin]
    assert len(launches) > WARMUP_GRANTS, f"only {len(launches)} grants under saturation"
    cut = launches[WARMUP_GRANTS][0]
    launch_cycles = [cycle for cycle, _ in launches]
    window_slots = sum(1 for cycle in launch_cycles if cut <= cycle < stop)

    traces = []
    for group in range(groups):
        trace = GroupTrace(group, [p for p in window if p.group == group],
                           [cycle for cycle, g in launches if g == group])
        trace.classify_grants()
        trace.measure(begin, end)
        traces.append(trace)

    rows = []
    failures = []
    for trace in traces:
        group = trace.group
        weight = WEIGHTS[group]
        limit = bound_within(WEIGHTS, group)
        warm = bound_warmup(group)
        row = dict(group=group, weight=weight, bound_grants=limit[0], bound_cycles=limit[1], worst_grants=0,
                   worst_cycles=0, waits=0, warmup=0, held=len(trace.holds), restarted=trace.restarts(),
                   updates=saturator.sent[group])
        for start, grant in trace.waits:
            others = other_grants(launch_cycles, start, grant)
            cycles = grant - start
            allowed = limit if start >= cut else warm
            if start >= cut:
                row["waits"] += 1
                row["worst_grants"] = max(row["worst_grants"], others)
                row["worst_cycles"] = max(row["worst_cycles"], cycles)
            else:
                row["warmup"] += 1
            if others > allowed[0] or cycles > allowed[1]:
                failures.append(f"group {group}: wait from cycle {start} to its grant in {grant}, {others} other "
                                f"grants and {cycles} cycles, bound {allowed[0]} and {allowed[1]}")
        rows.append(row)

        # A continuously requesting group gets its share of every 256 slots,
        # less the tolerance, and each of its grants there ends one wait
        expected = 1
        if max_delay == 0:
            total = sum(WEIGHTS)
            per_window = ceil_div(SHARE_WINDOW * weight - SHARE_TOLERANCE * total, total)
            expected = max(expected, (window_slots // SHARE_WINDOW) * per_window - 1)

        # Every re-arming head needs a grant of its own. Counting half of
        # them leaves room for heads that land in the cycles of a grant.
        rearm_floor = saturator.rearms[group] // 2

        if not trace.grants:
            failures.append(f"group {group}: never granted under saturation")
        if trace.open_wait is not None:
            failures.append(f"group {group}: waiting since cycle {trace.open_wait} and not granted by {end}")
        if row["waits"] < expected:
            failures.append(f"group {group}: {row['waits']} waits after the calendar change, {expected} expected")
        if len(trace.waits) < rearm_floor:
            failures.append(f"group {group}: {len(trace.waits)} waits for {saturator.rearms[group]} re-arming heads")
        for start, cycle in trace.broken:
            failures.append(f"group {group}: stopped requesting in cycle {cycle} without a grant")
        for cycle in trace.held_grants:
            failures.append(f"group {group}: granted in cycle {cycle} while held")

        # A grant with nothing to reflect even on the widest reading means a
        # wait was missed, so the measurement cannot be trusted
        for cycle in trace.unrequested:
            recent = [(p.head_cycle, p.tail_cycle) for p in trace.packets if cycle - 60 < p.head_cycle < cycle]
            failures.append(f"group {group}: granted in cycle {cycle} without a request, heads and tails "
                            f"before it {recent}")
        if max_delay and not trace.holds:
            failures.append(f"group {group}: no launch carried its speculation")
    if max_delay and not any(row["restarted"] for row in rows):
        failures.append("no wait restarted at the end of a hold")
    if saturator.late_heads:
        failures.append(f"{saturator.late_heads} heads missed their cycle, so the input was not at full rate")

    print(f"Service bound at weights {WEIGHTS}, tail delay 0 to {max_delay} cycles: {len(window)} updates "
          f"in {stop - begin} cycles, {len(launches)} grants, new calendar assumed from cycle {cut}, "
          f"{sum(trace.near_tails for trace in traces)} grants with an update in flight whose tail came 1 to 4 "
          f"cycles later")
    columns = ["group", "weight", "bound_grants", "bound_cycles", "worst_grants", "worst_cycles", "waits",
               "warmup", "held", "restarted", "updates"]
    print(" ".join(f"{name:>12}" for name in columns))
    for row in rows:
        print(" ".join(f"{row[name]:>12}" for name in columns))
    light = rows[1:]
    print(f"FIGURE: service bound at weights (8, 1, ..., 1), tail delay 0 to {max_delay}: group 0 worst "
          f"{rows[0]['worst_grants']} grants and {rows[0]['worst_cycles']} cycles (bound "
          f"{rows[0]['bound_grants']} and {rows[0]['bound_cycles']}), groups 1 to 15 worst "
          f"{max(r['worst_grants'] for r in light)} grants and {max(r['worst_cycles'] for r in light)} cycles "
          f"(bound {light[0]['bound_grants']} and {light[0]['bound_cycles']}), {sum(r['waits'] for r in rows)} "
          f"waits, {sum(r['held'] for r in rows)} held launches")
    for text in failures[:20]:
        env.log.error(text)

    await finish(env, board)
    assert not failures, f"{len(failures)} service failures, first: {failures[0]}"


@cocotb.test()
async def test_service_bound(dut):
    # The formula must give the worked example of the specification
    assert bound_within(WEIGHTS, 0) == (6, 42) and bound_within(WEIGHTS, 1) == (24, 150)
    await service_case(dut, seed=61, max_delay=0, repeat_held=0.0, favor_heavy=0.0)


@cocotb.test()
async def test_service_bound_held(dut):
    await service_case(dut, seed=62, max_delay=MAX_TAIL_DELAY, repeat_held=0.5,
                       favor_heavy=0.5)
