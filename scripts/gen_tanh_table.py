#!/usr/bin/env python3
"""Segment table of the engine's tanh T(u), fitted and checked against float64.

Writes rtl/logit/hh_logit_tanh_rom.v and prints the figures that the
arithmetic specification quotes (Soft cap and ALiBi). The check runs over every
FP32 value from 2^-13 to 8 and the boundaries around them. committed_table()
reads the table module back, so that the model uses exactly the committed
constants, and tanh_bits() evaluates T as the specification defines it;
--check-only verifies the committed table and fails when a fresh fit differs
from it.
"""

import argparse
import math
import os
import re
import sys

import numpy as np

# FORMATS
EXP_BIAS = 127
SMALL_EXP = EXP_BIAS - 13  # abs(u) < 2^-13: T = u
ONE_EXP = EXP_BIAS  # abs(u) >= 1: 32 segments a binade
BIG_EXP = EXP_BIAS + 3  # abs(u) >= 8: T = +-1
FRAC_W = 23
SEG_LOW_LOG2 = 4  # segments a binade below 1
SEG_HIGH_LOG2 = 5  # segments a binade from 1 to 8
LOW_BINADES = ONE_EXP - SMALL_EXP  # 13
HIGH_BINADES = BIG_EXP - ONE_EXP  # 3
SEGS = LOW_BINADES * (1 << SEG_LOW_LOG2) + HIGH_BINADES * (1 << SEG_HIGH_LOG2)  # 304
X_W = FRAC_W - SEG_LOW_LOG2  # 19
SQ_SHIFT = X_W + 1  # q = (x x) >> 20 steps by 0 or 1
Y_FRAC = 26  # Y = T 2^(26 - p)
W_FRAC = 44  # A1 x + 4 A2 q in units of 2^-44 of T 2^-p
W_SHIFT = W_FRAC - Y_FRAC  # 18
A2_SHIFT = 2
W_BOUND_LOG2 = 40  # A1 x + 4 A2 q from 0 to 2^40 - 1
A0_W = 27
A1_W = 22
A2_W = 16
ENTRY_W = A0_W + A1_W + A2_W
INDEX_W = 9

REL_LIMIT = 2.0**-18
ONE_BITS = 0x3F800000
CANON_NAN = 0x7FC00000
CHUNK = 1 << 21

RTL_LOGIT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "rtl", "logit")


def segment(k):
    """(binade exponent e, segment within the binade, segment bits S) of entry k."""
    low = LOW_BINADES << SEG_LOW_LOG2
    if k < low:
        return (k >> SEG_LOW_LOG2) - 13, k & ((1 << SEG_LOW_LOG2) - 1), SEG_LOW_LOG2
    k -= low
    return k >> SEG_HIGH_LOG2, k & ((1 << SEG_HIGH_LOG2) - 1), SEG_HIGH_LOG2


def scale_exp(e):
    """p: Y counts units of 2^(p - 26), p = e below 1 and 0 from 1 on."""
    return min(e, 0)


def seg_u(k, x):
    """u of offset x (int array) in segment k, float64, exact."""
    e, j, s = segment(k)
    frac = (np.int64(j) << (FRAC_W - s)) + x
    return np.ldexp(1.0 + frac / 2.0**FRAC_W, e)


def seg_target(k, x):
    """tanh(u) 2^(26 - p) at offset x of segment k, in Y units."""
    e, _, _ = segment(k)
    return np.tanh(seg_u(k, x)) * 2.0 ** (Y_FRAC - scale_exp(e))


def seg_w(a1, a2, x):
    """A1 x + 4 A2 q, exact."""
    q = (x * x) >> SQ_SHIFT
    return a1 * x + (a2 * q << A2_SHIFT)


# FIT


def _minimax(basis, target, weight, rounds=40):
    """Weighted minimax fit by Lawson's reweighting of least squares."""
    lawson = np.full(len(target), 1.0 / len(target))
    coef = None
    for _ in range(rounds):
        root = np.sqrt(lawson) * weight
        coef = np.linalg.lstsq(basis * root[:, None], target * root, rcond=None)[0]
        err = np.abs(basis @ coef - target) * weight
        lawson = lawson * err
        total = lawson.sum()
        if total == 0.0:
            break
        lawson /= total
    return coef


