# Top-level cocotb environment for adm_book_top

import logging
import random
import warnings
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from book import beats
from book.beats import ADD, BID, DELETE, EXECUTE, MARK, MODIFY
from book.model import BookModel
from book.scoreboard import Mismatch, Scoreboard

CLOCK_NS = 10

# An order or level error reaches the ingress up to 64 cycles after its
# tail. Guarded messages of the group wait this long after such a tail.
GUARD_CYCLES = 72

# Cycles after the last accepted tail by which its effects have reached the
# publisher, with margin for a split and a late error report
DRAIN_CYCLES = 96

# Cycles of m_axis_tob idle with TREADY high that end a quiescence wait
QUIET_CYCLES = 64

# Writes that the scoreboard orders after every message accepted before them
PUBLISH_WRITES = (beats.PUBLISH_ENABLE, beats.REPUBLISH)

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")


def cycles(count):
    """Simulated time of a number of clock cycles, for cocotb.test's timeout."""
    return count * CLOCK_NS


def _int(handle, default=0):
    try:
        return int(handle.value)
    except ValueError:
        return default


def _known(handle):
    try:
        int(handle.value)
        return True
    except ValueError:
        return False


def _parameter(dut, name):
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return None


def is_publish_write(addr):
    addr &= 0xFFC
    if addr in PUBLISH_WRITES:
        return True
    return addr >= beats.GROUP_BASE and (addr - beats.GROUP_BASE) % beats.GROUP_STRIDE == beats.G_OUT_SEQ


class FeedBeat:
    def __init__(self, tdata, tlast, tdest, gap=0, at=None, message=None):
        self.beat = (tdata, int(bool(tlast)), tdest)
        self.gap = gap
        self.at = at
        self.message = message
        self.edge = None
        self.done = Event()


class Message:
    """A queued feed message (or a lone beat) and what became of it.
    edges holds the acceptance edge of each beat, outcome the model's
    verdict on the tail ('applied', 'framing', 'gap', 'duplicate_id' ...),
    late_error the counter code of an order or level error it caused."""

    def __init__(self, group, head=None, tail=None, guard=False):
        self.group = group
        self.head = head
        self.tail = tail
        self.guard = guard
        self.beats = []
        self.edges = []
        self.outcome = None
        self.late_error = None
        self.done = Event()

    @property
    def accepted(self):
        return len(self.edges) == len(self.beats)

    @property
    def tail_edge(self):
        return self.edges[-1] if self.accepted else None

    async def wait(self):
        await self.done.wait()
        return self

    def __str__(self):
        parts = []
        if self.head is not None:
            parts.append(str(self.head))
        if self.tail is not None:
            parts.append(str(self.tail))
        return f"group {self.group}: " + ", ".join(parts)


