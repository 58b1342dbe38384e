import numpy as np

import accuracy
import gen_case
import gen_rope
import hh_fp as fp
import hh_model as model
import tree_mask
from gen_case import BF16, FP8, INT8
from gen_rope import FULL, HALF, HALF_WIDTH, INTERLEAVED, QUARTER, RopeCase, mixed_freqs, set_rope
from gen_tree_faults import expect_code
from hh_params import P

FP4 = P["DTYPE_FP4"]
MX = P["BFMT_MX"]
NV = P["BFMT_NV"]
FORMATS = (MX, NV)
NONE = P["SMODE_NONE"]
HEAD = P["SMODE_HEAD"]
TOKEN = P["SMODE_TOKEN"]
PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
MERGE = P["JOB_MERGE"]
SCALE_STRIDE = 64 * 1024
MX_NAN = 0xFF
NV_NAN = (0x7F, 0xFF)
FP4_CODES = np.arange(16, dtype=np.uint8)
MX_ONE = 127

# E8M0 codes and E4M3 scales at the edges of their formats
MX_EDGES = (0, 1, 127, 253, 254, 255)
NV_EDGES = (0x00, 0x80, 0x01, 0x07, 0x81, 0x7E, 0xFE, 0xB8, 0xC4, 0x7F, 0xFF)


# DATA


