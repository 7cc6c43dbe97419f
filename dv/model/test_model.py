"""Reference model checked against hand-worked cases."""

import functools
import itertools
import random

import pytest

from .pricing import (ASK, BID, ENTRIES, INSTRUMENTS, PRICE_MAX, PRICE_MIN,
                      Quote, best_path, empty_book, entry_of, expirations_of,
                      implied, implied_all, opposite_direct, paths,
                      spread_instr)
from .engine import LIVE, STALE, SYNC, EngineModel, cfg_valid


def book_of(quotes):
    """Book from {(instr, side): (price, qty)}."""
    book = empty_book()
    for (instr, side), value in quotes.items():
        book[entry_of(instr, side)] = value
    return book


def S(i, j):
    return spread_instr(i, j)


# Numbering

def test_spread_numbering():
    assert S(0, 1) == 6
    assert S(0, 5) == 10
    assert S(1, 2) == 11
    assert S(2, 3) == 15
    assert S(3, 5) == 19
    assert S(4, 5) == 20


def test_path_counts():
    for entry in range(12):
        found = paths(entry)
        assert len(found) == 25
        assert sum(p.gen == 1 for p in found) == 5
        assert all(p.leg_count == (2 if p.gen == 1 else 3) for p in found)
    for entry in range(12, ENTRIES):
        found = paths(entry)
        assert len(found) == 5
        assert all(p.leg_count == 2 for p in found)
    for entry in range(ENTRIES):
        keys = [p.key for p in paths(entry)]
        assert len(set(keys)) == len(keys)


def test_paths_of_outright_2_bid():
    legs = {p.key: sorted(p.legs) for p in paths(entry_of(2, BID))}

    # bid(4) + bid(2,4)
    assert legs[(4, S(2, 4))] == [(entry_of(4, BID), 1),
                                  (entry_of(S(2, 4), BID), 1)]
    # bid(0) - ask(0,2)
    assert legs[(0, S(0, 2))] == [(entry_of(0, BID), 1),
                                  (entry_of(S(0, 2), ASK), -1)]
    # bid(0) - ask(0,3) + bid(2,3)
    assert legs[(0, S(0, 3), S(2, 3))] == [(entry_of(0, BID), 1),
                                           (entry_of(S(0, 3), ASK), -1),
                                           (entry_of(S(2, 3), BID), 1)]


def position(instr):
    """Expiration vector of an instrument: +1 front, -1 back for a spread."""
    vector = [0] * 6
    legs = expirations_of(instr)
    vector[legs[0]] += 1
    if len(legs) == 2:
        vector[legs[1]] -= 1
    return vector


@functools.lru_cache(maxsize=None)
def vector_paths(entry):
    """Leg sets found by solving the position equation instead of following
    the table. Building side s, a leg taken with sign +1 trades on side s
    and one with sign -1 on the other side, and the signed positions must
    add up to the target's position."""
    target, side = divmod(entry, 2)
    goal = position(target)
    outright_target = target < 6
    found = set()
    for size in (2, 3):
        for instrs in itertools.combinations(range(INSTRUMENTS), size):
            if target in instrs:
                continue
            outrights = sum(x < 6 for x in instrs)
            if outright_target:
                if outrights != 1:
                    continue
            elif size != 2 or outrights not in (0, 2):
                continue
            for signs in itertools.product((1, -1), repeat=size):
                total = [0] * 6
                for instr, sign in zip(instrs, signs):
                    total = [t + sign * v
                             for t, v in zip(total, position(instr))]
                if total != goal:
                    continue
                legs = frozenset(
                    (entry_of(x, side if sign > 0 else 1 - side), sign)
                    for x, sign in zip(instrs, signs))
                gen = 1 if size == 2 and outrights > 0 else 2
                found.add((legs, gen))
    return found


@pytest.mark.parametrize('entry', range(ENTRIES))
def test_paths_solve_position(entry):
    table = {(frozenset(p.legs), p.gen) for p in paths(entry)}
    assert table == vector_paths(entry)


