#!/usr/bin/env python3
"""Score streams for the hh_wgt unit testbench, with the weight items the arithmetic note gives."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import wgt_spec  # noqa: E402
from hh_params import P  # noqa: E402

ROWS = 8
FP32_MAX = np.float32(np.finfo(np.float32).max)
HD_128 = P["HD_128"]
HD_256 = P["HD_256"]


def f32(values):
    return np.asarray(values, dtype=np.float32)


def bits(values):
    return f32(values).view(np.uint32)


# SCENARIOS
# Each returns scores [rows, keys], attend [rows, keys], key flags [keys],
# query flags [rows] and the head-dimension code.


def random_pass(rng, keys, spread, attend_rate=0.8, hd=HD_128):
    scores = f32(rng.uniform(-spread / 2, spread / 2, (ROWS, keys)))
    attend = rng.random((ROWS, keys)) < attend_rate
    return scores, attend, np.zeros(keys, bool), np.zeros(ROWS, bool), hd


def boundary_pass(rng):
    """Keys 0 to 3 take at score 0, keys 4 to 7 land on x = delta exactly."""
    deltas = f32([
        11.0, np.nextafter(f32(11), f32(12)), np.nextafter(f32(11), f32(10)), -6.0,
        np.nextafter(f32(-6), f32(-7)), np.nextafter(f32(-6), f32(0)), -20.0,
        np.nextafter(f32(-20), f32(-21)), np.nextafter(f32(-20), f32(0)), 127.99, 128.0, 129.0,
        -128.0, -129.0, FP32_MAX, -FP32_MAX, 1e-8, 2.0**-25, 3 * 2.0**-26, 0.0, 2.0**-24, -2.0**-25,
        -3 * 2.0**-26, 10.999, -5.9999, -19.999, 0.5, -0.5, 63.0, -64.0, 1e30, -1e30
    ])
    rng.shuffle(deltas)
    scores = np.zeros((ROWS, 8), np.float32)
    scores[:, 4:] = deltas.reshape(ROWS, 4)
    attend = np.ones((ROWS, 8), bool)
    return scores, attend, np.zeros(8, bool), np.zeros(ROWS, bool), HD_128


def step_pass(rng, keys, hd=HD_128):
    """Consecutive keys of a row step far past both saturation bounds."""
    steps = f32([0, 0.5, 5, 10.9, 11.1, 15, 19.9, 20.1, 25, 40, 1e4, 1e30, FP32_MAX])
    scores = np.zeros((ROWS, keys), np.float32)
    for row in range(ROWS):
        value = np.float32(0)
        for key in range(keys):
            step = steps[rng.integers(len(steps))] * (1 if rng.random() < 0.5 else -1)
            with np.errstate(over="ignore"):
                value = np.float32(np.clip(np.float64(value) + np.float64(step), -FP32_MAX,
                                           FP32_MAX))
            if rng.random() < 0.1:
                value = np.float32(rng.choice([FP32_MAX, -FP32_MAX, 0.0]))
            scores[row, key] = value
    attend = rng.random((ROWS, keys)) < 0.9
    return scores, attend, np.zeros(keys, bool), np.zeros(ROWS, bool), hd


def flag_pass(rng, keys):
    scores, attend, _, _, hd = random_pass(rng, keys, 12, 0.7)
    key_flag = rng.random(keys) < 0.05
    row_flag = rng.random(ROWS) < 0.25
    attend[5, :] = False  # a flagged query that attends nothing stays clean
    row_flag[5] = True
    return scores, attend, key_flag, row_flag, hd


def masked_flag_pass(rng, keys):
    """A flagged key masked for some rows poisons only the rows that attend it."""
    scores, attend, _, _, hd = random_pass(rng, keys, 8, 1.0)
    key_flag = np.zeros(keys, bool)
    key_flag[keys // 2] = True
    attend[::2, keys // 2] = False
    return scores, attend, key_flag, np.zeros(ROWS, bool), hd


def fixed_pass(values):
    scores = np.tile(f32(values), (ROWS, 1))
    attend = np.ones(scores.shape, bool)
    return scores, attend, np.zeros(len(values), bool), np.zeros(ROWS, bool), HD_128


def tail_end_pass(rng, end):
    """Keys 8 to 11 land exactly on arguments at one end of the tail band, one row each.

    Keys 0 to 3 take at score -end and keys 4 to 7 at score 0 bring every substream to
    ln w near end. A probe key then scores (target - L) 2^-24, which X(D) keeps exactly,
    and keys 12 to 15 step again from the probe's ln w.
    """
    one = wgt_spec.ONE
    if end == -6:
        offsets = [-1, 0, -2, -255, -256, -257, -(1 << 16), -(1 << 20), -(1 << 23), 1, -3, -7]
    else:
        offsets = [0, 1, -1, 2, 255, 256, 257, 1 << 16, 1 << 20, 1 << 23, 3, -2]
    offsets += [int(v) for v in rng.integers(-(1 << 21) if end == -6 else 0,
                                             1 if end == -6 else 1 << 21, 32 - len(offsets))]
    rng.shuffle(offsets)
    scores = np.zeros((ROWS, 16), np.float32)
    scores[:, 0:4] = -end
    first = [[wgt_spec.float_bits(float(v)) for v in scores[row, :8]] for row in range(ROWS)]
    levels = settled_l(first)
    for row in range(ROWS):
        for sub in range(4):
            target = end * one + offsets[row * 4 + sub]
            scores[row, 8 + sub] = np.float32((target - levels[row][sub]) / one)
            assert int(round(float(scores[row, 8 + sub]) * one)) == target - levels[row][sub]
    scores[:, 12:16] = scores[:, 8:12] + f32(rng.uniform(-0.5, 0.5, (ROWS, 4)))
    attend = np.ones((ROWS, 16), bool)
    return scores, attend, np.zeros(16, bool), np.zeros(ROWS, bool), HD_128


def tail_merge_pass(rng, end):
    """Substream merges (0, 1) and (2, 3) land exactly on arguments at one end of the tail."""
    one = wgt_spec.ONE
    if end == -6:
        offsets = [-1, 0, -2, -255, -256, -257, -(1 << 16), -(1 << 22)]
    else:
        offsets = [0, 1, -1, 2, 255, 256, 1 << 16, 1 << 22]
    offsets += [int(v) for v in rng.integers(-(1 << 21) if end == -6 else 0,
                                             1 if end == -6 else 1 << 21, 16 - len(offsets))]
    rng.shuffle(offsets)
    scores = np.zeros((ROWS, 12), np.float32)
    scores[:, 0] = -end
    scores[:, 2] = -end
    attend = np.ones((ROWS, 12), bool)
    attend[:, [1, 3, 5, 7, 8, 10]] = False
    first = [[wgt_spec.float_bits(float(v)) for v in scores[row, :8]] for row in range(ROWS)]
    levels = settled_l(first, attend[:, :8])
    for row in range(ROWS):
        for sub in (0, 2):
            target = end * one + offsets[row * 2 + sub // 2]
            scores[row, 9 + sub] = np.float32((target - levels[row][sub]) / one)
            assert int(round(float(scores[row, 9 + sub]) * one)) == target - levels[row][sub]
    return scores, attend, np.zeros(12, bool), np.zeros(ROWS, bool), HD_128


def settled_l(scores_bits, attend=None):
    """ln w of every substream after the given keys, from the arithmetic note."""
    keys = len(scores_bits[0])
    if attend is None:
        attend = np.ones((ROWS, keys), bool)
    levels = []
    for row in range(ROWS):
        state = [[0, 0, True] for _ in range(4)]
        for key in range(keys):
            if not attend[row, key]:
                continue
            s_j, l_j, empty = state[key % 4]
            x = wgt_spec.x_of(wgt_spec.difference(scores_bits[row][key], s_j)) + l_j
            region, _, _, lns = wgt_spec.weights(x)
            assert empty or region in (wgt_spec.SIGMOID, wgt_spec.TAIL)
            state[key % 4] = [scores_bits[row][key], 0 if empty else lns, False]
        levels.append([entry[1] for entry in state])
    return levels


def inactive_rows_pass(rng, keys):
    scores, attend, key_flag, row_flag, hd = random_pass(rng, keys, 6, 1.0)
    attend[6:, :] = False
    attend[2, : keys // 2] = False
    return scores, attend, key_flag, row_flag, hd


def scenarios(rng):
    yield "random", random_pass(rng, 64, 10)
    yield "boundary", boundary_pass(rng)
    yield "steps", step_pass(rng, 120)
    yield "spread40", random_pass(rng, 300, 40, 1.0)
    yield "flags", flag_pass(rng, 80)
    yield "masked_flag", masked_flag_pass(rng, 24)
    yield "dr1_drop", fixed_pass([0.0] + [-1e4] * 7 + [0.0])
    yield "dr1_merge", fixed_pass([40.0, -FP32_MAX, 20.0])
    yield "empty", random_pass(rng, 0, 1)
    yield "one_key", random_pass(rng, 1, 1, 1.0)
    yield "three_keys", random_pass(rng, 3, 30, 1.0)
    yield "seventeen_keys", random_pass(rng, 17, 30, 1.0)
    yield "d256", random_pass(rng, 60, 15, 0.9, HD_256)
    yield "d256_steps", step_pass(rng, 40, HD_256)
    yield "inactive_rows", inactive_rows_pass(rng, 40)
    yield "reset_mid", random_pass(rng, 12, 20, 0.9)
    yield "after_reset", random_pass(rng, 9, 20, 1.0)
    yield "flat", random_pass(rng, 1500, 0.02, 1.0)
    yield "tail_top", tail_end_pass(rng, -6)
    yield "tail_bottom", tail_end_pass(rng, -20)
    yield "tail_merge_top", tail_merge_pass(rng, -6)
    yield "tail_merge_bottom", tail_merge_pass(rng, -20)
    yield "flat_tail", random_pass(rng, 3200, 0.02, 1.0)
    yield "ramp", (f32(np.tile(np.linspace(0, 30, 400), (ROWS, 1))
                       + rng.uniform(-1, 1, (ROWS, 400))), np.ones((ROWS, 400), bool),
                   np.zeros(400, bool), np.zeros(ROWS, bool), HD_128)


# FILES


def hex_words(values):
    return " ".join("%08x" % int(v) for v in values)


def write(out_dir, seed):
    rng = np.random.default_rng(seed)
    out_dir.mkdir(parents=True, exist_ok=True)
    stim = []
    expect = []
    tag = 0
    passes = 0
    for name, (scores, attend, key_flag, row_flag, hd) in scenarios(rng):
        subs = 2 if hd == HD_256 else 4
        items, merges = wgt_spec.weight_pass(bits(scores).tolist(), attend.tolist(),
                                             key_flag.tolist(), row_flag.tolist(), subs)
        qmask = int(sum(1 << r for r in range(ROWS) if row_flag[r]))
        stim.append("S %x %x %02x %s" % (tag, hd, qmask, name))
        expect.append("1 %x 0 0 0 00 %s %s %s" % (tag, hex_words([0] * ROWS), hex_words(
            [0] * ROWS), hex_words([0] * ROWS)))
        for key, item in enumerate(items):
            gap = int(rng.integers(1, 3)) if hd == HD_256 else int(rng.choice([0, 0, 0, 1, 3]))
            amask = int(sum(1 << r for r in range(ROWS) if attend[r, key]))
            stim.append("K %x %02x %x %s" % (gap, amask, int(key_flag[key]),
                                            hex_words(bits(scores[:, key]))))
            expect.append("0 %x %x 0 0 %02x %s %s %s" % (tag, item.sub, amask, hex_words(
                item.op), hex_words(item.w), hex_words(item.omw)))
        if name == "reset_mid":
            # The reset cuts the pass after its keys, before END.
            stim.append("R")
            expect.append("R")
            continue
        stim.append("E %x" % tag)
        for item in merges[:-1]:
            expect.append("0 %x %x %x 1 00 %s %s %s" % (tag, item.sub, item.sub_b, hex_words(
                item.op), hex_words(item.w), hex_words(item.omw)))
        end = merges[-1]
        expect.append("2 %x 0 0 1 00 %s %s %s" % (tag, hex_words(end.op), hex_words(end.w),
                                                  hex_words(end.omw)))
        passes += 1
        if passes % 3 == 0:
            stim.append("J %x" % tag)
            expect.append("3 %x 0 0 0 00 %s %s %s" % (tag, hex_words([0] * ROWS), hex_words(
                [0] * ROWS), hex_words([0] * ROWS)))
            tag = (tag + 1) % 4
    (out_dir / "stim.txt").write_text("\n".join(stim) + "\n")
    (out_dir / "expect.txt").write_text("\n".join(expect) + "\n")
    print("%d passes, %d stimulus lines, %d expected items" % (passes, len(stim), len(expect)))


def convert(model_file, out_dir):
    """Turns the model's own vector file (P, K, W and E lines) into stimulus and expectations."""
    out_dir.mkdir(parents=True, exist_ok=True)
    stim = []
    expect = []
    blank = " ".join(["00000000"] * ROWS)
    tag = 0
    passes = 0
    keys = 0
    gap_base = 0
    for line in pathlib.Path(model_file).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "P":
            tag = passes % 4
            hd = HD_256 if int(words[1]) == 2 else HD_128
            stim.append("S %x %x %s model_%d" % (tag, hd, words[2].lower(), passes))
            expect.append("1 %x 0 0 0 00 %s %s %s" % (tag, blank, blank, blank))
            gap_base = 1 if hd == HD_256 else 0
            keys = 0
            passes += 1
        elif words[0] == "K":
            stim.append("K %x %s %s %s" % (gap_base + keys % 2, words[1].lower(), words[2],
                                          " ".join(w.lower() for w in words[3:])))
            keys += 1
        elif words[0] == "W":
            merge = 1 if int(words[2], 16) != 0 else 0
            ops = " ".join("%08x" % int(op, 16) for op in words[4:4 + ROWS])
            fields = " ".join(w.lower() for w in words[4 + ROWS:])
            expect.append("0 %x %s %s %d %s %s %s" % (tag, words[1], words[2], merge,
                                                      words[3].lower(), ops, fields))
        elif words[0] == "E":
            stim.append("E %x" % tag)
            flags = " ".join("%08x" % int(op, 16) for op in words[1:1 + ROWS])
            expect.append("2 %x 0 0 1 00 %s %s" % (tag, flags, " ".join(
                w.lower() for w in words[1 + ROWS:])))
            stim.append("J %x" % tag)
            expect.append("3 %x 0 0 0 00 %s %s %s" % (tag, blank, blank, blank))
    (out_dir / "stim.txt").write_text("\n".join(stim) + "\n")
    (out_dir / "expect.txt").write_text("\n".join(expect) + "\n")
    print("%d passes from %s" % (passes, model_file))


