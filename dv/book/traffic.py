# Market-by-order traffic for the builder's random and end-to-end tests

from collections import defaultdict

from book import beats
from book.beats import ADD, BID, EXECUTE, MODIFY, STALE
from book.model import HASH_ROWS, bucket_index

QTY_MAX = 0xFFFFFF


# Order IDs that share buckets

def kernel_basis(rows):
    """Basis of the IDs that every row maps to parity 0, over GF(2)."""
    reduced = []
    for row in rows:
        for other, pivot in reduced:
            if row >> pivot & 1:
                row ^= other
        if not row:
            continue
        pivot = row.bit_length() - 1
        reduced = [(other ^ row if other >> pivot & 1 else other, p) for other, p in reduced]
        reduced.append((row, pivot))
    pivots = {pivot for _, pivot in reduced}
    basis = []
    for free in range(64):
        if free in pivots:
            continue
        vector = 1 << free
        for row, pivot in reduced:
            if row >> free & 1:
                vector ^= 1 << pivot
        basis.append(vector)
    return basis


def bucket_rows(banks, bucket_bits):
    return [HASH_ROWS[row][bank] for bank in banks for row in range(bucket_bits)]


def bucket_family(rng, base, banks, count, bucket_bits, group=0):
    """count distinct IDs, base first, that share the bucket of base in
    every bank of banks when sent in the given group. The hash is linear
    in the ID, so base XOR a kernel vector keeps it. The group moves every
    member alike, so a family shares its buckets only within one group."""
    basis = kernel_basis(bucket_rows(banks, bucket_bits))
    family = [base]
    while len(family) < count:
        offset = 0
        for vector in rng.sample(basis, 3):
            offset ^= vector
        if offset and base ^ offset not in family:
            family.append(base ^ offset)
    for bank in banks:
        want = bucket_index(base, bank, bucket_bits, group)
        assert all(bucket_index(member, bank, bucket_bits, group) == want for member in family)
    return family


# Prices

def reference_prices(group, offset=0):
    """Mid price of every instrument of a group, spreads priced front minus back."""
    outright = [100000 + offset + 1000 * (group % 3) - 8 * k for k in range(6)]
    pairs = [(i, j) for i in range(6) for j in range(i + 1, 6)]
    return outright + [outright[i] - outright[j] for i, j in pairs]


class FeedGroup:
    """What the feed knows of one group's orders."""

    def __init__(self):
        self.orders = {}
        self.sides = defaultdict(dict)

    def add(self, order_id, instr, side, price, qty):
        self.orders[order_id] = [instr, side, price, qty]
        self.sides[beats.entry_of(instr, side)][order_id] = self.orders[order_id]

    def remove(self, order_id):
        instr, side, _, _ = self.orders.pop(order_id)
        del self.sides[beats.entry_of(instr, side)][order_id]

    def entries(self):
        return [entry for entry, orders in self.sides.items() if orders]

    def ranked(self, entry):
        """Orders of a book side, best price first."""
        side = entry & 1
        orders = self.sides[entry]
        return sorted(orders, key=lambda order_id: orders[order_id][2] * (-1 if side == BID else 1))

    def best(self, entry):
        ranked = self.ranked(entry)
        if not ranked:
            return None
        return self.orders[ranked[0]][2]

    def snapshot_orders(self):
        return [(order_id, instr, side, price, qty)
                for order_id, (instr, side, price, qty) in sorted(self.orders.items(),
                                                                  key=lambda item: beats.entry_of(*item[1][:2]))]


def tob_ready_pattern(rng, busy=0.85, stall_every=1500, stall_longest=300):
    """m_axis_tob TREADY: random cycles low, and a long stall now and then."""
    stalls = {}

    def ready(edge):
        window = edge // stall_every
        if window not in stalls:
            start = window * stall_every + rng.randrange(stall_every)
            stalls[window] = (start, start + rng.randint(20, stall_longest))
        start, end = stalls[window]
        if start <= edge < end:
            return False
        return rng.random() < busy

    return ready


ERROR_KINDS = ("gap", "old", "opcode", "instrument", "zero_qty", "tail_dest", "lost_tail", "upstream",
               "duplicate_id", "unknown_id", "wrong_side", "over_execute")


