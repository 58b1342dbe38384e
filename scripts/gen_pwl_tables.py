#!/usr/bin/env python3
"""Constant tables of the weight units, fitted and checked against float64.

Writes rtl/common/hh_sig_rom.v and rtl/common/hh_exp2_rom.v and prints the
error figures quoted in the arithmetic specification. committed_tables() reads
the two table modules back, so that the model uses exactly the committed
constants; --check-only also fails when a fresh fit differs from them.
"""

import argparse
import math
import os
import re
import sys

import numpy as np

# FORMATS
FRAC = 24  # fixed-point x, ln w and w
SIG_SEG_LOG2 = 4  # segment width 2^-4
SIG_LO = -6
SIG_HI = 11
SIG_SEGS = (SIG_HI - SIG_LO) * (1 << SIG_SEG_LOG2) + 1  # last entry serves x = 11 only
SIG_DX_BITS = 16  # x[19:4]
SIG_DX_SHIFT = FRAC - SIG_SEG_LOG2 - SIG_DX_BITS  # 4
SIG_SLOPE_FRAC = 18
LNS_SLOPE_FRAC = 16
SIG_PROD_SHIFT = SIG_SLOPE_FRAC + SIG_DX_BITS + SIG_SEG_LOG2 - FRAC  # 14
LNS_PROD_SHIFT = LNS_SLOPE_FRAC + SIG_DX_BITS + SIG_SEG_LOG2 - FRAC  # 12

EXP_SEG_BITS = 6
EXP_SEGS = 1 << EXP_SEG_BITS
EXP_DX_BITS = 10
EXP_BASE_FRAC = 23
EXP_SLOPE_FRAC = 15
EXP_PROD_SHIFT = EXP_SLOPE_FRAC + 16 - EXP_BASE_FRAC  # 8
LOG2E_FRAC = 20
LOG2E = int(round(math.log2(math.e) * (1 << LOG2E_FRAC)))
XS_SHIFT = 8  # x >> 8 has 16 fraction bits

DROP_X = -20
TAIL_X = -6
TAKE_X = 11


def sigmoid(x):
    return 1.0 / (1.0 + np.exp(-x))


def log_sigmoid(x):
    return -np.logaddexp(0.0, -x)


def _fit_segment(target, dx, prod_shift, slope_frac, width):
    """Least-squares slope, then the base that makes the mean error zero."""
    xs = dx * 2.0 ** -(SIG_DX_BITS + SIG_SEG_LOG2) if width is None else dx * width
    slope = np.polyfit(xs, target, 1)[0]
    slope_q = int(round(slope * 2.0 ** slope_frac))
    prod = (slope_q * dx + (1 << (prod_shift - 1))) >> prod_shift
    base_q = int(round(np.mean(target * 2.0 ** FRAC - prod)))
    return base_q, slope_q


def sigmoid_table():
    """Per segment: (sigma base Q.24, sigma slope Q.18, ln-sigma base Q8.24, ln-sigma slope Q.16)."""
    dx = np.arange(0, 1 << SIG_DX_BITS, 8, dtype=np.int64)
    centre = (dx + 0.5) * 2.0 ** -(SIG_DX_BITS + SIG_SEG_LOG2)
    entries = []
    for seg in range(SIG_SEGS - 1):
        x = SIG_LO + seg * 2.0 ** -SIG_SEG_LOG2 + centre
        sb, ss = _fit_segment(sigmoid(x), dx, SIG_PROD_SHIFT, SIG_SLOPE_FRAC, None)
        lb, ls = _fit_segment(log_sigmoid(x), dx, LNS_PROD_SHIFT, LNS_SLOPE_FRAC, None)
        entries.append((sb, ss, lb, ls))
    entries.append((int(round(sigmoid(float(SIG_HI)) * 2**FRAC)), 0,
                    int(round(log_sigmoid(float(SIG_HI)) * 2**FRAC)), 0))
    return entries


def exp2_table():
    """Per segment of f: (2^f base Q1.23, slope Q.15), centred on the truncation of t."""
    dx = np.arange(0, 1 << EXP_DX_BITS, dtype=np.int64)
    bias = (math.log2(math.e) + 1.0) * 2.0 ** -17
    entries = []
    for seg in range(EXP_SEGS):
        f = seg / EXP_SEGS + dx * 2.0 ** -16 + bias
        target = np.exp2(f)
        slope = np.polyfit(dx * 2.0 ** -16, target, 1)[0]
        slope_q = int(round(slope * 2.0 ** EXP_SLOPE_FRAC))
        prod = (slope_q * dx + (1 << (EXP_PROD_SHIFT - 1))) >> EXP_PROD_SHIFT
        base_q = int(round(np.mean(target * 2.0 ** EXP_BASE_FRAC - prod)))
        entries.append((base_q, slope_q))
    return entries


# EVALUATION, AS THE SPECIFICATION STATES IT