class FeedDriver:
    """Offers queued beats on s_axis_feed one at a time, with idle gaps,
    holding each until it is taken."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.offered = None
        self.hold = False
        self.withdraw = False

    def idle(self):
        return not self.queue and self.offered is None

    def take(self):
        item, self.offered = self.offered, None
        return item

    def drive(self, next_edge, guard_until):
        dut = self.dut
        if self.withdraw:
            self.withdraw = False
            self.offered = None
        if self.offered is None and self.queue:
            item = self.queue[0]
            message = item.message
            first = message is None or not message.edges and item is message.beats[0]
            if self.hold and first:
                dut.s_axis_feed_tvalid.value = 0
                return
            if item.at is not None and item.at > next_edge:
                dut.s_axis_feed_tvalid.value = 0
                return
            if first and message is not None and message.guard and \
                    guard_until.get(message.group, 0) > next_edge:
                dut.s_axis_feed_tvalid.value = 0
                return
            if item.gap > 0:
                item.gap -= 1
                dut.s_axis_feed_tvalid.value = 0
                return
            self.offered = self.queue.popleft()
            tdata, tlast, tdest = self.offered.beat
            dut.s_axis_feed_tdata.value = tdata
            dut.s_axis_feed_tlast.value = tlast
            dut.s_axis_feed_tdest.value = tdest
            dut.s_axis_feed_tvalid.value = 1
        elif self.offered is None:
            dut.s_axis_feed_tvalid.value = 0

    def clear(self, withdraw):
        # The beat on the port may be taken at the edge being sampled now, so
        # it is withdrawn at the next drive, and only when asked
        items = list(self.queue)
        self.queue.clear()
        self.withdraw = withdraw
        return items


class _RawAccess:
    def __init__(self, write, read, at, read_delay=0, wstrb=0xF):
        self.write = write
        self.read = read
        self.at = at
        self.read_delay = read_delay
        self.read_from = None
        self.wstrb = wstrb
        self.aw_done = write is None
        self.w_done = write is None
        self.ar_done = read is None
        self.bresp = None
        self.rdata = None
        self.rresp = None
        self.edges = {}
        self.done = Event()


class BookEnv:
    """Clock, reset, feed driver, m_axis_tob monitor, register port and
    scoreboard of adm_book_top.

    Every input is driven just after a rising edge and every port is sampled
    at the falling edge, so each handshake has one edge number (self.edge).
    Accepted feed beats go to the model at their edge, in acceptance order,
    then register reads see the model, then register writes apply to it.
    Updates leaving m_axis_tob are checked by the scoreboard as they arrive.
    Port rule violations raise at once while strict is True."""

    def __init__(self, dut, seed=0):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.groups = _parameter(dut, "GROUPS")
        self.bucket_bits = _parameter(dut, "BUCKET_BITS")
        self.leaf_bits = _parameter(dut, "LEAF_BITS")
        self.model = None
        self.scoreboard = None
        if None not in (self.groups, self.bucket_bits, self.leaf_bits):
            self._make_model()

        self.edge = 0
        self.in_reset = True
        self.reset_edges = []
        self.reset_end = None
        self.sweep_end = None
        self.ready_edge = None
        self.violations = []
        self.strict = True

        self._feed = FeedDriver(dut)
        self.guard_until = {}
        self.seq = {}
        self.orders = {}
        self._next_id = 1

        self._tob_ready = 1.0
        self._tob_stall_until = 0
        self._tob_ready_drive = 1
        self._tob_stalled = None
        self._tob_valid_since = None
        self._tob_head = None
        self._tob_idle = 0
        self._rst_cycles = 0
        self._rst_drive = 1
        self._last_feed_edge = 0

        # Register port state carried from edge to edge
        self._b_expected = deque()
        self._r_expected = deque()
        self._b_first = None
        self._r_first = None
        self._raw = deque()
        self._raw_active = None
        self.depth_side_value = 0
        self.depth_running = False
        self.depth_expected = None
        self._pending_depth = None
        self._depth_started = None
        self._depth_lock = Lock()

        self._sample = None
        self._edge_event = Event()
        self._processing = False

        # Records for tests
        self.accepted = []
        self.updates = []
        self.writes = []
        self.reads = []
        self._callbacks = {name: [] for name in ("beat", "update", "edge", "reset")}
        self.axil = None

    def _make_model(self):
        self.model = BookModel(groups=self.groups, bucket_bits=self.bucket_bits, leaf_bits=self.leaf_bits)
        self.model.reset()
        self.scoreboard = Scoreboard(self.groups, self.log)

    # Start and reset

    async def start(self, reset_cycles=8, wait_sweep=True):
        """Drive every input idle, start the clock with rst high, and return
        after the reset (and, with wait_sweep, the order table sweep)."""
        dut = self.dut
        dut.rst.value = 1
        dut.s_axis_feed_tvalid.value = 0
        dut.s_axis_feed_tdata.value = 0
        dut.s_axis_feed_tlast.value = 0
        dut.s_axis_feed_tdest.value = 0
        dut.m_axis_tob_tready.value = 1
        for name in ("awvalid", "awaddr", "awprot", "wvalid", "wdata", "bready", "arvalid", "araddr",
                     "arprot", "rready"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_wstrb.value = 0xF

        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        for name in ("awaddr", "awprot", "wdata", "araddr", "arprot"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_wstrb.value = 0xF

        self._rst_cycles = reset_cycles
        dut.clk.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._run())
        await self.wait_reset_done()

        if self.model is None:
            # The simulator shows no parameters, so INFO gives the sizes
            info = await self._read_raw_value(beats.INFO)
            self.groups = info & 0xFF
            self.bucket_bits = (info >> 8) & 0xF
            self.leaf_bits = (info >> 12) & 0xF
            self._make_model()
            self.sweep_end = self.reset_end + (1 << self.bucket_bits) + 2
        self.log.info("GROUPS %d, BUCKET_BITS %d, LEAF_BITS %d", self.groups, self.bucket_bits, self.leaf_bits)
        if wait_sweep:
            await self.wait_sweep()

    async def _read_raw_value(self, addr):
        response = await self.axil.read(addr, 4)
        return int.from_bytes(response.data, "little")

    def begin_reset(self, cycles=4):
        """Assert rst for the given number of edges from the next edge still
        to be driven. Returns the first edge after the reset."""
        self._rst_cycles = cycles
        first = self.edge + 1 if self._processing else self.edge + 2
        return first + cycles

    async def reset(self, cycles=4, wait_sweep=True):
        end = self.begin_reset(cycles)
        await self.wait_edge(end)
        if wait_sweep:
            await self.wait_sweep()
        return end

    async def wait_reset_done(self):
        while self._rst_cycles > 0 or self._rst_drive or self.in_reset:
            await self.wait_cycles(1)

    async def wait_sweep(self, limit=None):
        """Wait until s_axis_feed_tready has been seen high after the reset."""
        limit = limit or (1 << (self.bucket_bits or 12)) * 4 + 100
        await self.wait_for(lambda: self.ready_edge is not None, limit, "end of the order table sweep")

    # Feed stimulus

    def send_beat(self, tdata, tlast, tdest, gap=0, at=None):
        """Queue one raw beat, outside any message bookkeeping."""
        message = Message(tdest)
        beat = FeedBeat(tdata, tlast, tdest, gap, at, message)
        message.beats.append(beat)
        self._feed.queue.append(beat)
        return message

    def next_seq(self, group):
        return (self.seq.get(group, 0) + 1) & beats.MASK32

    def new_id(self):
        order_id = self._next_id
        self._next_id += 1
        return order_id

    def send(self, group, opcode, order_id=0, price=0, qty=0, instr=0, side=BID, snapshot=False,
             start=False, end=False, error=False, seq=None, skip=0, old=0, idle=0, tail_idle=0,
             tail_dest=None, lose_tail=False, guard=None, head_reserved=0, tail_reserved=0, at=None):
        """Queue one message and return its Message.

        Sequence numbers are kept per group. By default the message takes
        the next one, except when it is malformed or carries the error flag,
        which consume none. skip=n leaves n numbers out (a gap), old=n sends
        the number n before the next one without advancing, and seq sets it
        outright. Such a message is guarded by default: it waits until no
        order or level error of its group can still reach the ingress.
        idle and tail_idle are cycles with TVALID low before the head and
        before the tail, tail_dest changes the tail's TDEST and lose_tail
        sends the head alone."""
        malformed = (opcode > MARK or instr >= beats.INSTRUMENTS or lose_tail
                     or (opcode in (ADD, MODIFY, EXECUTE) and qty == 0)
                     or (tail_dest is not None and tail_dest != group))
        forced = seq is not None or skip or old
        if seq is None:
            if old:
                seq = (self.next_seq(group) - old) & beats.MASK32
            else:
                seq = (self.next_seq(group) + skip) & beats.MASK32
                if not (malformed or error) and group < (self.groups or 16):
                    self.seq[group] = seq
        elif not (malformed or error) and beats.serial_after(seq, self.seq.get(group, 0)):
            self.seq[group] = seq
        if guard is None:
            guard = bool(forced)

        head = beats.feed_head(opcode, order_id, price, qty, snapshot, head_reserved)
        tail = beats.feed_tail(seq, instr, side, start, end, error, tail_reserved)
        message = Message(group, beats.decode_feed_head(head), beats.decode_feed_tail(tail), guard)
        message.beats.append(FeedBeat(head, 0, group, idle, at, message))
        if not lose_tail:
            dest = group if tail_dest is None else tail_dest
            message.beats.append(FeedBeat(tail, 1, dest, tail_idle, None, message))
        self._feed.queue.extend(message.beats)
        if not (malformed or error or forced):
            self._track(group, opcode, order_id, price, qty, instr, side, snapshot and start)
        return message

    def _track(self, group, opcode, order_id, price, qty, instr, side, clear):
        """The live orders of each group as the stimulus expects them, for
        random tests that pick an order to change. Not used for checking."""
        book = self.orders.setdefault(group, {})
        if clear:
            book.clear()
        if opcode == ADD:
            book.setdefault(order_id, [instr, side, price, qty])
        elif opcode == MODIFY and order_id in book:
            book[order_id][2:] = [price, qty]
        elif opcode == DELETE:
            book.pop(order_id, None)
        elif opcode == EXECUTE and order_id in book:
            book[order_id][3] -= qty
            if book[order_id][3] <= 0:
                del book[order_id]

    def add(self, group, instr, side, price, qty, order_id=None, **options):
        """ADD of a new order (a fresh ID unless one is given)."""
        order_id = self.new_id() if order_id is None else order_id
        return self.send(group, ADD, order_id, price, qty, instr, side, **options)

    def modify(self, group, order_id, price, qty, instr=None, side=None, **options):
        instr, side = self._where(group, order_id, instr, side)
        return self.send(group, MODIFY, order_id, price, qty, instr, side, **options)

    def delete(self, group, order_id, instr=None, side=None, **options):
        instr, side = self._where(group, order_id, instr, side)
        return self.send(group, DELETE, order_id, 0, 0, instr, side, **options)

    def execute(self, group, order_id, qty, instr=None, side=None, **options):
        instr, side = self._where(group, order_id, instr, side)
        return self.send(group, EXECUTE, order_id, 0, qty, instr, side, **options)

    def mark(self, group, instr=0, side=BID, **options):
        return self.send(group, MARK, 0, 0, 0, instr, side, **options)

    def _where(self, group, order_id, instr, side):
        known = self.orders.get(group, {}).get(order_id)
        if instr is None:
            instr = known[0] if known else 0
        if side is None:
            side = known[1] if known else BID
        return instr, side

    def snapshot(self, group, orders=(), idle=0, **options):
        """A whole snapshot of a group: ADDs of (order_id, instr, side,
        price, qty), or one MARK when the list is empty. An order_id of None
        takes a fresh ID. Returns the Message of the snapshot end."""
        orders = [(self.new_id() if o[0] is None else o[0],) + tuple(o[1:]) for o in orders]
        if not orders:
            return self.mark(group, snapshot=True, start=True, end=True, idle=idle, **options)
        message = None
        for index, (order_id, instr, side, price, qty) in enumerate(orders):
            message = self.add(group, instr, side, price, qty, order_id=order_id, snapshot=True,
                               start=index == 0, end=index == len(orders) - 1, idle=idle, **options)
        return message

    def snapshot_book(self, group, book, idle=0, **options):
        """A snapshot that builds book, {entry: [(price, qty), ...]}, with one
        order per level."""
        orders = [(None, entry >> 1, entry & 1, price, qty)
                  for entry in sorted(book) for price, qty in book[entry]]
        return self.snapshot(group, orders, idle=idle, **options)

    def random_message(self, group, instruments=(0, 1, 7, 20), prices=(90, 110), max_qty=50, idle=(0, 0)):
        """One valid message on a group whose books the stimulus tracks: an
        ADD, or a MODIFY (price or quantity), EXECUTE or DELETE of one of its
        orders, each in sequence. idle is a range of idle cycles before it."""
        rng = self.rng
        book = self.orders.get(group, {})
        gap = rng.randint(*idle)
        if not book or rng.random() < 0.4:
            return self.add(group, rng.choice(instruments), rng.randint(0, 1), rng.randint(*prices),
                            rng.randint(1, max_qty), idle=gap)
        order_id = rng.choice(sorted(book))
        instr, side, price, qty = book[order_id]
        pick = rng.random()
        if pick < 0.35:
            if rng.random() < 0.5:
                price = rng.randint(*prices)
            return self.modify(group, order_id, price, rng.randint(1, max_qty), idle=gap)
        if pick < 0.7:
            return self.execute(group, order_id, rng.randint(1, qty), idle=gap)
        return self.delete(group, order_id, idle=gap)

    def pending_beats(self):
        return len(self._feed.queue) + (self._feed.offered is not None)

    def drop_feed(self, withdraw=False):
        """Drop every queued beat not yet offered. With withdraw the beat on
        the port goes too (TVALID falls without a handshake, which only a
        reset excuses) unless the next edge takes it."""
        return self._feed.clear(withdraw)

    def hold_feed(self, hold=True):
        """Stop (or resume) offering new messages. A message whose head is
        out still gets its tail."""
        self._feed.hold = hold

    async def drain_feed(self):
        """Hold the feed until every accepted message has reached the
        publisher. The feed stays held; release it with hold_feed(False)."""
        self.hold_feed(True)
        await self.wait_for(lambda: self._feed.offered is None
                            and (not self._feed.queue or not self._feed.queue[0].message.edges)
                            and self.edge - self._last_feed_edge >= DRAIN_CYCLES,
                            20 * DRAIN_CYCLES + (1 << (self.bucket_bits + 3)), "feed drain")

    # m_axis_tob readiness

    def set_tob_ready(self, setting):
        """TREADY of m_axis_tob: 1.0 always, a probability below 1, or a
        function of the edge number."""
        self._tob_ready = setting

    def stall_tob(self, count):
        """TREADY low for the next count edges, then back to the setting."""
        self._tob_stall_until = self.edge + 1 + count

    # Registers

    async def write_reg(self, addr, value, resp=beats.RESP_OKAY, drain=True):
        """Write through the AXI4-Lite master and return BRESP. resp, unless
        None, is asserted. The monitor applies the write to the model at its
        acceptance edge. PUBLISH_ENABLE, REPUBLISH and OUT_SEQ take effect at
        the publisher within two cycles, ahead of messages still in the
        pipeline, so with drain the feed is held until the pipeline is empty
        and released after the write."""
        held = drain and is_publish_write(addr) and not self._feed.hold
        if held:
            await self.drain_feed()
        try:
            response = await self.axil.write(addr, (value & beats.MASK32).to_bytes(4, "little"))
        finally:
            if held:
                self.hold_feed(False)
        got = int(response.resp)
        if resp is not None:
            assert got == resp, f"write of {value:#x} to {addr:#05x}: resp {got}, expected {resp}"
        return got

    async def read_reg(self, addr, resp=None, check=False):
        """Read through the AXI4-Lite master. RRESP must be what the model
        gives for the address (or resp, when given). With check, the value
        must equal the model's, which holds only at quiescence."""
        response = await self.axil.read(addr, 4)
        value = int.from_bytes(response.data, "little")
        got = int(response.resp)
        expected, ok = self.model.read_reg(addr)
        want = resp if resp is not None else (beats.RESP_OKAY if ok else beats.RESP_SLVERR)
        assert got == want, f"read of {addr:#05x}: resp {got}, expected {want}"
        if check:
            assert value == expected, f"read of {addr:#05x}: {value:#x}, the model gives {expected:#x}"
        return value

    async def access_raw(self, write=None, read=None, at=None, read_delay=0, wstrb=0xF):
        """Drive one write (addr, value) and or one read directly, offered
        from edge at (default the next one), the read read_delay edges
        later. A value that is a function is called when the write is first
        driven, with every edge before its first offer processed. Returns
        (bresp, rdata, rresp, edges) with the handshake edge of each channel
        ('aw', 'w', 'ar', 'b', 'r')."""
        await self.axil.wait()
        access = _RawAccess(write, read, at, read_delay, wstrb)
        self._raw.append(access)
        await access.done.wait()
        return access.bresp, access.rdata, access.rresp, access.edges

    async def depth_read(self, group, entry, level, limit=2000):
        """Read level k of a book side by DEPTH_SIDE, DEPTH_CTRL and a busy
        poll. Checks the result against the model's book as the messages
        accepted before the DEPTH_CTRL write left it, and returns
        (found, price, qty)."""
        async with self._depth_lock:
            await self.write_reg(beats.DEPTH_SIDE, beats.depth_side(group, entry, level))
            await self.write_reg(beats.DEPTH_CTRL, 1)
            start = self.edge
            while True:
                ctrl = await self.read_reg(beats.DEPTH_CTRL)
                if not ctrl & beats.DEPTH_BUSY:
                    break
                assert self.edge - start < limit, f"depth read busy for {limit} cycles"
            price = await self.read_reg(beats.DEPTH_PRICE)
            low = await self.read_reg(beats.DEPTH_QTY)
            high = await self.read_reg(beats.DEPTH_QTY_HI)
            expected = self.depth_expected
        found = bool(ctrl & beats.DEPTH_FOUND)
        got = (found, beats.to_signed(price), low | high << 32)
        want = (bool(expected[0]), expected[1], expected[2])
        assert got == want, (f"depth read of group {group} entry {entry} level {level}: "
                             f"(found, price, qty) {got}, the model gives {want}")
        return got

    # Waiting

    async def wait_cycles(self, count):
        for _ in range(count):
            await self._edge_event.wait()

    async def wait_edge(self, edge):
        while self.edge < edge:
            await self.wait_cycles(1)

    async def wait_for(self, predicate, limit, what="condition"):
        start = self.edge
        while not predicate():
            await self.wait_cycles(1)
            assert self.edge - start < limit, f"{what} not reached within {limit} cycles"

    def busy(self):
        if not self._feed.idle() or self._raw or self._raw_active is not None:
            return True
        if self.axil is not None and not self.axil.idle():
            return True
        return self.in_reset or self.ready_edge is None

    async def quiesce(self, max_cycles=50000):
        """Wait until the feed is empty, DRAIN_CYCLES have passed since the
        last accepted beat, and m_axis_tob has been idle for QUIET_CYCLES
        with TREADY high. Sets TREADY to always for the rest of the test."""
        self.set_tob_ready(1.0)
        self._tob_stall_until = 0
        # A register write just before may still start a snapshot or a gap
        # update, so the quiet run counts from here
        self._tob_idle = 0
        start = self.edge
        while self.busy() or self.edge - self._last_feed_edge < DRAIN_CYCLES or self._tob_idle < QUIET_CYCLES:
            await self.wait_cycles(1)
            assert self.edge - start < max_cycles, (
                f"not quiet within {max_cycles} cycles: {self.pending_beats()} feed beats queued, "
                f"m_axis_tob idle for {self._tob_idle} cycles")

    # Checks at quiescence

    async def check_registers(self, groups=None):
        """Compare the status, counters and per-group registers with the
        model, and OUT_SEQ with the updates seen."""
        faults = []
        addresses = [beats.ID, beats.INFO, beats.UNROUTED, beats.STATUS, beats.STICKY, beats.IRQ_ENABLE,
                     beats.RECOVERY, beats.PUBLISH_ENABLE, beats.FREE_LEAVES]
        groups = range(self.groups) if groups is None else groups
        for group in groups:
            addresses += [beats.group_reg(group, offset) for offset in (
                beats.G_STATE, beats.G_ORDER_CEILING, beats.G_LEAF_CEILING, beats.G_ORDER_COUNT,
                beats.G_LEAF_COUNT)]
            addresses += [beats.counter_reg(group, code) for code in range(beats.GROUP_CODES)]
        for addr in addresses:
            value = await self.read_reg(addr)
            expected, _ = self.model.read_reg(addr)
            if value != expected:
                faults.append(f"register {addr:#05x}: read {value:#x}, the model gives {expected:#x}")
        for group in groups:
            value = await self.read_reg(beats.group_reg(group, beats.G_OUT_SEQ))
            expected = self.scoreboard.out_seq(group)
            if value != expected:
                faults.append(f"group {group} OUT_SEQ: read {value:#x}, the updates seen give {expected:#x}")
        sticky, _ = self.model.read_reg(beats.STICKY)
        enable, _ = self.model.read_reg(beats.IRQ_ENABLE)
        irq = _int(self.dut.irq)
        if irq != int(bool(sticky & enable)):
            faults.append(f"irq is {irq}, STICKY {sticky:#x} and IRQ_ENABLE {enable:#x} in the model")
        return faults

    async def check_depth(self, sides=None):
        """Depth reads of every level of the given book sides, (group, entry)
        pairs (default every side of every group), and of the level past the
        last, which must not exist."""
        if sides is None:
            sides = [(group, entry) for group in range(self.groups) for entry in range(beats.ENTRIES)]
        reads = 0
        for group, entry in sides:
            levels = self.model.levels(group, entry)
            for level in range(len(levels) + 1):
                await self.depth_read(group, entry, level)
                reads += 1
        return reads

    async def check_all(self, depth=True, sides=None, groups=None):
        """The final check after quiesce(): the scoreboard's owed updates and
        last values, every register against the model, and depth reads."""
        faults = self.scoreboard.final(self.model)
        faults += await self.check_registers(groups)
        assert not faults, f"{len(faults)} faults at quiescence:\n" + "\n".join(faults[:30])
        if depth:
            if sides is None and groups is not None:
                sides = [(group, entry) for group in groups for entry in range(beats.ENTRIES)]
            await self.check_depth(sides)

    def finish(self):
        self.check()
        self.log.info("scoreboard: %s", self.scoreboard.summary())

    def check(self):
        shown = "\n".join(self.violations[:20])
        assert not self.violations, f"{len(self.violations)} violations:\n{shown}"

    # Hooks, called at the handshake edge

    def on_beat(self, callback):
        """callback(edge, item) for every accepted feed beat (a FeedBeat)."""
        self._callbacks["beat"].append(callback)

    def on_update(self, callback):
        """callback(update, kind) for every update leaving m_axis_tob, kind
        'change', 'snapshot' or 'gap'."""
        self._callbacks["update"].append(callback)

    def on_edge(self, callback):
        self._callbacks["edge"].append(callback)

    def on_reset(self, callback):
        self._callbacks["reset"].append(callback)

    @property
    def sample(self):
        return self._sample

    # Clock loop

    async def _run(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            self.edge += 1
            self._processing = True
            if self._sample is not None:
                self._process(self._sample)
            self._drive()
            self._processing = False
            await FallingEdge(clk)
            self._sample = self._capture()
            event, self._edge_event = self._edge_event, Event()
            event.set()

    def _capture(self):
        dut = self.dut
        sample = {"rst": self._rst_drive}
        sample["feed_valid"] = _int(dut.s_axis_feed_tvalid)
        sample["feed_ready"] = _int(dut.s_axis_feed_tready, 1)
        sample["feed_ready_known"] = _known(dut.s_axis_feed_tready)
        sample["tob_valid"] = _int(dut.m_axis_tob_tvalid, 1)
        sample["tob_ready"] = self._tob_ready_drive
        sample["tob_data"] = _int(dut.m_axis_tob_tdata)
        sample["tob_known"] = _known(dut.m_axis_tob_tdata) and _known(dut.m_axis_tob_tlast) \
            and _known(dut.m_axis_tob_tdest)
        sample["tob_last"] = _int(dut.m_axis_tob_tlast)
        sample["tob_dest"] = _int(dut.m_axis_tob_tdest)
        for name in ("awvalid", "awready", "awaddr", "wvalid", "wready", "wdata", "bvalid", "bready",
                     "bresp", "arvalid", "arready", "araddr", "rvalid", "rready", "rdata", "rresp"):
            sample[name] = _int(getattr(dut, "s_axil_" + name), 1)
        sample["irq"] = _int(dut.irq, 1)
        return sample

    def _violation(self, edge, text):
        message = f"edge {edge}: {text}"
        self.violations.append(message)
        self.log.error(message)
        if self.strict:
            raise AssertionError(message)

    def _process(self, sample):
        edge = self.edge
        if sample["rst"]:
            self._process_reset(edge, sample)
            return
        if self.in_reset:
            self.in_reset = False
            self.reset_end = edge
            self.ready_edge = None
            if self.bucket_bits is not None:
                self.sweep_end = edge + (1 << self.bucket_bits) + 2
        if self.model is None:
            return

        self._feed_monitor(edge, sample)
        self._register_monitor(edge, sample)
        self._tob_monitor(edge, sample)
        self._raw_progress(edge, sample)
        for callback in self._callbacks["edge"]:
            callback(edge)

    def _process_reset(self, edge, sample):
        for name in ("feed_ready", "tob_valid", "awready", "wready", "arready", "bvalid", "rvalid", "irq"):
            if sample[name]:
                self._violation(edge, f"{name} high in reset")
        if self.in_reset and self.reset_edges and self.reset_edges[-1][1] == edge - 1:
            self.reset_edges[-1][1] = edge
            return

        # First edge of a reset
        self.in_reset = True
        self.reset_edges.append([edge, edge])
        if self.model is not None:
            self.model.reset()
            self.scoreboard.reset(edge)
        self.guard_until.clear()
        self._b_expected.clear()
        self._r_expected.clear()
        self._b_first = None
        self._r_first = None
        self._tob_stalled = None
        self._tob_valid_since = None
        self._tob_head = None
        self.depth_running = False
        self.depth_side_value = 0
        access = self._raw_active
        if access is not None:
            self._raw_active = None
            access.done.set()
        for callback in self._callbacks["reset"]:
            callback(edge)

    def _feed_monitor(self, edge, sample):
        ready = sample["feed_ready"]
        if not sample["feed_ready_known"]:
            self._violation(edge, "s_axis_feed_tready unknown outside reset")
        if ready and self.ready_edge is None:
            self.ready_edge = edge
            if self.sweep_end is not None and edge < self.sweep_end:
                self._violation(edge, f"s_axis_feed_tready high {self.sweep_end - edge} cycles before the "
                                      f"end of the sweep")
        if self.sweep_end is not None and edge == self.sweep_end:
            self.model.sweep_done()
        if not (sample["feed_valid"] and ready):
            return

        item = self._feed.take()
        if item is None:
            self._violation(edge, "s_axis_feed handshake with no beat offered")
            return
        self._last_feed_edge = edge
        item.edge = edge
        message = item.message
        message.edges.append(edge)
        tdata, tlast, tdest = item.beat
        model = self.model

        group = tdest if tdest < self.groups else None
        before = [model.counter(group, code) for code in beats.LATE_CODES] if group is not None else None
        outcome = model.beat(tdata, tlast, tdest)
        if tlast:
            message.outcome = outcome
        if before is not None and tlast:
            after = [model.counter(group, code) for code in beats.LATE_CODES]
            for code, old, new in zip(beats.LATE_CODES, before, after):
                if new != old:
                    message.late_error = code
                    self.guard_until[group] = edge + GUARD_CYCLES
        self._record_logs(edge)
        self.accepted.append(item)
        if message.accepted:
            message.done.set()
        item.done.set()
        for callback in self._callbacks["beat"]:
            callback(edge, item)

    def _record_logs(self, edge):
        model = self.model
        for group in range(self.groups):
            events = model.take_log(group)
            if not events:
                continue
            tops = None
            if any(event[0] in ("values", "clear") for event in events):
                tops = [tuple(model.top(group, entry)) for entry in range(beats.ENTRIES)]
            try:
                self.scoreboard.record(group, events, edge, tops)
            except Mismatch as error:
                self._violation(edge, str(error))

    def _register_monitor(self, edge, sample):
        model = self.model

        # Reads first: a read returns the registers as they stood
        if sample["arvalid"] and sample["arready"]:
            addr = sample["araddr"]
            value, ok = model.read_reg(addr)
            self._r_expected.append((edge, addr, value, ok))

        aw = sample["awvalid"] and sample["awready"]
        w = sample["wvalid"] and sample["wready"]
        if aw != w:
            self._violation(edge, "AW and W taken at different edges")
        if aw and w:
            addr, data = sample["awaddr"], sample["wdata"]
            resp = self._apply_write(edge, addr, data)
            self._b_expected.append((edge, addr, data, resp))
            self.writes.append((edge, addr, data))
            self._record_logs(edge)

        if sample["bvalid"]:
            if not self._b_expected:
                self._violation(edge, "BVALID with no write outstanding")
            else:
                accepted, addr, data, resp = self._b_expected[0]
                if self._b_first is None:
                    self._b_first = edge
                    if edge != accepted + 1:
                        self._violation(edge, f"write to {addr:#05x} accepted at edge {accepted} answered at "
                                              f"edge {edge}, not one cycle later")
                if sample["bready"]:
                    self._b_expected.popleft()
                    self._b_first = None
                    self._write_response(edge, accepted, addr, data, resp, sample["bresp"])
        if sample["rvalid"]:
            if not self._r_expected:
                self._violation(edge, "RVALID with no read outstanding")
            else:
                accepted, addr, value, ok = self._r_expected[0]
                if self._r_first is None:
                    self._r_first = edge
                    if edge != accepted + 2:
                        self._violation(edge, f"read of {addr:#05x} accepted at edge {accepted} answered at "
                                              f"edge {edge}, not two cycles later")
                if sample["rready"]:
                    self._r_expected.popleft()
                    self._r_first = None
                    want = beats.RESP_OKAY if ok else beats.RESP_SLVERR
                    if sample["rresp"] != want:
                        self._violation(edge, f"read of {addr:#05x}: resp {sample['rresp']}, the model gives {want}")
                    self.reads.append((accepted, addr, sample["rdata"], sample["rresp"]))
                    if (addr & 0xFFC) == beats.DEPTH_CTRL and not sample["rdata"] & beats.DEPTH_BUSY \
                            and self._depth_started is not None and accepted > self._depth_started:
                        self.depth_running = False

    def _apply_write(self, edge, addr, data):
        """Apply a write to the model and give the expected BRESP, or None
        where either is allowed (a depth read start that may meet a running
        read)."""
        offset = addr & 0xFFC
        if offset == beats.DEPTH_CTRL:
            side = self.depth_side_value
            self._pending_depth = self.model.depth(side & 0xF, (side >> 8) & 0x3F, (side >> 16) & 0xFF)
            self.model.write_reg(addr, data)
            return None if self.depth_running else beats.RESP_OKAY
        ok = self.model.write_reg(addr, data)
        if ok and offset == beats.DEPTH_SIDE:
            self.depth_side_value = data
        return beats.RESP_OKAY if ok else beats.RESP_SLVERR

    def _write_response(self, edge, accepted, addr, data, resp, got):
        if resp is not None and got != resp:
            self._violation(edge, f"write of {data:#x} to {addr:#05x}: resp {got}, expected {resp}")
        if (addr & 0xFFC) == beats.DEPTH_CTRL and got == beats.RESP_OKAY:
            self.depth_running = True
            self.depth_expected = self._pending_depth
            self._depth_started = accepted

    def _tob_monitor(self, edge, sample):
        valid = sample["tob_valid"]
        ready = sample["tob_ready"]
        word = (sample["tob_data"], sample["tob_last"], sample["tob_dest"])
        stalled = self._tob_stalled
        if valid and not sample["tob_known"]:
            self._violation(edge, "m_axis_tob beat unknown while valid")
        if stalled is not None:
            if not valid:
                self._violation(edge, "m_axis_tob_tvalid dropped while stalled")
            elif word != stalled:
                self._violation(edge, f"m_axis_tob beat changed while stalled: {stalled} became {word}")
        if self._tob_head is not None and self._tob_head[3] == edge - 1 and not valid:
            self._violation(edge, "m_axis_tob tail not offered in the cycle after its head")
        self._tob_idle = self._tob_idle + 1 if not valid and ready else 0
        if not valid:
            self._tob_stalled = None
            self._tob_valid_since = None
            return
        if self._tob_valid_since is None:
            self._tob_valid_since = edge
        if not ready:
            self._tob_stalled = word
            self.scoreboard.stall(edge)
            return
        offered = self._tob_valid_since
        self._tob_stalled = None
        self._tob_valid_since = None
        tdata, tlast, tdest = word
        if self._tob_head is None:
            if tlast:
                self._violation(edge, f"m_axis_tob tail {tdata:#x} with no head")
                return
            self._tob_head = (tdata, tlast, tdest, edge, offered)
            return
        head, _, head_dest, _, head_offered = self._tob_head
        self._tob_head = None
        if not tlast:
            self._violation(edge, f"m_axis_tob head {head:#x} followed by another head")
            self._tob_head = (tdata, tlast, tdest, edge, offered)
            return
        if tdest != head_dest:
            self._violation(edge, f"m_axis_tob TDEST {head_dest} on the head and {tdest} on the tail")
        update, faults = beats.decode_update(head, tdata, head_dest, edge, head_offered)
        if faults:
            self._violation(edge, f"m_axis_tob update {update}: {', '.join(faults)}")
        try:
            kind = self.scoreboard.observe(update)
        except Mismatch as error:
            self._violation(edge, str(error))
            return
        self.updates.append((kind, update))
        for callback in self._callbacks["update"]:
            callback(update, kind)

    def _raw_progress(self, edge, sample):
        access = self._raw_active
        if access is None:
            return
        if not access.aw_done and sample["awvalid"] and sample["awready"]:
            access.aw_done = True
            access.edges["aw"] = edge
        if not access.w_done and sample["wvalid"] and sample["wready"]:
            access.w_done = True
            access.edges["w"] = edge
        if not access.ar_done and sample["arvalid"] and sample["arready"]:
            access.ar_done = True
            access.edges["ar"] = edge
        if access.write is not None and access.bresp is None and sample["bvalid"] and sample["bready"]:
            access.bresp = sample["bresp"]
            access.edges["b"] = edge
        if access.read is not None and access.rresp is None and sample["rvalid"] and sample["rready"]:
            access.rdata = sample["rdata"]
            access.rresp = sample["rresp"]
            access.edges["r"] = edge
        if (access.write is None or access.bresp is not None) and \
                (access.read is None or access.rresp is not None):
            # The master's own sinks took the responses as well
            self.axil.write_if.b_channel.clear()
            self.axil.read_if.r_channel.clear()
            self._raw_active = None
            access.done.set()

    def _drive(self):
        dut = self.dut
        next_edge = self.edge + 1

        if self._rst_cycles > 0:
            self._rst_cycles -= 1
            self._rst_drive = 1
        else:
            self._rst_drive = 0
        dut.rst.value = self._rst_drive

        # The feed keeps its beat offered through a reset
        self._feed.drive(next_edge, self.guard_until)

        setting = self._tob_ready
        if next_edge < self._tob_stall_until:
            ready = 0
        elif callable(setting):
            ready = int(bool(setting(next_edge)))
        elif setting >= 1.0:
            ready = 1
        else:
            ready = int(self.rng.random() < setting)
        self._tob_ready_drive = ready
        dut.m_axis_tob_tready.value = ready

        # Register port driven directly
        if self._raw_active is None and self._raw and not self._rst_drive:
            if self._raw[0].at is None or self._raw[0].at <= next_edge:
                self._raw_active = self._raw.popleft()
                self._raw_active.read_from = next_edge + self._raw_active.read_delay
                write = self._raw_active.write
                if write is not None and callable(write[1]):
                    self._raw_active.write = (write[0], write[1]())
        access = self._raw_active
        if access is not None:
            if access.write is not None:
                dut.s_axil_awaddr.value = access.write[0]
                dut.s_axil_wdata.value = access.write[1] & beats.MASK32
                dut.s_axil_wstrb.value = access.wstrb
            if access.read is not None:
                dut.s_axil_araddr.value = access.read
            dut.s_axil_awvalid.value = int(not access.aw_done)
            dut.s_axil_wvalid.value = int(not access.w_done)
            dut.s_axil_arvalid.value = int(not access.ar_done and next_edge >= access.read_from)


async def open_env(dut, seed=0, reset_cycles=8, enable=True, tob_ready=1.0):
    """Start the environment, wait for the sweep, and set every group's
    publish enable (unless enable is False)."""
    env = BookEnv(dut, seed)
    await env.start(reset_cycles=reset_cycles)
    env.set_tob_ready(tob_ready)
    if enable:
        await env.write_reg(beats.PUBLISH_ENABLE, (1 << env.groups) - 1)
    return env
