# Per-group scoreboard of m_axis_tob against the model's publisher log

from bisect import bisect_right

from book import beats
from book.beats import ENTRIES, LIVE, STALE, SYNC

ZERO = ((0, 0),) * ENTRIES

# Updates of a group that may be picked before an OUT_SEQ write takes
# effect, two cycles after it is accepted, and still be first offered on
# m_axis_tob after that. The publisher picks at most once every two cycles,
# so one pick can meet the write. We take an update picked earlier to be on
# the port by then, unless m_axis_tob stalled shortly before, when one more
# can wait behind the update held on the port.
LATE_PICKS = 1
LATE_PICKS_STALLED = 2
STALL_MEMORY = 256


class Mismatch(AssertionError):
    pass


class Point:
    """The publisher's view of one group after one event of the model's log."""

    __slots__ = ("kind", "edge", "data", "view", "enabled", "values", "changed")

    def __init__(self, kind, edge, data, view, enabled, values, changed=()):
        self.kind = kind
        self.edge = edge
        self.data = data
        self.view = view
        self.enabled = enabled
        self.values = values
        self.changed = changed

    def __str__(self):
        text = f"{self.kind}"
        if self.kind == "values":
            text += " " + ", ".join(f"entry {e} {v}" for e, v in sorted(self.data.items()))
        elif self.kind == "out_seq":
            text += f" {self.data:#x}"
        state = beats.STATE_NAMES[self.view] + (" enabled" if self.enabled else " disabled")
        return f"{text} at edge {self.edge} ({state})"


class Pick:
    """Where in the log an update may have been picked: every position from
    lo to hi fits it."""

    def __init__(self, lo, hi):
        self.lo = lo
        self.hi = hi


class GroupTrack:
    def __init__(self, group, edge):
        self.group = group
        self.points = [Point("reset", edge, None, STALE, False, ZERO)]
        # Positions of events by what they do
        self.changes = [[] for _ in range(ENTRIES)]
        self.dirty_clears = []
        self.kills = []
        self.disables = []
        self.gap_triggers = []
        self.snap_triggers = []
        self.out_seqs = []
        self.late_picks = {}

        self.cursor = 0
        self.last_seq = 0
        self.last_pick = [Pick(0, 0) for _ in range(ENTRIES)]
        self.last_sent = [None] * ENTRIES
        self.gap_done = Pick(0, 0)
        self.snap_started = Pick(0, 0)
        self.snap_done_hi = -1
        self.snapshot = None
        self.updates = 0
        self.gap_updates = 0
        self.snapshots = 0

    @property
    def end(self):
        return len(self.points) - 1

    def add(self, kind, edge, data=None, tops=None):
        last = self.points[-1]
        view, enabled, values, changed = last.view, last.enabled, last.values, ()
        position = len(self.points)
        if kind == "values":
            if view == LIVE and enabled:
                changed = tuple(sorted(data))
            values = tops
        elif kind == "clear":
            view = SYNC
            values = tops
        elif kind == "live":
            view = LIVE
        elif kind == "stale":
            view = STALE
        elif kind == "enable":
            enabled = True
        elif kind == "disable":
            enabled = False
        point = Point(kind, edge, data, view, enabled, values, changed)
        self.points.append(point)

        live_enabled = view == LIVE and enabled
        for entry in changed:
            self.changes[entry].append(position)
        if kind in ("clear", "live", "stale", "disable", "snapshot"):
            self.dirty_clears.append(position)
        if kind == "republish" and live_enabled:
            self.dirty_clears.append(position)
        if kind in ("clear", "stale", "disable"):
            self.kills.append(position)
        if kind == "disable":
            self.disables.append(position)
        if kind == "stale" and enabled and last.view in (SYNC, LIVE):
            self.gap_triggers.append(position)
        if kind == "enable" and not last.enabled and view != LIVE:
            self.gap_triggers.append(position)
        if kind == "gap" and enabled:
            self.gap_triggers.append(position)
        if kind == "live" and enabled:
            self.snap_triggers.append(position)
        if kind in ("republish", "snapshot") and live_enabled:
            self.snap_triggers.append(position)
        if kind == "out_seq":
            self.out_seqs.append(position)
        return point

    # Position queries

    @staticmethod
    def _last_at_or_before(positions, p):
        index = bisect_right(positions, p)
        return positions[index - 1] if index else -1

    @staticmethod
    def _any_in(positions, lo, hi):
        """Some position in (lo, hi]."""
        index = bisect_right(positions, lo)
        return index < len(positions) and positions[index] <= hi

    def base(self, p):
        """OUT_SEQ that a pick at position p adds to."""
        written = self._last_at_or_before(self.out_seqs, p)
        if written > self.cursor:
            return self.points[written].data
        return self.last_seq

    def dirty(self, entry, p):
        changed = self._last_at_or_before(self.changes[entry], p)
        if changed <= self.last_pick[entry].lo:
            return False
        return not self._any_in(self.dirty_clears, changed, p)

    def pending(self, triggers, done, p, kills):
        """A trigger in (done, p] that no kill has cancelled since."""
        trigger = self._last_at_or_before(triggers, p)
        return trigger > done and not self._any_in(kills, trigger, p)

    def gap_owed(self, p):
        """A gap trigger after every position the last gap update fits, so
        the publisher must send a gap update before anything else."""
        return self.pending(self.gap_triggers, self.gap_done.hi, p, self.disables)

    def owed(self, entry):
        changed = self._last_at_or_before(self.changes[entry], self.end)
        if changed <= self.last_pick[entry].hi:
            return -1
        if self._any_in(self.dirty_clears, changed, self.end):
            return -1
        return changed


