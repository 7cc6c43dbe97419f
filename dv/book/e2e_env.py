# The builder driving the engine through m_axis_tob, with the engine's model and scoreboard

import logging

from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from book import beats
from book.env import BookEnv, _int
from model import pricing
from model.engine import CFG_RESET, LIVE, EngineModel, implied_for
from tb.beats import EXPECTED, STATE, decode_quote
from tb.beats import group_reg as engine_group_reg
from tb.scoreboard import Scoreboard as QuoteScoreboard

# Cycles with no quote offered, after the builder is quiet, by which the
# engine has launched every group with an event and sent its quotes
ENGINE_QUIET_CYCLES = 400


class _Sink:
    value = 0


class BuilderView:
    """The wrapper as the builder's environment sees it. rst is the builder's
    reset, and m_axis_tob_tready belongs to the engine, so the environment's
    drive of it goes nowhere."""

    def __init__(self, dut):
        self._dut = dut
        self.rst = dut.rst_book
        self.m_axis_tob_tready = _Sink()

    def __getattr__(self, name):
        return getattr(self._dut, name)

    def __dir__(self):
        return sorted(set(dir(self._dut)) | {"rst", "m_axis_tob_tready"})


class BookEngineEnv(BookEnv):
    """BookEnv on the builder of adm_book_engine_tb, plus the engine: its
    reset, its quote port and registers, and its model fed with every update
    that crossed the link after the builder's scoreboard accepted it."""

    def __init__(self, dut, seed=0, instance=5, quote_ready=0.9):
        super().__init__(BuilderView(dut), seed)
        self.wrapper = dut
        self.instance = instance
        self.quote_ready = quote_ready
        self.engine_resets = [(0, 8)]
        self.engine_model = None
        self.quotes_checked = None
        self.engine_axil = None
        self.quotes = []
        self.link_updates = 0
        self.link_lone_tails = 0
        self._engine_rst_drive = 1
        self._quote_ready_drive = 1
        self._link_head = None
        self._last_quote_edge = 0
        self._tob_ready = self._engine_ready
        self.on_update(self._to_engine)

    # Engine reset and readiness

    def _engine_in_reset(self, edge):
        return any(start <= edge < end for start, end in self.engine_resets)

    def _engine_ready(self, edge):
        return not self._engine_in_reset(edge)

    def set_tob_ready(self, setting):
        # m_axis_tob_tready is the engine's s_axis_tready, high whenever it is out of reset
        self._tob_ready = self._engine_ready

    def reset_engine(self, cycles=8, delay=2):
        """Hold rst_engine high for cycles edges from delay edges on. Returns
        the first edge after it."""
        start = self.edge + delay
        self.engine_resets.append((start, start + cycles))
        return start + cycles

    async def start(self, reset_cycles=8, wait_sweep=True):
        dut = self.wrapper
        dut.rst_engine.value = 1
        dut.instance_id.value = self.instance
        dut.m_axis_tready.value = 1
        for name in ("awvalid", "awaddr", "awprot", "wvalid", "wdata", "bready", "arvalid", "araddr",
                     "arprot", "rready"):
            getattr(dut, "engine_s_axil_" + name).value = 0
        dut.engine_s_axil_wstrb.value = 0xF
        logging.getLogger(f"cocotb.{dut._name}.engine_s_axil").setLevel(logging.WARNING)
        self.engine_axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "engine_s_axil"), dut.clk, dut.rst_engine)

        # The master parks its lines at X until its first access
        for name in ("awaddr", "awprot", "wdata", "araddr", "arprot"):
            getattr(dut, "engine_s_axil_" + name).value = 0
        await super().start(reset_cycles=reset_cycles, wait_sweep=wait_sweep)
        if self.engine_model is None:
            self._make_engine_model()

    def _make_engine_model(self):
        self.engine_model = EngineModel(self.groups)
        self.quotes_checked = QuoteScoreboard(self.engine_model, self.groups, self.instance, self.log)

    def _engine_reset_begins(self, edge):
        self.log.info("engine reset from edge %d", edge)
        if self.engine_model is not None:
            self.engine_model.reset()
            self.quotes_checked.reset()

    # Clock loop additions

    def _drive(self):
        super()._drive()
        next_edge = self.edge + 1
        reset = self._engine_in_reset(next_edge)
        if reset and not self._engine_rst_drive:
            self._engine_reset_begins(next_edge)
        self._engine_rst_drive = int(reset)
        self.wrapper.rst_engine.value = int(reset)
        ready = 1 if self.quote_ready >= 1.0 else int(self.rng.random() < self.quote_ready)
        self._quote_ready_drive = ready
        self.wrapper.m_axis_tready.value = ready

    def _capture(self):
        sample = super()._capture()
        dut = self.wrapper
        sample["engine_rst"] = self._engine_rst_drive
        sample["link_ready"] = _int(dut.m_axis_tob_tready, 1)
        sample["quote_valid"] = _int(dut.m_axis_tvalid, 1)
        sample["quote_ready"] = self._quote_ready_drive
        sample["quote_data"] = _int(dut.m_axis_tdata)
        sample["quote_last"] = _int(dut.m_axis_tlast)
        return sample

    def _process(self, sample):
        self._engine_monitor(self.edge, sample)
        super()._process(sample)
        if sample["tob_valid"] and sample["tob_ready"] and not sample["tob_last"] and not sample["rst"]:
            self._link_head = self.edge

    def _engine_monitor(self, edge, sample):
        if sample["link_ready"] != int(not sample["engine_rst"]):
            self._violation(edge, f"engine s_axis_tready {sample['link_ready']} with rst_engine "
                                  f"{sample['engine_rst']}")
        if sample["engine_rst"]:
            if sample["quote_valid"]:
                self._violation(edge, "engine m_axis_tvalid high in reset")
            return
        if sample["quote_valid"]:
            self._last_quote_edge = edge
        if not (sample["quote_valid"] and sample["quote_ready"]) or self.quotes_checked is None:
            return
        quote = decode_quote(sample["quote_data"], edge)
        self.quotes.append(quote)
        if not sample["quote_last"]:
            self._violation(edge, "engine m_axis_tlast low on a quote")
        if quote.reserved:
            self._violation(edge, f"engine quote with reserved bits set: {sample['quote_data']:#034x}")
        try:
            self.quotes_checked.on_quote(quote)
        except AssertionError as error:
            self._violation(edge, f"engine quote: {error}")

    def _to_engine(self, update, kind):
        """An update the builder's scoreboard accepted, as the engine took it.
        A head taken before an engine reset leaves its tail alone after it."""
        if self.engine_model is None:
            self._make_engine_model()
        head = self._link_head if self._link_head is not None else update.edge - 1
        if any(head < start <= update.edge for start, _ in self.engine_resets):
            self.engine_model.lone_tail(update.group)
            self.link_lone_tails += 1
            return
        instr, side = beats.split_entry(update.entry)
        self.engine_model.update(update.group, instr, side, update.price, update.qty, update.seq,
                                 snapshot=update.snapshot, start=update.start, end=update.end)
        self.link_updates += 1

    # Waiting and checks

    async def engine_read(self, addr):
        response = await self.engine_axil.read(addr, 4)
        assert int(response.resp) == 0, f"engine read of {addr:#05x}: resp {int(response.resp)}"
        return int.from_bytes(response.data, "little")

    async def quiesce_both(self, max_cycles=60000):
        await self.quiesce(max_cycles)
        await self.wait_for(lambda: self.edge - self._last_quote_edge >= ENGINE_QUIET_CYCLES
                            and self.edge - self._last_feed_edge >= ENGINE_QUIET_CYCLES,
                            max_cycles, "engine quiet")

    def builder_book(self, group):
        """The builder model's tops of a group, as the engine's book holds them."""
        return [tuple(self.model.top(group, entry)) for entry in range(beats.ENTRIES)]

    async def check_engine(self):
        """After quiesce_both: every quote the engine last sent equals the
        engine model's final implied, the engine's book and state follow the
        builder's model, and the engine's STATE and EXPECTED registers agree."""
        self.quotes_checked.check_final()
        faults = []
        enabled = self.model.read_reg(beats.PUBLISH_ENABLE)[0]
        for group in range(self.groups):
            state = self.engine_model.state(group)
            if (enabled >> group) & 1:
                if self.model.state(group) == beats.LIVE:
                    if state != LIVE:
                        faults.append(f"group {group}: LIVE in the builder, engine state {state}")
                    book = self.builder_book(group)
                    if self.engine_model.book(group) != book:
                        differ = [entry for entry in range(beats.ENTRIES)
                                  if self.engine_model.book(group)[entry] != book[entry]]
                        faults.append(f"group {group}: the engine's book differs from the builder's tops at "
                                      f"entries {differ}")
                    want = implied_for(book, LIVE, CFG_RESET)
                    got = self.quotes_checked.last_sent[group]
                    if got != want:
                        differ = [entry for entry in range(pricing.ENTRIES) if got[entry] != want[entry]]
                        faults.append(f"group {group}: the engine's last quotes differ from the implieds of "
                                      f"the builder's tops at entries {differ}")
                elif self.model.state(group) == beats.STALE and state == LIVE:
                    faults.append(f"group {group}: STALE in the builder, LIVE in the engine")
            got_state = await self.engine_read(engine_group_reg(group, STATE))
            got_expected = await self.engine_read(engine_group_reg(group, EXPECTED))
            if got_state != state or got_expected != self.engine_model.expected(group):
                faults.append(f"group {group}: engine STATE {got_state} EXPECTED {got_expected:#x}, its model "
                              f"{state} and {self.engine_model.expected(group):#x}")
        assert not faults, "engine out of step with the builder:\n" + "\n".join(faults)
        return sum(1 for quote in self.quotes if not quote.delete)
