#!/usr/bin/env python3
"""Score streams for the hh_wgt unit testbench, with the weight items the model expects."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import wgt_vectors  # noqa: E402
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
        with np.errstate(all="ignore"):
            stream, _ = wgt_vectors.weight_stream(scores, attend, key_flag, row_flag, subs)
        items = stream[:scores.shape[1]]
        merges = stream[scores.shape[1]:]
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
                item.op), hex_words(bits(item.w)), hex_words(bits(item.omw))))
        if name == "reset_mid":
            # The reset cuts the pass after its keys, before END.
            stim.append("R")
            expect.append("R")
            continue
        stim.append("E %x" % tag)
        for item in merges[:-1]:
            expect.append("0 %x %x %x 1 00 %s %s %s" % (tag, item.sub, item.sub_b, hex_words(
                item.op), hex_words(bits(item.w)), hex_words(bits(item.omw))))
        end = merges[-1]
        expect.append("2 %x 0 0 1 00 %s %s %s" % (tag, hex_words(end.op), hex_words(bits(
            end.w)), hex_words(np.asarray(end.omw, dtype=np.int64) & 0xFFFFFFFF)))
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
    """Arguments over every segment of both tables, with the model's W, Y, tail w and R."""
    import hh_arith  # pylint: disable=import-outside-toplevel
    rng = np.random.default_rng(seed)
    one = 1 << 24
    sig_x = np.arange(-6 * one, 11 * one, one // 16, dtype=np.int64)
    sig_x = np.concatenate([sig_x, sig_x + rng.integers(0, one // 16, sig_x.size),
                            sig_x + one // 16 - 1, [11 * one]])
    tail_x = np.arange(-20 * one, -6 * one, one // 64, dtype=np.int64)
    tail_x = np.concatenate([tail_x, tail_x + rng.integers(0, one // 64, tail_x.size),
                             [-6 * one - 1]])
    w, y = hh_arith.sigmoid_units(sig_x)
    tw, tr = hh_arith.exp_tail(tail_x)
    lines = []
    for x, wv, yv in zip(sig_x, w, y):
        lines.append("S %09x %06x %08x" % (int(x) & (2**34 - 1), int(wv), int(yv) & 0xFFFFFFFF))
    for x, wv, rv in zip(tail_x, bits(tw), tr):
        lines.append("T %09x %08x %04x" % (int(x) & (2**34 - 1), int(wv), int(rv)))
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "wfunc.txt").write_text("\n".join(lines) + "\n")
    print("%d sigmoid and %d tail arguments" % (sig_x.size, tail_x.size))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(ROOT / "build" / "arith" / "wgt"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--from-model", help="vector file written by dv/model/wgt_vectors.py")
    parser.add_argument("--wfunc", action="store_true", help="arguments for tb_wfunc.sv")
    args = parser.parse_args()
    if args.wfunc:
        write_wfunc(pathlib.Path(args.out), args.seed)
    elif args.from_model:
        convert(args.from_model, pathlib.Path(args.out))
    else:
        write(pathlib.Path(args.out), args.seed)


if __name__ == "__main__":
    main()
