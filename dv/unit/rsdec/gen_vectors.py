#!/usr/bin/env python3
"""Reed-Solomon decoder vectors, generated at test time.

Codewords come from reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2) and
must equal galois's shortened ReedSolomon(255, 255 - 2T) with alpha = 2 and
first root alpha^1. The expected decision and word are galois's decode; up to T
errors it must also return the sent codeword, as must reedsolo.
"""
import argparse
import random
import sys

import galois
import numpy as np
import reedsolo

FIELD_POLY = 0x11D
DATA_BYTES = 32
seed_decoder_vectors = 0x0DEC_0DE5

field = galois.GF(2**8, irreducible_poly=FIELD_POLY)


def corrupt(rng, codeword, positions):
    damaged = bytearray(codeword)
    for position in positions:
        damaged[position] ^= rng.randrange(1, 256)
    return damaged


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rs-t", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--clean", type=int, default=40)
    parser.add_argument("--within", type=int, default=150)
    parser.add_argument("--parity", type=int, default=80)
    parser.add_argument("--over", type=int, default=150)
    parser.add_argument("--heavy", type=int, default=200)
    args = parser.parse_args()

    rs_t = args.rs_t
    nsym = 2 * rs_t
    length = DATA_BYTES + nsym
    reedsolo.init_tables(prim=FIELD_POLY, generator=2, c_exp=8)
    codec = reedsolo.RSCodec(nsym, fcr=1, prim=FIELD_POLY, generator=2)
    code = galois.ReedSolomon(255, 255 - nsym, field=field, alpha=field(2), c=1)
    rng = random.Random(seed_decoder_vectors + rs_t)

    # exactly T+1 errors, and 5 to 2T where 2T reaches 5 (T+1 to 2T below that)
    heavy_low = 5 if nsym >= 5 else rs_t + 1
    plan = ([("clean", lambda: [])] * args.clean
            + [("within", lambda: rng.sample(range(length), rng.randrange(1, rs_t + 1)))] * args.within
            + [("parity", lambda: rng.sample(range(DATA_BYTES, length), rng.randrange(1, rs_t + 1)))]
            * args.parity
            + [("over", lambda: rng.sample(range(length), rs_t + 1))] * args.over
            + [("heavy", lambda: rng.sample(range(length), rng.randrange(heavy_low, nsym + 1)))]
            * args.heavy)

    sent = []
    received = []
    categories = []
    for category, draw in plan:
        data = bytes(rng.randrange(256) for _ in range(DATA_BYTES))
        codeword = bytes(codec.encode(data))
        from_galois = bytes(np.array(code.encode(field(list(data)))).astype(np.uint8))
        if codeword != from_galois or len(codeword) != length:
            sys.exit("reedsolo and galois encode differently")
        positions = draw()
        sent.append(codeword)
        received.append(bytes(corrupt(rng, codeword, positions)))
        categories.append((category, len(positions)))

    decoded, counts = code.decode(field(np.array([list(r) for r in received])), output="codeword",
                                  errors=True)
    decoded = np.array(decoded).astype(np.uint8)

    lines = []
    for index, (category, errors) in enumerate(categories):
        correctable = int(counts[index]) >= 0
        word = bytes(decoded[index]) if correctable else received[index]
        if errors <= rs_t:
            if not correctable or word != sent[index]:
                sys.exit("galois failed %d errors at T %d" % (errors, rs_t))
            if bytes(codec.decode(bytearray(received[index]))[1]) != sent[index]:
                sys.exit("reedsolo failed %d errors at T %d" % (errors, rs_t))
        lines.append("D %s %d %s %d %s" % (category, errors, received[index].hex(), int(correctable),
                                           word.hex()))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
