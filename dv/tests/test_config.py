# Configuration rewrites while the engine carries traffic

import cocotb

from model import pricing
from model.engine import cfg_valid, cfg_word
from tb import beats
from tb.helpers import Feed, check_status, full_book, new_rng, setup

BID = beats.BID
ASK = beats.ASK
SLOT = 6
SNAPSHOT = 6
# A register write reaches the shadow registers one cycle after it is accepted
CFG_APPLY_DELAY = 1
WINDOW = 256
SHARE_TOLERANCE = 2
PICKED_LIMIT = 5
CFG_BITS = 0x00000F37


async def start(dut, seed):
    """Bench whose scoreboard keeps every failure instead of stopping the clock loop."""
    env, model, board = await setup(dut, seed, scoreboard=False)

    def judge(quote):
        try:
            board.on_quote(quote)
        except AssertionError:
            pass

    env.on_quote(judge)
    return env, model, board


def raise_errors(env, board):
    env.check()
    if board.errors:
        raise AssertionError(f"{len(board.errors)} scoreboard errors, first: {board.errors[0]}")


async def settle(env, board, quiet=150):
    await env.drain()
    await env.cycles(quiet)
    await env.wait_quiet(quiet)
    for group in range(env.groups):
        board.close_window(group)
    raise_errors(env, board)
    board.check_final()


async def write_group(env, model, board, group, offset, value):
    """One CFG or mask write. The scoreboard accepts the old and the new
    setting until the next settle. Returns the response and the one the
    specification gives."""
    old = model.cfg(group)
    new = dict(old)
    expected = beats.RESP_OKAY
    if offset == beats.CFG:
        if cfg_valid(value):
            new.update(beats.cfg_fields(value))
        else:
            expected = beats.RESP_SLVERR
    elif offset == beats.BID_MASK:
        new["bid_mask"] = value & pricing.FULL_MASK
    else:
        new["ask_mask"] = value & pricing.FULL_MASK
    if expected == beats.RESP_OKAY:
        if new["count"] != old["count"]:
            board.sample_count_change(group, old["count"], new["count"])
        board.reconfig_window(group, [old, new])
    resp = await env.csr_write(beats.group_reg(group, offset), value)
    if expected == beats.RESP_OKAY:
        model.configure(group, **new)
    return resp, expected


async def readback_errors(env, model, groups):
    problems = []
    for group in groups:
        cfg = model.cfg(group)
        for offset, expected in ((beats.CFG, cfg_word(cfg)), (beats.BID_MASK, cfg["bid_mask"]),
                                 (beats.ASK_MASK, cfg["ask_mask"])):
            value = await env.group_reg(group, offset)
            if value != expected:
                problems.append(f"group {group} offset {offset:#x}: read {value:#x}, model {expected:#x}")
    return problems


class Traffic:
    """Price and size drift on full books, one update at a time."""

    def __init__(self, env, rng, groups):
        self.env = env
        self.rng = rng
        self.groups = list(groups)
        self.feed = Feed(env, groups=env.groups, first=1)
        self.books = {group: full_book(rng) for group in self.groups}

    async def open(self):
        for group in self.groups:
            await self.feed.snapshot(group, self.books[group])

    async def step(self, group=None, tail_delay=None):
        rng = self.rng
        if group is None:
            group = rng.choice(self.groups)
        book = self.books[group]
        index = rng.randrange(len(book))
        instr, side, price, qty = book[index]
        price += rng.randint(-3, 3)
        qty = 0 if rng.random() < 0.1 else rng.randint(1, 400)
        book[index] = (instr, side, price, qty)
        if tail_delay is None:
            tail_delay = rng.choice((0, 0, 0, 0, 1, 3, 12))
        await self.feed.update(group, instr, side, price, qty, tail_delay=tail_delay)

    async def run(self, count, idle=(0, 0, 1, 3, 8)):
        for _ in range(count):
            await self.step()
            pause = self.rng.choice(idle)
            if pause:
                await self.env.cycles(pause)


def random_cfg_word(rng):
    return beats.cfg_word(rng.randint(2, 6), rng.randint(0, 2), rng.randint(1, 8))


def random_mask(rng, old):
    if rng.random() < 0.2:
        return rng.choice((0, pricing.FULL_MASK))
    for _ in range(rng.randint(1, 4)):
        old ^= 1 << rng.randrange(pricing.INSTRUMENTS)
    return old