def write_wfunc(out_dir, seed):
    """Arguments over every segment of both tables, with W and Y, or e1, R, e2 and Q."""
    rng = np.random.default_rng(seed)
    one = 1 << 24
    sig_x = np.arange(-6 * one, 11 * one, one // 16, dtype=np.int64)
    sig_x = np.concatenate([sig_x, sig_x + rng.integers(0, one // 16, sig_x.size),
                            sig_x + one // 16 - 1, [11 * one]])
    tail_x = np.arange(-20 * one, -6 * one, one // 64, dtype=np.int64)
    tail_x = np.concatenate([tail_x, tail_x + rng.integers(0, one // 64, tail_x.size),
                             [-6 * one - 1, -6 * one - 256, -6 * one - 257, -20 * one,
                              -20 * one + 255, -20 * one + 256]])
    lines = []
    for x in sig_x.tolist():
        w, y = wgt_spec.sigmoid(x)
        lines.append("S %09x %06x %08x 0 0" % (x & (2**34 - 1), w, y & 0xFFFFFFFF))
    for x in tail_x.tolist():
        terms = wgt_spec.tail(x)
        lines.append("T %09x %08x %04x %08x %02x" % (
            x & (2**34 - 1), wgt_spec.r32(terms["e1"]), terms["r"], wgt_spec.r32(terms["e2"]),
            terms["q"]))
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "wfunc.txt").write_text("\n".join(lines) + "\n")
    print("%d sigmoid and %d tail arguments" % (sig_x.size, tail_x.size))


def write_mrg_step(out_dir, seed):
    """Merge-step operands at both ends of the tail band and at random, with the expected result."""
    rng = np.random.default_rng(seed)
    one = wgt_spec.ONE
    operands = []

    # x = X(b_s - a_s) + a_L - b_L lands exactly on the target, with b_s - a_s = k 2^-24
    targets = [-6 * one + d for d in (0, -1, 1, -2, -255, -256, -257, -(1 << 20))]
    targets += [-20 * one + d for d in (0, 1, -1, 2, 255, 256, 257, 1 << 20)]
    targets += [11 * one, 11 * one + 1]
    targets += [int(v) for v in rng.integers(-6 * one - (1 << 22), -6 * one, 40)]
    targets += [int(v) for v in rng.integers(-20 * one, -20 * one + (1 << 22), 40)]
    targets += [int(v) for v in rng.integers(-20 * one, -6 * one, 200)]
    for target in targets:
        k = int(rng.integers(-(1 << 20), 1 << 20))
        b_l = -int(rng.integers(0, 40 * one))
        a_l = target - k + b_l
        if not wgt_spec.L_MIN <= a_l <= 0:
            b_l, a_l = b_l - a_l, 0
        a_s = float(rng.choice([0.0, 1.0, -3.0, 17.5]))
        operands.append((a_s, a_l, a_s + k / one, b_l))

    # ln w of the result at the lower limit of format L
    for target in (-7 * one, -19 * one, -one):
        operands.append((0.0, target, 0.0, wgt_spec.L_MIN + 3))
    for _ in range(300):
        operands.append((float(rng.uniform(-30, 30)), -int(rng.integers(0, 60 * one)),
                         float(rng.uniform(-30, 30)), -int(rng.integers(0, 60 * one))))

    lines = []
    for a_s, a_l, b_s, b_l in operands:
        a_bits = wgt_spec.float_bits(a_s)
        b_bits = wgt_spec.float_bits(b_s)
        x = wgt_spec.x_of(wgt_spec.difference(b_bits, a_bits)) + a_l - b_l
        region, w, omw, lns = wgt_spec.weights(x)
        if region == wgt_spec.TAKE:
            case, lnw, w, omw = 1, 0, 0, 0
        elif region == wgt_spec.DROP:
            case, lnw, w, omw = 2, 0, 0, 0
        else:
            case, lnw = 0, max(wgt_spec.L_MIN, min(wgt_spec.L_MAX, b_l + lns))
        lines.append("%08x %08x %08x %08x %x %08x %08x %08x" % (
            a_bits, a_l & 0xFFFFFFFF, b_bits, b_l & 0xFFFFFFFF, case, lnw & 0xFFFFFFFF, w, omw))
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "mrg_step.txt").write_text("\n".join(lines) + "\n")
    print("%d merge steps" % len(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "arith" / "wgt"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--from-model", help="vector file written by dv/model/wgt_vectors.py")
    parser.add_argument("--wfunc", action="store_true", help="arguments for tb_wfunc.sv")
    parser.add_argument("--mrg-step", action="store_true", help="operands for tb_mrg_step.sv")
    args = parser.parse_args()
    if args.wfunc:
        write_wfunc(pathlib.Path(args.out), args.seed)
    elif args.mrg_step:
        write_mrg_step(pathlib.Path(args.out), args.seed)
    elif args.from_model:
        convert(args.from_model, pathlib.Path(args.out))
    else:
        write(pathlib.Path(args.out), args.seed)


if __name__ == "__main__":
    main()
