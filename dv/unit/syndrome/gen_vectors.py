#!/usr/bin/env python3
"""Reed-Solomon vectors for the syndrome and key-store tests.

Codewords come from reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2).
Syndromes are taken from reedsolo and checked against an evaluation in galois.
A key-store record is expected to load as galois's shortened ReedSolomon decode
(alpha = 2, first root alpha^1) gives it, or to fail where galois fails.
"""
import argparse
import random
import sys

import galois
import numpy as np
import reedsolo

FIELD_POLY = 0x11D
DATA_BYTES = 32
seed_vectors = 0x5EED_0A11

field = galois.GF(2**8, irreducible_poly=FIELD_POLY)
alpha = field(2)


def galois_syndromes(codeword, nsym):
    poly = galois.Poly(field(list(codeword)))
    return [int(poly(alpha ** i)) for i in range(1, nsym + 1)]


def reedsolo_syndromes(codeword, nsym):
    values = reedsolo.rs_calc_syndromes(bytearray(codeword), nsym, fcr=1, generator=2)
    return [int(v) for v in values[1:]]


def syndromes(codeword, nsym):
    from_reedsolo = reedsolo_syndromes(codeword, nsym)
    from_galois = galois_syndromes(codeword, nsym)
    if from_reedsolo != from_galois:
        sys.exit("reedsolo and galois disagree on %s" % bytes(codeword).hex())
    return from_galois


def corrupt(rng, codeword, errors, positions=None):
    damaged = bytearray(codeword)
    for position in rng.sample(positions or range(len(codeword)), errors):
        damaged[position] ^= rng.randrange(1, 256)
    return damaged


def decode(code, record):
    word, count = code.decode(field(list(record)), output="codeword", errors=True)
    if int(count) < 0:
        return 1, bytes(record)
    return 0, bytes(np.array(word).astype(np.uint8))


def key_record(rng, codec):
    data = bytes(rng.randrange(256) for _ in range(16)) + bytes(16)
    return bytearray(codec.encode(data))


def device_record(rng, codec):
    lifecycle = rng.randrange(4)
    data = bytes(rng.randrange(256) for _ in range(8)) + bytes([lifecycle]) + bytes(23)
    return bytearray(codec.encode(data))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rs-t", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--codewords", type=int, default=200)
    parser.add_argument("--images", type=int, default=40)
    args = parser.parse_args()

    nsym = 2 * args.rs_t
    reedsolo.init_tables(prim=FIELD_POLY, generator=2, c_exp=8)
    codec = reedsolo.RSCodec(nsym, fcr=1, prim=FIELD_POLY, generator=2)
    rng = random.Random(seed_vectors + args.rs_t)
    lines = []

    # single codewords for the syndrome unit
    for index in range(args.codewords):
        data = bytes(rng.randrange(256) for _ in range(DATA_BYTES))
        codeword = bytearray(codec.encode(data))
        if len(codeword) != DATA_BYTES + nsym:
            sys.exit("unexpected codeword length")
        errors = 0 if index % 4 == 0 else rng.randrange(1, nsym + 3)
        if errors:
            codeword = corrupt(rng, codeword, errors)
        expected = syndromes(codeword, nsym)
        if errors == 0 and any(expected):
            sys.exit("clean codeword with a non-zero syndrome")
        lines.append("S %s %s" % (bytes(codeword).hex(), bytes(expected).hex()))

    # three-record images for the key store
    code = galois.ReedSolomon(255, 255 - nsym, field=field, alpha=alpha, c=1)
    images = []
    for index in range(args.images):
        records = [key_record(rng, codec), key_record(rng, codec), device_record(rng, codec)]
        if index % 3 == 2:
            victim = rng.randrange(3)
            records[victim] = corrupt(rng, records[victim], rng.randrange(1, nsym + 1))
        images.append(records)

    # T errors in every record for the longest decode, parity-only errors, and T+1 errors
    length = DATA_BYTES + nsym
    for index in range(args.images // 4):
        records = [key_record(rng, codec), key_record(rng, codec), device_record(rng, codec)]
        if index % 3 == 0:
            records = [corrupt(rng, record, args.rs_t) for record in records]
        elif index % 3 == 1:
            records = [corrupt(rng, record, rng.randrange(1, args.rs_t + 1), range(DATA_BYTES, length))
                       for record in records]
        else:
            victim = rng.randrange(3)
            records[victim] = corrupt(rng, records[victim], args.rs_t + 1)
        images.append(records)

    for records in images:
        sent_clean = [not any(syndromes(record, nsym)) for record in records]
        results = [decode(code, record) for record in records]
        for clean, (bad, word), record in zip(sent_clean, results, records):
            if clean and (bad or word != bytes(record)):
                sys.exit("galois changed a clean record")
        lines.append("K %s %s %s" % (" ".join(bytes(r).hex() for r in records),
                                     " ".join(str(bad) for bad, _ in results),
                                     " ".join(word.hex() for _, word in results)))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
