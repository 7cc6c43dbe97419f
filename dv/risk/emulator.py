# Order-entry emulator on the far side of the gate

import heapq
from collections import Counter

from risk import beats


class LiveOrder:
    def __init__(self, slot, group, instr, side, qty, policy):
        self.slot = slot
        self.group = group
        self.instr = instr
        self.side = side
        self.leaves = qty
        self.pending = None
        self.ended = False
        self.cancelling = False
        self.policy = policy


class OrderEntry:
    """Plays order entry behind the gate. Every order that leaves on
    m_axis_order is answered on s_axis_exec after a random delay. A NEW is
    filled in parts, expires with an OUT or rests until cancelled, a REPLACE
    gets exactly one REPLACED or REPLACE_REJECTED even when the order has
    ended meanwhile, and a CANCEL of a live order gets an OUT."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.book = {}
        self.events = []
        self.count = 0
        self.enabled = True
        self.paused = False
        self.delay = (2, 40)
        self.policies = {"fill": 4, "out": 1, "rest": 1}
        self.done_share = 0.4
        self.replaced_share = 0.6
        self.error_rate = 0.0
        self.gap = 0
        self.sent = []
        self.injected = Counter()
        self.anomalies = []

    # Orders arriving from the gate

    def on_order(self, edge, word):
        if not self.enabled:
            return
        order = beats.decode_order(word)
        live = self.book.get(order.slot)
        if order.op == beats.NEW:
            if live is not None and not live.ended:
                self.anomalies.append(f"edge {edge}: NEW on slot {order.slot}, which is still live")
            elif live is not None:
                self.anomalies.append(f"edge {edge}: NEW on slot {order.slot} before its replace answer")
            policy = self._choose(self.policies)
            entry = LiveOrder(order.slot, order.group, order.instr, order.side, order.qty, policy)
            self.book[order.slot] = entry
            if policy != "rest":
                self._schedule(edge, "act", entry)
        elif order.op == beats.REPLACE:
            if live is None:
                # Unknown here, as after a reset of the gate alone
                entry = LiveOrder(order.slot, order.group, order.instr, order.side, 0, "rest")
                entry.ended = True
                entry.pending = order.qty
                self._schedule(edge, "answer", entry)
                return
            if live.pending is not None:
                self.anomalies.append(f"edge {edge}: second REPLACE on slot {order.slot}")
            live.pending = order.qty
            self._schedule(edge, "answer", live)
        elif order.op == beats.CANCEL:
            if live is not None and not live.ended and not live.cancelling:
                live.cancelling = True
                self._schedule(edge, "cancel", live)

    def _choose(self, weights):
        names = list(weights)
        return self.rng.choices(names, [weights[name] for name in names])[0]

    def _schedule(self, edge, kind, entry, delay=None):
        if delay is None:
            delay = self.rng.randint(*self.delay)
        self.count += 1
        heapq.heappush(self.events, (edge + delay, self.count, kind, entry))

    # Answers

    def busy(self):
        return bool(self.events) and not self.paused

    def tick(self, edge):
        while self.events and self.events[0][0] <= edge and not self.paused:
            _, _, kind, entry = heapq.heappop(self.events)
            if self.error_rate and self.rng.random() < self.error_rate:
                self.inject_error()
            getattr(self, "_" + kind)(edge, entry)

    def _send(self, typ, entry, qty=0, done=False, **changes):
        fields = dict(slot=entry.slot, group=entry.group, instr=entry.instr, side=entry.side)
        fields.update(changes)
        word = beats.report(typ, fields["slot"], fields["group"], fields["instr"], fields["side"], qty, done)
        gap = self.rng.randint(0, self.gap) if self.gap else 0
        handle = self.env.send_raw_report(word, gap=gap)
        self.sent.append(handle)
        return handle

    def fill(self, entry, qty, done=False):
        self._send(beats.FILL, entry, qty, done)
        entry.leaves = max(entry.leaves - qty, 0)
        if entry.pending is not None:
            entry.pending = max(entry.pending - qty, 0)
        if done:
            self._end(entry)

    def _end(self, entry):
        entry.ended = True
        if entry.pending is None and self.book.get(entry.slot) is entry:
            del self.book[entry.slot]

    def _act(self, edge, entry):
        if entry.ended:
            return
        if entry.leaves == 0 or entry.policy == "out":
            self._send(beats.OUT, entry)
            self._end(entry)
            return
        if entry.policy != "fill":
            return
        if self.rng.random() < self.done_share or entry.leaves == 1:
            self.fill(entry, entry.leaves, True)
            return
        self.fill(entry, self.rng.randint(1, entry.leaves - 1), False)
        self._schedule(edge, "act", entry)

    def _cancel(self, edge, entry):
        if not entry.ended:
            self._send(beats.OUT, entry)
            self._end(entry)

    def _answer(self, edge, entry):
        if entry.pending is None:
            return
        if entry.ended:
            typ = beats.REPLACED if self.rng.random() < 0.3 else beats.REPLACE_REJECTED
            self._send(typ, entry)
            entry.pending = None
        elif self.rng.random() >= self.replaced_share:
            self._send(beats.REPLACE_REJECTED, entry)
            entry.pending = None
        else:
            self._send(beats.REPLACED, entry)
            entry.leaves = entry.pending
            entry.pending = None
            if entry.leaves == 0:
                self._schedule(edge, "cancel", entry, delay=1)
            elif entry.policy == "fill" and not any(e[3] is entry and e[2] == "act" for e in self.events):
                self._schedule(edge, "act", entry)
        if entry.ended and self.book.get(entry.slot) is entry:
            del self.book[entry.slot]

    # Injected errors

    def live_orders(self, pending=None):
        found = [entry for entry in self.book.values() if not entry.ended]
        if pending is not None:
            found = [entry for entry in found if (entry.pending is not None) == pending]
        return found

    def inject_overfill(self, slot=None):
        """A fill above the order's leaves, which ends the order here."""
        entries = self.live_orders()
        if slot is not None:
            entries = [entry for entry in entries if entry.slot == slot]
        if not entries:
            return None
        entry = self.rng.choice(entries)
        self.injected["overfill"] += 1
        handle = self._send(beats.FILL, entry, entry.leaves + self.rng.randint(1, 50), True)
        entry.leaves = 0
        if entry.pending is not None:
            entry.pending = 0
        self._end(entry)
        return handle

    def inject_unexpected(self, kind=None):
        """A report that fits no slot: on a free slot, with fields that differ
        from the order's, a replace answer with no replace pending, or a
        malformed one."""
        kind = kind or self.rng.choice(["free", "mismatch", "no_pending", "malformed"])
        rng = self.rng
        env = self.env
        typ = rng.choice([beats.FILL, beats.FILL, beats.OUT, beats.REPLACED, beats.REPLACE_REJECTED])
        qty = rng.randint(1, 20) if typ == beats.FILL else 0

        if kind == "free":
            candidates = [slot for slot in range(min(env.slots, 64))
                          if slot not in self.book and env.model.slot_state(slot, env.edge)[0] == "FREE"]
            if not candidates:
                return None
            slot = rng.choice(candidates)
            entry = LiveOrder(slot, rng.randrange(env.groups), rng.randint(0, beats.INSTR_MAX),
                              rng.randint(0, 1), 0, "rest")
            handle = self._send(typ, entry, qty)
        elif kind == "mismatch":
            entries = self.live_orders()
            if not entries:
                return None
            entry = rng.choice(entries)
            change = rng.choice(["instr", "side"] + (["group"] if env.groups > 1 else []))
            if change == "instr":
                value = rng.choice([i for i in range(beats.INSTRUMENTS) if i != entry.instr])
            elif change == "side":
                value = entry.side ^ 1
            else:
                value = rng.choice([g for g in range(env.groups) if g != entry.group])
            typ = rng.choice([beats.FILL, beats.OUT])
            handle = self._send(typ, entry, rng.randint(1, 20) if typ == beats.FILL else 0, **{change: value})
        elif kind == "no_pending":
            entries = [entry for entry in self.live_orders(pending=False)
                       if not env.model.slot_state(entry.slot, env.edge)[3]]
            if not entries:
                return None
            entry = rng.choice(entries)
            handle = self._send(rng.choice([beats.REPLACED, beats.REPLACE_REJECTED]), entry)
        else:
            choices = [("instr", rng.randint(beats.INSTR_MAX + 1, 31))]
            if env.groups < 16:
                choices.append(("group", rng.randint(env.groups, 15)))
            if env.slots < 1024:
                choices.append(("slot", rng.randint(env.slots, 1023)))
            name, value = rng.choice(choices)
            entry = LiveOrder(rng.randrange(env.slots), rng.randrange(env.groups), 0, rng.randint(0, 1), 0, "rest")
            handle = self._send(typ, entry, qty, **{name: value})
        self.injected[kind] += 1
        return handle

    def inject_error(self):
        if self.rng.random() < 0.3:
            if self.inject_overfill() is not None:
                return
        self.inject_unexpected()
