import dataclasses
import pathlib
import sys

import numpy as np

import hh_fp as fp
from hh_params import P

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "scripts"))
import gen_pwl_tables  # noqa: E402
import gen_rope_table  # noqa: E402
import gen_tanh_table  # noqa: E402

DOT_WIDTH = 128
FRAC = 24
ONE_FIX = 1 << FRAC
TAKE_FIX = 11 * ONE_FIX
TAIL_FIX = -6 * ONE_FIX
DROP_FIX = -20 * ONE_FIX
X_LIMIT = 128 * ONE_FIX
L_MIN = -(1 << 31)
L_MAX = (1 << 31) - 1
LOG2E_Q20 = 1512775
WINDOW_W = 40  # aligned chunk-sum window, 16 bits of it below the largest product

FP32_MAX = float(np.finfo(np.float32).max)
FP32_TINY = 2.0 ** -126
FP32_TINY_EDGE = 2.0 ** -126 * (1.0 - 2.0 ** -25)
FP32_NAN_BITS = 0x7FC00000

OP_HOLD = P["OP_HOLD"]
OP_UPDATE = P["OP_UPDATE"]
OP_TAKE = P["OP_TAKE"]
OP_SCALE = P["OP_SCALE"]
OP_MERGE = P["OP_MERGE"]
OP_COPY = P["OP_COPY"]

# The tables are the committed constants, because a fresh fit can differ in its last bit
# from one floating-point library to another.
SIG_TABLE, EXP2_TABLE = (np.array(table, dtype=np.int64)
                         for table in gen_pwl_tables.committed_tables())
ROPE_ANGLES, ROPE_GAIN = gen_rope_table.committed_table()
TANH_TABLE = np.array(gen_tanh_table.committed_table(), dtype=np.int64)

PHASE_BITS = 48
PHASE_MASK = (1 << PHASE_BITS) - 1
ANGLE_W = 22  # z of the micro-rotations, units of 2^-24 of a turn
ROPE_OUT_SHIFT = 5
ROPE_EXP_OFFSET = 14  # rotated exponent T - 14


# R32 ROUNDING


def limit(values, low, high):
    """np.clip without its per-call overhead, which dominated the weight loop."""
    return np.minimum(np.maximum(values, low), high)