@cocotb.test()
async def test_rewrites_under_traffic(dut):
    env, model, board = await start(dut, 2101)
    rng = new_rng(2101)
    groups = list(range(env.groups))
    hot = rng.sample(groups, 4)
    traffic = Traffic(env, rng, groups)
    await traffic.open()
    await settle(env, board)

    # Writes at random cycles, against traffic on every group
    failures = []
    writes = 0
    for phase in range(8):
        stop = {"done": False}

        async def writer():
            nonlocal writes
            while not stop["done"]:
                await env.cycles(rng.randint(0, 90))
                group = rng.choice(hot)
                kind = rng.random()
                if kind < 0.5:
                    offset, value = beats.CFG, random_cfg_word(rng)
                elif kind < 0.75:
                    offset, value = beats.BID_MASK, random_mask(rng, model.cfg(group)["bid_mask"])
                else:
                    offset, value = beats.ASK_MASK, random_mask(rng, model.cfg(group)["ask_mask"])
                resp, expected = await write_group(env, model, board, group, offset, value)
                writes += 1
                if resp != expected:
                    failures.append(f"group {group} offset {offset:#x} value {value:#x}: resp {resp}")

        task = cocotb.start_soon(writer())
        env.set_ready(rng.choice((1.0, 1.0, 0.7, 0.3)))
        await traffic.run(250)
        stop["done"] = True
        await task
        env.set_ready(1.0)
        await settle(env, board)
        failures += await readback_errors(env, model, hot)
        env.log.info("phase %d: %d writes so far, %d quotes", phase, writes, board.received)

    await check_status(env, model, groups, "after rewrites")
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


def outside_count(entry, count):
    return not pricing.in_count(pricing.instr_of(entry), count)


