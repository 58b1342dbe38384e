#!/usr/bin/env python3
"""Chunks for the hh_deq_chunk unit testbench, with the decoded elements and flags that the
arithmetic specification gives for them."""

import argparse
import pathlib
import random
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hh_params import P  # noqa: E402

DOT = 128
DTYPE_BF16 = P["DTYPE_BF16"]
DTYPE_FP8 = P["DTYPE_FP8"]
DTYPE_INT8 = P["DTYPE_INT8"]
DTYPE_FP4 = P["DTYPE_FP4"]
BFMT_MX = P["BFMT_MX"]
BFMT_NV = P["BFMT_NV"]
DEC_MAG_W = P["DEC_MAG_W"]
DEC_EXP_W = P["DEC_EXP_W"]
DEC_W = P["DEC_W"]
LIMIT = Fraction(2) ** 128  # a folded element at or above it is flagged


# SPECIFICATION RULES
# Element decode and block-scale fold, as the arithmetic specification tables them.
def decode(dtype, code):
    """(sign, mag, exp, non-finite) of one element before any block scale."""
    if dtype == DTYPE_FP8:
        e, m = (code >> 3) & 15, code & 7
        return code >> 7, (int(e != 0) << 3) | m, max(e, 1) - 10, (code & 0x7F) == 0x7F
    if dtype == DTYPE_INT8:
        value = code - 256 if code >= 128 else code
        return int(value < 0), abs(value), 0, False
    if dtype == DTYPE_BF16:
        e, m = (code >> 7) & 255, code & 127
        return code >> 15, (int(e != 0) << 7) | m, max(e, 1) - 134, e == 255
    e, m = (code >> 1) & 3, code & 1
    return (code >> 3) & 1, (int(e != 0) << 1) | m, max(e, 1) - 2, False


def scale_fields(bfmt, code):
    """(sign, mag, exp, NaN) of a block scale in the element format."""
    if bfmt == BFMT_MX:
        return 0, 1, code - 127, code == 255
    return decode(DTYPE_FP8, code)


def fold(element, scale, bfmt):
    sign, mag, exp, _ = element
    scale_sign, scale_mag, scale_exp, _ = scale
    if bfmt == BFMT_MX:
        return sign, mag, exp + scale_exp
    return sign ^ scale_sign, mag * scale_mag, exp + scale_exp


# INDEPENDENT VALUES
# The value of every code through ml_dtypes, to check the fields above against.
FP4_VALUES = [Fraction(float(v)) for v in
              np.arange(16, dtype=np.uint8).view(ml_dtypes.float4_e2m1fn)]
FP8_VALUES = np.arange(256, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)
E8M0_VALUES = np.arange(256, dtype=np.uint8).view(ml_dtypes.float8_e8m0fnu).astype(np.float64)


def scale_value(bfmt, code):
    value = float(E8M0_VALUES[code] if bfmt == BFMT_MX else FP8_VALUES[code])
    return None if np.isnan(value) else Fraction(value)


def field_value(sign, mag, exp):
    return (-1) ** sign * mag * Fraction(2) ** exp


# CHUNKS
def pack(words, width):
    value = 0
    for i, word in enumerate(words):
        value |= int(word) << (i * width)
    return value


