"""Random traffic on adm_top against the reference model."""

import random
import time

import cocotb

from model import pricing
from model.engine import LIVE, SEQ_MASK
from model.pricing import BID, PRICE_MAX, PRICE_MIN
from tb import beats
from test_pricing import Bench

CYCLES = 20000


class Traffic:
    """Random updates for every group around a drifting fair value."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        groups = bench.groups
        self.fair = []
        for group in range(groups):
            # The last two groups trade at the ends of the price range
            if group == groups - 1:
                base, step = PRICE_MAX - 2, -rng.randint(0, 2)
            elif group == groups - 2:
                base, step = PRICE_MIN + 2, rng.randint(0, 2)
            else:
                base, step = rng.randint(-20000, 20000), rng.randint(-12, 12)
            self.fair.append([base + step * k for k in range(6)])
        hot = rng.sample(range(groups), 4)
        self.weights = [6 if g in hot else 1 for g in range(groups)]

    def fair_price(self, group, instr):
        fair = self.fair[group]
        if instr < pricing.OUTRIGHTS:
            return fair[instr]
        i, j = pricing.expirations_of(instr)
        return fair[i] - fair[j]

    def quote(self, group, instr, side):
        rng = self.rng
        fair = self.fair_price(group, instr)
        offset = rng.randint(0, 4)
        if rng.random() < 0.1:
            offset = -rng.randint(0, 3)
        price = fair - offset if side == BID else fair + offset
        price = max(PRICE_MIN, min(PRICE_MAX, price))
        qty = 0 if rng.random() < 0.15 else rng.randint(1, 60)
        return price, qty

    def random_entry(self, group):
        count = self.bench.model.cfg(group)['count']
        rng = self.rng
        if rng.random() < 0.85:
            instr = rng.choice([x for x in range(pricing.INSTRUMENTS)
                                if pricing.in_count(x, count)])
        else:
            instr = rng.randrange(pricing.INSTRUMENTS)
        return instr, rng.randrange(2)

    def drift(self, group):
        k = self.rng.randrange(6)
        self.fair[group][k] += self.rng.choice((-1, 1))

    def tail_delay(self):
        r = self.rng.random()
        if r < 0.8:
            return 0
        if r < 0.95:
            return self.rng.randint(1, 5)
        return self.rng.randint(8, 30)

    def snapshot_items(self, group):
        rng = self.rng
        entries = rng.sample(range(pricing.ENTRIES), rng.randint(1, 30))
        items = []
        for entry in entries:
            instr, side = pricing.instr_of(entry), pricing.side_of(entry)
            price, qty = self.quote(group, instr, side)
            items.append(((instr, side), (price, max(qty, 1))))
        return items


async def random_config(bench, rng, group, at_start):
    count = rng.choice((2, 3, 4, 5, 6, 6, 6))
    genlim = rng.choice((0, 1, 2, 2, 2, 2))
    weight = rng.randint(1, 8)
    if at_start or rng.random() < 0.7:
        await bench.write_cfg(group, count=count, genlim=genlim, weight=weight)
    else:
        bit = 1 << rng.randrange(pricing.INSTRUMENTS)
        cfg = bench.model.cfg(group)
        if rng.random() < 0.5:
            await bench.write_masks(group, bid_mask=cfg['bid_mask'] ^ bit)
        else:
            await bench.write_masks(group, ask_mask=cfg['ask_mask'] ^ bit)


async def check_registers(bench):
    """Group state and drop counters against the model."""
    model = bench.model
    env = bench.env
    problems = []
    for group in range(bench.groups):
        reads = {
            'STATE': (beats.STATE, model.state(group)),
            'EXPECTED': (beats.EXPECTED, model.expected(group)),
            'LAST': (beats.LAST, model.last(group)),
        }
        for cause, name in beats.CAUSE_REGS.items():
            reads[name] = (beats.GROUP_REGS[name][0],
                           model.counter(group, cause))
        for name, (offset, expected) in reads.items():
            value, resp = await env.csr_read(beats.group_reg(group, offset))
            if resp != beats.RESP_OKAY or value != expected:
                problems.append('group %d %s: read %s (resp %s), model %d'
                                % (group, name, value, resp, expected))
    assert not problems, '%d register mismatches:\n  %s' % (
        len(problems), '\n  '.join(problems[:20]))


async def run_random(dut, seed, cycles=CYCLES, heavy=False):
    wall = time.time()
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start(seed=seed)
    env = bench.env
    model = bench.model
    traffic = Traffic(bench, rng)
    groups = bench.groups
    for group in range(groups):
        bench.seq[group] = rng.randrange(1 << 32)

    # Configuration and a first snapshot for every group
    for group in range(groups):
        await random_config(bench, rng, group, at_start=True)
        if rng.random() < 0.25:
            bit = 1 << rng.randrange(pricing.INSTRUMENTS)
            await bench.write_masks(group, bid_mask=pricing.FULL_MASK & ~bit)
    for group in range(groups):
        await bench.snapshot(group, traffic.snapshot_items(group))

    start = env.cycle
    checkpoints = [start + cycles // 3, start + 2 * cycles // 3]
    next_ready = start
    burst_until = start
    if heavy:
        idles = (0, 0, 0, 1, 2)
        readiness = (1.0, 0.5, 0.2, 0.1)
        config_rate = 0.04
    else:
        idles = (0, 0, 1, 2, 4, 8, 16)
        readiness = (1.0, 1.0, 0.8, 0.5, 0.2)
        config_rate = 0.015
    stats = {'updates': 0, 'gaps': 0, 'duplicates': 0, 'errors': 0,
             'snapshots': 0, 'malformed': 0, 'configs': 0}

    while env.cycle < start + cycles:
        bench.raise_errors()

        # Quote port readiness in phases
        if env.cycle >= next_ready:
            env.set_ready(rng.choice(readiness))
            next_ready = env.cycle + rng.randint(300, 1500)

        # Bursts of back-to-back updates
        if env.cycle >= burst_until and rng.random() < 0.002:
            burst_until = env.cycle + rng.randint(200, 800)

        # Quiet points check the final state and close config windows
        if checkpoints and env.cycle >= checkpoints[0]:
            checkpoints.pop(0)
            env.set_ready(1.0)
            await bench.settle(300)

        group = rng.choices(range(groups), weights=traffic.weights)[0]
        r = rng.random()
        delay = traffic.tail_delay()

        if model.state(group) != LIVE and rng.random() < 0.3:
            items = traffic.snapshot_items(group)
            await bench.snapshot(group, items, end=rng.random() < 0.9)
            stats['snapshots'] += 1
        elif r < 0.72:
            instr, side = traffic.random_entry(group)
            price, qty = traffic.quote(group, instr, side)
            await bench.update(group, instr, side, price, qty,
                               tail_delay=delay)
            stats['updates'] += 1
        elif r < 0.76:
            instr, side = traffic.random_entry(group)
            price, qty = traffic.quote(group, instr, side)
            await bench.update(group, instr, side, price, qty,
                               skip=rng.randint(1, 3), tail_delay=delay)
            stats['gaps'] += 1
        elif r < 0.81:
            instr, side = traffic.random_entry(group)
            price, qty = traffic.quote(group, instr, side)
            seq = (bench.seq[group] - rng.randint(1, 6)) & SEQ_MASK
            await env.send_update(group, instr, side, price, qty, seq,
                                  tail_delay=delay)
            stats['duplicates'] += 1
        elif r < 0.86:
            instr, side = traffic.random_entry(group)
            price, qty = traffic.quote(group, instr, side)
            await env.send_update(group, instr, side, price, qty,
                                  bench.seq[group], error=True,
                                  tail_delay=delay)
            stats['errors'] += 1
        elif r < 0.88:
            instr, side = traffic.random_entry(group)
            price, qty = traffic.quote(group, instr, side)
            kind = rng.random()
            if kind < 0.4:
                # Tail lost: the next head ends the packet
                await env.send_beats([(beats.head(instr, side, price, qty),
                                       0, group)])
            elif kind < 0.6:
                await env.send_beats([(beats.tail(bench.seq[group]), 1,
                                       group)])
            else:
                other = (group + rng.randint(1, groups - 1)) % groups
                await env.send_update(group, instr, side, price, qty,
                                      bench.seq[group], tail_dest=other,
                                      tail_delay=delay)
            stats['malformed'] += 1
        elif r < 0.88 + config_rate:
            await random_config(bench, rng, group, at_start=False)
            stats['configs'] += 1
        elif r < 0.91 + config_rate:
            traffic.drift(group)

        idle = rng.choice(idles)
        if idle and env.cycle >= burst_until:
            await env.cycles(idle)

    # Close a lost tail left at the end
    await env.send_update(0, 0, BID, 1, 1, bench.seq[0], error=True)
    env.set_ready(1.0)
    await bench.settle(400)
    await check_registers(bench)

    dut._log.info('seed %d: %d cycles, %s', seed, env.cycle - start, stats)
    dut._log.info('quotes %d (deletes %d), per group %s', bench.sb.received,
                  bench.sb.deletes, bench.sb.per_group)
    dut._log.info('wall time %.1f s', time.time() - wall)
    bench.report()


@cocotb.test()
async def test_random_seed_1(dut):
    await run_random(dut, 1)


@cocotb.test()
async def test_random_seed_2(dut):
    await run_random(dut, 2)


@cocotb.test()
async def test_random_seed_3(dut):
    await run_random(dut, 3, heavy=True)
