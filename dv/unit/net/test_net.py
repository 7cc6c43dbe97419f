"""Unit tests of the pricing networks against the reference pricing model."""

import collections
import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", ".."))
from model import pricing  # noqa: E402

ENTRIES = 42
ROWS = 6
SPREAD_LANES = 5
LATENCY = 8
CLOCK_NS = 10
PRICE_W = 32
QTY_W = 24
ENTRY_W = 6

PRICE_MASK = (1 << PRICE_W) - 1
QTY_MAX = (1 << QTY_W) - 1
PRICE_MIN = -(1 << 31)
PRICE_MAX = (1 << 31) - 1

EDGE_PRICES = [PRICE_MIN, PRICE_MIN + 1, PRICE_MIN + 2, PRICE_MAX,
               PRICE_MAX - 1, PRICE_MAX - 2, 0, 1, -1, 1 << 30, -(1 << 30),
               (1 << 30) + 1, -(1 << 30) - 1]

MODES = ["tight", "flat", "wide", "edge", "mixed", "sparse"]


def seed_of(offset):
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1")) * 1000 + offset


def row_entries(row):
    """Entries produced in one row: outright bid, outright ask, spread lanes."""
    outright = [2 * row, 2 * row + 1]
    spread = [12 + SPREAD_LANES * row + lane for lane in range(SPREAD_LANES)]
    return outright, spread


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read(signal):
    value = signal.value
    if hasattr(value, "is_resolvable") and not value.is_resolvable:
        raise ValueError(f"{signal._name} is unresolved: {value}")
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


class Launch:
    """One launch: the image half, the descriptor and the overlay."""

    def __init__(self, prices, qtys, valids, count, genlim, spec=False,
                 overlay_entry=0, overlay_price=0, overlay_qty=0):
        self.prices = prices
        self.qtys = qtys
        self.valids = valids
        self.count = count
        self.genlim = genlim
        self.spec = spec
        self.overlay_entry = overlay_entry
        self.overlay_price = overlay_price
        self.overlay_qty = overlay_qty

    def book(self):
        """Book as the model takes it: quantity 0 for an entry not valid."""
        book = [(self.prices[e] & PRICE_MASK,
                 self.qtys[e] if self.valids[e] else 0)
                for e in range(ENTRIES)]
        if self.spec:
            book[self.overlay_entry] = (self.overlay_price & PRICE_MASK,
                                        self.overlay_qty)
        return book


class BookMaker:
    """Random books of several flavours."""

    def __init__(self, rng):
        self.rng = rng

    def qty(self):
        roll = self.rng.random()
        if roll < 0.1:
            return 0
        if roll < 0.2:
            return QTY_MAX
        if roll < 0.3:
            return self.rng.randint(1, QTY_MAX)
        return self.rng.randint(1, 50)

    def prices(self, mode):
        rng = self.rng
        prices = [0] * ENTRIES
        if mode in ("tight", "sparse"):
            base = rng.randint(-1000, 1000)
            mid = [base + rng.randint(-3, 3) for _ in range(6)]
            for k in range(6):
                prices[2 * k] = mid[k] - rng.randint(0, 2)
                prices[2 * k + 1] = mid[k] + rng.randint(0, 2)
            for i, j in pricing.SPREAD_PAIRS:
                instr = pricing.spread_instr(i, j)
                center = mid[i] - mid[j]
                prices[2 * instr] = center - rng.randint(0, 2)
                prices[2 * instr + 1] = center + rng.randint(0, 2)
        elif mode == "flat":
            prices = [rng.choice([-1, 0, 0, 1]) for _ in range(ENTRIES)]
        elif mode == "wide":
            prices = [rng.randint(PRICE_MIN, PRICE_MAX) for _ in range(ENTRIES)]
        elif mode == "edge":
            prices = [rng.choice(EDGE_PRICES) for _ in range(ENTRIES)]
        else:
            prices = [rng.choice(EDGE_PRICES) if rng.random() < 0.5
                      else rng.randint(-5, 5) for _ in range(ENTRIES)]
        return prices

    def launch(self, mode=None, count=None, genlim=None, spec=None):
        rng = self.rng
        mode = mode or rng.choice(MODES)
        prices = self.prices(mode)
        qtys = [self.qty() for _ in range(ENTRIES)]
        keep = 0.45 if mode == "sparse" else 0.92
        valids = [rng.random() < keep for _ in range(ENTRIES)]
        count = rng.randint(2, 6) if count is None else count
        genlim = rng.randint(0, 2) if genlim is None else genlim
        spec = rng.random() < 0.3 if spec is None else spec
        launch = Launch(prices, qtys, valids, count, genlim, spec)
        if spec:
            launch.overlay_entry = rng.randrange(ENTRIES)
            launch.overlay_price = self.prices(mode)[launch.overlay_entry]
            launch.overlay_qty = self.qty()
        return launch