class Writer:
    def __init__(self, rng, path):
        self.rng = rng
        self.handle = open(path, "w")
        self.count = 0
        self.flagged = 0
        self.over = 0

    def chunk(self, dtype, codes, bfmt=BFMT_MX, scales=None, narrow=False):
        """Writes one chunk of DOT codes, with up to eight block-scale bytes."""
        rng = self.rng
        scales = list(scales or [])
        scales += [rng.randrange(256) for _ in range(8 - len(scales))]
        block = 16 if bfmt == BFMT_NV else 32
        used_bytes = DOT // block // (2 if narrow else 1)
        elements = []
        flag = False
        for i, code in enumerate(codes):
            element = decode(dtype, code)
            if dtype != DTYPE_FP4:
                elements.append(element[:3])
                flag |= element[3]
                continue
            byte = i // block
            scale = scale_fields(bfmt, scales[byte])
            folded = fold(element, scale, bfmt)
            elements.append(folded)
            if byte >= used_bytes:
                continue
            flag |= scale[3]
            value = scale_value(bfmt, scales[byte])
            if value is None:
                continue
            exact = FP4_VALUES[code] * value
            assert field_value(*folded) == exact, (code, scales[byte], folded)
            if abs(exact) >= LIMIT:
                flag = True
                self.over += 1
        for sign, mag, exp in elements:
            assert 0 <= mag < 1 << DEC_MAG_W and -(1 << (DEC_EXP_W - 1)) <= exp < 1 << (DEC_EXP_W - 1)
        if dtype != DTYPE_FP4:
            # Independent check of the other formats
            for code, (sign, mag, exp), nonfinite in zip(codes, elements,
                                                         (decode(dtype, c)[3] for c in codes)):
                if nonfinite:
                    continue
                if dtype == DTYPE_FP8:
                    want = Fraction(float(FP8_VALUES[code]))
                elif dtype == DTYPE_BF16:
                    want = Fraction(float(np.array([code], np.uint16).view(ml_dtypes.bfloat16)[0]))
                else:
                    want = Fraction(code - 256 if code >= 128 else code)
                assert field_value(sign, mag, exp) == want, (dtype, code)

        # Bits that carry no code are random, because hh_deq must ignore them.
        if dtype in (DTYPE_BF16, DTYPE_FP4):
            width = 16
            words = codes if dtype == DTYPE_BF16 else [
                c | (rng.randrange(1 << 12) << 4) for c in codes]
            data = pack(words, width)
        else:
            data = pack(codes, 8) | (rng.getrandbits(DOT * 8) << (DOT * 8))
        dec_mask = (1 << DEC_EXP_W) - 1
        expected = pack(((s << P["DEC_SIGN_BIT"]) | ((e & dec_mask) << P["DEC_EXP_LSB"])
                         | (m << P["DEC_MAG_LSB"]) for s, m, e in elements), DEC_W)
        gap = rng.choice((0, 0, 0, 0, 1, 3))
        self.handle.write("C %d %d %d %d %x %x %x %d\n" % (
            gap, dtype, bfmt, int(narrow), data, pack(scales, 8), expected, int(flag)))
        self.count += 1
        self.flagged += int(flag)

    def close(self):
        self.handle.close()


