"""Directed pricing tests on adm_top."""

import cocotb

from model import pricing
from model.engine import SEQ_MASK, EngineModel, cfg_word
from model.pricing import ASK, BID, PRICE_MAX, PRICE_MIN, Quote, entry_of
from tb import beats
from tb.env import AdmEnv
from tb.scoreboard import Scoreboard, coverage_lines, entry_name, show

GROUPS = 16
SETTLE = 200


def S(i, j):
    return pricing.spread_instr(i, j)


class Bench:
    """Environment, model and scoreboard wired together."""

    def __init__(self, dut, groups=GROUPS):
        self.dut = dut
        self.groups = groups
        self.env = AdmEnv(dut, groups=groups)
        self.model = EngineModel(groups)
        self.sb = Scoreboard(self.model, groups,
                             instance=self.env.instance_id, log=dut._log)
        self.seq = [(1000 * (g + 1)) & SEQ_MASK for g in range(groups)]
        self.env.on_packet(self._packet)
        self.env.on_quote(self._quote)
        self.env.on_reset(self._reset)

    async def start(self, seed=1):
        await self.env.start(seed)

    # Hooks

    def _packet(self, packet):
        if packet.lone:
            packet.outcome = self.model.lone_tail(packet.group)
            return
        delay = 0
        if packet.head_cycle >= 0 and packet.tail_cycle >= 0:
            delay = packet.tail_cycle - packet.head_cycle
        packet.outcome = self.sb.apply_update(tail_delay=delay,
                                              **packet.model_args())

    def _quote(self, quote):
        # The scoreboard keeps the failure, the clock loop must go on
        try:
            self.sb.on_quote(quote)
        except AssertionError:
            pass

    def _reset(self):
        self.model.reset()
        self.sb.reset()

    # Stimulus

    def next_seq(self, group, skip=0):
        seq = (self.seq[group] + skip) & SEQ_MASK
        self.seq[group] = (seq + 1) & SEQ_MASK
        return seq

    async def update(self, group, instr, side, price, qty, skip=0, **flags):
        await self.env.send_update(group, instr, side, price, qty,
                                   self.next_seq(group, skip), **flags)

    async def snapshot(self, group, items, end=True):
        """Send items [((instr, side), (price, qty))] as one snapshot."""
        items = list(items)
        for n, ((instr, side), (price, qty)) in enumerate(items):
            await self.env.send_update(group, instr, side, price, qty,
                                       self.next_seq(group),
                                       snapshot=True,
                                       start=(n == 0),
                                       end=end and n == len(items) - 1)

    async def write_cfg(self, group, **fields):
        old = self.model.cfg(group)
        new = dict(old, **fields)
        if new['count'] != old['count']:
            self.sb.sample_count_change(group, old['count'], new['count'])
        self.sb.reconfig_window(group, [old, new])
        resp = await self.env.csr_write(beats.group_reg(group, beats.CFG),
                                        cfg_word(new))
        assert resp == beats.RESP_OKAY, 'CFG write refused: %s' % resp
        self.model.configure(group, **fields)

    async def write_masks(self, group, bid_mask=None, ask_mask=None):
        old = self.model.cfg(group)
        new = dict(old)
        if bid_mask is not None:
            new['bid_mask'] = bid_mask
        if ask_mask is not None:
            new['ask_mask'] = ask_mask
        # A launch between the two writes sees the new bid mask alone
        between = dict(old, bid_mask=new['bid_mask'])
        self.sb.reconfig_window(group, [old, between, new])
        for offset, name in ((beats.BID_MASK, 'bid_mask'),
                             (beats.ASK_MASK, 'ask_mask')):
            if new[name] != old[name]:
                resp = await self.env.csr_write(
                    beats.group_reg(group, offset), new[name])
                assert resp == beats.RESP_OKAY
                self.model.configure(group, **{name: new[name]})

    # Checks

    def raise_errors(self):
        if self.sb.errors:
            raise AssertionError('%d scoreboard errors, first: %s' % (
                len(self.sb.errors), self.sb.errors[0]))
        self.env.check()

    async def settle(self, cycles=SETTLE):
        # The quiet count starts at the last port activity, which can be
        # long before a register write, so run the full count first.
        await self.env.drain()
        await self.env.cycles(cycles)
        await self.env.wait_quiet(cycles)
        for group in range(self.groups):
            self.sb.close_window(group)
        self.raise_errors()
        self.sb.check_final()

    def expect(self, group, target, value):
        """The engine's last quote for the entry is the hand-worked value,
        and the model agrees with it."""
        model_value = self.model.final(group)[target]
        assert model_value == value, (
            'model gives %s for group %d %s, hand-worked %s' % (
                show(model_value), group, entry_name(target), show(value)))
        sent = self.sb.last_sent[group][target]
        assert sent == value, 'group %d %s: engine sent %s, expected %s' % (
            group, entry_name(target), show(sent), show(value))

    def expect_only(self, group, values):
        """The listed entries as given and every other entry absent."""
        for target in range(pricing.ENTRIES):
            self.expect(group, target, values.get(target))

    def report(self):
        log = self.dut._log
        log.info('quotes received %d, deletes %d', self.sb.received,
                 self.sb.deletes)
        for line in coverage_lines():
            log.info('cover %s', line)