class Traffic:
    """Queues a realistic mix on a BookEnv: adds and deletes, reprices of
    the top, sweeps, bursts on one book side, snapshots, and now and then
    an error. A group that the model shows STALE gets a snapshot of the
    feed's orders after a short delay, as software would ask for one."""

    def __init__(self, env, rng, groups, instruments=None, error_rate=0.01, snapshot_rate=0.002,
                 max_orders=120, band=24, deep=(), idle=0.2, queue_beats=4, ceilings=None,
                 price_offset=0, weights=None):
        self.env = env
        self.rng = rng
        self.groups = list(groups)
        self.weights = list(weights) if weights else [1] * len(self.groups)
        self.feed = {group: FeedGroup() for group in self.groups}
        self.instruments = {group: list(instruments[group]) if instruments else list(range(21))
                            for group in self.groups}
        self.reference = {group: reference_prices(group, price_offset) for group in self.groups}
        self.error_rate = error_rate
        self.snapshot_rate = snapshot_rate
        self.max_orders = max_orders
        self.band = band
        self.deep = set(deep)
        self.idle = idle
        self.queue_beats = queue_beats
        self.ceilings = dict(ceilings or {})
        self.recovery_due = {}
        self.snapshot_end = {}
        self.pause_recovery = False
        self.stopped = False
        self.counts = defaultdict(int)
        self.next_id = rng.randrange(1 << 40) << 12
        self.ids_anywhere = []

    # IDs, prices and quantities

    def new_id(self, group):
        roll = self.rng.random()
        if roll < 0.03 and self.ids_anywhere:
            order_id = self.rng.choice(self.ids_anywhere)
            if order_id not in self.feed[group].orders:
                return order_id
        if roll < 0.3:
            while True:
                order_id = self.rng.getrandbits(64)
                if order_id not in self.feed[group].orders:
                    break
        else:
            self.next_id += 1
            order_id = self.next_id
        self.ids_anywhere.append(order_id)
        if len(self.ids_anywhere) > 256:
            self.ids_anywhere.pop(0)
        return order_id

    def price(self, group, entry, depth=None):
        instr, side = beats.split_entry(entry)
        deep = (group, entry) in self.deep
        band = 2 * self.band if deep else self.band
        if depth is None and deep and self.rng.random() < 0.5:
            depth = self.rng.randrange(band)
        elif depth is None:
            depth = min(int(self.rng.expovariate(1 / 5)), band - 1)
        mid = self.reference[group][instr]
        return mid - 1 - depth if side == BID else mid + 1 + depth

    def quantity(self):
        roll = self.rng.random()
        if roll < 0.02:
            return self.rng.randint(0x800000, QTY_MAX)
        if roll < 0.1:
            return self.rng.randint(1000, 50000)
        return self.rng.randint(1, 500)

    def pick_entry(self, group):
        deep = [entry for g, entry in self.deep if g == group]
        if deep and self.rng.random() < 0.3:
            return self.rng.choice(deep)
        instr = self.rng.choice(self.instruments[group])
        return beats.entry_of(instr, self.rng.randrange(2))

    def options(self):
        options = {}
        if self.rng.random() < self.idle:
            options["idle"] = self.rng.choice((1, 1, 2, 3, 5, 8, 20))
        if self.rng.random() < 0.05:
            options["tail_idle"] = self.rng.randint(1, 6)
        if self.rng.random() < 0.05:
            options["head_reserved"] = self.rng.randrange(1, 16)
            options["tail_reserved"] = self.rng.getrandbits(87)
        return options

    # Messages that keep the feed's book consistent

    def add(self, group, entry=None, price=None, qty=None, **options):
        entry = self.pick_entry(group) if entry is None else entry
        instr, side = beats.split_entry(entry)
        price = self.price(group, entry) if price is None else price
        qty = self.quantity() if qty is None else qty
        order_id = self.new_id(group)
        self.feed[group].add(order_id, instr, side, price, qty)
        self.counts["add"] += 1
        return self.env.add(group, instr, side, price, qty, order_id=order_id, **options)

    def delete(self, group, order_id, **options):
        instr, side, _, _ = self.feed[group].orders[order_id]
        self.feed[group].remove(order_id)
        self.counts["delete"] += 1
        return self.env.delete(group, order_id, instr=instr, side=side, **options)

    def execute(self, group, order_id, qty, **options):
        order = self.feed[group].orders[order_id]
        instr, side = order[0], order[1]
        if qty >= order[3]:
            qty = order[3]
            self.feed[group].remove(order_id)
        else:
            order[3] -= qty
        self.counts["execute"] += 1
        return self.env.execute(group, order_id, qty, instr=instr, side=side, **options)

    def modify(self, group, order_id, price, qty, **options):
        order = self.feed[group].orders[order_id]
        self.counts["modify" if price == order[2] else "reprice"] += 1
        order[2], order[3] = price, qty
        return self.env.modify(group, order_id, price, qty, instr=order[0], side=order[1], **options)

    def random_order(self, group, entry=None):
        book = self.feed[group]
        if entry is None:
            entries = book.entries()
            if not entries:
                return None
            entry = self.rng.choice(entries)
        orders = list(book.sides[entry])
        return self.rng.choice(orders) if orders else None

    def reprice_top(self, group):
        book = self.feed[group]
        entries = book.entries()
        if not entries:
            return self.add(group)
        entry = self.rng.choice(entries)
        order_id = book.ranked(entry)[0]
        instr, side, price, qty = book.orders[order_id]
        step = self.rng.choice((1, 1, 2, 3))
        better = self.rng.random() < 0.5
        if better:
            price = price + step if side == BID else price - step
        else:
            price = price - step * 3 if side == BID else price + step * 3
        if self.rng.random() < 0.3:
            qty = self.quantity()
        self.counts["reprice_top"] += 1
        return self.modify(group, order_id, price, qty, **self.options())

    def sweep(self, group):
        """Executions taking the best orders of one book side, over several
        levels, the last one in part."""
        book = self.feed[group]
        entries = book.entries()
        if not entries:
            return self.add(group)
        entry = self.rng.choice(entries)
        ranked = book.ranked(entry)[:self.rng.randint(2, 8)]
        message = None
        for index, order_id in enumerate(ranked):
            qty = book.orders[order_id][3]
            if index == len(ranked) - 1 and qty > 1:
                qty = self.rng.randint(1, qty - 1)
            message = self.execute(group, order_id, qty)
        self.counts["sweep"] += 1
        return message

    def burst(self, group):
        entry = self.pick_entry(group)
        message = None
        for _ in range(self.rng.randint(8, 24)):
            orders = list(self.feed[group].sides[entry])
            roll = self.rng.random()
            if not orders or roll < 0.5:
                message = self.add(group, entry)
            elif roll < 0.7:
                message = self.delete(group, self.rng.choice(orders))
            elif roll < 0.85:
                order_id = self.rng.choice(orders)
                message = self.modify(group, order_id, self.feed[group].orders[order_id][2], self.quantity())
            else:
                order_id = self.feed[group].ranked(entry)[0]
                order = self.feed[group].orders[order_id]
                message = self.modify(group, order_id, self.price(group, entry), order[3])
        self.counts["burst"] += 1
        return message

    def ordinary(self, group):
        book = self.feed[group]
        count = len(book.orders)
        limit = self.ceilings[group] + 10 if group in self.ceilings else self.max_orders
        roll = self.rng.random()
        if count < 8 or (roll < 0.36 and count < limit):
            return self.add(group, **self.options())
        order_id = self.random_order(group)
        if roll < 0.58 or count >= limit:
            return self.delete(group, order_id, **self.options())
        order = book.orders[order_id]
        if roll < 0.68:
            return self.execute(group, order_id, self.rng.randint(1, order[3]), **self.options())
        if roll < 0.78:
            qty = self.quantity()
            if qty == order[3]:
                qty += 1
            return self.modify(group, order_id, order[2], qty, **self.options())
        if roll < 0.88:
            return self.reprice_top(group)
        if roll < 0.92:
            return self.sweep(group)
        if roll < 0.945:
            return self.burst(group)
        if roll < 0.96:
            entry = self.pick_entry(group)
            return self.env.mark(group, *beats.split_entry(entry), **self.options())
        instr, side = order[0], order[1]
        entry = beats.entry_of(instr, side)
        return self.modify(group, order_id, self.price(group, entry), self.quantity(), **self.options())

    # Errors

    def error(self, group, kind=None):
        kind = kind or self.rng.choice(ERROR_KINDS)
        env = self.env
        book = self.feed[group]
        entry = self.pick_entry(group)
        instr, side = beats.split_entry(entry)
        self.counts["error " + kind] += 1
        if kind == "gap":
            return self.add(group, skip=self.rng.randint(1, 3))
        if kind == "old":
            return env.mark(group, instr, side, old=self.rng.randint(1, 5))
        if kind == "opcode":
            return env.send(group, self.rng.randint(5, 7), self.rng.getrandbits(64), 100, 1, instr, side)
        if kind == "instrument":
            return env.send(group, ADD, self.rng.getrandbits(64), 100, 1, self.rng.randint(21, 31), side)
        if kind == "zero_qty":
            order_id = self.random_order(group)
            opcode = self.rng.choice((ADD, MODIFY, EXECUTE))
            return env.send(group, opcode, order_id or 7, 100, 0, instr, side)
        if kind == "tail_dest":
            others = [g for g in range(env.groups) if g != group]
            return env.send(group, ADD, self.rng.getrandbits(64), 100, 1, instr, side,
                            tail_dest=self.rng.choice(others))
        if kind == "lost_tail":
            return env.send(group, ADD, self.rng.getrandbits(64), 100, 1, instr, side, lose_tail=True)
        if kind == "upstream":
            return env.send(group, ADD, self.rng.getrandbits(64), 100, 5, instr, side, error=True)
        order_id = self.random_order(group)
        if kind == "duplicate_id" and order_id is not None:
            return env.add(group, instr, side, self.price(group, entry), 5, order_id=order_id)
        if kind == "wrong_side" and order_id is not None:
            order = book.orders[order_id]
            return env.delete(group, order_id, instr=order[0], side=1 - order[1])
        if kind == "over_execute" and order_id is not None:
            order = book.orders[order_id]
            return env.execute(group, order_id, order[3] + self.rng.randint(1, 9), instr=order[0],
                               side=order[1])
        unknown = self.rng.getrandbits(64)
        while unknown in book.orders:
            unknown = self.rng.getrandbits(64)
        return env.delete(group, unknown, instr=instr, side=side)

    # Snapshots

    def snapshot(self, group):
        """The feed's whole book of a group as a snapshot. A group over its
        order ceiling first loses orders, as a real book would."""
        book = self.feed[group]
        ceiling = self.ceilings.get(group)
        if ceiling is not None:
            while len(book.orders) > max(ceiling - 10, 0):
                self.delete(group, self.rng.choice(list(book.orders)))
        message = self.env.snapshot(group, book.snapshot_orders())
        self.snapshot_end[group] = message
        self.counts["snapshot"] += 1
        return message

    def request_snapshot(self, group, delay=0):
        self.recovery_due[group] = self.env.edge + delay

    def _recovery(self):
        model = self.env.model
        edge = self.env.edge
        for group in self.groups:
            pending = self.snapshot_end.get(group)
            if pending is not None and not pending.accepted:
                continue
            if group not in self.recovery_due and model.state(group) == STALE and not self.pause_recovery:
                self.recovery_due[group] = edge + self.rng.randint(30, 400)
        for group, due in sorted(self.recovery_due.items()):
            if due <= edge and not self.pause_recovery:
                del self.recovery_due[group]
                return self.snapshot(group)
        return None

    # Running

    def step(self):
        message = self._recovery()
        if message is not None:
            return message
        group = self.rng.choices(self.groups, self.weights)[0]
        roll = self.rng.random()
        if roll < self.error_rate:
            return self.error(group)
        if roll < self.error_rate + self.snapshot_rate:
            return self.snapshot(group)
        return self.ordinary(group)

    async def run(self, cycles):
        """Queue messages for the given number of cycles, or until stop()."""
        end = self.env.edge + cycles
        self.stopped = False
        while self.env.edge < end and not self.stopped:
            if self.env.pending_beats() >= self.queue_beats:
                await self.env.wait_cycles(1)
                continue
            self.step()

    def stop(self):
        self.stopped = True