def brute_best(book, entry, count, genlim):
    """Best path by sorting every valid candidate, written apart from the
    model's single pass."""
    side = entry % 2
    ranked = []
    for legs, gen in vector_paths(entry):
        if gen > genlim:
            continue
        if any(book[e][1] == 0 or max(expirations_of(e // 2)) >= count
               for e, _ in legs):
            continue
        price = sum(sign * book[e][0] for e, sign in legs)
        if not PRICE_MIN <= price <= PRICE_MAX:
            continue
        qty = min(book[e][1] for e, _ in legs)
        key = sorted(e // 2 for e, _ in legs)
        ranked.append(((price if side == ASK else -price, len(legs), key),
                       Quote(price, qty, gen, len(legs))))
    if not ranked:
        return None
    ranked.sort(key=lambda item: item[0])
    return ranked[0][1]


def test_best_against_brute_force():
    rng = random.Random(5)
    for trial in range(150):
        book = empty_book()
        for e in range(ENTRIES):
            if rng.random() < 0.7:
                instr = e // 2
                if instr < 6:
                    price = 100 - 3 * instr + rng.randint(-3, 3)
                else:
                    i, j = expirations_of(instr)
                    price = 3 * (j - i) + rng.randint(-3, 3)
                if trial % 10 == 0:
                    price += PRICE_MAX - 120 if instr < 6 else 0
                book[e] = (price, rng.randint(0, 9))
        count = rng.randint(2, 6)
        genlim = rng.randint(0, 2)
        for e in range(ENTRIES):
            assert best_path(book, e, count, genlim) == brute_best(
                book, e, count, genlim), (trial, e)


# Examples of the candidate paths

def test_example_through_outright_4():
    book = book_of({(4, BID): (500, 10), (S(2, 4), BID): (7, 4)})
    assert best_path(book, entry_of(2, BID)) == Quote(507, 4, 1, 2)


def test_example_through_outright_0():
    book = book_of({(0, BID): (480, 6), (S(0, 2), ASK): (-20, 9)})
    assert best_path(book, entry_of(2, BID)) == Quote(500, 6, 1, 2)


def test_example_through_0_and_3():
    book = book_of({(0, BID): (480, 6), (S(0, 3), ASK): (-30, 2),
                    (S(2, 3), BID): (-5, 8)})
    assert best_path(book, entry_of(2, BID)) == Quote(505, 2, 2, 3)


def test_outright_ask_rules():
    # ask(4) + ask(2,4)
    book = book_of({(4, ASK): (510, 3), (S(2, 4), ASK): (6, 5)})
    assert best_path(book, entry_of(2, ASK)) == Quote(516, 3, 1, 2)

    # ask(0) - bid(0,2)
    book = book_of({(0, ASK): (490, 3), (S(0, 2), BID): (-25, 5)})
    assert best_path(book, entry_of(2, ASK)) == Quote(515, 3, 1, 2)

    # ask(0) - bid(0,3) + ask(2,3)
    book = book_of({(0, ASK): (490, 3), (S(0, 3), BID): (-30, 5),
                    (S(2, 3), ASK): (-4, 1)})
    assert best_path(book, entry_of(2, ASK)) == Quote(516, 1, 2, 3)


def test_outright_from_back_months():
    # Outright 1 bid through 5 then 3: bid(5) + bid(3,5) + bid(1,3)
    book = book_of({(5, BID): (300, 9), (S(3, 5), BID): (11, 9),
                    (S(1, 3), BID): (13, 9)})
    assert best_path(book, entry_of(1, BID)) == Quote(324, 9, 2, 3)

    # Outright 4 ask through 1 then 5: ask(1) - bid(1,5) + ask(4,5)
    book = book_of({(1, ASK): (300, 9), (S(1, 5), BID): (20, 9),
                    (S(4, 5), ASK): (-3, 9)})
    assert best_path(book, entry_of(4, ASK)) == Quote(277, 9, 2, 3)


def test_spread_signs():
    book = book_of({(0, BID): (100, 5), (0, ASK): (101, 7),
                    (1, BID): (97, 2), (1, ASK): (98, 3)})
    # bid(0) - ask(1) and ask(0) - bid(1)
    assert best_path(book, entry_of(S(0, 1), BID)) == Quote(2, 3, 1, 2)
    assert best_path(book, entry_of(S(0, 1), ASK)) == Quote(4, 2, 1, 2)


def test_spread_from_spreads():
    # sbid(1,3) + sbid(3,4) = bid(1,3) + bid(3,4)
    book = book_of({(S(1, 3), BID): (4, 5), (S(3, 4), BID): (6, 2)})
    assert best_path(book, entry_of(S(1, 4), BID)) == Quote(10, 2, 2, 2)

    # sbid(1,0) + sbid(0,4) = -ask(0,1) + bid(0,4)
    book = book_of({(S(0, 1), ASK): (3, 5), (S(0, 4), BID): (9, 7)})
    assert best_path(book, entry_of(S(1, 4), BID)) == Quote(6, 5, 2, 2)

    # sask(1,5) + sask(5,4) = ask(1,5) - bid(4,5)
    book = book_of({(S(1, 5), ASK): (12, 5), (S(4, 5), BID): (2, 7)})
    assert best_path(book, entry_of(S(1, 4), ASK)) == Quote(10, 5, 2, 2)


def test_quantity_is_leg_minimum():
    book = book_of({(0, BID): (480, 6), (S(0, 3), ASK): (-30, 17),
                    (S(2, 3), BID): (-5, 8)})
    assert best_path(book, entry_of(2, BID)).qty == 6
    book[entry_of(S(2, 3), BID)] = (-5, 1)
    assert best_path(book, entry_of(2, BID)).qty == 1


# Choice between paths

def test_best_price_wins_both_sides():
    book = book_of({(0, BID): (100, 1), (S(0, 2), ASK): (-10, 1),
                    (4, BID): (105, 2), (S(2, 4), BID): (7, 2),
                    (0, ASK): (101, 3), (S(0, 2), BID): (-11, 3),
                    (4, ASK): (106, 4), (S(2, 4), ASK): (8, 4)})
    assert best_path(book, entry_of(2, BID)) == Quote(112, 2, 1, 2)
    assert best_path(book, entry_of(2, ASK)) == Quote(112, 3, 1, 2)


def test_tie_lower_leg_key():
    # 110 through 0 (key 0,7) and through 4 (key 4,16)
    book = book_of({(0, BID): (100, 1), (S(0, 2), ASK): (-10, 1),
                    (4, BID): (103, 2), (S(2, 4), BID): (7, 2)})
    assert best_path(book, entry_of(2, BID)) == Quote(110, 1, 1, 2)
    book[entry_of(0, BID)] = (99, 1)
    assert best_path(book, entry_of(2, BID)) == Quote(110, 2, 1, 2)


def test_tie_generation_outright():
    # Generation 1 via 4 at 110 ties generation 2 via 0 and 1
    book = book_of({(4, BID): (103, 2), (S(2, 4), BID): (7, 2),
                    (0, BID): (100, 5), (S(0, 1), ASK): (-4, 5),
                    (S(1, 2), ASK): (-6, 5)})
    assert best_path(book, entry_of(2, BID)) == Quote(110, 2, 1, 2)
    book[entry_of(4, BID)] = (102, 2)
    assert best_path(book, entry_of(2, BID)) == Quote(110, 5, 2, 3)


def test_tie_generation_spread():
    # Spread (1,3) ask: ask(1) - bid(3) = 5 against ask(1,2) + ask(2,3) = 5
    book = book_of({(1, ASK): (105, 2), (3, BID): (100, 2),
                    (S(1, 2), ASK): (2, 9), (S(2, 3), ASK): (3, 9)})
    assert best_path(book, entry_of(S(1, 3), ASK)) == Quote(5, 2, 1, 2)
    book[entry_of(1, ASK)] = (106, 2)
    assert best_path(book, entry_of(S(1, 3), ASK)) == Quote(5, 9, 2, 2)


def test_tie_between_spread_paths():
    # Spread (2,4) bid through 0 (key 7,9) and through 5 (key 16,17 reversed)
    book = book_of({(S(0, 2), ASK): (-4, 3), (S(0, 4), BID): (1, 3),
                    (S(2, 5), BID): (2, 8), (S(4, 5), ASK): (-3, 8)})
    assert best_path(book, entry_of(S(2, 4), BID)) == Quote(5, 3, 2, 2)


# Overflow

def test_overflow_two_legs():
    entry = entry_of(2, BID)
    book = book_of({(4, BID): (PRICE_MAX - 7, 1), (S(2, 4), BID): (7, 1)})
    assert best_path(book, entry) == Quote(PRICE_MAX, 1, 1, 2)
    book[entry_of(S(2, 4), BID)] = (8, 1)
    assert best_path(book, entry) is None

    book = book_of({(0, BID): (PRICE_MIN + 5, 1), (S(0, 2), ASK): (5, 1)})
    assert best_path(book, entry) == Quote(PRICE_MIN, 1, 1, 2)
    book[entry_of(S(0, 2), ASK)] = (6, 1)
    assert best_path(book, entry) is None


def test_overflow_negated_minimum():
    # -ask(0,2) with ask(0,2) = -2^31 gives +2^31
    entry = entry_of(2, BID)
    book = book_of({(0, BID): (0, 1), (S(0, 2), ASK): (PRICE_MIN, 1)})
    assert best_path(book, entry) is None
    book[entry_of(0, BID)] = (-1, 1)
    assert best_path(book, entry) == Quote(PRICE_MAX, 1, 1, 2)


def test_overflow_three_legs():
    entry = entry_of(2, BID)
    legs = {(0, BID): (PRICE_MAX, 1), (S(0, 3), ASK): (-10, 1),
            (S(2, 3), BID): (-10, 1)}
    # Partial sum leaves the range, the exact total does not
    assert best_path(book_of(legs), entry) == Quote(PRICE_MAX, 1, 2, 3)
    legs[(S(2, 3), BID)] = (-9, 1)
    assert best_path(book_of(legs), entry) is None

    # ask(0) - bid(0,3) + ask(2,3)
    legs = {(0, ASK): (PRICE_MIN, 1), (S(0, 3), BID): (1, 1),
            (S(2, 3), ASK): (0, 1)}
    assert best_path(book_of(legs), entry_of(2, ASK)) is None
    legs[(S(2, 3), ASK)] = (1, 1)
    assert best_path(book_of(legs), entry_of(2, ASK)) == Quote(PRICE_MIN, 1,
                                                               2, 3)


def test_overflow_drops_only_that_path():
    book = book_of({(4, BID): (PRICE_MAX, 1), (S(2, 4), BID): (1, 1),
                    (0, BID): (100, 3), (S(0, 2), ASK): (-10, 3)})
    assert best_path(book, entry_of(2, BID)) == Quote(110, 3, 1, 2)


def test_price_as_bit_pattern():
    book = book_of({(4, BID): (0xFFFFFFFF, 1), (S(2, 4), BID): (3, 1)})
    assert best_path(book, entry_of(2, BID)) == Quote(2, 1, 1, 2)


# Legs present

def test_absent_legs():
    book = book_of({(4, BID): (500, 0), (S(2, 4), BID): (7, 4)})
    assert best_path(book, entry_of(2, BID)) is None
    book = book_of({(4, BID): (500, 3)})
    assert best_path(book, entry_of(2, BID)) is None
    assert best_path(empty_book(), entry_of(2, BID)) is None


def test_expiration_count():
    book = book_of({(4, BID): (500, 10), (S(2, 4), BID): (7, 4),
                    (0, BID): (480, 6), (S(0, 2), ASK): (-10, 9)})
    assert best_path(book, entry_of(2, BID), count=5) == Quote(507, 4, 1, 2)
    assert best_path(book, entry_of(2, BID), count=4) == Quote(490, 6, 1, 2)
    assert best_path(book, entry_of(2, BID), count=3) == Quote(490, 6, 1, 2)
    assert best_path(book, entry_of(2, BID), count=2) is None

    # Spread (0,1) needs only expirations 0 and 1
    book = book_of({(0, BID): (100, 5), (1, ASK): (98, 3)})
    assert best_path(book, entry_of(S(0, 1), BID), count=2) == Quote(2, 3,
                                                                     1, 2)
    assert implied_all(book, count=2)[entry_of(S(0, 1), BID)] == Quote(
        2, 3, 1, 2)


def test_generation_limit():
    book = book_of({(0, BID): (480, 6), (S(0, 3), ASK): (-30, 2),
                    (S(2, 3), BID): (-5, 8), (4, BID): (400, 1),
                    (S(2, 4), BID): (7, 1)})
    entry = entry_of(2, BID)
    assert best_path(book, entry, genlim=2) == Quote(505, 2, 2, 3)
    assert best_path(book, entry, genlim=1) == Quote(407, 1, 1, 2)
    assert best_path(book, entry, genlim=0) is None
    assert all(q is None for q in implied_all(book, genlim=0))


# Suppression, masks and state

def test_cross_suppression_bid():
    book = book_of({(4, BID): (100, 1), (S(2, 4), BID): (10, 1),
                    (0, BID): (100, 1), (S(0, 2), ASK): (-5, 1)})
    entry = entry_of(2, BID)
    assert implied(book, entry) == Quote(110, 1, 1, 2)

    for direct, kept in ((111, True), (110, False), (109, False)):
        book[entry_of(2, ASK)] = (direct, 4)
        assert opposite_direct(book, entry) == direct
        # A suppressed winner is not replaced by the 105 path
        assert (implied(book, entry) is not None) == kept

    book[entry_of(2, ASK)] = (109, 0)
    assert opposite_direct(book, entry) is None
    assert implied(book, entry) == Quote(110, 1, 1, 2)


def test_cross_suppression_ask():
    book = book_of({(S(0, 1), ASK): (3, 2), (S(1, 2), ASK): (4, 2)})
    entry = entry_of(S(0, 2), ASK)
    assert implied(book, entry) == Quote(7, 2, 2, 2)
    for direct, kept in ((6, True), (7, False), (8, False)):
        book[entry_of(S(0, 2), BID)] = (direct, 1)
        assert (implied(book, entry) is not None) == kept


def test_cross_needs_opposite_in_count():
    book = book_of({(S(0, 1), BID): (3, 2), (1, BID): (90, 2),
                    (0, ASK): (50, 1)})
    entry = entry_of(0, BID)
    assert opposite_direct(book, entry, count=2) == 50
    assert implied(book, entry, count=2) is None
    assert opposite_direct(book, entry_of(S(2, 3), BID), count=3) is None


def test_masks():
    book = book_of({(0, BID): (100, 5), (0, ASK): (101, 7),
                    (1, BID): (97, 2), (1, ASK): (98, 3)})
    bid_entry = entry_of(S(0, 1), BID)
    ask_entry = entry_of(S(0, 1), ASK)
    assert implied(book, bid_entry, bid_mask=0x1FFFFF & ~(1 << 6)) is None
    assert implied(book, ask_entry, bid_mask=0x1FFFFF & ~(1 << 6)) is not None
    assert implied(book, ask_entry, ask_mask=1 << 6) is not None
    assert implied(book, ask_entry, ask_mask=0x1FFFFF & ~(1 << 6)) is None
    assert implied(book, bid_entry, live=False) is None


# Group state machine

def snapshot(model, group, items, seq):
    """Load items [(instr, side, price, qty)] as one complete snapshot."""
    outcomes = []
    for n, (instr, side, price, qty) in enumerate(items):
        outcomes.append(model.update(group, instr, side, price, qty, seq + n,
                                     snapshot=True, start=(n == 0),
                                     end=(n == len(items) - 1)))
    return outcomes


def test_reset_state():
    model = EngineModel(groups=4)
    assert model.state(0) == STALE
    assert model.expected(0) == 0 and model.last(0) == 0
    assert model.final(0) == [None] * ENTRIES
    assert model.update(0, 0, BID, 1, 1, 0) == 'stale'
    assert model.counter(0, 'stale') == 1


def test_snapshot_builds_live():
    model = EngineModel(groups=4)
    out = snapshot(model, 1, [(0, BID, 100, 5), (1, ASK, 98, 3)], 10)
    assert out == ['commit', 'commit']
    assert model.state(1) == LIVE
    assert model.expected(1) == 12 and model.last(1) == 11
    final = model.final(1)
    assert final[entry_of(S(0, 1), BID)] == Quote(2, 3, 1, 2)
    assert model.implied_at(1, 10)[entry_of(S(0, 1), BID)] is None
    assert model.final(0) == [None] * ENTRIES


def test_first_snapshot_at_zero():
    model = EngineModel()
    assert model.update(0, 0, BID, 1, 1, 0, snapshot=True, start=True,
                        end=True) == 'commit'
    assert model.state(0) == LIVE


def test_sync_rows():
    model = EngineModel()
    assert model.update(0, 0, BID, 100, 5, 20, snapshot=True,
                        start=True) == 'commit'
    assert model.state(0) == SYNC
    assert model.update(0, 1, ASK, 98, 3, 21) == 'commit'
    assert model.state(0) == SYNC
    assert model.update(0, 1, ASK, 98, 3, 21) == 'duplicate'
    assert model.update(0, 2, ASK, 98, 3, 22, snapshot=True,
                        end=True) == 'commit'
    assert model.state(0) == LIVE

    model = EngineModel()
    model.update(0, 0, BID, 100, 5, 20, snapshot=True, start=True)
    assert model.update(0, 1, ASK, 98, 3, 23) == 'gap'
    assert model.state(0) == STALE
    assert model.last_event(0) == 23 and model.expected(0) == 24
    assert model.last(0) == 20


def test_live_rows():
    model = EngineModel()
    snapshot(model, 0, [(0, BID, 100, 5), (1, ASK, 98, 3)], 100)
    assert model.update(0, 1, ASK, 97, 3, 102) == 'commit'
    assert model.update(0, 1, ASK, 90, 3, 101) == 'duplicate'
    assert model.update(0, 1, ASK, 90, 3, 102) == 'duplicate'
    assert model.book(0)[entry_of(1, ASK)] == (97, 3)
    assert model.final(0)[entry_of(S(0, 1), BID)] == Quote(3, 3, 1, 2)

    # Snapshot flag without start is an ordinary commit in LIVE
    assert model.update(0, 1, ASK, 96, 3, 103, snapshot=True,
                        end=True) == 'commit'
    assert model.state(0) == LIVE

    assert model.update(0, 1, ASK, 95, 3, 105) == 'gap'
    assert model.state(0) == STALE
    assert model.expected(0) == 106 and model.last(0) == 103
    assert model.final(0) == [None] * ENTRIES
    assert model.implied_at(0, 105) == [None] * ENTRIES
    assert model.implied_at(0, 103)[entry_of(S(0, 1), BID)] == Quote(
        4, 3, 1, 2)
    assert model.update(0, 1, ASK, 95, 3, 106) == 'stale'
    assert model.update(0, 1, ASK, 95, 3, 104) == 'stale'
    assert model.counters(0) == {'duplicate': 2, 'gap': 1, 'stale': 2,
                                 'error': 0, 'framing': 0}


def test_snapshot_start_newness():
    model = EngineModel()
    snapshot(model, 0, [(0, BID, 100, 5), (1, ASK, 98, 3)], 100)

    # Equal to or older than the last event is a duplicate
    assert model.update(0, 2, BID, 1, 1, 101, snapshot=True, start=True,
                        end=True) == 'duplicate'
    assert model.update(0, 2, BID, 1, 1, 50, snapshot=True, start=True,
                        end=True) == 'duplicate'

    # A new start clears the book, even in LIVE
    assert model.update(0, 2, BID, 1, 1, 200, snapshot=True, start=True,
                        end=False) == 'commit'
    assert model.state(0) == SYNC
    assert model.book(0)[entry_of(0, BID)] == (0, 0)
    assert model.book(0)[entry_of(2, BID)] == (1, 1)

    # After a gap the start must be past the gap's sequence
    assert model.update(0, 2, BID, 1, 1, 300) == 'gap'
    assert model.update(0, 2, BID, 1, 1, 300, snapshot=True,
                        start=True) == 'duplicate'
    assert model.update(0, 2, BID, 1, 1, 301, snapshot=True,
                        start=True) == 'commit'


def test_expected_follows_last_event():
    model = EngineModel()
    assert model.update(0, 0, BID, 100, 5, 0x1000, snapshot=True, start=True,
                        end=True) == 'commit'
    assert model.update(0, 1, ASK, 98, 3, 0x1001) == 'commit'
    assert model.update(0, 1, ASK, 97, 3, 0x1003) == 'gap'
    assert model.expected(0) == 0x1004

    # Drops in STALE leave it
    assert model.update(0, 1, ASK, 97, 3, 0x1002) == 'stale'
    assert model.update(0, 1, ASK, 97, 3, 0x1003, snapshot=True,
                        start=True) == 'duplicate'
    assert model.expected(0) == 0x1004

    # A snapshot from EXPECTED rebuilds the group, one from EXPECTED - 2
    # would not
    assert model.update(0, 0, BID, 101, 5, 0x1004, snapshot=True,
                        start=True) == 'commit'
    assert model.update(0, 1, ASK, 99, 3, 0x1005, snapshot=True,
                        end=True) == 'commit'
    assert model.state(0) == LIVE and model.expected(0) == 0x1006


def test_event_order_across_jumps():
    model = EngineModel()
    stamps = [0x10, 0x11, 0x12, 0x70000000, 0xE0000000, 0xE0000001]
    model.update(0, 0, BID, 100, 5, stamps[0], snapshot=True, start=True,
                 end=True)
    model.update(0, S(0, 1), ASK, 40, 5, stamps[1])
    model.update(0, S(0, 1), ASK, 40, 0, stamps[2])
    model.update(0, 0, BID, 100, 5, stamps[3], snapshot=True, start=True,
                 end=True)
    model.update(0, 0, BID, 100, 5, stamps[4], snapshot=True, start=True)
    model.update(0, S(0, 1), ASK, 40, 5, stamps[5], snapshot=True, end=True)
    positions = [model.event_position(0, stamp) for stamp in stamps]
    assert positions == [1, 2, 3, 4, 5, 6]
    assert model.event_position(0, 0) == 0
    assert model.event_position(0, 0x13) is None

    # Serial order alone would put the last stamp before the second
    assert (stamps[5] - stamps[1]) & 0x80000000
    entry = entry_of(1, BID)
    assert model.implied_at(0, stamps[1])[entry] == Quote(60, 5, 1, 2)
    assert model.implied_at(0, stamps[3])[entry] is None
    assert model.implied_at(0, stamps[5])[entry] == Quote(60, 5, 1, 2)


def test_drop_order():
    model = EngineModel(groups=4)
    snapshot(model, 0, [(0, BID, 100, 5)], 10)
    assert model.update(0, 21, BID, 1, 1, 11, error=True) == 'framing'
    assert model.update(0, 3, BID, 1, 1, 11, malformed=True,
                        error=True) == 'framing'
    assert model.update(0, 3, BID, 1, 1, 11, error=True) == 'error'
    assert model.update(4, 3, BID, 1, 1, 11) == 'unrouted'
    assert model.lone_tail(2) == 'framing'
    assert model.lone_tail(9) == 'unrouted'
    assert model.update(0, 3, BID, 1, 1, 11) == 'commit'
    assert model.counter(0, 'framing') == 2
    assert model.counter(0, 'error') == 1
    assert model.counter(2, 'framing') == 1
    assert model.unrouted_count() == 2


def test_sequence_wrap():
    model = EngineModel()
    snapshot(model, 0, [(0, BID, 100, 5)], 0xFFFFFFFF)
    assert model.expected(0) == 0
    assert model.update(0, 0, BID, 101, 5, 0) == 'commit'
    assert model.update(0, 0, BID, 101, 5, 0xFFFFFFFE) == 'duplicate'
    assert model.update(0, 0, BID, 101, 5, 0x80000001) == 'duplicate'
    assert model.update(0, 0, BID, 101, 5, 0x7FFFFFFF) == 'gap'


def test_config_applies_to_final():
    model = EngineModel()
    snapshot(model, 0, [(0, BID, 100, 5), (1, ASK, 98, 3),
                        (2, ASK, 90, 1)], 1)
    entry = entry_of(S(0, 1), BID)
    assert model.final(0)[entry] == Quote(2, 3, 1, 2)
    model.configure(0, bid_mask=0)
    assert model.final(0)[entry] is None
    model.configure(0, bid_mask=0x1FFFFF, count=2)
    assert model.final(0)[entry] == Quote(2, 3, 1, 2)
    assert model.final(0)[entry_of(S(0, 2), BID)] is None
    cfg = dict(model.cfg(0), count=6)
    assert model.implied_at(0, 3, cfg)[entry_of(S(0, 2), BID)] == Quote(
        10, 1, 1, 2)


@pytest.mark.parametrize('word,ok', [(0x126, True), (0x122, True),
                                     (0x121, False), (0x127, False),
                                     (0x136, False), (0x806, True),
                                     (0x906, False), (0x006, False)])
def test_cfg_range(word, ok):
    assert cfg_valid(word) == ok
