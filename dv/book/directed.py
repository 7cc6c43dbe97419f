# Helpers of the directed builder tests

from book import beats
from book.beats import ENTRIES, LIVE, STALE, SYNC
from book.model import HASH_ROWS, bucket_index, group_mix

# Cycles from a tail to the update it causes, with room for a split and the
# second operation of a price-changing MODIFY
PUBLISH_LIMIT = 64

# Cycles without an update after which a message is taken to have published
# nothing
SILENT_CYCLES = 48


def colliding_ids(bucket_bits, bucket0, bucket1, count, rng, avoid=(), group=0):
    """IDs of a group whose bank 0 bucket is bucket0 and bank 1 bucket is
    bucket1.

    Each index bit is a parity of the ID, XORed with a group bit in the top
    four, so the IDs of one bucket pair are the solutions of 2 x bucket_bits
    linear equations over GF(2). We reduce the equations and fill the free
    bits at random, then check every ID with the model's hash."""
    mix = group_mix(group, bucket_bits)
    pivots = []
    for row in range(bucket_bits):
        for bank, target in ((0, bucket0 ^ mix), (1, bucket1 ^ mix)):
            mask, value = HASH_ROWS[row][bank], (target >> row) & 1
            for bit, pivot_mask, pivot_value in pivots:
                if mask >> bit & 1:
                    mask ^= pivot_mask
                    value ^= pivot_value
            if not mask:
                if value:
                    raise ValueError(f"no ID hashes to buckets {bucket0} and {bucket1}")
                continue
            bit = mask.bit_length() - 1
            pivots = [(b, m ^ mask, v ^ value) if m >> bit & 1 else (b, m, v) for b, m, v in pivots]
            pivots.append((bit, mask, value))

    pivot_bits = {bit for bit, _, _ in pivots}
    free = [bit for bit in range(64) if bit not in pivot_bits]
    found = []
    seen = set(avoid)
    while len(found) < count:
        order_id = sum(1 << bit for bit in free if rng.random() < 0.5)
        for bit, mask, value in pivots:
            parity = bin(order_id & mask & ~(1 << bit)).count("1") & 1
            order_id |= (value ^ parity) << bit
        if order_id == 0 or order_id in seen:
            continue
        assert bucket_index(order_id, 0, bucket_bits, group) == bucket0
        assert bucket_index(order_id, 1, bucket_bits, group) == bucket1
        seen.add(order_id)
        found.append(order_id)
    return found


class EngineView:
    """The engine's group state machine and book, fed with the updates that
    leave m_axis_tob, so a test can see what a connected engine would quote."""

    def __init__(self, env):
        groups = env.groups
        self.state = [STALE] * groups
        self.history = [False] * groups
        self.last = [0] * groups
        self.book = [[(0, 0)] * ENTRIES for _ in range(groups)]
        self.changes = [[] for _ in range(groups)]
        self.updates = [[] for _ in range(groups)]
        env.on_update(self._update)

    def _update(self, update, kind):
        group = update.group
        self.updates[group].append((update, kind))
        seq = update.seq
        before = self.state[group]
        after_last = not self.history[group] or beats.serial_after(seq, self.last[group])
        if update.snapshot and update.start:
            if after_last:
                self.book[group] = [(0, 0)] * ENTRIES
                self._commit(group, update)
                self.state[group] = LIVE if update.end else SYNC
        elif before == STALE:
            pass
        elif seq == (self.last[group] + 1) & beats.MASK32:
            self._commit(group, update)
            if before == SYNC and update.snapshot and update.end:
                self.state[group] = LIVE
        elif after_last:
            self.state[group] = STALE
            self.last[group] = seq
        if self.state[group] != before:
            self.changes[group].append((update.edge, self.state[group]))

    def _commit(self, group, update):
        self.book[group][update.entry] = update.value
        self.last[group] = update.seq
        self.history[group] = True

    def check_live(self, env, group):
        """The engine quotes the model's top of book of the group."""
        assert self.state[group] == LIVE, \
            f"group {group}: the engine is {beats.STATE_NAMES[self.state[group]]}, not LIVE"
        tops = [tuple(env.model.top(group, entry)) for entry in range(ENTRIES)]
        wrong = [(entry, self.book[group][entry], tops[entry]) for entry in range(ENTRIES)
                 if self.book[group][entry] != tops[entry]]
        assert not wrong, f"group {group}: the engine's book differs from the model's tops " \
                          f"(entry, engine, model): {wrong[:8]}"


