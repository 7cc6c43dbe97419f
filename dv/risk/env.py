# Top-level cocotb environment for adm_risk_top

import logging
import random
import warnings
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from risk import beats
from risk.emulator import OrderEntry
from risk.model import RiskModel
from risk.scoreboard import Mismatch, Scoreboard

CLOCK_NS = 10

# Master readies must have been high this long before the turn of the
# intake is judged, so that every output FIFO has drained.
SETTLED_READY = 24

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")

# Called with every new environment, so that a monitor such as the cover
# points can add its hooks without the tests setting it up
observers = []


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
    except (AttributeError, ValueError, TypeError) as error:
        raise RuntimeError(f"cannot read parameter {name} of the top") from error


class Handle:
    """One beat queued on s_axis_order or s_axis_exec and what became of it."""

    def __init__(self, port, beat, gap=0, at=None):
        self.port = port
        self.beat = beat
        self.gap = gap
        self.at = at
        self.accepted = False
        self.edge = None
        self.result = None
        self.expected = None
        self.observed = None
        self.out_edge = None
        self.valid_edge = None
        self.lost = False
        self.done = Event()

    @property
    def fields(self):
        if self.port == "order":
            return beats.decode_order(self.beat)
        return beats.decode_report(self.beat)

    @property
    def latency(self):
        if self.valid_edge is None or self.edge is None:
            return None
        return self.valid_edge - self.edge

    @property
    def reason(self):
        if self.result != "reject" or self.expected is None:
            return None
        return beats.decode_reject(self.expected).reason

    @property
    def flags(self):
        if self.port != "exec" or self.expected is None:
            return None
        return beats.decode_report(self.expected).flags

    def observe(self, edge, valid_edge, word):
        self.out_edge = edge
        self.valid_edge = valid_edge
        self.observed = word
        self.done.set()

    def lose(self, edge):
        self.lost = True
        self.out_edge = edge
        self.done.set()

    async def wait(self):
        await self.done.wait()
        return self


class RefBeat:
    def __init__(self, tdata, tlast, tdest, gap=0, at=None):
        self.beat = (tdata, tlast, tdest)
        self.gap = gap
        self.at = at
        self.edge = None
        self.done = Event()


class StreamDriver:
    """Offers queued beats one at a time on a slave port, with idle gaps."""

    def __init__(self, dut, prefix, sideband=()):
        self.valid = getattr(dut, prefix + "_tvalid")
        self.data = getattr(dut, prefix + "_tdata")
        self.sideband = [getattr(dut, prefix + "_" + name) for name in sideband]
        self.queue = deque()
        self.offered = None

    def idle(self):
        return not self.queue and self.offered is None

    def take(self):
        item = self.offered
        self.offered = None
        return item

    def drive(self, next_edge):
        if self.offered is None and self.queue:
            head = self.queue[0]
            if head.at is not None and head.at > next_edge:
                self.valid.value = 0
                return
            if head.gap > 0:
                head.gap -= 1
                self.valid.value = 0
                return
            self.offered = self.queue.popleft()
            if self.sideband:
                tdata, *rest = self.offered.beat
                self.data.value = tdata
                for handle, value in zip(self.sideband, rest):
                    handle.value = value
            else:
                self.data.value = self.offered.beat
            self.valid.value = 1
        elif self.offered is None:
            self.valid.value = 0

    def clear(self):
        items = list(self.queue)
        self.queue.clear()
        if self.offered is not None:
            items.insert(0, self.offered)
            self.offered = None
        self.valid.value = 0
        return items


class _RawAccess:
    def __init__(self, write, read, at):
        self.write = write
        self.read = read
        self.at = at
        self.aw_done = write is None
        self.w_done = write is None
        self.ar_done = read is None
        self.bresp = None
        self.rdata = None
        self.rresp = None
        self.edges = {}
        self.done = Event()


