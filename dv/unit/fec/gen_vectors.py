#!/usr/bin/env python3
"""Codec vectors for the fec unit test.

Codewords come from galois and the CRC from zlib. The expected decoder
result is computed here from the syndromes with galois arithmetic, so the
testbench never compares the design against itself.
"""

import argparse
import itertools
import pathlib
import random
import zlib

import galois
import numpy as np

FLIT_BYTES = 256
CODEWORDS = 8
CW_SYMBOLS = 32
CW_DATA = 29
CRC_BYTE = 228
CHECK_BYTE = 232
VIRAL_BYTE, VIRAL_MASK = 1, 0x40
MAX_BURST = 57

CW_CLEAN, CW_CORRECTED, CW_UNCORRECTABLE = 0, 1, 2

RS = galois.ReedSolomon(255, 252, c=0)
GF = RS.field
ALPHA = GF.primitive_element


def check_code():
    """Fail early if galois does not give the code the design is built for."""
    assert GF.irreducible_poly == galois.Poly.Int(0x11D)
    assert int(ALPHA) == 2
    expected = galois.Poly.Roots(GF([1, 2, 4]))
    assert RS.generator_poly == expected, RS.generator_poly
    assert RS.d == 4


def symbols(flit, cw):
    return [flit[CODEWORDS * p + cw] for p in range(CW_SYMBOLS)]


def encode(flit):
    """Fill the CRC and the check bytes of a flit whose bytes 0..227 are set."""
    out = bytearray(flit)
    out[CRC_BYTE:CHECK_BYTE] = zlib.crc32(bytes(out[:CRC_BYTE])).to_bytes(4, "little")
    messages = GF([[out[CODEWORDS * p + cw] for p in range(CW_DATA)] for cw in range(CODEWORDS)])
    codewords = RS.encode(messages)
    assert codewords.shape == (CODEWORDS, CW_SYMBOLS)
    for cw in range(CODEWORDS):
        for p in range(CW_DATA, CW_SYMBOLS):
            out[CODEWORDS * p + cw] = int(codewords[cw][p])
    return out


def random_flit(rng):
    flit = bytearray(rng.getrandbits(8) for _ in range(FLIT_BYTES))
    flit[VIRAL_BYTE] &= ~VIRAL_MASK & 0xFF
    flit[CRC_BYTE:] = bytes(FLIT_BYTES - CRC_BYTE)
    return encode(flit)


# S_k = r(alpha^k) with position p the coefficient of x^(31-p), as a matrix
SYNDROME_MATRIX = GF([[ALPHA ** (k * (CW_SYMBOLS - 1 - p)) for k in range(3)] for p in range(CW_SYMBOLS)])


def syndromes(flit):
    received = GF([symbols(flit, cw) for cw in range(CODEWORDS)])
    return [[int(v) for v in row] for row in received @ SYNDROME_MATRIX]


def check_syndromes():
    """The matrix form must agree with galois's own polynomial evaluation."""
    flit = bytearray(random.Random(0).getrandbits(8) for _ in range(FLIT_BYTES))
    for cw, row in enumerate(syndromes(flit)):
        poly = galois.Poly(GF(symbols(flit, cw)))
        assert row == [int(poly(ALPHA**k)) for k in range(3)]


def decode_cw(s):
    """Decoding rule of the code from the syndromes: (status, position, value)."""
    if s == [0, 0, 0]:
        return CW_CLEAN, None, 0
    s0, s1, s2 = (GF(v) for v in s)
    if 0 not in s and s1 * s1 == s0 * s2:
        exponent = int(np.log(s1 / s0))
        if exponent < CW_SYMBOLS:
            return CW_CORRECTED, CW_SYMBOLS - 1 - exponent, int(s0)
    return CW_UNCORRECTABLE, None, 0


def physical_lane(position, lane_map):
    lanes = [lane for lane in range(8) if lane_map >> lane & 1]
    logical = position % len(lanes)
    return lanes[logical]