class Scoreboard:
    """Checks every update of m_axis_tob, group by group, against the log of
    the model. The model runs ahead of the builder, so each update is placed
    at some position of the log at or after the one of the group's previous
    update, where the publisher's view fits everything about it."""

    def __init__(self, groups, log=None):
        self.groups = groups
        self.log = log
        self.tracks = [GroupTrack(group, 0) for group in range(groups)]
        self.updates = []
        self.stalls = []
        self.window = None

    def reset(self, edge):
        self.tracks = [GroupTrack(group, edge) for group in range(self.groups)]
        self.stalls = []

    def stall(self, edge):
        """m_axis_tob held a beat with TREADY low at this edge."""
        self.stalls.append(edge)

    # Log of the model

    def record(self, group, events, edge, tops=None):
        """Events of the model's take_log for one group, and the model's
        top table of that group after them (needed when a values or clear
        event is among them)."""
        track = self.tracks[group]
        for event in events:
            kind = event[0]
            data = event[1] if len(event) > 1 else None
            if kind in ("values", "clear"):
                if tops is None:
                    raise ValueError("a values or clear event needs the model's tops")
                if kind == "values":
                    for entry, value in data.items():
                        if tops[entry] != tuple(value):
                            raise Mismatch(f"group {group}: the model logs entry {entry} at {value}, "
                                           f"its top table has {tops[entry]}")
                track.add(kind, edge, data, tuple(tops))
            else:
                track.add(kind, edge, data)

    # Updates

    def observe(self, update):
        """Check one update and place it in the log. Raises Mismatch."""
        if not 0 <= update.group < self.groups:
            raise Mismatch(f"update for group {update.group}, past GROUPS: {update}")
        track = self.tracks[update.group]
        seq = update.seq
        kind = None
        self.window = self._out_seq_window(track, update)
        if update.snapshot:
            pick = self._snapshot_entry(track, update)
            kind = "snapshot"
        else:
            pick = None
            if update.is_gap_shape():
                pick = self._gap(track, update)
                kind = "gap"
            if pick is None:
                pick = self._change(track, update)
                kind = "change"
        if pick is None:
            raise Mismatch(self._explain(track, update))

        for position in track.out_seqs:
            if track.cursor < position and pick.lo < position \
                    and not self._before_effect(track, update, position):
                track.late_picks[position] = track.late_picks.get(position, 0) + 1
        track.cursor = pick.lo
        track.last_seq = seq
        track.updates += 1
        if kind != "gap":
            track.last_pick[update.entry] = pick
            track.last_sent[update.entry] = (update.value, pick.hi)
        self.updates.append((kind, update))
        return kind

    @staticmethod
    def _offered(update):
        return update.edge if update.offered is None else update.offered

    def _before_effect(self, track, update, position):
        """The update was on the port no later than the cycle after the
        OUT_SEQ write at position, so it was picked before the write took
        effect."""
        return self._offered(update) <= track.points[position].edge + 1

    def _late_limit(self, edge):
        index = bisect_right(self.stalls, edge + 1)
        stalled = index and self.stalls[index - 1] > edge + 1 - STALL_MEMORY
        return LATE_PICKS_STALLED if stalled else LATE_PICKS

    def _out_seq_window(self, track, update):
        """Positions of the log that the OUT_SEQ writes not yet passed leave
        to an update. One that was on the port before a write took effect
        keeps the numbering from before it, and once the picks that can meet
        the write have left, the rest take the written one."""
        lo, hi = track.cursor, track.end
        for position in track.out_seqs:
            if position <= track.cursor:
                continue
            if self._before_effect(track, update, position):
                hi = position - 1
                break
            if track.late_picks.get(position, 0) >= self._late_limit(track.points[position].edge):
                lo = position
        return lo, hi

    def _positions(self, track):
        lo, hi = self.window if self.window is not None else (track.cursor, track.end)
        return range(lo, hi + 1)

    def _fit(self, track, test):
        fits = [p for p in self._positions(track) if test(p)]
        if not fits:
            return None
        return Pick(fits[0], fits[-1])

    def _gap(self, track, update):
        def test(p):
            return (update.seq == (track.base(p) + 2) & beats.MASK32
                    and track.points[p].enabled
                    and track.pending(track.gap_triggers, track.gap_done.lo, p, track.disables))

        pick = self._fit(track, test)
        if pick is not None:
            track.gap_done = pick
            track.snapshot = None
            track.gap_updates += 1
        return pick

    def _live_value(self, track, update, p):
        point = track.points[p]
        return (point.view == LIVE and point.enabled and point.values[update.entry] == update.value
                and update.seq == (track.base(p) + 1) & beats.MASK32)

    def _change(self, track, update):
        snapshot = track.snapshot

        def test(p):
            if snapshot is not None and not track._any_in(track.kills, snapshot.hi, p):
                return False
            return (self._live_value(track, update, p) and track.dirty(update.entry, p)
                    and not track.gap_owed(p))

        pick = self._fit(track, test)
        if pick is not None:
            track.snapshot = None
        return pick

    def _snapshot_entry(self, track, update):
        entry = update.entry
        if update.start != (entry == 0) or update.end != (entry == ENTRIES - 1):
            raise Mismatch(f"snapshot update with the wrong flags for its entry: {update}")
        if entry == 0:
            def test(p):
                return (self._live_value(track, update, p)
                        and track.pending(track.snap_triggers, track.snap_started.lo, p, track.kills)
                        and not track.gap_owed(p))

            pick = self._fit(track, test)
            if pick is not None:
                track.snap_started = pick
                track.snapshot = Pick(pick.lo, pick.hi)
                track.snapshot.next = 1
            return pick

        snapshot = track.snapshot
        if snapshot is None or snapshot.next != entry:
            expected = "no snapshot entry" if snapshot is None else f"entry {snapshot.next}"
            raise Mismatch(f"snapshot entry out of order, {expected} was due: {update}")

        def test(p):
            return self._live_value(track, update, p) and not track._any_in(track.kills, snapshot.hi, p)

        pick = self._fit(track, test)
        if pick is not None:
            snapshot.next += 1
            if update.end:
                track.snap_done_hi = max(track.snap_done_hi, snapshot.hi)
                track.snapshot = None
                track.snapshots += 1
        return pick

    def _explain(self, track, update):
        lines = [f"m_axis_tob update at edge {update.edge} fits no state of the model since the "
                 f"group's previous update: {update}",
                 f"  previous update sequence {track.last_seq:#x}, expected {track.base(track.end) + 1:#x}"
                 f" (or + 2 for a gap update)"]
        if track.snapshot is not None:
            lines.append(f"  a snapshot is in progress, entry {track.snapshot.next} due")
        lo, hi = self.window
        if (lo, hi) != (track.cursor, track.end):
            lines.append(f"  OUT_SEQ writes leave it points {lo} to {hi} of {track.cursor} to {track.end}, "
                         f"first offered at edge {self._offered(update)}")
        lines.append(f"  log since then (entry {update.entry} value, dirty, gap update owed):")
        shown = list(self._positions(track))
        if len(shown) > 24:
            shown = shown[:4] + shown[-20:]
        for p in shown:
            point = track.points[p]
            lines.append(f"    {p}: {point}, entry value {point.values[update.entry]}, "
                         f"dirty {track.dirty(update.entry, p)}, gap owed {track.gap_owed(p)}")
        return "\n".join(lines)

    # Final check

    def final(self, model):
        """Faults left after quiescence: snapshots, gap updates and changes
        owed, and last values that differ from the model's tops."""
        faults = []
        for track in self.tracks:
            group = track.group
            last = track.points[-1]
            if not last.enabled:
                continue
            last_kill = track.kills[-1] if track.kills else 0
            if track.gap_owed(track.end):
                faults.append(f"group {group}: gap update owed since edge "
                              f"{track.points[track.gap_triggers[-1]].edge} never sent")
            if last.view != LIVE:
                continue
            if track.snapshot is not None:
                faults.append(f"group {group}: snapshot stopped before entry {track.snapshot.next}")
            if track.snap_triggers and track.snap_triggers[-1] > last_kill \
                    and track.snap_done_hi < track.snap_triggers[-1]:
                trigger = track.points[track.snap_triggers[-1]]
                faults.append(f"group {group}: no complete snapshot after the {trigger.kind} at edge "
                              f"{trigger.edge}")
            for entry in range(ENTRIES):
                owed = track.owed(entry)
                if owed >= 0:
                    faults.append(f"group {group} entry {entry}: change at edge "
                                  f"{track.points[owed].edge} never sent")
                sent = track.last_sent[entry]
                top = tuple(model.top(group, entry))
                if sent is not None and sent[1] > last_kill and sent[0] != top:
                    faults.append(f"group {group} entry {entry}: last sent {sent[0]}, the model's top "
                                  f"is {top}")
        return faults

    def out_seq(self, group):
        """OUT_SEQ as the updates seen so far and the writes leave it."""
        track = self.tracks[group]
        return track.base(track.end)

    def summary(self):
        return {
            "updates": sum(track.updates for track in self.tracks),
            "gap updates": sum(track.gap_updates for track in self.tracks),
            "snapshots": sum(track.snapshots for track in self.tracks),
        }