def r32(exact):
    """R32 of values whose exact result is held in float64 (exactly or rounded to odd)."""
    exact = np.asarray(exact, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        result = exact.astype(np.float32)
    magnitude = np.abs(exact)
    if not (magnitude < FP32_TINY).any() and not np.isinf(result).any():
        return result
    result = np.where(np.isinf(result) & ~np.isinf(exact),
                      np.copysign(np.float32(FP32_MAX), exact).astype(np.float32), result)
    tiny = np.copysign(np.float32(FP32_TINY), exact).astype(np.float32)
    small = np.where(magnitude >= FP32_TINY_EDGE, tiny, np.float32(0))
    result = np.where(magnitude < FP32_TINY, small, result)
    return np.where(result == 0, np.float32(0), result).astype(np.float32)


def sum_to_odd(p, q):
    """p + q rounded to odd in float64, so that a later R32 rounds the exact sum once."""
    p = np.asarray(p, dtype=np.float64)
    q = np.asarray(q, dtype=np.float64)
    s = p + q
    back = s - p
    error = (p - (s - back)) + (q - back)
    even = (s.view(np.int64) & 1) == 0
    toward = np.nextafter(s, np.where(error > 0, np.inf, -np.inf))
    return np.where((error != 0) & even & np.isfinite(s), toward, s)


def operand(values):
    """FP32 operand as read by the datapath: a subnormal is zero."""
    values = np.asarray(values, dtype=np.float32)
    return np.where(np.abs(values) < np.float32(FP32_TINY), np.float32(0), values)


def f64(values):
    return np.asarray(values, dtype=np.float64)


def mul(a, b):
    return r32(f64(operand(a)) * f64(operand(b)))


def sub(a, b):
    return r32(sum_to_odd(f64(operand(a)), -f64(operand(b))))


def add(a, b):
    return r32(sum_to_odd(f64(operand(a)), f64(operand(b))))


def fused(a, b, addend_exact):
    """R32(a * b + addend), with the product and the addend exact in float64."""
    return r32(sum_to_odd(f64(operand(a)) * f64(operand(b)), addend_exact))


# SCORES


def chunk_sum(q_sign, q_mag, q_exp, k_sign, k_mag, k_exp):
    """Aligned-window sum of one chunk for every row and key: [rows, keys] FP32."""
    pm = q_mag[:, None, :] * k_mag[None, :, :]
    pe = q_exp[:, None, :] + k_exp[None, :, :]
    live = pm != 0
    has = live.any(axis=2)
    top = np.where(live, pe, -(1 << 20)).max(axis=2)
    top = np.where(has, top, 0)
    shift = np.maximum(top[:, :, None] - pe, 0)
    aligned = np.where(live & (shift < WINDOW_W), (pm << 16) >> np.minimum(shift, 62), 0)
    negative = (q_sign[:, None, :] ^ k_sign[None, :, :]) == 1
    total = np.where(negative, -aligned, aligned).sum(axis=2)
    scale = np.exp2(np.where(has, top - 16, 0).astype(np.float64))
    return r32(np.where(has, total.astype(np.float64) * scale, 0.0))


def key_format(raw, dtype):
    """Sign, magnitude and exponent of the key format that a decoded element maps to."""
    return fp.decode_element(raw, dtype)


def pack_key(sign, mag, exp):
    """Key-format words (KEY_W bits, the exponent in two's complement)."""
    exp_mask = (1 << P["KEY_EXP_W"]) - 1
    return (np.asarray(sign, np.int64) << P["KEY_SIGN_BIT"]
            | (np.asarray(exp, np.int64) & exp_mask) << P["KEY_EXP_LSB"]
            | np.asarray(mag, np.int64) << P["KEY_MAG_LSB"])


def dot_products(q_raw, k_raw, dtype, block=256):
    """FP32 dot products [rows, keys] of BF16 queries and cache keys."""
    return key_dot_products(q_raw, *key_format(k_raw, dtype), block=block)


def key_dot_products(q_raw, ks, km, ke, block=256):
    """FP32 dot products [rows, keys] of BF16 queries and keys in the key format."""
    rows, d = q_raw.shape
    keys = km.shape[0]
    qs, qm, qe = fp.decode_element(q_raw, P["DTYPE_BF16"])
    chunks = [slice(c, min(c + DOT_WIDTH, d)) for c in range(0, d, DOT_WIDTH)]
    out = np.zeros((rows, keys), np.float32)
    for start in range(0, keys, block):
        part = slice(start, min(start + block, keys))
        values = [chunk_sum(qs[:, c], qm[:, c], qe[:, c], ks[part, c], km[part, c],
                            ke[part, c]) for c in chunks]
        out[:, part] = values[0] if len(values) == 1 else add(values[0], values[1])
    return out


def scores(q_raw, key, k_scale_bits, smscale_bits):
    """FP32 scores [rows, keys] of BF16 queries and keys (sign, mag, exp) in the key format."""
    sc = mul(fp.bits_f32(np.uint32(smscale_bits)), fp.bits_f32(k_scale_bits))
    return mul(key_dot_products(q_raw, *key), sc[None, :])


# KEY ROTATION


def phases(positions, steps):
    """(p F_i) mod 2^48 [keys, pairs] of key positions p below 2^24 and steps F_i."""
    p = np.asarray(positions, np.int64)[:, None]
    f = np.asarray(steps, np.int64)[None, :] & PHASE_MASK
    low = f & 0xFFFFFF
    high = f >> 24
    return (p * low + (((p * high) & 0xFFFFFF) << 24)) & PHASE_MASK


def _aligned(sign, mag, exp, top):
    shift = np.minimum(np.maximum(top - exp, 0), 62)
    value = (mag * ROPE_GAIN) >> shift
    return np.where(sign == 1, -value, value)


def _rotated_element(w, top):
    mag = (np.abs(w) + (1 << (ROPE_OUT_SHIFT - 1))) >> ROPE_OUT_SHIFT
    live = mag != 0
    return ((live & (w < 0)).astype(np.int64), mag,
            np.where(live, top - ROPE_EXP_OFFSET, 0).astype(np.int64))


def rotate_pairs(x, y, phase):
    """Pairs of decoded elements x = (sign, mag, exp) and y turned by phase (48 bits).

    Returns the rotated x and y, each as (sign, mag, exp) in the key format. Arrays of any
    one shape.
    """
    xs, xm, xe = (np.asarray(v, np.int64) for v in x)
    ys, ym, ye = (np.asarray(v, np.int64) for v in y)
    phase = np.asarray(phase, np.int64) & PHASE_MASK

    # Alignment to the larger leading one
    none = np.int64(-(1 << 20))
    tx = np.where(xm != 0, xe + np.frexp(xm.astype(np.float64))[1] - 1, none)
    ty = np.where(ym != 0, ye + np.frexp(ym.astype(np.float64))[1] - 1, none)
    top = np.maximum(tx, ty)
    top = np.where(top == none, 0, top)
    u = _aligned(xs, xm, xe, top)
    v = _aligned(ys, ym, ye, top)

    # Quarter turns and the rest of the angle
    quarter = ((phase >> 46) + ((phase >> 45) & 1)) & 3
    z = (phase >> 24) & ((1 << ANGLE_W) - 1)
    z = np.where(z >= 1 << (ANGLE_W - 1), z - (1 << ANGLE_W), z)

    # Micro-rotations
    for i, angle in enumerate(ROPE_ANGLES, start=1):
        d = np.where(z >= 0, 1, -1)
        u, v = u - d * (v >> i), v + d * (u >> i)
        z = z - d * angle

    # Quadrant fold
    fold_u = np.choose(quarter, [u, -v, -u, v])
    fold_v = np.choose(quarter, [v, u, -v, -u])
    return _rotated_element(fold_u, top), _rotated_element(fold_v, top)


def pair_elements(mode, width):
    """Element indices of x and y of every pair, for ROPE_MODE mode and rotated width R."""
    pairs = np.arange(width // 2)
    if mode == P["RMODE_INTERLEAVED"]:
        return 2 * pairs, 2 * pairs + 1
    if mode == P["RMODE_HALF"]:
        return pairs, pairs + width // 2
    raise ValueError(mode)


def rotate_key(key, phase, mode, width):
    """Key elements (sign, mag, exp), each [keys, d], with pair i of the first width
    elements turned by phase[:, i]. Elements past width leave as they came."""
    first, second = pair_elements(mode, width)
    out = [np.array(part, np.int64, copy=True) for part in key]
    x = [part[:, first] for part in out]
    y = [part[:, second] for part in out]
    turned_x, turned_y = rotate_pairs(x, y, phase)
    for part, new_x, new_y in zip(out, turned_x, turned_y):
        part[:, first] = new_x
        part[:, second] = new_y
    return tuple(out)


# SOFT CAP AND BIAS


# Tanh: T = u below 2^-13, 16 segments a binade to 1 and 32 from 1 to 8, then +-1
TANH_SMALL_E = 114
TANH_ONE_E = 127
TANH_BIG_E = 130
TANH_Y_FRAC = 26


def _tanh_segments():
    """(binade e, first segment k, segment bits) of every binade of the table."""
    return [(e, 16 * (e + 13), 4) if e < 0 else (e, 208 + 32 * e, 5) for e in range(-13, 3)]


# u at the start of every segment, then the bound from which T is +-1
TANH_EDGES = [2.0 ** e * (1 + j / 2 ** bits) for e, _, bits in _tanh_segments()
              for j in range(2 ** bits)] + [8.0]
TANH_ONE = 8.0


def tanh_t(u):
    """T(u) of the arithmetic note, FP32, for FP32 u of any shape."""
    u_bits = fp.f32_bits(u).astype(np.int64)
    sign = u_bits >> 31
    biased = (u_bits >> 23) & 0xFF
    frac = u_bits & 0x7FFFFF
    e = biased - 127
    table = biased >= TANH_SMALL_E
    table &= biased < TANH_BIG_E
    below_one = biased < TANH_ONE_E

    # segment, offset and scale
    k = np.where(below_one, 16 * (e + 13) + (frac >> 19), 208 + 32 * e + (frac >> 18))
    x = np.where(below_one, frac & 0x7FFFF, frac & 0x3FFFF)
    p = np.where(below_one, e, 0)
    entry = TANH_TABLE[np.where(table, k, 0)]
    q = (x * x) >> 20
    y = entry[..., 0] + ((entry[..., 1] * x + 4 * entry[..., 2] * q) >> 18)
    magnitude = r32(np.ldexp(y.astype(np.float64), np.where(table, p, 0) - TANH_Y_FRAC))
    segment_value = np.where(sign == 1, -magnitude, magnitude)

    out = np.where(biased == 0, np.float32(0), np.asarray(u, np.float32))
    out = np.where(table, segment_value, out)
    out = np.where((biased >= TANH_BIG_E) & (biased < 255),
                   np.where(sign == 1, np.float32(-1), np.float32(1)), out)
    out = np.where(biased == 255, fp.bits_f32(np.uint32(FP32_NAN_BITS)), out)
    return out.astype(np.float32)


@dataclasses.dataclass
class LogitPass:
    softcap: bool
    alibi: bool
    cap: np.uint32  # FP32 bits, read with SOFTCAP
    slopes: np.ndarray  # FP32 bits per row, read with ALIBI
    qpos: np.ndarray  # query position per row, with ALIBI
    kpos: np.ndarray  # key position per key of the pass, with ALIBI

    def row_flags(self):
        """Rows whose query the pass flags: every row for a non-finite CAP, and each row
        whose own slope is non-finite."""
        flags = np.zeros(len(self.slopes), bool)
        if self.softcap:
            flags |= not np.isfinite(fp.bits_f32(self.cap))
        if self.alibi:
            flags |= ~np.isfinite(fp.bits_f32(self.slopes))
        return flags


def _nonfinite(values):
    with np.errstate(invalid="ignore"):
        return ~np.isfinite(np.asarray(values, dtype=np.float32))


def canonical_nan(result, bad):
    """result with 0x7FC00000 wherever bad is set."""
    return np.where(bad, fp.bits_f32(np.uint32(FP32_NAN_BITS)), result).astype(np.float32)


def capped(u, cap):
    """c = R32(CAP x T(u)), 0x7FC00000 for a non-finite u or CAP."""
    u = np.asarray(u, dtype=np.float32)
    cap = np.asarray(cap, dtype=np.float32)
    bad = _nonfinite(u) | _nonfinite(cap)
    with np.errstate(all="ignore"):
        result = mul(cap, tanh_t(np.where(bad, np.float32(0), u)))
    return canonical_nan(result, bad)


def bias(slope, distance):
    """b = R32(m x D) for an exact integer distance D, 0x7FC00000 for a non-finite m."""
    slope = np.asarray(slope, dtype=np.float32)
    bad = _nonfinite(slope)
    with np.errstate(all="ignore"):
        exact = f64(operand(np.where(bad, np.float32(0), slope))) * np.asarray(distance,
                                                                              np.float64)
    return canonical_nan(r32(exact), bad)


def biased(c, b):
    """s' = R32(c + b), 0x7FC00000 for a non-finite operand."""
    bad = _nonfinite(c) | _nonfinite(b)
    with np.errstate(all="ignore"):
        result = add(np.where(bad, np.float32(0), c), np.where(bad, np.float32(0), b))
    return canonical_nan(result, bad)


def logit_scores(u, logit):
    """Scores [rows, keys] of a logit pass from the scores u of the pass."""
    s = np.asarray(u, dtype=np.float32)
    if logit.softcap:
        s = capped(s, fp.bits_f32(logit.cap))
    if logit.alibi:
        distance = logit.kpos[None, :] - logit.qpos[:, None]
        s = biased(s, bias(fp.bits_f32(logit.slopes)[:, None], distance))
    return s


# WEIGHT UNITS


def x_of(d_value):
    """X(D): RNE(D 2^24) limited to +-128."""
    limited = limit(f64(d_value), -129.0, 129.0)
    return limit(np.rint(limited * ONE_FIX).astype(np.int64), -X_LIMIT, X_LIMIT)


def sigmoid_units(x):
    """W (format W) and Y (format L) for -6 <= x <= 11."""
    x = np.asarray(x, dtype=np.int64)
    seg = (x >> 20) + 96
    seg = limit(seg, 0, SIG_TABLE.shape[0] - 1)
    dx = (x >> 4) & 0xFFFF
    entry = SIG_TABLE[seg]
    w = entry[..., 0] + ((entry[..., 1] * dx + (1 << 13)) >> 14)
    y = entry[..., 2] + ((entry[..., 3] * dx + (1 << 11)) >> 12)
    return w, y


def exp2_steps(t):
    """e = 2^(t / 2^16) as float64 (an FP32 value exactly) and P, e in format W."""
    n = t >> 16
    f = t & 0xFFFF
    entry = EXP2_TABLE[limit(f >> 10, 0, EXP2_TABLE.shape[0] - 1)]
    m = entry[..., 0] + ((entry[..., 1] * (f & 0x3FF) + (1 << 7)) >> 8)
    e = m.astype(np.float64) * np.exp2((n - 23).astype(np.float64))
    shift = limit(-(n + 1), 1, 62)  # P = RNE(m / 2^shift), shift 8 to 58
    quotient = m >> shift
    remainder = m - (quotient << shift)
    half = np.int64(1) << (shift - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return e, quotient + up


def exp_tail(x):
    """(w FP32, R, Q) of the second-order exponential tail for -20 <= x < -6."""
    x = np.asarray(x, dtype=np.int64)
    t1 = ((x >> 8) * LOG2E_Q20) >> 20
    t2 = 2 * t1 - (1 << 16)
    e1, r = exp2_steps(t1)
    e2, q = exp2_steps(t2)
    return r32(sum_to_odd(e1, -2.0 * e2)), r, q


def weights(x):
    """Region (0 drop, 1 sigmoid, 2 tail, 3 take), w, 1 - w and new L for arguments x."""
    x = np.asarray(x, dtype=np.int64)
    inside = (x >= TAIL_FIX) & (x <= TAKE_FIX)
    tail = (x >= DROP_FIX) & (x < TAIL_FIX)
    big_w, y = sigmoid_units(np.where(inside, x, 0))
    tail_w, tail_r, tail_q = exp_tail(np.where(tail, x, TAIL_FIX - 1))
    region = np.where(x > TAKE_FIX, 3, np.where(inside, 1, np.where(tail, 2, 0)))
    w = np.where(region == 1, (big_w.astype(np.float64) / ONE_FIX).astype(np.float32),
                 np.where(region == 2, tail_w, np.where(region == 3, 1.0, 0.0)))
    omw = np.where(region == 1, (ONE_FIX - big_w) / ONE_FIX,
                   np.where(region == 2, (ONE_FIX - tail_r + 2 * tail_q) / ONE_FIX,
                            np.where(region == 3, 0.0, 1.0)))
    new_l = np.where(region == 1, y, np.where(region == 2, x - tail_r + tail_q, 0))
    return region, w.astype(np.float32), omw.astype(np.float32), new_l.astype(np.int64)


# STATES


@dataclasses.dataclass
class RowState:
    s: np.ndarray  # FP32 per row
    lnw: np.ndarray  # format L per row, int64
    o: np.ndarray  # FP32 per row and lane
    empty: np.ndarray
    poison: np.ndarray


def empty_state(rows, d):
    return RowState(np.zeros(rows, np.float32), np.zeros(rows, np.int64),
                    np.zeros((rows, d), np.float32), np.ones(rows, bool), np.zeros(rows, bool))


def substreams(d):
    return 4 // -(-d // DOT_WIDTH)


@dataclasses.dataclass
class WeightItem:
    sub: int
    sub_b: int
    op: np.ndarray  # per row
    w: np.ndarray  # FP32 per row
    omw: np.ndarray  # FP32 per row
    attend: np.ndarray


def merge_decision(a_s, a_l, a_empty, b_s, b_l, b_empty):
    """Case, w, 1 - w and result L of merging b into a, per row."""
    x = x_of(sub(b_s, a_s)) + a_l - b_l
    region, w, omw, y = weights(x)
    new_l = limit(b_l + y, L_MIN, L_MAX)
    use_b = ~b_empty & (a_empty | (region == 3))
    mix = ~a_empty & ~b_empty & ((region == 1) | (region == 2))
    return use_b, mix, w, omw, new_l


def weight_pass(scores_f32, attend, key_flag, row_flag, subs):
    """Weight items of one pass and the END state, as hh_wgt sends them.

    scores_f32 [rows, keys], attend [rows, keys], key_flag [keys] (K side),
    row_flag [rows] (query or SM_SCALE). Returns the key items, the seven END items
    and the END state (s, L, empty, poison).
    """
    rows, count = scores_f32.shape
    state_s = np.zeros((4, rows), np.float32)
    state_l = np.zeros((4, rows), np.int64)
    state_empty = np.ones((4, rows), bool)
    poison = np.zeros(rows, bool)
    items = []

    # Keys i to i + S - 1 sit on different substreams, so they are evaluated together.
    for start in range(0, count, subs):
        n = min(subs, count - start)
        keys = slice(start, start + n)
        att = attend[:, keys].T
        hit = att & (key_flag[keys][:, None] | row_flag[None, :])
        poisoned = poison[None, :] | np.logical_or.accumulate(hit, axis=0)
        poison = poisoned[-1]
        live = att & ~poisoned
        s_i = scores_f32[:, keys].T
        x = x_of(sub(s_i, state_s[:n])) + state_l[:n]
        region, w, omw, new_l = weights(x)
        take = live & (state_empty[:n] | (region == 3))
        update = live & ~take & ((region == 1) | (region == 2))
        op = np.where(take, OP_TAKE, np.where(update, OP_UPDATE, OP_HOLD))
        item_w = np.where(take, np.float32(1), np.where(update, w, np.float32(0)))
        item_omw = np.where(take, np.float32(0), np.where(update, omw, np.float32(1)))
        for j in range(n):
            items.append(WeightItem(j, 0, op[j], item_w[j].astype(np.float32),
                                    item_omw[j].astype(np.float32), att[j].copy()))
        changed = take | update
        state_s[:n] = np.where(changed, s_i, state_s[:n])
        state_l[:n] = np.where(take, 0, np.where(update, new_l, state_l[:n]))
        state_empty[:n] &= ~changed

    merges, final = substream_merge(state_s, state_l, state_empty, poison)
    return items, merges, final


def _merge_items(sub_a, sub_b, use_b, mix, w, omw, poison, attend_zero):
    hold = np.float32(0), np.float32(1)
    scale_op = np.where(mix & ~poison, OP_SCALE, OP_HOLD)
    merge_op = np.where(poison, OP_HOLD, np.where(mix, OP_MERGE,
                                                  np.where(use_b, OP_COPY, OP_HOLD)))
    scale = WeightItem(sub_a, sub_b, scale_op, np.where(scale_op == OP_SCALE, w, hold[0]),
                       np.where(scale_op == OP_SCALE, omw, hold[1]), attend_zero)
    merge_w = np.where(merge_op == OP_MERGE, w, np.where(merge_op == OP_COPY, 1.0, 0.0))
    merge_omw = np.where(merge_op == OP_MERGE, omw, np.where(merge_op == OP_COPY, 0.0, 1.0))
    merge = WeightItem(sub_a, sub_b, merge_op, merge_w.astype(np.float32),
                       merge_omw.astype(np.float32), attend_zero)
    return scale, merge


def _merged(a, b, use_b, mix, new_l):
    s = np.where(use_b | mix, b[0], a[0])
    lnw = np.where(use_b, b[1], np.where(mix, new_l, a[1]))
    return s.astype(np.float32), lnw.astype(np.int64), a[2] & b[2]


def substream_merge(state_s, state_l, state_empty, poison):
    rows = state_s.shape[1]
    zero = np.zeros(rows, bool)
    sub = [(state_s[j], state_l[j], state_empty[j]) for j in range(4)]
    d01 = merge_decision(*sub[0], *sub[1])
    d23 = merge_decision(*sub[2], *sub[3])
    m01 = _merged(sub[0], sub[1], d01[0], d01[1], d01[4])
    m23 = _merged(sub[2], sub[3], d23[0], d23[1], d23[4])
    d02 = merge_decision(*m01, *m23)
    final = _merged(m01, m23, d02[0], d02[1], d02[4])
    scale01, merge01 = _merge_items(0, 1, d01[0], d01[1], d01[2], d01[3], poison, zero)
    scale23, merge23 = _merge_items(2, 3, d23[0], d23[1], d23[2], d23[3], poison, zero)
    scale02, merge02 = _merge_items(0, 2, d02[0], d02[1], d02[2], d02[3], poison, zero)
    s = np.where(poison | final[2], np.float32(0), final[0]).astype(np.float32)
    lnw = np.where(poison | final[2], 0, final[1]).astype(np.int64)
    empty = final[2] & ~poison
    flags = empty.astype(np.int64) << P["FIN_EMPTY_BIT"] | poison.astype(
        np.int64) << P["FIN_POISON_BIT"]
    end = WeightItem(0, 0, flags, s, lnw, zero)
    return [scale01, scale23, merge01, merge23, scale02, merge02, end], (s, lnw, empty, poison)


# OUTPUT UPDATE


def apply_keys(o, op, w, omw, v_exact, v_scale):
    """Applies the items of keys on substreams 0 to n - 1 (op, w, omw [n, rows]) to o."""
    n = op.shape[0]
    target = o[:n]
    if (op == OP_UPDATE).any():
        c = mul(w, v_scale[:, None])
        update = fused(target, omw[:, :, None], v_exact[:, None, :] * f64(c)[:, :, None])
        target = np.where((op == OP_UPDATE)[:, :, None], update, target)
    if (op == OP_TAKE).any():
        take = r32(v_exact * f64(operand(v_scale))[:, None])
        target = np.where((op == OP_TAKE)[:, :, None], take[:, None, :], target)
    o[:n] = target


def apply_merge_item(o, item):
    """Applies one substream-merge item (SCALE, MERGE, COPY or HOLD per row) to o."""
    sub_a = item.sub
    sub_b = item.sub_b
    op = item.op
    if (op == OP_SCALE).any():
        scaled = mul(o[sub_b], item.w[:, None])
        o[sub_b] = np.where((op == OP_SCALE)[:, None], scaled, o[sub_b])
    if (op == OP_MERGE).any() or (op == OP_COPY).any():
        merged = fused(o[sub_a], item.omw[:, None], f64(operand(o[sub_b])))
        o[sub_a] = np.where((op == OP_MERGE)[:, None], merged,
                            np.where((op == OP_COPY)[:, None], o[sub_b], o[sub_a]))


def output_pass(items, merges, v_values, v_scales, subs, rows, d):
    """Output state [4, rows, d] after the key items and the six merge items."""
    o = np.zeros((4, rows, d), np.float32)
    if items:
        ops = np.array([item.op for item in items]).reshape(-1, rows)
        item_w = np.array([item.w for item in items], np.float32).reshape(-1, rows)
        item_omw = np.array([item.omw for item in items], np.float32).reshape(-1, rows)
    for start in range(0, len(items), subs):
        keys = slice(start, min(start + subs, len(items)))
        if (ops[keys] != OP_HOLD).any():
            apply_keys(o, ops[keys], item_w[keys], item_omw[keys], v_values[keys],
                       v_scales[keys])
    for item in merges[:-1]:
        apply_merge_item(o, item)
    return o


# PASS


def attention_pass(q_raw, k_raw, v_raw, k_scale, v_scale, dtype, smscale, attend, rope=None,
                   blocks=None, logit=None):
    """State of the rows after one pass. rope is None or (ROPE_MODE, R, phases [keys, R / 2])
    for a RoPE pass, whose keys are rotated after their flags are taken. blocks is
    (BLOCK_FMT, K block scales, V block scales [keys, B]) for an FP4 pass. logit is a
    LogitPass for a pass of a logit job, whose scores it transforms."""
    rows, d = q_raw.shape
    subs = substreams(d)
    smscale_f = fp.bits_f32(np.uint32(smscale))
    row_flag = (fp.element_nonfinite(q_raw, P["DTYPE_BF16"]).any(axis=1)
                | ~np.isfinite(smscale_f))
    if logit is not None:
        row_flag = row_flag | logit.row_flags()
    if blocks is not None:
        bfmt, k_blocks, v_blocks = blocks
        k_element_flag = fp.fp4_nonfinite(k_raw, k_blocks, bfmt)
        v_element_flag = fp.fp4_nonfinite(v_raw, v_blocks, bfmt)
        key = fp.decode_fp4(k_raw, k_blocks, bfmt)
    else:
        k_element_flag = fp.element_nonfinite(k_raw, dtype).any(axis=1)
        v_element_flag = fp.element_nonfinite(v_raw, dtype).any(axis=1)
        key = key_format(k_raw, dtype)
    key_flag = k_element_flag | ~np.isfinite(fp.bits_f32(k_scale))
    v_flag = v_element_flag | ~np.isfinite(fp.bits_f32(v_scale))
    if rope is not None:
        mode, width, phase = rope
        key = rotate_key(key, phase, mode, width)
    with np.errstate(all="ignore"):
        s_all = scores(q_raw, key, k_scale, smscale)
        if logit is not None:
            s_all = logit_scores(s_all, logit)
        items, merges, final = weight_pass(s_all, attend, key_flag, row_flag, subs)
        if blocks is not None:
            v_values = fp.fp4_values(v_raw, v_blocks, bfmt)
        else:
            v_values = fp.element_values(v_raw, dtype)
        v_scales = fp.bits_f32(v_scale)
        o = output_pass(items, merges, v_values, v_scales, subs, rows, d)
        attends = np.array([item.attend for item in items], bool).reshape(-1, rows)
        out_poison = (attends & v_flag[:, None]).any(axis=0)
    s, lnw, empty, poison = final
    poison = poison | out_poison
    return RowState(np.where(poison, np.float32(0), s).astype(np.float32),
                    np.where(poison, 0, lnw).astype(np.int64), o[0].copy(),
                    empty & ~poison, poison)


# PARTITION MERGE


def merge_states(a, b):
    """Merges state b (the later partition) into state a, as a merge job does."""
    poison = a.poison | b.poison
    with np.errstate(all="ignore"):
        use_b, mix, w, omw, new_l = merge_decision(a.s, a.lnw, a.empty, b.s, b.lnw, b.empty)
        scaled = mul(b.o, w[:, None])
        merged = fused(a.o, omw[:, None], f64(operand(scaled)))
    o = np.where(use_b[:, None], b.o, np.where(mix[:, None], merged, a.o))
    s = np.where(use_b | mix, b.s, a.s)
    lnw = np.where(use_b, b.lnw, np.where(mix, new_l, a.lnw))
    return RowState(s.astype(np.float32), lnw.astype(np.int64), o.astype(np.float32),
                    a.empty & b.empty & ~poison, poison)


# RESULTS


def output_row(state, row):
    d = state.o.shape[1]
    if state.poison[row]:
        return np.full(d, fp.BF16_NAN_BITS, np.uint16)
    if state.empty[row]:
        return np.zeros(d, np.uint16)
    return fp.f32_to_bf16_bits(state.o[row])


def pack_partial_state(state, row):
    d = state.o.shape[1]
    header = np.zeros(8, np.uint32)
    body = np.zeros(d, np.uint32)
    if state.poison[row]:
        header[2] = 1 << (P["PSH_POISON_BIT"] - 64)
        body[:] = FP32_NAN_BITS
    elif state.empty[row]:
        header[2] = 1 << (P["PSH_EMPTY_BIT"] - 64)
    else:
        header[0] = fp.f32_bits(state.s[row])
        header[1] = int(state.lnw[row]) & 0xFFFFFFFF
        body = fp.f32_bits(state.o[row])
    return np.concatenate([header, body]).astype("<u4").view(np.uint8)


def unpack_partial_states(records, d):
    words = np.ascontiguousarray(records).view("<u4")
    s = fp.bits_f32(words[:, 0]).copy()
    o = fp.bits_f32(words[:, 8:8 + d]).copy()
    lnw = words[:, 1].astype(np.int64)
    lnw = np.where(lnw >= 1 << 31, lnw - (1 << 32), lnw)
    flags = words[:, 2]
    poison = ((flags >> (P["PSH_POISON_BIT"] - 64)) & 1) == 1
    with np.errstate(invalid="ignore"):
        poison |= ~np.isfinite(s) | ~np.isfinite(o).all(axis=1)
    empty = (((flags >> (P["PSH_EMPTY_BIT"] - 64)) & 1) == 1) & ~poison
    return RowState(s, lnw, o, empty, poison)
