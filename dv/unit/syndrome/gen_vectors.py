#!/usr/bin/env python3
"""Reed-Solomon vectors for the syndrome and key-store tests.

Codewords come from reedsolo's RSCodec(2T, fcr=1, prim=0x11d, generator=2).
Syndromes are taken from reedsolo and checked against an evaluation in galois.
A key-store record is expected to load as galois's shortened ReedSolomon decode
(alpha = 2, first root alpha^1) gives it, or to fail where galois fails.

Repair-area images hold four slots of 16 words. Their expected slot states and
boot outcome follow the interface specification's rules for the OTP repair
slots, with galois deciding each sealed record.

PUF records carry a random secret as their data bytes. Each is expected to be
decided as galois decides it, with galois's count of corrected bytes and the
error values as the difference between the record and galois's codeword.
"""
import argparse
import random
import sys

import galois
import numpy as np
import reedsolo

FIELD_POLY = 0x11D
DATA_BYTES = 32
SLOTS = 4
SLOT_WORDS = 16
SEAL_THRESHOLD = 24
seed_vectors = 0x5EED_0A11
seed_repair = 0x5107_BA5E
seed_puf_records = 0x5EC2_E7ED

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


def decode_count(code, record):
    word, count = code.decode(field(list(record)), output="codeword", errors=True)
    if int(count) < 0:
        return 1, 0, bytes(record)
    return 0, int(count), bytes(np.array(word).astype(np.uint8))


def puf_lines(rng, codec, code, rs_t, copies):
    """Records of 0 to T + 1 errors anywhere, errors in parity bytes only, and 5 to 2T errors."""
    length = DATA_BYTES + 2 * rs_t
    cases = [("any", errors) for errors in range(rs_t + 2) for _ in range(copies)]
    cases += [("parity", errors) for errors in range(1, rs_t + 1)]
    cases += [("any", errors) for errors in range(rs_t + 2, 2 * rs_t + 1)]
    lines = []
    for kind, errors in cases:
        secret = bytes(rng.randrange(256) for _ in range(DATA_BYTES))
        record = bytearray(codec.encode(secret))
        positions = range(DATA_BYTES, length) if kind == "parity" else None
        damaged = corrupt(rng, record, errors, positions)
        bad, count, word = decode_count(code, damaged)
        if errors <= rs_t and (bad or count != errors or word != bytes(record)):
            sys.exit("galois did not correct %d errors" % errors)
        fixes = bytes(length) if bad else bytes(a ^ b for a, b in zip(damaged, word))
        lines.append("U %s %d %d %s" % (bytes(damaged).hex(), bad, count, fixes.hex()))
    return lines


def key_record(rng, codec):
    data = bytes(rng.randrange(256) for _ in range(16)) + bytes(16)
    return bytearray(codec.encode(data))


def device_record(rng, codec):
    lifecycle = rng.randrange(4)
    data = bytes(rng.randrange(256) for _ in range(8)) + bytes([lifecycle]) + bytes(23)
    return bytearray(codec.encode(data))


def record_words(record):
    padded = bytes(record) + bytes(-len(record) % 4)
    return [int.from_bytes(padded[i:i + 4], "big") for i in range(0, len(padded), 4)]


def repair_record(rng, codec, entries):
    data = bytes(rng.randrange(256) for _ in range(2 * entries))
    return bytearray(codec.encode(data + bytes(DATA_BYTES - len(data))))


def seal_word(rng, cleared):
    word = 0xFFFFFFFF
    for bit in rng.sample(range(32), cleared):
        word &= ~(1 << bit)
    return word