def _rel_error(entry, x, target):
    a0, a1, a2 = entry
    y = a0 + (seg_w(a1, a2, x) >> W_SHIFT)
    return np.abs(y / target - 1.0).max()


def fit_segment(k, need):
    """(A0, A1, A2) of segment k that starts at Y = need or above.

    The quadratic meets tanh at both ends of the segment, so that neighbouring
    segments meet without a step. A0 and A1 are then searched around their
    rounded values for the least relative error.
    """
    _, _, s = segment(k)
    x_top = (1 << (FRAC_W - s)) - 1
    x = np.unique(np.round(np.linspace(0, x_top, 4097)).astype(np.int64))
    target = seg_target(k, x)
    weight = 1.0 / target
    t = x / float(x_top)

    # quadratic in t = x / x_top through both ends, Y units
    line = target[0] + (target[-1] - target[0]) * t
    bend = (t * t - t)[:, None]
    c2 = _minimax(bend, target - line, weight)[0]
    # 4 A2 q 2^-18 is A2 x x 2^-36
    a2 = int(round(c2 / float(x_top) ** 2 * 2.0 ** (W_SHIFT + SQ_SHIFT - A2_SHIFT)))
    a2 = max(-(1 << (A2_W - 1)), min((1 << (A2_W - 1)) - 1, a2))
    quad = (a2 * ((x * x) >> SQ_SHIFT) << A2_SHIFT) / 2.0**W_SHIFT
    a1 = int(round((target[-1] - target[0] - quad[-1]) / x_top * 2.0**W_SHIFT))
    a0 = max(need, int(round(target[0])))

    # a step of q must not outweigh a step of x
    best = None
    for d1 in range(-4, 5):
        b1 = a1 + d1
        b2 = a2 if a2 >= 0 or b1 + (a2 << A2_SHIFT) >= 0 else -(b1 >> A2_SHIFT)
        for b0 in range(max(need, a0 - 4), max(need, a0 - 4) + 9):
            err = _rel_error((b0, b1, b2), x, target)
            if best is None or err < best[0]:
                best = (err, (b0, b1, b2))
    return best[1]


def seg_ends(k, entry):
    """Y at the first and last offset of segment k."""
    _, _, s = segment(k)
    a0, a1, a2 = entry
    x_top = np.array([(1 << (FRAC_W - s)) - 1], dtype=np.int64)
    return a0, a0 + int(seg_w(a1, a2, x_top)[0] >> W_SHIFT)


def tanh_table():
    """Per segment (A0, A1, A2), each starting at or above the end of the one before."""
    table = []
    raised = []
    # just below 2^-13, T = u = 2^-13 - 2^-37
    prev_value = (1 << Y_FRAC) - 4  # in units of 2^(-13 - 26)
    prev_p = -13
    for k in range(SEGS):
        e, _, _ = segment(k)
        p = scale_exp(e)
        # start of k at or above the end of k - 1: A0 2^p >= prev 2^prev_p
        need = -((-prev_value) >> (p - prev_p))
        a0, a1, a2 = fit_segment(k, need)
        if a0 == need:
            raised.append(k)
        table.append((a0, a1, a2))
        prev_value = seg_ends(k, (a0, a1, a2))[1]
        prev_p = p
    return table, raised


# EVALUATION, AS THE SPECIFICATION STATES IT


def _rne(value, shift):
    """value >> shift rounded to nearest, ties to even (int arrays)."""
    keep = value >> shift
    rem = value - (keep << shift)
    half = np.int64(1) << (shift - 1)
    up = (rem > half) | ((rem == half) & ((keep & 1) == 1))
    return keep + up.astype(np.int64)