def book(quotes):
    return list(quotes.items())


# Every rule of the candidate paths, one small book per group

RULE_BOOKS = [
    # bid(4) + bid(2,4)
    ({(4, BID): (500, 10), (S(2, 4), BID): (7, 4)},
     {entry_of(2, BID): Quote(507, 4, 1, 2)}),
    # bid(0) - ask(0,2)
    ({(0, BID): (480, 6), (S(0, 2), ASK): (-20, 9)},
     {entry_of(2, BID): Quote(500, 6, 1, 2)}),
    # bid(0) - ask(0,3) + bid(2,3), bid(0) - ask(0,3), ask(0,3) - bid(2,3)
    ({(0, BID): (480, 6), (S(0, 3), ASK): (-30, 2), (S(2, 3), BID): (-5, 8)},
     {entry_of(2, BID): Quote(505, 2, 2, 3),
      entry_of(3, BID): Quote(510, 2, 1, 2),
      entry_of(S(0, 2), ASK): Quote(-25, 2, 2, 2)}),
    # ask(4) + ask(2,4)
    ({(4, ASK): (510, 3), (S(2, 4), ASK): (6, 5)},
     {entry_of(2, ASK): Quote(516, 3, 1, 2)}),
    # ask(0) - bid(0,2)
    ({(0, ASK): (490, 3), (S(0, 2), BID): (-25, 5)},
     {entry_of(2, ASK): Quote(515, 3, 1, 2)}),
    # bid(0) - ask(1) and ask(0) - bid(1)
    ({(0, BID): (100, 5), (0, ASK): (101, 7), (1, BID): (97, 2),
      (1, ASK): (98, 3)},
     {entry_of(S(0, 1), BID): Quote(2, 3, 1, 2),
      entry_of(S(0, 1), ASK): Quote(4, 2, 1, 2)}),
    # bid(1,3) + bid(3,4)
    ({(S(1, 3), BID): (4, 5), (S(3, 4), BID): (6, 2)},
     {entry_of(S(1, 4), BID): Quote(10, 2, 2, 2)}),
    # -ask(0,1) + bid(0,4)
    ({(S(0, 1), ASK): (3, 5), (S(0, 4), BID): (9, 7)},
     {entry_of(S(1, 4), BID): Quote(6, 5, 2, 2)}),
    # ask(1,5) - bid(4,5)
    ({(S(1, 5), ASK): (12, 5), (S(4, 5), BID): (2, 7)},
     {entry_of(S(1, 4), ASK): Quote(10, 5, 2, 2)}),
    # bid(5) + bid(3,5) + bid(1,3), with bid(3) and bid(1,5) on the way
    ({(5, BID): (300, 9), (S(3, 5), BID): (11, 9), (S(1, 3), BID): (13, 9)},
     {entry_of(1, BID): Quote(324, 9, 2, 3),
      entry_of(3, BID): Quote(311, 9, 1, 2),
      entry_of(S(1, 5), BID): Quote(24, 9, 2, 2)}),
    # ask(1) - bid(1,5) + ask(4,5), ask(1) - bid(1,5), bid(1,5) - ask(4,5)
    ({(1, ASK): (300, 4), (S(1, 5), BID): (20, 9), (S(4, 5), ASK): (-3, 6)},
     {entry_of(4, ASK): Quote(277, 4, 2, 3),
      entry_of(5, ASK): Quote(280, 4, 1, 2),
      entry_of(S(1, 4), BID): Quote(23, 6, 2, 2)}),
    # ask(0) - bid(0,3) + ask(2,3), quantity from the smallest leg
    ({(0, ASK): (490, 3), (S(0, 3), BID): (-30, 5), (S(2, 3), ASK): (-4, 1)},
     {entry_of(2, ASK): Quote(516, 1, 2, 3),
      entry_of(3, ASK): Quote(520, 3, 1, 2),
      entry_of(S(0, 2), BID): Quote(-26, 1, 2, 2)}),
]


