# Register map, access rules and counters

import cocotb

from tb import beats
from tb.helpers import INSTANCE_ID, Feed, check_status, finish, full_book, new_rng, setup, timed_access

OKAY = beats.RESP_OKAY
SLVERR = beats.RESP_SLVERR


async def read_ok(env, addr):
    value, resp = await env.csr_read(addr)
    assert resp == OKAY, f"read {addr:#05x}: resp {resp}"
    return value


async def write_and_configure(env, model, board, group, addr, value, **fields):
    """Write a configuration register and let the scoreboard accept either
    setting until the window is closed."""
    old = model.cfg(group)
    new = dict(old)
    new.update(fields)
    board.reconfig_window(group, [old, new])
    model.configure(group, **fields)
    return await env.csr_write(addr, value)


async def snapshot_all(env, groups):
    """Every mapped register as (addr, value)."""
    values = {}
    for addr in (beats.REG_ID, beats.REG_INFO, beats.REG_UNROUTED):
        values[addr] = await read_ok(env, addr)
    for group in groups:
        for offset, _, _, _ in beats.GROUP_REGS.values():
            addr = beats.group_reg(group, offset)
            values[addr] = await read_ok(env, addr)
    return values


@cocotb.test()
async def test_reset_values(dut):
    env, model, board = await setup(dut, seed=21)
    problems = []
    if await read_ok(env, beats.REG_ID) != beats.ID_VALUE:
        problems.append("ID")
    info = await read_ok(env, beats.REG_INFO)
    if info != (env.groups | (INSTANCE_ID << 8)):
        problems.append(f"INFO {info:#x}")
    if await read_ok(env, beats.REG_UNROUTED) != 0:
        problems.append("UNROUTED")
    for group in range(env.groups):
        for name, (offset, _, reset, _) in beats.GROUP_REGS.items():
            value = await read_ok(env, beats.group_reg(group, offset))
            if value != reset:
                problems.append(f"group {group} {name}: {value:#x}, reset value {reset:#x}")
    assert not problems, "; ".join(problems[:10])
    env.check()


@cocotb.test()
async def test_access_rules(dut):
    env, model, board = await setup(dut, seed=22)
    rng = new_rng(22)
    feed = Feed(env)
    group = 3
    await feed.snapshot(group, full_book(rng))
    await env.drain()
    await env.wait_quiet(80)

    # Fields only: other CFG bits and mask bits 31:21 read 0
    cfg = beats.group_reg(group, beats.CFG)
    word = 0xFFFFF0C6 | (8 << 8) | (1 << 4)
    assert await write_and_configure(env, model, board, group, cfg, word, count=6, genlim=1, weight=8) == OKAY
    assert await read_ok(env, cfg) == 0x816
    for offset, name in ((beats.BID_MASK, "bid_mask"), (beats.ASK_MASK, "ask_mask")):
        addr = beats.group_reg(group, offset)
        assert await write_and_configure(env, model, board, group, addr, 0xFFFFFFFF, **{name: 0x1FFFFF}) == OKAY
        assert await read_ok(env, addr) == 0x1FFFFF
        assert await write_and_configure(env, model, board, group, addr, 0x00A5A5A5, **{name: 0x05A5A5}) == OKAY
        assert await read_ok(env, addr) == 0x05A5A5
    await env.wait_quiet(80)

    # WSTRB and address bits 1:0 are ignored
    old = model.cfg(group)
    model.configure(group, count=4, genlim=2, weight=2)
    board.reconfig_window(group, [old, model.cfg(group)])
    bresp, _, _, _ = await env.csr_raw(write=(cfg | 3, 0x224), wstrb=0)
    assert bresp == OKAY
    for low in range(4):
        _, rdata, rresp, _ = await env.csr_raw(read=cfg | low)
        assert (rdata, rresp) == (0x224, OKAY), f"read {cfg | low:#05x}: {rdata:#x} resp {rresp}"
    _, rdata, rresp, _ = await env.csr_raw(read=beats.REG_ID | 2)
    assert (rdata, rresp) == (beats.ID_VALUE, OKAY)
    await env.wait_quiet(80)
    board.close_window(group)

    # Read-only registers refuse writes and keep their value
    before = await snapshot_all(env, [group])
    readonly = [beats.REG_ID, beats.REG_INFO]
    readonly += [beats.group_reg(group, offset) for offset in (beats.STATE, beats.EXPECTED, beats.LAST)]
    for addr in readonly:
        assert await env.csr_write(addr, 0x5A5A5A5A) == SLVERR, f"write to RO {addr:#05x} not refused"
    after = await snapshot_all(env, [group])
    assert before == after, "a refused write changed a register"
    await check_status(env, model, [group], "RO writes")
    await finish(env, board)