class RiskEnv:
    def __init__(self, dut, seed=0):
        self.dut = dut
        self.log = dut._log
        self.groups = _parameter(dut, "GROUPS")
        self.slots = _parameter(dut, "SLOTS")
        self.rng = random.Random(seed)

        self.model = RiskModel(groups=self.groups, slots=self.slots)
        self.scoreboard = Scoreboard(self.log)
        self.emulator = OrderEntry(self, random.Random(seed + 1))

        self.edge = 0
        self.in_reset = True
        self.reset_edges = []
        self.reset_end = None
        self.violations = []
        self.strict = True

        self._order_in = StreamDriver(dut, "s_axis_order")
        self._exec_in = StreamDriver(dut, "s_axis_exec")
        self._ref_in = StreamDriver(dut, "s_axis_ref", sideband=("tlast", "tdest"))

        self._ready = {port: 1.0 for port in ("order", "reject", "exec")}
        self._ready_drive = {port: 1 for port in self._ready}
        self._ready_run = 0
        self._rst_cycles = 0
        self._rst_drive = 1
        self._kill_drive = 0
        self._kill_level = 0
        self._control = beats.CONTROL_KILL

        # Port state carried from edge to edge
        self._stalled = {port: None for port in ("order", "reject", "exec")}
        self._valid_since = {port: None for port in ("order", "reject", "exec")}
        self._turn = "order"
        self._taken_since_reset = False
        self._moved = False
        self._processing = False
        self._aw = deque()
        self._w = deque()
        self._b_expected = deque()
        self._adjust_edges = set()
        self._raw = deque()
        self._raw_active = None
        self._sample = None
        self._edge_event = Event()

        # Records for tests
        self.accepted = []
        self.writes = []
        self.ref_beats = []
        self.kill_changes = []
        self.out_beats = {port: [] for port in ("order", "reject", "exec")}
        self.ref_seq = {}
        self.turns_judged = 0
        self._callbacks = {name: [] for name in ("accept", "order", "reject", "exec", "edge", "reset")}

        self.axil = None
        self.select_lock = Lock()
        for observer in observers:
            observer(self)

    # Start and reset

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst.value = 1
        for name in ("s_axis_order", "s_axis_exec", "s_axis_ref"):
            getattr(dut, name + "_tvalid").value = 0
            getattr(dut, name + "_tdata").value = 0
        dut.s_axis_ref_tlast.value = 0
        dut.s_axis_ref_tdest.value = 0
        for port in self._ready:
            getattr(dut, f"m_axis_{port}_tready").value = 1
        dut.kill_in.value = 0
        for name in ("awvalid", "awaddr", "awprot", "wvalid", "wdata", "bready",
                     "arvalid", "araddr", "arprot", "rready"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_wstrb.value = 0xF

        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)

        # The master leaves its address and data at X until its first access
        for name in ("awaddr", "awprot", "wdata", "araddr", "arprot"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_wstrb.value = 0xF

        self.model.reset()
        self._rst_cycles = reset_cycles
        dut.clk.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._run())
        await self.wait_reset_done()

    def begin_reset(self, cycles=4):
        """Assert rst for the given number of edges, from the next edge that
        is still to be driven. Returns the first edge after the reset."""
        self._rst_cycles = cycles
        first = self.edge + 1 if self._processing else self.edge + 2
        return first + cycles

    async def reset(self, cycles=4):
        end = self.begin_reset(cycles)
        await self.wait_edge(end)
        return end

    async def wait_reset_done(self):
        while self._rst_cycles > 0 or self._rst_drive or self.in_reset:
            await self.wait_cycles(1)

    # Stimulus

    def send_order(self, op, slot, group, instr, side, price, qty, tag=None, gap=0, at=None, reserved=0):
        if tag is None:
            tag = self.rng.getrandbits(32)
        return self.send_raw_order(beats.order(op, slot, group, instr, side, price, qty, tag, reserved),
                                   gap=gap, at=at)

    def send_raw_order(self, beat, gap=0, at=None):
        handle = Handle("order", beat, gap, at)
        self._order_in.queue.append(handle)
        return handle

    def send_report(self, typ, slot, group, instr, side, qty=0, done=False, gap=0, at=None, flags=0,
                    reserved=0):
        return self.send_raw_report(beats.report(typ, slot, group, instr, side, qty, done, flags, reserved),
                                    gap=gap, at=at)

    def send_raw_report(self, beat, gap=0, at=None):
        handle = Handle("exec", beat, gap, at)
        self._exec_in.queue.append(handle)
        return handle

    def send_ref(self, group, instr, side, price, qty, seq, snapshot=False, start=False, end=False,
                 error=False, gap=0, tail_gap=0, tail_dest=None, at=None):
        """Queue one update as a head and a tail, and return the tail's beat."""
        self.send_ref_beat(beats.ref_head(instr, side, price, qty, snapshot), 0, group, gap=gap, at=at)
        dest = group if tail_dest is None else tail_dest
        return self.send_ref_beat(beats.ref_tail(seq, start, end, error), 1, dest, gap=tail_gap)

    def send_ref_beat(self, tdata, tlast, tdest, gap=0, at=None):
        beat = RefBeat(tdata, int(tlast), tdest, gap, at)
        self._ref_in.queue.append(beat)
        return beat

    def pending_orders(self):
        return len(self._order_in.queue) + (self._order_in.offered is not None)

    def pending_reports(self):
        return len(self._exec_in.queue) + (self._exec_in.offered is not None)

    def drop_inputs(self):
        """Withdraw every beat not yet accepted on the order and report ports."""
        return self._order_in.clear() + self._exec_in.clear()

    def set_ready(self, port, probability):
        """Ready of a master port: a probability, or a function of the edge."""
        self._ready[port] = probability

    def set_kill_in(self, level):
        self._kill_drive = int(bool(level))

    # Registers

    async def write_reg(self, addr, value, resp=beats.RESP_OKAY):
        response = await self.axil.write(addr, (value & beats.MASK32).to_bytes(4, "little"))
        if response is None:
            return None
        got = int(response.resp)
        if resp is not None:
            assert got == resp, f"write of {value:#x} to {addr:#05x}: resp {got}, expected {resp}"
        return got

    async def read_reg(self, addr, resp=beats.RESP_OKAY, check=False):
        response = await self.axil.read(addr, 4)
        if response is None:
            return None
        value = int.from_bytes(response.data, "little")
        got = int(response.resp)
        expected, expected_resp = self.model.read(addr, self.edge)
        assert got == expected_resp, f"read of {addr:#05x}: resp {got}, the model gives {expected_resp}"
        if resp is not None:
            assert got == resp, f"read of {addr:#05x}: resp {got}, expected {resp}"
        if check:
            assert value == expected, f"read of {addr:#05x}: {value:#x}, the model gives {expected:#x}"
        return value

    async def access_raw(self, write=None, read=None, at=None):
        """Drive one write (addr, value) and or one read on the register port
        directly, both offered from edge at (default the next one). Returns
        (bresp, rdata, rresp, edges) with the handshake edge of each channel."""
        await self.axil.wait()
        access = _RawAccess(write, read, at)
        self._raw.append(access)
        await access.done.wait()
        if read is not None and access.rresp is not None:
            expected, expected_resp = self.model.read(read, self.edge)
            assert access.rresp == expected_resp, f"read of {read:#05x}: resp {access.rresp}, " \
                                                  f"the model gives {expected_resp}"
        return access.bresp, access.rdata, access.rresp, access.edges

    async def configure_group(self, group, long=1 << 20, short=1 << 20, max_qty=beats.QTY_MAX,
                              band=beats.MASK32, mask=beats.MASK_ALL, kill=0, ref_required=0,
                              burst=0, period=0):
        ctrl = (beats.G_CTRL_KILL if kill else 0) | (beats.G_CTRL_REF_REQUIRED if ref_required else 0)
        await self.write_reg(beats.group_reg(group, beats.G_CTRL), ctrl)
        await self.write_reg(beats.group_reg(group, beats.G_MASK), mask)
        await self.write_reg(beats.group_reg(group, beats.G_MAX_QTY), max_qty)
        await self.write_reg(beats.group_reg(group, beats.G_BAND), band)
        await self.write_reg(beats.group_reg(group, beats.G_LONG), long)
        await self.write_reg(beats.group_reg(group, beats.G_SHORT), short)
        await self.write_reg(beats.group_reg(group, beats.G_THROTTLE), beats.throttle(burst, period))

    async def set_control(self, kill, kill_on_error=None):
        if kill_on_error is None:
            kill_on_error = bool(self._control & beats.CONTROL_KILL_ON_ERROR)
        value = (beats.CONTROL_KILL if kill else 0) | (beats.CONTROL_KILL_ON_ERROR if kill_on_error else 0)
        self._control = value
        await self.write_reg(beats.CONTROL, value)

    async def set_kill(self, kill):
        await self.set_control(kill)

    async def open_gate(self, groups=None, **config):
        """Configure groups (all by default) and clear the kill."""
        for group in range(self.groups) if groups is None else groups:
            await self.configure_group(group, **config)
        await self.set_kill(False)

    def send_snapshot(self, group, quotes):
        """A complete snapshot of (instr, side, price, qty) quotes, which
        makes the group LIVE with exactly these quotes."""
        quotes = list(quotes) or [(0, beats.BUY, 0, 0)]
        tail = None
        for index, (instr, side, price, qty) in enumerate(quotes):
            tail = self.send_ref(group, instr, side, price, qty, self.next_seq(group), snapshot=True,
                                 start=index == 0, end=index == len(quotes) - 1)
        return tail

    def send_quote(self, group, instr, side, price, qty):
        """An in-sequence update of one direct quote."""
        return self.send_ref(group, instr, side, price, qty, self.next_seq(group))

    def next_seq(self, group):
        self.ref_seq[group] = (self.ref_seq.get(group, 0) + 1) & beats.MASK32
        return self.ref_seq[group]

    async def adjust(self, group, exp, amount):
        async with self.select_lock:
            await self.write_reg(beats.POS_SELECT, beats.pos_select(group, exp))
            await self.write_reg(beats.POS_ADJUST, amount & beats.MASK32)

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

    def busy(self, emulator=True):
        if not (self._order_in.idle() and self._exec_in.idle() and self._ref_in.idle()):
            return True
        if self.scoreboard.pending() or self._raw or self._raw_active is not None:
            return True
        if self.axil is not None and not self.axil.idle():
            return True
        return emulator and self.emulator.busy()

    async def quiesce(self, max_cycles=20000, quiet=16, emulator=True):
        """Wait until every queued beat has been taken, every expected beat has
        left and nothing has moved on any port for a few cycles."""
        start = self.edge
        calm = 0
        while calm < quiet:
            await self.wait_cycles(1)
            calm = 0 if self.busy(emulator) or self._moved else calm + 1
            assert self.edge - start < max_cycles, \
                f"not quiet within {max_cycles} cycles: {self._busy_text()}"

    def _busy_text(self):
        return (f"orders queued {self.pending_orders()}, reports queued {self.pending_reports()}, "
                f"expected beats {self.scoreboard.pending()}, emulator {self.emulator.busy()}, "
                f"readies {self._ready_drive}")

    async def check_state(self, groups=None):
        """Compare every position, open quantity, counter and status register
        with the model. Run at quiescence."""
        mismatches = []
        for group in range(self.groups) if groups is None else groups:
            for exp in range(beats.EXPIRATIONS):
                got = []
                async with self.select_lock:
                    await self.write_reg(beats.POS_SELECT, beats.pos_select(group, exp))
                    for low, high in ((beats.POS_LO, beats.POS_HI), (beats.BUY_LO, beats.BUY_HI),
                                      (beats.SELL_LO, beats.SELL_HI)):
                        low_word = await self.read_reg(low)
                        high_word = await self.read_reg(high)
                        got.append(beats.to_signed(low_word | high_word << 32, 64))
                position, buy, sell = self.model.position(group, exp, self.edge)
                if tuple(got) != (position, buy, sell):
                    mismatches.append(f"group {group} expiration {exp}: p, B, S read {tuple(got)}, "
                                      f"the model gives {(position, buy, sell)}")

        registers = [beats.CONTROL, beats.STATUS, beats.IRQ_ENABLE, beats.CANCELS, beats.REPORTS,
                     beats.OVERFILLS, beats.UNEXPECTED, beats.SATURATIONS]
        registers += [beats.rejects(reason) for reason in beats.REASONS]
        for group in range(self.groups) if groups is None else groups:
            registers += [beats.group_reg(group, offset) for offset in (
                beats.G_CTRL, beats.G_MASK, beats.G_MAX_QTY, beats.G_BAND, beats.G_LONG, beats.G_SHORT,
                beats.G_THROTTLE, beats.G_REF_STATE, beats.G_PASSED, beats.G_REJECTED, beats.G_REF_DROPS)]
        for addr in registers:
            value = await self.read_reg(addr)
            expected, _ = self.model.read(addr, self.edge)
            if value != expected:
                mismatches.append(f"register {addr:#05x}: read {value:#x}, the model gives {expected:#x}")

        irq = _int(self.dut.irq)
        if bool(irq) != self.model.irq(self.edge):
            mismatches.append(f"irq is {irq}, the model gives {int(self.model.irq(self.edge))}")
        assert not mismatches, "state differs from the model:\n" + "\n".join(mismatches[:30])

    def finish(self):
        self.check()
        self.scoreboard.finish()
        counts = self.scoreboard.counts
        self.log.info("compared %d passed orders, %d rejects and %d reports, %d beats lost in resets, "
                      "%d turns judged", counts["order"], counts["reject"], counts["exec"], self.scoreboard.lost,
                      self.turns_judged)
        for note in self.emulator.anomalies[:10]:
            self.log.warning("order entry: %s", note)

    def check(self):
        shown = "\n".join(self.violations[:20])
        assert not self.violations, f"{len(self.violations)} port rule violations:\n{shown}"

    # Hooks, each called at the handshake edge before the next beat is driven

    def on_accept(self, callback):
        """callback(handle) for every order or report taken by the gate."""
        self._callbacks["accept"].append(callback)

    def on_output(self, port, callback):
        """callback(edge, beat) for every beat leaving on m_axis_<port>."""
        self._callbacks[port].append(callback)

    def on_edge(self, callback):
        self._callbacks["edge"].append(callback)

    def on_reset(self, callback):
        self._callbacks["reset"].append(callback)

    def latencies(self):
        return list(self.scoreboard.latencies)

    @property
    def sample(self):
        """Port values sampled for the edge being handled."""
        return self._sample

    # Clock loop

    # Inputs are driven just after the rising edge and everything is sampled
    # at the falling edge, so no result depends on the order in which the
    # simulator runs the edge callbacks.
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
        sample = {"rst": self._rst_drive, "kill_in": self._kill_drive}
        for port in ("order", "exec", "ref"):
            sample[f"s_{port}_valid"] = _int(getattr(dut, f"s_axis_{port}_tvalid"))
            sample[f"s_{port}_ready"] = _int(getattr(dut, f"s_axis_{port}_tready"), 1)
        for port in ("order", "reject", "exec"):
            sample[f"m_{port}_valid"] = _int(getattr(dut, f"m_axis_{port}_tvalid"), 1)
            sample[f"m_{port}_ready"] = self._ready_drive[port]
            data = getattr(dut, f"m_axis_{port}_tdata")
            sample[f"m_{port}_data"] = _int(data)
            sample[f"m_{port}_known"] = _known(data)
        sample["ref_data"] = _int(dut.s_axis_ref_tdata)
        sample["ref_last"] = _int(dut.s_axis_ref_tlast)
        sample["ref_dest"] = _int(dut.s_axis_ref_tdest)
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
        self._moved = False

        if sample["rst"]:
            self._process_reset(edge, sample)
            return
        if self.in_reset:
            self.in_reset = False
            self.reset_end = edge
            self.model.reset_end(edge)

        order_hs = sample["s_order_valid"] and sample["s_order_ready"]
        exec_hs = sample["s_exec_valid"] and sample["s_exec_ready"]
        if not sample["s_ref_ready"]:
            self._violation(edge, "s_axis_ref_tready low outside reset")

        # Register writes
        if sample["awvalid"] and sample["awready"]:
            self._aw.append((edge, sample["awaddr"]))
        if sample["wvalid"] and sample["wready"]:
            self._w.append((edge, sample["wdata"]))
        while self._aw and self._w:
            aw_edge, addr = self._aw.popleft()
            w_edge, data = self._w.popleft()
            resp = self.model.write(edge, addr, data)
            self._b_expected.append((addr, data, resp))
            self.writes.append((edge, addr, data, resp))
            if (addr & 0xFFC) == beats.POS_ADJUST and resp == beats.RESP_OKAY:
                self._adjust_edges.add(edge + 1)
            self._moved = True

        # Reference beats
        if sample["s_ref_valid"]:
            item = self._ref_in.take()
            tdata, tlast, tdest = sample["ref_data"], sample["ref_last"], sample["ref_dest"]
            self.model.ref_beat(edge, tdata, tlast, tdest)
            self.ref_beats.append((edge, tdata, tlast, tdest))
            if item is not None:
                item.edge = edge
                item.done.set()
            self._moved = True

        self._sample_kill_in(edge, sample)

        # One order or report
        if order_hs and exec_hs:
            self._violation(edge, "an order and a report taken at one edge")
        if (order_hs or exec_hs) and edge in self._adjust_edges:
            self._violation(edge, "a stream taken at the edge of a position adjustment")
        self._adjust_edges.discard(edge)
        self._check_turn(edge, sample, order_hs, exec_hs)
        if order_hs:
            self._accept(edge, self._order_in.take(), "order")
        if exec_hs:
            self._accept(edge, self._exec_in.take(), "exec")
        if order_hs or exec_hs:
            self._turn = "exec" if order_hs else "order"
            self._taken_since_reset = True

        # Master ports
        for port in ("order", "reject", "exec"):
            self._output(edge, sample, port)

        # Write responses
        if sample["bvalid"] and sample["bready"]:
            if not self._b_expected:
                self._violation(edge, f"write response {sample['bresp']} with no write outstanding")
            else:
                addr, data, resp = self._b_expected.popleft()
                if sample["bresp"] != resp:
                    self._violation(edge, f"write of {data:#x} to {addr:#05x}: resp {sample['bresp']}, "
                                          f"the model gives {resp}")
        self._raw_progress(edge, sample)

        self.emulator.tick(edge)
        for callback in self._callbacks["edge"]:
            callback(edge)

    def _sample_kill_in(self, edge, sample):
        """kill_in at the first edge that samples its new level. The pin is
        followed in reset too, as its level outlives a reset of the gate,
        and the model samples it again when the reset ends."""
        if sample["kill_in"] != self._kill_level:
            self._kill_level = sample["kill_in"]
            self.model.kill_in(edge, self._kill_level)
            self.kill_changes.append((edge, self._kill_level))

    def _process_reset(self, edge, sample):
        names = ["s_order_ready", "s_exec_ready", "s_ref_ready", "m_order_valid", "m_reject_valid",
                 "m_exec_valid", "awready", "wready", "arready", "bvalid", "rvalid", "irq"]
        for name in names:
            if sample[name]:
                self._violation(edge, f"{name} high in reset")
        if self.in_reset and self.reset_edges and self.reset_edges[-1][1] == edge - 1:
            self.reset_edges[-1][1] = edge
            self._sample_kill_in(edge, sample)
            return

        # First edge of a reset
        self.in_reset = True
        self.reset_edges.append([edge, edge])
        self.model.reset()
        self.scoreboard.flush(edge)
        self._turn = "order"
        self._taken_since_reset = False
        self._control = beats.CONTROL_KILL
        self._aw.clear()
        self._w.clear()
        self._b_expected.clear()
        self._adjust_edges.clear()
        self._stalled = {port: None for port in self._stalled}
        self._valid_since = {port: None for port in self._valid_since}
        access = self._raw_active
        if access is not None:
            self._raw_active = None
            access.done.set()
        self._sample_kill_in(edge, sample)
        for callback in self._callbacks["reset"]:
            callback(edge)

    def _check_turn(self, edge, sample, order_hs, exec_hs):
        """Judge the alternation only where both streams can be taken, which
        the ports show once every master has been ready for a while."""
        if not (sample["s_order_valid"] and sample["s_exec_valid"]):
            return
        if edge in self._adjust_edges:
            return
        # Every FIFO is empty after reset, so the first choice can be judged
        if self._ready_run < SETTLED_READY and self._taken_since_reset:
            return
        taken = "order" if order_hs else "exec" if exec_hs else None
        if taken is not None:
            self.turns_judged += 1
        if taken is not None and taken != self._turn:
            self._violation(edge, f"both streams valid and the {taken} stream taken out of turn")

    def _accept(self, edge, handle, port):
        if handle is None:
            self._violation(edge, f"s_axis_{port} handshake with no beat offered")
            return
        handle.accepted = True
        handle.edge = edge
        self._moved = True
        if port == "order":
            result, expected = self.model.order(edge, handle.beat)
            handle.result = result
            handle.expected = expected
            self.scoreboard.expect("order" if result == "order" else "reject", expected,
                                   ("order", handle.beat), edge, handle)
        else:
            expected = self.model.report(edge, handle.beat)
            handle.result = "exec"
            handle.expected = expected
            self.scoreboard.expect("exec", expected, ("exec", handle.beat), edge, handle)
        self.accepted.append(handle)
        for callback in self._callbacks["accept"]:
            callback(handle)

    def _output(self, edge, sample, port):
        valid = sample[f"m_{port}_valid"]
        ready = sample[f"m_{port}_ready"]
        data = sample[f"m_{port}_data"]
        stalled = self._stalled[port]
        if valid and not sample[f"m_{port}_known"]:
            self._violation(edge, f"m_axis_{port}_tdata unknown while valid")
        if stalled is not None:
            if not valid:
                self._violation(edge, f"m_axis_{port}_tvalid dropped while stalled")
            elif data != stalled:
                self._violation(edge, f"m_axis_{port} beat changed while stalled: "
                                      f"{stalled:#x} became {data:#x}")
        if not valid:
            self._stalled[port] = None
            self._valid_since[port] = None
            return
        self._moved = True
        if self._valid_since[port] is None:
            self._valid_since[port] = edge
        if not ready:
            self._stalled[port] = data
            return
        self._stalled[port] = None
        valid_edge = self._valid_since[port]
        self._valid_since[port] = None
        try:
            self.scoreboard.observe(port, edge, data, valid_edge)
        except Mismatch as error:
            self.violations.append(str(error))
            raise
        self.out_beats[port].append((edge, data))
        if port == "order":
            self.emulator.on_order(edge, data)
        for callback in self._callbacks[port]:
            callback(edge, data)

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

        # Reset
        if self._rst_cycles > 0:
            self._rst_cycles -= 1
            self._rst_drive = 1
        else:
            self._rst_drive = 0
        dut.rst.value = self._rst_drive
        dut.kill_in.value = self._kill_drive

        # Slave streams keep their beat offered through a reset of the gate
        self._order_in.drive(next_edge)
        self._exec_in.drive(next_edge)
        self._ref_in.drive(next_edge)

        # Master readies
        all_ready = True
        for port, setting in self._ready.items():
            if callable(setting):
                ready = int(bool(setting(next_edge)))
            elif setting >= 1.0:
                ready = 1
            else:
                ready = int(self.rng.random() < setting)
            self._ready_drive[port] = ready
            getattr(dut, f"m_axis_{port}_tready").value = ready
            all_ready = all_ready and ready
        self._ready_run = self._ready_run + 1 if all_ready and not self._rst_drive else 0

        # Register port driven directly
        if self._raw_active is None and self._raw and not self._rst_drive:
            if self._raw[0].at is None or self._raw[0].at <= next_edge:
                self._raw_active = self._raw.popleft()
        access = self._raw_active
        if access is not None:
            if access.write is not None:
                dut.s_axil_awaddr.value = access.write[0]
                dut.s_axil_wdata.value = access.write[1] & beats.MASK32
                dut.s_axil_wstrb.value = 0xF
            if access.read is not None:
                dut.s_axil_araddr.value = access.read
            dut.s_axil_awvalid.value = int(not access.aw_done)
            dut.s_axil_wvalid.value = int(not access.w_done)
            dut.s_axil_arvalid.value = int(not access.ar_done)
            if access.aw_done and access.w_done and access.ar_done:
                dut.s_axil_awvalid.value = 0
                dut.s_axil_wvalid.value = 0
                dut.s_axil_arvalid.value = 0


async def open_env(dut, seed=0, emulator=True, reset_cycles=8, **config):
    """Start the environment, configure every group and clear the kill."""
    env = RiskEnv(dut, seed)
    env.emulator.enabled = emulator
    await env.start(reset_cycles=reset_cycles)
    await env.open_gate(**config)
    return env
