# OUT_SEQ writes that meet the picks of a republished snapshot

import cocotb

from book import beats
from book.beats import BID, ENTRIES, LIVE, MASK32
from book.env import cycles, open_env
from book.scoreboard import LATE_PICKS

GROUP = 1

# Edges from the REPUBLISH handshake to the OUT_SEQ one. Two is the closest
# pair, because the port takes no write while the first one's response
# waits, and 22 reaches past the tenth snapshot entry at one pick every two
# cycles.
DISTANCES = range(2, 23)


def full_book(group):
    """Two levels on every book side of the group."""
    orders = []
    for entry in range(ENTRIES):
        instr, side = entry >> 1, entry & 1
        best = 1000 + 10 * instr + group + (0 if side == BID else 1)
        step = -1 if side == BID else 1
        for level in range(2):
            orders.append((None, instr, side, best + step * level, 5 + entry + 3 * level))
    return orders


async def live_and_enabled(env, group):
    """The group LIVE on a full book, then enabled alone, which sends its
    snapshot from OUT_SEQ + 1."""
    env.snapshot(group, full_book(group))
    await env.quiesce()
    assert env.model.state(group) == LIVE
    since = len(env.updates)
    await env.write_reg(beats.PUBLISH_ENABLE, 1 << group)
    await env.quiesce()
    sent = group_updates(env, group, since)
    assert len(sent) == ENTRIES and all(update.snapshot for update in sent), \
        f"the enable of LIVE group {group} sent {len(sent)} updates, one snapshot expected"


def group_updates(env, group, since=0):
    return [update for _, update in env.updates[since:] if update.group == group]


def last_seen(env, group):
    sent = group_updates(env, group)
    return sent[-1].seq if sent else env.scoreboard.out_seq(group)


def numbering_splits(updates, before, written, write_edge):
    """Every count k of leading updates that may keep the numbering from
    before the write while the rest count from the written value. An
    update on the port by the cycle after the write was picked before the
    write took effect and must be among the k, and at most LATE_PICKS of
    the k may be offered later."""
    seqs = [update.seq for update in updates]
    splits = []
    for k in range(len(updates) + 1):
        old = all(seqs[i] == (before + 1 + i) & MASK32 for i in range(k))
        new = all(seqs[i] == (written + 1 + i - k) & MASK32 for i in range(k, len(seqs)))
        early = all(i < k for i, update in enumerate(updates) if update.offered <= write_edge + 1)
        late = sum(update.offered > write_edge + 1 for update in updates[:k])
        if old and new and early and late <= LATE_PICKS:
            splits.append(k)
    return splits