@cocotb.test()
async def test_path_rules(dut):
    """Every leg rule on both sides, one small book per group."""
    bench = Bench(dut)
    await bench.start(seed=11)
    for group, (quotes, _) in enumerate(RULE_BOOKS):
        await bench.snapshot(group, book(quotes))
    await bench.settle()
    for group, (_, expected) in enumerate(RULE_BOOKS):
        bench.expect_only(group, expected)
    bench.report()


@cocotb.test()
async def test_cross_suppression(dut):
    """Implied at, above and below the direct opposite side."""
    bench = Bench(dut)
    await bench.start(seed=12)

    # Group 0: implied bid(2) is 110 through 4 and 105 through 0
    await bench.snapshot(0, book({(4, BID): (100, 1), (S(2, 4), BID): (10, 1),
                                  (0, BID): (100, 1),
                                  (S(0, 2), ASK): (-5, 1)}))
    # Group 1: implied ask(0,2) is ask(0,1) + ask(1,2) = 7
    await bench.snapshot(1, book({(S(0, 1), ASK): (3, 2),
                                  (S(1, 2), ASK): (4, 2)}))
    await bench.settle()
    bid2 = entry_of(2, BID)
    ask02 = entry_of(S(0, 2), ASK)
    bench.expect(0, bid2, Quote(110, 1, 1, 2))
    bench.expect(1, ask02, Quote(7, 2, 2, 2))

    # The runner-up at 105 never replaces a suppressed winner
    steps = [(111, 6, True), (110, 7, False), (109, 8, False)]
    for bid_direct, ask_direct, kept in steps:
        await bench.update(0, 2, ASK, bid_direct, 4)
        await bench.update(1, S(0, 2), BID, ask_direct, 1)
        await bench.settle()
        bench.expect(0, bid2, Quote(110, 1, 1, 2) if kept else None)
        bench.expect(1, ask02, Quote(7, 2, 2, 2) if kept else None)

    # Opposite side withdrawn
    await bench.update(0, 2, ASK, 109, 0)
    await bench.update(1, S(0, 2), BID, 8, 0)
    await bench.settle()
    bench.expect(0, bid2, Quote(110, 1, 1, 2))
    bench.expect(1, ask02, Quote(7, 2, 2, 2))
    bench.report()


@cocotb.test()
async def test_masks(dut):
    """Eligibility masks withdraw and restore single entries."""
    bench = Bench(dut)
    await bench.start(seed=13)
    quotes, expected = RULE_BOOKS[5]
    await bench.snapshot(3, book(quotes))
    await bench.settle()
    bench.expect_only(3, expected)
    bid01 = entry_of(S(0, 1), BID)
    ask01 = entry_of(S(0, 1), ASK)
    full = pricing.FULL_MASK

    await bench.write_masks(3, bid_mask=full & ~(1 << S(0, 1)))
    await bench.settle()
    bench.expect(3, bid01, None)
    bench.expect(3, ask01, expected[ask01])

    await bench.write_masks(3, ask_mask=1 << S(0, 1))
    await bench.settle()
    bench.expect(3, ask01, expected[ask01])

    await bench.write_masks(3, ask_mask=full & ~(1 << S(0, 1)))
    await bench.settle()
    bench.expect(3, bid01, None)
    bench.expect(3, ask01, None)

    await bench.write_masks(3, bid_mask=full, ask_mask=full)
    await bench.settle()
    bench.expect_only(3, expected)
    bench.report()


