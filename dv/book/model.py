"""Transaction-level reference model of the order-book builder."""

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
QTY_MASK = 0xFFFFFF
PUBLISH_MAX = 0xFFFFFF
AGGREGATE_MASK = (1 << 38) - 1
COUNTER_MAX = 0xFFFF

INSTRUMENTS = 21
ENTRIES = 2 * INSTRUMENTS

BID = 0
ASK = 1

# Group states
STALE = 0
SYNC = 1
LIVE = 2
STATE_NAMES = {STALE: 'STALE', SYNC: 'SYNC', LIVE: 'LIVE'}

# Opcodes
ADD = 0
MODIFY = 1
DELETE = 2
EXECUTE = 3
MARK = 4
OPCODE_NAMES = {ADD: 'ADD', MODIFY: 'MODIFY', DELETE: 'DELETE',
                EXECUTE: 'EXECUTE', MARK: 'MARK'}

# Codes of the counters and sticky bits
GAPS = 0
DUPLICATES = 1
STALE_DROPS = 2
FRAMING = 3
ERRORS = 4
DUPLICATE_ID = 5
UNKNOWN_ID = 6
OVER_EXECUTE = 7
ORDER_FULL = 8
LEVEL_FULL = 9
UNROUTED_CODE = 10
CODES = 11
CODE_NAMES = ('GAPS', 'DUPLICATES', 'STALE', 'FRAMING', 'ERRORS',
              'DUPLICATE_ID', 'UNKNOWN_ID', 'OVER_EXECUTE', 'ORDER_FULL',
              'LEVEL_FULL', 'UNROUTED')
STICKY_MASK = (1 << CODES) - 1

# AXI responses
OKAY = 0
SLVERR = 2

# Global registers
ID = 0x000
INFO = 0x004
UNROUTED = 0x008
STATUS = 0x00C
STICKY = 0x010
IRQ_ENABLE = 0x014
RECOVERY = 0x018
PUBLISH_ENABLE = 0x01C
REPUBLISH = 0x020
FREE_LEAVES = 0x024
DEPTH_SIDE = 0x030
DEPTH_CTRL = 0x034
DEPTH_PRICE = 0x038
DEPTH_QTY = 0x03C
DEPTH_QTY_HI = 0x040

# Group registers
GROUP_BASE = 0x100
GROUP_STRIDE = 0x40
G_STATE = 0x00
G_OUT_SEQ = 0x04
G_ORDER_CEILING = 0x08
G_LEAF_CEILING = 0x0C
G_ORDER_COUNT = 0x10
G_LEAF_COUNT = 0x14
G_COUNTERS = 0x18

ID_VALUE = 0x41444D30
ORDER_CEILING_MAX = 16384
DEPTH_CTRL_BUSY = 1 << 0
DEPTH_CTRL_FOUND = 1 << 1

# Table sizes
RECORDS_PER_BUCKET = 4
STASH_RECORDS = 16
LEAF_LEVELS = 16
SIDE_LEAVES = 16
SPLIT_KEEP = 8

# Rows 0 to 11 of the bucket hash, (bank 0, bank 1)
HASH_ROWS = (
    (0x2c62e4cf599c8001, 0x030b18b45aa41001),
    (0x853d4e4af80c5002, 0xaf908b0253faf002),
    (0xf070d0f857c5c007, 0x6b316134c5fee005),
    (0x6998836a2a93e00b, 0xe45c00fc47f5700b),
    (0x7968d8daccf02013, 0x709afbe3ff209011),
    (0x376a250bafb4803a, 0x8da1efd61e0b403d),
    (0xf8d37329249b4051, 0x66c346ade084c064),
    (0xb75ae8fc7656409e, 0x23dcd3b9db11b0d5),
    (0xf98700510f8f3136, 0x60489f412dc24152),
    (0x904b89eba96a928b, 0x649b1181d599a369),
    (0xf14898ccf78c5610, 0x1001635969c8b5ab),
    (0x42421561cde8c898, 0xdc24b3716a19cc81),
)


