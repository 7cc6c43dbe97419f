# Top-level cocotb environment for adm_top

import logging
import random
import warnings
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from tb import beats

CLOCK_NS = 10

warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")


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


@dataclass
class Packet:
    """One update as framing sees it, with what the bench knows of its fate."""

    group: int
    instr: int = 0
    side: int = 0
    price: int = 0
    qty: int = 0
    seq: int = 0
    snapshot: bool = False
    start: bool = False
    end: bool = False
    error: bool = False
    malformed: bool = False
    unrouted: bool = False
    lone: bool = False
    head_cycle: int = -1
    tail_cycle: int = -1
    outcome: str = None

    def model_args(self):
        return dict(
            group=self.group,
            instr=self.instr,
            side=self.side,
            price=self.price,
            qty=self.qty,
            seq=self.seq,
            snapshot=self.snapshot,
            start=self.start,
            end=self.end,
            error=self.error,
            malformed=self.malformed,
        )


@dataclass
class _Beat:
    tdata: int
    tlast: int
    tdest: int
    idle_before: int = 0
    done: Event = field(default_factory=Event)
    cycle: int = -1
    at: int = -1


@dataclass
class _RawAccess:
    write: tuple = None
    read: int = None
    wstrb: int = 0xF
    at: int = -1
    write_at: int = -1
    read_at: int = -1
    aw_done: bool = False
    w_done: bool = False
    ar_done: bool = False
    bresp: int = None
    rdata: int = None
    rresp: int = None
    done: Event = field(default_factory=Event)
    cycles: dict = field(default_factory=dict)