def tanh_bits(u_bits, table):
    """T(u) as FP32 bits (uint32 array) for FP32 bits u_bits (any uint32 array)."""
    u = np.asarray(u_bits, dtype=np.uint32).astype(np.int64)
    sign = u >> 31
    exp = (u >> FRAC_W) & 0xFF
    frac = u & ((1 << FRAC_W) - 1)
    tab = np.array(table, dtype=np.int64)

    mid = (exp >= SMALL_EXP) & (exp < BIG_EXP)
    low = exp < ONE_EXP
    e = np.where(mid, exp - EXP_BIAS, 0)
    s = np.where(low, SEG_LOW_LOG2, SEG_HIGH_LOG2)
    k = np.where(low, (e + 13) << SEG_LOW_LOG2, (LOW_BINADES << SEG_LOW_LOG2) + (e << SEG_HIGH_LOG2))
    k = k + (frac >> (FRAC_W - s))
    k = np.where(mid, k, 0)
    x = frac & ((np.int64(1) << (FRAC_W - s)) - 1)
    y = tab[k, 0] + (seg_w(tab[k, 1], tab[k, 2], x) >> W_SHIFT)
    y = np.where(mid, y, 1 << Y_FRAC)

    # R32 of Y 2^(p - 26), Y from 2^25 to 2^27 - 1
    top = y >> Y_FRAC
    shift = 2 + top
    mant = _rne(y, shift)
    carry = mant >> (FRAC_W + 1)
    mant = np.where(carry == 1, mant >> 1, mant)
    biased = EXP_BIAS + np.minimum(e, 0) + shift - 3 + carry
    t_mid = (sign << 31) | (biased << FRAC_W) | (mant & ((1 << FRAC_W) - 1))

    out = np.where(mid, t_mid, 0)
    out = np.where((exp >= 1) & (exp < SMALL_EXP), u, out)
    out = np.where((exp >= BIG_EXP) & (exp < 0xFF), (sign << 31) | ONE_BITS, out)
    out = np.where(exp == 0xFF, CANON_NAN, out)
    return out.astype(np.uint32)


def _as_float(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)


# CHECKS AND FIGURES


def check_fields(table):
    problems = []
    if len(table) != SEGS:
        problems.append("table has %d entries, not %d" % (len(table), SEGS))
    for k, (a0, a1, a2) in enumerate(table):
        if not (1 << (Y_FRAC - 1)) <= a0 < (1 << A0_W):
            problems.append("A0 out of range in segment %d" % k)
        if not 0 <= a1 < (1 << A1_W):
            problems.append("A1 out of range in segment %d" % k)
        if not -(1 << (A2_W - 1)) <= a2 < (1 << (A2_W - 1)):
            problems.append("A2 out of range in segment %d" % k)
        if a2 < 0 and a1 + (a2 << A2_SHIFT) < 0:
            problems.append("a step of q outweighs a step of x in segment %d" % k)
    return problems