@cocotb.test()
async def test_cfg_range(dut):
    env, model, board = await setup(dut, seed=23)
    group = env.groups - 1
    cfg = beats.group_reg(group, beats.CFG)
    good = beats.cfg_word(5, 1, 4)
    assert await env.csr_write(cfg, good) == OKAY
    assert await read_ok(env, cfg) == good

    bad = []
    bad += [beats.cfg_word(count, 1, 4) for count in (0, 1, 7)]
    bad += [beats.cfg_word(5, 3, 4)]
    bad += [beats.cfg_word(5, 1, weight) for weight in [0] + list(range(9, 16))]
    for word in bad:
        assert await env.csr_write(cfg, word) == SLVERR, f"CFG {word:#x} not refused"
        assert await read_ok(env, cfg) == good, f"refused CFG {word:#x} changed the register"

    for count, genlim, weight in ((2, 0, 1), (6, 2, 8), (3, 2, 1), (6, 0, 8)):
        word = beats.cfg_word(count, genlim, weight)
        assert await env.csr_write(cfg, word) == OKAY, f"CFG {word:#x} refused"
        assert await read_ok(env, cfg) == word
    env.check()


@cocotb.test()
async def test_counters_clear(dut):
    env, model, board = await setup(dut, seed=24)
    rng = new_rng(24)
    feed = Feed(env, first=40)
    group = 4 % env.groups
    await feed.snapshot(group, full_book(rng))

    # One or more of every drop cause
    await env.send_update(group, 0, 0, 1, 1, 41)
    await env.send_update(group, 0, 0, 1, 1, feed.next[group], error=True)
    await env.send_beats([(beats.tail(7), 1, group)])
    feed.skip(group, 2)
    await feed.update(group, 0, 0, 1, 1)
    await feed.update(group, 0, 0, 1, 1)
    await env.drain()
    await env.wait_quiet(100)
    await check_status(env, model, [group], "before clear")

    slots = await env.group_reg(group, beats.SLOTS)
    granted = sum(1 for _, g in env.launches if g == group)
    assert slots == granted, f"SLOTS {slots}, launch trace shows {granted}"
    worst = await env.group_reg(group, beats.WORST)
    assert worst > 0, "WORST still 0 after traffic"
    env.log.info("group %d: SLOTS %d WORST %d", group, slots, worst)

    # Any written value clears a counter
    for name, (offset, access, _, _) in beats.GROUP_REGS.items():
        if access != "RC":
            continue
        assert await env.csr_write(beats.group_reg(group, offset), rng.getrandbits(32)) == OKAY
        value = await env.group_reg(group, offset)
        assert value == 0, f"{name} reads {value} after a clear"
    for cause in beats.CAUSE_REGS:
        model.clear_counter(group, cause)
    assert await env.csr_write(beats.REG_UNROUTED, 0) == OKAY
    assert await read_ok(env, beats.REG_UNROUTED) == 0
    model.unrouted = 0

    # Counting resumes from zero
    await env.send_update(group, 0, 0, 1, 1, 41)
    await env.drain()
    await env.wait_quiet(50)
    await check_status(env, model, [group], "after clear")
    await finish(env, board)


