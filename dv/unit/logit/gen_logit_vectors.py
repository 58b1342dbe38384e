#!/usr/bin/env python3
"""Bank writes and score items for the hh_logit unit testbench, with the items the model expects."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import hh_arith  # noqa: E402
import hh_fp  # noqa: E402
from hh_params import P  # noqa: E402

NUM_ROWS = 8
LOGIT_LAT = P["LOGIT_LAT"]
LOAD_LEAD = 6  # the last bank write of a pass lands this many cycles before its START
KIND_DATA = P["KIND_DATA"]
KIND_START = P["KIND_START"]
KIND_END = P["KIND_END"]
KIND_JOB_END = P["KIND_JOB_END"]
POS_MAX = (1 << 24) - 1
NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
FP32_MAX = 0x7F7FFFFF
FP32_MAX_F = float(np.finfo(np.float32).max)
SPECIAL_VALUES = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000,
                  0x3F800000, 0xBF800000, FP32_MAX, 0xFF7FFFFF]
NONFINITE = [NAN, POS_INF, NEG_INF, 0x7F800001, 0xFFC00000]


def f32(bits):
    return hh_fp.bits_f32(np.asarray(bits, np.uint32))


def bits(values):
    return hh_fp.f32_bits(np.asarray(values, np.float32)).astype(np.int64)


def pack(words, width):
    value = 0
    for i, word in enumerate(words):
        value |= (int(word) & ((1 << width) - 1)) << (i * width)
    return "%x" % value


def random_f32(rng, count, low=0, high=255):
    """FP32 bit patterns whose biased exponents are uniform from low to high, so every
    binade is met, zeros, subnormals and non-finite values included."""
    exps = rng.integers(low, high + 1, count)
    return (rng.integers(0, 2, count) << 31 | exps << 23 | rng.integers(0, 1 << 23, count)).astype(
        np.int64)


class Bank:
    """What the testbench has written into one logit bank."""

    def __init__(self):
        self.softcap = 0
        self.alibi = 0
        self.cap = 0
        self.slopes = np.zeros(NUM_ROWS, np.int64)
        self.qpos = np.zeros(NUM_ROWS, np.int64)


class Stream:
    """Cycle-stamped bank writes and score items, and the expected items."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.port_free = {"C": 0, "A": 0, "S": 0, "Q": 0}
        self.item_free = 4
        self.pass_count = 0
        self.freed = {}  # pass number -> cycle of its logit_bank_free pulse
        self.banks = [Bank(), Bank()]
        self.expected = 0
        self.long_passes = 0

    def write(self, port, earliest, text):
        cycle = max(earliest, self.port_free[port]) + int(self.rng.choice((0, 0, 0, 1, 2)))
        self.lines.append((cycle, 0, "W %d %s %s" % (cycle, port, text)))
        self.port_free[port] = cycle + 1
        return cycle

    def item(self, cycle, long, kind, tag, attend, qnf, knf, position, s_in, s_out, qnf_out):
        self.lines.append((cycle, 1, "K %d %d %d %d %02x %02x %d %d %s %s %02x" % (
            cycle, long, kind, tag, attend, qnf, knf, position, pack(s_in, 32), pack(s_out, 32),
            qnf_out)))
        self.expected += 1

    def reset(self, cycle, length):
        self.lines.append((cycle, 2, "R %d %d" % (cycle, length)))

    def text(self):
        return "".join(line + "\n" for _, _, line in sorted(self.lines, key=lambda x: (x[0], x[1])))


# EXPECTED SCORES


def transformed(bank, scores, position):
    """s' of the eight rows of one key, and the flags the bank adds to the queries."""
    s = f32(scores)
    if bank.softcap:
        s = hh_arith.capped(s, f32(np.full(NUM_ROWS, bank.cap)))
    if bank.alibi:
        distance = int(position) - bank.qpos
        s = hh_arith.biased(s, hh_arith.bias(f32(bank.slopes), distance))
    flags = 0
    cap_bad = not np.isfinite(f32(bank.cap))
    slope_bad = ~np.isfinite(f32(bank.slopes))
    for r in range(NUM_ROWS):
        if (bank.softcap and cap_bad) or (bank.alibi and slope_bad[r]):
            flags |= 1 << r
    return bits(s), flags


