# Scoreboard of the three master ports

from collections import deque

from risk import beats

PORTS = ("order", "reject", "exec")


class Mismatch(AssertionError):
    pass


def describe(port, word):
    if word is None:
        return "nothing"
    if port == "order":
        return f"{beats.decode_order(word)} ({word:#034x})"
    if port == "reject":
        return f"{beats.decode_reject(word)} ({word:#018x})"
    return f"{beats.decode_report(word)} ({word:#018x})"


class Expected:
    def __init__(self, port, beat, stimulus, edge, handle):
        self.port = port
        self.beat = beat
        self.stimulus = stimulus
        self.edge = edge
        self.handle = handle

    def stimulus_text(self):
        kind = "order" if self.stimulus[0] == "order" else "report"
        return f"{kind} {describe(self.stimulus[0], self.stimulus[1])} accepted at edge {self.edge}"


class Scoreboard:
    """Holds the model's expected beats per port, in acceptance order, and
    compares every beat that leaves the gate against the head of its queue."""

    def __init__(self, log):
        self.log = log
        self.queues = {port: deque() for port in PORTS}
        self.counts = {port: 0 for port in PORTS}
        self.lost = 0
        self.latencies = []

    def expect(self, port, beat, stimulus, edge, handle=None):
        self.queues[port].append(Expected(port, beat, stimulus, edge, handle))

    def pending(self):
        return sum(len(queue) for queue in self.queues.values())

    def observe(self, port, edge, word, valid_edge):
        queue = self.queues[port]
        if not queue:
            raise Mismatch(f"m_axis_{port} beat at edge {edge} with nothing expected: "
                           f"observed {describe(port, word)}")
        head = queue.popleft()
        if word != head.beat:
            raise Mismatch(self._message(port, edge, word, head))
        self.counts[port] += 1
        if port in ("order", "reject"):
            self.latencies.append(valid_edge - head.edge)
        if head.handle is not None:
            head.handle.observe(edge, valid_edge, word)
        return head

    def _message(self, port, edge, word, head):
        lines = [
            f"m_axis_{port} beat at edge {edge} differs from the model",
            f"  stimulus: {head.stimulus_text()}",
            f"  expected: {describe(port, head.beat)}",
            f"  observed: {describe(port, word)}",
        ]

        # Name the order when the gate chose the other port for it
        if port == "order":
            for other in self.queues["reject"]:
                if other.stimulus[1] == word:
                    lines.append(f"  the observed beat is the order accepted at edge {other.edge}, "
                                 f"which the model rejects: {describe('reject', other.beat)}")
                    break
        elif port == "reject":
            seen = beats.decode_reject(word)
            for other in self.queues["order"]:
                order = beats.decode_order(other.stimulus[1])
                if (order.tag, order.slot) == (seen.tag, seen.slot):
                    lines.append(f"  the rejected order was accepted at edge {other.edge} "
                                 f"and the model passes it")
                    break
        return "\n".join(lines)

    def flush(self, edge):
        """Drop every expected beat, as a reset loses what was not yet sent."""
        for queue in self.queues.values():
            for entry in queue:
                self.lost += 1
                if entry.handle is not None:
                    entry.handle.lose(edge)
            queue.clear()

    def finish(self):
        left = [entry for queue in self.queues.values() for entry in queue]
        if left:
            shown = "\n".join(f"  m_axis_{entry.port}: {describe(entry.port, entry.beat)} "
                              f"for {entry.stimulus_text()}" for entry in left[:10])
            raise Mismatch(f"{len(left)} expected beats never left the gate:\n{shown}")
