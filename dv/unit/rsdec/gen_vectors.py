#!/usr/bin/env python3
"""Reed-Solomon decoder vectors, generated at test time.

Codewords come from reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2) and
must equal galois's shortened ReedSolomon(255, 255 - 2T) with alpha = 2 and
first root alpha^1. The expected decision and word are galois's decode; up to T
errors it must also return the sent codeword, as must reedsolo.

Words that only the degree test of omega rejects are built from their key
equation. A locator of degree v < T with v roots inside the record and an omega
of degree v to T - 1, prime to the locator, give the syndromes omega / lambda
mod x^2T, and the error values on 2T random positions are solved from them.
Both galois and reedsolo must refuse such a word.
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


# plain tables for the search below
EXP = [0] * 510
LOG = [0] * 256
_value = 1
for _i in range(255):
    EXP[_i] = EXP[_i + 255] = _value
    LOG[_value] = _i
    _value = (_value << 1) ^ (FIELD_POLY if _value & 0x80 else 0)


def gf_mul(a, b):
    return 0 if a == 0 or b == 0 else EXP[LOG[a] + LOG[b]]


def gf_inverse(a):
    return EXP[(255 - LOG[a]) % 255]


def poly_mul(a, b):
    out = [0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        for j, y in enumerate(b):
            out[i + j] ^= gf_mul(x, y)
    return out


def evaluate(poly, x):
    value = 0
    for coefficient in reversed(poly):
        value = gf_mul(value, x) ^ coefficient
    return value


def locator(position, length):
    """Byte b of the record is the coefficient of x^(length - 1 - b)."""
    return EXP[(length - 1 - position) % 255]


def solve(matrix, vector):
    """Gaussian elimination over GF(2^8) for a square, non-singular system."""
    size = len(vector)
    rows = [list(row) + [value] for row, value in zip(matrix, vector)]
    for column in range(size):
        pivot = next(r for r in range(column, size) if rows[r][column])
        rows[column], rows[pivot] = rows[pivot], rows[column]
        scale = gf_inverse(rows[column][column])
        rows[column] = [gf_mul(scale, value) for value in rows[column]]
        for r in range(size):
            if r != column and rows[r][column]:
                factor = rows[r][column]
                rows[r] = [value ^ gf_mul(factor, lead) for value, lead in zip(rows[r], rows[column])]
    return [row[size] for row in rows]


def remainder(b, poly, nsym):
    out = [0] * nsym
    for l in range(nsym):
        for j in range(min(l + 1, len(poly))):
            out[l] ^= gf_mul(b[l - j], poly[j])
    return out


def degree(poly):
    return max((i for i, c in enumerate(poly) if c), default=-1)


def partial_inverse(b, rs_t):
    """Reverse Berlekamp-Massey Decoding, section III, with m(x) = x^2T and d = T."""
    nsym = 2 * rs_t
    if degree(b) < rs_t:
        return [1]
    lambda1, d1, kappa1 = [0] * (nsym + 1), nsym, 1
    lambda2, d2, kappa2 = [1] + [0] * nsym, degree(b), b[degree(b)]
    while True:
        shift = d1 - d2
        lambda1 = [gf_mul(kappa2, lambda1[j]) ^ (gf_mul(kappa1, lambda2[j - shift]) if j >= shift else 0)
                   for j in range(nsym + 1)]
        while True:
            d1 -= 1
            if d1 < rs_t:
                return lambda1
            kappa1 = remainder(b, lambda1, nsym)[d1]
            if kappa1:
                break
        if d1 < d2:
            lambda1, lambda2, d1, d2, kappa1, kappa2 = lambda2, lambda1, d2, d1, kappa2, kappa1


def only_omega_rejects(word, rs_t):
    """More than T errors where lambda has all its roots in the record but deg omega >= deg lambda."""
    nsym = 2 * rs_t
    b = []
    for i in range(1, nsym + 1):
        value = 0
        for byte in word:
            value = gf_mul(value, EXP[i]) ^ byte
        b.append(value)
    locator = partial_inverse(b, rs_t)
    span = degree(locator)
    if span < 1 or span > rs_t:
        return False
    roots = 0
    for power in range(len(word)):
        x = EXP[(255 - power) % 255]
        value, term = 0, 1
        for coefficient in locator:
            value ^= gf_mul(coefficient, term)
            term = gf_mul(term, x)
        roots += value == 0
    return roots == span and degree(remainder(b, locator, nsym)) >= span


def omega_error(rng, rs_t, length):
    """An error pattern whose syndromes have a locator of degree v < T and deg omega >= v."""
    nsym = 2 * rs_t
    while True:
        span = rng.randrange(1, rs_t)
        roots = rng.sample(range(length), span)
        lam = [1]
        for position in roots:
            lam = poly_mul(lam, [1, locator(position, length)])
        omega_degree = rng.randrange(span, rs_t)
        omega = [rng.randrange(256) for _ in range(omega_degree)] + [rng.randrange(1, 256)]
        if any(evaluate(omega, gf_inverse(locator(position, length))) == 0 for position in roots):
            continue
        syndromes = []
        for l in range(nsym):
            value = omega[l] if l < len(omega) else 0
            for j in range(1, min(l, span) + 1):
                value ^= gf_mul(lam[j], syndromes[l - j])
            syndromes.append(value)
        positions = rng.sample(range(length), nsym)
        matrix = [[EXP[LOG[locator(p, length)] * (l + 1) % 255] for p in positions] for l in range(nsym)]
        return dict(zip(positions, solve(matrix, syndromes)))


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
    parser.add_argument("--omega", type=int, default=6)
    parser.add_argument("--omega-tries", type=int, default=15000)
    parser.add_argument("--omega-built", type=int, default=0)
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

    # words that only the deg omega < deg lambda test rejects, searched for among T+1 to 2T errors
    found = 0
    for _ in range(args.omega_tries):
        if found == args.omega:
            break
        data = bytes(rng.randrange(256) for _ in range(DATA_BYTES))
        codeword = bytes(codec.encode(data))
        word = bytes(corrupt(rng, codeword, rng.sample(range(length), rng.randrange(rs_t + 1, nsym + 1))))
        if only_omega_rejects(word, rs_t):
            sent.append(codeword)
            received.append(word)
            categories.append(("omega", sum(a != b for a, b in zip(word, codeword))))
            found += 1

    # words built from their key equation, for T of 4 and more where the search finds none
    for _ in range(args.omega_built):
        data = bytes(rng.randrange(256) for _ in range(DATA_BYTES))
        codeword = bytes(codec.encode(data))
        word = bytearray(codeword)
        for position, value in omega_error(rng, rs_t, length).items():
            word[position] ^= value
        if not only_omega_rejects(bytes(word), rs_t):
            sys.exit("built word is not rejected by the omega degree alone at T %d" % rs_t)
        try:
            codec.decode(bytearray(word))
            sys.exit("reedsolo corrects a built omega word at T %d" % rs_t)
        except reedsolo.ReedSolomonError:
            pass
        sent.append(codeword)
        received.append(bytes(word))
        categories.append(("omega", sum(a != b for a, b in zip(word, codeword))))

    decoded, counts = code.decode(field(np.array([list(r) for r in received])), output="codeword",
                                  errors=True)
    decoded = np.array(decoded).astype(np.uint8)

    lines = []
    for index, (category, errors) in enumerate(categories):
        correctable = int(counts[index]) >= 0
        if category == "omega" and correctable:
            sys.exit("galois corrects an omega word at T %d" % rs_t)
        word = bytes(decoded[index]) if correctable else received[index]
        if errors <= rs_t:
            if not correctable or word != sent[index]:
                sys.exit("galois failed %d errors at T %d" % (errors, rs_t))
            if bytes(codec.decode(bytearray(received[index]))[1]) != sent[index]:
                sys.exit("reedsolo failed %d errors at T %d" % (errors, rs_t))
        lines.append("D %s %d %s %d %s" % (category, errors, received[index].hex(), int(correctable),
                                           word.hex()))

    with open(args.out, "w") as handle:
        options = " ".join(arg for arg in sys.argv[1:] if arg not in ("--out", args.out))
        handle.write("# generated by dv/unit/rsdec/gen_vectors.py %s, not for editing\n" % options)
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