async def republish_then_out_seq(env, group, distance, choose):
    """REPUBLISH of the group, then OUT_SEQ written distance edges after
    it with choose(last sequence seen on m_axis_tob). Returns a line for
    the log and whether an update under the old numbering left after the
    write was accepted."""
    out_seq = beats.group_reg(group, beats.G_OUT_SEQ)
    before = env.scoreboard.out_seq(group)
    since = len(env.updates)
    chosen = {}

    def value():
        chosen["seen"] = last_seen(env, group)
        chosen["written"] = choose(chosen["seen"]) & MASK32
        return chosen["written"]

    # Both writes queued ahead, so that each is offered at its own edge
    start = env.edge + 4
    republish = cocotb.start_soon(env.access_raw(write=(beats.REPUBLISH, 1 << group), at=start))
    await env.wait_cycles(1)
    bresp, _, _, edges = await env.access_raw(write=(out_seq, value), at=start + distance)
    assert bresp == beats.RESP_OKAY
    republish_bresp, _, _, republish_edges = await republish
    assert republish_bresp == beats.RESP_OKAY
    republished, written_at = republish_edges["aw"], edges["aw"]
    assert (republished, written_at) == (start, start + distance), \
        f"writes offered at edges {start} and {start + distance} taken at {republished} and {written_at}"

    await env.quiesce()
    sent = group_updates(env, group, since)
    entries = [update.entry for update in sent if update.snapshot]
    assert entries == list(range(ENTRIES)) and len(sent) == ENTRIES, \
        f"distance {distance}: {len(sent)} updates, entries {entries}, one whole snapshot expected"

    written = chosen["written"]
    splits = numbering_splits(sent, before, written, written_at)
    shown = ", ".join(f"{update.seq:#x} offered {update.offered}" for update in sent[:14])
    assert splits, (f"REPUBLISH at edge {republished}, OUT_SEQ {written:#x} at edge {written_at} "
                    f"(OUT_SEQ {before:#x} before, last seen {chosen['seen']:#x}): the sequences fit "
                    f"neither numbering. First updates: {shown}")

    register = await env.read_reg(out_seq)
    expected = {(written + len(sent) - k) & MASK32 if k < len(sent) else written for k in splits}
    assert register in expected, f"OUT_SEQ reads {register:#x} after the snapshot, expected {expected}"
    await env.check_all(groups=[group], depth=False)

    k = splits[-1]
    raced = any(update.edge > written_at for update in sent[:k])
    late = sum(update.offered > written_at + 1 for update in sent[:k])
    around = ", ".join(f"{update.seq:#x} at {update.offered - written_at:+d}"
                       for update in sent[max(0, k - 3):k + 2])
    line = (f"distance {distance:2d}, REPUBLISH at edge {republished}, OUT_SEQ at edge {written_at}: "
            f"last seen {chosen['seen']:#x}, wrote {written:#x}, "
            f"{k} updates before the switch, {late} of them offered after the write took effect "
            f"(sequence at offer edge from the write: {around})")
    return line, raced


async def sweep(env, name, choose):
    await live_and_enabled(env, GROUP)
    raced = 0
    for distance in DISTANCES:
        line, hit = await republish_then_out_seq(env, GROUP, distance, choose)
        env.log.info("%s value, %s", name, line)
        raced += hit

        # A new best bid on one side, so that each snapshot differs
        env.add(GROUP, distance % beats.INSTRUMENTS, BID, 2000 + distance, 1)
        await env.quiesce()

    # Some write must land while an update picked before it was still on its
    # way, or the sweep missed the race
    assert raced, f"{name} value: no update under the old numbering left after its OUT_SEQ write"
    await env.check_all(groups=[GROUP])
    env.finish()


@cocotb.test(timeout_time=cycles(300000), timeout_unit="ns")
async def test_out_seq_of_last_update_in_republish(dut):
    """After each reset the group goes LIVE and its enable sends 0x01 to
    0x2a. A republish then sends 0x2b, 0x2c and so on, and OUT_SEQ is
    written with 0x2c, at a new distance after each reset. The entries
    picked before the write keep their numbers and the later ones count on
    from 0x2d."""
    env = await open_env(dut, seed=91, enable=False)
    raced = 0
    for distance in DISTANCES:
        if distance != DISTANCES[0]:
            await env.reset()
        await live_and_enabled(env, GROUP)
        assert env.scoreboard.out_seq(GROUP) == ENTRIES
        line, hit = await republish_then_out_seq(env, GROUP, distance, lambda seen: 0x2C)
        env.log.info("0x2c, %s", line)
        raced += hit
    assert raced, "no update under the old numbering left after its OUT_SEQ write"
    await env.check_all(groups=[GROUP])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_out_seq_far_value_in_republish(dut):
    env = await open_env(dut, seed=92, enable=False)
    await sweep(env, "far", lambda seen: seen + 0x80000000)


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_out_seq_older_value_in_republish(dut):
    env = await open_env(dut, seed=93, enable=False)
    await sweep(env, "older", lambda seen: seen - 5)


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_out_seq_last_seen_value_in_republish(dut):
    env = await open_env(dut, seed=94, enable=False)
    await sweep(env, "last seen", lambda seen: seen)


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_out_seq_next_value_in_republish(dut):
    env = await open_env(dut, seed=95, enable=False)
    await sweep(env, "next", lambda seen: seen + 1)
