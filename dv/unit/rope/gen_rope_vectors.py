#!/usr/bin/env python3
"""Bank writes and key items for the hh_rope unit testbench, with the items the model expects."""

import argparse
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import hh_arith  # noqa: E402
import hh_fp  # noqa: E402
from hh_params import P  # noqa: E402

DOT = 128
ROPE_LAT = P["ROPE_LAT"]
GATE_WAIT = ROPE_LAT + 1  # the gate sends nothing after END until the pass has left
LOAD_LEAD = 6  # every bank write lands this many cycles before its pass's START
DTYPES = (P["DTYPE_BF16"], P["DTYPE_FP8"], P["DTYPE_INT8"])
MODES = (P["RMODE_NONE"], P["RMODE_INTERLEAVED"], P["RMODE_HALF"])
KIND_DATA = P["KIND_DATA"]
KIND_START = P["KIND_START"]
KIND_END = P["KIND_END"]
KIND_JOB_END = P["KIND_JOB_END"]
POS_MAX = (1 << 24) - 1
PHASE_MASK = (1 << 48) - 1


def dec_words(sign, mag, exp):
    """Decoded-element words, DEC_W bits each."""
    exp_mask = (1 << P["DEC_EXP_W"]) - 1
    return (np.asarray(sign, np.int64) << P["DEC_SIGN_BIT"]
            | (np.asarray(exp, np.int64) & exp_mask) << P["DEC_EXP_LSB"]
            | np.asarray(mag, np.int64) << P["DEC_MAG_LSB"])


def pack(words, width):
    value = 0
    for i, w in enumerate(words):
        value |= int(w) << (i * width)
    return "%x" % value


class Stream:
    """Cycle-stamped bank writes and key items, and the expected items."""

    def __init__(self, rng, alibi_rng):
        self.rng = rng
        # ALiBi bits come from a generator of their own, so that a seed's passes stay
        # as they were up to its first tree pass with ALiBi.
        self.alibi_rng = alibi_rng
        self.lines = []
        self.write_free = 0  # first cycle the write ports are free
        self.item_free = 4  # first cycle a key item may arrive
        self.pass_count = 0
        self.end_left = {}  # pass number -> cycle after its END left
        self.expected = 0
        self.reset_at = None

    def write(self, earliest, text):
        cycle = max(earliest, self.write_free) + self.rng.choice((0, 0, 0, 1, 2))
        self.lines.append((cycle, 0, "W %d %s" % (cycle, text)))
        self.write_free = cycle + 1
        return cycle

    def item(self, cycle, long, kind, tag, pos, chunk, last, scale, nonfinite, elem_in, elem_out,
             position=0):
        self.lines.append((cycle, 1, "K %d %d %d %d %d %d %d %d %08x %d %s %s" % (
            cycle, long, kind, tag, pos, position, chunk, last, scale, nonfinite, elem_in, elem_out)))
        self.expected += 1

    def reset(self, cycle, length):
        self.lines.append((cycle, 2, "R %d %d" % (cycle, length)))

    def text(self):
        return "".join(line + "\n" for _, _, line in sorted(self.lines, key=lambda x: (x[0], x[1])))


def random_codes(rng, dtype, count, exponents=None):
    if dtype == P["DTYPE_BF16"]:
        codes = rng.integers(0, 1 << 16, count)
        if exponents is not None:
            codes = (codes & 0x807F) | (np.asarray(exponents) << 7)
        elif rng.random() < 0.7:
            # Pairs of nearby exponents
            base = int(rng.integers(1, 255))
            exps = np.clip(base + rng.integers(-12, 13, count), 0, 255)
            codes = (codes & 0x807F) | (exps << 7)
        return codes
    return rng.integers(0, 256, count)