def eval_sig(x_fix, table):
    """x_fix: int array, Q.24, inside [-6, 11]. Returns (W, Y) as Q.24 ints."""
    x_fix = np.asarray(x_fix, dtype=np.int64)
    seg = (x_fix >> (FRAC - SIG_SEG_LOG2)) - SIG_LO * (1 << SIG_SEG_LOG2)
    dx = (x_fix >> SIG_DX_SHIFT) & ((1 << SIG_DX_BITS) - 1)
    tab = np.array(table, dtype=np.int64)
    sb, ss, lb, ls = tab[seg, 0], tab[seg, 1], tab[seg, 2], tab[seg, 3]
    w = sb + ((ss * dx + (1 << (SIG_PROD_SHIFT - 1))) >> SIG_PROD_SHIFT)
    y = lb + ((ls * dx + (1 << (LNS_PROD_SHIFT - 1))) >> LNS_PROD_SHIFT)
    return w, y


def eval_tail(x_fix, table):
    """x_fix inside [-20, -6). Returns (n, m, R): w = m * 2^(n - 23), R = RNE(w * 2^24)."""
    x_fix = np.asarray(x_fix, dtype=np.int64)
    xs = x_fix >> XS_SHIFT
    t = (xs * LOG2E) >> LOG2E_FRAC
    n = t >> 16
    f = t & 0xFFFF
    seg = f >> EXP_DX_BITS
    dx = f & ((1 << EXP_DX_BITS) - 1)
    tab = np.array(table, dtype=np.int64)
    m = tab[seg, 0] + ((tab[seg, 1] * dx + (1 << (EXP_PROD_SHIFT - 1))) >> EXP_PROD_SHIFT)
    k = -(n + 1)
    q = m >> k
    rem = m - (q << k)
    half = np.int64(1) << (k - 1)
    up = (rem > half) | ((rem == half) & ((q & 1) == 1))
    r = q + up.astype(np.int64)
    return n, m, r


# CHECKS AND FIGURES


def check(sig, exp2):
    problems = []
    for seg, (sb, ss, lb, ls) in enumerate(sig):
        if not 0 <= ss < (1 << 16) or not 0 <= ls < (1 << 16):
            problems.append("slope out of range in segment %d" % seg)
        if not 0 < sb < (1 << FRAC):
            problems.append("sigma base out of range in segment %d" % seg)
    for seg, (eb, es) in enumerate(exp2):
        if not (1 << 23) <= eb < (1 << 24) or not 0 <= es < (1 << 16):
            problems.append("exp2 entry out of range in segment %d" % seg)
    return problems


def figures(sig, exp2):
    out = {}
    step = 1 << SIG_DX_SHIFT
    x_fix = np.arange(SIG_LO << FRAC, (SIG_HI << FRAC) + 1, step, dtype=np.int64)
    w, y = eval_sig(x_fix, sig)
    x = x_fix / 2.0**FRAC
    w_err = w / 2.0**FRAC - sigmoid(x)
    y_err = y / 2.0**FRAC - log_sigmoid(x)
    out["w_min"] = int(w.min())
    out["w_max"] = int(w.max())
    out["y_max"] = int(y.max())
    out["sig_abs"] = float(np.abs(w_err).max())
    out["sig_rel"] = float(np.abs(w_err / sigmoid(x)).max())
    out["lns_abs"] = float(np.abs(y_err).max())

    xt = np.arange(DROP_X << FRAC, TAIL_X << FRAC, 1 << 6, dtype=np.int64)
    n, m, r = eval_tail(xt, exp2)
    if m.min() < (1 << 23) or m.max() >= (1 << 24):
        raise SystemExit("exp2 mantissa leaves [2^23, 2^24)")
    wt = m * np.exp2(n.astype(np.float64) - 23)
    out["tail_rel"] = float(np.abs(wt / np.exp(xt / 2.0**FRAC) - 1).max())
    out["tail_mean"] = float(np.mean(wt / np.exp(xt / 2.0**FRAC) - 1))
    out["n_range"] = (int(n.min()), int(n.max()))

    # flat scores: key i of a substream sees x = -ln(i) against the exact state
    i = np.arange(1, 4096, dtype=np.float64)
    xf = -np.log(i)
    xq = np.round(xf * 2**FRAC).astype(np.int64)
    in_sig = xq >= (SIG_LO << FRAC)
    _, ys = eval_sig(np.where(in_sig, xq, 0), sig)
    n2, m2, r2 = eval_tail(np.where(in_sig, -7 << FRAC, xq), exp2)
    lns_model = np.where(in_sig, ys, xq - r2) / 2.0**FRAC
    out["flat_drift"] = float(np.sum(lns_model - log_sigmoid(xq / 2.0**FRAC)))
    out["flat_drift_sig"] = float(np.sum((lns_model - log_sigmoid(xq / 2.0**FRAC))[in_sig]))
    return out