@cocotb.test()
async def test_unmapped(dut):
    env, model, board = await setup(dut, seed=25)
    groups = list(range(env.groups))
    addresses = list(range(0x00C, 0x100, 4))
    for group in groups:
        addresses += [beats.group_reg(group, 0x38), beats.group_reg(group, 0x3C)]
    for addr in range(beats.group_reg(env.groups, 0), 0x1000, 0x24):
        addresses.append(addr & ~3)

    before = await snapshot_all(env, groups)
    for addr in addresses:
        value, resp = await env.csr_read(addr)
        assert (value, resp) == (0, SLVERR), f"read {addr:#05x}: {value:#x} resp {resp}"
        assert await env.csr_write(addr, 0xFFFFFFFF) == SLVERR, f"write {addr:#05x} not refused"
    after = await snapshot_all(env, groups)
    assert before == after, "an unmapped write changed a register"
    env.check()


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    env, model, board = await setup(dut, seed=26)
    rng = new_rng(26)
    group = 6 % env.groups
    word = beats.cfg_word(4, 1, 3)

    # CFG write and an update offered together in the first cycle out of reset
    env.begin_reset(5)
    access = cocotb.start_soon(env.csr_raw(write=(beats.group_reg(group, beats.CFG), word)))
    feed = Feed(env)
    book = full_book(rng, instruments=range(beats.INSTRUMENTS))
    snapshot = cocotb.start_soon(feed.snapshot(group, book))
    await env.wait_reset_done()
    model.configure(group, count=4, genlim=1, weight=3)
    await snapshot
    first = env.reset_edge() + 1
    bresp, _, _, cycles = await access
    env.log.info("reset released at edge %d, write accepted at %s, first head at %d",
                 env.reset_edge(), cycles, env.packets[0].head_cycle)
    assert bresp == OKAY
    assert env.packets[0].head_cycle == first, "head offered in the first cycle after reset not accepted there"
    assert await read_ok(env, beats.group_reg(group, beats.CFG)) == word
    await env.drain()
    await env.wait_quiet(100)
    await check_status(env, model, [group], "first cycle after reset")
    await finish(env, board)


@cocotb.test()
async def test_simultaneous_read_write(dut):
    env, model, board = await setup(dut, seed=27)
    group = 2
    cfg = beats.group_reg(group, beats.CFG)
    mask = beats.group_reg(group, beats.BID_MASK)
    old = await read_ok(env, cfg)
    words = [beats.cfg_word(3, 2, 5), beats.cfg_word(6, 1, 7), beats.cfg_word(2, 0, 1)]
    for word in words:
        bresp, rdata, rresp, cycles = await env.csr_raw(write=(cfg, word), read=cfg)
        assert bresp == OKAY and rresp == OKAY
        env.log.info("same-register write and read: handshakes %s, read %#x", cycles, rdata)
        write_cycle = max(cycles["aw"], cycles["w"])
        if cycles["ar"] <= write_cycle:
            assert rdata == old, f"read with the write returned {rdata:#x}, value before was {old:#x}"
        else:
            assert rdata == word, f"read after the write returned {rdata:#x}, expected {word:#x}"
        assert await read_ok(env, cfg) == word
        old = word

    # Write to one register while reading another
    bresp, rdata, rresp, _ = await env.csr_raw(write=(mask, 0x1234), read=cfg)
    assert (bresp, rdata, rresp) == (OKAY, old, OKAY)
    assert await read_ok(env, mask) == 0x1234
    model.configure(group, count=2, genlim=0, weight=1, bid_mask=0x1234)
    await finish(env, board, quiet=50)


@cocotb.test()
async def test_quiet_after_cfg_write(dut):
    env, model, board = await setup(dut, seed=28)
    rng = new_rng(28)
    feed = Feed(env)
    group = 9 % env.groups
    await feed.snapshot(group, full_book(rng))
    await env.drain()
    await env.wait_quiet(100)
    latest = {}
    for quote in env.quotes_of(group):
        latest[quote.entry] = quote
    bids = [entry for entry, quote in latest.items() if not quote.delete and entry % 2 == beats.BID]
    assert bids, "the snapshot produced no implied bid"
    instr = bids[0] // 2

    # A mask write must be followed by its launch and its delete before a
    # short quiet period can end
    mark_launch = len(env.launches)
    mark_quote = len(env.quotes)
    mask = 0x1FFFFF & ~(1 << instr)
    addr = beats.group_reg(group, beats.BID_MASK)
    assert await write_and_configure(env, model, board, group, addr, mask, bid_mask=mask) == OKAY
    await env.wait_quiet(1)
    launched = [cycle for cycle, g in env.launches[mark_launch:] if g == group]
    assert launched, "quiet before the launch that the mask write causes"
    deletes = [q for q in env.quotes[mark_quote:] if q.group == group and q.entry == bids[0]]
    assert deletes and deletes[0].delete, f"quiet before the delete of entry {bids[0]}"

    # An unchanged CFG value still causes a launch
    mark_launch = len(env.launches)
    cfg = beats.group_reg(group, beats.CFG)
    assert await env.csr_write(cfg, await read_ok(env, cfg)) == OKAY
    await env.wait_quiet(1)
    assert any(g == group for _, g in env.launches[mark_launch:]), "no launch after an unchanged CFG write"
    board.close_window(group)
    await finish(env, board, quiet=50)


