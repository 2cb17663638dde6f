#!/usr/bin/env python3
"""Repair record vectors, generated at test time.

Each line holds a name, the repair entries in entry order (entry i is spare
i mod SPARE_ROWS of memory i / SPARE_ROWS, four hex digits each) and the words
that a repair slot must hold for them: the RS(32 + 2T, 32) record of
reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2) over the entries, high
byte first, zero beyond the last entry, packed four bytes to a word with the
first byte in bits 31:24.
"""
import argparse
import random
import sys

import reedsolo

FIELD_POLY = 0x11D
DATA_BYTES = 32
ROW_MASK = 0x3FFF
VALID = 0x8000
RETIRED = 0x4000
seed_repair_vectors = 0x4E9A_1125


def random_entries(rng, mems, spares, valid_percent):
    entries = []
    for _ in range(mems):
        rows = rng.sample(range(ROW_MASK + 1), spares)
        for spare in range(spares):
            pick = rng.randrange(100)
            if pick < valid_percent:
                entries.append(VALID | rows[spare])
            elif pick < valid_percent + 15:
                entries.append(RETIRED | rows[spare])
            else:
                entries.append(0)
    return entries


def cases(rng, mems, spares, count):
    total = mems * spares
    yield "no_repair", [0] * total
    yield "first_entry", [VALID | 0x0005] + [0] * (total - 1)
    yield "last_entry", [0] * (total - 1) + [VALID | ROW_MASK]
    yield "retired_only", [RETIRED | (0x1555 + i) for i in range(total)]
    yield "all_valid", [VALID | ((0x2AAA + 37 * i) & ROW_MASK) for i in range(total)]
    if spares > 1:
        # a miscorrected record: two replacing entries of memory 0 on one row
        yield "duplicate_row", [VALID | 0x0123, VALID | 0x0123] + [0] * (total - 2)
    for index in range(count):
        yield "random_%d" % index, random_entries(rng, mems, spares, 20 + 60 * (index % 2))


def record_words(codec, entries, nsym):
    data = bytearray()
    for entry in entries:
        data += bytes([entry >> 8, entry & 0xFF])
    data += bytes(DATA_BYTES - len(data))
    codeword = bytes(codec.encode(bytes(data)))
    if len(codeword) != DATA_BYTES + nsym or codeword[:DATA_BYTES] != data:
        sys.exit("reedsolo codeword is not systematic")
    codeword += bytes(-len(codeword) % 4)
    return [int.from_bytes(codeword[i:i + 4], "big") for i in range(0, len(codeword), 4)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mems", type=int, required=True)
    parser.add_argument("--spares", type=int, required=True)
    parser.add_argument("--rs-t", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--random", type=int, default=24)
    args = parser.parse_args()
    if args.mems * args.spares > 16:
        sys.exit("at most 16 repair entries")

    nsym = 2 * args.rs_t
    reedsolo.init_tables(prim=FIELD_POLY, generator=2, c_exp=8)
    codec = reedsolo.RSCodec(nsym, fcr=1, prim=FIELD_POLY, generator=2)
    rng = random.Random(seed_repair_vectors + 97 * args.mems + 13 * args.spares + args.rs_t)

    lines = []
    for name, entries in cases(rng, args.mems, args.spares, args.random):
        words = record_words(codec, entries, nsym)
        lines.append("R %s %s %s" % (name, "".join("%04x" % e for e in entries),
                                     "".join("%08x" % w for w in words)))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