def quantize(values, bfmt):
    """FP4 codes [..., d] and block-scale codes [..., B] of float values, each block scaled
    so that its largest magnitude lands near 6."""
    block = fp.block_elements(bfmt)
    shape = values.shape
    blocks = values.reshape(shape[:-1] + (shape[-1] // block, block))
    amax = np.abs(blocks).max(axis=-1)
    if bfmt == MX:
        exponent = np.floor(np.log2(np.maximum(amax, 2.0 ** -300))) - 2
        codes = np.clip(exponent + MX_ONE, 0, 254).astype(np.uint8)
    else:
        codes = fp.encode_elements(amax / 6.0, FP8)
    scales = fp.scale_values(codes, bfmt)
    safe = np.where(scales > 0, scales, 1.0)
    elements = fp.encode_fp4(blocks / safe[..., None])
    elements = np.where((scales > 0)[..., None], elements, 0).astype(np.uint8)
    return elements.reshape(shape), codes


def random_values(rng, shape, bfmt, gain=3.0):
    """Normal values whose blocks each take a gain of their own, 2^-gain to 2^gain, so that
    the block scales of one key differ."""
    block = fp.block_elements(bfmt)
    gains = np.exp2(rng.uniform(-gain, gain, size=shape[:-1] + (shape[-1] // block,)))
    return rng.standard_normal(shape) * np.repeat(gains, block, axis=-1)


def sprinkle(rng, codes, blocks, bfmt, fraction=0.02):
    """Any FP4 code in a few elements, and a few blocks at a scale of zero (NV) or 2^-127
    (MX)."""
    mask = rng.random(codes.shape) < fraction
    codes[mask] = rng.integers(0, 16, size=int(mask.sum()))
    mask = rng.random(blocks.shape) < fraction / 4
    blocks[mask] = rng.choice([0x00, 0x80] if bfmt == NV else [0, 1], size=int(mask.sum()))


class Fp4Case(RopeCase):
    """Case with FP4 sequences, beside a frequency table and a tree-mask table."""

    def __init__(self, seed, **options):
        options.setdefault("scale_stride", SCALE_STRIDE)
        super().__init__(seed, **options)

    def add_fp4_sequence(self, length, page_size=16, bfmt=MX, head_dim=128, heads=1,
                         pages=None, codes=None, gain=3.0, sprinkled=True):
        """Pages, block table and block scales of one FP4 sequence for KV heads 0 to
        heads - 1. codes, when given, is (K codes, K blocks, V codes, V blocks), each
        [heads, tokens, d] or [heads, tokens, B]. Tokens past the given ones are random."""
        rng = self.rng
        page_size = self.forced_page_size or page_size
        count = -(-length // page_size)
        pages = self.alloc_pages(count) if pages is None else list(pages)
        bt_addr = self.alloc(max(4 * count, 4), 32)
        self.mem.write_u32(bt_addr, np.array(pages, dtype=np.uint32))
        tokens = count * page_size
        nblocks = fp.block_bytes(head_dim, bfmt)
        shape = (heads, tokens, head_dim)
        arrays = []
        for side in range(2):
            element_codes, block_codes = quantize(random_values(rng, shape, bfmt, gain), bfmt)
            if sprinkled:
                sprinkle(rng, element_codes, block_codes, bfmt)
            if codes is not None:
                given_codes = np.asarray(codes[2 * side])
                element_codes[:, :given_codes.shape[1]] = given_codes
                block_codes[:, :given_codes.shape[1]] = codes[2 * side + 1]
            arrays += [element_codes, block_codes]
        k_codes, k_blocks, v_codes, v_blocks = arrays
        slice_bytes = page_size * head_dim // 2
        run_bytes = page_size * nblocks
        regs = self.regs
        for index, page in enumerate(pages):
            if page >= regs.pool_pages:
                continue
            span = slice(index * page_size, (index + 1) * page_size)
            for head in range(heads):
                offset = page * regs.page_stride + head * slice_bytes
                self.mem.write(regs.kpool_base + offset, fp.pack_fp4(k_codes[head, span]))
                self.mem.write(regs.vpool_base + offset, fp.pack_fp4(v_codes[head, span]))
                offset = page * regs.scale_stride + head * run_bytes
                self.mem.write(regs.kscale_base + offset, k_blocks[head, span])
                self.mem.write(regs.vscale_base + offset, v_blocks[head, span])
        seq = gen_case.Sequence(length, page_size, FP4, head_dim, heads, pages, bt_addr)
        seq.bfmt = bfmt
        seq.codes = (k_codes, k_blocks, v_codes, v_blocks)
        return seq

    def fp4_job(self, seq, smode=HEAD, **options):
        options.setdefault("bfmt", seq.bfmt)
        return self.job(seq, smode=smode, **options)

    def scale_run(self, seq, side, page_index, head):
        """First byte of the block-scale run of one page and KV head, K (0) or V (1)."""
        base = self.regs.kscale_base if side == 0 else self.regs.vscale_base
        run = seq.page_size * fp.block_bytes(seq.head_dim, seq.bfmt)
        return base + seq.pages[page_index] * self.regs.scale_stride + head * run

    def write_blocks(self, seq, side, head, token, blocks):
        """Overwrites the block scales of one token, in memory and in seq.codes."""
        nblocks = fp.block_bytes(seq.head_dim, seq.bfmt)
        page_index, offset = divmod(token, seq.page_size)
        addr = self.scale_run(seq, side, page_index, head) + offset * nblocks
        self.mem.write(addr, np.asarray(blocks, np.uint8))
        seq.codes[2 * side + 1][head, token] = blocks

    def write_codes(self, seq, side, head, token, codes):
        """Overwrites the FP4 codes of one token, in memory and in seq.codes."""
        d = seq.head_dim
        page_index, offset = divmod(token, seq.page_size)
        pool = self.regs.kpool_base if side == 0 else self.regs.vpool_base
        addr = (pool + seq.pages[page_index] * self.regs.page_stride
                + head * seq.page_size * d // 2 + offset * d // 2)
        self.mem.write(addr, fp.pack_fp4(np.asarray(codes, np.uint8)))
        seq.codes[2 * side][head, token] = codes


def flagged_keys(seq, head, first, last):
    """K or V of keys first to last is non-finite, from ml_dtypes' values: a NaN block
    scale or a magnitude of 2^128 or more."""
    k_codes, k_blocks, v_codes, v_blocks = seq.codes
    flags = np.zeros(last - first + 1, bool)
    for codes, blocks in ((k_codes, k_blocks), (v_codes, v_blocks)):
        span = slice(first, last + 1)
        with np.errstate(invalid="ignore"):
            values = fp.fp4_values(codes[head, span], blocks[head, span], seq.bfmt)
        flags |= np.isnan(values).any(axis=1) | (np.abs(values) >= 2.0 ** 128).any(axis=1)
    return flags


def check_poison(case, seq, positions):
    """The poisoned rows of the given jobs are exactly those that attend a key whose K or V
    is flagged by ml_dtypes' values, so that the model cannot drift from the rule."""
    for position in positions:
        result = case.results[position]
        for job_pass, state in result.rows:
            if job_pass.empty:
                continue
            attend = model.attend_matrix(result.desc, job_pass)
            flags = flagged_keys(seq, job_pass.head, job_pass.kfirst, job_pass.klast)
            expected = (attend & flags[None, :]).any(axis=1) & job_pass.rows
            if not np.array_equal(expected, state.poison & job_pass.rows):
                raise AssertionError(f"job {position}: poisoned rows {state.poison} differ "
                                     f"from the rows that attend flagged keys {expected}")


def check_float64(case, positions, limit=2.0 ** -7):
    """Outputs of the given decode and prefill jobs within limit of float64 attention on
    the dequantized inputs, as a fraction of the largest abs(V)."""
    for position in positions:
        result = case.results[position]
        for job_pass, state in result.rows:
            if job_pass.empty:
                continue
            rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
            reference = accuracy.attention_f64(q, k, v, scale, attend)
            vmax = max(np.abs(v).max(), 1e-300)
            live = attend.any(axis=1)
            error = np.abs(state.o[rows][live].astype(np.float64) - reference[live]) / vmax
            if error.size and error.max() > limit:
                raise AssertionError(f"job {position}: error {error.max():.3g} of the largest "
                                     "abs(V) against float64")


# FUNCTION


def scenario_fp4_decode(seed):
    """MX and NV decodes at d = 64, 128 and 256 in scale modes 0 and 1, G = 1, 2 and 8,
    every page size, KV heads from KV_FIRST 0 and above."""
    case = Fp4Case(seed)
    plans = [(1, 16, 64, 1, 0, 8, NONE), (17, 32, 128, 2, 1, 4, HEAD),
             (100, 64, 256, 2, 0, 2, NONE), (1000, 16, 128, 1, 0, 1, HEAD),
             (333, 64, 64, 3, 2, 8, HEAD), (64, 16, 256, 1, 0, 8, HEAD),
             (3, 32, 128, 1, 0, 8, NONE), (4096, 32, 128, 1, 0, 8, NONE)]
    for bfmt in FORMATS:
        for length, page_size, d, kvheads, kvfirst, group, smode in plans:
            seq = case.add_fp4_sequence(length, page_size, bfmt, d, heads=kvfirst + kvheads)
            case.submit(case.fp4_job(seq, smode, group=group, kvheads=kvheads,
                                     kvfirst=kvfirst))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    check_float64(case, range(len(case.descs)))
    return case


def scenario_fp4_prefill(seed):
    """Causal prefill blocks with MX and NV at G = 1, 2 and 8, with windows of 40 and 1."""
    case = Fp4Case(seed)
    for bfmt, d in ((MX, 128), (NV, 64), (NV, 256), (MX, 256)):
        seq = case.add_fp4_sequence(300, 32, bfmt, d, heads=2)
        case.submit(case.fp4_job(seq, HEAD, opcode=PREFILL, group=1, tokens=8, kvheads=2))
        case.submit(case.fp4_job(seq, NONE, opcode=PREFILL, group=2, tokens=4, kvheads=2,
                                 qpos=150))
        case.submit(case.fp4_job(seq, HEAD, opcode=PREFILL, group=1, tokens=8, qpos=292,
                                 window=40))
        case.submit(case.fp4_job(seq, NONE, opcode=PREFILL, group=8, tokens=1, kvheads=2,
                                 qpos=201, window=1))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    check_float64(case, range(len(case.descs)))
    return case


def scenario_fp4_partition(seed):
    """Partition jobs merged by merge jobs, with the same context as one decode, MX and NV
    at every d, and a prefill block split the same way at G = 2. Further partition jobs and
    their merges take the other pairs of d and scale mode of each format, at G = 1, 2 and 8
    and every page size."""
    case = Fp4Case(seed)
    for bfmt, d, smode in ((MX, 64, HEAD), (NV, 128, NONE), (MX, 256, NONE),
                           (NV, 256, HEAD)):
        seq = case.add_fp4_sequence(700, 16, bfmt, d, heads=2)
        part = case.submit(case.fp4_job(seq, smode, opcode=PARTITION, group=4, kvheads=2,
                                        part_pages=12, part_count=4))
        case.submit(case.merge_job(part))
        decode = case.submit(case.fp4_job(seq, smode, group=4, kvheads=2))
        decode.q_addr = part.q_addr
        decode.aux_addr = part.aux_addr
    seq = case.add_fp4_sequence(400, 64, NV, 128, heads=1)
    part = case.submit(case.fp4_job(seq, HEAD, opcode=PARTITION, group=2, tokens=4, qpos=396,
                                    part_pages=2, part_count=4, tsize=4,
                                    tindex=case.add_tree(tree_mask.chain_tree(4))))
    case.submit(case.merge_job(part))

    # the other forms
    others = ((MX, 128, NONE, 1), (MX, 128, HEAD, 2), (MX, 64, NONE, 8), (MX, 256, HEAD, 1),
              (NV, 64, NONE, 2), (NV, 64, HEAD, 8), (NV, 128, HEAD, 1), (NV, 256, NONE, 8))
    for number, (bfmt, d, smode, group) in enumerate(others):
        page_size = 16 << (number % 3)
        seq = case.add_fp4_sequence(300, page_size, bfmt, d, heads=2)
        count = -(-seq.length // page_size)
        part = case.submit(case.fp4_job(seq, smode, opcode=PARTITION, group=group, kvheads=2,
                                        part_pages=3, part_count=-(-count // 3)))
        case.submit(case.merge_job(part))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


def scenario_fp4_quarters(seed):
    """Passes that start and end at every quarter of a beat (d = 64, four keys a beat) and
    at both halves (d = 128), from windows, prefill positions and partition cuts, with
    non-finite block scales on the tokens just outside each pass, which share its beats
    and must flag nothing."""
    case = Fp4Case(seed, dring_log2=7)
    rng = case.rng
    for bfmt in FORMATS:
        for d, per_beat in ((64, 4), (128, 2), (256, 1)):
            for first in range(per_beat):
                for last in range(per_beat):
                    window = 37 + 4 * int(rng.integers(0, 6)) + (first - last) % per_beat
                    length = 1 + 16 * int(rng.integers(4, 9)) + last
                    while (length - window) % per_beat != first:
                        window += 1
                    seq = case.add_fp4_sequence(length, 16, bfmt, d, heads=1)
                    nan = MX_NAN if bfmt == MX else NV_NAN[0]
                    nblocks = fp.block_bytes(d, bfmt)
                    outside = [length - window - 1]
                    if length % 16:
                        outside.append(length)
                    for side in range(2):
                        for token in outside:
                            case.write_blocks(seq, side, 0, token, [nan] * nblocks)
                    case.submit(case.fp4_job(seq, int(rng.choice([NONE, HEAD])), group=8,
                                             window=window))
            seq = case.add_fp4_sequence(160, 32, bfmt, d, heads=2)
            for offset in range(per_beat + 1):
                case.submit(case.fp4_job(seq, NONE, opcode=PREFILL, group=1, tokens=8,
                                         kvheads=2, qpos=100 + offset, window=30))
            part = case.submit(case.fp4_job(seq, HEAD, opcode=PARTITION, group=8,
                                            window=61, part_pages=1, part_count=5))
            case.submit(case.merge_job(part))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    for position, desc in enumerate(case.descs):
        if desc.opcode != MERGE and case.results[position].nonfinite:
            raise AssertionError(f"job {position} is poisoned by a token outside its passes")
    return case


def scenario_fp4_codes(seed):
    """Every one of the 16 FP4 codes in every key of K and V, in a new order per key,
    under block scales that differ across the blocks of each key."""
    case = Fp4Case(seed)
    rng = case.rng
    for bfmt, d, smode in ((MX, 64, NONE), (MX, 128, HEAD), (MX, 256, HEAD), (NV, 64, HEAD),
                           (NV, 128, NONE), (NV, 256, NONE)):
        length = 90
        shape = (1, length, d)
        codes = []
        for _ in range(2):
            order = np.stack([rng.permutation(np.resize(FP4_CODES, d)) for _ in range(length)])
            if bfmt == MX:
                blocks = rng.integers(120, 135, size=(1, length, d // 32))
            else:
                blocks = fp.encode_elements(np.exp2(rng.uniform(-8, 8, size=(1, length,
                                                                              d // 16))), FP8)
            codes += [order.reshape(shape).astype(np.uint8), blocks.astype(np.uint8)]
        seq = case.add_fp4_sequence(length, 16, bfmt, d, heads=1, codes=codes)
        case.submit(case.fp4_job(seq, smode, group=8, smscale=0.02))
        case.submit(case.fp4_job(seq, smode, opcode=PREFILL, group=1, tokens=8, qpos=70,
                                 smscale=0.02))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    check_float64(case, range(len(case.descs)))
    return case


def scenario_fp4_scale_edges(seed):
    """E8M0 codes 0, 1, 127, 253, 254 and 255 and E4M3 scales zero, subnormal, largest,
    negative and NaN, in K and in V, each on keys of its own under causal prefill rows, so
    that each flagged key poisons some rows and not others. At MX codes 253 and 254 every
    element value appears alone in a block, at and just below 2^128 (FP-2). The generator
    checks the poisoned rows against the keys that ml_dtypes' values flag."""
    case = Fp4Case(seed)
    rng = case.rng
    seqs = []
    for bfmt, d in ((MX, 128), (NV, 128), (MX, 64), (NV, 256)):
        edges = MX_EDGES if bfmt == MX else NV_EDGES
        nblocks = fp.block_bytes(d, bfmt)
        plan = []
        for side in range(2):
            for edge in edges:
                plan.append((side, edge, None))
            if bfmt == MX:
                for edge in (253, 254):
                    plan += [(side, edge, int(code)) for code in FP4_CODES]
        length = 16 + 2 * len(plan)
        seq = case.add_fp4_sequence(length, 32, bfmt, d, heads=1, gain=1.0, sprinkled=False)
        for number, (side, edge, code) in enumerate(plan):
            token = 16 + 2 * number
            blocks = np.array(seq.codes[2 * side + 1][0, token])
            block = int(rng.integers(0, nblocks))
            blocks[block] = edge
            case.write_blocks(seq, side, 0, token, blocks)
            if code is not None:
                # The block holds the code once and zeros elsewhere.
                elements = np.array(seq.codes[2 * side][0, token])
                size = fp.block_elements(bfmt)
                elements[block * size:(block + 1) * size] = 0
                elements[block * size + int(rng.integers(0, size))] = code
                case.write_codes(seq, side, 0, token, elements)
        seqs.append(seq)
        for qpos in range(0, length - 7, 8):
            smode = HEAD if qpos % 16 else NONE
            case.submit(case.fp4_job(seq, smode, opcode=PREFILL, group=1, tokens=8, qpos=qpos,
                                     smscale=2.0 ** -120 if bfmt == MX else 0.05))
        case.submit(case.fp4_job(seq, HEAD, group=8, window=9))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    for seq in seqs:
        jobs = [i for i, desc in enumerate(case.descs) if desc.bt_addr == seq.bt_addr]
        check_poison(case, seq, jobs)
    if not any(result.nonfinite for result in case.results):
        raise AssertionError("no job flags a key")
    return case


def fp1_keys(block_code, k_scale_log2):
    """Codes and scales of the design review's FP-1 decode: query 2.0, key A all +6 and
    key B all +4 at one MX block code, V +1 and -1."""
    d = 128
    k_codes = np.array([[[0x7] * d, [0x6] * d]], np.uint8)
    k_blocks = np.full((1, 2, d // 32), block_code, np.uint8)
    v_codes = np.array([[[0x2] * d, [0xA] * d]], np.uint8)
    v_blocks = np.full((1, 2, d // 32), MX_ONE, np.uint8)
    return (k_codes, k_blocks, v_codes, v_blocks), k_scale_log2


def scenario_fp4_saturate(seed):
    """The FP-1 decode of the design review, whose chunk sums saturate to FP32_MAX before
    the per-head scale, the same keys just inside the domain's chunk condition, a BF16
    chunk whose products reach 2^128 under a small SM_SCALE, and FP4 keys whose products
    saturate chunks at random, bit-exact against the model."""
    case = Fp4Case(seed)
    outputs = []
    for block_code, k_scale_log2 in ((MX_ONE + 118, -118), (MX_ONE + 116, -116)):
        codes, k_log2 = fp1_keys(block_code, k_scale_log2)
        seq = case.add_fp4_sequence(2, 16, MX, 128, heads=1, codes=codes, sprinkled=False)
        desc = case.submit(case.fp4_job(seq, HEAD, group=1, smscale=2.0 ** -4))
        case.mem.write(desc.q_addr, fp.encode_elements(np.full(128, 2.0), BF16))
        case.mem.write_u32(desc.aux_addr, fp.f32_bits(np.array([2.0 ** k_log2, 1.0],
                                                               np.float32)))
        outputs.append(len(case.descs) - 1)

    # BF16 products of 2^127 under SM_SCALE 2^-126
    keys = np.zeros((1, 2, 128))
    keys[0, 0, :] = 2.0 ** 120
    keys[0, 1, :64] = 2.0 ** 120
    values = np.zeros((1, 2, 128))
    values[0, 0] = 1.0
    values[0, 1] = -1.0
    seq = case.add_sequence(2, 16, BF16, 128, heads=1, keys=keys, values=values)
    desc = case.submit(case.job(seq, group=1, smscale=2.0 ** -126))
    case.mem.write(desc.q_addr, fp.encode_elements(np.full(128, 2.0 ** 7), BF16))

    # FP4 keys high in the MX range against large queries
    rng = case.rng
    for bfmt, d in ((MX, 128), (MX, 256), (NV, 64)):
        shape = (1, 208, d)
        k_codes, k_blocks = quantize(random_values(rng, shape, bfmt), bfmt)
        v_codes, v_blocks = quantize(random_values(rng, shape, bfmt), bfmt)
        if bfmt == MX:
            k_blocks = np.minimum(k_blocks.astype(int) + 100, 252).astype(np.uint8)
        seq = case.add_fp4_sequence(200, 16, bfmt, d, heads=1,
                                    codes=(k_codes, k_blocks, v_codes, v_blocks))
        desc = case.submit(case.fp4_job(seq, HEAD, group=8, smscale=2.0 ** -20))
        case.mem.write(desc.q_addr, fp.encode_elements(
            rng.standard_normal((8, d)) * 2.0 ** 100, BF16))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    (_, outside), = case.results[outputs[0]].rows
    (_, inside), = case.results[outputs[1]].rows
    if abs(float(outside.o[0, 0])) > 0.01 or abs(float(inside.o[0, 0]) - 1.0) > 0.01:
        raise AssertionError(f"FP-1 outputs {outside.o[0, 0]} and {inside.o[0, 0]}, "
                             "expected about 0 outside the domain and 1 inside it")
    return case


# KEY ROTATION AND TREES


def scenario_fp4_rope(seed):
    """FP4 jobs with RoPE in both pair styles at R = d, d / 2 and d / 4, MX and NV, where
    half pairs join elements of two blocks (and of two chunks at d = 256)."""
    case = Fp4Case(seed)
    rng = case.rng
    number = 0
    for bfmt in FORMATS:
        for d in (64, 128, 256):
            seq = case.add_fp4_sequence(int(rng.integers(150, 400)), 16 << (number % 3), bfmt,
                                        d, heads=2)
            for style in (INTERLEAVED, HALF):
                width = (FULL, HALF_WIDTH, QUARTER)[number % 3]
                record = case.add_freqs(mixed_freqs(rng, gen_rope.rotated_width(d, width) // 2))
                smode = (NONE, HEAD)[number % 2]
                case.submit(set_rope(case.fp4_job(seq, smode, group=8, kvheads=2), style,
                                     width, record))
                case.submit(set_rope(case.fp4_job(seq, smode, opcode=PREFILL, group=2,
                                                  tokens=4, qpos=seq.length - 40, window=90),
                                     style, FULL, record if width == FULL else
                                     case.add_freqs(mixed_freqs(rng, d // 2))))
                number += 1
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


def scenario_fp4_tree(seed):
    """FP4 tree jobs of 1, 17 and 64 nodes at G = 1, 2 and 8, MX and NV, prefill and
    partition jobs with their merges, one of them with RoPE."""
    case = Fp4Case(seed)
    rng = case.rng
    for number, (bfmt, d, size, group) in enumerate(((MX, 128, 17, 1), (NV, 64, 64, 2),
                                                     (NV, 256, 1, 8), (MX, 64, 64, 8))):
        seq = case.add_fp4_sequence(600 + size, 32, bfmt, d, heads=2)
        tokens = 8 // group
        qpos = seq.length - size + int(rng.integers(0, size - min(tokens, size) + 1))
        tokens = min(tokens, seq.length - qpos)
        smode = (HEAD, NONE)[number % 2]
        desc = case.submit(case.tree_job(seq, size, qpos, group=group, tokens=tokens,
                                         kvheads=2, smode=smode, bfmt=bfmt))
        if number == 1:
            set_rope(desc, HALF, FULL, case.add_freqs(mixed_freqs(rng, d // 2)))
        part = case.submit(case.tree_job(seq, size, qpos, opcode=PARTITION, group=group,
                                         tokens=tokens, kvheads=2, smode=smode, bfmt=bfmt,
                                         part_pages=5, part_count=-(-seq.length // 160),
                                         tindex=desc.tindex))
        case.submit(case.merge_job(part))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


# MIXES AND THROUGHPUT


def scenario_fp4_mix(seed):
    """FP4 jobs back to back with BF16, FP8, INT8 and per-token-scale jobs, at full rate
    (short latency, no backpressure), every FP4 form between them."""
    case = Fp4Case(seed, dring_log2=7, cring_log2=5)
    case.lat = (20, 80, 20, 80)
    case.backpressure = 0
    rng = case.rng
    others = ((BF16, NONE, 128), (FP8, HEAD, 128), (INT8, TOKEN, 64), (FP8, TOKEN, 256),
              (INT8, HEAD, 256), (BF16, NONE, 64))
    fp4_forms = [(bfmt, smode, d) for bfmt in FORMATS for smode in (NONE, HEAD)
                 for d in (64, 128, 256)]
    for number, (bfmt, smode, d) in enumerate(fp4_forms):
        seq = case.add_fp4_sequence(int(rng.integers(150, 500)), 16 << (number % 3), bfmt, d,
                                    heads=2)
        if number % 3 == 1:
            case.submit(case.fp4_job(seq, smode, opcode=PREFILL, group=2, tokens=4,
                                     kvheads=2, qpos=seq.length - 4))
        else:
            case.submit(case.fp4_job(seq, smode, group=8, kvheads=2))
        dtype, other_mode, other_d = others[number % len(others)]
        other = case.add_sequence(int(rng.integers(150, 500)), 16 << ((number + 1) % 3), dtype,
                                  other_d, heads=2, smode=other_mode)
        case.submit(case.job(other, group=4, kvheads=2, smode=other_mode))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


MIX_STRIDES = (2304, 4352, 8448)


def late_pages(case, rng, count, share, offset):
    """count free pages, a share of them placed so that the block-scale run that starts
    offset bytes into the page's scales starts 256 bytes before a 4 KB boundary. Such a run
    crosses the boundary when it holds 512 bytes or more. Shorter runs never cross, because
    SCALE_STRIDE is a multiple of 256."""
    stride = case.regs.scale_stride
    target = (3840 - offset) % 4096
    pages = []
    for _ in range(count):
        late = rng.random() < share
        page = next((page for page in case.free_pages
                     if (page * stride % 4096 == target) == late), case.free_pages[0])
        case.free_pages.remove(page)
        pages.append(int(page))
    return pages


def random_fp4_job(case, rng, bfmt, d):
    """One random FP4 decode, prefill or partition job and its merge, over a new sequence
    whose KV_FIRST + KV_HEADS is at most 4 and within the bound of check 15. Half the jobs
    take the most KV heads that the bound admits."""
    page_size = int(rng.choice([16, 32, 64]))
    run = page_size * fp.block_bytes(d, bfmt)
    bound = min(case.regs.scale_stride // run, 4)
    heads = bound if rng.random() < 0.5 else int(rng.integers(1, bound + 1))
    kvheads = int(rng.integers(1, heads + 1))
    kvfirst = heads - kvheads
    length = int(rng.integers(1, 700))
    pages = late_pages(case, rng, -(-length // page_size), 0.5 if run >= 512 else 0.0,
                       kvfirst * run)
    seq = case.add_fp4_sequence(length, page_size, bfmt, d, heads=heads, pages=pages)
    window = int(rng.integers(1, 90)) if rng.random() < 0.5 else 0
    group = int(rng.integers(1, 9))
    common = dict(group=group, kvheads=kvheads, kvfirst=kvfirst, window=window,
                  smscale=float(rng.uniform(0.01, 0.3)))
    smode = int(rng.choice([NONE, HEAD]))
    kind = rng.choice(["decode", "prefill", "split"])
    if kind == "prefill":
        tokens = min(int(rng.integers(1, 8 // group + 1)), length)
        qpos = int(rng.integers(0, length - tokens + 1))
        return case.submit(case.fp4_job(seq, smode, opcode=PREFILL, tokens=tokens, qpos=qpos,
                                        **common))
    if kind == "split":
        count = -(-length // page_size)
        part_pages = int(rng.integers(1, count + 1))
        part = case.submit(case.fp4_job(seq, smode, opcode=PARTITION, part_pages=part_pages,
                                        part_count=-(-count // part_pages), **common))
        case.submit(case.merge_job(part))
        return part
    return case.submit(case.fp4_job(seq, smode, **common))


def crossing_scale_reads(case, positions):
    """Block-scale reads of the given jobs, one per page, KV head and side, that cross a
    4 KB boundary."""
    regs = case.regs
    size = regs.pool_pages * regs.scale_stride
    count = 0
    for position in positions:
        for _, first, last in case.results[position].reads:
            scales = any(base <= first < base + size
                         for base in (regs.kscale_base, regs.vscale_base))
            count += scales and first // 4096 != last // 4096
    return count


def random_fp4_mix(seed, full_rate):
    """30 to 40 random FP4 jobs over every block format and d, half of them followed by a
    random BF16, FP8 or INT8 job with per-head or per-token scales. SCALE_STRIDE is 2,304,
    4,352 or 8,448 by the seed mod 3, a multiple of 256 but not of 4 KB, and half the pages
    of the jobs with runs of 512 bytes or more are placed so that their runs cross 4 KB."""
    case = Fp4Case(seed, scale_stride=MIX_STRIDES[seed % 3], pool_pages=8192, dring_log2=7,
                   cring_log2=7)
    if full_rate:
        case.lat = (20, 80, 20, 80)
        case.backpressure = 0
    rng = case.rng
    forms = [(bfmt, d) for bfmt in FORMATS for d in (64, 128, 256)]
    fp4_jobs = []
    for number in range(int(rng.integers(30, 41))):
        if number % len(forms) == 0:
            rng.shuffle(forms)
        bfmt, d = forms[number % len(forms)]
        fp4_jobs.append(len(case.descs))
        random_fp4_job(case, rng, bfmt, d)
        if rng.random() < 0.5:
            gen_case.random_job(case, rng)
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    check_float64(case, [position for position in fp4_jobs
                         if case.descs[position].opcode != PARTITION])
    crossing = crossing_scale_reads(case, fp4_jobs)
    if crossing < 2:
        raise AssertionError(f"{crossing} block-scale reads cross a 4 KB boundary")
    return case


def scenario_fp4_random_mix(seed):
    return random_fp4_mix(seed, full_rate=False)


def scenario_fp4_random_mix_fast(seed):
    """The random mix at full rate (latencies of 20 to 80 cycles, no backpressure)."""
    return random_fp4_mix(seed, full_rate=True)


def scenario_fp4_perf_mx_stream(seed):
    case = perf_fp4_case(seed)
    for _ in range(8):
        seq = case.add_fp4_sequence(4096, 16, MX, 128, heads=1)
        case.submit(case.fp4_job(seq, HEAD, group=8))
    return case


def scenario_fp4_perf_nv_stream(seed):
    case = perf_fp4_case(seed)
    for _ in range(8):
        seq = case.add_fp4_sequence(4096, 16, NV, 128, heads=1)
        case.submit(case.fp4_job(seq, HEAD, group=8))
    return case


def scenario_fp4_perf_nv_heads(seed):
    case = perf_fp4_case(seed)
    seq = case.add_fp4_sequence(4096, 16, NV, 128, heads=8)
    case.submit(case.fp4_job(seq, HEAD, group=8, kvheads=8))
    return case


def scenario_fp4_perf_nv_d256(seed):
    case = perf_fp4_case(seed)
    for _ in range(8):
        seq = case.add_fp4_sequence(4096, 16, NV, 256, heads=1)
        case.submit(case.fp4_job(seq, HEAD, group=8))
    return case


def scenario_fp4_perf_nv_prefill(seed):
    """A 2,048-token causal prefill at G = 1 with an NV cache, as 256 jobs of eight
    tokens."""
    case = perf_fp4_case(seed, dring_log2=8, cring_log2=8)
    seq = case.add_fp4_sequence(2048, 16, NV, 128, heads=1)
    for qpos in range(0, 2048, 8):
        case.submit(case.fp4_job(seq, HEAD, opcode=PREFILL, group=1, tokens=8, qpos=qpos))
    return case


def perf_fp4_case(seed, **options):
    case = Fp4Case(seed, **options)
    case.backpressure = 0
    return case


SCENARIOS = {
    "fp4_decode": (scenario_fp4_decode, 201),
    "fp4_prefill": (scenario_fp4_prefill, 202),
    "fp4_partition": (scenario_fp4_partition, 203),
    "fp4_quarters": (scenario_fp4_quarters, 204),
    "fp4_codes": (scenario_fp4_codes, 205),
    "fp4_scale_edges": (scenario_fp4_scale_edges, 206),
    "fp4_saturate": (scenario_fp4_saturate, 207),
    "fp4_rope": (scenario_fp4_rope, 208),
    "fp4_tree": (scenario_fp4_tree, 209),
    "fp4_mix": (scenario_fp4_mix, 210),
    "fp4_random_mix": (scenario_fp4_random_mix, 261),
    "fp4_random_mix_fast": (scenario_fp4_random_mix_fast, 264),
    "fp4_perf_mx_stream": (scenario_fp4_perf_mx_stream, 211),
    "fp4_perf_nv_stream": (scenario_fp4_perf_nv_stream, 212),
    "fp4_perf_nv_heads": (scenario_fp4_perf_nv_heads, 213),
    "fp4_perf_nv_d256": (scenario_fp4_perf_nv_d256, 214),
    "fp4_perf_nv_prefill": (scenario_fp4_perf_nv_prefill, 215),
}