@cocotb.test()
async def test_tie_break(dut):
    """Leg-key ties and generation-1 against generation-2 ties."""
    bench = Bench(dut)
    await bench.start(seed=14)
    bid2 = entry_of(2, BID)
    ask13 = entry_of(S(1, 3), ASK)
    bid24 = entry_of(S(2, 4), BID)

    # Group 0: 110 through 0 (key 0,7) and through 4 (key 4,16)
    await bench.snapshot(0, book({(0, BID): (100, 1), (S(0, 2), ASK): (-10, 1),
                                  (4, BID): (103, 2),
                                  (S(2, 4), BID): (7, 2)}))
    # Group 1: generation 1 through 4 ties generation 2 through 0 and 1
    await bench.snapshot(1, book({(4, BID): (103, 2), (S(2, 4), BID): (7, 2),
                                  (0, BID): (100, 5),
                                  (S(0, 1), ASK): (-4, 5),
                                  (S(1, 2), ASK): (-6, 5)}))
    # Group 2: spread (1,3) ask from outrights ties ask(1,2) + ask(2,3)
    await bench.snapshot(2, book({(1, ASK): (105, 2), (3, BID): (100, 2),
                                  (S(1, 2), ASK): (2, 9),
                                  (S(2, 3), ASK): (3, 9)}))
    # Group 3: two generation-2 spread paths at 5
    await bench.snapshot(3, book({(S(0, 2), ASK): (-4, 3),
                                  (S(0, 4), BID): (1, 3),
                                  (S(2, 5), BID): (2, 8),
                                  (S(4, 5), ASK): (-3, 8)}))
    await bench.settle()
    bench.expect(0, bid2, Quote(110, 1, 1, 2))
    bench.expect(1, bid2, Quote(110, 2, 1, 2))
    bench.expect(2, ask13, Quote(5, 2, 1, 2))
    bench.expect(3, bid24, Quote(5, 3, 2, 2))

    # Move the winners off the tie
    await bench.update(0, 0, BID, 99, 1)
    await bench.update(1, 4, BID, 102, 2)
    await bench.update(2, 1, ASK, 106, 2)
    await bench.update(3, S(0, 4), BID, 0, 3)
    await bench.settle()
    bench.expect(0, bid2, Quote(110, 2, 1, 2))
    bench.expect(1, bid2, Quote(110, 5, 2, 3))
    bench.expect(2, ask13, Quote(5, 9, 2, 2))
    bench.expect(3, bid24, Quote(5, 8, 2, 2))
    bench.report()


@cocotb.test()
async def test_overflow(dut):
    """Two-leg and three-leg sums at and past the price limits."""
    bench = Bench(dut)
    await bench.start(seed=15)
    bid2 = entry_of(2, BID)
    ask2 = entry_of(2, ASK)
    cases = [
        # group, book, target, value, breaking update
        (0, {(4, BID): (PRICE_MAX - 7, 1), (S(2, 4), BID): (7, 1)},
         bid2, Quote(PRICE_MAX, 1, 1, 2), (S(2, 4), BID, 8, 1)),
        (1, {(0, BID): (PRICE_MIN + 5, 1), (S(0, 2), ASK): (5, 1)},
         bid2, Quote(PRICE_MIN, 1, 1, 2), (S(0, 2), ASK, 6, 1)),
        (2, {(0, BID): (PRICE_MAX, 1), (S(0, 3), ASK): (-10, 1),
             (S(2, 3), BID): (-10, 1)},
         bid2, Quote(PRICE_MAX, 1, 2, 3), (S(2, 3), BID, -9, 1)),
        (3, {(0, ASK): (PRICE_MIN, 1), (S(0, 3), BID): (1, 1),
             (S(2, 3), ASK): (1, 1)},
         ask2, Quote(PRICE_MIN, 1, 2, 3), (S(2, 3), ASK, 0, 1)),
        (4, {(0, BID): (-1, 1), (S(0, 2), ASK): (PRICE_MIN, 1)},
         bid2, Quote(PRICE_MAX, 1, 1, 2), (0, BID, 0, 1)),
    ]
    for group, quotes, _, _, _ in cases:
        await bench.snapshot(group, book(quotes))

    # The overflowing path through 4 leaves the one through 0 to win
    await bench.snapshot(5, book({(4, BID): (PRICE_MAX, 1),
                                  (S(2, 4), BID): (1, 1), (0, BID): (100, 3),
                                  (S(0, 2), ASK): (-10, 3)}))
    await bench.settle()
    for group, _, target, value, _ in cases:
        bench.expect(group, target, value)
    bench.expect(5, bid2, Quote(110, 3, 1, 2))

    for group, _, _, _, (instr, side, price, qty) in cases:
        await bench.update(group, instr, side, price, qty)
    await bench.settle()
    for group, _, target, _, _ in cases:
        bench.expect(group, target, None)
    bench.report()


