"""Unit tests of adm_store against a dictionary model of the direct book."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

ENTRIES = 42
PRICE_W = 32
QTY_W = 24
SNAPSHOT_DELAY = 6
SHOW_DELAY = 7
SLOT = 6
COMMIT_SPACING = 2
CLOCK_NS = 10

PRICE_MASK = (1 << PRICE_W) - 1
QTY_MASK = (1 << QTY_W) - 1


class BookModel:
    """Committed book per group: entry -> (price, qty) for valid entries."""

    def __init__(self, groups):
        self.groups = groups
        self.book = {}
        self.reset()

    def reset(self):
        self.book = {group: {} for group in range(self.groups)}

    def commit(self, group, entry, price, qty, clear):
        if clear:
            self.book[group] = {}
        self.book[group][entry] = (price, qty)

    def image(self, group):
        return dict(self.book[group])


class StoreBench:
    """Drives one cycle per step and checks the image outputs every cycle.

    Inputs are written and outputs read at the falling edge, so everything
    written in step n is sampled at the rising edge that ends cycle n.
    """

    def __init__(self, dut):
        self.dut = dut
        self.groups = int(dut.GROUPS.value)
        self.model = BookModel(self.groups)
        self.cycle = 0
        self.snapshot_at = {}
        self.show_at = {}
        self.expected = None
        self.last_commit = -100
        self.last_load = -100
        self.last_half = 1
        self.loading_group = None
        self.loading_until = -1
        self.images_checked = 0
        self.commits_in_load = 0
        self.clears_in_load = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        self.dut.rst.value = 1
        await FallingEdge(self.dut.clk)
        await self.reset(3)

    def idle_inputs(self):
        dut = self.dut
        dut.commit_valid.value = 0
        dut.commit_group.value = 0
        dut.commit_entry.value = 0
        dut.commit_price.value = 0
        dut.commit_qty.value = 0
        dut.commit_clear.value = 0
        dut.load_valid.value = 0
        dut.load_group.value = 0
        dut.load_half.value = 0

    def can_commit(self):
        return self.cycle - self.last_commit >= COMMIT_SPACING

    def can_load(self):
        return self.cycle - self.last_load >= SLOT

    def loading(self):
        """Group whose load is between its grant and its snapshot, or None."""
        if self.cycle <= self.loading_until:
            return self.loading_group
        return None

    def check_image(self):
        dut = self.dut
        valid_value = dut.image_valid.value
        assert valid_value.is_resolvable, f"cycle {self.cycle}: image_valid unknown"
        valid = valid_value.to_unsigned()
        if self.expected is None:
            assert valid == 0, f"cycle {self.cycle}: image valid before any load: {valid:#x}"
            return
        price_value = dut.image_price.value
        qty_value = dut.image_qty.value
        assert price_value.is_resolvable, f"cycle {self.cycle}: image_price unknown"
        assert qty_value.is_resolvable, f"cycle {self.cycle}: image_qty unknown"
        prices = price_value.to_unsigned()
        qtys = qty_value.to_unsigned()
        group, image = self.expected
        for entry in range(ENTRIES):
            got_valid = (valid >> entry) & 1
            got_price = (prices >> (entry * PRICE_W)) & PRICE_MASK
            got_qty = (qtys >> (entry * QTY_W)) & QTY_MASK
            if entry in image:
                want_price, want_qty = image[entry]
                assert got_valid == 1, f"cycle {self.cycle}: group {group} entry {entry} not valid"
                assert (got_price, got_qty) == (want_price, want_qty), (
                    f"cycle {self.cycle}: group {group} entry {entry} "
                    f"got {got_price:#x}/{got_qty:#x} want {want_price:#x}/{want_qty:#x}"
                )
            else:
                assert got_valid == 0, f"cycle {self.cycle}: group {group} entry {entry} valid"
                assert got_price == 0 and got_qty == 0, (
                    f"cycle {self.cycle}: group {group} invalid entry {entry} not zero"
                )

    async def step(self, commit=None, load=None, rst=False):
        """One cycle. commit is (group, entry, price, qty, clear), load is group."""
        await FallingEdge(self.dut.clk)

        # Outputs of this cycle
        if self.cycle in self.show_at:
            self.expected = self.show_at.pop(self.cycle)
            self.images_checked += 1
        self.check_image()

        # The snapshot sees every commit of earlier cycles only
        if self.cycle in self.snapshot_at:
            group = self.snapshot_at.pop(self.cycle)
            self.show_at[self.cycle + SHOW_DELAY - SNAPSHOT_DELAY] = (group, self.model.image(group))

        self.idle_inputs()
        dut = self.dut
        dut.rst.value = 1 if rst else 0
        if rst:
            self.model.reset()
            self.snapshot_at.clear()
            self.show_at.clear()
            self.expected = None
            self.loading_group = None
            self.loading_until = -1
            self.cycle += 1
            return

        if commit is not None:
            assert self.can_commit(), "test drives commits too close"
            group, entry, price, qty, clear = commit
            dut.commit_valid.value = 1
            dut.commit_group.value = group
            dut.commit_entry.value = entry
            dut.commit_price.value = price
            dut.commit_qty.value = qty
            dut.commit_clear.value = 1 if clear else 0
            if self.loading() == group:
                self.commits_in_load += 1
                if clear:
                    self.clears_in_load += 1
            self.model.commit(group, entry, price, qty, clear)
            self.last_commit = self.cycle

        if load is not None:
            assert self.can_load(), "test drives loads too close"
            self.last_half ^= 1
            dut.load_valid.value = 1
            dut.load_group.value = load
            dut.load_half.value = self.last_half
            self.snapshot_at[self.cycle + SNAPSHOT_DELAY] = load
            self.loading_group = load
            self.loading_until = self.cycle + SNAPSHOT_DELAY - 1
            self.last_load = self.cycle

        self.cycle += 1

    async def reset(self, cycles):
        for _ in range(cycles):
            await self.step(rst=True)
        self.last_commit = -100
        self.last_load = -100
        self.last_half = 1

    async def drain(self):
        """Idle until every load has been shown and checked."""
        while self.snapshot_at or self.show_at:
            await self.step()
        await self.step()


def random_price(rng):
    return rng.choice([0, 1, PRICE_MASK, 1 << (PRICE_W - 1), (1 << (PRICE_W - 1)) - 1,
                       rng.getrandbits(PRICE_W)])


def random_qty(rng):
    return rng.choice([0, 1, QTY_MASK, rng.getrandbits(QTY_W), rng.getrandbits(QTY_W)])


def random_commit(rng, bench, group=None, clear_rate=0.0):
    if group is None:
        group = rng.randrange(bench.groups)
    return (group, rng.randrange(ENTRIES), random_price(rng), random_qty(rng),
            rng.random() < clear_rate)


async def fill(bench, rng, group, count):
    for _ in range(count):
        while not bench.can_commit():
            await bench.step()
        await bench.step(commit=random_commit(rng, bench, group))


@cocotb.test()
async def test_commit_at_every_load_cycle(dut):
    """One commit to the loading group at each cycle offset around a load, every entry."""
    rng = random.Random(11)
    bench = StoreBench(dut)
    await bench.start()
    offsets = range(-3, SHOW_DELAY + 2)
    for clear in (False, True):
        for offset in offsets:
            entries = range(ENTRIES) if not clear else rng.sample(range(ENTRIES), 8)
            for entry in entries:
                group = rng.randrange(bench.groups)
                await fill(bench, rng, group, 3)
                while not (bench.can_load() and bench.can_commit()):
                    await bench.step()
                await bench.step()
                await bench.step()
                base = bench.cycle - min(offset, 0)
                commit = (group, entry, random_price(rng), rng.randrange(1, QTY_MASK + 1), clear)
                second = random_commit(rng, bench, group, clear_rate=0.2)
                while bench.cycle < base + SHOW_DELAY + 2:
                    relative = bench.cycle - base
                    this_commit = None
                    if relative == offset:
                        this_commit = commit
                    elif relative == offset + COMMIT_SPACING and entry % 2 == 0:
                        this_commit = second
                    this_load = group if relative == 0 else None
                    await bench.step(commit=this_commit, load=this_load)
    await bench.drain()
    dut._log.info("images checked %d, commits during loads %d, clears during loads %d",
                  bench.images_checked, bench.commits_in_load, bench.clears_in_load)
    assert bench.images_checked > 2 * len(offsets) * 8
    assert bench.clears_in_load > 0


@cocotb.test()
async def test_commit_every_other_cycle_in_load(dut):
    """Commits to the loading group on every second cycle, both phases, with clears."""
    rng = random.Random(23)
    bench = StoreBench(dut)
    await bench.start()
    for round_index in range(400):
        group = rng.randrange(bench.groups)
        phase = round_index % 2
        clear_cycle = rng.choice([None, 0, 1, 2, 3, 4, 5])
        while not bench.can_load():
            await bench.step()
        base = bench.cycle
        while bench.cycle < base + SLOT:
            relative = bench.cycle - base
            commit = None
            if relative % 2 == phase and bench.can_commit():
                commit = random_commit(rng, bench, group)
                if relative == clear_cycle:
                    commit = commit[:4] + (True,)
            await bench.step(commit=commit, load=group if relative == 0 else None)
    await bench.drain()
    dut._log.info("images checked %d, commits during loads %d, clears during loads %d",
                  bench.images_checked, bench.commits_in_load, bench.clears_in_load)
    assert bench.images_checked >= 400
    assert bench.clears_in_load > 50


async def random_traffic(bench, rng, cycles):
    next_load = bench.cycle + rng.randrange(SLOT)
    previous_group = None
    while bench.cycle < cycles:
        load = None
        if bench.cycle >= next_load and bench.can_load():
            load = rng.randrange(bench.groups)
            if load == previous_group and rng.random() < 0.8:
                load = (load + 1) % bench.groups
            previous_group = load
            next_load = bench.cycle + (SLOT if rng.random() < 0.7 else rng.randrange(SLOT, 3 * SLOT))
        commit = None
        if bench.can_commit() and rng.random() < 0.75:
            target = bench.loading() if load is None else load
            group = target if target is not None and rng.random() < 0.6 else None
            commit = random_commit(rng, bench, group, clear_rate=0.04)
        await bench.step(commit=commit, load=load)


@cocotb.test()
async def test_random_traffic(dut):
    """Random commits, clears and loads, back-to-back loads most of the time."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "5")))
    bench = StoreBench(dut)
    await bench.start()
    await random_traffic(bench, rng, 20000)
    await bench.drain()
    dut._log.info("images checked %d, commits during loads %d, clears during loads %d",
                  bench.images_checked, bench.commits_in_load, bench.clears_in_load)
    assert bench.images_checked > 2000
    assert bench.clears_in_load > 20


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Resets in mid-traffic, with a load and a commit in the first cycle after each."""
    rng = random.Random(37)
    bench = StoreBench(dut)
    await bench.start()
    resets = 0
    for _ in range(60):
        await random_traffic(bench, rng, bench.cycle + rng.randrange(20, 120))
        for _ in range(rng.randrange(SHOW_DELAY + 1)):
            await bench.step(commit=random_commit(rng, bench) if bench.can_commit() else None)
        await bench.reset(rng.randrange(1, 4))
        resets += 1
        group = rng.randrange(bench.groups)
        await bench.step(commit=random_commit(rng, bench, group), load=group)
    await bench.drain()
    dut._log.info("resets %d, images checked %d", resets, bench.images_checked)
    assert bench.images_checked > 100
