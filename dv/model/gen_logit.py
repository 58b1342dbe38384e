import itertools
import math
import sys

import numpy as np

import gen_case
import gen_rope
import gen_tree
import hh_fp as fp
import hh_model as model
from gen_case import BF16, FP8, INT8
from gen_fp4 import FP4, MX, NV, Fp4Case
from gen_rope import (FULL, HALF, HALF_WIDTH, INTERLEAVED, STYLES, WIDTHS,
                      far_partition, mixed_freqs, rotated_width, set_rope, write_freqs)
from gen_tree import (add_record as add_tree_record, chain_pair, chain_tree, clone_sequence,
                      high_bits, output_rows, random_tree, result_of, same_writes, tree_job)
from gen_tree_faults import expect_code
from hh_params import P

LOGIT_BASE = 0x0000_00DE_0000_0000
RECORD_BYTES = model.LOGIT_RECORD
SLOT_COUNT = 512  # query heads 0 to 511 have a slope
USED_BYTES = 32 + 4 * SLOT_COUNT
LAST_POSITION = (1 << P["POS_W"]) - 1

DECODE = P["JOB_DECODE"]
PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
MERGE = P["JOB_MERGE"]
NONE = P["SMODE_NONE"]
HEAD = P["SMODE_HEAD"]
TOKEN = P["SMODE_TOKEN"]

SOFTCAP = (1, 0)
ALIBI = (0, 1)
BOTH = (1, 1)
MODES = (SOFTCAP, ALIBI, BOTH)
CAPS = (5.0, 30.0, 50.0, 100.0)

# Cache types and scale modes, FP4 as (FP4, block format)
CONFIGS = ((BF16, NONE), (FP8, HEAD), (FP8, TOKEN), (INT8, HEAD), (INT8, TOKEN),
           ((FP4, MX), NONE), ((FP4, NV), HEAD), ((FP4, MX), HEAD), ((FP4, NV), NONE))

FP32_NAN = 0x7FC0_0000
FP32_INF = 0x7F80_0000
FP32_NEG_INF = 0xFF80_0000
FP32_MAX_BITS = 0x7F7F_FFFF
NONFINITE = (FP32_NAN, FP32_INF, FP32_NEG_INF)


def f32(value):
    return int(fp.f32_bits(np.float32(value)))


def bits_value(bits):
    return float(fp.bits_f32(np.uint32(bits)))


# SLOPES


def alibi_slopes(heads):
    """The usual ALiBi slopes of a model with the given number of query heads: 2^(-8 i / n)
    for n heads a power of two, and for other counts those of the power of two below,
    followed by every other slope of the power of two above."""
    def power_of_two(count):
        start = 2.0 ** (-8.0 / count)
        return [start ** (i + 1) for i in range(count)]

    if heads & (heads - 1) == 0:
        return power_of_two(heads)
    below = 1 << int(math.floor(math.log2(heads)))
    return power_of_two(below) + alibi_slopes(2 * below)[0::2][:heads - below]


def slope_bits(slopes):
    return [f32(slope) for slope in slopes]


# RECORDS


