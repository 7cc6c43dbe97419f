"""Unit tests of adm_conflate against a Python model of the conflation rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

GROUPS = 4
ENTRIES = 42
ROWS = 6
BANKS = 7
SLOT = 6
CLOCK_NS = 10
INSTANCE_ID = 0xA

PRICE_W = 32
QTY_W = 24
GEN_W = 2
LEGS_W = 2
SEQ_MASK = (1 << 32) - 1

# Idle timing from the launch timing table: row 0 leaves qual in G+17 and
# egress may pick the group from G+24, then pick, read and output register
ROW0_TO_QUOTE = 10


def place_entry(row, bank):
    """Entry held at a row and bank of the implied table."""
    if bank < 2:
        return 2 * row + bank
    return 12 + 5 * row + bank - 2


def serial_newer(stamp, than):
    step = (stamp - than) & SEQ_MASK
    return step != 0 and not (step >> 31)


def random_value(rng):
    price = rng.randint(-(1 << 31), (1 << 31) - 1)
    qty = rng.randint(1, (1 << QTY_W) - 1)
    gen = rng.choice((1, 2))
    legs = rng.choice((2, 3))
    return (price, qty, gen, legs)


class ConflationModel:
    """Latest and last-sent value per entry, with every launch's values kept.

    A value is None when the entry is absent. The model never looks at the
    design's timing, so it checks only what holds for every legal pick time.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.launches = {g: {} for g in range(GROUPS)}
        self.latest = {(g, e): None for g in range(GROUPS) for e in range(ENTRIES)}
        self.sent = {(g, e): None for g in range(GROUPS) for e in range(ENTRIES)}
        self.sent_stamp = {}
        self.beats = []

    def launch(self, group, stamp, values):
        self.launches[group][stamp] = list(values)
        for entry, value in enumerate(values):
            self.latest[(group, entry)] = value

    def beat(self, cycle, group, entry, value, stamp):
        key = (group, entry)
        if stamp not in self.launches[group]:
            raise AssertionError(f"cycle {cycle}: group {group} entry {entry} stamp {stamp:#x} "
                                 "belongs to no launch")
        produced = self.launches[group][stamp][entry]
        if value != produced:
            raise AssertionError(f"cycle {cycle}: group {group} entry {entry} sent {value}, "
                                 f"its launch {stamp:#x} gave {produced}")
        if key in self.sent_stamp and not serial_newer(stamp, self.sent_stamp[key]):
            raise AssertionError(f"cycle {cycle}: group {group} entry {entry} stamp {stamp:#x} "
                                 f"not newer than {self.sent_stamp[key]:#x}")
        if value == self.sent[key]:
            raise AssertionError(f"cycle {cycle}: group {group} entry {entry} resent unchanged "
                                 f"{value}")
        self.sent[key] = value
        self.sent_stamp[key] = stamp
        self.beats.append((cycle, group, entry, value, stamp))

    def check_quiet(self):
        wrong = [(key, self.sent[key], self.latest[key]) for key in self.latest
                 if self.sent[key] != self.latest[key]]
        if wrong:
            raise AssertionError(f"{len(wrong)} entries differ after quiescence, first "
                                 f"{wrong[:4]}")