def updates_since(view, group, edge):
    return [(update, kind) for update, kind in view.updates[group] if update.edge > edge]


async def publish_one(env, view, message, entry, before, limit=PUBLISH_LIMIT):
    """Wait for one message with the publisher idle, and check what it
    published: one change update of its entry with the model's top after the
    message when that top moved, and nothing at all when it did not. Returns
    the update or None."""
    await message.wait()
    group = message.group
    tail = message.tail_edge
    after = tuple(env.model.top(group, entry))
    if after != before:
        await env.wait_for(lambda: updates_since(view, group, tail), limit,
                           f"update of group {group} entry {entry} after {message}")
        await env.wait_cycles(16)
        sent = updates_since(view, group, tail)
        assert len(sent) == 1, f"{message}: {len(sent)} updates, one expected: " + \
            ", ".join(str(update) for update, _ in sent)
        update, kind = sent[0]
        assert kind == "change" and update.entry == entry and update.value == after, \
            f"{message}: published {update}, the model's top of entry {entry} is {after}"
        return update
    await env.wait_cycles(SILENT_CYCLES)
    sent = updates_since(view, group, tail)
    assert not sent, f"{message} left the top at {after} but published " + \
        ", ".join(str(update) for update, _ in sent)
    return None


async def check_state(env, group, state):
    """STATE of the group, and its RECOVERY bit, as the case expects and as
    the model has them."""
    model_state = env.model.state(group)
    assert model_state == state, \
        f"group {group}: the model is {beats.STATE_NAMES[model_state]}, the case needs {beats.STATE_NAMES[state]}"
    value = await env.read_reg(beats.group_reg(group, beats.G_STATE))
    assert value & 3 == state, f"group {group}: STATE reads {value}, expected {state}"
    recovery = await env.read_reg(beats.RECOVERY)
    assert (recovery >> group & 1) == (state == STALE), \
        f"group {group}: RECOVERY reads {recovery:#x} in {beats.STATE_NAMES[state]}"


async def check_error(env, group, code, count=1):
    """The group's counter of an order or level error, its sticky bit and
    the group STALE, each against the case and the model."""
    assert env.model.counter(group, code) == count, \
        f"group {group}: the model counts {env.model.counter(group, code)} {beats.CODE_NAMES[code]}, " \
        f"the case needs {count}"
    value = await env.read_reg(beats.counter_reg(group, code))
    assert value == count, f"group {group}: {beats.CODE_NAMES[code]} reads {value}, expected {count}"
    sticky = await env.read_reg(beats.STICKY)
    assert sticky >> code & 1, f"STICKY reads {sticky:#x}, bit {code} ({beats.CODE_NAMES[code]}) clear"
    await check_state(env, group, STALE)


def expect(message, outcome):
    """The model's verdict on an accepted message is the one the case was
    built for, so the stimulus does what the test claims."""
    assert message.outcome == outcome, \
        f"{message}: the model gives {message.outcome}, the case was built for {outcome}"


async def live_group(env, group, book=None):
    """Take a group LIVE through a snapshot of book ({entry: [(price, qty)]},
    empty by default) and wait for it to be applied."""
    message = env.snapshot_book(group, book or {})
    await message.wait()
    expect(message, "applied")
    assert env.model.state(group) == LIVE
    return message


async def settle(env, groups=None, depth=True, sides=None):
    """Quiesce and run the final checks on the given groups."""
    await env.quiesce()
    await env.check_all(depth=depth, sides=sides, groups=groups)