# PASSES


def logit_pass(st, spec):
    """Writes and items of one pass. spec holds the pass's settings and its keys: scores
    [keys, 8] as FP32 bits and positions [keys]."""
    rng = st.rng
    n = st.pass_count
    st.pass_count += 1
    bank_index = n % 2
    bank = st.banks[bank_index]
    softcap, alibi = spec["softcap"], spec["alibi"]
    long = bool(softcap or alibi)

    # Bank writes, after the pulse of the bank's previous pass, the settings first
    earliest = st.freed.get(n - 2, -1) + 1
    last = st.write("C", earliest, "%d %d %d" % (bank_index, softcap, alibi))
    earliest = last + 1
    bank.softcap, bank.alibi = softcap, alibi
    if softcap:
        bank.cap = spec["cap"]
        last = max(last, st.write("A", earliest, "%d %08x" % (bank_index, bank.cap)))
    if alibi:
        for port, values, target in (("S", spec["slopes"], bank.slopes),
                                     ("Q", spec["qpos"], bank.qpos)):
            # the rows in one to three writes, each with its own enables
            order = rng.permutation(NUM_ROWS)
            cuts = sorted(rng.choice(np.arange(1, NUM_ROWS), int(rng.integers(0, 3)),
                                     replace=False))
            for rows in np.split(order, cuts):
                mask = sum(1 << int(r) for r in rows)
                # rows not enabled carry junk, which must not land
                data = [int(values[r]) if mask >> r & 1 else int(rng.integers(0, 1 << 24))
                        for r in range(NUM_ROWS)]
                width = 32 if port == "S" else 24
                last = max(last, st.write(port, earliest, "%d %02x %s" % (
                    bank_index, mask, pack(data, width))))
                target[rows] = np.asarray(values)[rows]
    if long:
        st.long_passes += 1

    # Items
    t = max(st.item_free, last + LOAD_LEAD)
    tag = spec.get("tag", int(rng.integers(0, 4)))
    qnf = spec.get("qnf", int(rng.integers(0, 256)) if rng.random() < 0.2 else 0)
    flags = transformed(bank, np.zeros(NUM_ROWS, np.int64), 0)[1] if long else 0
    junk = rng.integers(0, 1 << 32, NUM_ROWS)
    marker_out = junk if not long else np.zeros(NUM_ROWS, np.int64)
    st.item(t, long, KIND_START, tag, int(rng.integers(0, 256)), qnf, 0, 0, junk, marker_out,
            qnf | flags)
    t += 1 + int(rng.choice((0, 0, 1, 3)))
    for scores, position in zip(spec["scores"], spec["positions"]):
        attend = int(rng.integers(0, 256)) if rng.random() < 0.5 else 0xFF
        knf = int(rng.random() < 0.05)
        if long:
            out, _ = transformed(bank, scores, position)
        else:
            out = scores
        st.item(t, long, KIND_DATA, tag, attend, qnf, knf, int(position), scores, out,
                qnf | flags)
        t += 1
        if not spec.get("tight"):
            t += int(rng.choice((0, 0, 0, 0, 1, 2, 5)))
    junk = rng.integers(0, 1 << 32, NUM_ROWS)
    marker_out = junk if not long else np.zeros(NUM_ROWS, np.int64)
    st.item(t, long, KIND_END, tag, 0, qnf, 0, 0, junk, marker_out, qnf | flags)
    st.freed[n] = t + (LOGIT_LAT if long else 0)
    st.item_free = t + LOGIT_LAT + 1 + int(rng.choice((0, 0, 2, 7)))
    if spec.get("job_end", rng.random() < 0.3):
        junk = rng.integers(0, 1 << 32, NUM_ROWS)
        st.item(st.item_free, 0, KIND_JOB_END, tag, 0, 0, 0, 0, junk, junk, 0)
        st.item_free += 1 + int(rng.choice((0, 1)))
    return t


