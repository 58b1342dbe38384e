import itertools
import sys

import numpy as np

import gen_case
import gen_tree
import gen_tree_faults
import hh_fp as fp
import hh_model as model
from gen_case import BF16, FP8, INT8, GUARD_BYTES, SENTINEL
from hh_desc import Descriptor
from hh_params import P

ROPE_BASE = 0x0000_00BC_0000_0000
RECORD_BYTES = 1 << P["ROPE_REC_LOG2"]
RECORD_WORDS = RECORD_BYTES // 8
PHASE_BITS = 48
PHASE_MASK = (1 << PHASE_BITS) - 1
POSITION_LIMIT = 1 << P["POS_W"]

INTERLEAVED = P["RMODE_INTERLEAVED"]
HALF = P["RMODE_HALF"]
STYLES = (INTERLEAVED, HALF)
FULL = P["RDIM_FULL"]
HALF_WIDTH = P["RDIM_HALF"]
QUARTER = P["RDIM_QUARTER"]
WIDTHS = (FULL, HALF_WIDTH, QUARTER)

DECODE = P["JOB_DECODE"]
PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
MERGE = P["JOB_MERGE"]
NONE = P["SMODE_NONE"]
HEAD = P["SMODE_HEAD"]
TOKEN = P["SMODE_TOKEN"]
CONFIGS = ((BF16, NONE), (FP8, HEAD), (FP8, TOKEN), (INT8, HEAD), (INT8, TOKEN))
ROPE_FIELDS = ("rope_mode", "rope_dim", "rope_index")
FP32_ONE = 0x3F80_0000


def rotated_width(desc_or_dim, width):
    d = desc_or_dim if isinstance(desc_or_dim, int) else desc_or_dim.head_dim
    return d >> width


# FREQUENCY RECORDS


def random_word(rng):
    return int.from_bytes(rng.bytes(8), "little")


def llama_freqs(pairs, base=10000.0):
    """Phase steps of the usual table, theta_i = base^(-i / pairs) radians per position."""
    turns = base ** (-np.arange(pairs) / pairs) / (2 * np.pi)
    return [int(round(t * 2.0 ** PHASE_BITS)) & PHASE_MASK for t in turns]


def random_freqs(rng, pairs):
    return [random_word(rng) & PHASE_MASK for _ in range(pairs)]


# Steps at the quarter and eighth turns where the fold and the micro-rotations meet, the
# smallest and the largest step, and steps at the edge of the 24 phase bits that the
# rotation drops.
EDGE_FREQS = (0, PHASE_MASK, 1 << 45, 1 << 46, 1 << 47, (1 << 45) - 1, (1 << 46) + 1,
              (1 << 45) + (1 << 23), 1 << 24, (1 << 24) - 1, 1, 3 << 45, (5 << 45) - 1)


def edge_freqs(rng, pairs):
    """Edge steps in a random order, the rest random."""
    words = random_freqs(rng, pairs)
    for i, edge in enumerate(rng.permutation(len(EDGE_FREQS))[:pairs]):
        words[i] = EDGE_FREQS[int(edge)]
    return words


def mixed_freqs(rng, pairs, kind=None):
    kind = kind or rng.choice(["llama", "random", "edge"])
    if kind == "llama":
        return llama_freqs(pairs, float(rng.choice([10000.0, 500000.0, 100.0])))
    if kind == "edge":
        return edge_freqs(rng, pairs)
    return random_freqs(rng, pairs)


def write_freqs(case, index, freqs, high_share=0.3):
    """Writes frequency record index. Words past freqs get random words, and a share of the
    others random bits 63:48, which the engine must ignore."""
    rng = case.rng
    words = [random_word(rng) for _ in range(RECORD_WORDS)]
    high = [0] * RECORD_WORDS
    for i, step in enumerate(freqs):
        words[i] = step & PHASE_MASK
        high[i] = random_word(rng) >> PHASE_BITS if rng.random() < high_share else 0
    case.place_rope(index, words, high)