def expect(received, lane_map):
    """Expected corrected flit and report fields of the decoder."""
    out = bytearray(received)
    status, pos, lane = [], [], []
    syn = syndromes(received)
    for cw in range(CODEWORDS):
        state, position, value = decode_cw(syn[cw])
        status.append(state)
        if state == CW_CORRECTED:
            out[CODEWORDS * position + cw] ^= value
            pos.append(position)
            lane.append(physical_lane(position, lane_map))
        else:
            pos.append(0)
            lane.append(0)
    report = 0
    for cw in reversed(range(CODEWORDS)):
        report = report << 2 | status[cw]
    for cw in reversed(range(CODEWORDS)):
        for k in reversed(range(3)):
            report = report << 8 | syn[cw][k]
    for cw in reversed(range(CODEWORDS)):
        report = report << 5 | pos[cw]
    for cw in reversed(range(CODEWORDS)):
        report = report << 3 | lane[cw]
    uncorrectable = int(CW_UNCORRECTABLE in status)
    crc_bad = int(zlib.crc32(bytes(out[:CRC_BYTE])) != int.from_bytes(out[CRC_BYTE:CHECK_BYTE], "little"))
    return out, uncorrectable, report, status, crc_bad


def hexflit(flit):
    return f"{int.from_bytes(bytes(flit), 'little'):0512x}"


def x4_map(rng):
    return sum(1 << lane for lane in rng.sample(range(8), 4))


class DecoderVectors:
    def __init__(self):
        self.lines = []
        self.counts = {}

    def add(self, kind, clean, received, lane_map, want=None):
        out, unc, report, status, crc_bad = expect(received, lane_map)
        if want == "corrected":
            assert not unc and out == clean, kind
        elif want == "detected":
            assert unc, kind
        elif want == "miscorrected":
            assert not unc and out != clean and crc_bad, kind
        self.counts[kind] = self.counts.get(kind, 0) + 1
        self.lines.append(f"{lane_map:02x} {hexflit(received)} {hexflit(out)} {unc} {report:068x} {crc_bad}")


def lane_bytes(width, logical, word):
    """Flit bytes of one lane word in lane order. At x8 a word is a beat, at x4 half a beat."""
    base = 64 * word if width == 8 else 32 * word
    return [base + 8 * logical + k for k in range(8)]