# PASS SETTINGS

CAPS = [30.0, 5.0, 50.0, 100.0, 0.0, -20.0, 1.0]
SLOPE_SETS = [8, 12, 16, 64]


def alibi_set(rng, heads):
    """Eight consecutive slopes of the usual ALiBi set of a model with the given heads."""
    geometric = [2.0 ** (-8.0 * i / heads) for i in range(1, heads + 1)]
    power = 1 << (heads.bit_length() - 1)
    if power != heads:
        low = [2.0 ** (-8.0 * i / power) for i in range(1, power + 1)]
        high = [2.0 ** (-4.0 * i / power) for i in range(1, 2 * power + 1)][0::2]
        geometric = low + high[:heads - power]
    first = int(rng.integers(0, max(1, heads - NUM_ROWS + 1)))
    values = (geometric * 2)[first:first + NUM_ROWS]
    return bits(values)


def random_cap(rng):
    choice = rng.random()
    if choice < 0.6:
        return int(bits(float(rng.choice(CAPS)))) if rng.random() < 0.5 else int(
            bits(rng.uniform(5.0, 100.0)))
    if choice < 0.85:
        return int(random_f32(rng, 1)[0])
    return int(rng.choice(SPECIAL_VALUES + NONFINITE))


def random_slopes(rng):
    choice = rng.random()
    if choice < 0.5:
        return alibi_set(rng, int(rng.choice(SLOPE_SETS)))
    if choice < 0.7:
        return bits(rng.uniform(-1.0, 1.0, NUM_ROWS))
    slopes = random_f32(rng, NUM_ROWS)
    special = rng.random(NUM_ROWS) < 0.3
    slopes[special] = rng.choice(SPECIAL_VALUES + NONFINITE[:2], int(special.sum()))
    return slopes


def score_mix(rng, count, spread=None):
    """Scores [count, 8]: a spread around zero, every binade, and the segment edges of T."""
    kind = rng.random()
    if spread is None and kind < 0.4:
        spread = float(rng.choice((0.5, 2.0, 10.0, 40.0)))
    if spread is not None:
        return bits(rng.uniform(-spread / 2, spread / 2, (count, NUM_ROWS)))
    if kind < 0.7:
        return random_f32(rng, count * NUM_ROWS, 0, 254).reshape(count, NUM_ROWS)
    edges = np.asarray(hh_arith.TANH_EDGES, np.float32)
    picked = rng.choice(edges, count * NUM_ROWS)
    steps = rng.integers(-2, 3, count * NUM_ROWS)
    near = bits(picked) + steps
    signs = rng.integers(0, 2, count * NUM_ROWS) << 31
    return ((near & 0x7FFFFFFF) | signs).reshape(count, NUM_ROWS)


def random_spec(rng, softcap=None, alibi=None, keys=None):
    mode = int(rng.integers(0, 4))
    spec = {
        "softcap": (mode & 1) if softcap is None else softcap,
        "alibi": (mode >> 1) if alibi is None else alibi,
    }
    count = int(rng.integers(1, 24)) if keys is None else keys
    if rng.random() < 0.05:
        count = 0
    spec["cap"] = random_cap(rng)
    spec["slopes"] = random_slopes(rng)
    base = int(rng.choice((0, int(rng.integers(0, 1 << 24)), POS_MAX - 40)))
    spec["qpos"] = np.minimum(base + rng.integers(0, 8, NUM_ROWS), POS_MAX)
    spec["positions"] = np.clip(base - count + rng.integers(-4, 8) + np.arange(count), 0, POS_MAX)
    spec["scores"] = score_mix(rng, count)
    return spec


# SCENARIOS