class ModelError(AssertionError):
    """The model's own books became inconsistent."""


def to_signed(value, bits=32):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def serial_after(a, b):
    """a is strictly after b in 32-bit serial arithmetic."""
    diff = (a - b) & MASK32
    return diff != 0 and not diff >> 31


def entry_of(instr, side):
    return 2 * instr + side


def bucket_index(order_id, bank, bucket_bits, group):
    index = 0
    for row in range(bucket_bits):
        parity = bin(order_id & HASH_ROWS[row][bank]).count('1') & 1
        index |= parity << row
    return index ^ group_mix(group, bucket_bits)


def group_mix(group, bucket_bits):
    """What the group XORs into a bucket index of either bank."""
    mix = 0
    for k in range(4):
        mix |= ((group >> k) & 1) << (bucket_bits - 1 - k)
    return mix


def better(side, a, b):
    """Price a is strictly better than price b on this side."""
    return a > b if side == BID else a < b


def group_register(group, offset):
    return GROUP_BASE + GROUP_STRIDE * group + offset


def counter_register(group, code):
    return group_register(group, G_COUNTERS + 4 * code)


# Beat encodings

def head_beat(opcode, order_id=0, price=0, qty=0, snapshot=False,
              reserved=0):
    beat = order_id & MASK64
    beat |= (price & MASK32) << 64
    beat |= (qty & QTY_MASK) << 96
    beat |= (opcode & 0x7) << 120
    beat |= int(bool(snapshot)) << 123
    beat |= (reserved & 0xF) << 124
    return beat


def tail_beat(seq, instr=0, side=BID, start=False, end=False, error=False,
              reserved=0):
    beat = seq & MASK32
    beat |= int(bool(start)) << 32
    beat |= int(bool(end)) << 33
    beat |= int(bool(error)) << 34
    beat |= (side & 1) << 35
    beat |= (instr & 0x1F) << 36
    beat |= (reserved & ((1 << 87) - 1)) << 41
    return beat


def decode_head(beat):
    return {
        'id': beat & MASK64,
        'price': to_signed(beat >> 64),
        'qty': (beat >> 96) & QTY_MASK,
        'opcode': (beat >> 120) & 0x7,
        'snapshot': bool((beat >> 123) & 1),
    }


def decode_tail(beat):
    return {
        'seq': beat & MASK32,
        'start': bool((beat >> 32) & 1),
        'end': bool((beat >> 33) & 1),
        'error': bool((beat >> 34) & 1),
        'side': (beat >> 35) & 1,
        'instr': (beat >> 36) & 0x1F,
    }


class Order:

    __slots__ = ('instr', 'side', 'price', 'qty', 'place')

    def __init__(self, instr, side, price, qty, place):
        self.instr = instr
        self.side = side
        self.price = price
        self.qty = qty
        self.place = place

    def __repr__(self):
        return (f'Order(instr={self.instr}, side={self.side}, '
                f'price={self.price}, qty={self.qty}, place={self.place})')


class BookSide:
    """Levels of one book side as leaves of [price, quantity] pairs."""

    def __init__(self, side):
        self.side = side
        self.leaves = []

    def levels(self):
        return [(price, qty) for leaf in self.leaves for price, qty in leaf]

    def best(self):
        if not self.leaves:
            return None
        return tuple(self.leaves[0][0])

    def choose(self, price):
        """Index of the leaf that an operation at this price works on."""
        chosen = 0
        for index, leaf in enumerate(self.leaves):
            if not better(self.side, price, leaf[0][0]):
                chosen = index
        return chosen


class Group:

    def __init__(self, leaf_pool):
        self.state = STALE
        self.history = False
        self.last_event = 0
        self.expected = 0
        self.counters = [0] * 10
        self.sides = [BookSide(entry & 1) for entry in range(ENTRIES)]
        self.order_count = 0
        self.leaf_count = 0
        self.order_ceiling = ORDER_CEILING_MAX
        self.leaf_ceiling = leaf_pool
        self.out_seq = 0
        self.keys = set()
        self.log = []
        self.messages = 0
        self.last_error = None


