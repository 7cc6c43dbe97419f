#!/usr/bin/env python3
"""Writes adm_book_hash.vh, the two XOR matrices of the order table's hashes."""

import random
import sys

ROWS = 12
ID_BITS = 64
SEED = 0x6B6F6F62


def rank(rows, bits):
    # Rank over GF(2) of the rows cut to their low bits
    pivots = []
    for row in rows:
        row &= (1 << bits) - 1
        for pivot in pivots:
            row = min(row, row ^ pivot)
        if row:
            pivots.append(row)
    return len(pivots)


def good(first, second):
    # Every reduced size takes the low rows. Each matrix must spread any
    # aligned run of IDs evenly, and the two must be independent.
    for size in range(4, ROWS + 1):
        if rank(first[:size], size) < size or rank(second[:size], size) < size:
            return False
        if rank(first[:size] + second[:size], ID_BITS) < 2 * size:
            return False
    return True


def draw(rng):
    # Row i has bit i set and no higher bit below ROWS, so the low corner of
    # every reduced size is triangular and of full rank
    rows = []
    for index in range(ROWS):
        low = (rng.getrandbits(index) if index else 0) | (1 << index)
        rows.append((rng.getrandbits(ID_BITS - ROWS) << ROWS) | low)
    return rows


def main():
    rng = random.Random(SEED)
    while True:
        first = draw(rng)
        second = draw(rng)
        if good(first, second):
            break
    out = sys.stdout if len(sys.argv) < 2 else open(sys.argv[1], "w")
    out.write("// Hash matrices of the order table, written by adm_book_hash.py. Do not edit.\n")
    out.write("// Row i of a matrix gives bit i of the bucket index: the parity of the\n")
    out.write("// order ID masked by the row. Row 0 is the lowest 64 bits of each constant.\n")
    out.write("`ifndef ADM_BOOK_HASH_VH\n`define ADM_BOOK_HASH_VH\n\n")
    for name, rows in (("BOOK_HASH0_ROWS", first), ("BOOK_HASH1_ROWS", second)):
        value = 0
        for index, row in enumerate(rows):
            value |= row << (64 * index)
        out.write(f"`define {name} {ROWS * 64}'h{value:0{ROWS * 16}x}\n")
    out.write("\n`endif\n")


if __name__ == "__main__":
    main()