@cocotb.test()
async def test_count_step_held(dut):
    env, model, board = await start(dut, 2102)
    rng = new_rng(2102)
    group = 7
    other = 12
    feed = Feed(env, groups=env.groups, first=0xFFFFFF00)

    # Expiration 5 starts empty so that its implieds appear only while held
    book = full_book(rng)
    late = [quote for quote in book if 5 in beats.instr_legs(quote[0])]
    book = [quote for quote in book if 5 not in beats.instr_legs(quote[0])]
    await feed.snapshot(group, book)
    await feed.snapshot(other, full_book(rng))
    await settle(env, board)
    failures = []

    # Changes held behind a stalled port, then the count goes down to 2
    env.set_ready(0)
    for index in range(0, len(book), 4):
        instr, side, price, qty = book[index]
        book[index] = (instr, side, price + rng.choice((-2, -1, 1, 2)), qty)
        await feed.update(group, *book[index], tail_delay=rng.choice((0, 5)))
    for quote in late:
        await feed.update(group, *quote)
    await env.drain()
    await env.cycles(150)
    assert board.pending(group), "nothing left unsent before the count change"
    mark = len(env.quotes)
    resp, _ = await write_group(env, model, board, group, beats.CFG, beats.cfg_word(2, 2, 1))
    assert resp == beats.RESP_OKAY
    await env.cycles(150)
    env.set_ready(1)
    await settle(env, board)

    # Up to five quotes were picked before the write and may carry old values
    released = [q for q in env.quotes[mark:] if q.group == group]
    sent = {}
    for quote in env.quotes[:mark]:
        if quote.group == group:
            sent[quote.entry] = quote.value()
    for quote in released[:PICKED_LIMIT]:
        sent[quote.entry] = quote.value()
    later = released[PICKED_LIMIT:]
    for entry in range(beats.ENTRIES):
        if not outside_count(entry, 2):
            continue
        values = [q.value() for q in later if q.entry == entry]
        if any(value is not None for value in values):
            failures.append(f"count 2: entry {entry} sent present after the write: {values}")
        if sent.get(entry) is not None and values != [None]:
            failures.append(f"count 2: entry {entry} was sent present, then {values}")
        if sent.get(entry) is None and values:
            failures.append(f"count 2: entry {entry} never sent present, then {values}")
    env.log.info("count 2: %d quotes released, %d deletes", len(released),
                 sum(q.delete for q in released))

    # Direct updates outside the count are stored and change nothing yet
    stored_before = model.book(group)
    mark = len(env.quotes)
    for index, (instr, side, price, qty) in enumerate(book + late):
        if max(beats.instr_legs(instr)) >= 2 and index % 2 == 0:
            await feed.update(group, instr, side, price + rng.choice((-3, 3)), qty + 7)
    await settle(env, board)
    quiet = [q for q in env.quotes[mark:] if q.group == group]
    if quiet:
        failures.append(f"count 2: {len(quiet)} quotes for updates outside the count, first {quiet[0]}")

    # Back to six with the port held, then released
    env.set_ready(0)
    resp, _ = await write_group(env, model, board, group, beats.CFG, beats.cfg_word(6, 2, 1))
    assert resp == beats.RESP_OKAY
    await env.cycles(200)
    env.set_ready(1)
    await settle(env, board)
    cfg = model.cfg(group)
    without = pricing.implied_all(stored_before, cfg["count"], cfg["genlim"], cfg["bid_mask"], cfg["ask_mask"])
    final = model.final(group)
    changed = [entry for entry in range(beats.ENTRIES) if final[entry] != without[entry]]
    assert changed, "the updates stored at count 2 change no implied at count 6"
    for entry in changed:
        if board.last_sent[group][entry] != final[entry]:
            failures.append(f"count 6: entry {entry} last sent {board.last_sent[group][entry]}, "
                            f"model {final[entry]}")
    env.log.info("count 6: %d entries reflect updates stored at count 2", len(changed))

    await check_status(env, model, [group, other], "count steps")
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test()
async def test_genlim_and_masks(dut):
    env, model, board = await start(dut, 2103)
    rng = new_rng(2103)
    group = 4
    traffic = Traffic(env, rng, [group, 10])
    await traffic.open()
    await settle(env, board)
    failures = []

    # Generation limit 2, 0, 1, 2 with updates in between
    for genlim in (0, 1, 2):
        resp, _ = await write_group(env, model, board, group, beats.CFG, beats.cfg_word(6, genlim, 1))
        assert resp == beats.RESP_OKAY
        await traffic.run(20)
        await settle(env, board)
        sent = board.last_sent[group]
        present = [value for value in sent if value is not None]
        if genlim == 0 and present:
            failures.append(f"genlim 0: {len(present)} entries present")
        if genlim == 1 and (not present or any(value.gen != 1 for value in present)):
            failures.append(f"genlim 1: generations {sorted(set(v.gen for v in present))}")
        env.log.info("genlim %d: %d entries present, %d of generation 2", genlim, len(present),
                     sum(value.gen == 2 for value in present))

    # Every mask bit cleared and set again, with traffic on the group. The
    # ask bit taken with each bid bit is seven instruments further on.
    restored = 0
    for instr in range(pricing.INSTRUMENTS):
        pair = (instr + 7) % pricing.INSTRUMENTS
        entries = (pricing.entry_of(instr, BID), pricing.entry_of(pair, ASK))
        full = model.cfg(group)
        await write_group(env, model, board, group, beats.BID_MASK, full["bid_mask"] & ~(1 << instr))
        await write_group(env, model, board, group, beats.ASK_MASK, full["ask_mask"] & ~(1 << pair))
        await traffic.step(group)
        await settle(env, board, quiet=60)
        for entry in entries:
            if board.last_sent[group][entry] is not None:
                failures.append(f"entry {entry} present with its mask bit clear")
        await write_group(env, model, board, group, beats.BID_MASK, full["bid_mask"])
        await write_group(env, model, board, group, beats.ASK_MASK, full["ask_mask"])
        await traffic.step(group)
        await settle(env, board, quiet=60)
        restored += sum(board.last_sent[group][entry] is not None for entry in entries)

    env.log.info("%d of %d entries came back present with their mask bit set", restored, beats.ENTRIES)
    if restored < beats.ENTRIES // 2:
        failures.append(f"only {restored} entries present after their mask bit was set again")

    # All clear, then all set
    for value in (0, pricing.FULL_MASK):
        await write_group(env, model, board, group, beats.BID_MASK, value)
        await write_group(env, model, board, group, beats.ASK_MASK, value)
        await traffic.run(10)
        await settle(env, board)
        present = sum(v is not None for v in board.last_sent[group])
        if value == 0 and present:
            failures.append(f"masks clear: {present} entries present")
    failures += await readback_errors(env, model, [group])
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


