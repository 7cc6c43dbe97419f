# Random traffic on fixed seeds, checked beat by beat and at quiescence

from collections import Counter

import cocotb

from risk import beats
from risk.beats import CANCEL, NEW, REPLACE
from risk.env import cycles, open_env

RUN_CYCLES = 20000
GROUPS = [0, 1, 2]
INSTRUMENTS = [1, 2, beats.spread(1, 2), beats.spread(0, 1), beats.spread(2, 4), 4]
HOT_SLOTS = 10


class Strategy:
    """Random orders biased to a few slots and legs, with the strategy's own
    view of its slots taken from what leaves the gate."""

    def __init__(self, env, rate):
        self.env = env
        self.rng = env.rng
        self.rate = rate
        self.slots = {}
        self.running = True
        self.sent = []
        env.on_edge(self.tick)
        env.on_output("order", self.passed)
        env.on_output("exec", self.report)

    def passed(self, edge, word):
        order = beats.decode_order(word)
        if order.op == NEW:
            self.slots[order.slot] = (order.group, order.instr, order.side)

    def report(self, edge, word):
        fields = beats.decode_report(word)
        if fields.flags & 1:
            self.slots.pop(fields.slot, None)

    def tick(self, edge):
        rng = self.rng
        if not self.running or self.env.pending_orders() > 1 or rng.random() > self.rate:
            return
        slot = rng.randrange(HOT_SLOTS) if rng.random() < 0.8 else rng.randrange(128)
        group = rng.choice(GROUPS) if rng.random() < 0.95 else rng.randrange(self.env.groups)
        instr, side = rng.choice(INSTRUMENTS), rng.randint(0, 1)
        price = rng.randint(970, 1030)
        qty = rng.choice([rng.randint(1, 30), rng.randint(1, 130)])
        roll = rng.random()
        known = slot in self.slots
        if roll < 0.1:
            # Format errors
            op = rng.choice([NEW, REPLACE, 0, 4, 5, 6, 7])
            if rng.random() < 0.4:
                instr = rng.randint(beats.INSTR_MAX + 1, 31)
            elif rng.random() < 0.5:
                qty = 0
        elif known:
            op = rng.choices([REPLACE, CANCEL, NEW], [6, 3, 1])[0]
            if op == REPLACE and rng.random() < 0.85:
                group, instr, side = self.slots[slot]
        else:
            op = rng.choices([NEW, REPLACE, CANCEL], [7, 1, 1])[0]
        reserved = rng.getrandbits(17) if rng.random() < 0.1 else 0
        self.sent.append(self.env.send_order(op, slot, group, instr, side, price, qty, reserved=reserved,
                                             gap=rng.choice([0, 0, 0, 1, 3])))


async def reference_feed(env, rng, strategy):
    """Snapshots and updates for the traded groups, with the odd gap, error
    and broken packet."""
    for group in GROUPS:
        env.send_snapshot(group, [(instr, side, 1000 + rng.randint(-5, 5), rng.randint(1, 9))
                                  for instr in INSTRUMENTS[:3] for side in (0, 1)])
    while strategy.running:
        await env.wait_cycles(rng.randint(20, 120))
        group = rng.choice(GROUPS)
        roll = rng.random()
        instr, side = rng.choice(INSTRUMENTS), rng.randint(0, 1)
        price, qty = 1000 + rng.randint(-20, 20), rng.choice([0, rng.randint(1, 9)])
        if roll < 0.8:
            env.send_quote(group, instr, side, price, qty)
        elif roll < 0.87:
            env.ref_seq[group] = env.ref_seq.get(group, 0) + rng.randint(2, 5)
            env.send_quote(group, instr, side, price, qty)
        elif roll < 0.92:
            env.send_ref(group, instr, side, price, qty, env.next_seq(group), error=True)
        elif roll < 0.95:
            env.send_ref_beat(beats.ref_tail(env.next_seq(group)), 1, group)
        else:
            env.send_snapshot(group, [(instr, side, price, 5), (INSTRUMENTS[0], 1 - side, price + 1, 3)])