class ConflateBench:
    """Drives qual rows and m_axis ready, and reads the port, once per cycle.

    Inputs are written at the falling edge and the port is read once they have
    settled, so a beat seen with ready high is taken at the next rising edge.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ConflationModel()
        self.cycle = 0
        self.rows = []
        self.ready_mode = "full"
        self.stall_left = 0
        self.held = None
        self.stamps = {g: self.rng.randrange(1 << 32) for g in range(GROUPS)}
        self.stamps[GROUPS - 1] = SEQ_MASK - 40
        self.pools = {(g, e): [random_value(self.rng) for _ in range(3)]
                      for g in range(GROUPS) for e in range(ENTRIES)}
        self.last_group = None
        self.first_valid = []
        self.row0_cycles = []

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        self.dut.instance_id.value = INSTANCE_ID
        self.dut.rst.value = 1
        self.idle_inputs()
        self.dut.m_axis_tready.value = 0
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0

    def idle_inputs(self):
        self.dut.qual_valid.value = 0
        self.dut.qual_first.value = 0
        self.dut.qual_last.value = 0
        self.dut.qual_row.value = 0
        self.dut.qual_group.value = 0
        self.dut.qual_stamp.value = 0
        self.dut.qual_present.value = 0
        self.dut.qual_price.value = 0
        self.dut.qual_qty.value = 0
        self.dut.qual_gen.value = 0
        self.dut.qual_legs.value = 0

    def queue_launch(self, group, values, stamp=None):
        """Queue the six rows of one launch and give it the next stamp."""
        if stamp is None:
            self.stamps[group] = (self.stamps[group] + self.rng.randint(1, 3)) & SEQ_MASK
            stamp = self.stamps[group]
        for row in range(ROWS):
            self.rows.append((group, stamp, row, values))
        return stamp

    def drive_row(self, group, stamp, row, values):
        present = price = qty = gen = legs = 0
        for bank in range(BANKS):
            value = values[place_entry(row, bank)]
            if value is None:
                continue
            present |= 1 << bank
            price |= (value[0] & ((1 << PRICE_W) - 1)) << (bank * PRICE_W)
            qty |= value[1] << (bank * QTY_W)
            gen |= value[2] << (bank * GEN_W)
            legs |= value[3] << (bank * LEGS_W)
        dut = self.dut
        dut.qual_valid.value = 1
        dut.qual_first.value = int(row == 0)
        dut.qual_last.value = int(row == ROWS - 1)
        dut.qual_row.value = row
        dut.qual_group.value = group
        dut.qual_stamp.value = stamp
        dut.qual_present.value = present
        dut.qual_price.value = price
        dut.qual_qty.value = qty
        dut.qual_gen.value = gen
        dut.qual_legs.value = legs
        # The model takes the launch with its first row, because the rules
        # hold for any pick order relative to the write
        if row == 0:
            self.model.launch(group, stamp, values)
            self.row0_cycles.append(self.cycle)

    def next_ready(self):
        if self.ready_mode == "full":
            return 1
        if self.ready_mode == "random":
            return int(self.rng.random() < 0.6)
        if self.ready_mode == "stall":
            if self.stall_left > 0:
                self.stall_left -= 1
                return 0
            if self.rng.random() < 0.02:
                self.stall_left = self.rng.randint(40, 300)
                return 0
            return 1
        return 0

    def decode(self, data):
        price = data & 0xFFFFFFFF
        if price >> 31:
            price -= 1 << 32
        qty = (data >> 32) & 0xFFFFFF
        instrument = (data >> 56) & 0x1F
        side = (data >> 61) & 1
        delete = (data >> 62) & 1
        group = (data >> 64) & 0xF
        instance = (data >> 68) & 0xF
        gen = (data >> 72) & 3
        legs = (data >> 74) & 3
        stamp = (data >> 96) & SEQ_MASK
        assert (data >> 63) & 1 == 0, f"cycle {self.cycle}: reserved bit 63 set"
        assert (data >> 76) & 0xFFFFF == 0, f"cycle {self.cycle}: reserved bits 95:76 set"
        assert instance == INSTANCE_ID, f"cycle {self.cycle}: instance {instance}"
        assert group < GROUPS and instrument < 21, f"cycle {self.cycle}: bad place {data:#x}"
        entry = 2 * instrument + side
        if delete:
            assert price == 0 and qty == 0 and gen == 0 and legs == 0, \
                f"cycle {self.cycle}: delete with a value {data:#x}"
            return group, entry, None, stamp
        return group, entry, (price, qty, gen, legs), stamp

    async def step(self, rst=0):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.dut.rst.value = rst
        if self.rows and not rst:
            self.drive_row(*self.rows.pop(0))
        else:
            self.idle_inputs()
        ready = self.next_ready()
        self.dut.m_axis_tready.value = ready
        await ReadOnly()
        valid = int(self.dut.m_axis_tvalid.value)
        if rst:
            assert not valid, f"cycle {self.cycle}: m_axis valid in reset"
            self.held = None
            return
        if valid:
            data = int(self.dut.m_axis_tdata.value)
            assert int(self.dut.m_axis_tlast.value) == 1, f"cycle {self.cycle}: TLAST low"
            if self.held is not None:
                assert data == self.held, f"cycle {self.cycle}: beat changed while stalled"
            if self.held is None:
                self.first_valid.append(self.cycle)
            if ready:
                self.model.beat(self.cycle, *self.decode(data))
                self.held = None
            else:
                self.held = data
        else:
            assert self.held is None, f"cycle {self.cycle}: valid dropped before ready"

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=3000):
        """Run with ready high until the port has been quiet for 40 cycles."""
        self.ready_mode = "full"
        self.stall_left = 0
        quiet = 0
        for _ in range(limit):
            before = len(self.model.beats)
            await self.step()
            busy = self.rows or len(self.model.beats) != before or self.held is not None
            quiet = 0 if busy else quiet + 1
            if quiet >= 40:
                self.model.check_quiet()
                return
        raise AssertionError(f"port still busy after {limit} cycles")

    def random_values(self, group):
        """One launch's values: pooled values make equal and returning results common."""
        style = self.rng.random()
        if style < 0.05:
            return [None] * ENTRIES
        if style < 0.15:
            return [self.model.latest[(group, e)] for e in range(ENTRIES)]
        values = []
        for entry in range(ENTRIES):
            pick = self.rng.random()
            if pick < 0.15:
                values.append(None)
            elif pick < 0.45:
                values.append(self.model.latest[(group, entry)])
            elif pick < 0.6:
                values.append(self.model.sent[(group, entry)])
            elif pick < 0.97:
                values.append(self.rng.choice(self.pools[(group, entry)]))
            else:
                values.append(random_value(self.rng))
        return values

    async def traffic(self, cycles, load):
        """Launch slots of six cycles, a group never in two slots in a row."""
        for _ in range(cycles // SLOT):
            if not self.rows and self.rng.random() < load:
                choices = [g for g in range(GROUPS) if g != self.last_group]
                group = self.rng.choice(choices)
                self.queue_launch(group, self.random_values(group))
                self.last_group = group
            else:
                self.last_group = None
            await self.idle(SLOT)


async def make_bench(dut, seed):
    bench = ConflateBench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def test_random_traffic(dut):
    """Random launches under every ready pattern, drained and checked after each phase."""
    bench = await make_bench(dut, 11)
    phases = [("full", 0.9), ("random", 0.8), ("stall", 0.9), ("random", 0.4),
              ("stall", 0.6), ("full", 1.0), ("stall", 1.0), ("random", 1.0)]
    for mode, load in phases:
        bench.ready_mode = mode
        await bench.traffic(2000, load)
        await bench.drain()
        dut._log.info(f"phase {mode} load {load}: {len(bench.model.beats)} beats so far, "
                      f"cycle {bench.cycle}")
    assert len(bench.model.beats) > 1000, "too few beats to mean anything"


@cocotb.test()
async def test_held_beat_races(dut):
    """Results for an entry held on a stalled port: equal, changed, reverted and absent."""
    bench = await make_bench(dut, 23)
    rng = bench.rng
    group = 1
    values = [random_value(rng) for _ in range(ENTRIES)]
    bench.queue_launch(group, values)
    await bench.drain()

    for case, entry in enumerate((3, 17, 30, 41)):
        # One changed entry reaches the stalled port and is held there, while
        # another changes and changes back behind it
        other = (entry + 9) % ENTRIES
        sent_value = values[entry]
        held_value = random_value(rng)
        bench.ready_mode = "off"
        second = list(values)
        second[entry] = held_value
        second[other] = random_value(rng)
        bench.queue_launch(group, second)
        await bench.idle(40)
        assert bench.held is not None, f"case {case}: nothing offered on the stalled port"
        assert bench.decode(bench.held)[1] == entry, f"case {case}: wrong entry offered"

        third = list(values)
        third[entry] = (held_value, random_value(rng), sent_value, None)[case]
        bench.queue_launch(group, third)
        await bench.idle(200)
        start = len(bench.model.beats)
        await bench.drain()

        sent = [(b[2], b[3]) for b in bench.model.beats[start:]]
        want = [(entry, held_value)]
        if case != 0:
            want.append((entry, third[entry]))
        assert sent == want, f"case {case}: sent {sent}, want {want}"
        values = third

    # Ready dropped in the middle of a burst: beats already picked stay sent
    bench.ready_mode = "full"
    burst = [random_value(rng) for _ in range(ENTRIES)]
    burst_stamp = bench.queue_launch(group, burst)
    await bench.idle(6 + 12)
    bench.ready_mode = "off"
    bench.queue_launch(group, values)
    await bench.idle(200)
    await bench.drain()
    burst_sent = [b for b in bench.model.beats if b[1] == group and b[4] == burst_stamp]
    dut._log.info(f"{len(burst_sent)} beats of the burst went out before its revert")
    assert burst_sent, "the burst was reverted before any of it was sent"


@cocotb.test()
async def test_result_meets_pick(dut):
    """A launch lands while egress is still sending the previous one, at every offset."""
    bench = await make_bench(dut, 29)
    rng = bench.rng
    group = 2
    sent = [random_value(rng) for _ in range(ENTRIES)]
    bench.queue_launch(group, sent)
    await bench.drain()
    # Launches of one group are at least two slots apart, so offsets start at 12
    for offset in range(2 * SLOT, 2 * SLOT + 48):
        first = [random_value(rng) for _ in range(ENTRIES)]
        bench.queue_launch(group, first)
        await bench.idle(offset)
        # Even entries repeat the value just picked or pending, odd ones go
        # back to the value sent before
        second = [first[e] if e % 2 == 0 else sent[e] for e in range(ENTRIES)]
        bench.queue_launch(group, second)
        await bench.drain()
        sent = second


@cocotb.test()
async def test_order_and_rate(dut):
    """Entry order within a group, round robin across groups, full rate and idle timing."""
    bench = await make_bench(dut, 37)
    rng = bench.rng

    # Idle: a launch of one group with every entry changed
    values = [random_value(rng) for _ in range(ENTRIES)]
    bench.queue_launch(0, values)
    await bench.drain()
    beats = [b for b in bench.model.beats if b[1] == 0]
    assert [b[2] for b in beats] == list(range(ENTRIES)), "first launch not sent from entry 0 up"
    cycles = [b[0] for b in beats]
    assert cycles == list(range(cycles[0], cycles[0] + ENTRIES)), "beats not back to back"
    latency = cycles[0] - bench.row0_cycles[-1]
    dut._log.info(f"row 0 in qual to first quote: {latency} cycles")
    assert latency <= ROW0_TO_QUOTE, f"idle latency {latency} above {ROW0_TO_QUOTE}"

    # Cyclic order from the entry after the last one sent
    def changed(base, entries):
        new = list(base)
        for entry in entries:
            new[entry] = random_value(rng)
        return new

    values = changed(values, (5, 20, 30))
    bench.queue_launch(0, values)
    await bench.drain()
    values = changed(values, (3, 25, 35))
    values[40] = None
    start = len(bench.model.beats)
    bench.queue_launch(0, values)
    await bench.drain()
    order = [b[2] for b in bench.model.beats[start:]]
    assert order == [35, 40, 3, 25], f"order {order}, want 35 40 3 25"

    # Round robin, one quote per turn, once all groups are written
    bench.ready_mode = "off"
    for group in (1, 2, 3):
        bench.queue_launch(group, [random_value(rng) for _ in range(ENTRIES)])
    await bench.idle(3 * SLOT * 2 + 40)
    start = len(bench.model.beats)
    await bench.drain()
    sent = bench.model.beats[start:]
    groups = [b[1] for b in sent]
    assert len(groups) == 3 * ENTRIES, f"{len(groups)} beats for three full launches"
    # Group 1 may have one beat ahead from the stall, so it runs out first
    turns = groups[:3 * ENTRIES - 2]
    for index in range(1, len(turns)):
        assert turns[index] != turns[index - 1], f"group {turns[index]} served twice in a row"
    rate = len(sent) / (sent[-1][0] - sent[0][0] + 1)
    dut._log.info(f"{len(sent)} beats at {rate:.3f} per cycle")
    assert rate >= 0.95, f"rate {rate:.3f} beats per cycle with ready high"


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in mid traffic empties the table and holds m_axis low."""
    bench = await make_bench(dut, 41)
    bench.ready_mode = "random"
    await bench.traffic(600, 0.9)
    for _ in range(3):
        await bench.step(rst=1)
    bench.rows = []
    bench.model.reset()
    bench.last_group = None
    bench.ready_mode = "stall"
    await bench.traffic(1200, 0.9)
    await bench.drain()
    assert bench.model.beats, "no beats after reset"
