# Cover points of the risk gate test plan, sampled from the environment's monitors

from cocotb_coverage.coverage import CoverPoint

from risk import beats
from risk import env as risk_env

# Each output FIFO holds RISK_FIFO_DEPTH beats. A decision is written into
# its FIFO at E + 5, so the FIFO is seen full from E + 6 on.
FIFO_DEPTH = 8
FIFO_DELAY = 6

FREE, OPEN, CLOSING = "FREE", "OPEN", "CLOSING"
FLAG_NAMES = ("release", "unexpected", "overfill", "saturated", "malformed")
STREAM_NAMES = {"order": "order", "exec": "report"}
FORMAT_REASONS = range(1, 6)

POINTS = (
    "risk.reject_reason",
    "risk.report_flag",
    "risk.report_on_state",
    "risk.same_slot_close",
    "risk.both_streams_valid",
    "risk.stall_full",
    "risk.refill_at_order",
    "risk.kill_source",
)


@CoverPoint("risk.reject_reason", xf=lambda label: label,
            bins=[beats.REASONS[code] for code in range(1, 18)])
def cover_reason(label):
    pass


@CoverPoint("risk.report_flag", xf=lambda label: label, bins=list(FLAG_NAMES))
def cover_flag(label):
    pass


@CoverPoint("risk.report_on_state", xf=lambda label: label,
            bins=[f"{beats.REPORT_NAMES[typ]} on {state}" for typ in range(4)
                  for state in (FREE, OPEN, CLOSING)])
def cover_report_state(label):
    pass


# Distances 1 to 3 are the three decisions that fetch forwards
@CoverPoint("risk.same_slot_close", xf=lambda label: label,
            bins=[f"{first} then {second}, {distance} apart" for distance in (1, 2, 3)
                  for first, second in (("order", "report"), ("report", "order"))])
def cover_close(label):
    pass


@CoverPoint("risk.both_streams_valid", xf=lambda label: label,
            bins=["order taken", "report taken"])
def cover_both_valid(label):
    pass


@CoverPoint("risk.stall_full", xf=lambda label: label,
            bins=["m_axis_order", "m_axis_reject", "m_axis_exec"])
def cover_stall_full(label):
    pass


@CoverPoint("risk.refill_at_order", xf=lambda label: label,
            bins=["refill at the order's edge", "refill at the next edge"])
def cover_refill(label):
    pass


@CoverPoint("risk.kill_source", xf=lambda label: label,
            bins=["register", "kill_in", "error", "reset", "group"])
def cover_kill(label):
    pass


class CoverMonitor:
    """Samples the cover points of one environment. It only reads the ports,
    the scoreboard and the model, so a test runs the same with it or not."""

    def __init__(self, env):
        self.env = env
        self.states = {}
        self.recent = {}
        env.on_accept(self.accepted)
        env.on_output("reject", self.rejected)
        env.on_output("exec", self.applied)
        env.on_edge(self.edge)
        env.on_reset(self.reset)

    def reset(self, edge):
        self.states.clear()
        self.recent.clear()

    # Acceptance

    def accepted(self, handle):
        env = self.env
        slot = None
        if handle.port == "exec":
            fields = beats.decode_report(handle.beat)
            malformed = (fields.group >= env.groups or fields.instr > beats.INSTR_MAX
                         or fields.slot >= env.slots)
            if not malformed:
                slot = fields.slot
                state = self.states.get(slot, FREE)
                cover_report_state(f"{beats.REPORT_NAMES[fields.typ]} on {state}")
        else:
            fields = beats.decode_order(handle.beat)
            checked = fields.op in (beats.NEW, beats.REPLACE) and handle.reason not in FORMAT_REASONS
            if checked:
                slot = fields.slot
                self.order_checked(handle, fields)

        kind = STREAM_NAMES[handle.port]
        if slot is not None:
            self.states[slot] = env.model.slot[slot].state
            for distance in (1, 2, 3):
                earlier = self.recent.get(handle.edge - distance)
                if earlier is not None and earlier[1] == slot and earlier[0] != kind:
                    cover_close(f"{earlier[0]} then {kind}, {distance} apart")
        self.recent = {edge: entry for edge, entry in self.recent.items() if edge > handle.edge - 3}
        self.recent[handle.edge] = (kind, slot)

    def order_checked(self, handle, fields):
        edge = handle.edge
        reason = handle.reason
        if reason == beats.REASON["KILL"]:
            for source in self.kill_sources(edge):
                cover_kill(source)
        elif reason == beats.REASON["GROUP_KILL"]:
            cover_kill("group")

        # Orders that reached the throttle
        if handle.result == "order" or reason == beats.REASON["THROTTLE"]:
            bucket = self.env.model.config[fields.group].bucket
            if bucket.period:
                for label, refill in (("refill at the order's edge", edge),
                                      ("refill at the next edge", edge + 1)):
                    if refill > bucket.start and (refill - bucket.start) % bucket.period == 0:
                        cover_refill(label)

    def kill_sources(self, edge):
        """What holds the global kill on at an edge: kill_in, and for
        CONTROL.KILL the last write of CONTROL since reset, if any."""
        env = self.env
        model = env.model
        sources = []
        if model.kill_in_level:
            sources.append("kill_in")
        if model.control & beats.CONTROL_KILL:
            since = env.reset_edges[-1][1] if env.reset_edges else 0
            writes = [data for written, addr, data, resp in env.writes
                      if (addr & 0xFFC) == beats.CONTROL and resp == beats.RESP_OKAY
                      and since < written < edge]
            if not writes:
                sources.append("reset")
            elif writes[-1] & beats.CONTROL_KILL:
                sources.append("register")
            else:
                sources.append("error")
        return sources

    # Master ports

    def rejected(self, edge, word):
        reason = beats.decode_reject(word).reason
        if reason in beats.REASONS:
            cover_reason(beats.REASONS[reason])

    def applied(self, edge, word):
        flags = beats.decode_report(word).flags
        for bit, name in enumerate(FLAG_NAMES):
            if flags >> bit & 1:
                cover_flag(name)

    def edge(self, edge):
        env = self.env
        sample = env.sample
        if sample["s_order_valid"] and sample["s_exec_valid"]:
            if sample["s_order_ready"]:
                cover_both_valid("order taken")
            elif sample["s_exec_ready"]:
                cover_both_valid("report taken")

        for port in ("order", "reject", "exec"):
            if not sample[f"m_{port}_valid"] or sample[f"m_{port}_ready"]:
                continue
            queue = env.scoreboard.queues[port]
            if len(queue) >= FIFO_DEPTH and queue[FIFO_DEPTH - 1].edge + FIFO_DELAY <= edge:
                cover_stall_full(f"m_axis_{port}")


risk_env.observers.append(CoverMonitor)