async def software(env, rng, strategy):
    """Register writes, adjustments, kill changes and backpressure."""
    while strategy.running:
        await env.wait_cycles(rng.randint(100, 400))
        roll = rng.random()
        group = rng.choice(GROUPS)
        if roll < 0.25:
            await env.set_control(False, kill_on_error=rng.random() < 0.5)
        elif roll < 0.45:
            offset, value = rng.choice([
                (beats.G_LONG, rng.randint(50, 600)),
                (beats.G_SHORT, rng.randint(50, 600)),
                (beats.G_MAX_QTY, rng.randint(20, 140)),
                (beats.G_BAND, rng.randint(0, 30)),
                (beats.G_MASK, beats.MASK_ALL ^ (1 << rng.choice(INSTRUMENTS)) if rng.random() < 0.5
                 else beats.MASK_ALL),
                (beats.G_THROTTLE, beats.throttle(rng.randint(0, 6), rng.choice([0, 0, 5, 30]))),
                (beats.G_CTRL, rng.choice([0, 0, 0, 1, 2])),
            ])
            await env.write_reg(beats.group_reg(group, offset), value)
        elif roll < 0.6:
            await env.adjust(group, rng.randrange(beats.EXPIRATIONS), rng.randint(-300, 300))
        elif roll < 0.68:
            env.set_kill_in(1)
            await env.wait_cycles(rng.randint(1, 40))
            env.set_kill_in(0)
        elif roll < 0.76:
            await env.write_reg(beats.STATUS, rng.randint(0, 7))
            await env.write_reg(beats.IRQ_ENABLE, rng.randint(0, 7))
        elif roll < 0.85:
            for port in ("order", "reject", "exec"):
                env.set_ready(port, rng.choice([1.0, 1.0, 0.7, 0.3, 0.0]))
        elif roll < 0.9:
            await env.read_reg(rng.choice([beats.STATUS, beats.REPORTS, beats.POS_LO,
                                           beats.group_reg(group, beats.G_PASSED)]))
        else:
            # Read-only and unmapped addresses
            addr = rng.choice([beats.ID, beats.REPORTS, beats.POS_LO, 0x050, beats.rejects(18),
                               beats.group_reg(group, beats.G_PASSED), beats.group_reg(group, 0x2C)])
            await env.write_reg(addr, rng.getrandbits(32), resp=None)


async def run(dut, seed, saturate=False):
    env = await open_env(dut, seed=seed, long=400, short=400, max_qty=100, band=15)
    rng = env.rng
    await env.configure_group(1, long=300, short=300, max_qty=100, band=15, burst=4, period=20)
    await env.configure_group(2, long=500, short=500, max_qty=100, band=10, ref_required=1)
    emulator = env.emulator
    emulator.delay = (1, 40)
    emulator.done_share = 0.3
    emulator.policies = {"fill": 5, "out": 1, "rest": 1}
    emulator.error_rate = 0.03
    emulator.gap = 2

    strategy = Strategy(env, rate=0.6)
    feed = cocotb.start_soon(reference_feed(env, rng, strategy))
    control = cocotb.start_soon(software(env, rng, strategy))
    if saturate:
        # 256 of the largest negative amounts reach the position minimum,
        # and sells of expiration 1 then saturate on their fills
        for _ in range(260):
            await env.adjust(0, 1, -(1 << 31))
        for slot in (HOT_SLOTS + 1, HOT_SLOTS + 2):
            env.send_report(beats.FILL, slot, 0, 1, beats.SELL, rng.randint(1, 50))
            env.send_report(beats.FILL, slot, 0, beats.spread(0, 1), beats.BUY, rng.randint(1, 50))
    await env.wait_cycles(RUN_CYCLES)
    strategy.running = False
    await feed
    await control
    for port in ("order", "reject", "exec"):
        env.set_ready(port, 1.0)
    await env.quiesce(max_cycles=20000)
    await env.check_state()
    env.finish()

    # Cases the run must reach
    reasons = Counter(beats.REASONS[handle.reason] for handle in env.accepted
                      if handle.port == "order" and handle.result == "reject")
    flags = Counter()
    for handle in env.accepted:
        if handle.port == "exec":
            for bit, name in enumerate(("release", "unexpected", "overfill", "saturated", "malformed")):
                if handle.flags >> bit & 1:
                    flags[name] += 1
    env.log.info("rejects by reason %s", dict(reasons))
    env.log.info("report flags %s, injected %s", dict(flags), dict(emulator.injected))
    for name in ("SLOT_BUSY", "NOT_OPEN", "MISMATCH", "PENDING", "KILL", "MAX_QTY", "POSITION"):
        assert reasons[name], f"no {name} reject in the run"
    for name in ("release", "unexpected", "overfill"):
        assert flags[name], f"no report with the {name} flag in the run"
    if saturate:
        assert flags["saturated"], "no report saturated a position"


@cocotb.test(timeout_time=cycles(3 * RUN_CYCLES), timeout_unit="ns")
async def test_random_seed_101(dut):
    await run(dut, 101)


@cocotb.test(timeout_time=cycles(3 * RUN_CYCLES), timeout_unit="ns")
async def test_random_seed_202(dut):
    await run(dut, 202)


@cocotb.test(timeout_time=cycles(3 * RUN_CYCLES), timeout_unit="ns")
async def test_random_seed_303(dut):
    await run(dut, 303)


@cocotb.test(timeout_time=cycles(3 * RUN_CYCLES), timeout_unit="ns")
async def test_random_saturation_seed_404(dut):
    """Adjustments of the largest amounts drive positions into saturation."""
    await run(dut, 404, saturate=True)
