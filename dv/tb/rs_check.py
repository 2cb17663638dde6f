#!/usr/bin/env python3
import functools
import sys

import galois
import numpy
import reedsolo

FIELD = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)


# one codec and one decoder per RS_T, because building a galois decoder
# dominates the run time
@functools.lru_cache(maxsize=None)
def reedsolo_codec(rs_t):
    return reedsolo.RSCodec(2 * rs_t, fcr=1, prim=0x11D, generator=2)


@functools.lru_cache(maxsize=None)
def galois_code(rs_t):
    return galois.ReedSolomon(255, 255 - 2 * rs_t, field=FIELD, c=1)


def reedsolo_decode(rs_t, received):
    codec = reedsolo_codec(rs_t)
    try:
        return bytes(codec.decode(bytearray(received))[1])
    except reedsolo.ReedSolomonError:
        return None


# the shortened code is the full-length code with leading zero data bytes
def galois_decode(rs_t, received):
    code = galois_code(rs_t)
    corrected, errors = code.decode(FIELD(list(received)), output="codeword", errors=True)
    if errors < 0:
        return None
    return bytes(numpy.array(corrected, dtype=numpy.uint8))


# the model's decision and word against both references
def check_decode(rs_t, received, result, decoded):
    expected = reedsolo_decode(rs_t, received)
    if galois_decode(rs_t, received) != expected:
        return "reedsolo and galois disagree"
    if result == "failed":
        if decoded != received:
            return "model changed a record it could not decode"
        return "model fails a record the references decode" if expected is not None else None
    if result != "corrected":
        return f"unknown result {result}"
    if expected is None:
        return "model decodes a record the references fail"
    return "model decodes to another word" if decoded != expected else None


passed = failed = 0
with open(sys.argv[1]) as records:
    for line in records:
        fields = line.split()
        if len(fields) == 5 and fields[0] == "decode":
            rs_t = int(fields[1])
            problem = check_decode(rs_t, bytes.fromhex(fields[2]), fields[3], bytes.fromhex(fields[4]))
            if problem is None:
                passed += 1
            else:
                print(f"{problem} at RS_T {rs_t}: {fields[2]}")
                failed += 1
            continue
        if len(fields) == 3 and fields[0] == "uncorrectable":
            rs_t = int(fields[1])
            received = bytes.fromhex(fields[2])
            if reedsolo_decode(rs_t, received) is None and galois_decode(rs_t, received) is None:
                passed += 1
            else:
                print(f"corrupted record decodes at RS_T {rs_t}: {fields[2]}")
                failed += 1
            continue
        if len(fields) == 4 and fields[0] == "correctable":
            rs_t = int(fields[1])
            received = bytes.fromhex(fields[2])
            codeword = bytes.fromhex(fields[3])
            if reedsolo_decode(rs_t, received) == codeword and galois_decode(rs_t, received) == codeword:
                passed += 1
            else:
                print(f"corrupted record does not decode to its codeword at RS_T {rs_t}: {fields[2]}")
                failed += 1
            continue
        if len(fields) != 3:
            print(f"unparsed line: {line.strip()}")
            failed += 1
            continue
        rs_t = int(fields[0])
        data = bytes.fromhex(fields[1])
        codeword = bytes.fromhex(fields[2])
        if bytes(reedsolo_codec(rs_t).encode(data)) == codeword:
            passed += 1
        else:
            print(f"record mismatch at RS_T {rs_t}: {fields[1]}")
            failed += 1
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed or not passed else 0)