# Steps of (group, weight) written together, the second one during the
# rebuild that the first starts
WEIGHT_STEPS = [
    [(0, 8)],
    [(9, 4)],
    [(0, 2), (11, 6)],
    [(3, 7)],
    [(5, 1), (3, 1), (14, 8)],
]


async def weight_run(dut, seed, initial, weight_steps, measure_first=False):
    """Saturate every group, apply the weight steps one by one and check the
    share over every window once each step has settled."""
    env, model, board = await start(dut, seed)
    groups = list(range(env.groups))
    feed = Feed(env, groups=env.groups, first=1)
    weights = [1] * env.groups
    for group, weight in initial:
        weights[group] = weight
        await write_group(env, model, board, group, beats.CFG, beats.cfg_word(6, 2, weight))
    for group in groups:
        await feed.update(group, group % 6, BID, 100000 - group, 10, snapshot=True, start=True, end=True)
    await settle(env, board)

    # Every group gets an event right after each snapshot of its own
    due = []

    def rearm(cycle, group):
        due.append((cycle + SLOT + 1, group))

    env.on_launch(rearm)
    for group in groups:
        await feed.update(group, group % 6, BID, 100000 - group + 1, 11)
    price = 0
    failures = []
    worst = 0.0

    async def saturate(slots):
        nonlocal price
        first = len(env.launches)
        while len(env.launches) - first < slots:
            ready = sorted(item for item in due if item[0] <= env.cycle + 2)
            if ready and not env.queued():
                due.remove(ready[0])
                group = ready[0][1]
                price += 1
                await feed.update(group, group % 6, BID, 100000 + price % 50, 10 + price % 7)
            else:
                await env.edge()

    mark = len(env.launches)
    await saturate(3 * sum(weights) + 300)
    if measure_first:
        grants = env.launches[mark:]
        problems, deviation = share_problems(grants, grants[0][0] + SLOT * (2 * sum(weights) + 2), weights)
        worst = deviation
        env.log.info("weights from the start: worst deviation %.2f", deviation)
        failures += [f"weights {weights}: {text}" for text in problems[:3]]
    for step in weight_steps:
        old_total = sum(weights)

        # The first write of a step goes in while its group is loading
        target = step[0][0]
        mark = len(env.launches)
        while not any(granted == target for _, granted in env.launches[mark:]):
            await saturate(1)
        launched_at = env.launches[-1][0]
        writes = []
        for group, weight in step:
            write = cocotb.start_soon(env.csr_raw(write=(beats.group_reg(group, beats.CFG),
                                                         beats.cfg_word(6, 2, weight))))
            await saturate(1)
            writes.append((group, weight, await write))
        written = {}
        for group, weight, (bresp, _, _, cycles) in writes:
            weights[group] = weight
            model.configure(group, weight=weight)
            written[group] = cycles.get("aw", env.cycle)
            if bresp != beats.RESP_OKAY:
                failures.append(f"weight {weight} for group {group}: resp {bresp}")
        total = sum(weights)
        top = max(old_total, total)
        mark = len(env.launches)
        await saturate(4 * top + 340)
        grants = env.launches[mark - 4:]

        # Settled after the last group's next launch, a rebuild and a round
        # per write in the step
        nexts = [next((cycle for cycle, granted in grants if granted == group and cycle > written[group]), None)
                 for group in written]
        if None in nexts:
            failures.append(f"step {step}: a written group was not launched again")
            continue
        settled = max(nexts) + len(step) * (3 * top + 3 + SLOT * (top + 1))
        problems, deviation = share_problems(grants, settled, weights)
        worst = max(worst, deviation)
        kept = sum(1 for cycle, _ in grants if cycle > settled)
        env.log.info("step %s, first write %d cycles after its grant: %d slots after settling, "
                     "worst deviation %.2f", step, written[target] - launched_at, kept, deviation)
        failures += [f"weights {weights}: {text}" for text in problems[:3]]

    env.off_launch(rearm)
    await settle(env, board)

    # Slot counters against the trace port
    for group in groups:
        slots = await env.group_reg(group, beats.SLOTS)
        seen = sum(1 for _, granted in env.launches if granted == group)
        if slots != seen:
            failures.append(f"group {group}: SLOTS {slots}, trace shows {seen}")
    print(f"FIGURE: weighted share after weight changes, weights from {initial}, worst deviation "
          f"{worst:.2f} slots (target {SHARE_TOLERANCE})")
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test()
async def test_weight_change_saturated(dut):
    await weight_run(dut, 2104, [(3, 3), (5, 2), (14, 5)], WEIGHT_STEPS)


