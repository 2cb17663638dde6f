#!/usr/bin/env python3
"""Reed-Solomon encoder vectors, generated at test time.

Parity comes from reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2), and
galois checks that every codeword has the roots alpha^1 to alpha^2T. Each line
holds a name, the 32 data bytes and the 2T parity bytes that follow them in the
record.
"""
import argparse
import random
import sys

import galois
import reedsolo

FIELD_POLY = 0x11D
DATA_BYTES = 32
seed_encoder_vectors = 0xE4C0_DE32

field = galois.GF(2**8, irreducible_poly=FIELD_POLY)


def fixed_data():
    yield "zero", bytes(DATA_BYTES)
    yield "ones", bytes([0xFF] * DATA_BYTES)
    yield "counting", bytes(range(DATA_BYTES))
    yield "first_byte", bytes([0x01]) + bytes(DATA_BYTES - 1)
    yield "last_byte", bytes(DATA_BYTES - 1) + bytes([0x80])
    for position in (0, 7, 15, 31):
        for bit in (0, 7):
            data = bytearray(DATA_BYTES)
            data[position] = 1 << bit
            yield "bit_%d_%d" % (position, bit), bytes(data)
    # repair records: entries in the first bytes, zero beyond them
    yield "one_entry", bytes([0x80, 0x2A]) + bytes(DATA_BYTES - 2)
    yield "full_entries", bytes([0xC0 | (i & 0x3F) if i % 2 == 0 else i for i in range(DATA_BYTES)])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rs-t", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--random", type=int, default=300)
    args = parser.parse_args()

    nsym = 2 * args.rs_t
    reedsolo.init_tables(prim=FIELD_POLY, generator=2, c_exp=8)
    codec = reedsolo.RSCodec(nsym, fcr=1, prim=FIELD_POLY, generator=2)
    roots = [field(2) ** i for i in range(1, nsym + 1)]
    rng = random.Random(seed_encoder_vectors + args.rs_t)

    cases = list(fixed_data())
    for index in range(args.random):
        cases.append(("random_%d" % index, bytes(rng.randrange(256) for _ in range(DATA_BYTES))))

    lines = []
    for name, data in cases:
        codeword = bytes(codec.encode(data))
        if len(codeword) != DATA_BYTES + nsym or codeword[:DATA_BYTES] != data:
            sys.exit("reedsolo codeword of %s is not systematic" % name)
        poly = galois.Poly(field(list(codeword)))
        if any(int(poly(root)) for root in roots):
            sys.exit("reedsolo codeword of %s lacks a root" % name)
        lines.append("E %s %s %s" % (name, data.hex(), codeword[DATA_BYTES:].hex()))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