@cocotb.test()
async def test_read_as_accepted(dut):
    env, model, board = await setup(dut, seed=29)
    rng = new_rng(29)
    group = 5 % env.groups
    cfg = beats.group_reg(group, beats.CFG)
    mask = beats.group_reg(group, beats.ASK_MASK)

    # A read offered d cycles from a write of the same register sees the new
    # value only when it is accepted after the write, even though R comes
    # two cycles after acceptance
    problems = []
    old_cfg = await read_ok(env, cfg)
    old_mask = await read_ok(env, mask)
    for distance in range(-3, 4):
        fields = beats.cfg_fields(old_cfg)
        next_cfg = beats.cfg_word(rng.randint(2, 6), rng.randint(0, 2), fields["weight"] % 8 + 1)
        for addr, new in ((cfg, next_cfg), (mask, old_mask ^ (1 << rng.randrange(21)))):
            old = old_cfg if addr == cfg else old_mask
            write_cycle = env.cycle + 12
            rdata = await timed_access(env, write_cycle, write=(addr, new), read=addr,
                                       read_at=write_cycle + distance)
            expect = old if distance <= 0 else new
            if rdata != expect:
                problems.append(f"{addr:#05x}: read {distance:+d} cycles from the write returned {rdata:#x}, "
                                f"expected {expect:#x} (old {old:#x}, new {new:#x})")
            if addr == cfg:
                old_cfg = new
            else:
                old_mask = new
    fields = beats.cfg_fields(old_cfg)
    model.configure(group, count=fields["count"], genlim=fields["genlim"], weight=fields["weight"],
                    ask_mask=old_mask)
    assert not problems, "; ".join(problems)
    assert await read_ok(env, cfg) == old_cfg and await read_ok(env, mask) == old_mask
    env.check()