def place_record(case, index, cap, slopes, junk=True):
    """Writes logit record index: CAP bits, then the slope bits of query heads 0 to
    len(slopes) - 1. Bytes 4 to 31 and the slots past the slopes get random words, which
    no pass may use, non-finite ones among them."""
    if not case.regs.logit_base:
        case.regs.logit_base = LOGIT_BASE
    records = case.__dict__.setdefault("logit_records", set())
    records.add(index)
    words = np.zeros(USED_BYTES // 4, dtype=np.uint32)
    if junk:
        words[:] = case.rng.integers(0, 1 << 32, size=words.size, dtype=np.uint64)
        spots = case.rng.random(words.size) < 0.05
        words[spots] = case.rng.choice(NONFINITE, size=int(spots.sum()))
    words[0] = cap
    words[8:8 + len(slopes)] = slopes
    addr = model.logit_record_addr(model.Descriptor(logit_index=index), case.regs)
    case.mem.write_u32(addr, words)
    return index


def free_record(case):
    records = case.__dict__.setdefault("logit_records", set())
    return min(set(range(len(records) + 1)) - records)


def add_record(case, cap=None, slopes=None, heads=SLOT_COUNT, index=None):
    """Writes a record at the lowest free LOGIT_INDEX, or at index, and returns the index.
    The CAP is one of the usual caps unless given (FP32 bits), and the slopes those of a
    model of the given number of query heads unless given (FP32 bits)."""
    if cap is None:
        cap = f32(case.rng.choice(CAPS))
    if slopes is None:
        slopes = slope_bits(alibi_slopes(heads))
    return place_record(case, free_record(case) if index is None else index, cap, slopes)


def record_cap(case, index):
    desc = model.Descriptor(logit_index=index)
    return int(case.mem.read_u32(model.logit_record_addr(desc, case.regs))[0])


def set_logit(desc, mode, index):
    for name, value in (("softcap", mode[0]), ("alibi", mode[1]), ("logit_index", index)):
        if not hasattr(desc, name):
            raise AttributeError(f"the descriptor has no field {name}")
        setattr(desc, name, value)
    return desc


def folded_scale(smscale_bits, cap_bits):
    """SM_SCALE of a SOFTCAP job: the softmax scale divided by CAP, as software folds it,
    for a normal CAP. Other caps leave the scale as it is."""
    cap = bits_value(cap_bits)
    scale = bits_value(smscale_bits)
    if not math.isfinite(cap) or abs(cap) < 2.0 ** -126 or not math.isfinite(scale):
        return smscale_bits
    return f32(scale / cap)


def base_scale(dtype, d):
    return 1.0 / math.sqrt(d) / (64.0 if dtype == FP8 else 1.0)


def enable_logit(case, mode, cap=None, index=0):
    """Turns every decode, prefill and partition job of a finished scenario into a logit
    job with one record, whose slopes cover every query head of the jobs. A SOFTCAP job's
    SM_SCALE is divided by the cap."""
    heads = max((desc.kvfirst + desc.kvheads) * desc.group for desc in case.descs)
    heads = 1 << max(3, (heads - 1).bit_length())
    add_record(case, f32(CAPS[1]) if cap is None else cap, heads=heads, index=index)
    cap_bits = record_cap(case, index)
    for desc in case.descs:
        if desc.opcode != MERGE:
            set_logit(desc, mode, index)
            if mode[0]:
                desc.smscale = folded_scale(desc.smscale, cap_bits)
    return case


# CASES


class LogitCase(Fp4Case):
    """Case with a logit table, beside FP4 sequences, a frequency table and a tree-mask
    table. A latency range can answer the reads of the logit table faster than the rest."""

    def __init__(self, seed, logit_base=LOGIT_BASE, **options):
        super().__init__(seed, **options)
        self.regs.logit_base = logit_base
        self.logit_records = set()
        self.lat_ranges = []  # (first byte, last byte, least, most latency)

    def add_logit(self, cap=None, slopes=None, heads=SLOT_COUNT, index=None):
        return add_record(self, cap, slopes, heads, index)

    def fast_records(self, least=0, most=0):
        """Reads of the logit table answered after least to most cycles."""
        first = self.regs.logit_base
        self.lat_ranges.append((first, first + (RECORD_BYTES << P["D_LOGIT_INDEX_W"]) - 1,
                                least, most))

    def add_any_sequence(self, length, page_size, config, d, heads=1, **options):
        """Sequence of a cache type of CONFIGS, FP4 ones with their block format."""
        dtype, _ = config
        if isinstance(dtype, tuple):
            return self.add_fp4_sequence(length, page_size, dtype[1], d, heads=heads,
                                         **options)
        return self.add_sequence(length, page_size, dtype, d, heads=heads, smode=config[1],
                                 **options)

    def logit_job(self, seq, mode, record=None, spread=1.0, **options):
        """Logit job over seq with a record of its own unless one is named. A SOFTCAP job's
        SM_SCALE is the usual scale times spread divided by the record's cap."""
        if record is None:
            heads = (options.get("kvfirst", 0) + options.get("kvheads", 1)) * options.get(
                "group", 1)
            record = self.add_logit(heads=max(heads, 8))
        if seq.dtype == FP4:
            options.setdefault("bfmt", seq.bfmt)
        scale = f32(options.pop("smscale", base_scale(seq.dtype, seq.head_dim) * spread))
        if mode[0]:
            scale = folded_scale(scale, record_cap(self, record))
        desc = self.job(seq, smscale=bits_value(scale), **options)
        return set_logit(desc, mode, record)

    def script(self, timeout):
        lines = super().script(timeout)
        ranges = [f"latrange {lo:X} {hi:X} {least} {most}"
                  for lo, hi, least, most in self.lat_ranges]
        return lines[:2] + ranges + lines[2:]


def poisoned_rows(case, desc):
    """Output rows [KV head index, row] that hold the canonical NaN in every element."""
    return (output_rows(case, desc) == fp.BF16_NAN_BITS).all(axis=2)


def expect_clean(case):
    expect_code(case, 0, range(len(case.descs)))


# FUNCTION


def grid_of(opcode):
    """Soft cap alone, ALiBi alone and both, at every head dimension, over every cache type
    and scale mode (FP4 MX and NV among them), G = 1 to 8, KV_FIRST 0 to 2 and every page
    size, in an order the seed shifts. Every job has a record of its own with one of the
    usual caps and the slopes of a model of its query heads."""

    def build(seed):
        case = LogitCase(seed)
        rng = case.rng
        shift = int(rng.integers(0, 72))
        for n in range(18):
            mode = MODES[n % 3]
            d = (64, 128, 256)[(n // 3) % 3]
            config = CONFIGS[(n + shift) % len(CONFIGS)]
            group = 1 + (3 * n + shift) % 8
            page_size = (16, 32, 64)[(n // 2 + shift) % 3]
            kvheads = int(rng.integers(1, 4))
            kvfirst = int(rng.integers(0, 3))
            length = int(rng.choice([1, 2, 17, 64, 100, 181, 260]))
            window = int(rng.choice([0, 0, 0, 5, 40]))
            seq = case.add_any_sequence(length, page_size, config, d, heads=kvfirst + kvheads)
            options = dict(group=group, kvheads=kvheads, kvfirst=kvfirst, smode=config[1],
                           window=window)
            if opcode == PREFILL:
                tokens = min(length, int(rng.integers(1, 8 // group + 1)))
                options.update(opcode=PREFILL, tokens=tokens,
                               qpos=int(rng.integers(0, length - tokens + 1)))
            spread = float(rng.choice([1.0, 4.0, 16.0]))
            case.submit(case.logit_job(seq, mode, spread=spread, **options))
        case.run()
        expect_clean(case)
        return case
    return build


def scenario_logit_split(seed):
    """Partition jobs with soft cap, ALiBi or both and plain merges of their records: whole
    sequences, a window that leaves partitions without a key, two partition jobs that write
    into one record region, an FP4 job, and records of another instance merged with this
    instance's. Every partition of a row uses the row's one query position."""
    case = LogitCase(seed)

    seq = case.add_sequence(600, 16, FP8, 128, heads=2)
    part = case.submit(case.logit_job(seq, BOTH, opcode=PARTITION, group=4, kvheads=2,
                                      part_pages=4, part_count=10, spread=4.0))
    case.submit(case.merge_job(part))

    seq = case.add_sequence(900, 32, BF16, 256, heads=1)
    part = case.submit(case.logit_job(seq, ALIBI, opcode=PARTITION, group=8, window=250,
                                      part_pages=5, part_count=6))
    case.submit(case.merge_job(part))

    # two partition jobs into one record region, merged together
    seq = case.add_sequence(1000, 64, INT8, 128, heads=1, smode=TOKEN)
    record = case.add_logit()
    common = dict(opcode=PARTITION, group=2, smode=TOKEN, part_pages=4, part_count=2)
    later = case.logit_job(seq, SOFTCAP, record, part_first=2, spread=8.0, **common)
    first = case.logit_job(seq, SOFTCAP, record, part_first=0, spread=8.0, **common)
    first.q_addr = later.q_addr
    first.out_addr = later.out_addr
    case.submit(first)
    case.submit(later)
    merge = case.submit(case.merge_job(later))
    merge.part_first = 0
    merge.part_count = 4

    # FP4 partitions at d = 64, G = 5 across a slope beat
    seq = case.add_fp4_sequence(330, 16, NV, 64, heads=3)
    part = case.submit(case.logit_job(seq, BOTH, opcode=PARTITION, group=5, kvheads=2,
                                      kvfirst=1, smode=HEAD, part_pages=6, part_count=4))
    case.submit(case.merge_job(part))

    # partitions 0 to 2 from another instance, placed as the model writes them
    seq = case.add_sequence(400, 32, FP8, 64, heads=3, smode=TOKEN)
    record = case.add_logit(heads=24)
    options = dict(opcode=PARTITION, group=4, kvheads=2, kvfirst=1, smode=TOKEN, part_pages=3)
    part = case.submit(case.logit_job(seq, BOTH, record, part_first=3, part_count=2,
                                      **options))
    other = case.logit_job(seq, BOTH, record, part_first=0, part_count=3, **options)
    gen_tree.merge_other_instance(case, part, other, 3 * 2 * 4)
    case.run()
    expect_clean(case)
    return case


def zero_cap_group(case, seq, caps, mode, **options):
    """Jobs over copies of one sequence with the same queries and slopes, one per cap, all
    of which must write alike."""
    jobs = []
    slopes = slope_bits(alibi_slopes(64))
    for number, cap in enumerate(caps):
        own = seq if number == 0 else clone_sequence(case, seq, options.get("smode", HEAD))
        record = case.add_logit(cap=cap, slopes=slopes)
        desc = case.logit_job(own, mode, record, **options)
        if jobs:
            desc.q_addr = jobs[0].q_addr
            desc.aux_addr = jobs[0].aux_addr
        jobs.append(case.submit(desc))
    return jobs


def scenario_logit_caps(seed):
    """Soft-cap jobs with caps of 5, 30, 50 and 100 over wide spreads of u, caps of both
    signs below 1, and zero, negative zero and subnormal caps of both signs, which all give
    c = +0, so their jobs over the same data and queries must write alike. A record with a
    non-finite CAP serves an ALiBi job, which must not read it."""
    case = LogitCase(seed)
    rng = case.rng

    # the usual caps, u spread wide
    for number, cap in enumerate(CAPS):
        config = CONFIGS[number * 2 % len(CONFIGS)]
        seq = case.add_any_sequence(int(rng.integers(50, 300)), 16 << (number % 3), config,
                                    (64, 128, 256)[number % 3], heads=2)
        for mode, spread in ((SOFTCAP, 2.0 * cap), (BOTH, cap / 4.0)):
            record = case.add_logit(cap=f32(cap), heads=16)
            case.submit(case.logit_job(seq, mode, record, group=8, kvheads=2,
                                       smode=config[1], spread=spread))

    # negative and small caps
    seq = case.add_sequence(200, 32, FP8, 128, heads=1)
    for cap in (-5.0, -100.0, 0.25, -2.0 ** -120, 2.0 ** -126):
        record = case.add_logit(cap=f32(cap), heads=8)
        case.submit(case.logit_job(seq, SOFTCAP, record, opcode=PREFILL, group=2, tokens=4,
                                   qpos=int(rng.integers(0, 196)), smscale=0.02))

    # caps that give c = +0 everywhere
    zeros = (0x0000_0000, 0x8000_0000, 0x0000_0001, 0x807F_FFFF, 0x0040_0000)
    seq = case.add_sequence(150, 16, INT8, 128, heads=2)
    groups = [zero_cap_group(case, seq, zeros, SOFTCAP, group=4, kvheads=2, smscale=0.01)]
    seq = case.add_sequence(90, 64, BF16, 64, heads=1, smode=NONE)
    groups.append(zero_cap_group(case, seq, zeros[:3], BOTH, group=8, smode=NONE,
                                 smscale=0.1))

    # a non-finite CAP in the record of an ALiBi job
    seq = case.add_sequence(120, 16, FP8, 128, heads=1)
    unread = []
    for cap in NONFINITE:
        record = case.add_logit(cap=cap, heads=8)
        unread.append(case.submit(case.logit_job(seq, ALIBI, record, group=8)))

    case.run()
    expect_clean(case)
    for jobs in groups:
        for other in jobs[1:]:
            same_writes(case, jobs[0], other)
    for desc in unread:
        if result_of(case, desc).nonfinite:
            raise AssertionError("the CAP of an ALiBi job flags its rows")
    return case


def scenario_logit_slopes(seed):
    """ALiBi slope sets of models of 8, 12, 16 and 64 query heads over jobs whose G and
    KV_FIRST place a KV head's slopes in one beat or across two (G = 3, 5, 6 and 7), the
    last KV heads at G = 8 (KV_FIRST + KV_HEADS = 64, slopes in beats 57 to 64 of the
    record), and slopes of zero, both signs, subnormal, 1 and the largest finite value,
    whose bias saturates."""
    case = LogitCase(seed)
    rng = case.rng
    layouts = [  # (query heads of the model, G, KV_FIRST, KV_HEADS)
        (8, 8, 0, 1), (8, 1, 0, 8), (8, 2, 1, 3),
        (12, 3, 0, 4), (12, 6, 0, 2), (12, 4, 1, 2),
        (16, 2, 0, 8), (16, 8, 1, 1), (16, 5, 1, 2), (16, 7, 1, 1),
        (64, 8, 0, 8), (64, 7, 3, 5), (64, 5, 9, 3), (64, 3, 18, 3)]
    for number, (heads, group, kvfirst, kvheads) in enumerate(layouts):
        config = CONFIGS[number % len(CONFIGS)]
        d = (64, 128, 256)[number % 3]
        seq = case.add_any_sequence(int(rng.integers(20, 200)), 16 << (number % 3), config, d,
                                    heads=kvfirst + kvheads)
        record = case.add_logit(heads=heads)
        mode = ALIBI if number % 3 else BOTH
        if number % 2:
            tokens = 8 // group
            case.submit(case.logit_job(seq, mode, record, opcode=PREFILL, group=group,
                                       tokens=tokens, qpos=seq.length - tokens,
                                       kvfirst=kvfirst, kvheads=kvheads, smode=config[1]))
        else:
            case.submit(case.logit_job(seq, mode, record, group=group, kvfirst=kvfirst,
                                       kvheads=kvheads, smode=config[1]))

    # the last KV heads at G = 8: query heads 448 to 511
    seq = case.add_sequence(40, 16, FP8, 64, heads=64)
    record = case.add_logit(heads=512)
    case.submit(case.logit_job(seq, ALIBI, record, group=8, kvfirst=56, kvheads=8))
    case.submit(case.logit_job(seq, BOTH, record, opcode=PREFILL, group=2, tokens=4,
                               qpos=30, kvfirst=61, kvheads=3))

    # slope corners, one per query head of a G = 8 job
    corners = [0x0000_0000, 0x8000_0000, 0x0000_0001, 0x8040_0000, f32(1.0), f32(-0.5),
               FP32_MAX_BITS, FP32_MAX_BITS | 0x8000_0000]
    for number, order in enumerate((corners, corners[::-1])):
        seq = case.add_sequence(300, 32, INT8, 128, heads=1)
        record = case.add_logit(slopes=order)
        case.submit(case.logit_job(seq, BOTH if number else ALIBI, record, group=8,
                                   window=0 if number else 77))
    seq = case.add_sequence(64, 16, BF16, 128, heads=1, smode=NONE)
    record = case.add_logit(slopes=corners)
    case.submit(case.logit_job(seq, ALIBI, record, opcode=PREFILL, group=4, tokens=2,
                               qpos=62, smode=NONE))
    case.run()
    expect_clean(case)
    return case


def scenario_logit_positions(seed):
    """Passes near the last position 2^24 - 1: decode, prefill and partition jobs at a
    window's cut, a partition at the far end of the partition range, a tree at the end of
    the longest sequence, and a partition of the first keys of a sequence of 2^24 - 1
    tokens, whose distances are near -(2^24 - 2)."""
    case = LogitCase(seed)
    rng = case.rng
    last = LAST_POSITION

    seq = case.add_sequence(last, 64, FP8, 128, heads=2, first=last - 300)
    case.submit(case.logit_job(seq, BOTH, group=8, kvheads=2, window=150, spread=8.0))
    case.submit(case.logit_job(seq, ALIBI, opcode=PREFILL, group=1, tokens=8, qpos=last - 8,
                               window=100))
    case.submit(case.logit_job(seq, SOFTCAP, opcode=PREFILL, group=4, tokens=2, qpos=last - 2,
                               kvheads=2, window=37, spread=30.0))
    seq = case.add_sequence(last, 64, INT8, 64, smode=TOKEN, first=last - 300)
    part = case.logit_job(seq, BOTH, opcode=PARTITION, group=2, smode=TOKEN, part_pages=4,
                          part_count=1)
    case.submit(far_partition(case, part, (1 << P["PART_W"]) - 1))
    case.submit(case.merge_job(part))

    # the first keys of the longest sequence, far below the query
    seq = case.add_sequence(last, 64, BF16, 128, heads=1, smode=NONE,
                            pages=case.alloc_pages(4))
    slopes = slope_bits([2.0 ** -20, 2.0 ** -16, 2.0 ** -12, 2.0 ** -8, 2.0 ** -3, 1.0,
                         0.3, 2.0 ** -24])
    record = case.add_logit(slopes=slopes)
    part = case.submit(case.logit_job(seq, ALIBI, record, opcode=PARTITION, group=8,
                                      smode=NONE, part_pages=2, part_count=2))
    case.submit(case.merge_job(part))
    case.submit(case.logit_job(seq, BOTH, record, opcode=PARTITION, group=8, smode=NONE,
                               part_pages=1, part_first=3, part_count=1))

    # a 64-node tree at the end of the longest sequence
    size = 64
    bitmaps = random_tree(rng, size, 0.7)
    tree = add_tree_record(case, bitmaps)
    seq = case.add_sequence(last, 32, BF16, 128, smode=NONE, first=last - size - 120)
    for node, group, tokens, mode in ((0, 1, 8, ALIBI), (60, 2, 2, BOTH)):
        desc = tree_job(case, seq, size, tree, node, group=group, tokens=tokens, window=100,
                        smode=NONE)
        case.submit(set_logit(desc, mode, case.add_logit(heads=8)))
    case.run()
    expect_clean(case)
    return case


def scenario_logit_rope(seed):
    """Logit jobs that rotate their keys, in both pair styles and every rotated width, at
    every head dimension: decode, prefill and partition jobs with soft cap, ALiBi or both,
    and the merges of the partitions."""
    case = LogitCase(seed)
    rng = case.rng
    for n, (style, width) in enumerate(itertools.product(STYLES, WIDTHS)):
        d = (64, 128, 256)[n % 3]
        config = CONFIGS[(2 * n + 1) % len(CONFIGS)]
        mode = MODES[n % 3]
        seq = case.add_any_sequence(int(rng.integers(60, 300)), 16 << (n % 3), config, d,
                                    heads=2)
        freqs = case.add_freqs(mixed_freqs(rng, rotated_width(d, width) // 2))
        group = (1, 2, 3, 8, 6, 4)[n]
        common = dict(smode=config[1], kvheads=2)
        jobs = [case.logit_job(seq, mode, group=group, spread=6.0, **common),
                case.logit_job(seq, MODES[(n + 1) % 3], opcode=PREFILL, group=1, tokens=8,
                               qpos=seq.length - 8, window=50, **common)]
        part = case.logit_job(seq, MODES[(n + 2) % 3], opcode=PARTITION, group=group,
                              part_pages=2, part_count=-(-seq.length // (2 * seq.page_size)),
                              **common)
        for desc in jobs + [part]:
            case.submit(set_rope(desc, style, width, freqs))
        case.submit(case.merge_job(part))
    case.run()
    expect_clean(case)
    return case


# TREES


def scenario_logit_tree_chain(seed):
    """Chain trees with ALiBi (alone, with soft cap and with RoPE) and no window, against the
    causal prefill with the same bits, or for the last node the plain partition job and
    merge, over copies of the same data with the same queries and the same record. A chain
    node's depth is its own index, so every output must match bit for bit (SC-3). With a
    window the tree pass starts at another key, and those pairs are held to the model
    alone."""
    case = LogitCase(seed)
    rng = case.rng
    pairs = []
    used = {}

    def pair(seq, size, tree, node, finish, smode=None, compare=True, **options):
        first, second = chain_pair(case, used, seq, size, tree, node, smode, finish=finish,
                                   **options)
        if compare:
            pairs.append((first, second))
        return first, second

    def logit(mode, record, rope=None):
        def finish(desc):
            if mode[0]:
                desc.smscale = folded_scale(desc.smscale, record_cap(case, record))
            if rope:
                set_rope(desc, *rope)
            return set_logit(desc, mode, record)
        return finish

    # FP8 at G = 1, T = 8 over the whole chain, two KV heads, ALiBi
    size = 24
    tree = add_tree_record(case, high_bits(rng, chain_tree(size), size))
    seq = case.add_sequence(200 + size, 16, FP8, 128, heads=2)
    record = case.add_logit(heads=16)
    for node in (0, 8, 16):
        pair(seq, size, tree, node, logit(ALIBI, record), group=1, tokens=8, kvheads=2)

    # INT8 with per-token scales at G = 2 and 3, soft cap and ALiBi, slopes across a beat
    size = 64
    tree = add_tree_record(case, high_bits(rng, chain_tree(size), size))
    seq = case.add_sequence(150 + size, 32, INT8, 64, heads=3, smode=TOKEN)
    record = case.add_logit(heads=12)
    pair(seq, size, tree, 60, logit(BOTH, record), smode=TOKEN, group=2, tokens=4, kvfirst=1,
         kvheads=2)
    pair(seq, size, tree, 30, logit(BOTH, record), smode=TOKEN, group=3, tokens=2, kvfirst=1,
         kvheads=2)

    # BF16 at d = 256 with no prefix and RoPE, G = 8 and 4
    size = 40
    tree = add_tree_record(case, chain_tree(size))
    seq = case.add_sequence(size, 64, BF16, 256, heads=1)
    record = case.add_logit(heads=8)
    rope = (HALF, FULL, case.add_freqs(mixed_freqs(rng, 128)))
    pair(seq, size, tree, size - 1, logit(ALIBI, record, rope), group=8, tokens=1)
    rope = (INTERLEAVED, HALF_WIDTH, case.add_freqs(mixed_freqs(rng, 64)))
    pair(seq, size, tree, 17, logit(BOTH, record, rope), group=4, tokens=2)

    # FP8 at G = 1 with RoPE and ALiBi
    size = 33
    tree = add_tree_record(case, chain_tree(size))
    seq = case.add_sequence(80 + size, 16, FP8, 128, heads=1)
    record = case.add_logit(heads=8)
    rope = (INTERLEAVED, FULL, case.add_freqs(mixed_freqs(rng, 64)))
    pair(seq, size, tree, 8, logit(ALIBI, record, rope), group=1, tokens=8)

    # The last node as a partition job, whose records and merge match the plain ones
    size = 33
    tree = add_tree_record(case, high_bits(rng, chain_tree(size), size))
    seq = case.add_sequence(500 + size, 16, FP8, 128, heads=1)
    record = case.add_logit(heads=8)
    merges = []
    first, second = pair(seq, size, tree, size - 1, logit(BOTH, record), opcode=PARTITION,
                         group=4, tokens=1, part_pages=8, part_count=5)
    merges.append((case.submit(case.merge_job(first)), case.submit(case.merge_job(second))))

    # SC-3: with windows above 64 the tree pass begins at another key than the prefill
    size = 64
    tree = add_tree_record(case, chain_tree(size))
    seq = case.add_sequence(300 + size, 16, FP8, 128, heads=1)
    record = case.add_logit(heads=8)
    for node, window in ((5, 100), (40, 65), (63, 200)):
        pair(seq, size, tree, node, logit(ALIBI, record), compare=False, group=1,
             tokens=min(8, size - node), window=window)
    case.run()
    expect_clean(case)
    for first, second in pairs + merges:
        same_writes(case, first, second)
    return case


def logit_tree_random_of(group):
    """The random trees of the tree tests (1, 17 and 64 nodes over every cache type and scale
    mode, head dimension and page size) with ALiBi on every job, soft cap on some, and RoPE
    on every other job. Tree keys then sit at their depth, which differs from their index
    for some attended key of the case, and rows whose bitmaps name deeper nodes see keys
    past their own position."""
    build_tree = gen_tree.tree_random_of(group)

    def build(seed):
        case = build_tree(seed)
        rng = case.rng
        case.regs.rope_base = gen_rope.ROPE_BASE
        moved = 0
        for n, desc in enumerate(case.descs):
            record = add_record(case, heads=8 * (desc.kvfirst + desc.kvheads))
            mode = BOTH if n % 3 == 1 else ALIBI
            if mode[0]:
                desc.smscale = folded_scale(desc.smscale, record_cap(case, record))
            set_logit(desc, mode, record)
            if n % 2:
                width = WIDTHS[(n // 2) % 3]
                write_freqs(case, n, mixed_freqs(rng, rotated_width(desc, width) // 2))
                set_rope(desc, STYLES[(n // 2) % 2], width, n)
            bitmaps = gen_tree.bitmaps_of(case, desc)
            prefix = desc.length - desc.tsize
            depth = tree_depths(desc, bitmaps)
            moved += sum(p != prefix + m for m, p in enumerate(depth))
        if moved < 10:
            raise AssertionError("too few tree keys sit away from their index")
        case.run()
        expect_clean(case)
        return case
    return build


def tree_depths(desc, bitmaps):
    """Position of every tree key of a tree job: PREFIX + c_m - 1."""
    keep = (1 << desc.tsize) - 1
    prefix = desc.length - desc.tsize
    return [prefix + max(1, bin(bitmaps[m] & keep).count("1")) - 1 for m in range(desc.tsize)]


# MODE CHANGES AT FULL RATE


def scenario_logit_alternate(seed):
    """Plain, soft-cap, ALiBi, ALiBi-tree and RoPE jobs and rejected descriptors back to back
    at full rate (short latency, no backpressure), so that a logit pass's END is followed at
    once by another kind of pass's START and the other way round, and a lone logit pass sits
    between plain ones. The rejected descriptors fail checks 27 and 28 and the RoPE
    checks."""
    case = LogitCase(seed, dring_log2=7, cring_log2=5)
    rng = case.rng
    case.lat = (20, 80, 20, 80)
    case.backpressure = 0
    rejects = [dict(softcap=1, logit_index=200), dict(rope_mode=3, alibi=1),
               dict(alibi=1, softcap=1, logit_index=255)]
    case.regs.logit_base = (1 << 48) - 128 * RECORD_BYTES
    rejected = 0
    for number, (config, d) in enumerate(((CONFIGS[1], 128), (CONFIGS[4], 64),
                                          (CONFIGS[0], 256), (CONFIGS[6], 128))):
        size = 16
        seq = case.add_any_sequence(int(rng.integers(200, 400)), 16 << (number % 3), config,
                                    d, heads=2)
        tree = add_tree_record(case, random_tree(rng, size))
        style = STYLES[number % 2]
        width = WIDTHS[number % 3]
        freqs = case.add_freqs(mixed_freqs(rng, rotated_width(d, width) // 2))
        record = case.add_logit(heads=16)
        common = dict(smode=config[1], kvheads=2)
        prefill = dict(opcode=PREFILL, group=1, tokens=8, qpos=seq.length - 8 - number)
        partition = dict(opcode=PARTITION, group=8, part_pages=4,
                         part_count=-(-seq.length // (4 * seq.page_size)))
        # (options, logit mode or None, RoPE)
        jobs = [(dict(group=8), None, False), (dict(group=8), SOFTCAP, False),
                (dict(group=8), ALIBI, False), (prefill, BOTH, False),
                (dict(group=4, **rejects[number % 3]), None, False),
                (dict(group=4), None, True), (dict(group=8, kvheads=1), SOFTCAP, False),
                (dict(group=2, kvheads=1), None, False),
                (dict(tree=0, group=2, tokens=4), ALIBI, False),
                (dict(tree=8, group=2, tokens=4), None, False),
                (dict(tree=4, group=1, tokens=8), BOTH, True),
                (dict(tree=2, group=4, tokens=2), ALIBI, True),
                (prefill, SOFTCAP, True), (partition, ALIBI, False), (dict(group=2), None, False),
                (dict(group=2), SOFTCAP, False)]
        for options, mode, rotates in jobs:
            options = dict(common, **options)
            node = options.pop("tree", None)
            if isinstance(config[0], tuple):
                options["bfmt"] = seq.bfmt
            if node is None:
                desc = case.job(seq, **options)
            else:
                desc = tree_job(case, seq, size, tree, node, **options)
            if mode:
                if mode[0]:
                    desc.smscale = folded_scale(desc.smscale, record_cap(case, record))
                set_logit(desc, mode, record)
            if rotates:
                set_rope(desc, style, width, freqs)
            case.submit(desc)
            if options.get("opcode") == PARTITION:
                merge = case.submit(case.merge_job(desc))
                if number % 2:
                    merge.alibi = 1
                    merge.logit_index = 255
                    rejected += 1
        rejected += 1
    case.run()
    codes = [result.code for result in case.results]
    if codes.count(P["ERR_DESC_MALFORMED"]) != rejected or codes.count(0) != len(codes) - rejected:
        raise AssertionError(f"unexpected codes {codes}")
    subcodes = {result.subcode for result in case.results}
    for name in ("MAL_LOGIT_JOB", "MAL_LOGIT_RANGE", "MAL_ROPE_MODE"):
        if P[name] not in subcodes:
            raise AssertionError(f"no descriptor fails {name}")
    return case


# SC-2: BANKS REUSED AT ONCE


def sc2_case(seed):
    """Short K and V latency, logit-record reads answered at once, no backpressure."""
    case = LogitCase(seed, dring_log2=7, cring_log2=7)
    case.lat = (1, 30, 20, 60)
    case.backpressure = 0
    case.fast_records(0, 0)
    return case


def scenario_logit_sc2_heads(seed):
    """Jobs over eight KV heads at G = 8 and other G, with the slopes of a model of 64 query
    heads, so that every KV head has slopes of its own, and a cap per job, over short
    sequences so that a pass's last keys are still in the logit stages when the record
    beats of the pass after next come back."""
    case = sc2_case(seed)
    rng = case.rng
    for number in range(10):
        config = CONFIGS[number % 5]
        group = (8, 8, 4, 2, 8, 1, 8, 3, 8, 5)[number]
        kvheads = min(8, 64 // group)
        seq = case.add_any_sequence(int(rng.integers(5, 120)), 16, config, 128, heads=kvheads)
        record = case.add_logit(heads=64)
        mode = MODES[number % 3]
        if number % 4 == 3:
            tokens = 8 // group
            case.submit(case.logit_job(seq, mode, record, opcode=PREFILL, group=group,
                                       tokens=tokens, qpos=seq.length - tokens,
                                       kvheads=kvheads, smode=config[1], spread=10.0))
        else:
            case.submit(case.logit_job(seq, mode, record, group=group, kvheads=kvheads,
                                       smode=config[1], spread=10.0))
    case.run()
    expect_clean(case)
    return case


def scenario_logit_sc2_stream(seed):
    """A stream of single-KV-head decodes of different lengths, each with a record of its own
    (its cap and slopes differ), in soft-cap, ALiBi and both modes, with plain decodes
    between some of them, so that the query positions and settings of consecutive passes
    differ and a bank is written as soon as it is freed."""
    case = sc2_case(seed)
    rng = case.rng
    for number in range(40):
        length = int(rng.integers(1, 200))
        seq = case.add_sequence(length, 16, FP8, 128, heads=1)
        if number % 7 == 6:
            case.submit(case.job(seq, group=8))
            continue
        slopes = slope_bits(rng.uniform(-1.0, 1.0, size=8) * 2.0 ** rng.integers(-8, 1, 8))
        cap = f32(float(rng.uniform(3.0, 100.0)))
        record = case.add_logit(cap=cap, slopes=slopes)
        case.submit(case.logit_job(seq, MODES[number % 3], record, group=8,
                                   spread=float(rng.uniform(1.0, 40.0))))
    case.run()
    expect_clean(case)
    return case


# NON-FINITE CAP AND SLOPES


def scenario_logit_nonfinite(seed):
    """NaN, +inf and -inf CAPs flag every row's query of a SOFTCAP pass, and such slopes their
    own row's query of an ALIBI pass: exactly the rows that attend a key are poisoned, with
    rows that attend none (windows and partitions) left clean, and also with a NaN key
    beside them that poisons the rows attending it. A non-finite slope of a query head
    outside the job, and a non-finite CAP of a job without SOFTCAP, flag nothing."""
    case = LogitCase(seed)
    rng = case.rng
    regs = case.regs
    checks = []  # (descriptor, flagged key of each KV head or None)

    def slopes_with(bad_heads, code, heads=16):
        slopes = slope_bits(alibi_slopes(heads))
        for q in bad_heads:
            slopes[q] = code
        return slopes

    # non-finite CAPs on decode, prefill and partition passes
    for number, code in enumerate(NONFINITE):
        seq = case.add_sequence(80 + 20 * number, 16, FP8, 128, heads=2)
        record = case.add_logit(cap=code, heads=16)
        checks.append(case.submit(case.logit_job(seq, SOFTCAP, record, group=4, kvheads=2)))
        checks.append(case.submit(case.logit_job(seq, BOTH, record, opcode=PREFILL, group=2,
                                                 tokens=4, qpos=20, window=3)))
        part = case.submit(case.logit_job(seq, SOFTCAP, record, opcode=PARTITION, group=2,
                                          window=10, part_pages=1,
                                          part_count=-(-seq.length // 16)))
        checks.append(part)
        case.submit(case.merge_job(part))

    # non-finite slopes of some query heads, in one beat and across two
    for number, (code, group, kvfirst, bad) in enumerate(
            ((FP32_NAN, 8, 0, (3,)), (FP32_INF, 3, 1, (5, 7)), (FP32_NEG_INF, 6, 0, (6, 11)),
             (FP32_NAN, 1, 2, (2,)))):
        kvheads = 2
        seq = case.add_sequence(60 + 11 * number, 32, INT8, 64, heads=kvfirst + kvheads)
        record = case.add_logit(slopes=slopes_with(bad, code))
        mode = ALIBI if number % 2 else BOTH
        checks.append(case.submit(case.logit_job(seq, mode, record, group=group,
                                                 kvfirst=kvfirst, kvheads=kvheads)))
        tokens = 8 // group
        checks.append(case.submit(case.logit_job(seq, mode, record, opcode=PREFILL,
                                                 group=group, tokens=tokens, qpos=1,
                                                 window=2, kvfirst=kvfirst,
                                                 kvheads=kvheads)))

    # a NaN slope and a NaN key beside it, and a flagged key alone under a bad CAP's job
    seq = case.add_sequence(100, 16, FP8, 128, heads=1)
    gen_rope.flag_element(case, seq, 0, 70, 9, regs.kpool_base, 0x7F)
    record = case.add_logit(slopes=slopes_with((1,), FP32_NAN))
    checks.append(case.submit(case.logit_job(seq, ALIBI, record, opcode=PREFILL, group=2,
                                             tokens=4, qpos=68)))
    checks.append(case.submit(case.logit_job(seq, ALIBI, record, group=2, window=40)))
    record = case.add_logit(cap=FP32_INF, slopes=slopes_with((), FP32_NAN))
    checks.append(case.submit(case.logit_job(seq, SOFTCAP, record, opcode=PREFILL, group=1,
                                             tokens=8, qpos=66, window=5)))

    # a tree pass with a non-finite slope, rows without a key among them
    size = 20
    bitmaps = random_tree(rng, size)
    bitmaps[3] = 0
    tree = add_tree_record(case, bitmaps)
    seq = case.add_sequence(size, 16, BF16, 128, heads=1, smode=NONE)
    record = case.add_logit(slopes=slopes_with((0, 5), FP32_INF))
    checks.append(case.submit(set_logit(tree_job(case, seq, size, tree, 0, group=2, tokens=4,
                                                 smode=NONE), ALIBI, record)))

    # flags that must not count: slopes outside the job, a CAP without SOFTCAP
    seq = case.add_sequence(50, 16, FP8, 128, heads=3)
    record = case.add_logit(cap=FP32_NAN, slopes=slopes_with((0, 1, 2, 3, 12, 13, 14, 15),
                                                              FP32_NAN))
    clean = [case.submit(case.logit_job(seq, ALIBI, record, group=4, kvfirst=1, kvheads=2))]
    clean.append(case.submit(case.logit_job(seq, SOFTCAP, case.add_logit(
        slopes=slopes_with(range(16), FP32_INF)), group=8, kvheads=3)))
    checks += clean

    case.run()
    expect_clean(case)
    for desc in checks:
        check_poison(case, desc, must=desc not in clean)
    return case


def record_slopes(case, desc, head):
    """Slope of each row of a pass of the absolute KV head, read from the record by the
    layout of the interface specification, NaN for inactive rows."""
    base = case.regs.logit_base + RECORD_BYTES * desc.logit_index
    slopes = np.full(model.NUM_ROWS, np.nan)
    for r in range(desc.tokens * desc.group):
        q = head * desc.group + r % desc.group
        slopes[r] = bits_value(case.mem.read_u32(base + 32 + 4 * q)[0])
    return slopes


def check_poison(case, desc, must):
    """The poisoned rows of a job are exactly those that attend a flagged key, or whose
    query the CAP or slope flags and attend at least one key. must asks for some."""
    regs = case.regs
    result = result_of(case, desc)
    cap_bad = bool(desc.softcap) and not math.isfinite(bits_value(record_cap(case,
                                                                              desc.logit_index)))
    out_poison = None if desc.opcode == PARTITION else poisoned_rows(case, desc)
    any_poison = False
    for job_pass, state in result.rows:
        expected = np.zeros(model.NUM_ROWS, bool)
        if not job_pass.empty:
            bitmaps = model.tree_bitmaps(desc, regs, case.mem) if model.is_tree(desc) else None
            attend = model.attend_matrix(desc, job_pass, bitmaps)
            keys = np.arange(job_pass.kfirst, job_pass.klast + 1)
            flagged = np.isin(keys, gen_tree.flagged_keys(case, desc, job_pass.head))
            row_bad = np.full(model.NUM_ROWS, cap_bad)
            if desc.alibi:
                row_bad |= ~np.isfinite(record_slopes(case, desc, job_pass.head))
            expected = job_pass.rows & ((attend.any(axis=1) & row_bad)
                                        | (attend & flagged[None, :]).any(axis=1))
        found = state.poison & job_pass.rows
        if not np.array_equal(found, expected):
            raise AssertionError(f"job with USER_TAG {desc.user_tag:X}: poisoned rows "
                                 f"{found} differ from {expected}")
        if out_poison is not None:
            rows = out_poison.shape[1]
            if not np.array_equal(out_poison[job_pass.kvidx], expected[:rows]):
                raise AssertionError(f"job with USER_TAG {desc.user_tag:X}: NaN rows differ")
        any_poison |= bool(expected.any())
    if result.nonfinite != any_poison:
        raise AssertionError(f"job with USER_TAG {desc.user_tag:X}: NONFINITE is wrong")
    if must != any_poison:
        raise AssertionError(f"job with USER_TAG {desc.user_tag:X}: poisoned rows are "
                             f"{'missing' if must else 'not expected'}")


# THROUGHPUT


def perf_logit(builder, mode, rope=None):
    def build(seed):
        case = builder(seed)
        if rope:
            gen_rope.enable_rope(case, *rope)
        return enable_logit(case, mode)
    return build


SCENARIOS = {
    "logit_decode": (grid_of(DECODE), 301),
    "logit_prefill": (grid_of(PREFILL), 302),
    "logit_split": (scenario_logit_split, 303),
    "logit_caps": (scenario_logit_caps, 304),
    "logit_slopes": (scenario_logit_slopes, 305),
    "logit_positions": (scenario_logit_positions, 306),
    "logit_rope": (scenario_logit_rope, 307),
    "logit_tree_chain": (scenario_logit_tree_chain, 308),
    "logit_tree_random_g1": (logit_tree_random_of(1), 309),
    "logit_tree_random_g2": (logit_tree_random_of(2), 310),
    "logit_tree_random_g8": (logit_tree_random_of(8), 311),
    "logit_alternate": (scenario_logit_alternate, 312),
    "logit_sc2_heads": (scenario_logit_sc2_heads, 313),
    "logit_sc2_stream": (scenario_logit_sc2_stream, 314),
    "logit_nonfinite": (scenario_logit_nonfinite, 315),
    "perf_softcap_stream": (perf_logit(gen_case.scenario_perf_stream, SOFTCAP), 371),
    "perf_alibi_stream": (perf_logit(gen_case.scenario_perf_stream, ALIBI), 372),
    "perf_logit_heads": (perf_logit(gen_case.scenario_perf_heads, BOTH), 373),
    "perf_softcap_prefill": (perf_logit(gen_case.scenario_perf_prefill, SOFTCAP), 374),
    "perf_alibi_prefill": (perf_logit(gen_case.scenario_perf_prefill, ALIBI), 375),
    "perf_rope_softcap_prefill": (perf_logit(gen_case.scenario_perf_prefill, SOFTCAP,
                                             (HALF, FULL)), 376),
    "perf_softcap_d256": (perf_logit(gen_case.scenario_perf_d256, SOFTCAP), 377),
    "perf_alibi_tree_g1": (perf_logit(gen_tree.perf_tree_of(1), ALIBI), 378),
}

# The scenario files import this one, so it is named before they load, also when it is
# loaded under another name.
sys.modules.setdefault("gen_logit", sys.modules[__name__])
from gen_logit_faults import SCENARIOS as FAULT_SCENARIOS  # noqa: E402

SCENARIOS.update(FAULT_SCENARIOS)