def set_rope(desc, style, width, record):
    for name, value in zip(ROPE_FIELDS, (style, width, record)):
        if not hasattr(desc, name):
            raise AttributeError(f"the descriptor has no field {name}")
        setattr(desc, name, value)
    return desc


def enable_rope(case, style=INTERLEAVED, width=FULL, freqs=None, index=0, base=ROPE_BASE):
    """Turns every decode, prefill and partition job of a finished scenario into a RoPE job
    with one record."""
    case.regs.rope_base = base
    pairs = max(rotated_width(desc, width) // 2 for desc in case.descs)
    write_freqs(case, index, llama_freqs(pairs) if freqs is None else freqs)
    for desc in case.descs:
        if desc.opcode != MERGE:
            set_rope(desc, style, width, index)
    return case


# CASES


class RopeCase(gen_tree_faults.TreeCase):
    """Case with a frequency table and a tree-mask table."""

    def __init__(self, seed, rope_base=ROPE_BASE, **options):
        super().__init__(seed, **options)
        self.regs.rope_base = rope_base
        self.freq_records = set()

    def add_freqs(self, freqs, index=None, high_share=0.3):
        """Writes one frequency record and returns its ROPE_INDEX."""
        if index is None:
            index = min(set(range(len(self.freq_records) + 1)) - self.freq_records)
        self.freq_records.add(index)
        write_freqs(self, index, freqs, high_share)
        return index

    def rope_job(self, seq, style, width, record=None, **options):
        """Attention job over seq that rotates its keys, with a record of its own unless
        one is named."""
        if record is None:
            record = self.add_freqs(mixed_freqs(self.rng, rotated_width(seq.head_dim,
                                                                          width) // 2))
        return set_rope(self.job(seq, **options), style, width, record)

    def write(self, folder, timeout=None):
        """The cycle limit counts the keys of the passes, so that a long sequence read
        only near its end gets a limit of its own size."""
        if timeout is None:
            keys = 0
            for desc in self.descs:
                if desc.opcode == MERGE or model.parse_check(desc, self.regs):
                    keys += 1
                    continue
                keys += sum(max(1, p.klast - p.kfirst + 1) for p in model.job_passes(desc))
            timeout = 200000 + 8 * keys
        super().write(folder, timeout)


def far_partition(case, desc, part_first):
    """Moves a one-partition job to partition part_first, with OUT_ADDR placed so that only
    that partition's records are allocated, guarded and checked."""
    records = desc.kvheads * 8 * model.psrec_bytes(desc)
    offset = part_first * records
    base = case.alloc(offset + records + GUARD_BYTES, 512) + offset
    case.mem.write(base, np.full(records + GUARD_BYTES, SENTINEL, np.uint8))
    case.guards.append((base + records, GUARD_BYTES))
    case.regions[id(desc)] = (base, records)
    desc.part_first = part_first
    desc.part_count = 1
    desc.out_addr = base - offset
    return desc


# FLOAT64 ROTATION


def pair_elements(style, rotated):
    pairs = np.arange(rotated // 2)
    if style == INTERLEAVED:
        return 2 * pairs, 2 * pairs + 1
    return pairs, pairs + rotated // 2


def rotate_f64(keys, positions, freqs, style, rotated):
    """Keys [n, d] turned in float64 at 2 pi (p F_i mod 2^48) / 2^48, pair by pair. It is
    written apart from the model's own, so that the check below stays independent."""
    first, second = pair_elements(style, rotated)
    steps = np.array(freqs[:rotated // 2], dtype=np.uint64)
    # The product wraps modulo 2^64, of which 2^48 is a factor, so the phase is exact.
    phase = (np.asarray(positions, dtype=np.uint64)[:, None] * steps[None, :]) & np.uint64(
        PHASE_MASK)
    angle = 2 * np.pi * phase.astype(np.float64) / 2.0 ** PHASE_BITS
    out = np.array(keys, dtype=np.float64)
    x = out[:, first].copy()
    y = out[:, second].copy()
    out[:, first] = x * np.cos(angle) - y * np.sin(angle)
    out[:, second] = x * np.sin(angle) + y * np.cos(angle)
    return out


# FUNCTION


def grid_of(opcode):
    """One job for every pair style, rotated width and head dimension, over every cache type
    and scale mode, G = 1, 2 and 8 and every page size, in an order the seed shifts."""

    def build(seed):
        case = RopeCase(seed)
        rng = case.rng
        shift = int(rng.integers(0, 30))
        for n, (style, width, d) in enumerate(itertools.product(STYLES, WIDTHS, (64, 128, 256))):
            dtype, smode = CONFIGS[(n + shift) % len(CONFIGS)]
            group = (1, 2, 8)[(n + n // 3 + shift) % 3]
            page_size = (16, 32, 64)[(n // 2 + shift) % 3]
            kvheads = int(rng.integers(1, 3))
            kvfirst = int(rng.integers(0, 2))
            length = int(rng.choice([1, 2, 17, 64, 100, 181, 260]))
            window = int(rng.choice([0, 0, 0, 5, 40]))
            seq = case.add_sequence(length, page_size, dtype, d, heads=kvfirst + kvheads,
                                    smode=smode)
            options = dict(group=group, kvheads=kvheads, kvfirst=kvfirst, smode=smode,
                           window=window)
            if opcode == PREFILL:
                tokens = min(length, int(rng.integers(1, 8 // group + 1)))
                options.update(opcode=PREFILL, tokens=tokens,
                               qpos=int(rng.integers(0, length - tokens + 1)))
            case.submit(case.rope_job(seq, style, width, **options))
        return case
    return build


def scenario_rope_positions(seed):
    """Passes that begin in mid-page or after a window cut, a lone key at position 0,
    partitions away from the start, and passes near the last position 2^24 - 2, where every
    phase wraps, with records of zero, largest, quarter-turn and random steps."""
    case = RopeCase(seed)
    rng = case.rng
    zero = case.add_freqs([0] * 64)
    largest = case.add_freqs([PHASE_MASK] * 64, high_share=1.0)
    edges = case.add_freqs(edge_freqs(rng, 64))

    # window cuts in mid-page
    seq = case.add_sequence(500, 32, FP8, 128, heads=2)
    for record in (zero, largest, edges):
        case.submit(case.rope_job(seq, INTERLEAVED, FULL, record, group=8, kvheads=2,
                                  window=37))
    seq = case.add_sequence(300, 16, INT8, 128, heads=1, smode=TOKEN)
    case.submit(case.rope_job(seq, HALF, HALF_WIDTH, edges, opcode=PREFILL, group=2, tokens=4,
                              qpos=77, window=50, smode=TOKEN))
    case.submit(case.rope_job(seq, HALF, FULL, opcode=PREFILL, group=1, tokens=8, qpos=292,
                              window=3, smode=TOKEN))

    # one key, at position 0
    seq = case.add_sequence(1, 16, BF16, 64, heads=1)
    case.submit(case.rope_job(seq, INTERLEAVED, QUARTER, largest, group=4))

    # partitions from PART_FIRST 2, half pairs across both chunks at d = 256
    seq = case.add_sequence(700, 16, BF16, 256, heads=1)
    part = case.submit(case.rope_job(seq, HALF, FULL, opcode=PARTITION, group=4, part_pages=3,
                                     part_count=3, part_first=2))
    case.submit(case.merge_job(part))

    # near the last position
    last = POSITION_LIMIT - 1
    seq = case.add_sequence(last, 64, FP8, 128, first=last - 200)
    case.submit(case.rope_job(seq, INTERLEAVED, FULL, group=8, window=150))
    case.submit(case.rope_job(seq, HALF, HALF_WIDTH, edges, group=2, window=70))
    case.submit(case.rope_job(seq, HALF, QUARTER, opcode=PREFILL, group=1, tokens=8,
                              qpos=last - 9, window=100))
    seq = case.add_sequence(last, 64, INT8, 64, smode=TOKEN, first=last - 300)
    part = case.rope_job(seq, INTERLEAVED, HALF_WIDTH, opcode=PARTITION, group=2, smode=TOKEN,
                         part_pages=4, part_count=1)
    case.submit(far_partition(case, part, (1 << P["PART_W"]) - 1))
    case.submit(case.merge_job(part))

    # a 64-node tree at the end of the longest sequence
    size = 64
    bitmaps = gen_tree.random_tree(rng, size, 0.7)
    tree = gen_tree.add_record(case, bitmaps)
    seq = case.add_sequence(last, 32, BF16, 128, smode=NONE, first=last - size - 120)
    for node, group, tokens in ((0, 1, 8), (60, 2, 2)):
        desc = gen_tree.tree_job(case, seq, size, tree, node, group=group, tokens=tokens,
                                 window=100)
        case.submit(set_rope(desc, HALF, HALF_WIDTH, edges))
    return case


def scenario_rope_wrap(seed):
    """Passes at the last positions with zero, largest, half-turn and edge steps, whose
    bits 63:48 are all set: half pairs across both chunks at d = 256, decode, prefill and
    partition jobs that begin in mid-page at a window cut, and a 64-node tree at G = 8 and 1.
    p x F_i wraps many times over, so each phase is exact only if its product is."""
    case = RopeCase(seed)
    rng = case.rng
    last = POSITION_LIMIT - 1
    zero = case.add_freqs([0] * 128, high_share=1.0)
    largest = case.add_freqs([PHASE_MASK] * 128, high_share=1.0)
    half_turn = case.add_freqs([1 << 47] * 128, high_share=1.0)
    edges = case.add_freqs(edge_freqs(rng, 128), high_share=1.0)

    # BF16 at d = 256, half pairs over both chunks
    seq = case.add_sequence(last, 16, BF16, 256, heads=1, smode=NONE, first=last - 300)
    case.submit(case.rope_job(seq, HALF, FULL, largest, group=8, smode=NONE, window=131))
    case.submit(case.rope_job(seq, HALF, FULL, edges, opcode=PREFILL, group=1, tokens=8,
                              qpos=last - 8, window=93, smode=NONE))
    case.submit(case.rope_job(seq, INTERLEAVED, HALF_WIDTH, zero, group=4, smode=NONE,
                              window=45))
    part = case.rope_job(seq, HALF, QUARTER, half_turn, opcode=PARTITION, group=2, smode=NONE,
                         part_pages=16, part_count=1)
    case.submit(far_partition(case, part, (1 << P["PART_W"]) - 1))
    case.submit(case.merge_job(part))

    # INT8 with per-token scales at d = 256, two KV heads
    seq = case.add_sequence(last, 32, INT8, 256, heads=2, smode=TOKEN, first=last - 400)
    case.submit(case.rope_job(seq, INTERLEAVED, FULL, largest, group=2, kvheads=2, smode=TOKEN,
                              window=333))
    case.submit(case.rope_job(seq, HALF, HALF_WIDTH, half_turn, opcode=PREFILL, group=2,
                              tokens=4, qpos=last - 4, kvheads=2, smode=TOKEN, window=250))

    # FP8 at d = 64 with a 64-node tree at the end
    size = 64
    bitmaps = gen_tree.random_tree(rng, size, 0.6)
    tree = gen_tree.add_record(case, bitmaps)
    seq = case.add_sequence(last, 64, FP8, 64, heads=1, first=last - size - 150)
    for node, group, tokens, record in ((0, 8, 1, largest), (56, 1, 8, edges),
                                        (30, 2, 4, half_turn)):
        desc = gen_tree.tree_job(case, seq, size, tree, node, group=group, tokens=tokens,
                                 window=110)
        case.submit(set_rope(desc, INTERLEAVED if group == 1 else HALF, FULL, record))
    case.run()
    check_f64(case, [desc for desc in case.descs if desc.opcode in (DECODE, PREFILL)])
    return case


def check_f64(case, descs, limit=2.0 ** -7):
    """Every output row of the given jobs lies within limit of max abs(V) of float64
    attention over float64-rotated keys, from the accuracy script's own rotation."""
    import accuracy  # loads onnxruntime, which only the scenarios that check need
    for desc in descs:
        out = fp.bf16_bits_to_f32(gen_tree.output_rows(case, desc))
        for job_pass, _ in gen_tree.result_of(case, desc).rows:
            rows, q, k, v, scale, attend = accuracy.pass_inputs(case, gen_tree.result_of(
                case, desc), job_pass)
            expected = accuracy.attention_f64(q, k, v, scale, attend)
            found = out[job_pass.kvidx, rows]
            error = np.abs(found - expected).max() / max(np.abs(v).max(), 1e-30)
            if not error <= limit:
                raise AssertionError(f"job with USER_TAG {desc.user_tag:X} is off by "
                                     f"{error:.3g} of max abs(V) from float64 rotation")


def scenario_rope_split(seed):
    """Partition jobs with RoPE and plain merges of their records: whole sequences, a window
    that leaves partitions without a key, two partition jobs that share one record region,
    and records that another instance wrote."""
    case = RopeCase(seed)
    seq = case.add_sequence(600, 16, FP8, 128, heads=2)
    part = case.submit(case.rope_job(seq, INTERLEAVED, FULL, opcode=PARTITION, group=4,
                                     kvheads=2, part_pages=4, part_count=10))
    case.submit(case.merge_job(part))

    seq = case.add_sequence(900, 32, BF16, 256, heads=1)
    part = case.submit(case.rope_job(seq, HALF, HALF_WIDTH, opcode=PARTITION, group=8,
                                     window=250, part_pages=5, part_count=6))
    case.submit(case.merge_job(part))

    # two partition jobs into one record region, merged together
    seq = case.add_sequence(1000, 64, INT8, 128, heads=1, smode=TOKEN)
    common = dict(opcode=PARTITION, group=2, smode=TOKEN, part_pages=4, part_count=2)
    record = case.add_freqs(mixed_freqs(case.rng, 32))
    later = case.rope_job(seq, INTERLEAVED, HALF_WIDTH, record, part_first=2, **common)
    first = case.rope_job(seq, INTERLEAVED, HALF_WIDTH, record, part_first=0, **common)
    first.q_addr = later.q_addr
    first.out_addr = later.out_addr
    case.submit(first)
    case.submit(later)
    merge = case.submit(case.merge_job(later))
    merge.part_first = 0
    merge.part_count = 4

    # partitions 0 to 2 from another instance, placed as the model writes them
    seq = case.add_sequence(400, 32, FP8, 64, heads=3, smode=TOKEN)
    record = case.add_freqs(mixed_freqs(case.rng, 8))
    options = dict(opcode=PARTITION, group=4, kvheads=2, kvfirst=1, smode=TOKEN, part_pages=3)
    part = case.submit(case.rope_job(seq, HALF, QUARTER, record, part_first=3, part_count=2,
                                     **options))
    other = case.rope_job(seq, HALF, QUARTER, record, part_first=0, part_count=3, **options)
    gen_tree.merge_other_instance(case, part, other, 3 * 2 * 4)
    return case


# ARITHMETIC CORNERS


def partial_case(case, style, width, d, dtype, length, rng, review=False):
    """Decode whose keys and queries hold their energy past R. The elements below R are
    zero or small, so an unrotated element that moved would move the output."""
    rotated = rotated_width(d, width)
    if review:
        keys = np.zeros((1, length, d))
        keys[0, 0, rotated] = 4.0
        values = np.ones((1, length, d))
        values[0, 1:] = -1.0
        query = np.zeros((1, d))
        query[0, rotated] = 1.0
    else:
        keys = rng.standard_normal((1, length, d)) * (2.0 if dtype == BF16 else 16.0)
        keys[:, :, :rotated] *= rng.choice([0.0, 1.0 / 64])
        values = rng.standard_normal((1, length, d))
        query = rng.standard_normal((1, d)) * 0.25
        query[:, :rotated] *= 1.0 / 16
    smode = NONE if dtype == BF16 else HEAD
    seq = case.add_sequence(length, 16, dtype, d, heads=1, smode=smode, keys=keys,
                            values=values)
    record = case.add_freqs(mixed_freqs(rng, rotated // 2))
    desc = case.rope_job(seq, style, width, record, group=1, smode=smode,
                         smscale=1.0 if review else 1.0 / np.sqrt(d))
    case.mem.write(desc.q_addr, fp.encode_elements(query, BF16))
    if smode == HEAD:
        case.mem.write_u32(desc.aux_addr, [FP32_ONE, FP32_ONE])
    reference = dict(keys=fp.element_values(fp.encode_elements(keys[0], dtype), dtype),
                     values=fp.element_values(fp.encode_elements(values[0], dtype), dtype),
                     query=fp.element_values(fp.encode_elements(query, BF16), BF16),
                     freqs=[int(w) & PHASE_MASK for w in case.mem.read(
                         case.regs.rope_base + RECORD_BYTES * record, RECORD_BYTES).view("<u8")],
                     style=style, rotated=rotated)
    return case.submit(desc), reference


def scenario_rope_partial(seed):
    """RP-2: partial rotation (R = d / 2 and d / 4, both pair styles) with the energy past R,
    among them the review's case, whose true output is tanh(2) in every element. Every
    expected output must also lie within 2^-7 of float64 attention with float64 rotation."""
    case = RopeCase(seed)
    rng = case.rng
    checks = []
    for style in STYLES:
        checks.append(partial_case(case, style, HALF_WIDTH, 128, FP8, 2, rng, review=True))
    for n, (style, width, d) in enumerate(itertools.product(STYLES, (HALF_WIDTH, QUARTER),
                                                            (64, 128, 256))):
        dtype = (FP8, BF16, INT8)[n % 3]
        checks.append(partial_case(case, style, width, d, dtype, int(rng.integers(20, 200)),
                                   rng))
    case.run()
    import accuracy  # loads onnxruntime, which only this scenario needs
    for number, (desc, ref) in enumerate(checks):
        positions = np.arange(desc.length)
        keys = rotate_f64(ref["keys"], positions, ref["freqs"], ref["style"], ref["rotated"])
        expected = accuracy.attention_f64(ref["query"], keys, ref["values"],
                                          float(fp.bits_f32(np.uint32(desc.smscale))),
                                          np.ones((1, desc.length), dtype=bool))
        found = fp.bf16_bits_to_f32(gen_tree.output_rows(case, desc)[0])
        error = np.abs(found - expected).max() / np.abs(ref["values"]).max()
        if error > 2.0 ** -7:
            raise AssertionError(f"partial rotation off by {error:.3g} of the largest V")
        if number < 2 and np.abs(found - np.tanh(2.0)).max() > 2.0 ** -7:
            raise AssertionError("the review's case does not give tanh(2)")
    return case


def flag_element(case, seq, head, key, element, pool, code):
    """Writes a non-finite code into one element of one key."""
    regs = case.regs
    eb = fp.element_bytes(seq.dtype)
    layout = Descriptor(dtype=seq.dtype, hd=gen_case.HD_CODES[seq.head_dim],
                        ps=gen_case.PS_CODES[seq.page_size])
    page = seq.pages[key // seq.page_size]
    addr = (model.page_slice_addr(layout, regs, pool, page, head)
            + (key % seq.page_size) * seq.head_dim * eb + element * eb)
    case.mem.write(addr, np.array([code], "<u2" if eb == 2 else "u1"))


def scenario_rope_nonfinite(seed):
    """A NaN or an infinity in one element of a rotated pair poisons exactly the rows that
    attend its key: prefill rows at and past the key, every row of one KV head of a decode,
    the tree rows that name the key, and a merged partition with a NaN key scale. A flagged
    element past R counts the same, and a key below a window's cut poisons nothing."""
    case = RopeCase(seed, mask_base=gen_tree.MASK_BASE)
    rng = case.rng
    regs = case.regs
    checks = []

    # FP8 NaN in the first element of interleaved pair 5 of a prefill key
    seq = case.add_sequence(80, 16, FP8, 128, heads=1)
    flag_element(case, seq, 0, 70, 10, regs.kpool_base, 0x7F)
    checks.append(case.submit(case.rope_job(seq, INTERLEAVED, FULL, opcode=PREFILL, group=1,
                                            tokens=8, qpos=66)))

    # BF16 infinity in the second element of a half pair, second KV head of a decode
    seq = case.add_sequence(50, 32, BF16, 128, heads=2)
    flag_element(case, seq, 1, 20, 32 + 3, regs.kpool_base, 0xFF80)
    checks.append(case.submit(case.rope_job(seq, HALF, HALF_WIDTH, group=4, kvheads=2)))

    # BF16 NaN past R at d = 256 (element 200, R = 64), prefill at G = 2
    seq = case.add_sequence(40, 16, BF16, 256, heads=1)
    flag_element(case, seq, 0, 36, 200, regs.kpool_base, 0x7FC0)
    checks.append(case.submit(case.rope_job(seq, INTERLEAVED, QUARTER, opcode=PREFILL, group=2,
                                            tokens=4, qpos=34)))

    # a key below a window's cut, which no row attends
    seq = case.add_sequence(100, 16, FP8, 64, heads=1)
    flag_element(case, seq, 0, 50, 1, regs.kpool_base, 0xFF)
    clean = case.submit(case.rope_job(seq, HALF, FULL, group=8, window=30))
    checks.append(clean)

    # a tree key that some rows name
    size = 20
    bitmaps = gen_tree.random_tree(rng, size, 0.3)
    record = gen_tree.add_record(case, bitmaps)
    seq = case.add_sequence(60 + size, 16, FP8, 128, heads=1)
    rows = [bitmaps[r] for r in range(8)]
    split = [m for m in range(size) if 0 < sum(bits >> m & 1 for bits in rows) < 8]
    flag_element(case, seq, 0, 60 + split[-1], 0, regs.kpool_base, 0x7F)
    checks.append(case.submit(set_rope(gen_tree.tree_job(case, seq, size, record, 0, group=1,
                                                         tokens=8),
                                       INTERLEAVED, HALF_WIDTH,
                                       case.add_freqs(mixed_freqs(rng, 32)))))

    # a poisoned partition, merged
    seq = case.add_sequence(96, 16, INT8, 128, heads=1, smode=TOKEN)
    page = seq.pages[70 // 16]
    case.mem.write_u32(model.token_scale_addr(Descriptor(ps=P["PS_16"]), regs, regs.kscale_base,
                                              page, 0, 70 % 16), [0x7FC00000])
    part = case.submit(case.rope_job(seq, INTERLEAVED, FULL, opcode=PARTITION, group=2,
                                     smode=TOKEN, part_pages=2, part_count=3))
    merge = case.submit(case.merge_job(part))

    case.run()
    for desc in checks:
        out = gen_tree.output_rows(case, desc)
        _, lo, hi = model.row_bounds(desc)
        if model.is_tree(desc):
            bits = gen_tree.row_bitmaps(desc, gen_tree.bitmaps_of(case, desc))
            attends = [np.flatnonzero(gen_tree.attended(desc.length, desc.tsize, desc.window, b))
                       for b in bits]
        else:
            attends = [np.arange(lo[r], hi[r] + 1) for r in range(desc.tokens * desc.group)]
        poisoned = (out == fp.BF16_NAN_BITS).all(axis=2)
        named = np.array([[bool(np.isin(keys, gen_tree.flagged_keys(case, desc,
                                                                    desc.kvfirst + k)).any())
                           for keys in attends] for k in range(desc.kvheads)])
        if (poisoned != named).any():
            raise AssertionError("the poisoned rows are not those that attend the flagged key")
        if gen_tree.result_of(case, desc).nonfinite != named.any():
            raise AssertionError("NONFINITE does not match the poisoned rows")
        if desc is not clean and desc.opcode == PREFILL and (named.all() or not named.any()):
            raise AssertionError("the flagged key does not split the rows")
    if gen_tree.result_of(case, clean).nonfinite:
        raise AssertionError("a key that no row attends poisons the job")
    poisoned = (gen_tree.output_rows(case, merge) == fp.BF16_NAN_BITS).all(axis=2)
    if not gen_tree.result_of(case, merge).nonfinite or not poisoned.all():
        raise AssertionError("the merge does not poison its rows")
    return case


def scenario_rope_corners(seed):
    """All-zero keys and zero pairs, BF16 keys near the largest finite value turned by odd
    multiples of 45 degrees, and the extremes of FP8 and INT8 at quarter-turn steps."""
    case = RopeCase(seed)
    rng = case.rng
    d = 128

    # all-zero keys, alone and between random ones
    keys = np.zeros((1, 40, d))
    seq = case.add_sequence(40, 16, FP8, d, heads=1, keys=keys)
    case.submit(case.rope_job(seq, INTERLEAVED, FULL, group=8))
    keys = rng.standard_normal((2, 64, d)) * 64
    keys[:, ::3] = 0.0
    keys[:, 1::3, : d // 2] = 0.0
    seq = case.add_sequence(64, 32, FP8, d, heads=2, keys=keys)
    case.submit(case.rope_job(seq, HALF, FULL, opcode=PREFILL, group=2, tokens=4, qpos=60,
                              kvheads=2))

    # BF16 near its largest value: F_i = 2^45 turns key j by j x 45 degrees
    top = float(fp.bf16_bits_to_f32(fp.BF16_MAX_BITS))
    near = top * (1 - rng.integers(0, 4, size=(1, 16, d)) / 128.0)
    signs = rng.choice([-1.0, 1.0], size=near.shape)
    keys = near * signs
    for style, width in ((INTERLEAVED, FULL), (HALF, HALF_WIDTH)):
        seq = case.add_sequence(16, 16, BF16, d, heads=1, keys=keys)
        record = case.add_freqs([1 << 45] * 64)
        desc = case.rope_job(seq, style, width, record, group=8, smscale=2.0 ** -126)
        query = rng.uniform(-0.5, 0.5, size=(8, d)) / d
        case.mem.write(desc.q_addr, fp.encode_elements(query, BF16))
        case.submit(desc)

    # FP8 448 and INT8 127 at quarter and eighth turns
    for dtype, value in ((FP8, 448.0), (INT8, 127.0)):
        keys = value * rng.choice([-1.0, 1.0], size=(1, 24, d))
        seq = case.add_sequence(24, 16, dtype, d, heads=1, keys=keys, smode=HEAD)
        record = case.add_freqs([(1 << 46) if i % 2 else (1 << 45) for i in range(64)])
        case.submit(case.rope_job(seq, INTERLEAVED, FULL, record, group=4))
    return case


# THROUGHPUT


def perf_rope(builder, style, width):
    def build(seed):
        return enable_rope(builder(seed), style, width)
    return build


def perf_rope_tree(seed):
    case = gen_tree.perf_tree_of(1)(seed)
    return enable_rope(case, HALF, FULL)


SCENARIOS = {
    "rope_decode": (grid_of(DECODE), 87),
    "rope_prefill": (grid_of(PREFILL), 88),
    "rope_positions": (scenario_rope_positions, 89),
    "rope_split": (scenario_rope_split, 90),
    "rope_wrap": (scenario_rope_wrap, 158),
    "rope_partial": (scenario_rope_partial, 91),
    "rope_nonfinite": (scenario_rope_nonfinite, 92),
    "rope_corners": (scenario_rope_corners, 93),
    "perf_rope_stream": (perf_rope(gen_case.scenario_perf_stream, INTERLEAVED, FULL), 153),
    "perf_rope_prefill": (perf_rope(gen_case.scenario_perf_prefill, HALF, FULL), 154),
    "perf_rope_bf16": (perf_rope(gen_case.scenario_perf_bf16, INTERLEAVED, FULL), 155),
    "perf_rope_d256": (perf_rope(gen_case.scenario_perf_d256, HALF, FULL), 156),
    "perf_rope_tree_g1": (perf_rope_tree, 157),
}

# The scenario files import this one, so it is named before they load, also when it is
# loaded under another name.
sys.modules.setdefault("gen_rope", sys.modules[__name__])
from gen_rope_faults import SCENARIOS as FAULT_SCENARIOS  # noqa: E402
from gen_rope_tree import SCENARIOS as TREE_SCENARIOS  # noqa: E402

SCENARIOS.update(TREE_SCENARIOS)
SCENARIOS.update(FAULT_SCENARIOS)
