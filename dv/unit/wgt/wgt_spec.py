"""Weight items of a pass, row by row in exact fractions, from the arithmetic note."""

import pathlib
import struct
import sys
from fractions import Fraction

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import gen_pwl_tables  # noqa: E402
from hh_params import P  # noqa: E402

SIG_TABLE, EXP2_TABLE = gen_pwl_tables.committed_tables()

ONE = 1 << 24
TAKE_X = 11 * ONE
TAIL_X = -6 * ONE
DROP_X = -20 * ONE
X_LIMIT = 128 * ONE
L_MIN = -(1 << 31)
L_MAX = (1 << 31) - 1
LOG2E_Q20 = 1512775

FP32_MAX_BITS = 0x7F7FFFFF
FP32_ONE_BITS = 0x3F800000

OP_HOLD = P["OP_HOLD"]
OP_UPDATE = P["OP_UPDATE"]
OP_TAKE = P["OP_TAKE"]
OP_SCALE = P["OP_SCALE"]
OP_MERGE = P["OP_MERGE"]
OP_COPY = P["OP_COPY"]
FIN_EMPTY = 1 << P["FIN_EMPTY_BIT"]
FIN_POISON = 1 << P["FIN_POISON_BIT"]

# REGIONS OF x
DROP, SIGMOID, TAIL, TAKE = range(4)


# FP32


def fp32_value(bits):
    """Exact value of an FP32 word as an operand: subnormals read as zero, None if not finite."""
    exponent = (bits >> 23) & 0xFF
    if exponent == 0xFF:
        return None
    if exponent == 0:
        return Fraction(0)
    value = Fraction((1 << 23) | (bits & 0x7FFFFF)) * Fraction(2) ** (exponent - 150)
    return -value if bits >> 31 else value


def r32(exact):
    """FP32 word of an exact value, rounded once by the rule R32."""
    if exact == 0:
        return 0
    sign = 1 if exact < 0 else 0
    magnitude = abs(exact)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    mant = rne(scaled)
    if mant == 1 << 24:
        mant >>= 1
        exponent += 1
    if exponent > 127 or (exponent == 127 and mant > 0xFFFFFF):
        return (sign << 31) | FP32_MAX_BITS
    if exponent < -126:
        return 0
    return (sign << 31) | ((exponent + 127) << 23) | (mant & 0x7FFFFF)


def rne(value):
    """Integer nearest to a fraction, ties to even."""
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor & 1):
        return floor + 1
    return floor


def rne_shift(value, shift):
    """RNE(value / 2^shift) of a non-negative integer."""
    return rne(Fraction(value, 1 << shift))


def fix_fp32(value):
    """FP32 word of value * 2^-24, exact for 0 <= value <= 2^24."""
    return r32(Fraction(value, ONE))


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


# WEIGHT FUNCTIONS


def x_of(d_bits):
    """X(D) of an FP32 difference D."""
    value = fp32_value(d_bits)
    fixed = rne(value * ONE)
    return max(-X_LIMIT, min(X_LIMIT, fixed))


def sigmoid(x):
    """(W, Y) for -6 <= x <= 11."""
    seg = (x >> 20) + 96
    dx = (x >> 4) & 0xFFFF
    sig_base, sig_slope, lns_base, lns_slope = SIG_TABLE[seg]
    w = sig_base + ((sig_slope * dx + (1 << 13)) >> 14)
    y = lns_base + ((lns_slope * dx + (1 << 11)) >> 12)
    return w, y


def power_of_two(t):
    """(n, m, P) of 2^(t / 2^16): m * 2^(n - 23) and P = RNE(m * 2^(n + 1))."""
    n = t >> 16
    f = t & 0xFFFF
    base, slope = EXP2_TABLE[f >> 10]
    m = base + ((slope * (f & 0x3FF) + (1 << 7)) >> 8)
    assert (1 << 23) <= m < (1 << 24)
    return n, m, rne_shift(m, -(n + 1))


def tail(x):
    """Terms of the second-order tail for -20 <= x < -6, as a dict."""
    t1 = ((x >> 8) * LOG2E_Q20) >> 20
    t2 = 2 * t1 - (1 << 16)
    n1, m1, r = power_of_two(t1)
    n2, m2, q = power_of_two(t2)
    e1 = Fraction(m1) * Fraction(2) ** (n1 - 23)
    e2 = Fraction(m2) * Fraction(2) ** (n2 - 23)
    return {"n1": n1, "m1": m1, "e1": e1, "r": r, "n2": n2, "m2": m2, "e2": e2, "q": q,
            "w": r32(e1 - 2 * e2), "omw": fix_fp32(ONE - r + 2 * q), "lns": x - r + q}


