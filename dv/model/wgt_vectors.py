#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import hh_arith as arith
import hh_fp as fp

ROWS = 8


def weight_stream(scores_f32, attend, key_flag, row_flag, subs):
    """Weight items of one pass for hh_wgt: key items, six merge items and the END item.

    Returns (items, final), where every item has sub, sub_b, op [8], w [8] and omw [8]
    (FP32, or s and L on the END item), and final is (s, L, empty, poison) per row.
    """
    items, merges, final = arith.weight_pass(np.asarray(scores_f32, np.float32),
                                             np.asarray(attend, bool),
                                             np.asarray(key_flag, bool),
                                             np.asarray(row_flag, bool), subs)
    return items + merges, final


# VECTOR FILE


def _words(values):
    return " ".join(f"{int(v) & 0xFFFFFFFF:08X}" for v in values)


def _bits(flags):
    return sum(int(bool(f)) << i for i, f in enumerate(flags))


def pass_lines(scores_f32, attend, key_flag, row_flag, subs):
    lines = [f"P {subs} {_bits(row_flag):02X}"]
    for i in range(scores_f32.shape[1]):
        lines.append(f"K {_bits(attend[:, i]):02X} {int(key_flag[i])} "
                     + _words(fp.f32_bits(scores_f32[:, i])))
    items, _ = weight_stream(scores_f32, attend, key_flag, row_flag, subs)
    for item in items[:-1]:
        ops = " ".join(f"{int(op):X}" for op in item.op)
        lines.append(f"W {item.sub} {item.sub_b} {_bits(item.attend):02X} {ops} "
                     + _words(fp.f32_bits(item.w)) + " " + _words(fp.f32_bits(item.omw)))
    end = items[-1]
    lines.append("E " + " ".join(f"{int(op):X}" for op in end.op) + " "
                 + _words(fp.f32_bits(end.w)) + " " + _words(end.omw))
    return lines


# STREAMS


def random_pass(rng, keys, spread, subs):
    scores = (rng.standard_normal((ROWS, keys)) * spread).astype(np.float32)
    attend = rng.random((ROWS, keys)) < 0.9
    return scores, attend, np.zeros(keys, bool), np.zeros(ROWS, bool), subs


def extreme_pass(rng, keys, subs):
    levels = np.array([0.0, 1.0e4, -1.0e4, 3.4028235e38, -3.4028235e38, 11.0, -6.0, -20.0,
                       11.0000009537, -20.0000019073, 1.0e-30, 60.0, -60.0], np.float32)
    scores = rng.choice(levels, size=(ROWS, keys)).astype(np.float32)
    scores += (rng.standard_normal((ROWS, keys)) * (rng.random((ROWS, keys)) < 0.3)).astype(
        np.float32)
    attend = rng.random((ROWS, keys)) < 0.8
    key_flag = rng.random(keys) < 0.02
    row_flag = rng.random(ROWS) < 0.1
    return scores, attend, key_flag, row_flag, subs


def flat_pass(rng, keys, subs):
    scores = (rng.standard_normal((ROWS, keys)) * 0.01).astype(np.float32)
    return scores, np.ones((ROWS, keys), bool), np.zeros(keys, bool), np.zeros(ROWS, bool), subs


def rising_pass(rng, keys, subs):
    """A first key per substream 6 to 7 above the next, then scores rising by about 0.0024
    per key of a substream, which keeps the argument of every later key just below -6."""
    slope = rng.uniform(0.0018, 0.0026, (ROWS, 1))
    scores = slope * np.arange(keys)[None, :] / subs
    scores[:, :subs] = rng.uniform(6.0, 7.0, (ROWS, subs))
    return (scores.astype(np.float32), np.ones((ROWS, keys), bool), np.zeros(keys, bool),
            np.zeros(ROWS, bool), subs)


def window_pass(rng, keys, subs):
    """Causal bounds that leave rows empty or start them late."""
    scores = (rng.standard_normal((ROWS, keys)) * 4).astype(np.float32)
    positions = np.arange(keys)
    first = rng.integers(0, keys + 2, ROWS)
    last = first + rng.integers(-1, keys, ROWS)
    attend = (positions[None, :] >= first[:, None]) & (positions[None, :] <= last[:, None])
    return scores, attend, np.zeros(keys, bool), np.zeros(ROWS, bool), subs


def default_passes(seed):
    rng = np.random.default_rng(seed)
    passes = []
    for subs in (4, 2):
        passes += [random_pass(rng, 1, 5.0, subs), random_pass(rng, 3, 5.0, subs),
                   random_pass(rng, 17, 40.0, subs), random_pass(rng, 200, 10.0, subs),
                   extreme_pass(rng, 300, subs), window_pass(rng, 40, subs)]
    passes.append(flat_pass(rng, 2400, 4))
    passes.append(rising_pass(rng, 2400, 4))
    passes.append(rising_pass(rng, 1200, 2))
    passes.append((np.zeros((ROWS, 0), np.float32), np.zeros((ROWS, 0), bool),
                   np.zeros(0, bool), np.zeros(ROWS, bool), 4))
    return passes


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write weight-unit vectors from the model.")
    parser.add_argument("--out", default="build/model/wgt_vectors.txt")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    lines = []
    for scores, attend, key_flag, row_flag, subs in default_passes(args.seed):
        lines += pass_lines(scores, attend, key_flag, row_flag, subs)
    with open(args.out, "w") as stream:
        stream.write("\n".join(lines) + "\n")
    print(f"{args.out}: {sum(1 for line in lines if line[0] == 'P')} passes, "
          f"{sum(1 for line in lines if line[0] == 'K')} keys")
    return 0


if __name__ == "__main__":
    sys.exit(main())