class AdmEnv:
    # Beats the driver may hold before send_update blocks the caller
    QUEUE_LIMIT = 4

    # A grant in cycle G offers its first quote in G + 27, so the engine
    # counts as busy until then even when m_axis is still idle.
    LAUNCH_TO_QUOTE = 28

    def __init__(self, dut, groups=16, instance_id=5):
        self.dut = dut
        self.groups = groups
        self.instance_id = instance_id
        self.rng = random.Random(0)
        self.log = dut._log

        self.cycle = 0
        self.quotes = []
        self.packets = []
        self.head_cycles = []
        self.launches = []
        self.violations = []
        self.csr_log = []

        self._quote_callbacks = []
        self._packet_callbacks = []
        self._launch_callbacks = []
        self._csr_callbacks = []
        self._reset_callbacks = []

        self._beats = deque()
        self._beat_offered = None
        self._raw = deque()
        self._raw_active = None

        self.offer_in_reset = False

        self._ready_fn = None
        self._ready_prob = 1.0
        self._ready_drive = 1

        self._rst_cycles = 0
        self._rst_drive = 1
        self._reset_end = 0
        self._reset_pending = False
        self._stale_beats = []

        self._open_head = None
        self._sample = {}
        self._last_offer = None
        self._last_activity = 0
        self._edge_event = Event()

        # Launches the engine owes: group -> (event cycle, give-up cycle)
        self._owed = {}
        self._last_grant = {}
        self._busy_until = 0
        self._write_accepted = None

        self.axil = None

    # Start and reset

    async def start(self, seed=0, reset_cycles=4):
        self.rng = random.Random(seed)
        dut = self.dut
        dut.rst.value = 1
        dut.instance_id.value = self.instance_id
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tdest.value = 0
        dut.m_axis_tready.value = 0
        dut.s_axil_awvalid.value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_bready.value = 0
        dut.s_axil_arvalid.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_rready.value = 0

        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst
        )

        # The master parks its address and data lines at X until its first
        # access. Drive them to 0 instead, so that no lookup inside the block
        # sees an unknown index from the bench.
        for name in ("awaddr", "awprot", "wdata", "araddr", "arprot"):
            getattr(dut, "s_axil_" + name).value = 0
        dut.s_axil_wstrb.value = 0xF
        self._rst_cycles = reset_cycles
        self._rst_drive = 1
        # Inputs settle before the first edge, which comes half a period in
        dut.clk.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._run())
        await self.wait_reset_done()

    def begin_reset(self, cycles=4):
        """Assert rst from the next cycle on for the given cycles. Traffic
        queued after this call is offered from the first cycle out of reset.
        What is queued now is dropped, and the reset hooks run, at the edge
        that asserts rst, so transfers completing before it still count."""
        self._rst_cycles = cycles
        self._stale_beats = list(self._beats)
        self._reset_pending = True

    async def reset(self, cycles=4):
        self.begin_reset(cycles)
        await self.wait_reset_done()

    async def wait_reset_done(self):
        while self._rst_cycles > 0 or self._rst_drive:
            await self.edge()

    def in_reset(self):
        return self._rst_cycles > 0 or self._rst_drive == 1

    def reset_edge(self):
        """Cycle of the edge that ends the current or last reset."""
        return self._reset_end

    def _enter_reset(self):
        stale = {id(beat) for beat in self._stale_beats}
        kept = deque(beat for beat in self._beats if id(beat) not in stale)
        for beat in self._stale_beats:
            beat.done.set()
        self._beats = kept
        self._stale_beats = []
        self._beat_offered = None
        self._open_head = None
        access = self._raw_active
        if access is not None:
            self._raw_active = None
            access.done.set()
        self._owed.clear()
        self._last_grant.clear()
        self._busy_until = 0
        self._write_accepted = None
        for callback in self._reset_callbacks:
            callback()

    # Update stream

    async def send_beats(self, beat_list, gaps=None, at=None):
        """Queue raw beats (tdata, tlast, tdest) with optional idle cycles before
        each. With at, the first beat is not offered before that cycle."""
        queued = []
        for index, (tdata, tlast, tdest) in enumerate(beat_list):
            idle = gaps[index] if gaps else 0
            beat = _Beat(tdata, int(tlast), tdest, idle)
            if index == 0 and at is not None:
                beat.at = at
            self._beats.append(beat)
            queued.append(beat)
        await self._throttle()
        return queued

    async def send_update(
        self,
        group,
        instr,
        side,
        price,
        qty,
        seq,
        snapshot=False,
        start=False,
        end=False,
        error=False,
        tail_delay=0,
        head_delay=0,
        tail_dest=None,
        at=None,
    ):
        """Queue one update; returns once the driver has room for more. With
        at, the head is not offered before that cycle."""
        head_word = beats.head(instr, side, price, qty, snapshot)
        tail_word = beats.tail(seq, start, end, error)
        dest = group if tail_dest is None else tail_dest
        return await self.send_beats(
            [(head_word, 0, group), (tail_word, 1, dest)],
            gaps=[head_delay, tail_delay],
            at=at,
        )

    def push_update(self, group, instr, side, price, qty, seq, snapshot=False, start=False, end=False,
                    error=False, tail_delay=0, head_delay=0):
        """Queue an update without waiting, for use inside callbacks."""
        self._beats.append(_Beat(beats.head(instr, side, price, qty, snapshot), 0, group, head_delay))
        self._beats.append(_Beat(beats.tail(seq, start, end, error), 1, group, tail_delay))

    async def _throttle(self):
        while len(self._beats) > self.QUEUE_LIMIT:
            await self.edge()

    def queued(self):
        """Beats queued and not yet accepted."""
        return len(self._beats)

    async def drain(self):
        """Wait until every queued beat has been accepted or dropped by reset."""
        while self._beats or self._beat_offered is not None:
            await self.edge()

    # Quote stream readiness

    def set_ready(self, pattern):
        if callable(pattern):
            self._ready_fn = pattern
        else:
            self._ready_fn = None
            self._ready_prob = float(pattern)

    # Configuration and status

    async def csr_write(self, addr, value):
        await self.wait_reset_done()
        response = await self.axil.write(addr, int(value).to_bytes(4, "little"))
        resp = int(response.resp) if response is not None else None
        self._note_csr("write", addr, value, resp)
        return resp

    async def csr_read(self, addr):
        await self.wait_reset_done()
        response = await self.axil.read(addr, 4)
        if response is None:
            return None, None
        value = int.from_bytes(response.data, "little")
        resp = int(response.resp)
        self._note_csr("read", addr, value, resp)
        return value, resp

    async def csr_raw(self, write=None, read=None, wstrb=0xF, at=None, write_at=None, read_at=None):
        """Offer a write (addr, value) and a read addr in the next cycle out of
        reset, both together, or from cycle at when given. write_at and
        read_at offer one of them from its own cycle. Returns (bresp, rdata,
        rresp, cycles), with the cycle of every handshake in cycles."""
        first = -1 if at is None else at
        write_at = first if write_at is None else write_at
        read_at = first if read_at is None else read_at
        offered = [when for when, used in ((write_at, write), (read_at, read)) if used is not None]
        access = _RawAccess(write=write, read=read, wstrb=wstrb, at=min(offered, default=first),
                            write_at=write_at, read_at=read_at)
        if write is None:
            access.aw_done = access.w_done = True
        if read is None:
            access.ar_done = True
        self._raw.append(access)
        await access.done.wait()
        if write is not None:
            self._note_csr("write", write[0], write[1], access.bresp)
        if read is not None:
            self._note_csr("read", read, access.rdata, access.rresp)
        return access.bresp, access.rdata, access.rresp, access.cycles

    def _note_csr(self, kind, addr, value, resp):
        record = (self.cycle, kind, addr, value, resp)
        self.csr_log.append(record)
        for callback in self._csr_callbacks:
            callback(*record)

    async def group_reg(self, group, offset):
        value, resp = await self.csr_read(beats.group_reg(group, offset))
        assert resp == beats.RESP_OKAY, f"read of group {group} offset {offset:#x}: resp {resp}"
        return value

    # Hooks

    def on_quote(self, callback):
        self._quote_callbacks.append(callback)

    def on_packet(self, callback):
        self._packet_callbacks.append(callback)

    def on_launch(self, callback):
        self._launch_callbacks.append(callback)

    def off_launch(self, callback):
        self._launch_callbacks.remove(callback)

    def on_csr(self, callback):
        self._csr_callbacks.append(callback)

    def on_reset(self, callback):
        self._reset_callbacks.append(callback)

    def attach_model(self, model):
        """Feed every framed packet to an EngineModel in acceptance order, and
        clear the model on reset."""

        def feed(packet):
            if packet.lone:
                packet.outcome = model.lone_tail(packet.group)
            else:
                packet.outcome = model.update(**packet.model_args())

        self.on_packet(feed)
        self.on_reset(model.reset)

    # Waiting

    async def edge(self):
        self._edge_event.clear()
        await self._edge_event.wait()

    async def cycles(self, count):
        for _ in range(count):
            await self.edge()

    async def wait_quiet(self, cycles=100, limit=200000):
        """Wait until m_axis has offered nothing for the given cycles, the
        update driver and the register port are idle, and every launch owed
        to a commit, gap or configuration write has had time to quote."""
        start = self.cycle
        while True:
            await self.edge()
            if self._busy():
                self._last_activity = self.cycle
            if self.cycle - self._last_activity >= cycles:
                return
            assert self.cycle - start < limit, f"no quiet period within {limit} cycles"

    def _busy(self):
        if self._beats or self._beat_offered is not None or self._raw_active or self._raw:
            return True
        if self.axil is not None and not self.axil.idle():
            return True
        if self.cycle < self._busy_until:
            return True
        for group, (_, give_up) in list(self._owed.items()):
            if self.cycle <= give_up:
                return True
            # The launch is promised, but the quote checks give the verdict
            self.log.warning("group %d: no launch seen for an event in cycle %d",
                             group, self._owed[group][0])
            del self._owed[group]
        return False

    def _owe_launch(self, group, event_cycle):
        """An event in this cycle must be followed by a launch of the group.
        The give-up time covers a group of weight 1 among groups of weight 8
        and one calendar rebuild."""
        if group >= self.groups:
            return
        # A grant already made whose snapshot comes after the event reflects it
        granted = self._last_grant.get(group)
        if granted is not None and granted <= event_cycle < granted + 6:
            return
        total = 8 * self.groups
        give_up = event_cycle + 6 * (total + 2) + 3 * total + 3 + self.LAUNCH_TO_QUOTE
        self._owed[group] = (event_cycle, give_up)

    def _note_launch(self, cycle, group):
        self._busy_until = max(self._busy_until, cycle + self.LAUNCH_TO_QUOTE)
        self._last_grant[group] = cycle
        owed = self._owed.get(group)
        # The snapshot in G + 6 reflects every event before it
        if owed is not None and cycle + 6 > owed[0]:
            del self._owed[group]

    async def wait_for(self, predicate, limit=100000, what="condition"):
        start = self.cycle
        while not predicate():
            await self.edge()
            assert self.cycle - start < limit, f"{what} not reached within {limit} cycles"

    def check(self):
        """Fail on any port rule broken so far."""
        shown = "\n".join(self.violations[:20])
        assert not self.violations, f"{len(self.violations)} port rule violations:\n{shown}"

    def held_beat(self):
        """The quote offered on m_axis and not yet accepted, if any."""
        if self._last_offer is None:
            return None
        return beats.decode_quote(self._last_offer)

    def quotes_of(self, group):
        return [quote for quote in self.quotes if quote.group == group]

    # Clock loop

    # Inputs are driven just after the rising edge and handshakes sampled at
    # the falling edge, so no result depends on the order in which the
    # simulator runs edge callbacks.
    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self._retire()
            self._drive()
            await FallingEdge(dut.clk)
            self._capture()
            self._edge_event.set()

    def _capture(self):
        dut = self.dut
        sample = self._sample
        sample["rst"] = self._rst_drive
        sample["s_valid"] = _int(dut.s_axis_tvalid)
        sample["s_ready"] = _int(dut.s_axis_tready, 1)
        sample["m_valid"] = _int(dut.m_axis_tvalid)
        sample["m_ready"] = self._ready_drive
        sample["m_data"] = _int(dut.m_axis_tdata)
        sample["m_last"] = _int(dut.m_axis_tlast)
        sample["m_known"] = _known(dut.m_axis_tdata)
        sample["launch_valid"] = _int(dut.launch_trace_valid)
        sample["launch_group"] = _int(dut.launch_trace_group)
        for name in ("awvalid", "awready", "awaddr", "wvalid", "wready", "bvalid", "bready",
                     "bresp", "arvalid", "arready", "rvalid", "rready", "rdata", "rresp"):
            sample[name] = _int(getattr(dut, "s_axil_" + name))

        if sample["rst"]:
            for name, handle in (
                ("m_axis_tvalid", dut.m_axis_tvalid),
                ("s_axis_tready", dut.s_axis_tready),
                ("s_axil_awready", dut.s_axil_awready),
                ("s_axil_wready", dut.s_axil_wready),
                ("s_axil_arready", dut.s_axil_arready),
                ("s_axil_bvalid", dut.s_axil_bvalid),
                ("s_axil_rvalid", dut.s_axil_rvalid),
            ):
                if _int(handle, 1) != 0:
                    self._violation(f"{name} not low in reset")
        elif not sample["s_ready"]:
            self._violation("s_axis_tready low outside reset")

        register_port = ("awvalid", "wvalid", "arvalid", "bvalid", "rvalid")
        if sample["m_valid"] or sample["s_valid"] or self._raw_active:
            self._last_activity = self.cycle
        elif not sample["rst"] and any(sample[name] for name in register_port):
            self._last_activity = self.cycle

    def _violation(self, text):
        message = f"cycle {self.cycle + 1}: {text}"
        if len(self.violations) < 1000:
            self.violations.append(message)
        if len(self.violations) <= 10:
            self.log.error(message)

    def _retire(self):
        """Account for the transfers of the edge just passed."""
        sample = self._sample
        if not sample:
            return
        cycle = self.cycle
        in_reset = sample["rst"]

        # Update stream
        beat = self._beat_offered
        if beat is not None and sample["s_valid"] and sample["s_ready"] and not in_reset:
            beat.cycle = cycle
            self._beat_offered = None
            if self._beats and self._beats[0] is beat:
                self._beats.popleft()
            beat.done.set()
            self._frame(beat)

        # Quote stream, with the hold rule checked on stalled beats
        if not in_reset and sample["m_valid"]:
            if not sample["m_known"]:
                self._violation("m_axis_tdata unknown while valid")
            offer = sample["m_data"]
            if self._last_offer is not None and self._last_offer != offer:
                self._violation("m_axis beat changed before it was accepted")
            if sample["m_ready"]:
                self._last_offer = None
                self._accept_quote(offer, sample["m_last"], cycle)
            else:
                self._last_offer = offer
        elif self._last_offer is not None and not in_reset:
            self._violation("m_axis_tvalid dropped before the beat was accepted")
            self._last_offer = None
        if in_reset:
            self._last_offer = None

        # Configuration writes owe a launch once their B response says OKAY
        if not in_reset:
            if sample["awvalid"] and sample["awready"] and sample["wvalid"] and sample["wready"]:
                self._write_accepted = (cycle, sample["awaddr"])
            if sample["bvalid"] and sample["bready"] and self._write_accepted is not None:
                accepted, addr = self._write_accepted
                self._write_accepted = None
                offset = (addr & 0xFFC) - beats.GROUP_BASE
                if sample["bresp"] == beats.RESP_OKAY and offset >= 0 and \
                        offset % beats.GROUP_STRIDE in (beats.CFG, beats.BID_MASK, beats.ASK_MASK):
                    self._owe_launch(offset // beats.GROUP_STRIDE, accepted + 1)

        # Launch trace
        if not in_reset and sample["launch_valid"]:
            record = (cycle, sample["launch_group"])
            self._note_launch(*record)
            self.launches.append(record)
            for callback in self._launch_callbacks:
                callback(*record)

        # Cycle-exact register access
        access = self._raw_active
        if access is not None and not in_reset:
            if not access.aw_done and sample["awvalid"] and sample["awready"]:
                access.aw_done = True
                access.cycles["aw"] = cycle
            if not access.w_done and sample["wvalid"] and sample["wready"]:
                access.w_done = True
                access.cycles["w"] = cycle
            if not access.ar_done and sample["arvalid"] and sample["arready"]:
                access.ar_done = True
                access.cycles["ar"] = cycle
            if access.write is not None and access.bresp is None and sample["bvalid"] and sample["bready"]:
                access.bresp = sample["bresp"]
                access.cycles["b"] = cycle
            if access.read is not None and access.rresp is None and sample["rvalid"] and sample["rready"]:
                access.rdata = sample["rdata"]
                access.rresp = sample["rresp"]
                access.cycles["r"] = cycle
            write_over = access.write is None or access.bresp is not None
            read_over = access.read is None or access.rresp is not None
            if write_over and read_over:
                # The master's own sinks took the responses too
                self.axil.write_if.b_channel.clear()
                self.axil.read_if.r_channel.clear()
                self._raw_active = None
                access.done.set()

    def _accept_quote(self, word, tlast, cycle):
        quote = beats.decode_quote(word, cycle)
        if tlast != 1:
            self._violation("m_axis_tlast low on a quote beat")
        if quote.reserved:
            self._violation(f"reserved quote bits set: {word:#034x}")
        if quote.instance != self.instance_id:
            self._violation(f"instance {quote.instance} on a quote")
        if quote.group >= self.groups or quote.instr >= beats.INSTRUMENTS:
            self._violation(f"quote for group {quote.group} instrument {quote.instr}")
        if quote.delete:
            if quote.price or quote.qty or quote.gen or quote.legs:
                self._violation(f"delete with non-zero fields: {word:#034x}")
        elif quote.qty == 0 or quote.gen not in (1, 2) or quote.legs not in (2, 3):
            self._violation(f"malformed quote: {word:#034x}")
        self.quotes.append(quote)
        for callback in self._quote_callbacks:
            callback(quote)

    def _frame(self, beat):
        """Framing rules of the update stream, applied to accepted beats."""
        if beat.tlast == 0:
            self.head_cycles.append(beat.cycle)
            if self._open_head is not None:
                old = self._open_head
                self._emit(self._packet_from_head(old, malformed=True))
            self._open_head = beat
            return

        if self._open_head is None:
            packet = Packet(
                group=beat.tdest,
                malformed=True,
                lone=True,
                unrouted=beat.tdest >= self.groups,
                tail_cycle=beat.cycle,
            )
            self._emit(packet)
            return

        head_beat = self._open_head
        self._open_head = None
        packet = self._packet_from_head(head_beat)
        packet.tail_cycle = beat.cycle
        fields = beats.decode_tail(beat.tdata)
        packet.seq = fields["seq"]
        packet.start = fields["start"]
        packet.end = fields["end"]
        packet.error = fields["error"]
        if beat.tdest != head_beat.tdest:
            packet.malformed = True
        self._emit(packet)

    def _packet_from_head(self, head_beat, malformed=False):
        fields = beats.decode_head(head_beat.tdata)
        return Packet(
            group=head_beat.tdest,
            instr=fields["instr"],
            side=fields["side"],
            price=fields["price"],
            qty=fields["qty"],
            snapshot=fields["snapshot"],
            malformed=malformed or fields["instr"] >= beats.INSTRUMENTS,
            unrouted=head_beat.tdest >= self.groups,
            head_cycle=head_beat.cycle,
        )

    def _emit(self, packet):
        self.packets.append(packet)
        for callback in self._packet_callbacks:
            callback(packet)

        # Without a model every well-formed packet may be an event
        if packet.outcome in ("commit", "gap"):
            event = True
        else:
            event = packet.outcome is None and not (packet.malformed or packet.error or packet.lone)
        if event and packet.tail_cycle >= 0:
            self._owe_launch(packet.group, packet.tail_cycle + 1)

    def _drive(self):
        dut = self.dut

        # Reset
        if self._rst_cycles > 0:
            self._rst_cycles -= 1
            self._rst_drive = 1
            if self._reset_pending:
                self._reset_pending = False
                self._enter_reset()
        else:
            if self._rst_drive:
                self._reset_end = self.cycle
            self._rst_drive = 0
        dut.rst.value = self._rst_drive

        # Update stream
        if self._rst_drive and not (self.offer_in_reset and self._beats):
            dut.s_axis_tvalid.value = 0
            self._beat_offered = None
        elif self._beat_offered is None and self._beats:
            beat = self._beats[0]
            if beat.at > self.cycle + 1:
                dut.s_axis_tvalid.value = 0
            elif beat.idle_before > 0:
                beat.idle_before -= 1
                dut.s_axis_tvalid.value = 0
            else:
                self._beat_offered = beat
                dut.s_axis_tdata.value = beat.tdata
                dut.s_axis_tlast.value = beat.tlast
                dut.s_axis_tdest.value = beat.tdest
                dut.s_axis_tvalid.value = 1
        elif self._beat_offered is None:
            dut.s_axis_tvalid.value = 0

        # Quote stream readiness
        if self._ready_fn is not None:
            ready = int(bool(self._ready_fn(self.cycle)))
        elif self._ready_prob >= 1.0:
            ready = 1
        else:
            ready = int(self.rng.random() < self._ready_prob)
        self._ready_drive = ready
        dut.m_axis_tready.value = ready

        # Cycle-exact register access
        if self._raw_active is None and self._raw and not self._rst_drive and self._raw[0].at <= self.cycle + 1:
            self._raw_active = self._raw.popleft()
        access = self._raw_active
        if access is not None and not self._rst_drive:
            if access.write is not None:
                dut.s_axil_awaddr.value = access.write[0]
                dut.s_axil_wdata.value = access.write[1] & beats.MASK32
                dut.s_axil_wstrb.value = access.wstrb
            write_now = access.write_at <= self.cycle + 1
            dut.s_axil_awvalid.value = int(not access.aw_done and write_now)
            dut.s_axil_wvalid.value = int(not access.w_done and write_now)
            if access.read is not None:
                dut.s_axil_araddr.value = access.read
            dut.s_axil_arvalid.value = int(not access.ar_done and access.read_at <= self.cycle + 1)
        elif access is not None:
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            dut.s_axil_arvalid.value = 0
