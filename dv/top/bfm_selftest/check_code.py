#!/usr/bin/env python3

import sys
import zlib

import galois
import numpy as np

FLIT_BYTES = 256
CRC_BYTE = 228
CHECK_BYTE = 232
CODEWORDS = 8
MIN_FLITS = 8


def main(path):
    field = galois.GF(2**8, irreducible_poly=0x11D)
    code = galois.ReedSolomon(255, 252, c=0, field=field)
    alpha = field.primitive_element
    expected_generator = galois.Poly([1], field=field)
    for power in range(3):
        expected_generator *= galois.Poly([1, alpha**power], field=field)
    if code.generator_poly != expected_generator:
        print(f"generator {code.generator_poly} is not {expected_generator}")
        return 1

    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if len(lines) < MIN_FLITS:
        print(f"{path}: {len(lines)} flits, at least {MIN_FLITS} needed")
        return 1

    failures = 0
    # byte i of a flit sits at bits 8i+7..8i of its line
    for number, line in enumerate(lines):
        flit = int(line, 16).to_bytes(FLIT_BYTES, "little")
        crc = int.from_bytes(flit[CRC_BYTE:CHECK_BYTE], "little")
        if crc != zlib.crc32(flit[:CRC_BYTE]):
            print(f"flit {number}: crc {crc:08x}, zlib gives {zlib.crc32(flit[:CRC_BYTE]):08x}")
            failures += 1
        for codeword in range(CODEWORDS):
            symbols = field(np.frombuffer(flit[codeword::CODEWORDS], dtype=np.uint8))
            encoded = code.encode(symbols[:29])
            if not np.array_equal(encoded, symbols):
                print(f"flit {number} codeword {codeword}: check {symbols[29:]}, galois gives {encoded[29:]}")
                failures += 1
    print(f"{len(lines)} flits checked, {failures} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print("usage: check_code.py FLITS.hex")
        sys.exit(2)
    sys.exit(main(sys.argv[1]))