def sweep(table):
    """Every FP32 u from 2^-13 to 8 in ascending order, then the boundaries."""
    problems = []
    fig = {"rel": 0.0, "rel_u": 0.0, "values": 0, "y_min": 1 << 40, "y_max": 0}
    tab = np.array(table, dtype=np.int64)
    prev = _as_float(np.array([(SMALL_EXP << FRAC_W) - 1], dtype=np.uint32))[0]
    start = SMALL_EXP << FRAC_W
    stop = BIG_EXP << FRAC_W
    for lo in range(start, stop, CHUNK):
        bits = np.arange(lo, min(lo + CHUNK, stop), dtype=np.int64).astype(np.uint32)
        t_bits = tanh_bits(bits, table)
        t = _as_float(t_bits)
        u = _as_float(bits)
        ref = np.tanh(u)
        rel = np.abs(t - ref) / ref
        worst = int(np.argmax(rel))
        if rel[worst] > fig["rel"]:
            fig["rel"] = float(rel[worst])
            fig["rel_u"] = float(u[worst])
        if t[0] < prev or np.any(np.diff(t) < 0):
            problems.append("T decreases between 0x%08X and 0x%08X" % (lo - 1, lo + len(bits) - 1))
        if t.max() > 1.0 or t.min() <= 0.0:
            problems.append("T leaves (0, 1] between 0x%08X and 0x%08X" % (lo, lo + len(bits) - 1))
        neg = tanh_bits(bits | np.uint32(0x80000000), table)
        if np.any(neg != (t_bits | np.uint32(0x80000000))):
            problems.append("T is not odd between 0x%08X and 0x%08X" % (lo, lo + len(bits) - 1))
        prev = t[-1]
        fig["values"] += len(bits)

        # Y range of the evaluated binades
        exp = (bits.astype(np.int64) >> FRAC_W) & 0xFF
        frac = bits.astype(np.int64) & ((1 << FRAC_W) - 1)
        low = exp < ONE_EXP
        e = exp - EXP_BIAS
        s = np.where(low, SEG_LOW_LOG2, SEG_HIGH_LOG2)
        k = np.where(low, (e + 13) << SEG_LOW_LOG2, (LOW_BINADES << SEG_LOW_LOG2) + (e << SEG_HIGH_LOG2))
        k = k + (frac >> (FRAC_W - s))
        x = frac & ((np.int64(1) << (FRAC_W - s)) - 1)
        w = seg_w(tab[k, 1], tab[k, 2], x)
        y = tab[k, 0] + (w >> W_SHIFT)
        fig["y_min"] = min(fig["y_min"], int(y.min()))
        fig["y_max"] = max(fig["y_max"], int(y.max()))
        fig["w_min"] = min(fig.get("w_min", 0), int(w.min()))
        fig["w_max"] = max(fig.get("w_max", 0), int(w.max()))
    if t[-1] > 1.0:
        problems.append("T above 1 below 8")

    # Boundaries and the values outside the table
    cases = [
        (0x00000000, 0x00000000),
        (0x80000000, 0x00000000),
        (0x00000001, 0x00000000),
        (0x807FFFFF, 0x00000000),
        (0x00800000, 0x00800000),
        (0x80800000, 0x80800000),
        ((SMALL_EXP << FRAC_W) - 1, (SMALL_EXP << FRAC_W) - 1),
        ((BIG_EXP << FRAC_W), ONE_BITS),
        ((BIG_EXP << FRAC_W) | 0x80000000, ONE_BITS | 0x80000000),
        (0x7F7FFFFF, ONE_BITS),
        (0xFF7FFFFF, ONE_BITS | 0x80000000),
        (0x7F800000, CANON_NAN),
        (0xFF800000, CANON_NAN),
        (0x7FC00000, CANON_NAN),
        (0xFFFFFFFF, CANON_NAN),
        (0x7F800001, CANON_NAN),
    ]
    got = tanh_bits(np.array([c[0] for c in cases], dtype=np.uint32), table)
    for (u_bits, want), have in zip(cases, got):
        if int(have) != want:
            problems.append("T(0x%08X) is 0x%08X, not 0x%08X" % (u_bits, int(have), want))

    # Below 2^-13 and at or above 8, over every binade at a stride
    outside = np.concatenate([
        np.arange(0x00800000, SMALL_EXP << FRAC_W, 977, dtype=np.int64),
        np.arange(BIG_EXP << FRAC_W, 0x7F800000, 977, dtype=np.int64),
    ]).astype(np.uint32)
    t = _as_float(tanh_bits(outside, table))
    u = _as_float(outside)
    ref = np.tanh(u)
    rel = np.abs(t - ref) / ref
    fig["rel_outside"] = float(rel.max())
    if np.any(np.diff(t) < 0):
        problems.append("T decreases outside the table")
    one_lo = _as_float(tanh_bits(np.array([(BIG_EXP << FRAC_W) - 1], dtype=np.uint32), table))[0]
    if one_lo > 1.0:
        problems.append("T above 1 just below 8")
    fig["t_below_8"] = float(one_lo)
    first = _as_float(tanh_bits(np.array([SMALL_EXP << FRAC_W], dtype=np.uint32), table))[0]
    fig["t_at_small"] = float(first)
    if first < math.ldexp(1.0, -13) - math.ldexp(1.0, -37):
        problems.append("T decreases at 2^-13")

    if max(fig["rel"], fig["rel_outside"]) > REL_LIMIT:
        problems.append("worst relative error 2^%.2f above 2^-18" % math.log2(max(fig["rel"], fig["rel_outside"])))
    if fig["y_min"] < (1 << (Y_FRAC - 1)) or fig["y_max"] >= (1 << (Y_FRAC + 1)):
        problems.append("Y leaves [2^25, 2^27)")
    if fig["w_min"] < 0 or fig["w_max"] >= (1 << W_BOUND_LOG2):
        problems.append("A1 x + 4 A2 q leaves [0, 2^%d)" % W_BOUND_LOG2)
    return problems, fig