def exhaustive(w):
    """Every FP4 code under every E8M0 and every E4M3 scale code, every FP8 and INT8 code,
    and every BF16 exponent with its edge codes."""
    rng = w.rng
    fp4_codes = list(range(16))

    # MX: four blocks of 32 per chunk, each block every code twice, reversed the second time
    for first in range(0, 256, 4):
        codes = []
        for _ in range(4):
            codes += fp4_codes + fp4_codes[::-1]
        w.chunk(DTYPE_FP4, codes, BFMT_MX, [first, first + 1, first + 2, first + 3])
    # NV: eight blocks of 16 per chunk
    for first in range(0, 256, 8):
        w.chunk(DTYPE_FP4, fp4_codes * 8, BFMT_NV, list(range(first, first + 8)))

    # The flag of one element or scale alone: every code under the MX scales near the top and
    # every special NV scale, in one block of a chunk whose other blocks stay small.
    for bfmt, codes_of_scale in ((BFMT_MX, range(249, 256)), (BFMT_NV, (0x00, 0x80, 0x7F, 0xFF,
                                                                        0x7E, 0xFE, 0x01, 0x81))):
        blocks = 4 if bfmt == BFMT_MX else 8
        for scale in codes_of_scale:
            for code in fp4_codes:
                block = rng.randrange(blocks)
                size = DOT // blocks
                codes = [0] * DOT
                codes[block * size + rng.randrange(size)] = code
                scales = [127 if bfmt == BFMT_MX else 0x38] * blocks
                scales[block] = scale
                w.chunk(DTYPE_FP4, codes, bfmt, scales)

    # Unused scale bytes at d = 64 hold NaN codes and must not flag.
    for bfmt in (BFMT_MX, BFMT_NV):
        blocks = 4 if bfmt == BFMT_MX else 8
        for _ in range(4):
            codes = [rng.randrange(16) for _ in range(DOT // 2)] + [0] * (DOT // 2)
            scales = [rng.randrange(0, 240) & (0xFF if bfmt == BFMT_MX else 0x77)
                      for _ in range(blocks // 2)]
            scales += [0xFF] * (8 - len(scales))
            w.chunk(DTYPE_FP4, codes, bfmt, scales, narrow=True)

    # Nor may elements 64 and above under unused scale bytes that would take them
    # to 2^128 or more
    for bfmt, scales in ((BFMT_MX, [127, 127, 254, 254]), (BFMT_NV, [0x38] * 4 + [0x7E] * 4)):
        for upper in (0, 7):
            codes = [1] * (DOT // 2) + [upper] * (DOT // 2)
            w.chunk(DTYPE_FP4, codes, bfmt, scales + [0] * (8 - len(scales)), narrow=True)

    # Other cache types, with random block-scale bytes that must be ignored
    for dtype in (DTYPE_FP8, DTYPE_INT8):
        for half in range(2):
            codes = list(range(half * DOT, half * DOT + DOT))
            rng.shuffle(codes)
            w.chunk(dtype, codes, rng.choice((BFMT_MX, BFMT_NV)), [0xFF] * 8)
    bf16_codes = []
    for exponent in range(256):
        for sign in range(2):
            for mantissa in (0, 1, 0x40, 0x7F):
                bf16_codes.append((sign << 15) | (exponent << 7) | mantissa)
    for first in range(0, len(bf16_codes), DOT):
        w.chunk(DTYPE_BF16, bf16_codes[first:first + DOT], rng.choice((BFMT_MX, BFMT_NV)),
                [0xFF] * 8)


def random_chunks(w, count):
    """Random formats, codes and scales, chunk after chunk, so the type and block format change
    from one cycle to the next."""
    rng = w.rng
    for _ in range(count):
        kind = rng.randrange(6)
        if kind < 4:
            bfmt = BFMT_MX if kind < 2 else BFMT_NV
            narrow = rng.random() < 0.25
            codes = [rng.randrange(16) for _ in range(DOT)]
            if narrow:
                codes[DOT // 2:] = [0] * (DOT // 2)
            if rng.random() < 0.5:
                # Scales near the element range's ends
                pick = (lambda: rng.choice((0, 1, 2, 125, 126, 127, 128, 252, 253, 254))) \
                    if bfmt == BFMT_MX else (lambda: rng.choice((0x00, 0x01, 0x08, 0x7E, 0xFE,
                                                                 0x80, 0x38, 0xB8)))
                scales = [pick() for _ in range(8)]
            else:
                scales = [rng.randrange(256) for _ in range(8)]
            w.chunk(DTYPE_FP4, codes, bfmt, scales, narrow)
        elif kind == 4:
            w.chunk(rng.choice((DTYPE_FP8, DTYPE_INT8)), [rng.randrange(256) for _ in range(DOT)],
                    rng.randrange(2))
        else:
            w.chunk(DTYPE_BF16, [rng.randrange(1 << 16) for _ in range(DOT)], rng.randrange(2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", choices=("exhaustive", "random"), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2000)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    writer = Writer(random.Random(args.seed), out / "deq.txt")
    if args.test == "exhaustive":
        exhaustive(writer)
    else:
        random_chunks(writer, args.count)
    writer.close()
    print(f"{writer.count} chunks, {writer.flagged} flagged, {writer.over} elements at or "
          f"above 2^128")


if __name__ == "__main__":
    main()