@cocotb.test()
async def test_absent_legs(dut):
    """Quantity 0 legs and removal of a leg of a best implied."""
    bench = Bench(dut)
    await bench.start(seed=16)
    bid2 = entry_of(2, BID)
    bid3 = entry_of(3, BID)

    # Group 0: generation 1 with a single path
    await bench.snapshot(0, book({(4, BID): (500, 10),
                                  (S(2, 4), BID): (7, 4)}))
    # Group 1: generation 2 with a single path
    await bench.snapshot(1, book({(0, BID): (480, 6),
                                  (S(0, 3), ASK): (-30, 2),
                                  (S(2, 3), BID): (-5, 8)}))
    # Group 2: the 110 path is removed and the 105 path takes over
    await bench.snapshot(2, book({(4, BID): (103, 2), (S(2, 4), BID): (7, 2),
                                  (0, BID): (100, 3),
                                  (S(0, 2), ASK): (-5, 3)}))
    # Group 3: a leg sent with quantity 0 is absent
    await bench.snapshot(3, book({(4, BID): (500, 0),
                                  (S(2, 4), BID): (7, 4)}))
    await bench.settle()
    bench.expect(0, bid2, Quote(507, 4, 1, 2))
    bench.expect(1, bid2, Quote(505, 2, 2, 3))
    bench.expect(2, bid2, Quote(110, 2, 1, 2))
    bench.expect_only(3, {})

    await bench.update(0, S(2, 4), BID, 7, 0)
    await bench.update(1, S(2, 3), BID, -5, 0)
    await bench.update(2, S(2, 4), BID, 7, 0)
    await bench.update(3, 4, BID, 500, 3)
    await bench.settle()
    bench.expect(0, bid2, None)
    bench.expect(1, bid2, None)
    bench.expect(1, bid3, Quote(510, 2, 1, 2))
    bench.expect(2, bid2, Quote(105, 3, 1, 2))
    bench.expect(3, bid2, Quote(507, 3, 1, 2))

    # Generation 1 removed while generation 2 stands behind it
    await bench.update(1, 3, BID, 480, 4)
    await bench.update(1, S(2, 3), BID, -5, 8)
    await bench.settle()
    bench.expect(1, bid2, Quote(505, 2, 2, 3))
    await bench.update(1, S(0, 3), ASK, -30, 0)
    await bench.settle()
    bench.expect(1, bid2, Quote(475, 4, 1, 2))
    bench.report()


def rich_book(shift=0):
    """A full book near fair value, so implieds both survive and cross."""
    fair = [10000 - 7 * k + shift for k in range(6)]
    quotes = {}
    for k in range(6):
        quotes[(k, BID)] = (fair[k] - 2 - k % 2, 10 + k)
        quotes[(k, ASK)] = (fair[k] + 2 + k % 3, 20 - k)
    for i, j in pricing.SPREAD_PAIRS:
        value = fair[i] - fair[j]
        quotes[(S(i, j), BID)] = (value - 1 - (i + j) % 3, 3 + i + j)
        quotes[(S(i, j), ASK)] = (value + 1 + (i * j) % 2, 4 + j)
    return quotes


