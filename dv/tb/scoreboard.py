"""Quote scoreboard against the reference model, with the cover points."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from model import pricing
from model.engine import LIVE

INSTRUMENT_NAMES = (['outright %d' % k for k in range(pricing.OUTRIGHTS)]
                    + ['spread %d-%d' % pair for pair in pricing.SPREAD_PAIRS])


def entry_name(entry):
    side = 'bid' if pricing.side_of(entry) == pricing.BID else 'ask'
    return '%s %s' % (INSTRUMENT_NAMES[pricing.instr_of(entry)], side)


def show(value):
    if value is None:
        return 'absent'
    return 'price %d qty %d gen %d legs %d' % tuple(value)


def pricing_cfg(cfg):
    return {name: cfg[name]
            for name in ('count', 'genlim', 'bid_mask', 'ask_mask')}


class Scoreboard:
    """Checks every received quote and, after quiescence, the final state."""

    def __init__(self, model, groups=16, instance=None, log=None):
        self.model = model
        self.groups = groups
        self.instance = instance
        self.log = log
        self.windows = {}
        self.errors = []
        self.reset()

    def reset(self):
        """Forget what was sent, as a reset of the engine does."""
        self.last_sent = [[None] * pricing.ENTRIES
                          for _ in range(self.groups)]
        self.last_stamp = [[None] * pricing.ENTRIES
                           for _ in range(self.groups)]
        self.received = 0
        self.deletes = 0
        self.per_group = [0] * self.groups
        self.windows = {}

    # Configuration windows

    def reconfig_window(self, group, cfgs):
        """Accept quotes of the group priced with any of these settings."""
        window = self.windows.setdefault(group, [])
        for cfg in cfgs:
            cfg = pricing_cfg(cfg)
            if cfg not in window:
                window.append(cfg)

    def close_window(self, group):
        self.windows.pop(group, None)

    def accepted_cfgs(self, group):
        cfgs = [pricing_cfg(self.model.cfg(group))]
        for cfg in self.windows.get(group, []):
            if cfg not in cfgs:
                cfgs.append(cfg)
        return cfgs

    # Checks

    def fail(self, text):
        self.errors.append(text)
        if self.log is not None:
            self.log.error(text)
        raise AssertionError(text)

    def on_quote(self, q):
        where = 'group %d entry %d (%s) stamp %d' % (
            q.group, q.entry, entry_name(q.entry) if q.entry < 42 else '?',
            q.stamp)

        # Fields of the beat
        if q.group >= self.groups:
            self.fail('quote for group %d beyond GROUPS' % q.group)
        if q.instr >= pricing.INSTRUMENTS:
            self.fail('%s: instrument %d out of range' % (where, q.instr))
        if q.entry != pricing.entry_of(q.instr, q.side):
            self.fail('%s: entry does not match instrument and side' % where)
        if self.instance is not None and q.instance != self.instance:
            self.fail('%s: instance %d, expected %d' % (where, q.instance,
                                                         self.instance))
        if q.delete:
            if (q.price, q.qty, q.gen, q.legs) != (0, 0, 0, 0):
                self.fail('%s: delete with price %d qty %d gen %d legs %d'
                          % (where, q.price, q.qty, q.gen, q.legs))
            observed = None
        else:
            if q.qty == 0 or q.gen not in (1, 2) or q.legs not in (2, 3):
                self.fail('%s: malformed quote qty %d gen %d legs %d'
                          % (where, q.qty, q.gen, q.legs))
            observed = pricing.Quote(pricing.to_signed(q.price), q.qty,
                                     q.gen, q.legs)

        self.received += 1
        self.per_group[q.group] += 1
        if q.delete:
            self.deletes += 1

        # Stamps never decrease per entry. We order them by the group's own
        # event order, because serial order is not transitive: stamps that
        # span 2^31 or more over a few legal jumps look as if they went back.
        position = self.model.event_position(q.group, q.stamp)
        if position is None:
            self.fail('%s: no event of the group has this sequence' % where)
        previous = self.last_stamp[q.group][q.entry]
        if previous is not None and position < previous[1]:
            self.fail('%s: stamp went back from %d' % (where, previous[0]))
        self.last_stamp[q.group][q.entry] = (q.stamp, position)

        # Nothing unchanged is sent
        if observed == self.last_sent[q.group][q.entry]:
            self.fail('%s: resent unchanged value %s' % (where,
                                                         show(observed)))
        self.last_sent[q.group][q.entry] = observed

        # Value equals the model's implied at the stamp
        expected = []
        for cfg in self.accepted_cfgs(q.group):
            quotes = self.model.implied_at(q.group, q.stamp, cfg)
            if quotes is None:
                self.fail('%s: no event of the group has this sequence'
                          % where)
            if quotes[q.entry] == observed:
                return
            expected.append((cfg, quotes[q.entry]))
        self.fail('%s: observed %s, expected %s' % (
            where, show(observed),
            ' or '.join('%s (count %d genlim %d)' % (show(value),
                                                     cfg['count'],
                                                     cfg['genlim'])
                        for cfg, value in expected)))

    def pending(self, group):
        """Entries whose last received value differs from the model's
        final value, which the engine still owes."""
        final = self.model.final(group)
        return [e for e in range(pricing.ENTRIES)
                if final[e] != self.last_sent[group][e]]

    def check_final(self):
        """After quiescence, every entry's last value is the model's final
        value. Raises with every mismatch listed."""
        mismatches = []
        for group in range(self.groups):
            final = self.model.final(group)
            for entry in range(pricing.ENTRIES):
                if final[entry] != self.last_sent[group][entry]:
                    mismatches.append(
                        'group %d entry %d (%s): last sent %s, final %s' % (
                            group, entry, entry_name(entry),
                            show(self.last_sent[group][entry]),
                            show(final[entry])))
        if mismatches:
            text = '%d entries differ after quiescence:\n  %s' % (
                len(mismatches), '\n  '.join(mismatches[:20]))
            self.errors.append(text)
            raise AssertionError(text)
        if self.errors:
            raise AssertionError('%d quote errors, first: %s' % (
                len(self.errors), self.errors[0]))

    # Model front with coverage

    def apply_update(self, group, instr, side, price, qty, seq,
                     snapshot=False, start=False, end=False, error=False,
                     malformed=False, tail_delay=0):
        """Feed one packet to the model and sample the cover points."""
        live = (group < self.groups
                and self.model.state(group) == LIVE)
        before = None
        if (group < self.groups and qty == 0 and live
                and instr < pricing.INSTRUMENTS):
            before = (self.model.book(group), self.model.final(group))
        outcome = self.model.update(group, instr, side, price, qty, seq,
                                    snapshot=snapshot, start=start, end=end,
                                    error=error, malformed=malformed)

        if outcome != 'commit' and live and not snapshot and tail_delay >= 8:
            cover_delayed_squash(outcome)
        if outcome == 'commit':
            entry = pricing.entry_of(instr, side)
            cfg = self.model.cfg(group)
            book = self.model.book(group)
            if before is not None:
                sample_removed_leg(before[0], cfg, entry, before[1],
                                   self.model.final(group))
            if self.model.state(group) == LIVE:
                sample_ties(book, cfg)
            sample_limits(book, cfg, entry)
        return outcome

    def sample_count_change(self, group, old_count, new_count):
        """Call before a CFG write that changes the expiration count."""
        if new_count < old_count and self.pending(group):
            cover_count_reduced('reduced with unsent quotes')


# Cover points

@CoverPoint('adm.tail_delayed_squash', xf=lambda outcome: outcome,
            bins=['error', 'duplicate', 'gap', 'framing'])
def cover_delayed_squash(outcome):
    pass


@CoverPoint('adm.only_leg_removed', xf=lambda label: label,
            bins=['gen1 vanishes', 'gen2 vanishes', 'gen1 replaced',
                  'gen2 replaced'])
def cover_removed_leg(label):
    pass


@CoverPoint('adm.gen_tie', xf=lambda label: label,
            bins=['outright', 'spread'])
def cover_tie(label):
    pass


@CoverPoint('adm.price_limit', xf=lambda label: label,
            bins=['max 2 legs', 'min 2 legs', 'max 3 legs', 'min 3 legs',
                  'past max', 'past min'])
def cover_limit(label):
    pass


@CoverPoint('adm.count_reduced_unsent', xf=lambda label: label,
            bins=['reduced with unsent quotes'])
def cover_count_reduced(label):
    pass


def paths_using():
    """For every entry, the (target, path) pairs that take it as a leg."""
    users = [[] for _ in range(pricing.ENTRIES)]
    for target in range(pricing.ENTRIES):
        for path in pricing.paths(target):
            for leg in path.legs:
                users[leg.entry].append((target, path))
    return users


PATHS_USING = paths_using()


def sample_removed_leg(old_book, cfg, entry, before, after):
    """The committed entry was removed. Hit when it was a leg of the
    winning path of a published implied."""
    for target, path in PATHS_USING[entry]:
        if before[target] is None:
            continue
        found = pricing.best_with_path(old_book, target, cfg['count'],
                                       cfg['genlim'])
        if found is None or found[1] != path:
            continue
        if after[target] is None:
            cover_removed_leg('gen%d vanishes' % path.gen)
        elif after[target] != before[target]:
            cover_removed_leg('gen%d replaced' % path.gen)


def sample_ties(book, cfg):
    if cfg['genlim'] < 2:
        return
    for target in range(pricing.ENTRIES):
        best = {1: None, 2: None}
        side = pricing.side_of(target)
        for path in pricing.paths(target):
            quote = pricing.path_quote(book, path, cfg['count'])
            if quote is None:
                continue
            if best[path.gen] is None or (
                    quote.price > best[path.gen] if side == pricing.BID
                    else quote.price < best[path.gen]):
                best[path.gen] = quote.price
        if best[1] is not None and best[1] == best[2]:
            instr = pricing.instr_of(target)
            cover_tie('spread' if pricing.is_spread(instr) else 'outright')


def sample_limits(book, cfg, entry):
    count = cfg['count']
    for target, path in PATHS_USING[entry]:
        total = 0
        for leg in path.legs:
            if not pricing.leg_present(book, leg.entry, count):
                break
            total += leg.sign * pricing.to_signed(book[leg.entry][0])
        else:
            if total == pricing.PRICE_MAX:
                cover_limit('max %d legs' % path.leg_count)
            elif total == pricing.PRICE_MIN:
                cover_limit('min %d legs' % path.leg_count)
            elif total > pricing.PRICE_MAX:
                cover_limit('past max')
            elif total < pricing.PRICE_MIN:
                cover_limit('past min')


def coverage_lines():
    """One line per cover point: name, bins hit, bins."""
    lines = []
    for name in ('adm.tail_delayed_squash', 'adm.only_leg_removed',
                 'adm.gen_tie', 'adm.price_limit',
                 'adm.count_reduced_unsent'):
        point = coverage_db[name]
        missed = [str(b) for b, hits in point.detailed_coverage.items()
                  if hits == 0]
        lines.append('%-28s %d/%d%s' % (name, point.coverage, point.size,
                                         ('  missed: ' + ', '.join(missed))
                                         if missed else ''))
    return lines
