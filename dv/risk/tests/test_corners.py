# Corner cases of the decision forwarding

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, REPLACE, REPLACE_REJECTED, REPLACED, SELL
from risk.env import cycles, open_env

RELEASE = beats.FLAG_RELEASE >> 27
UNEXPECTED = beats.FLAG_UNEXPECTED >> 27

# The slot state each first transaction needs, and the transaction
FIRSTS = [
    ("free", ("order", NEW, 10, False)),
    ("open", ("order", REPLACE, 15, False)),
    ("open", ("order", REPLACE, 4, False)),
    ("open", ("exec", FILL, 3, False)),
    ("open", ("exec", OUT, 0, False)),
    ("pending", ("exec", REPLACED, 0, False)),
    ("pending", ("exec", REPLACE_REJECTED, 0, False)),
    ("pending", ("exec", FILL, 20, True)),
]

# Second transactions on the same slot, with a flag for the opposite side
SECONDS = [
    ("order", REPLACE, 12, False, False),
    ("order", REPLACE, 12, False, True),
    ("order", NEW, 7, False, False),
    ("exec", FILL, 2, False, False),
    ("exec", FILL, 2, False, True),
    ("exec", FILL, 30, True, False),
    ("exec", OUT, 0, False, False),
    ("exec", REPLACED, 0, False, False),
]

LEADS = ["none", "new", "cancel", "rejected", "report"]
INSTRUMENTS = [2, beats.spread(1, 4), 0, beats.spread(0, 5), 5]


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


def send(env, kind, code, slot, group, instr, side, qty, done=False, at=None):
    if kind == "order":
        return env.send_order(code, slot, group, instr, side, 1000, qty, at=at)
    return env.send_report(code, slot, group, instr, side, qty, done, at=at)


def took_effect(handle):
    """A transaction that changed its slot as the model sees it."""
    if handle.port == "order":
        return handle.result == "order"
    return not handle.flags & UNEXPECTED


@cocotb.test(timeout_time=cycles(120000), timeout_unit="ns")
async def test_three_in_a_row_on_one_slot(dut):
    """Two transactions on one slot in consecutive cycles, behind a third on
    another slot that passes, is rejected, is a report or is absent. The
    second one's slot record comes from the first one's decision, and which
    candidate of the first one is used depends on the lead."""
    env = await open_env(dut, seed=91, emulator=False)
    group = 8
    slot = 0
    spare = iter(range(600, 1024))
    forwarded = 0

    for lead in LEADS:
        for index, (state, (kind1, code1, qty1, done1)) in enumerate(FIRSTS):
            for kind2, code2, qty2, done2, flip in SECONDS:
                slot += 1
                instr = INSTRUMENTS[slot % len(INSTRUMENTS)]
                side = slot & 1

                # Slot state for the first transaction
                if state in ("open", "pending"):
                    await outcome(env.send_order(NEW, slot, group, instr, side, 1000, 10))
                if state == "pending":
                    await outcome(env.send_order(REPLACE, slot, group, instr, side, 1000, 20))

                # Three transactions at consecutive edges
                start = env.edge + 6
                handles = []
                if lead == "new":
                    handles.append(env.send_order(NEW, next(spare), group, 3, BUY, 1000, 1, at=start))
                elif lead == "cancel":
                    handles.append(env.send_order(CANCEL, next(spare), group, 0, SELL, 0, 0, at=start))
                elif lead == "rejected":
                    handles.append(env.send_order(REPLACE, next(spare), group, 3, BUY, 1000, 1, at=start))
                elif lead == "report":
                    handles.append(env.send_report(OUT, next(spare), group, 3, BUY, at=start))
                handles.append(send(env, kind1, code1, slot, group, instr, side, qty1, done1, at=start + 1))
                handles.append(send(env, kind2, code2, slot, group, instr, side ^ flip, qty2, done2,
                                    at=start + 2))
                for handle in handles:
                    await outcome(handle)

                edges = [handle.edge for handle in handles]
                first = start + 3 - len(handles)
                assert edges == list(range(first, start + 3)), \
                    f"lead {lead}, case {index}: taken at {edges}, offered for {first} to {start + 2}"
                if lead != "none" and not flip and took_effect(handles[-2]) and took_effect(handles[-1]):
                    forwarded += 1

                # Free the slot for good
                if env.model.slot_state(slot, env.edge)[0] == "CLOSING":
                    await outcome(env.send_report(REPLACE_REJECTED, slot, group, instr, side))
                if env.model.slot_state(slot, env.edge)[0] == "OPEN":
                    if env.model.slot_state(slot, env.edge)[3]:
                        await outcome(env.send_report(REPLACED, slot, group, instr, side))
                    await outcome(env.send_report(OUT, slot, group, instr, side))
                assert env.model.slot_state(slot, env.edge)[0] == "FREE"

    # Pairs where both took effect behind a lead that forwards its decision
    env.log.info("%d pairs on one slot took effect behind a lead", forwarded)
    assert forwarded > 40, f"only {forwarded} forwarded pairs"
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()