@cocotb.test()
async def test_expiration_count(dut):
    """Counts 6 down to 2 and back, including a cut with quotes unsent."""
    bench = Bench(dut)
    await bench.start(seed=17)
    await bench.snapshot(0, book(rich_book()))
    await bench.settle()
    assert any(v is not None for v in bench.model.final(0)), \
        'the book should imply something'

    for count in (5, 4, 3, 2, 6, 2, 6):
        await bench.write_cfg(0, count=count)
        await bench.settle()
        for target in range(pricing.ENTRIES):
            instr = pricing.instr_of(target)
            if not pricing.in_count(instr, count):
                bench.expect(0, target, None)

    # Hold the quote port so the cut meets quotes not yet sent
    bench.env.set_ready(0)
    for k in range(6):
        await bench.update(0, k, BID, 10000 - 7 * k - 1, 1)
    await bench.env.drain()
    await bench.env.cycles(150)
    await bench.write_cfg(0, count=3)
    await bench.env.cycles(50)
    bench.env.set_ready(1.0)
    await bench.settle()
    for target in range(pricing.ENTRIES):
        if not pricing.in_count(pricing.instr_of(target), 3):
            bench.expect(0, target, None)

    # Legs outside the count are stored and come back
    await bench.update(0, 5, ASK, 9960, 7)
    await bench.write_cfg(0, count=6)
    await bench.settle()
    bench.report()


@cocotb.test()
async def test_generation_limit(dut):
    """Generation limits 0, 1 and 2."""
    bench = Bench(dut)
    await bench.start(seed=18)
    await bench.snapshot(1, book(rich_book(shift=3)))
    await bench.snapshot(2, book(RULE_BOOKS[2][0]))
    await bench.settle()
    bench.expect_only(2, RULE_BOOKS[2][1])

    for genlim in (1, 0, 2, 0, 1):
        await bench.write_cfg(1, genlim=genlim)
        await bench.write_cfg(2, genlim=genlim)
        await bench.settle()
        for group in (1, 2):
            for target in range(pricing.ENTRIES):
                sent = bench.sb.last_sent[group][target]
                assert sent is None or sent.gen <= genlim, (
                    'group %d %s: generation %d above limit %d' % (
                        group, entry_name(target), sent.gen, genlim))
        if genlim == 1:
            bench.expect_only(2, {entry_of(3, BID): Quote(510, 2, 1, 2)})
        if genlim == 0:
            bench.expect_only(2, {})
    bench.report()


@cocotb.test()
async def test_not_live(dut):
    """Withdraw on a gap, nothing in SYNC, and delayed tails squashed."""
    bench = Bench(dut)
    await bench.start(seed=19)
    quotes = rich_book()
    await bench.snapshot(4, book(quotes))
    await bench.snapshot(5, book(RULE_BOOKS[0][0]))
    await bench.settle()
    present = bench.model.final(4)

    # Late tails that fail: error, old sequence, group change
    await bench.env.send_update(4, 0, BID, 9990, 1, bench.seq[4], error=True,
                                tail_delay=20)
    await bench.env.send_update(4, 0, BID, 9990, 1, bench.seq[4] - 2,
                                tail_delay=25)
    await bench.env.send_update(5, 4, BID, 1, 1, bench.seq[5], tail_delay=12,
                                error=True)
    await bench.env.send_update(4, 0, BID, 9990, 1, bench.seq[4],
                                tail_delay=15, tail_dest=6)
    await bench.settle()
    assert bench.model.final(4) == present
    bench.expect_only(5, RULE_BOOKS[0][1])

    # A gap, with its tail late as well, withdraws every quote
    await bench.update(4, 1, BID, 9990, 1, skip=3, tail_delay=18)
    await bench.settle()
    bench.expect_only(4, {})

    # Stale updates change nothing
    await bench.update(4, 0, BID, 9999, 1)
    await bench.settle()
    bench.expect_only(4, {})

    # A snapshot without its end leaves the group in SYNC
    items = book(quotes)
    await bench.snapshot(4, items[:-1], end=False)
    await bench.settle()
    bench.expect_only(4, {})
    await bench.env.send_update(4, items[-1][0][0], items[-1][0][1],
                                items[-1][1][0], items[-1][1][1],
                                bench.next_seq(4), snapshot=True, end=True)
    await bench.settle()
    assert bench.model.final(4) == present
    bench.report()
