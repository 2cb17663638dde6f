#!/usr/bin/env python3
"""OTP repair slot images for the top-level repair tests, generated at test time.

Records are encoded with reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2)
and must equal galois's shortened ReedSolomon(255, 255 - 2T) with first root
alpha^1. Every image that should decode is decoded back by both, and every
image called uncorrectable is refused by both.

Each line is one slot of 16 words:

  slot RS_T NUM_MEMS SPARE_ROWS NAME STATE DECODES ENTRIES WORD0 ... WORD15

STATE is blank, sealed or torn. DECODES is yes or no for a sealed slot and
- otherwise. ENTRIES lists the 16-bit repair entries in chain order (entry i
is spare i mod SPARE_ROWS of memory i / SPARE_ROWS), or - when the record
does not decode.
"""
import argparse
import functools
import random
import sys

import galois
import numpy
import reedsolo

DATA_BYTES = 32
SLOT_WORDS = 16
SEAL = 0xFFFF_FFFF
VALID = 0x8000
RETIRED = 0x4000

seed_seal_bits = 0x5EA1_0008
seed_byte_errors = 0xB17E_0E44
seed_uncorrectable = 0x0BAD_5107
seed_torn_words = 0x7042_0001

FIELD = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)

# bad rows of the tests, below 8 so that they fit the smallest memory (64 words, 8 words a row)
ROW_SINGLE = [5, 0, 3, 6, 1, 4, 7, 2]
ROW_PAIRS = [(1, 5), (0, 6), (2, 7), (3, 4), (1, 6), (0, 5), (2, 4), (3, 7)]
ROW_SPARE_TEST = 3


@functools.lru_cache(maxsize=None)
def codec(rs_t):
    return reedsolo.RSCodec(2 * rs_t, fcr=1, prim=0x11D, generator=2)


@functools.lru_cache(maxsize=None)
def galois_code(rs_t):
    return galois.ReedSolomon(255, 255 - 2 * rs_t, field=FIELD, c=1)


def reedsolo_decode(rs_t, received):
    try:
        return bytes(codec(rs_t).decode(bytearray(received))[1])
    except reedsolo.ReedSolomonError:
        return None


def galois_decode(rs_t, received):
    corrected, errors = galois_code(rs_t).decode(FIELD(list(received)), output="codeword", errors=True)
    if errors < 0:
        return None
    return bytes(numpy.array(corrected, dtype=numpy.uint8))


def encode(rs_t, entries):
    data = bytearray(DATA_BYTES)
    for i, entry in enumerate(entries):
        data[2 * i] = entry >> 8
        data[2 * i + 1] = entry & 0xFF
    codeword = bytes(codec(rs_t).encode(bytes(data)))
    parity = galois_code(rs_t).encode(FIELD(list(data)))[-2 * rs_t :]
    if bytes(numpy.array(parity, dtype=numpy.uint8)) != codeword[DATA_BYTES:]:
        sys.exit(f"reedsolo and galois parity differ at RS_T {rs_t}")
    return codeword


def record_words(rs_t):
    return (DATA_BYTES + 2 * rs_t + 3) // 4