def scenario_random(st, rng, count):
    for _ in range(count):
        logit_pass(st, random_spec(rng))


def scenario_edges(st, rng):
    """Every binade of u, the segment edges of T, distances at both ends of their range,
    and caps and slopes that are zero, negative, subnormal and non-finite."""
    edges = np.asarray(hh_arith.TANH_EDGES, np.float32)
    edge_bits = bits(edges)
    near = np.concatenate([(edge_bits + step) & 0x7FFFFFFF for step in (-2, -1, 0, 1, 2)])
    near = near[(near & 0x7F800000) != 0x7F800000]
    near = np.concatenate([near, near | (1 << 31)])
    # every biased exponent from 0 to 255, both signs, at random mantissas
    binades = np.concatenate([np.arange(256) << 23 | rng.integers(0, 1 << 23, 256),
                              np.arange(256) << 23, (np.arange(256) << 23) | 0x7FFFFF])
    binades = np.concatenate([binades, binades | (1 << 31)])
    for values, cap in ((near, 30.0), (binades, 5.0), (near, -100.0), (binades, 1.0)):
        values = rng.permutation(values)
        count = -(-values.size // NUM_ROWS)
        values = np.resize(values, count * NUM_ROWS).reshape(count, NUM_ROWS)
        for start in range(0, count, 40):
            spec = random_spec(rng, softcap=1, alibi=int(rng.integers(0, 2)), keys=0)
            spec["scores"] = values[start:start + 40]
            spec["positions"] = rng.integers(0, POS_MAX + 1, spec["scores"].shape[0])
            spec["cap"] = int(bits(cap))
            spec["slopes"] = alibi_set(rng, 8)
            spec["qnf"] = 0
            spec["tight"] = True
            logit_pass(st, spec)

    # distances of 0, +-1, +-(2^24 - 2) and +-(2^24 - 1)
    for qpos, positions in ((np.zeros(NUM_ROWS, np.int64), [0, 1, POS_MAX - 1, POS_MAX, 2, 0]),
                            (np.full(NUM_ROWS, POS_MAX), [POS_MAX, 0, 1, POS_MAX - 1, POS_MAX]),
                            (np.array([0, 1, 2, POS_MAX - 2, POS_MAX - 1, POS_MAX, 7, 1 << 23]),
                             [0, POS_MAX, 1 << 23, (1 << 23) - 1, 3])):
        for slopes in (bits([1.0, -1.0, 0.5, 2.0 ** -8, 3.0, -2.0 ** -24, 1.0 + 2.0 ** -23,
                             FP32_MAX_F]),
                       np.array([0, 0x80000000, 1, 0x807FFFFF, 0x00800000, 0x80800000,
                                 0x7F7FFFFF, 0xFF7FFFFF], np.int64)):
            spec = random_spec(rng, softcap=int(rng.integers(0, 2)), alibi=1, keys=0)
            spec["qpos"] = qpos
            spec["positions"] = np.array(positions)
            spec["slopes"] = slopes
            spec["scores"] = score_mix(rng, len(positions))
            logit_pass(st, spec)

    # caps: zero, both signs of zero, negative, subnormal, the extremes, non-finite
    for cap in [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0xC1A00000, 0x00800000,
                FP32_MAX, 0xFF7FFFFF] + NONFINITE:
        for alibi in (0, 1):
            spec = random_spec(rng, softcap=1, alibi=alibi, keys=6)
            spec["cap"] = cap
            logit_pass(st, spec)
    # non-finite slopes in some rows, with and without SOFTCAP, and with the flag unused
    for softcap, alibi in ((0, 1), (1, 1), (1, 0)):
        spec = random_spec(rng, softcap=softcap, alibi=alibi, keys=5)
        spec["slopes"] = np.array([NAN, 0x3F000000, POS_INF, 0, NEG_INF, 1, 0x7F800001,
                                   0x3E000000], np.int64)
        spec["cap"] = int(bits(50.0))
        logit_pass(st, spec)
    # non-finite scores
    spec = random_spec(rng, softcap=1, alibi=1, keys=4)
    spec["scores"] = np.resize(np.array(NONFINITE + [0, FP32_MAX, 0x80000000], np.int64),
                               (4, NUM_ROWS))
    logit_pass(st, spec)
    spec = random_spec(rng, softcap=0, alibi=1, keys=4)
    spec["scores"] = np.resize(np.array(NONFINITE + [1, 0x80000001, 0x3F800000], np.int64),
                               (4, NUM_ROWS))
    logit_pass(st, spec)



def scenario_banks(st, rng, count):
    """Both banks alternating at the gate's pace, every mix of settings, the writes of a
    bank right after the pulse of its previous pass, stale non-finite values that a pass
    does not read, and passes without logit and JOB_END items between them."""
    modes = [(1, 0), (0, 1), (1, 1), (0, 0), (1, 1), (0, 0), (0, 0), (0, 1), (1, 0), (0, 0)]
    for k in range(count):
        softcap, alibi = modes[k % len(modes)]
        spec = random_spec(rng, softcap=softcap, alibi=alibi, keys=int(rng.integers(1, 12)))
        # a NaN CAP or slope that the bank's next pass must not read
        if k % 5 == 0:
            spec["cap"] = NAN
        if k % 7 == 3:
            spec["slopes"] = np.array([NAN] * NUM_ROWS, np.int64)
        spec["tight"] = True
        spec["job_end"] = k % 3 == 0
        logit_pass(st, spec)
    # passes that write nothing but their settings, one key each
    for k in range(6):
        logit_pass(st, random_spec(rng, softcap=k % 2, alibi=(k // 2) % 2, keys=1))


def scenario_reset(st, rng):
    """A reset in the middle of a logit pass, then traffic from the first cycle after it."""
    for _ in range(2):
        logit_pass(st, random_spec(rng, softcap=1, alibi=1, keys=6))
    logit_pass(st, random_spec(rng, softcap=1, alibi=1, keys=40))
    cut = max(c for c, kind, _ in st.lines if kind == 1) - 20
    length = 3
    kept = []
    for cycle, kind, line in st.lines:
        fields = line.split()
        if kind == 1:
            due = cycle + (LOGIT_LAT if fields[2] == "1" else 0)
            if cycle >= cut or due >= cut:
                st.expected -= 1
                if cycle < cut:
                    # driven, never leaves
                    fields[2] = "-1"
                    kept.append((cycle, kind, " ".join(fields)))
                continue
        elif cycle >= cut:
            continue
        kept.append((cycle, kind, line))
    st.lines = kept
    st.reset(cut, length)
    back = cut + length
    # the banks start again from bank 0 and hold nothing that the next passes do not write
    st.pass_count = 0
    st.freed = {}
    st.banks = [Bank(), Bank()]
    st.port_free = {port: back for port in st.port_free}
    st.item(back, 0, KIND_JOB_END, 1, 0, 0, 0, 0, np.zeros(NUM_ROWS, np.int64),
            np.zeros(NUM_ROWS, np.int64), 0)
    st.item_free = back + 1
    for k in range(6):
        logit_pass(st, random_spec(rng, softcap=k % 2, alibi=(k // 2) % 2))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", default="all",
                        choices=("all", "random", "edges", "banks", "reset"))
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    st = Stream(rng)
    if args.test in ("all", "random"):
        scenario_random(st, rng, 60)
    if args.test in ("all", "edges"):
        scenario_edges(st, rng)
    if args.test in ("all", "banks"):
        scenario_banks(st, rng, 40)
    if args.test in ("all", "reset"):
        scenario_reset(st, rng)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "logit.txt").write_text(st.text())
    print("%s: %d lines, %d expected items, %d logit passes" % (
        args.test, len(st.lines), st.expected, st.long_passes))
    return 0


if __name__ == "__main__":
    sys.exit(main())