class BookModel:
    """Every group of one builder, fed with accepted beats in order."""

    def __init__(self, groups=16, bucket_bits=12, leaf_bits=10):
        if not 1 <= groups <= 16:
            raise ValueError('groups must be 1 to 16')
        if not 4 <= bucket_bits <= 12:
            raise ValueError('bucket_bits must be 4 to 12')
        if not 4 <= leaf_bits <= 10:
            raise ValueError('leaf_bits must be 4 to 10')
        self.groups = groups
        self.bucket_bits = bucket_bits
        self.leaf_bits = leaf_bits
        self.buckets = 1 << bucket_bits
        self.leaf_pool = 1 << leaf_bits
        self.reset()

    def reset(self):
        self.group = [Group(self.leaf_pool) for _ in range(self.groups)]
        self.orders = {}
        self.occupancy = [[0] * self.buckets, [0] * self.buckets]
        self.stash = 0
        self.leaves_owned = 0

        self.open_head = None
        self.unrouted_count = 0
        self.sticky = 0
        self.irq_enable = 0
        self.publish_enable = 0
        self.sweeping = True
        self.depth_side = 0
        self.depth_ctrl = 0
        self.depth_price = 0
        self.depth_qty = 0

    def sweep_done(self):
        """The order table sweep after reset has ended (STATUS bit 0)."""
        self.sweeping = False

    # Feed beats

    def beat(self, tdata, tlast, tdest):
        """One accepted feed beat. Returns the outcome of the message it
        completes or drops ('applied', 'framing', 'errors', 'gap',
        'duplicate', 'stale', 'unrouted', or the name of an order or level
        error), or None for a head that opens a message."""
        self.sweeping = False
        tdest &= 0xF
        if not tlast:
            outcome = None
            if self.open_head is not None:
                outcome = self._malformed(self.open_head[1])
            self.open_head = (tdata, tdest)
            return outcome

        if self.open_head is None:
            return self._malformed(tdest)
        head, head_dest = self.open_head
        self.open_head = None
        if head_dest >= self.groups:
            return self._malformed(head_dest)
        if tdest != head_dest:
            return self._malformed(head_dest)
        return self._message(head_dest, decode_head(head), decode_tail(tdata))

    def send(self, group, opcode, order_id=0, price=0, qty=0, seq=0, instr=0,
             side=BID, snapshot=False, start=False, end=False, error=False):
        """Both beats of one message. Returns its outcome."""
        self.beat(head_beat(opcode, order_id, price, qty, snapshot), 0, group)
        tail = tail_beat(seq, instr, side, start, end, error)
        return self.beat(tail, 1, group)

    def _malformed(self, dest):
        if dest >= self.groups:
            self._count_unrouted()
            return 'unrouted'
        self._count(dest, FRAMING)
        return 'framing'

    def _count_unrouted(self):
        self.unrouted_count += 1
        self.sticky |= 1 << UNROUTED_CODE

    def _count(self, group, code):
        self.group[group].counters[code] += 1
        self.sticky |= 1 << code

    def _message(self, group, head, tail):
        g = self.group[group]
        opcode = head['opcode']
        if (opcode > MARK or tail['instr'] >= INSTRUMENTS
                or (opcode in (ADD, MODIFY, EXECUTE) and head['qty'] == 0)):
            self._count(group, FRAMING)
            return 'framing'
        if tail['error']:
            self._count(group, ERRORS)
            return 'errors'

        seq = tail['seq']
        snap_start = head['snapshot'] and tail['start']
        snap_end = head['snapshot'] and tail['end']

        # Snapshot start ahead of the sequence
        if snap_start:
            if not g.history or serial_after(seq, g.last_event):
                self._clear(group)
                g.log.append(('clear',))
                if g.state == LIVE and self.enabled(group):
                    g.log.append(('gap',))
                g.state = LIVE if snap_end else SYNC
                return self._apply(group, head, tail, snap_end)
            self._count(group, DUPLICATES)
            return 'duplicate'

        if g.state == STALE:
            self._count(group, STALE_DROPS)
            return 'stale'

        if seq == g.expected:
            live_now = g.state == SYNC and snap_end
            if live_now:
                g.state = LIVE
            return self._apply(group, head, tail, live_now)
        if not serial_after(seq, g.last_event):
            self._count(group, DUPLICATES)
            return 'duplicate'

        g.state = STALE
        g.last_event = seq
        g.history = True
        self._count(group, GAPS)
        g.log.append(('stale',))
        return 'gap'

    def _apply(self, group, head, tail, live_now):
        g = self.group[group]
        seq = tail['seq']
        g.last_event = seq
        g.expected = (seq + 1) & MASK32
        g.history = True
        g.messages += 1

        entry = entry_of(tail['instr'], tail['side'])
        before = self.top(group, entry)
        code = self._operate(group, head, tail)
        if code is not None:
            g.state = STALE
            self._count(group, code)
            g.log.append(('stale',))
            return CODE_NAMES[code].lower()

        after = self.top(group, entry)
        if after != before:
            g.log.append(('values', {entry: after}))
        if live_now:
            g.log.append(('live',))
        return 'applied'

    # Order stage

    def _operate(self, group, head, tail):
        """Order and level effects of one applied message. Returns the code
        of the error it finds, or None."""
        g = self.group[group]
        opcode = head['opcode']
        if opcode == MARK:
            return None
        key = (group, head['id'])
        instr = tail['instr']
        side = tail['side']
        entry = entry_of(instr, side)
        price = head['price']
        qty = head['qty']

        if opcode == ADD:
            if key in self.orders:
                g.last_error = f'ADD of live ID {head["id"]:#x}'
                return DUPLICATE_ID
            place = self._place(group, head['id'])
            if place is None:
                return ORDER_FULL
            self._insert(key, Order(instr, side, price, qty, place))
            return self._level_add(group, entry, price, qty)

        order = self.orders.get(key)
        if order is None or order.instr != instr or order.side != side:
            if order is None:
                g.last_error = f'{OPCODE_NAMES[opcode]} of unknown ID'
            else:
                g.last_error = (f'{OPCODE_NAMES[opcode]} names instrument '
                                f'{instr} side {side}, order has '
                                f'{order.instr} side {order.side}')
            return UNKNOWN_ID

        if opcode == DELETE:
            self._remove(key)
            self._level_subtract(group, entry, order.price, order.qty)
            return None

        if opcode == EXECUTE:
            if qty > order.qty:
                g.last_error = f'EXECUTE {qty} of an order at {order.qty}'
                self._remove(key)
                return OVER_EXECUTE
            if qty == order.qty:
                self._remove(key)
            else:
                order.qty -= qty
            self._level_subtract(group, entry, order.price, qty)
            return None

        # MODIFY
        old_price, old_qty = order.price, order.qty
        order.price, order.qty = price, qty
        if price != old_price:
            code = self._level_add(group, entry, price, qty)
            if code is not None:
                return code
            self._level_subtract(group, entry, old_price, old_qty)
        elif qty > old_qty:
            return self._level_add(group, entry, price, qty - old_qty)
        elif qty < old_qty:
            self._level_subtract(group, entry, price, old_qty - qty)
        return None

    def _place(self, group, order_id):
        """Free place for a new order of this group, or None."""
        g = self.group[group]
        if g.order_count >= g.order_ceiling:
            g.last_error = (f'group {group} holds {g.order_count} orders, '
                            f'ceiling {g.order_ceiling}')
            return None
        bucket0 = bucket_index(order_id, 0, self.bucket_bits, group)
        bucket1 = bucket_index(order_id, 1, self.bucket_bits, group)
        count0 = self.occupancy[0][bucket0]
        count1 = self.occupancy[1][bucket1]
        bank, bucket = (0, bucket0) if count0 <= count1 else (1, bucket1)
        if self.occupancy[bank][bucket] < RECORDS_PER_BUCKET:
            return ('bank', bank, bucket)
        if self.stash < STASH_RECORDS:
            return ('stash',)
        g.last_error = (f'buckets {bucket0} of bank 0 and {bucket1} of '
                        f'bank 1 full, stash full')
        return None

    def _insert(self, key, order):
        if order.place[0] == 'bank':
            self.occupancy[order.place[1]][order.place[2]] += 1
        else:
            self.stash += 1
        self.orders[key] = order
        self.group[key[0]].keys.add(key)
        self.group[key[0]].order_count += 1

    def _remove(self, key):
        order = self.orders.pop(key)
        if order.place[0] == 'bank':
            self.occupancy[order.place[1]][order.place[2]] -= 1
        else:
            self.stash -= 1
        self.group[key[0]].keys.discard(key)
        self.group[key[0]].order_count -= 1

    def _clear(self, group):
        """Books and orders of a group, for a new snapshot start."""
        g = self.group[group]
        for key in list(g.keys):
            self._remove(key)
        for book in g.sides:
            self.leaves_owned -= len(book.leaves)
            book.leaves = []
        g.leaf_count = 0

    # Level stage

    def book_side_full(self, group, entry):
        """Why a new leaf for this book side would be refused, or None."""
        g = self.group[group]
        if self.leaves_owned >= self.leaf_pool:
            return f'every leaf of the pool of {self.leaf_pool} is owned'
        if len(g.sides[entry].leaves) >= SIDE_LEAVES:
            return f'entry {entry} already has {SIDE_LEAVES} leaves'
        if g.leaf_count >= g.leaf_ceiling:
            return (f'group {group} owns {g.leaf_count} leaves, ceiling '
                    f'{g.leaf_ceiling}')
        return None

    def _new_leaf(self, group, entry):
        reason = self.book_side_full(group, entry)
        if reason is not None:
            self.group[group].last_error = reason
            return False
        self.leaves_owned += 1
        self.group[group].leaf_count += 1
        return True

    def _level_add(self, group, entry, price, qty):
        book = self.group[group].sides[entry]
        side = book.side
        if not book.leaves:
            if not self._new_leaf(group, entry):
                return LEVEL_FULL
            book.leaves.append([[price, qty]])
            return None

        index = book.choose(price)
        leaf = book.leaves[index]
        for level in leaf:
            if level[0] == price:
                level[1] += qty
                return None

        position = 0
        while position < len(leaf) and better(side, leaf[position][0], price):
            position += 1
        if len(leaf) < LEAF_LEVELS:
            leaf.insert(position, [price, qty])
            return None

        if not self._new_leaf(group, entry):
            return LEVEL_FULL
        if position == len(leaf):
            book.leaves.insert(index + 1, [[price, qty]])
        else:
            leaf.insert(position, [price, qty])
            book.leaves[index] = leaf[:SPLIT_KEEP]
            book.leaves.insert(index + 1, leaf[SPLIT_KEEP:])
        return None

    def _level_subtract(self, group, entry, price, qty):
        book = self.group[group].sides[entry]
        if book.leaves:
            index = book.choose(price)
            leaf = book.leaves[index]
            for position, level in enumerate(leaf):
                if level[0] != price:
                    continue
                if level[1] < qty:
                    break
                level[1] -= qty
                if level[1] == 0:
                    del leaf[position]
                if not leaf:
                    del book.leaves[index]
                    self.leaves_owned -= 1
                    self.group[group].leaf_count -= 1
                return
        raise ModelError(f'group {group} entry {entry}: subtract of {qty} '
                         f'at {price} finds no such level')

    # Views

    def state(self, group):
        return self.group[group].state

    def levels(self, group, entry):
        return self.group[group].sides[entry].levels()

    def leaves(self, group, entry):
        """Leaves of a book side, each a list of (price, quantity)."""
        return [[tuple(level) for level in leaf]
                for leaf in self.group[group].sides[entry].leaves]

    def depth(self, group, entry, k):
        levels = self.levels(group, entry)
        if k < len(levels):
            return (True,) + levels[k]
        return (False, 0, 0)

    def top(self, group, entry):
        best = self.group[group].sides[entry].best()
        if best is None:
            return (0, 0)
        return (best[0], min(best[1], PUBLISH_MAX))

    def tops(self, group):
        return {entry: self.top(group, entry) for entry in range(ENTRIES)}

    def counter(self, group, code):
        if code == UNROUTED_CODE:
            return self.unrouted
        return min(self.group[group].counters[code], COUNTER_MAX)

    @property
    def unrouted(self):
        return min(self.unrouted_count, COUNTER_MAX)

    @property
    def irq(self):
        return int(bool(self.sticky & self.irq_enable))

    def order(self, group, order_id):
        return self.orders.get((group, order_id & MASK64))

    def order_count(self, group):
        return self.group[group].order_count

    def leaf_count(self, group):
        return self.group[group].leaf_count

    def free_leaves(self):
        return self.leaf_pool - self.leaves_owned

    def bucket_count(self, bank, bucket):
        return self.occupancy[bank][bucket]

    def stash_count(self):
        return self.stash

    def recovery(self):
        return sum(1 << group for group in range(self.groups)
                   if self.group[group].state == STALE)

    def enabled(self, group):
        return bool((self.publish_enable >> group) & 1)

    def messages(self, group):
        return self.group[group].messages

    def last_error(self, group):
        """Explanation of the group's last order or level error."""
        return self.group[group].last_error

    def take_log(self, group):
        """Publisher events of the group since the last call, in message
        order. ('values', {entry: (price, qty24)}) follows every applied
        message that changed a published value, in any state, and is
        left out when it changed none. After ('clear',) every book side
        of the group counts as (0, 0), so the values that follow are
        relative to the empty book. A message that finds an order or level
        error logs ('stale',) and no values, and never ('live',).

        Two events name an update that the publisher owes on top of what
        the state changes imply: ('gap',) follows the ('clear',) of a group
        that was LIVE with its publish enable set, and ('snapshot',)
        follows the ('enable',) of a LIVE group. ('republish',) is logged
        for every group named in the write, whatever its state."""
        log = self.group[group].log
        self.group[group].log = []
        return log

    def out_seq(self, group):
        return self.group[group].out_seq

    def advance_out_seq(self, group, step=1):
        """The publisher sent an update (step 1) or a gap update (step 2)."""
        g = self.group[group]
        g.out_seq = (g.out_seq + step) & MASK32
        return g.out_seq

    # Registers

    def _decode(self, addr):
        """(group, offset) of a group register, (None, offset) of a global
        one, or None for an unmapped address."""
        addr &= 0xFFC
        if addr < GROUP_BASE:
            if addr in GLOBAL_ACCESS:
                return (None, addr)
            return None
        group, offset = divmod(addr - GROUP_BASE, GROUP_STRIDE)
        if group >= self.groups:
            return None
        return (group, offset)

    def write_reg(self, addr, value):
        """Register write. Returns False for SLVERR."""
        place = self._decode(addr)
        if place is None:
            return False
        group, offset = place
        value &= MASK32
        if group is None:
            return self._write_global(offset, value)
        g = self.group[group]

        if offset >= G_COUNTERS:
            g.counters[(offset - G_COUNTERS) // 4] = 0
        elif offset == G_OUT_SEQ:
            g.out_seq = value
            g.log.append(('out_seq', value))
        elif offset == G_ORDER_CEILING:
            if value > ORDER_CEILING_MAX:
                return False
            g.order_ceiling = value
        elif offset == G_LEAF_CEILING:
            if value > self.leaf_pool:
                return False
            g.leaf_ceiling = value
        else:
            return False
        return True

    def _write_global(self, offset, value):
        group_mask = (1 << self.groups) - 1
        access = GLOBAL_ACCESS[offset]
        if access == 'RO':
            return False
        if offset == UNROUTED:
            self.unrouted_count = 0
        elif offset == STICKY:
            self.sticky &= ~value
        elif offset == IRQ_ENABLE:
            self.irq_enable = value & STICKY_MASK
        elif offset == PUBLISH_ENABLE:
            value &= group_mask
            for group in range(self.groups):
                was = (self.publish_enable >> group) & 1
                now = (value >> group) & 1
                if now and not was:
                    self.group[group].log.append(('enable',))
                    if self.group[group].state == LIVE:
                        self.group[group].log.append(('snapshot',))
                elif was and not now:
                    self.group[group].log.append(('disable',))
            self.publish_enable = value
        elif offset == REPUBLISH:
            for group in range(self.groups):
                if (value >> group) & 1:
                    self.group[group].log.append(('republish',))
        elif offset == DEPTH_SIDE:
            group = value & 0xF
            entry = (value >> 8) & 0x3F
            if group >= self.groups or entry >= ENTRIES:
                return False
            self.depth_side = value & 0x00FF3F0F
        elif offset == DEPTH_CTRL:
            if self.depth_ctrl & DEPTH_CTRL_BUSY:
                return False
            self._depth_read()
        return True

    def _depth_read(self):
        group = self.depth_side & 0xF
        entry = (self.depth_side >> 8) & 0x3F
        k = (self.depth_side >> 16) & 0xFF
        found, price, qty = self.depth(group, entry, k)
        self.depth_ctrl = DEPTH_CTRL_FOUND if found else 0
        self.depth_price = price & MASK32
        self.depth_qty = qty & AGGREGATE_MASK

    def read_reg(self, addr):
        """Register read. Returns (value, ok), ok False for SLVERR."""
        place = self._decode(addr)
        if place is None:
            return 0, False
        group, offset = place
        if group is None:
            return self._read_global(offset), True
        g = self.group[group]

        if offset >= G_COUNTERS:
            return self.counter(group, (offset - G_COUNTERS) // 4), True
        value = {
            G_STATE: g.state,
            G_OUT_SEQ: g.out_seq,
            G_ORDER_CEILING: g.order_ceiling,
            G_LEAF_CEILING: g.leaf_ceiling,
            G_ORDER_COUNT: g.order_count,
            G_LEAF_COUNT: g.leaf_count,
        }[offset]
        return value, True

    def _read_global(self, offset):
        if offset == ID:
            return ID_VALUE
        if offset == INFO:
            return self.groups | self.bucket_bits << 8 | self.leaf_bits << 12
        if offset == UNROUTED:
            return self.unrouted
        if offset == STATUS:
            return int(self.sweeping)
        if offset == STICKY:
            return self.sticky
        if offset == IRQ_ENABLE:
            return self.irq_enable
        if offset == RECOVERY:
            return self.recovery()
        if offset == PUBLISH_ENABLE:
            return self.publish_enable
        if offset == FREE_LEAVES:
            return self.free_leaves()
        if offset == DEPTH_SIDE:
            return self.depth_side
        if offset == DEPTH_CTRL:
            return self.depth_ctrl
        if offset == DEPTH_PRICE:
            return self.depth_price
        if offset == DEPTH_QTY:
            return self.depth_qty & MASK32
        if offset == DEPTH_QTY_HI:
            return self.depth_qty >> 32
        return 0


GLOBAL_ACCESS = {
    ID: 'RO',
    INFO: 'RO',
    UNROUTED: 'RC',
    STATUS: 'RO',
    STICKY: 'W1C',
    IRQ_ENABLE: 'RW',
    RECOVERY: 'RO',
    PUBLISH_ENABLE: 'RW',
    REPUBLISH: 'WO',
    FREE_LEAVES: 'RO',
    DEPTH_SIDE: 'RW',
    DEPTH_CTRL: 'RW',
    DEPTH_PRICE: 'RO',
    DEPTH_QTY: 'RO',
    DEPTH_QTY_HI: 'RO',
}