class NetBench:
    """Drives both networks and checks every row against the model.

    Inputs are written and outputs read at the falling edge, so a value
    written in step n is sampled by the rising edge that ends cycle n.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.maker = BookMaker(self.rng)
        self.cycle = 0
        self.expected = {}
        self.failures = []
        self.rows_checked = 0
        self.stats = collections.Counter()
        self.held = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        self.dut.rst.value = 1
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.cycle = 0

    def fail(self, text):
        self.failures.append(f"cycle {self.cycle}: {text}")

    # Inputs

    def junk_descriptor(self):
        dut = self.dut
        rng = self.rng
        dut.desc_valid.value = 0
        dut.desc_count.value = rng.randrange(8)
        dut.desc_genlim.value = rng.randrange(4)
        dut.desc_spec.value = rng.randrange(2)
        dut.desc_overlay_entry.value = rng.randrange(64)
        dut.desc_overlay_price.value = rng.getrandbits(PRICE_W)
        dut.desc_overlay_qty.value = rng.getrandbits(QTY_W)

    def drive_image(self, prices, qtys, valids):
        price_bus = 0
        qty_bus = 0
        valid_bus = 0
        for e in range(ENTRIES):
            price_bus |= (prices[e] & PRICE_MASK) << (PRICE_W * e)
            qty_bus |= (qtys[e] & QTY_MAX) << (QTY_W * e)
            valid_bus |= int(valids[e]) << e
        self.dut.image_price.value = price_bus
        self.dut.image_qty.value = qty_bus
        self.dut.image_valid.value = valid_bus

    def idle_inputs(self):
        """Between launches the image and descriptor may hold anything."""
        self.junk_descriptor()
        junk = self.maker.launch(mode="wide")
        self.drive_image(junk.prices, junk.qtys, junk.valids)

    def drive_launch(self, launch):
        dut = self.dut
        dut.desc_valid.value = 1
        dut.desc_count.value = launch.count
        dut.desc_genlim.value = launch.genlim
        dut.desc_spec.value = int(launch.spec)
        dut.desc_overlay_entry.value = launch.overlay_entry
        dut.desc_overlay_price.value = launch.overlay_price & PRICE_MASK
        dut.desc_overlay_qty.value = launch.overlay_qty
        self.drive_image(launch.prices, launch.qtys, launch.valids)

    # Expected rows

    def expect_launch(self, launch):
        book = launch.book()
        for row in range(ROWS):
            due = self.cycle + LATENCY + row
            if due in self.expected:
                self.fail(f"two launches expect results in cycle {due}")
            self.expected[due] = (row, launch, book)

    def tally(self, book, entry, count, genlim, quote):
        """Cover points, from the model's view of the paths."""
        if quote is None:
            self.stats["absent"] += 1
            return
        self.stats[f"gen{quote.gen}_legs{quote.legs}"] += 1
        if abs(quote.price) >= (1 << 31) - 4:
            self.stats["winner_at_limit"] += 1
        best = []
        for path in pricing.paths(entry):
            if path.gen > genlim:
                continue
            legs_present = all(pricing.leg_present(book, leg.entry, count)
                               for leg in path.legs)
            value = pricing.path_quote(book, path, count)
            if legs_present and value is None:
                self.stats["overflow_path"] += 1
            if value is not None and value.price == quote.price:
                best.append(path)
        if len({path.gen for path in best}) > 1:
            self.stats["tie_gen1_gen2"] += 1
        if len({path.key for path in best if path.gen == quote.gen}) > 1:
            self.stats["tie_same_gen"] += 1

    def check_lane(self, name, entry, launch, book, present, price, qty,
                   gen, legs, opp_valid, opp_price):
        want = pricing.best_path(book, entry, launch.count, launch.genlim)
        self.tally(book, entry, launch.count, launch.genlim, want)
        got = (present, to_signed(price, PRICE_W), qty, gen, legs)
        if want is None:
            expect = (0, 0, 0, 0, 0)
        else:
            expect = (1, want.price, want.qty, want.gen, want.legs)
        if got != expect:
            self.fail(f"{name} entry {entry}: got (present, price, qty, gen, "
                      f"legs) {got}, model {expect}")

        want_opp = pricing.opposite_direct(book, entry, launch.count)
        if want_opp is None:
            if opp_valid:
                self.fail(f"{name} entry {entry}: opposite quote valid, "
                          f"model has none")
        elif not opp_valid or to_signed(opp_price, PRICE_W) != want_opp:
            self.fail(f"{name} entry {entry}: opposite ({opp_valid}, "
                      f"{to_signed(opp_price, PRICE_W)}), model {want_opp}")

    def check_outputs(self):
        dut = self.dut
        try:
            outright_valid = read(dut.outright_valid)
            spread_valid = read(dut.spread_valid)
        except ValueError as error:
            self.fail(str(error))
            return
        due = self.expected.pop(self.cycle, None)
        if due is None:
            if outright_valid or spread_valid:
                self.fail(f"result valid without a launch (outright "
                          f"{outright_valid}, spread {spread_valid})")
            return
        row, launch, book = due
        if not (outright_valid and spread_valid):
            self.fail(f"row {row} missing (outright {outright_valid}, "
                      f"spread {spread_valid})")
            return
        try:
            values = {name: read(getattr(dut, name)) for name in (
                "outright_row", "outright_present", "outright_price",
                "outright_qty", "outright_gen", "outright_legs",
                "outright_opp_valid", "outright_opp_price", "spread_row",
                "spread_present", "spread_price", "spread_qty", "spread_gen",
                "spread_legs", "spread_opp_valid", "spread_opp_price")}
        except ValueError as error:
            self.fail(str(error))
            return
        if values["outright_row"] != row or values["spread_row"] != row:
            self.fail(f"rows {values['outright_row']}/{values['spread_row']},"
                      f" expected {row}")
        outright, spread = row_entries(row)
        for prefix, entries in (("outright", outright), ("spread", spread)):
            for lane, entry in enumerate(entries):
                def field(key, width):
                    return (values[f"{prefix}_{key}"] >> (width * lane)) & \
                        ((1 << width) - 1)
                self.check_lane(
                    f"{prefix} lane {lane}", entry, launch, book,
                    field("present", 1), field("price", PRICE_W),
                    field("qty", QTY_W), field("gen", 2), field("legs", 2),
                    field("opp_valid", 1), field("opp_price", PRICE_W))
        self.rows_checked += 1

    # Cycle loop

    async def step(self, launch=None, hold=False):
        """One cycle: check outputs, then drive a launch, hold or idle."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check_outputs()
        if launch is not None:
            self.drive_launch(launch)
            self.expect_launch(launch)
        elif hold:
            self.junk_descriptor()
        else:
            self.idle_inputs()

    async def run(self, launch, gap=0):
        """A launch, its five held cycles, then gap idle cycles."""
        await self.step(launch=launch)
        for _ in range(ROWS - 1):
            await self.step(hold=True)
        for _ in range(gap):
            await self.step()

    async def drain(self):
        for _ in range(LATENCY + ROWS + 2):
            await self.step()
        if self.expected:
            self.fail(f"rows never seen, due in cycles {sorted(self.expected)}")

    def finish(self, cover=()):
        log = self.dut._log
        log.info("rows checked: %d, cover: %s", self.rows_checked,
                 dict(sorted(self.stats.items())))
        for text in self.failures[:20]:
            log.error(text)
        assert not self.failures, f"{len(self.failures)} mismatches"
        assert self.rows_checked > 0, "no rows checked"
        missed = [name for name in cover if self.stats[name] == 0]
        assert not missed, f"cover points never hit: {missed}"


@cocotb.test()
async def test_examples(dut):
    """Hand-built books: empty, one gen-1 path, the interface examples."""
    bench = NetBench(dut, seed_of(1))
    await bench.start()

    empty = Launch([0] * ENTRIES, [0] * ENTRIES, [False] * ENTRIES, 6, 2)
    await bench.run(empty, gap=3)

    # Outright 2 bid through 4 (bid(4) + bid(2,4)), through 0 (bid(0) -
    # ask(0,2)) and through 0 and 3 (bid(0) - ask(0,3) + bid(2,3))
    prices = [0] * ENTRIES
    qtys = [0] * ENTRIES
    valids = [True] * ENTRIES

    def put(instr, side, price, qty):
        prices[2 * instr + side] = price
        qtys[2 * instr + side] = qty

    put(4, 0, 100, 5)
    put(pricing.spread_instr(2, 4), 0, 7, 3)
    put(0, 0, 120, 9)
    put(pricing.spread_instr(0, 2), 1, 14, 4)
    put(pricing.spread_instr(0, 3), 1, 10, 8)
    put(pricing.spread_instr(2, 3), 0, -3, 2)
    for genlim in (0, 1, 2):
        book = Launch(list(prices), list(qtys), list(valids), 6, genlim)
        await bench.run(book)
    await bench.run(Launch(list(prices), list(qtys), list(valids), 4, 2))
    await bench.run(Launch(list(prices), list(qtys), list(valids), 2, 2))
    await bench.drain()
    bench.finish(cover=("gen1_legs2", "gen2_legs3", "absent"))


@cocotb.test()
async def test_sweep(dut):
    """Every count and generation limit, random books, back to back."""
    bench = NetBench(dut, seed_of(2))
    await bench.start()
    per_setting = int(os.environ.get("NET_LAUNCHES", "10"))
    for count in range(2, 7):
        for genlim in range(3):
            for _ in range(per_setting):
                launch = bench.maker.launch(count=count, genlim=genlim)
                gap = 0 if bench.rng.random() < 0.7 else bench.rng.randint(1, 9)
                await bench.run(launch, gap=gap)
    await bench.drain()
    bench.finish(cover=("gen1_legs2", "gen2_legs3", "gen2_legs2", "absent",
                        "overflow_path", "winner_at_limit", "tie_gen1_gen2",
                        "tie_same_gen"))


@cocotb.test()
async def test_ties_and_limits(dut):
    """Flat and edge books, full count, where ties and overflow crowd."""
    bench = NetBench(dut, seed_of(3))
    await bench.start()
    for index in range(int(os.environ.get("NET_LAUNCHES", "10")) * 6):
        mode = ("flat", "edge", "mixed")[index % 3]
        await bench.run(bench.maker.launch(mode=mode, count=6, genlim=2))
    await bench.drain()
    bench.finish(cover=("tie_gen1_gen2", "tie_same_gen", "overflow_path",
                        "winner_at_limit"))


@cocotb.test()
async def test_overlay(dut):
    """Every launch carries an overlay, including quantity 0 and a
    replaced entry that was not valid in the image."""
    bench = NetBench(dut, seed_of(4))
    await bench.start()
    for index in range(int(os.environ.get("NET_LAUNCHES", "10")) * 6):
        launch = bench.maker.launch(spec=True, genlim=2)
        if index % 4 == 1:
            launch.overlay_qty = 0
        if index % 4 == 2:
            launch.valids[launch.overlay_entry] = False
            launch.overlay_qty = bench.rng.randint(1, 20)
        await bench.run(launch, gap=bench.rng.choice([0, 0, 2]))
    await bench.drain()
    bench.finish(cover=("gen1_legs2", "gen2_legs3"))


@cocotb.test()
async def test_reset_in_launch(dut):
    """A reset in mid-launch leaves no result behind and the next launch
    runs normally."""
    bench = NetBench(dut, seed_of(5))
    await bench.start()
    await bench.run(bench.maker.launch(count=6, genlim=2))
    await bench.step(launch=bench.maker.launch(count=6, genlim=2))
    await bench.step(hold=True)
    # Rows of both launches still in the pipeline are gone
    dut.rst.value = 1
    bench.expected.clear()
    await bench.step(hold=True)
    dut.rst.value = 0
    for _ in range(LATENCY + ROWS):
        await bench.step()
    await bench.run(bench.maker.launch(count=5, genlim=2))
    await bench.drain()
    bench.finish()