# VERILOG


def write_rom(path, table):
    ports = [("input ", INDEX_W, "seg"), ("output", A0_W, "base"), ("output", A1_W, "slope"), ("output", A2_W, "curve")]
    lines = [
        "// Generated by scripts/gen_tanh_table.py: quadratic segments of tanh from 2^-13 to 8.",
        "module hh_logit_tanh_rom (",
    ]
    for i, (direction, width, name) in enumerate(ports):
        comma = "," if i + 1 < len(ports) else ""
        lines.append("    %s [%2d:0] %s%s" % (direction, width - 1, name, comma))
    lines += [
        ");",
        "",
        "  reg [%d:0] entry;" % (ENTRY_W - 1),
        "",
        "  always @(*) begin",
        "    case (seg)",
    ]
    for k, (a0, a1, a2) in enumerate(table):
        lines.append("      %d'd%d: entry = {%d'h%07X, %d'h%06X, %d'h%04X};"
                     % (INDEX_W, k, A0_W, a0, A1_W, a1, A2_W, a2 & ((1 << A2_W) - 1)))
    lines += [
        "      default: entry = %d'h0;" % ENTRY_W,
        "    endcase",
        "  end",
        "",
        "  assign {base, slope, curve} = entry;",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# COMMITTED TABLE

_ROM_LINE = re.compile(r"\d+'d(\d+):\s*entry\s*=\s*\{\s*\d+'h([0-9A-Fa-f]+),\s*\d+'h([0-9A-Fa-f]+),\s*\d+'h([0-9A-Fa-f]+)\s*\};")


def committed_table(rtl_dir=RTL_LOGIT):
    """Per segment (A0, A1, A2) as hh_logit_tanh_rom holds them."""
    rows = {}
    with open(os.path.join(rtl_dir, "hh_logit_tanh_rom.v")) as handle:
        for line in handle:
            match = _ROM_LINE.search(line)
            if match:
                a0, a1, a2 = [int(word, 16) for word in match.groups()[1:]]
                if a2 >= 1 << (A2_W - 1):
                    a2 -= 1 << A2_W
                rows[int(match.group(1))] = (a0, a1, a2)
    return [rows[k] for k in sorted(rows)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=RTL_LOGIT)
    parser.add_argument("--check-only", action="store_true",
                        help="check the committed table and compare it with a fresh fit")
    args = parser.parse_args()

    table, raised = tanh_table()
    if args.check_only:
        committed = committed_table(args.out)
        if committed != table:
            print("error: the committed table differs from a fresh fit", file=sys.stderr)
            return 1
        table = committed

    problems = check_fields(table)
    if not problems:
        more, fig = sweep(table)
        problems += more
    for problem in problems:
        print("error: " + problem, file=sys.stderr)
    if problems:
        return 1

    print("segments                   %d (16 a binade below 1, 32 from 1 to 8)" % SEGS)
    print("segments that start at the last end  %d" % len(raised))
    print("values checked             %d (2^-13 to 8) and the boundaries" % fig["values"])
    print("worst relative error       %.3e (2^%.2f) at u = %.9g" % (fig["rel"], math.log2(fig["rel"]), fig["rel_u"]))
    print("outside the table          %.3e (2^%.2f)" % (fig["rel_outside"], math.log2(fig["rel_outside"])))
    print("Y range                    [%d, %d]" % (fig["y_min"], fig["y_max"]))
    print("A1 x + 4 A2 q range        [%d, %d]" % (fig["w_min"], fig["w_max"]))
    print("T just below 8             %.9g" % fig["t_below_8"])
    print("monotone, odd, within [-1, 1]: yes")

    if not args.check_only:
        write_rom(os.path.join(args.out, "hh_logit_tanh_rom.v"), table)
    return 0


if __name__ == "__main__":
    sys.exit(main())
