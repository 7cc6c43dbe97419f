"""Implied pricing rules of one product group, path by path."""

from collections import namedtuple

Quote = namedtuple('Quote', 'price qty gen legs')

# One leg of a path: a direct book entry and the sign it enters the sum with
Leg = namedtuple('Leg', 'entry sign')

# One candidate path of an implied entry
Path = namedtuple('Path', 'legs gen leg_count key')

EXPIRATIONS = 6
OUTRIGHTS = 6
INSTRUMENTS = 21
ENTRIES = 42
BID = 0
ASK = 1

PRICE_MIN = -(1 << 31)
PRICE_MAX = (1 << 31) - 1
QTY_MAX = (1 << 24) - 1
FULL_MASK = (1 << INSTRUMENTS) - 1

SPREAD_PAIRS = [(i, j) for i in range(EXPIRATIONS)
                for j in range(i + 1, EXPIRATIONS)]


def spread_instr(front, back):
    return OUTRIGHTS + SPREAD_PAIRS.index((front, back))


def entry_of(instr, side):
    return 2 * instr + side


def instr_of(entry):
    return entry // 2


def side_of(entry):
    return entry % 2


def is_spread(instr):
    return instr >= OUTRIGHTS


def expirations_of(instr):
    """Expirations an instrument touches: (k,) or (front, back)."""
    if instr < OUTRIGHTS:
        return (instr,)
    return SPREAD_PAIRS[instr - OUTRIGHTS]


def in_count(instr, count):
    return max(expirations_of(instr)) < count


def other(side):
    return 1 - side


# Leg builders

def conv(side, a, b):
    """Converting expiration a into b on the side being built.

    Bid: -ask(a,b) for a < b, +bid(b,a) for a > b. Ask: the sides swap.
    """
    if a < b:
        return Leg(entry_of(spread_instr(a, b), other(side)), -1)
    return Leg(entry_of(spread_instr(b, a), side), +1)


def signed_spread(side, a, b):
    """sbid(a,b) for a bid and sask(a,b) for an ask."""
    if a < b:
        return Leg(entry_of(spread_instr(a, b), side), +1)
    return Leg(entry_of(spread_instr(b, a), other(side)), -1)


def outright_leg(side, k):
    return Leg(entry_of(k, side), +1)


def make_path(legs, gen):
    key = tuple(sorted(instr_of(leg.entry) for leg in legs))
    return Path(tuple(legs), gen, len(legs), key)


def _enumerate(entry):
    instr = instr_of(entry)
    side = side_of(entry)
    found = []

    if instr < OUTRIGHTS:
        i = instr

        # Outright from an outright and one spread
        for j in range(EXPIRATIONS):
            if j == i:
                continue
            found.append(make_path([outright_leg(side, j), conv(side, j, i)],
                                   1))

        # Outright from an outright and two spreads
        for j in range(EXPIRATIONS):
            if j == i:
                continue
            for k in range(EXPIRATIONS):
                if k in (i, j):
                    continue
                found.append(make_path([outright_leg(side, j),
                                        conv(side, j, k),
                                        conv(side, k, i)], 2))
    else:
        i, j = expirations_of(instr)

        # Spread from its two outrights
        found.append(make_path([Leg(entry_of(i, side), +1),
                                Leg(entry_of(j, other(side)), -1)], 1))

        # Spread from two spreads
        for k in range(EXPIRATIONS):
            if k in (i, j):
                continue
            found.append(make_path([signed_spread(side, i, k),
                                    signed_spread(side, k, j)], 2))
    return found


PATHS = [_enumerate(e) for e in range(ENTRIES)]


def paths(entry):
    """Every candidate path of an entry, generation 1 first."""
    return list(PATHS[entry])


# Evaluation

def to_signed(value):
    """Price as a Python int, taking a 32-bit pattern as two's complement."""
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def leg_present(book, entry, count):
    price, qty = book[entry]
    return qty > 0 and in_count(instr_of(entry), count)


def path_quote(book, path, count=6):
    """Exact price and quantity of a path, or None when a leg is missing
    or the sum leaves the signed 32-bit range."""
    total = 0
    qty = None
    for leg in path.legs:
        if not leg_present(book, leg.entry, count):
            return None
        price, leg_qty = book[leg.entry]
        total += leg.sign * to_signed(price)
        qty = leg_qty if qty is None else min(qty, leg_qty)
    if total < PRICE_MIN or total > PRICE_MAX:
        return None
    return Quote(total, qty, path.gen, path.leg_count)


def _rank(side, quote, path):
    price = -quote.price if side == BID else quote.price
    return (price, path.leg_count, path.key)


def best_with_path(book, entry, count=6, genlim=2):
    """Winning (quote, path) pair, or None."""
    if not in_count(instr_of(entry), count):
        return None
    side = side_of(entry)
    best = None
    for path in PATHS[entry]:
        if path.gen > genlim:
            continue
        quote = path_quote(book, path, count)
        if quote is None:
            continue
        rank = _rank(side, quote, path)
        if best is None or rank < best[0]:
            best = (rank, quote, path)
    if best is None:
        return None
    return best[1], best[2]


def best_path(book, entry, count=6, genlim=2):
    """Best valid path of an entry before suppression, masks and state."""
    found = best_with_path(book, entry, count, genlim)
    return None if found is None else found[0]


def opposite_direct(book, entry, count=6):
    """Direct price on the other side of the entry's own instrument."""
    instr = instr_of(entry)
    opposite = entry_of(instr, other(side_of(entry)))
    if not leg_present(book, opposite, count):
        return None
    return to_signed(book[opposite][0])


def crosses(quote, entry, direct):
    if direct is None:
        return False
    if side_of(entry) == BID:
        return quote.price >= direct
    return quote.price <= direct


def implied(book, entry, count=6, genlim=2, bid_mask=FULL_MASK,
            ask_mask=FULL_MASK, live=True):
    """The entry's implied quote as the engine must publish it."""
    if not live:
        return None
    instr = instr_of(entry)
    mask = bid_mask if side_of(entry) == BID else ask_mask
    if not (mask >> instr) & 1:
        return None
    quote = best_path(book, entry, count, genlim)
    if quote is None:
        return None

    # A suppressed winner leaves the entry empty, never the runner-up
    if crosses(quote, entry, opposite_direct(book, entry, count)):
        return None
    return quote


def implied_all(book, count=6, genlim=2, bid_mask=FULL_MASK,
                ask_mask=FULL_MASK, live=True):
    return [implied(book, e, count, genlim, bid_mask, ask_mask, live)
            for e in range(ENTRIES)]


def empty_book():
    return [(0, 0)] * ENTRIES