@cocotb.test()
async def test_weight_full_calendar(dut):
    """Every weight at 8 fills the calendar's 128 positions."""
    await weight_run(dut, 2107, [(group, 8) for group in range(16)],
                     [[(0, 1)], [(0, 8)], [(7, 5), (12, 2)], [(7, 8), (12, 8)]], measure_first=True)




def share_problems(grants, settled, weights):
    """Every 256-slot window of the grants after the settle cycle."""
    problems = []
    kept = [(cycle, group) for cycle, group in grants if cycle > settled]
    if len(kept) < WINDOW:
        return [f"only {len(kept)} slots after settling"], 0.0
    origin = kept[0][0]
    slots = {}
    for cycle, group in kept:
        if (cycle - origin) % SLOT:
            problems.append(f"grant at cycle {cycle} off the slot grid")
        slots[(cycle - origin) // SLOT] = group
    last = max(slots)
    missing = [slot for slot in range(last + 1) if slot not in slots]
    if missing:
        problems.append(f"{len(missing)} empty slots under saturation, first {missing[:3]}")
    series = [slots.get(slot) for slot in range(last + 1)]
    total = sum(weights)
    worst = 0.0
    for begin in range(len(series) - WINDOW + 1):
        window = series[begin:begin + WINDOW]
        for group, weight in enumerate(weights):
            share = WINDOW * weight / total
            error = abs(window.count(group) - share)
            worst = max(worst, error)
            if error > SHARE_TOLERANCE and len(problems) < 10:
                problems.append(f"window from cycle {origin + SLOT * begin}: group {group} "
                                f"granted {window.count(group)}, share {share:.1f}")
    return problems, worst


BAD_CFG = [
    beats.cfg_word(0, 2, 1),
    beats.cfg_word(1, 2, 1),
    beats.cfg_word(7, 2, 1),
    beats.cfg_word(6, 3, 1),
    beats.cfg_word(6, 2, 0),
    beats.cfg_word(6, 2, 9),
    beats.cfg_word(6, 2, 15),
    beats.cfg_word(1, 3, 0),
    beats.cfg_word(2, 0, 12),
]


@cocotb.test()
async def test_bad_cfg_in_traffic(dut):
    env, model, board = await start(dut, 2105)
    rng = new_rng(2105)
    groups = [1, 6, 13]
    idle = 15
    traffic = Traffic(env, rng, groups)
    await traffic.open()
    await traffic.feed.snapshot(idle, full_book(rng))
    resp, _ = await write_group(env, model, board, 6, beats.CFG, beats.cfg_word(4, 1, 3))
    assert resp == beats.RESP_OKAY
    await settle(env, board)
    failures = []

    # Refused writes with traffic running, and no window opened for them
    stop = {"done": False}

    async def writer():
        while not stop["done"]:
            await env.cycles(rng.randint(0, 40))
            group = rng.choice(groups)
            word = rng.choice(BAD_CFG) | (rng.getrandbits(20) << 12 if rng.random() < 0.3 else 0)
            assert not cfg_valid(word)
            before = model.cfg(group)
            resp, expected = await write_group(env, model, board, group, beats.CFG, word)
            if resp != expected or model.cfg(group) != before:
                failures.append(f"group {group} CFG {word:#x}: resp {resp}, expected {expected}")

    task = cocotb.start_soon(writer())
    env.set_ready(0.6)
    await traffic.run(600)
    stop["done"] = True
    await task
    env.set_ready(1.0)
    await settle(env, board)
    failures += await readback_errors(env, model, groups)

    # A refused write on a quiet group starts no launch
    for word in BAD_CFG:
        mark = len(env.launches)
        resp, _ = await write_group(env, model, board, idle, beats.CFG, word)
        await env.cycles(60)
        launched = [cycle for cycle, group in env.launches[mark:] if group == idle]
        if resp != beats.RESP_SLVERR or launched:
            failures.append(f"idle group CFG {word:#x}: resp {resp}, launches at {launched}")

    # An accepted write launches its group once, even with the value unchanged
    cfg = model.cfg(idle)
    for offset, value in ((beats.CFG, cfg_word(cfg)), (beats.BID_MASK, cfg["bid_mask"]),
                          (beats.ASK_MASK, cfg["ask_mask"]), (beats.CFG, beats.cfg_word(3, 1, 4))):
        mark = len(env.launches)
        quotes = len(env.quotes)
        resp, _ = await write_group(env, model, board, idle, offset, value)
        await env.cycles(100)
        launched = [cycle for cycle, group in env.launches[mark:] if group == idle]
        if resp != beats.RESP_OKAY or len(launched) != 1:
            failures.append(f"idle group offset {offset:#x} value {value:#x}: resp {resp}, launches at {launched}")
        if value == cfg_word(cfg) and len(env.quotes) != quotes:
            failures.append(f"unchanged CFG write sent {len(env.quotes) - quotes} quotes")
    await settle(env, board)

    # Bits outside the fields are not a range error and read back as 0
    word = beats.cfg_word(5, 2, 2) | 0xFFFFF0C8
    resp, _ = await write_group(env, model, board, idle, beats.CFG, word)
    value = await env.group_reg(idle, beats.CFG)
    if resp != beats.RESP_OKAY or value != word & CFG_BITS:
        failures.append(f"CFG {word:#x} with reserved bits: resp {resp}, reads {value:#x}")
    await settle(env, board)

    await check_status(env, model, groups + [idle], "refused writes")
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test()
async def test_settings_with_speculation(dut):
    """Speculative launches under a reduced count, a lower generation limit
    and cleared mask bits, with tails at assorted delays."""
    env, model, board = await start(dut, 2106)
    rng = new_rng(2106)
    group = 2
    feed = Feed(env, groups=env.groups, first=77)
    book = full_book(rng, width=1)
    await feed.snapshot(group, book)
    await settle(env, board)
    failures = []

    settings = [
        dict(cfg=beats.cfg_word(3, 2, 1)),
        dict(cfg=beats.cfg_word(2, 2, 1)),
        dict(cfg=beats.cfg_word(5, 1, 1)),
        dict(cfg=beats.cfg_word(4, 2, 1), bid_mask=0x0F0F0F, ask_mask=0x1F00F0),
        dict(cfg=beats.cfg_word(6, 0, 1)),
        dict(cfg=beats.cfg_word(6, 2, 1), bid_mask=pricing.FULL_MASK, ask_mask=pricing.FULL_MASK),
    ]
    for setting in settings:
        for name, offset in (("cfg", beats.CFG), ("bid_mask", beats.BID_MASK), ("ask_mask", beats.ASK_MASK)):
            if name in setting:
                resp, expected = await write_group(env, model, board, group, offset, setting[name])
                if resp != expected:
                    failures.append(f"{name} {setting[name]:#x}: resp {resp}")
        await settle(env, board)
        count = model.cfg(group)["count"]
        outside = [index for index, quote in enumerate(book) if max(beats.instr_legs(quote[0])) >= count]
        inside = [index for index in range(len(book)) if index not in outside]

        # Updates outside the count change nothing, whatever the tail delay
        mark = len(env.quotes)
        for delay in (0, 1, 2, 4, 7, 12, 25):
            if not outside:
                break
            index = rng.choice(outside)
            instr, side, price, qty = book[index]
            book[index] = (instr, side, price + rng.choice((-30, 30)), rng.randint(1, 900))
            await feed.update(group, *book[index], tail_delay=delay)
            await env.cycles(rng.randint(0, 40))
        await settle(env, board)
        moved = [q for q in env.quotes[mark:] if q.group == group]
        if moved:
            failures.append(f"CFG {setting['cfg']:#x}: {len(moved)} quotes for updates outside the count")

        # Updates inside, some crossing the book, some removing a quote
        for delay in (0, 1, 2, 3, 5, 8, 13, 21, 30):
            index = rng.choice(inside)
            instr, side, price, qty = book[index]
            price += rng.choice((-6, -2, 2, 6))
            qty = 0 if rng.random() < 0.2 else rng.randint(1, 900)
            book[index] = (instr, side, price, qty)
            await feed.update(group, instr, side, price, qty, tail_delay=delay)
            await env.cycles(rng.randint(0, 30))
        await settle(env, board)
        env.log.info("CFG %#x: %d quotes so far", setting["cfg"], board.received)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


async def sweep_near_snapshot(dut, seed, kind, delays):
    """Sweep one configuration write across the cycles of a launch. The
    write removes an implied that the launch's update moves, so the quotes
    show whether the launch used the old or the new setting."""
    env, model, board = await start(dut, seed)
    group = 8
    feed = Feed(env, groups=env.groups, first=500)

    # bid(0) and ask(0,3) give one implied, the bid of outright 3, so it is
    # the only entry a launch changes and egress picks it first
    instr, side, price, qty = 0, BID, 100000, 50
    await feed.snapshot(group, [(instr, side, price, qty), (beats.spread_instr(0, 3), ASK, 60, 40)])
    await settle(env, board)
    target = pricing.entry_of(3, BID)
    present = [e for e, value in enumerate(model.final(group)) if value is not None]
    assert present == [target], f"implieds of the two-quote book: {present}"
    if kind == "mask":
        name = "bid_mask" if pricing.side_of(target) == BID else "ask_mask"
        offset = beats.BID_MASK if name == "bid_mask" else beats.ASK_MASK
        restore, change = pricing.FULL_MASK, pricing.FULL_MASK & ~(1 << pricing.instr_of(target))
        fields = {name: change}
    else:
        offset = beats.CFG
        restore, change = beats.cfg_word(6, 2, 1), beats.cfg_word(2, 2, 1)
        fields = beats.cfg_fields(change)

    failures = []
    outcomes = []
    for delay in delays:
        await write_group(env, model, board, group, offset, restore)
        await settle(env, board)

        # Update alone on an idle engine, then the write a set number of cycles after its grant
        price += 1 if delay % 2 == 0 else -1
        mark_quotes = len(env.quotes)
        mark_launches = len(env.launches)
        await feed.update(group, instr, side, price, qty)
        await env.wait_for(lambda: any(g == group for _, g in env.launches[mark_launches:]), limit=100,
                           what="grant of the update")
        grant = env.launches[mark_launches][0]
        while env.cycle < grant + delay - 1:
            await env.edge()
        old = model.cfg(group)
        new = dict(old, **fields)
        board.reconfig_window(group, [old, new])
        bresp, _, _, cycles = await env.csr_raw(write=(beats.group_reg(group, offset), change))
        model.configure(group, **new)
        await settle(env, board)

        accepted = cycles.get("aw", -1) - grant
        sent = [q.value() for q in env.quotes[mark_quotes:] if q.group == group and q.entry == target]
        launches = [cycle - grant for cycle, g in env.launches[mark_launches:] if g == group]
        if bresp != beats.RESP_OKAY:
            failures.append(f"{kind} write at grant + {accepted}: resp {bresp}")
        if sent == [None]:
            used = "new"
        elif len(sent) == 2 and sent[0] is not None and sent[1] is None:
            used = "old"
        else:
            used = "neither"
            failures.append(f"{kind} write at grant + {accepted}: entry {target} sent {sent}")
        if used == "old" and len(launches) < 2:
            failures.append(f"{kind} write at grant + {accepted} left out of the launch, "
                            f"and no second launch: {launches}")
        outcomes.append((accepted, used))
        env.log.info("%s write accepted at grant + %d: the launch used the %s setting, entry %d sent %s, "
                     "launches at grant + %s", kind, accepted, used, target, sent, launches)

    # The trace port pulses in the grant cycle, so the snapshot is six cycles later
    news = [when for when, used in outcomes if used == "new"]
    olds = [when for when, used in outcomes if used == "old"]
    if news and olds and max(news) >= min(olds):
        failures.append(f"{kind} taken at grant + {news}, left out at grant + {olds}")
    boundary = min(olds) if olds else None
    first_left_out = SNAPSHOT - CFG_APPLY_DELAY
    if boundary != first_left_out or first_left_out - 1 not in news:
        failures.append(f"{kind} write first left out of the launch at grant + {boundary}, "
                        f"expected grant + {first_left_out} (snapshot at grant + {SNAPSHOT})")
    print(f"FIGURE: {kind} write near the snapshot, taken up to grant + {max(news) if news else None}, "
          f"left out from grant + {boundary} (snapshot at grant + {SNAPSHOT})")
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test()
async def test_mask_write_near_snapshot(dut):
    await sweep_near_snapshot(dut, 2108, "mask", range(0, 14))


@cocotb.test()
async def test_cfg_write_near_snapshot(dut):
    await sweep_near_snapshot(dut, 2109, "cfg", range(2, 11))
