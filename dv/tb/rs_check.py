#!/usr/bin/env python3
import sys

import reedsolo

passed = failed = 0
with open(sys.argv[1]) as records:
    for line in records:
        fields = line.split()
        if len(fields) == 3 and fields[0] == "uncorrectable":
            rs_t = int(fields[1])
            codec = reedsolo.RSCodec(2 * rs_t, fcr=1, prim=0x11D, generator=2)
            try:
                codec.decode(bytearray.fromhex(fields[2]))
                print(f"corrupted record decodes at RS_T {rs_t}")
                failed += 1
            except reedsolo.ReedSolomonError:
                passed += 1
            continue
        if len(fields) != 3:
            print(f"unparsed line: {line.strip()}")
            failed += 1
            continue
        rs_t = int(fields[0])
        data = bytes.fromhex(fields[1])
        codeword = bytes.fromhex(fields[2])
        codec = reedsolo.RSCodec(2 * rs_t, fcr=1, prim=0x11D, generator=2)
        if bytes(codec.encode(data)) == codeword:
            passed += 1
        else:
            print(f"record mismatch at RS_T {rs_t}: {fields[1]}")
            failed += 1
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed or not passed else 0)