def weights(x):
    """(region, w bits, 1 - w bits, ln sigma(x) in format L) of an argument."""
    if x > TAKE_X:
        return TAKE, FP32_ONE_BITS, 0, 0
    if x >= TAIL_X:
        w, y = sigmoid(x)
        return SIGMOID, fix_fp32(w), fix_fp32(ONE - w), y
    if x >= DROP_X:
        terms = tail(x)
        return TAIL, terms["w"], terms["omw"], terms["lns"]
    return DROP, 0, FP32_ONE_BITS, 0


def difference(a_bits, b_bits):
    """R32(a - b) of two finite FP32 words."""
    return r32(fp32_value(a_bits) - fp32_value(b_bits))


# PASS


class Item:
    def __init__(self, rows, sub, sub_b=0):
        self.sub = sub
        self.sub_b = sub_b
        self.op = [OP_HOLD] * rows
        self.w = [0] * rows
        self.omw = [FP32_ONE_BITS] * rows


def weight_pass(scores, attend, key_flag, row_flag, subs):
    """Key items, the six merge items and the END item of one pass, with FP32 words as bits.

    scores [rows][keys] are FP32 words, attend [rows][keys] and key_flag [keys] are bools,
    row_flag [rows] are bools and subs is 4 or 2.
    """
    rows = len(scores)
    keys = len(key_flag)
    items = [Item(rows, key % subs) for key in range(keys)]
    merges = [Item(rows, a, b) for a, b in ((0, 1), (2, 3), (0, 1), (2, 3), (0, 2), (0, 2))]
    end = Item(rows, 0)
    for row in range(rows):
        state = [[0, 0, True] for _ in range(4)]  # s bits, L, empty
        poison = False
        for key in range(keys):
            item = items[key]
            sub = key % subs
            if not attend[row][key]:
                continue
            if row_flag[row] or key_flag[key]:
                poison = True
            if poison:
                continue
            s_bits = scores[row][key]
            s_j, l_j, empty = state[sub]
            x = x_of(difference(s_bits, s_j)) + l_j
            region, w, omw, lns = weights(x)
            if empty or region == TAKE:
                item.op[row], item.w[row], item.omw[row] = OP_TAKE, FP32_ONE_BITS, 0
                state[sub] = [s_bits, 0, False]
            elif region in (SIGMOID, TAIL):
                item.op[row], item.w[row], item.omw[row] = OP_UPDATE, w, omw
                state[sub] = [s_bits, lns, False]

        for index, (a, b) in enumerate(((0, 1), (2, 3), (0, 2))):
            first = merges[index if index < 2 else 4]
            second = merges[index + 2 if index < 2 else 5]
            if poison:
                continue
            state[a] = merge_row(row, state[a], state[b], first, second)

        s_bits, lnw, empty = state[0]
        if poison:
            end.op[row], end.w[row], end.omw[row] = FIN_POISON, 0, 0
        elif empty:
            end.op[row], end.w[row], end.omw[row] = FIN_EMPTY, 0, 0
        else:
            end.op[row], end.w[row], end.omw[row] = 0, s_bits, lnw & 0xFFFFFFFF
    return items, merges + [end]


def merge_row(row, a, b, first, second):
    """Merges state b into a for one row, fills its two items and returns the result."""
    a_s, a_l, a_empty = a
    b_s, b_l, b_empty = b
    if b_empty:
        return a
    if a_empty:
        second.op[row], second.w[row], second.omw[row] = OP_COPY, FP32_ONE_BITS, 0
        return b
    x = x_of(difference(b_s, a_s)) + a_l - b_l
    region, w, omw, lns = weights(x)
    if region == TAKE:
        second.op[row], second.w[row], second.omw[row] = OP_COPY, FP32_ONE_BITS, 0
        return b
    if region == DROP:
        return a
    first.op[row], first.w[row], first.omw[row] = OP_SCALE, w, omw
    second.op[row], second.w[row], second.omw[row] = OP_MERGE, w, omw
    return [b_s, max(L_MIN, min(L_MAX, b_l + lns)), False]