def rope_pass(st, spec):
    """Writes and items of one pass. spec holds the pass's settings and keys."""
    rng = st.rng
    n = st.pass_count
    bank = n % 2
    st.pass_count += 1
    mode, dim, hd = spec["mode"], spec["dim"], spec["hd"]
    d = 64 << hd
    width = d >> dim
    rope = mode != P["RMODE_NONE"]
    if spec.get("codes") is not None:
        spec["keys"] = len(spec["codes"])
        spec["kfirst"] = min(spec["kfirst"], POS_MAX + 1 - spec["keys"])
    keys = spec["keys"]
    kfirst = spec["kfirst"]
    tree, prefix, tsize = spec.get("tree", 0), spec.get("prefix", 0), spec.get("tsize", 0)
    alibi = spec.get("alibi", 0)
    # A tree pass with ALiBi takes the long path for its key positions, RoPE or not
    long = rope or bool(tree and alibi)

    # Bank writes, after the END of the bank's previous pass has left
    earliest = st.end_left.get(n - 2, 0)
    st.write(earliest, "C %d %d %d %d %d %d %d %d %d" % (bank, mode, dim, hd, kfirst, tree, alibi, prefix,
                                                         tsize))
    steps = spec["steps"]
    if long:
        beats = list(range(width // 8)) if rope else []
        rng_py = random.Random(int(rng.integers(1 << 30)))
        rng_py.shuffle(beats)
        maps = list(range((tsize + 3) // 4)) if tree else []
        ops = [("F", b) for b in beats] + [("M", b) for b in maps]
        rng_py.shuffle(ops)
        for op, b in ops:
            if op == "F":
                words = [int(w) for w in steps[4 * b:4 * b + 4]]
                st.write(0, "F %d %d %s" % (bank, b, pack(words, 64)))
            else:
                words = [int(w) for w in spec["bitmaps"][4 * b:4 * b + 4]]
                words += [0] * (4 - len(words))
                st.write(0, "M %d %d %s" % (bank, b, pack(words, 64)))

    # Key elements and the model's rotation
    dtype = spec["dtype"]
    sign, mag, exp = (np.zeros((keys, 2 * DOT), np.int64) for _ in range(3))
    codes = spec.get("codes")
    if codes is None:
        codes = np.stack([random_codes(rng, dtype, 2 * DOT) for _ in range(keys)]) if keys else \
            np.zeros((0, 2 * DOT), np.int64)
    sign[:], mag[:], exp[:] = hh_fp.decode_element(codes, dtype)
    positions = np.arange(kfirst, kfirst + keys, dtype=np.int64)
    if tree:
        below = (1 << tsize) - 1
        for k in range(keys):
            m = int(positions[k]) - prefix
            if 0 <= m < tsize:
                count = bin(int(spec["bitmaps"][m]) & below).count("1")
                positions[k] = prefix + max(count, 1) - 1
    out = [sign.copy(), mag.copy(), exp.copy()]
    if rope and keys:
        phase = hh_arith.phases(positions, np.asarray([w & PHASE_MASK for w in steps[:width // 2]], np.int64))
        rot = hh_arith.rotate_key([part[:, :d] for part in (sign, mag, exp)], phase, mode, width)
        for part, new in zip(out, rot):
            part[:, :d] = new
    elem_in = dec_words(sign, mag, exp)
    elem_out = hh_arith.pack_key(*out)

    # Items
    t = max(st.item_free, st.write_free - 1 + LOAD_LEAD)
    tag = spec.get("tag", int(rng.integers(0, 4)))
    scale = int(rng.integers(0, 1 << 32))
    st.item(t, long, KIND_START, tag, 0, 0, 0, 0, 0, "0", "0")
    t += 1 + int(rng.choice((0, 0, 1, 3)))
    chunks = 2 if hd == P["HD_256"] else 1
    for k in range(keys):
        flag = int(rng.random() < 0.05)
        kscale = int(rng.integers(0, 1 << 32))
        # The key leaves with its phase position on the long path, its own on the short
        position = int(positions[k]) if long else int(kfirst + k)
        for c in range(chunks):
            lo = c * DOT
            st.item(t, long, KIND_DATA, tag, int(kfirst + k), c, int(c == chunks - 1), kscale, flag,
                    pack(elem_in[k, lo:lo + DOT], P["DEC_W"]), pack(elem_out[k, lo:lo + DOT], P["KEY_W"]),
                    position)
            t += 1
        t += int(rng.choice((0, 0, 0, 0, 1, 2))) if not spec.get("tight") else 0
    st.item(t, long, KIND_END, tag, 0, 0, 0, 0, 0, "0", "0")
    st.end_left[n] = t + (ROPE_LAT if long else 0) + 1
    st.item_free = t + GATE_WAIT + int(rng.choice((0, 0, 2, 7)))
    if spec.get("job_end", rng.random() < 0.3):
        st.item(st.item_free, 0, KIND_JOB_END, tag, 0, 0, 0, 0, 0, "0", "0")
        st.item_free += 1 + int(rng.choice((0, 1)))
    return t


def random_steps(rng, count, special=False):
    steps = [int(rng.integers(0, 1 << 63)) for _ in range(count)]
    if special:
        choices = [0, PHASE_MASK, (1 << 64) - 1, 1, 1 << 45, (1 << 46) - 1, 3 << 45, 1 << 47]
        for i in range(count):
            if rng.random() < 0.4:
                steps[i] = choices[int(rng.integers(0, len(choices)))]
    return steps


def random_spec(rng, mode=None, tree=None, keys=None):
    spec = {
        "mode": int(rng.choice(MODES)) if mode is None else mode,
        "dim": int(rng.integers(0, 3)),
        "hd": int(rng.integers(0, 3)),
        "dtype": int(rng.choice(DTYPES)),
        "keys": int(rng.integers(1, 24)) if keys is None else keys,
    }
    spec["steps"] = random_steps(rng, 128, special=rng.random() < 0.3)
    is_tree = (rng.random() < 0.3) if tree is None else tree
    start = int(rng.choice((0, int(rng.integers(0, 1 << 24)), POS_MAX - 40)))
    if is_tree:
        tsize = int(rng.integers(1, 65))
        prefix = min(int(rng.integers(0, 1 << 24)), POS_MAX - tsize)
        first = max(0, prefix - int(rng.integers(0, 6)))
        spec.update(tree=1, prefix=prefix, tsize=tsize,
                    bitmaps=[int(rng.integers(0, 1 << 63)) * 2 + int(rng.integers(0, 2)) for _ in range(64)])
        spec["kfirst"] = first
        spec["keys"] = min(spec["keys"] + 10, prefix + tsize - first)
    else:
        spec["kfirst"] = min(start, POS_MAX + 1 - spec["keys"])
    if rng.random() < 0.1:
        spec["keys"] = 0
    return spec


# SCENARIOS


def scenario_random(st, rng, count):
    for _ in range(count):
        spec = random_spec(rng)
        spec["alibi"] = int(st.alibi_rng.random() < 0.5)
        rope_pass(st, spec)


def scenario_modes(st, rng):
    """Every pairing, width and head dimension, with and without a tree."""
    for mode in MODES[1:]:
        for hd in range(3):
            for dim in range(3):
                for tree in (0, 1):
                    spec = random_spec(rng, mode=mode, tree=bool(tree))
                    spec.update(hd=hd, dim=dim)
                    rope_pass(st, spec)
    # Trees with ALiBi, with and without RoPE, and ALiBi without a tree
    for mode in MODES:
        for hd in range(3):
            for tree in (0, 1):
                spec = random_spec(rng, mode=mode, tree=bool(tree))
                spec.update(hd=hd, alibi=1)
                rope_pass(st, spec)


def scenario_edges(st, rng):
    """Quadrant edges, extreme steps and positions, every BF16 exponent and every
    FP8 and INT8 code."""
    quarter = 1 << 46
    edges = []
    for q in range(4):
        for off in (-1, 0, 1):
            edges += [(q * quarter + (1 << 45) + off * (1 << 24)) & PHASE_MASK,
                      (q * quarter + off) & PHASE_MASK]
    # The fold changes quarter between 2^45 - 1 and 2^45 past each quarter turn
    for q in range(4):
        edges += [(q * quarter + (1 << 45) - 1) & PHASE_MASK, (q * quarter - (1 << 24)) & PHASE_MASK]
    # Position 1 with steps that land on the edges, in both pairings and both chunks
    for mode, hd in [(P["RMODE_INTERLEAVED"], hd) for hd in range(3)] + [(P["RMODE_HALF"], 2)]:
        spec = random_spec(rng, mode=mode, tree=False, keys=2)
        spec.update(hd=hd, dim=0, kfirst=1, dtype=P["DTYPE_BF16"])
        steps = [edges[i % len(edges)] for i in range(128)]
        steps[5] = (1 << 64) - 1
        spec["steps"] = steps
        rope_pass(st, spec)
    # Largest pairs of one binade at eighth turns, whose rotated magnitude is the largest
    spec = random_spec(rng, mode=P["RMODE_INTERLEAVED"], tree=False, keys=3)
    spec.update(hd=2, dim=0, kfirst=1, dtype=P["DTYPE_BF16"])
    spec["steps"] = [(((2 * i + 1) << 45) + (i % 3 - 1)) & PHASE_MASK for i in range(128)]
    exps = rng.integers(1, 255, 2 * DOT).repeat(2)[:2 * DOT]
    spec["codes"] = np.stack([(rng.integers(0, 2, 2 * DOT) << 15) | (exps << 7) | 0x7F for _ in range(3)])
    rope_pass(st, spec)
    # Every BF16 exponent against a neighbour and a far partner
    for start in range(0, 256, 64):
        spec = random_spec(rng, mode=P["RMODE_HALF"], tree=False, keys=4)
        spec.update(hd=2, dim=0, dtype=P["DTYPE_BF16"])
        exps = np.arange(start, start + 64)
        rows = []
        for k in range(4):
            partner = np.roll(exps, k * 5) if k % 2 else np.clip(exps + rng.integers(-3, 4, 64), 0, 255)
            e = np.concatenate([exps, exps, partner, partner])
            rows.append(random_codes(rng, P["DTYPE_BF16"], 2 * DOT, exponents=e))
        spec["codes"] = np.stack(rows)
        rope_pass(st, spec)
    # Every FP8 and INT8 code on both sides of a pair
    for dtype in (P["DTYPE_FP8"], P["DTYPE_INT8"]):
        spec = random_spec(rng, mode=P["RMODE_INTERLEAVED"], tree=False, keys=16)
        spec.update(hd=2, dim=0, dtype=dtype)
        allc = np.arange(256)
        rows = []
        for k in range(16):
            pair = np.empty(2 * DOT, np.int64)
            pair[0::2] = allc[k * 16:(k + 1) * 16].repeat(8)
            pair[1::2] = np.roll(allc, 37 * k)[:DOT]
            rows.append(pair)
        spec["codes"] = np.stack(rows)
        rope_pass(st, spec)
    # Positions where phases wrap, zero steps, zero pairs
    spec = random_spec(rng, mode=P["RMODE_HALF"], tree=False, keys=12)
    spec.update(hd=1, dim=0, kfirst=POS_MAX - 11)
    spec["steps"][0] = 0
    spec["steps"][1] = PHASE_MASK
    codes = np.stack([random_codes(rng, spec["dtype"], 2 * DOT) for _ in range(12)])
    codes[:, 2] = 0
    codes[:, 66] = 0x80 if spec["dtype"] == P["DTYPE_FP8"] else 0x8000 if spec["dtype"] == P["DTYPE_BF16"] else 0
    codes[3] = 0
    spec["codes"] = codes
    rope_pass(st, spec)


def scenario_alternate(st, rng, count):
    """RoPE, plain and ALiBi passes back to back at the gate's pace, with rejected
    jobs between them."""
    for k in range(count):
        mode = MODES[1 + k % 2] if k % 3 != 2 else P["RMODE_NONE"]
        spec = random_spec(rng, mode=mode, tree=(k % 4 == 1))
        spec["tight"] = True
        spec["job_end"] = True
        # Trees with ALiBi at k = 5, 13, 21, 29 (without RoPE at 5 and 29), and plain
        # passes with ALiBi and no tree at k = 2, 8, 14, 20, 26
        spec["alibi"] = int(k % 8 == 5 or k % 6 == 2)
        rope_pass(st, spec)
        if k % 3 == 0:
            st.item(st.item_free, 0, KIND_JOB_END, int(rng.integers(0, 4)), 0, 0, 0, 0, 0, "0", "0")
            st.item_free += 1


def scenario_reset(st, rng):
    """A reset in the middle of a RoPE pass, then traffic from the first cycle after it."""
    for _ in range(2):
        rope_pass(st, random_spec(rng, mode=P["RMODE_INTERLEAVED"], tree=False, keys=6))
    spec = random_spec(rng, mode=P["RMODE_HALF"], tree=False, keys=40)
    spec["hd"] = 2
    spec["dim"] = 0
    rope_pass(st, spec)
    # Cut it: drop every item that has not left by the reset
    cut = max(c for c, kind, _ in st.lines if kind == 1) - 30
    length = 3
    kept = []
    for cycle, kind, line in st.lines:
        fields = line.split()
        if kind == 1:
            due = cycle + (ROPE_LAT if fields[2] == "1" else 0)
            if cycle >= cut or due >= cut:
                st.expected -= 1
                if cycle < cut:
                    # Driven, never leaves
                    fields[2] = "-1"
                    kept.append((cycle, kind, " ".join(fields)))
                continue
        elif cycle >= cut:
            continue
        kept.append((cycle, kind, line))
    st.lines = kept
    st.reset(cut, length)
    back = cut + length
    # First cycle after the reset: a settings write and a JOB_END
    st.pass_count = 0
    st.end_left = {}
    st.write_free = back
    st.item_free = back
    st.item(back, 0, KIND_JOB_END, 1, 0, 0, 0, 0, 0, "0", "0")
    st.item_free = back + 1
    for k in range(6):
        rope_pass(st, random_spec(rng, mode=MODES[k % 3], tree=(k == 4)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", default="random", choices=("random", "modes", "edges", "alternate", "reset"))
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    st = Stream(rng, np.random.default_rng((args.seed, 1)))
    if args.test == "random":
        scenario_random(st, rng, 60)
    elif args.test == "modes":
        scenario_modes(st, rng)
    elif args.test == "edges":
        scenario_edges(st, rng)
    elif args.test == "alternate":
        scenario_alternate(st, rng, 30)
    else:
        scenario_reset(st, rng)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "rope.txt").write_text(st.text())
    print("%s: %d lines, %d expected items" % (args.test, len(st.lines), st.expected))
    return 0


if __name__ == "__main__":
    sys.exit(main())