# byte 0 is the most significant byte of the first word
def to_words(codeword):
    words = [0] * SLOT_WORDS
    for b, byte in enumerate(codeword):
        words[b // 4] |= byte << (24 - 8 * (b % 4))
    return words


def from_words(words, rs_t):
    return bytes((words[b // 4] >> (24 - 8 * (b % 4))) & 0xFF for b in range(DATA_BYTES + 2 * rs_t))


def sealed(rs_t, entries):
    words = to_words(encode(rs_t, entries))
    words[SLOT_WORDS - 1] = SEAL
    return words


def clear_bits(word, count, rng):
    for bit in rng.sample(range(32), count):
        word &= ~(1 << bit)
    return word


def with_errors(rs_t, words, count, rng):
    received = bytearray(from_words(words, rs_t))
    for position in rng.sample(range(len(received)), count):
        received[position] ^= rng.randrange(1, 256)
    out = to_words(received)
    out[SLOT_WORDS - 1] = words[SLOT_WORDS - 1]
    return out


def decodes_to(rs_t, words, entries):
    expected = encode(rs_t, entries)
    received = from_words(words, rs_t)
    return reedsolo_decode(rs_t, received) == expected and galois_decode(rs_t, received) == expected


def refused(rs_t, words):
    received = from_words(words, rs_t)
    return reedsolo_decode(rs_t, received) is None and galois_decode(rs_t, received) is None


def entry_sets(mems, spares):
    """Named entry sets in chain order, for the shapes where they exist."""
    count = mems * spares
    sets = {}

    def blank():
        return [0] * count

    one = blank()
    for m in range(mems):
        one[m * spares] = VALID | ROW_SINGLE[m]
    sets["one_row_each"] = one

    if mems >= 2:
        beside = list(one)
        beside[1 * spares] = 0
        sets["one_row_each_but_1"] = beside

    only0 = blank()
    only0[0] = VALID | ROW_SINGLE[0]
    sets["mem0_one_row"] = only0

    if spares == 2:
        retired = blank()
        retired[0] = RETIRED | ROW_SPARE_TEST
        retired[1] = VALID | ROW_SPARE_TEST
        sets["mem0_spare0_retired"] = retired

        pairs = blank()
        for m in range(mems):
            pairs[2 * m] = VALID | ROW_PAIRS[m][0]
            pairs[2 * m + 1] = VALID | ROW_PAIRS[m][1]
        sets["two_rows_each"] = pairs

    committed = blank()
    committed[0] = VALID | ROW_SPARE_TEST
    sets["mem0_spare_test_row"] = committed

    # one set per slot for the boot with every slot sealed
    for s in range(4):
        slot = blank()
        slot[0] = VALID | (s + 1)
        sets[f"slot{s}_marker"] = slot

    # every bit of the entry field once, to catch a swapped byte or bit order
    pattern = blank()
    for i in range(count):
        pattern[i] = (VALID if i % 2 == 0 else RETIRED) | ((0x1A5 * (i + 1)) & 0x3FFF)
    sets["bit_pattern"] = pattern
    return sets


def line(rs_t, mems, spares, name, state, decodes, entries, words):
    listed = ",".join(f"{e:04x}" for e in entries) if entries is not None else "-"
    return f"slot {rs_t} {mems} {spares} {name} {state} {decodes} {listed} " + " ".join(f"{w:08x}" for w in words)


def slot_images(rs_t, mems, spares):
    out = []
    rng_seal = random.Random(seed_seal_bits ^ (rs_t << 8) ^ (mems << 4) ^ spares)
    rng_errors = random.Random(seed_byte_errors ^ (rs_t << 8) ^ (mems << 4) ^ spares)
    rng_over = random.Random(seed_uncorrectable ^ (rs_t << 8) ^ (mems << 4) ^ spares)
    rng_torn = random.Random(seed_torn_words ^ (rs_t << 8) ^ (mems << 4) ^ spares)
    sets = entry_sets(mems, spares)

    out.append(line(rs_t, mems, spares, "blank", "blank", "-", None, [0] * SLOT_WORDS))
    for name, entries in sets.items():
        out.append(line(rs_t, mems, spares, f"record_{name}", "sealed", "yes", entries, sealed(rs_t, entries)))

    base = sets["one_row_each"]
    good = sealed(rs_t, base)

    # seal threshold: 24 bits set is sealed, 23 is torn
    for cleared in range(1, 9):
        words = list(good)
        words[SLOT_WORDS - 1] = clear_bits(SEAL, cleared, rng_seal)
        out.append(line(rs_t, mems, spares, f"seal_clear_{cleared}", "sealed", "yes", base, words))
    words = list(good)
    words[SLOT_WORDS - 1] = clear_bits(SEAL, 9, rng_seal)
    out.append(line(rs_t, mems, spares, "seal_clear_9", "torn", "-", None, words))

    # torn: record cut after some words, or the seal not reached
    for kept in sorted({1, record_words(rs_t) // 2, record_words(rs_t)}):
        words = list(good[:kept]) + [0] * (SLOT_WORDS - kept)
        if not any(words):
            words[0] = good[0] | 1
        out.append(line(rs_t, mems, spares, f"torn_after_{kept}", "torn", "-", None, words))
    words = [0] * SLOT_WORDS
    words[rng_torn.randrange(SLOT_WORDS - 1)] = 1 << rng_torn.randrange(32)
    out.append(line(rs_t, mems, spares, "torn_one_bit", "torn", "-", None, words))
    words = [0] * SLOT_WORDS
    words[SLOT_WORDS - 1] = SEAL
    out.append(line(rs_t, mems, spares, "seal_only", "sealed", "yes", [0] * (mems * spares), words))

    # byte errors up to RS_T decode, in data and parity alike
    for count in range(1, rs_t + 1):
        words = with_errors(rs_t, good, count, rng_errors)
        if not decodes_to(rs_t, words, base):
            sys.exit(f"{count} byte errors do not decode at RS_T {rs_t}")
        out.append(line(rs_t, mems, spares, f"errors_{count}", "sealed", "yes", base, words))

    # beyond correction, confirmed by both decoders
    for count in (rs_t + 1, 2 * rs_t + 2):
        for _ in range(1000):
            words = with_errors(rs_t, good, count, rng_over)
            if refused(rs_t, words):
                break
        else:
            sys.exit(f"no uncorrectable pattern of {count} errors at RS_T {rs_t}")
        out.append(line(rs_t, mems, spares, f"uncorrectable_{count}", "sealed", "no", None, words))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rs-t", type=int, action="append", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    lines = []
    for rs_t in args.rs_t:
        for mems in range(1, 9):
            for spares in (1, 2):
                lines += slot_images(rs_t, mems, spares)
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