@cocotb.test()
async def test_status_per_row(dut):
    env, model, board = await setup(dut, seed=30)
    group = 10 % env.groups
    half = 0x80000000
    counts = {name: 0 for name in beats.CAUSE_REGS.values()}
    status = {"STATE": beats.STATE_STALE, "EXPECTED": 0, "LAST": 0}
    problems = []

    async def row(text, seq, state, counter=None, commit=False, beat_list=None, **flags):
        env.log.info("row: %s, sequence %#x", text, seq)
        if beat_list is not None:
            await env.send_beats(beat_list)
        else:
            await env.send_update(group, seq % 6, seq & 1, 99000 + 10 * (seq % 6) + 3 * (seq & 1), 4, seq, **flags)
        await env.drain()
        await env.wait_quiet(30)
        # EXPECTED follows every event, LAST only the commits
        if commit or counter == "GAPS":
            status["EXPECTED"] = (seq + 1) & beats.MASK32
        if commit:
            status["LAST"] = seq & beats.MASK32
        status["STATE"] = state
        if counter:
            counts[counter] += 1
        observed = {name: await env.group_reg(group, getattr(beats, name)) for name in status}
        observed.update({name: await env.group_reg(group, beats.GROUP_REGS[name][0]) for name in counts})
        wanted = dict(status, **counts)
        wrong = [f"{name} {observed[name]:#x} (expected {wanted[name]:#x})"
                 for name in wanted if observed[name] != wanted[name]]
        if wrong:
            problems.append(f"{text}: " + ", ".join(wrong))
            env.log.error("%s: %s", text, ", ".join(wrong))
        model_view = (model.state(group), model.expected(group), model.last(group))
        assert model_view == (status["STATE"], status["EXPECTED"], status["LAST"]), (
            f"{text}: the model has {model_view}, the table gives {status}"
        )

    STALE, SYNC, LIVE = beats.STATE_STALE, beats.STATE_SYNC, beats.STATE_LIVE

    # STALE without history
    await row("STALE, plain update", 100, STALE, "STALE")
    await row("STALE, snapshot flag without start", 100, STALE, "STALE", snapshot=True, end=True)
    await row("STALE, first snapshot start", 100, SYNC, commit=True, snapshot=True, start=True)

    # SYNC
    await row("SYNC, in sequence in the snapshot", 101, SYNC, commit=True, snapshot=True)
    await row("SYNC, in sequence without the flag", 102, SYNC, commit=True)
    await row("SYNC, old", 101, SYNC, "DUPLICATES", snapshot=True)
    await row("SYNC, snapshot start at the last event", 102, SYNC, "DUPLICATES", snapshot=True, start=True)
    await row("SYNC, error flag", 103, SYNC, "ERRORS", snapshot=True, error=True)
    await row("SYNC, lone tail", 103, SYNC, "FRAMING", beat_list=[(beats.tail(103), 1, group)])
    await row("SYNC, snapshot end", 103, LIVE, commit=True, snapshot=True, end=True)

    # LIVE
    await row("LIVE, in sequence", 104, LIVE, commit=True)
    await row("LIVE, snapshot and end flags without start", 105, LIVE, commit=True, snapshot=True, end=True)
    await row("LIVE, old", 100, LIVE, "DUPLICATES")
    await row("LIVE, old by exactly 2^31", 106 + half, LIVE, "DUPLICATES")
    await row("LIVE, snapshot start at the last event", 105, LIVE, "DUPLICATES", snapshot=True, start=True, end=True)
    await row("LIVE, error flag", 106, LIVE, "ERRORS", error=True)
    await row("LIVE, TDEST change", 106, LIVE, "FRAMING",
              beat_list=[(beats.head(0, 0, 99000, 4), 0, group), (beats.tail(106), 1, (group + 1) % env.groups)])
    await row("LIVE, new snapshot start", 110, SYNC, commit=True, snapshot=True, start=True)

    # SYNC gap, then STALE with history
    await row("SYNC, gap", 113, STALE, "GAPS", snapshot=True)
    await row("STALE, snapshot start at the gap", 113, STALE, "DUPLICATES", snapshot=True, start=True)
    await row("STALE, snapshot start before the gap", 112, STALE, "DUPLICATES", snapshot=True, start=True, end=True)
    await row("STALE, expected sequence", 111, STALE, "STALE")
    await row("STALE, snapshot start and end after the gap", 114, LIVE, commit=True, snapshot=True, start=True,
              end=True)

    # LIVE gap, rebuilt from SYNC
    await row("LIVE, gap", 118, STALE, "GAPS")
    await row("STALE, snapshot start after the gap", 119, SYNC, commit=True, snapshot=True, start=True)
    await row("SYNC, newer snapshot start", 125, SYNC, commit=True, snapshot=True, start=True)
    await row("SYNC, newer snapshot start and end", 126, LIVE, commit=True, snapshot=True, start=True, end=True)

    assert not problems, f"{len(problems)} rows wrong, first: {problems[0]}"
    await check_status(env, model, [group], "state table rows")
    await finish(env, board)


@cocotb.test()
async def test_gap_at_window_edge(dut):
    env, model, board = await setup(dut, seed=31)
    group = 11 % env.groups
    feed = Feed(env, first=0x72)
    await feed.update(group, 0, beats.BID, 99000, 4, snapshot=True, start=True, end=True)
    await env.drain()
    await env.wait_quiet(30)

    # The last event is 0x72. Exactly 2^31 after it is old, so the stamp
    # never jumps by the ambiguous half window
    edge = 0x80000072
    await env.send_update(group, 1, beats.BID, 99000, 4, edge)
    await env.drain()
    await env.wait_quiet(30)
    assert env.packets[-1].outcome == "duplicate"
    assert await env.group_reg(group, beats.STATE) == beats.STATE_LIVE
    assert await env.group_reg(group, beats.DUPLICATES) == 1

    # One less is the farthest gap
    far = edge - 1
    await env.send_update(group, 1, beats.BID, 99000, 4, far)
    await env.drain()
    await env.wait_quiet(30)
    assert env.packets[-1].outcome == "gap"
    assert await env.group_reg(group, beats.STATE) == beats.STATE_STALE
    assert await env.group_reg(group, beats.EXPECTED) == far + 1
    assert await env.group_reg(group, beats.LAST) == 0x72
    assert await env.group_reg(group, beats.GAPS) == 1

    # The next snapshot after the gap rebuilds the group
    await env.send_update(group, 1, beats.BID, 99000, 4, far + 1, snapshot=True, start=True, end=True)
    await env.drain()
    await env.wait_quiet(30)
    assert await env.group_reg(group, beats.STATE) == beats.STATE_LIVE
    assert await env.group_reg(group, beats.EXPECTED) == far + 2
    await check_status(env, model, [group], "gap at the window edge")
    await finish(env, board, quiet=50)