def burst_flits(rng, dec, width, lane_map, logical, offset, length, word, words_per_flit):
    """Apply a burst on one lane's bit stream, bit 0 of a byte first, possibly over two flits."""
    pattern = [1] + [rng.getrandbits(1) for _ in range(length - 2)] + ([1] if length > 1 else [])
    flits = [random_flit(rng), random_flit(rng)]
    received = [bytearray(f) for f in flits]
    for index, bit in enumerate(pattern):
        stream_bit = 64 * word + offset + index
        flit_index, stream_bit = divmod(stream_bit, 64 * words_per_flit)
        byte = lane_bytes(width, logical, stream_bit // 64)[(stream_bit % 64) // 8]
        received[flit_index][byte] ^= bit << (stream_bit % 8)
    straddle = received[1] != flits[1]
    kind = f"burst_x{width}" + ("_straddle" if straddle else "")
    dec.add(kind, flits[0], received[0], lane_map, "corrected")
    if straddle:
        dec.add(kind, flits[1], received[1], lane_map, "corrected")


def weight4_codeword(positions):
    """A codeword of the shortened code nonzero at exactly four given positions."""
    h = GF([[ALPHA ** (k * (CW_SYMBOLS - 1 - p)) for p in positions] for k in range(3)])
    null = h.null_space()
    assert null.shape[0] == 1 and np.all(null[0] != 0)
    return [int(v) for v in null[0]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    check_code()
    check_syndromes()
    args.out.mkdir(parents=True, exist_ok=True)

    # encoder, random flits and the corner patterns
    enc = [random_flit(rng) for _ in range(200)]
    for fill in (0x00, 0xFF):
        flit = bytearray([fill] * FLIT_BYTES)
        flit[CRC_BYTE:] = bytes(FLIT_BYTES - CRC_BYTE)
        flit[VIRAL_BYTE] &= ~VIRAL_MASK & 0xFF
        enc.append(encode(flit))
    (args.out / "enc.txt").write_text("".join(hexflit(f) + "\n" for f in enc))

    # viral correction
    viral = []
    for flit in enc[:50]:
        flagged = bytearray(flit)
        flagged[VIRAL_BYTE] |= VIRAL_MASK
        flagged[CRC_BYTE:] = bytes(FLIT_BYTES - CRC_BYTE)
        viral.append(f"{hexflit(flit)} {hexflit(encode(flagged))}\n")
    (args.out / "viral.txt").write_text("".join(viral))

    dec = DecoderVectors()
    full = 0xFF

    # clean flits
    for flit in enc[:60]:
        dec.add("clean", flit, flit, rng.choice([full, x4_map(rng)]), "corrected")

    # every single-symbol error, at x8 and under a random x4 map
    for lane_map in (full, None):
        for cw, p in itertools.product(range(CODEWORDS), range(CW_SYMBOLS)):
            flit = random_flit(rng)
            received = bytearray(flit)
            received[CODEWORDS * p + cw] ^= rng.randrange(1, 256)
            dec.add("single", flit, received, lane_map or x4_map(rng), "corrected")

    # one error in every codeword at once
    for _ in range(40):
        flit = random_flit(rng)
        received = bytearray(flit)
        for cw in range(CODEWORDS):
            received[CODEWORDS * rng.randrange(CW_SYMBOLS) + cw] ^= rng.randrange(1, 256)
        dec.add("single_all_cw", flit, received, rng.choice([full, x4_map(rng)]), "corrected")

    # single-lane bursts at every bit offset of every lane, the longest at every offset
    for width, words_per_flit in ((8, 4), (4, 8)):
        for logical in range(width):
            for offset in range(64):
                lane_map = full if width == 8 else x4_map(rng)
                length = MAX_BURST if offset % 2 == 0 else rng.randint(1, MAX_BURST)
                word = rng.randrange(words_per_flit - 1)
                burst_flits(rng, dec, width, lane_map, logical, offset, length, word, words_per_flit)
        # bursts over the flit boundary
        for logical in range(width):
            for _ in range(4):
                lane_map = full if width == 8 else x4_map(rng)
                offset = rng.randrange(64 - MAX_BURST + 1, 64)
                burst_flits(rng, dec, width, lane_map, logical, offset, MAX_BURST, words_per_flit - 1, words_per_flit)

    # two symbol errors in one codeword, always detected
    for _ in range(150):
        flit = random_flit(rng)
        received = bytearray(flit)
        cw = rng.randrange(CODEWORDS)
        for p in rng.sample(range(CW_SYMBOLS), 2):
            received[CODEWORDS * p + cw] ^= rng.randrange(1, 256)
        dec.add("double", flit, received, rng.choice([full, x4_map(rng)]), "detected")

    # three symbol errors in one codeword, mostly detected
    for _ in range(150):
        flit = random_flit(rng)
        received = bytearray(flit)
        cw = rng.randrange(CODEWORDS)
        for p in rng.sample(range(CW_SYMBOLS), 3):
            received[CODEWORDS * p + cw] ^= rng.randrange(1, 256)
        dec.add("triple", flit, received, rng.choice([full, x4_map(rng)]))

    # Three of the four symbols of a weight-4 codeword: the decoder lands on
    # the wrong codeword, and only the CRC can tell.
    for _ in range(150):
        flit = random_flit(rng)
        cw = rng.randrange(CODEWORDS)
        positions = sorted(rng.sample(range(CW_SYMBOLS), 4))
        scale = rng.randrange(1, 256)
        values = [int(GF(v) * GF(scale)) for v in weight4_codeword(positions)]
        spared = rng.randrange(4)
        received = bytearray(flit)
        for index, p in enumerate(positions):
            if index != spared:
                received[CODEWORDS * p + cw] ^= values[index]
        dec.add("miscorrected", flit, received, rng.choice([full, x4_map(rng)]), "miscorrected")

    (args.out / "dec.txt").write_text("".join(line + "\n" for line in dec.lines))
    summary = ", ".join(f"{kind} {count}" for kind, count in sorted(dec.counts.items()))
    print(f"{len(enc)} encoder, {len(viral)} viral and {len(dec.lines)} decoder vectors ({summary})")


if __name__ == "__main__":
    main()