class RepairImage:
    """Four slots built from named kinds, with the outcome the specification gives them."""

    def __init__(self, rng, codec, code, entries, nsym):
        self.rng = rng
        self.codec = codec
        self.code = code
        self.entries = entries
        self.nsym = nsym
        self.words = [[0] * SLOT_WORDS for _ in range(SLOTS)]

    def put_record(self, slot, record, count=None):
        words = record_words(record)
        for index, word in enumerate(words[:count]):
            self.words[slot][index] = word

    def fill(self, slot, kind):
        rng, nsym = self.rng, self.nsym
        record = repair_record(rng, self.codec, self.entries)
        length = len(record)
        if kind == "blank":
            return
        if kind == "sealed":
            self.put_record(slot, record)
        elif kind == "sealed_corrected":
            self.put_record(slot, corrupt(rng, record, rng.randrange(1, nsym // 2 + 1)))
        elif kind == "sealed_limit":
            self.put_record(slot, corrupt(rng, record, nsym // 2, range(DATA_BYTES)))
        elif kind == "sealed_parity":
            self.put_record(slot, corrupt(rng, record, rng.randrange(1, nsym // 2 + 1), range(DATA_BYTES, length)))
        elif kind == "sealed_bad":
            while True:
                damaged = corrupt(rng, record, rng.randrange(nsym // 2 + 1, nsym + 3))
                if decode(self.code, damaged)[0]:
                    break
            self.put_record(slot, damaged)
        elif kind == "sealed_padded":
            self.put_record(slot, record)
            for index in range((length + 3) // 4, SLOT_WORDS - 1):
                self.words[slot][index] = rng.getrandbits(32)
        elif kind == "torn_partial":
            self.put_record(slot, record, rng.randrange(1, (length + 3) // 4 + 1))
            return
        elif kind == "torn_unsealed":
            self.put_record(slot, record)
            return
        elif kind == "torn_weak_seal":
            self.put_record(slot, record)
            self.words[slot][SLOT_WORDS - 1] = seal_word(rng, rng.randrange(9, 32))
            return
        elif kind == "torn_seal_only":
            self.words[slot][SLOT_WORDS - 1] = seal_word(rng, 32 - SEAL_THRESHOLD + 1)
            return
        else:
            raise ValueError(kind)
        self.words[slot][SLOT_WORDS - 1] = seal_word(rng, rng.randrange(0, 32 - SEAL_THRESHOLD + 1))

    def slot_record(self, slot):
        data = b"".join(word.to_bytes(4, "big") for word in self.words[slot])
        return bytearray(data[:DATA_BYTES + self.nsym])

    def expected(self):
        states = []
        for slot in range(SLOTS):
            seal = self.words[slot][SLOT_WORDS - 1]
            if bin(seal).count("1") >= SEAL_THRESHOLD:
                states.append(1)
            elif any(self.words[slot]):
                states.append(2)
            else:
                states.append(0)
        chosen, fault, entries = -1, 0, bytes(2 * self.entries)
        for slot in reversed(range(SLOTS)):
            if states[slot] != 1:
                continue
            bad, word = decode(self.code, self.slot_record(slot))
            if bad:
                fault = 1
                continue
            chosen, entries = slot, word[:2 * self.entries]
            break
        return states, chosen, fault, entries

    def line(self, keys):
        states, chosen, fault, entries = self.expected()
        area = "".join("%08x" % word for slot in self.words for word in slot)
        return "R %s %s %s %d %d %s" % (" ".join(bytes(r).hex() for r in keys), area,
                                         "".join(str(state) for state in states), chosen, fault, entries.hex())


# slot kinds of the directed images, slot 0 first
DIRECTED_IMAGES = [
    ["blank", "blank", "blank", "blank"],
    ["sealed", "blank", "blank", "blank"],
    ["sealed", "sealed", "sealed", "sealed"],
    ["sealed", "sealed", "torn_partial", "blank"],
    ["blank", "blank", "sealed", "sealed_bad"],
    ["sealed_bad", "sealed_bad", "sealed_bad", "sealed_bad"],
    ["torn_partial", "torn_unsealed", "torn_weak_seal", "torn_seal_only"],
    ["sealed_limit", "sealed_corrected", "sealed_parity", "blank"],
    ["sealed", "sealed_bad", "torn_unsealed", "sealed_bad"],
    ["sealed_corrected", "sealed_padded", "sealed_bad", "sealed"],
    ["sealed_limit", "blank", "blank", "blank"],
]

SLOT_KINDS = ["blank", "sealed", "sealed_corrected", "sealed_limit", "sealed_parity", "sealed_bad",
              "sealed_padded", "torn_partial", "torn_unsealed", "torn_weak_seal", "torn_seal_only"]


def repair_lines(rng, codec, code, entries, nsym, randoms):
    lines = []
    layouts = DIRECTED_IMAGES + [[rng.choice(SLOT_KINDS) for _ in range(SLOTS)] for _ in range(randoms)]
    for kinds in layouts:
        image = RepairImage(rng, codec, code, entries, nsym)
        for slot, kind in enumerate(kinds):
            image.fill(slot, kind)
        keys = [key_record(rng, codec), key_record(rng, codec), device_record(rng, codec)]
        lines.append(image.line(keys))

    # clean records for the test to program into blank slots
    for _ in range(2):
        record = repair_record(rng, codec, entries)
        lines.append("P %s %s" % (bytes(record).hex(), bytes(record[:2 * entries]).hex()))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rs-t", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--codewords", type=int, default=200)
    parser.add_argument("--images", type=int, default=40)
    parser.add_argument("--entries", type=int, required=True)
    parser.add_argument("--repair-images", type=int, default=30)
    parser.add_argument("--puf-copies", type=int, default=6)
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

    lines += repair_lines(random.Random(seed_repair + args.rs_t), codec, code, args.entries, nsym,
                          args.repair_images)
    lines += puf_lines(random.Random(seed_puf_records + args.rs_t), codec, code, args.rs_t, args.puf_copies)

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
