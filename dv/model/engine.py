"""Transaction-level model of the engine: group state, books and stamps."""

from . import pricing

STALE = 0
SYNC = 1
LIVE = 2
STATE_NAMES = {STALE: 'STALE', SYNC: 'SYNC', LIVE: 'LIVE'}

SEQ_MASK = 0xFFFFFFFF
COUNTER_MAX = 0xFFFF

CAUSES = ('duplicate', 'gap', 'stale', 'error', 'framing')
OUTCOMES = ('commit',) + CAUSES + ('unrouted',)

CFG_RESET = {
    'count': 6,
    'genlim': 2,
    'weight': 1,
    'bid_mask': pricing.FULL_MASK,
    'ask_mask': pricing.FULL_MASK,
}


def serial_diff(a, b):
    """(a - b) mod 2^32."""
    return (a - b) & SEQ_MASK


def serial_after(a, b):
    """a is strictly after b in 32-bit serial arithmetic."""
    d = serial_diff(a, b)
    return d != 0 and not (d >> 31)


def cfg_word(cfg):
    """CFG register value of a configuration."""
    return cfg['count'] | (cfg['genlim'] << 4) | (cfg['weight'] << 8)


def cfg_fields(word):
    """Fields of a CFG register value."""
    return {
        'count': word & 0x7,
        'genlim': (word >> 4) & 0x3,
        'weight': (word >> 8) & 0xF,
    }


def cfg_valid(word):
    fields = cfg_fields(word)
    return (2 <= fields['count'] <= 6 and fields['genlim'] <= 2
            and 1 <= fields['weight'] <= 8)


def cfg_key(cfg):
    """Hashable form of the fields that affect pricing."""
    return (cfg['count'], cfg['genlim'], cfg['bid_mask'] & pricing.FULL_MASK,
            cfg['ask_mask'] & pricing.FULL_MASK)


def implied_for(book, state, cfg):
    return pricing.implied_all(book,
                               count=cfg['count'],
                               genlim=cfg['genlim'],
                               bid_mask=cfg['bid_mask'],
                               ask_mask=cfg['ask_mask'],
                               live=(state == LIVE))


class GroupModel:

    def __init__(self):
        self.state = STALE
        self.expected = 0
        self.last_commit = 0
        self.last_event = 0
        self.history = False
        self.book = pricing.empty_book()
        self.cfg = dict(CFG_RESET)
        self.counters = {cause: 0 for cause in CAUSES}

        # Book and state after every event, by stamp, and the event's place
        # in the group's own order. Sequences only repeat after a wrap, and
        # then the latest record is the one that counts.
        self.events = {0: (tuple(self.book), STALE)}
        self.positions = {0: 0}
        self.event_count = 0
        self._cache = {}

    def record_event(self, stamp):
        if stamp in self.events:
            self._cache = {}
        self.last_event = stamp
        self.expected = (stamp + 1) & SEQ_MASK
        self.history = True
        self.events[stamp] = (tuple(self.book), self.state)
        self.event_count += 1
        self.positions[stamp] = self.event_count

    def commit(self, entry, price, qty, seq):
        self.book[entry] = (pricing.to_signed(price), qty)
        self.last_commit = seq
        self.record_event(seq)

    def implied_at(self, stamp, cfg):
        if stamp not in self.events:
            return None
        key = (stamp, cfg_key(cfg))
        if key not in self._cache:
            book, state = self.events[stamp]
            self._cache[key] = implied_for(list(book), state, cfg)
        return self._cache[key]


class EngineModel:
    """Every group of one instance, fed with validated packets in order."""

    def __init__(self, groups=16):
        self.groups = groups
        self.reset()

    def reset(self):
        self.group = [GroupModel() for _ in range(self.groups)]
        self.unrouted = 0

    # Updates

    def update(self, group, instr, side, price, qty, seq, snapshot=False,
               start=False, end=False, error=False, malformed=False):
        """Apply one complete packet and return its outcome."""
        if group >= self.groups:
            self.unrouted += 1
            return 'unrouted'
        g = self.group[group]

        if malformed or instr >= pricing.INSTRUMENTS:
            g.counters['framing'] += 1
            return 'framing'
        if error:
            g.counters['error'] += 1
            return 'error'

        seq &= SEQ_MASK
        entry = pricing.entry_of(instr, side)
        snap_start = snapshot and start
        snap_end = snapshot and end

        # Snapshot start is checked ahead of the sequence
        if snap_start:
            if not g.history or serial_after(seq, g.last_event):
                g.book = pricing.empty_book()
                g.state = LIVE if snap_end else SYNC
                g.commit(entry, price, qty, seq)
                return 'commit'
            g.counters['duplicate'] += 1
            return 'duplicate'

        if g.state == STALE:
            g.counters['stale'] += 1
            return 'stale'

        d = serial_diff(seq, g.expected)
        if d == 0:
            if g.state == SYNC and snap_end:
                g.state = LIVE
            g.commit(entry, price, qty, seq)
            return 'commit'
        # Old unless strictly after the last event, so every event stamp is
        # strictly after the one before it
        if not serial_after(seq, g.last_event):
            g.counters['duplicate'] += 1
            return 'duplicate'

        g.state = STALE
        g.counters['gap'] += 1
        g.record_event(seq)
        return 'gap'

    def lone_tail(self, group):
        """A TLAST-high beat where a head was expected."""
        if group >= self.groups:
            self.unrouted += 1
            return 'unrouted'
        self.group[group].counters['framing'] += 1
        return 'framing'

    # Configuration

    def configure(self, group, **fields):
        cfg = self.group[group].cfg
        for name, value in fields.items():
            if name not in cfg:
                raise KeyError(name)
            cfg[name] = value

    def write_cfg(self, group, word):
        """CFG register write. Returns False for a refused value."""
        if not cfg_valid(word):
            return False
        self.configure(group, **cfg_fields(word))
        return True

    def cfg(self, group):
        return dict(self.group[group].cfg)

    # Implied quotes

    def implied_at(self, group, stamp, cfg=None):
        """Implied quotes just after the group's event with this stamp, or
        None when the group never had an event with that sequence."""
        g = self.group[group]
        return g.implied_at(stamp & SEQ_MASK, g.cfg if cfg is None else cfg)

    def event_position(self, group, stamp):
        """Place of the group's event with this stamp in its event order
        (0 before the first event), or None when there is no such event."""
        return self.group[group].positions.get(stamp & SEQ_MASK)

    def final(self, group):
        g = self.group[group]
        return g.implied_at(g.last_event, g.cfg)

    def current(self, group, cfg=None):
        """Implied quotes of the group's present book and state."""
        g = self.group[group]
        return implied_for(g.book, g.state, g.cfg if cfg is None else cfg)

    # Status

    def state(self, group):
        return self.group[group].state

    def expected(self, group):
        return self.group[group].expected

    def last(self, group):
        return self.group[group].last_commit

    def last_event(self, group):
        return self.group[group].last_event

    def book(self, group):
        return list(self.group[group].book)

    def counter(self, group, cause):
        """Counter as its register reads, saturating at 16 bits."""
        return min(self.group[group].counters[cause], COUNTER_MAX)

    def counters(self, group):
        return dict(self.group[group].counters)

    def unrouted_count(self):
        return min(self.unrouted, COUNTER_MAX)

    def clear_counter(self, group, cause):
        self.group[group].counters[cause] = 0