# VERILOG


def write_sig_rom(path, sig):
    lines = [
        "// Generated by scripts/gen_pwl_tables.py: sigmoid and log-sigmoid segments.",
        "module hh_sig_rom (",
        "    input  [ 8:0] seg,",
        "    output [23:0] sig_base,",
        "    output [15:0] sig_slope,",
        "    output [31:0] lns_base,",
        "    output [15:0] lns_slope",
        ");",
        "",
        "  reg [87:0] entry;",
        "",
        "  always @(*) begin",
        "    case (seg)",
    ]
    for seg, (sb, ss, lb, ls) in enumerate(sig):
        lines.append("      9'd%d: entry = 88'h%06X_%04X_%08X_%04X;" % (seg, sb, ss, lb & 0xFFFFFFFF, ls))
    lines += [
        "      default: entry = 88'h0;",
        "    endcase",
        "  end",
        "",
        "  assign {sig_base, sig_slope, lns_base, lns_slope} = entry;",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as fh:
        fh.write("\n".join(lines))


def write_exp2_rom(path, exp2):
    lines = [
        "// Generated by scripts/gen_pwl_tables.py: segments of 2^f on [0, 1).",
        "module hh_exp2_rom (",
        "    input  [ 5:0] seg,",
        "    output [23:0] base,",
        "    output [15:0] slope",
        ");",
        "",
        "  reg [39:0] entry;",
        "",
        "  always @(*) begin",
        "    case (seg)",
    ]
    for seg, (eb, es) in enumerate(exp2):
        lines.append("      6'd%d: entry = 40'h%06X_%04X;" % (seg, eb, es))
    lines += [
        "      default: entry = 40'h0;",
        "    endcase",
        "  end",
        "",
        "  assign {base, slope} = entry;",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as fh:
        fh.write("\n".join(lines))


# COMMITTED TABLES

RTL_COMMON = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "rtl", "common")
_ROM_LINE = re.compile(r"\d+'d(\d+):\s*entry\s*=\s*\d+'h([0-9A-Fa-f_]+);")


def _read_rom(path):
    rows = {}
    with open(path) as handle:
        for line in handle:
            match = _ROM_LINE.search(line)
            if match:
                fields = [int(word, 16) for word in match.group(2).split("_")]
                rows[int(match.group(1))] = fields
    return [rows[index] for index in sorted(rows)]


def committed_tables(rtl_dir=RTL_COMMON):
    """(sigmoid table, exp2 table) as the committed table modules hold them."""
    sig = []
    for sb, ss, lb, ls in _read_rom(os.path.join(rtl_dir, "hh_sig_rom.v")):
        sig.append((sb, ss, lb - (1 << 32) if lb >= 1 << 31 else lb, ls))
    exp2 = [tuple(row) for row in _read_rom(os.path.join(rtl_dir, "hh_exp2_rom.v"))]
    return sig, exp2


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "rtl", "common"))
    parser.add_argument("--check-only", action="store_true")
    args = parser.parse_args()

    sig = sigmoid_table()
    exp2 = exp2_table()
    problems = check(sig, exp2)
    for problem in problems:
        print("error: " + problem, file=sys.stderr)
    if problems:
        return 1

    fig = figures(sig, exp2)
    print("sigmoid segments           %d" % SIG_SEGS)
    print("sigma max abs error        %.3e (2^%.2f)" % (fig["sig_abs"], math.log2(fig["sig_abs"])))
    print("sigma max rel error        %.3e (2^%.2f)" % (fig["sig_rel"], math.log2(fig["sig_rel"])))
    print("ln sigma max abs error     %.3e (2^%.2f)" % (fig["lns_abs"], math.log2(fig["lns_abs"])))
    print("W range                    [%d, %d]" % (fig["w_min"], fig["w_max"]))
    print("ln sigma largest value     %d" % fig["y_max"])
    print("tail w max rel error       %.3e (2^%.2f)" % (fig["tail_rel"], math.log2(fig["tail_rel"])))
    print("tail w mean rel error      %.3e" % fig["tail_mean"])
    print("tail exponent range        [%d, %d]" % fig["n_range"])
    print("flat 4096-key drift        %.3e (sigmoid range %.3e)" % (fig["flat_drift"], fig["flat_drift_sig"]))
    if fig["y_max"] > 0 or fig["w_min"] <= 0 or fig["w_max"] >= (1 << FRAC):
        print("error: table output leaves its range", file=sys.stderr)
        return 1

    if args.check_only:
        if committed_tables(args.out) != (sig, exp2):
            print("error: the committed tables differ from a fresh fit", file=sys.stderr)
            return 1
        return 0
    write_sig_rom(os.path.join(args.out, "hh_sig_rom.v"), sig)
    write_exp2_rom(os.path.join(args.out, "hh_exp2_rom.v"), exp2)
    return 0


if __name__ == "__main__":
    sys.exit(main())
