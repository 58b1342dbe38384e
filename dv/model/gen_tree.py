import numpy as np

import hh_fp as fp
import hh_model as model
from gen_case import BF16, FP8, INT8, Sequence
from hh_desc import HD_CODES, PS_CODES, Descriptor
from hh_params import P
from tree_mask import RECORD_BYTES, TREE_NODES, TreeCase, chain_tree, random_tree, write_record

MASK_BASE = 0x0009_A000_0000
PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
HEAD = P["SMODE_HEAD"]
TOKEN = P["SMODE_TOKEN"]
NAN_BF16 = 0x7FC0
ALL_BITS = (1 << 64) - 1


def tree_case(seed, **options):
    return TreeCase(seed, MASK_BASE, **options)


# TREES


def random_word(rng):
    return int.from_bytes(rng.bytes(8), "little")


def high_bits(rng, bitmaps, size, share=0.4):
    """Sets random bits at or above the tree size, which the engine must ignore."""
    above = ALL_BITS ^ ((1 << size) - 1)
    return [bits | (random_word(rng) & above) if rng.random() < share else bits
            for bits in bitmaps]


def add_record(case, bitmaps, index=None):
    """Writes a tree-mask record at a random free TREE_INDEX, with random words for the
    nodes past the tree."""
    if index is None:
        index = int(case.rng.integers(0, 1 << P["D_TINDEX_W"]))
        while index in case.records:
            index = int(case.rng.integers(0, 1 << P["D_TINDEX_W"]))
    case.records.add(index)
    write_record(case, index, bitmaps, [random_word(case.rng) for _ in range(TREE_NODES)])
    return index


def attended(length, size, window, bitmap):
    """Keys a tree row attends, as a boolean array over the sequence."""
    prefix = length - size
    below = bitmap & ((1 << size) - 1)
    count = bin(below).count("1") or 1
    lo = max(0, prefix - window + 1) if window else 0
    lo_row = max(0, prefix + count - window) if window else 0
    keys = np.zeros(length, dtype=bool)
    keys[max(lo, lo_row):prefix] = True
    for m in range(size):
        if below >> m & 1:
            keys[prefix + m] = True
    return keys


# SEQUENCES AND JOBS


def clone_sequence(case, seq, smode=HEAD):
    """The same keys, values and scales on pages of its own, so that every job reads its
    own pages."""
    regs = case.regs
    pages = case.alloc_pages(len(seq.pages))
    bt_addr = case.alloc(max(4 * len(pages), 4), 32)
    case.mem.write_u32(bt_addr, np.array(pages, dtype=np.uint32))
    span = seq.heads * seq.page_size * seq.head_dim * fp.element_bytes(seq.dtype)
    scale_span = seq.heads * seq.page_size * 4
    for old, new in zip(seq.pages, pages):
        for pool in (regs.kpool_base, regs.vpool_base):
            data = case.mem.read(pool + old * regs.page_stride, span)
            case.mem.write(pool + new * regs.page_stride, data)
        if smode == TOKEN:
            for scales in (regs.kscale_base, regs.vscale_base):
                data = case.mem.read(scales + old * regs.scale_stride, scale_span)
                case.mem.write(scales + new * regs.scale_stride, data)
    return Sequence(seq.length, seq.page_size, seq.dtype, seq.head_dim, seq.heads, pages,
                    bt_addr)


def tree_job(case, seq, size, record, node, opcode=PREFILL, **options):
    """Tree job over nodes node to node + T - 1 of a tree of size draft tokens."""
    prefix = seq.length - size
    return case.job(seq, opcode=opcode, qpos=prefix + node, tsize=size, tindex=record,
                    **options)


def result_of(case, desc):
    for job, result in zip(case.descs, case.results):
        if job is desc:
            return result
    raise KeyError("descriptor not submitted")


def output_rows(case, desc):
    """Expected BF16 rows of a job as [KV head index, row, d] codes."""
    d = desc.head_dim
    rows = desc.tokens * desc.group
    out = np.zeros((desc.kvheads, rows, d), dtype=np.uint16)
    result = result_of(case, desc)
    if result.code:
        raise AssertionError(f"job with USER_TAG {desc.user_tag:X} ends with a code")
    for addr, data in result.writes:
        offset = (addr - desc.out_addr) // (2 * d)
        out[offset // rows, offset % rows] = np.asarray(data).view("<u2")
    return out


def row_bitmaps(desc, bitmaps):
    first = desc.qpos - (desc.length - desc.tsize)
    return [bitmaps[first + r // desc.group] for r in range(desc.tokens * desc.group)]


def same_writes(case, first, second):
    """The writes of two jobs at the same offsets from their OUT_ADDR."""
    writes = []
    for desc in (first, second):
        result = result_of(case, desc)
        if result.code:
            raise AssertionError("a compared job ends with a code")
        writes.append(sorted((addr - desc.out_addr, bytes(np.asarray(data).view(np.uint8)))
                             for addr, data in result.writes))
    if not writes[0] or writes[0] != writes[1]:
        raise AssertionError("a chain tree job and its reference differ")
    if not any(any(data) for _, data in writes[0]):
        raise AssertionError("a chain tree job writes nothing but zeros")


def chain_pair(case, used, seq, size, record, node, smode=None, finish=None, **options):
    """A chain tree job and its reference job over a copy of the same data with the same
    queries: the prefill at the tree job's QPOS, or for the last node the plain partition
    job. finish, if given, completes each job before it is submitted."""
    finish = finish or (lambda desc: desc)
    own = clone_sequence(case, seq, smode) if id(seq) in used else seq
    used[id(seq)] = seq
    tree = case.submit(finish(tree_job(case, own, size, record, node, smode=smode, **options)))
    copy = clone_sequence(case, seq, smode)
    opcode = options.pop("opcode", PREFILL)
    if opcode == PARTITION:
        options.pop("tokens", None)
        ref = case.job(copy, opcode=PARTITION, smode=smode, **options)
    else:
        ref = case.job(copy, opcode=PREFILL, smode=smode, qpos=tree.qpos, **options)
    ref.q_addr = tree.q_addr
    ref.aux_addr = tree.aux_addr
    case.submit(finish(ref))
    return tree, ref


def merge_other_instance(case, part, other, records):
    """Partitions 0 to 2 of part's job run on another instance: place the partial states
    that the model writes for other, and merge them with part's."""
    other.q_addr = part.q_addr
    other.out_addr = part.out_addr
    made = model.run_job(other.pack(), case.regs, case.mem.copy(), 0)
    if made.code or len(made.writes) != records:
        raise AssertionError("the other instance's partition job did not write its records")
    for addr, data in made.writes:
        case.place(addr, data)
    merge = case.submit(case.merge_job(part))
    merge.part_first = 0
    merge.part_count = 5
    return merge


# FUNCTION


def scenario_tree_chain(seed):
    """Chain trees against the prefill, or for the last node the plain partition job and
    merge, over copies of the same data with the same queries."""
    case = tree_case(seed)
    pairs = []
    used = {}  # id to sequence, so that no id is reused while the scenario runs

    def pair(seq, size, node, smode=None, **options):
        tree, ref = chain_pair(case, used, seq, size, record, node, smode, **options)
        pairs.append((tree, ref))
        return tree, ref

    # FP8 at G = 1, T = 8 over the whole chain, two KV heads
    size = 24
    record = add_record(case, high_bits(case.rng, chain_tree(size), size))
    seq = case.add_sequence(200 + size, 16, FP8, 128, heads=2)
    for node in (0, 8, 16):
        pair(seq, size, node, group=1, tokens=8, kvheads=2)

    # INT8 with per-token scales at G = 2, T = 4, and a window above 64. A tree pass starts
    # at PREFIX - W + 1, c keys before the prefill's, so the first node is a multiple of the
    # substream count to keep both jobs' keys on the same substreams.
    size = 64
    record = add_record(case, high_bits(case.rng, chain_tree(size), size))
    seq = case.add_sequence(150 + size, 32, INT8, 64, heads=2, smode=TOKEN)
    pair(seq, size, 60, smode=TOKEN, group=2, tokens=4, kvfirst=1, window=100)
    pair(seq, size, 4, smode=TOKEN, group=2, tokens=4, window=65)

    # BF16 at d = 256 with no prefix, G = 8
    size = 40
    record = add_record(case, chain_tree(size))
    seq = case.add_sequence(size, 64, BF16, 256, heads=1)
    pair(seq, size, size - 1, group=8, tokens=1)
    pair(seq, size, 17, group=4, tokens=2)

    # The last node as a partition job, whose records and merge match the plain ones (node
    # 32, a multiple of the substream count)
    size = 33
    record = add_record(case, high_bits(case.rng, chain_tree(size), size))
    seq = case.add_sequence(500 + size, 16, FP8, 128, heads=1)
    merges = []
    for window in (0, 300):
        tree, ref = pair(seq, size, size - 1, opcode=PARTITION, group=4, tokens=1,
                         window=window, part_pages=8, part_count=5)
        tree_merged = case.submit(case.merge_job(tree))
        ref_merged = case.submit(case.merge_job(ref))
        merges.append((tree_merged, ref_merged))

    case.run()
    for tree, ref in pairs + merges:
        same_writes(case, tree, ref)
    return case


def tree_random_of(group):
    """Random trees of 1, 17 and 64 nodes at one G, over every cache type and scale mode,
    head dimension and page size. Each job reads a copy of its tree's sequence."""
    offset = {1: 0, 2: 1, 8: 2}[group]
    configs = [(BF16, P["SMODE_NONE"]), (FP8, HEAD), (FP8, TOKEN), (INT8, HEAD), (INT8, TOKEN)]
    sizes = (1, 17, 64)
    dims = (64, 128, 256)
    page_sizes = (16, 32, 64)
    most = 8 // group

    def build(seed):
        case = tree_case(seed)
        rng = case.rng
        for number, (dtype, smode) in enumerate(configs):
            size = sizes[(number + offset) % 3]
            d = dims[(number + 2 * offset) % 3]
            page_size = page_sizes[(number // 3 + number + offset) % 3]
            prefix = int(rng.choice([0, 5, 47, 130, 301]))
            kvheads = int(rng.integers(1, 3))
            kvfirst = int(rng.integers(0, 2))
            bitmaps = random_tree(rng, size, float(rng.uniform(0.2, 0.8)))
            # A few rows with bitmaps that are no tree path, one of them maybe empty
            for _ in range(size // 8):
                node = int(rng.integers(0, size))
                bitmaps[node] = random_word(rng) if rng.random() < 0.7 else 0
            record = add_record(case, high_bits(rng, bitmaps, size))
            seq = case.add_sequence(prefix + size, page_size, dtype, d, heads=kvfirst + kvheads,
                                    smode=smode)
            tokens = min(most, size)
            starts = [(0, tokens), (size - tokens, tokens)]
            if size > most:
                count = int(rng.integers(1, most + 1))
                starts.append((int(rng.integers(1, size - count)), count))
            for number_job, (node, count) in enumerate(starts):
                copy = seq if number_job == 0 else clone_sequence(case, seq, smode)
                window = int(rng.choice([0, 0, 65, 200]))
                case.submit(tree_job(case, copy, size, record, node, group=group, tokens=count,
                                     kvheads=kvheads, kvfirst=kvfirst, smode=smode,
                                     window=window, smscale=float(rng.uniform(0.02, 0.2))
                                     / (64.0 if dtype == FP8 else 1.0)))
        return case
    return build


def scenario_tree_window(seed):
    """Windows above 64 over trees whose rows sit at different depths, so that each row's
    own bound cuts the prefix at a key of its own, inside pages and across page edges."""
    case = tree_case(seed)
    rng = case.rng

    # A spine of 16 nodes with branches, so that depth and node number differ
    size = 30
    bitmaps = chain_tree(16)
    for node in range(16, size):
        bitmaps.append(bitmaps[int(rng.integers(0, 16))] | (1 << node))
    bitmaps[21] = (1 << 25) - 1 - (1 << 3)  # 24 bits, no tree path
    bitmaps[22] = 0  # one bit below the bound
    record = add_record(case, high_bits(rng, bitmaps, size))
    seq = case.add_sequence(500 + size, 16, FP8, 128, heads=2)
    jobs = [dict(node=0, group=1, tokens=8, window=65),
            dict(node=8, group=1, tokens=8, window=100),
            dict(node=16, group=1, tokens=8, window=129),
            dict(node=20, group=2, tokens=4, window=77),
            dict(node=26, group=4, tokens=2, window=600),
            dict(node=21, group=8, tokens=1, window=80)]
    for number, options in enumerate(jobs):
        copy = seq if number == 0 else clone_sequence(case, seq)
        node = options.pop("node")
        case.submit(tree_job(case, copy, size, record, node, kvheads=2, **options))

    # INT8 with per-token scales, the cuts spread over a 64-token page
    size = 64
    bitmaps = random_tree(rng, size, 0.9)
    record = add_record(case, high_bits(rng, bitmaps, size))
    seq = case.add_sequence(256 + size, 64, INT8, 64, heads=1, smode=TOKEN)
    for number, (node, window) in enumerate(((40, 90), (56, 250), (0, 70))):
        copy = seq if number == 0 else clone_sequence(case, seq, TOKEN)
        case.submit(tree_job(case, copy, size, record, node, group=1, tokens=8, smode=TOKEN,
                             window=window))

    # Partition jobs whose partition edges fall between the rows' cuts
    size = 20
    bitmaps = chain_tree(12) + [(1 << 5) - 1 | 1 << node for node in range(12, size)]
    record = add_record(case, bitmaps)
    seq = case.add_sequence(300 + size, 16, BF16, 128, heads=1)
    part = case.submit(tree_job(case, seq, size, record, 4, opcode=PARTITION, group=1, tokens=8,
                                window=70, part_pages=1, part_count=21))
    case.submit(case.merge_job(part))
    copy = clone_sequence(case, seq, P["SMODE_NONE"])
    part = case.submit(tree_job(case, copy, size, record, 12, opcode=PARTITION, group=2,
                                tokens=4, window=66, part_pages=2, part_first=7,
                                part_count=4))
    case.submit(case.merge_job(part))

    case.run()
    staggered = 0
    for desc in case.descs:
        if desc.opcode != P["JOB_MERGE"]:
            firsts = {int(np.argmax(attended(desc.length, desc.tsize, desc.window, bits)))
                      for bits in row_bitmaps(desc, bitmaps_of(case, desc))}
            staggered += len(firsts) > 2
    if staggered < 8:
        raise AssertionError("too few tree jobs cut their rows at different keys")
    return case


def bitmaps_of(case, desc):
    addr = case.regs.mask_base + RECORD_BYTES * desc.tindex
    return [int(word) for word in case.mem.read(addr, RECORD_BYTES).view("<u8")]


def scenario_tree_split(seed):
    """Tree partition jobs with T above 1 and their merges at the same G and T, and a merge
    of records that another instance wrote with records of this one."""
    case = tree_case(seed)
    rng = case.rng

    size = 40
    record = add_record(case, high_bits(rng, random_tree(rng, size), size))
    seq = case.add_sequence(700 + size, 16, FP8, 128, heads=2)
    part = case.submit(tree_job(case, seq, size, record, 8, opcode=PARTITION, group=1, tokens=8,
                                kvheads=2, part_pages=8, part_count=6))
    case.submit(case.merge_job(part))
    copy = clone_sequence(case, seq)
    part = case.submit(tree_job(case, copy, size, record, size - 4, opcode=PARTITION, group=2,
                                tokens=4, kvheads=2, window=200, part_pages=8, part_count=6))
    case.submit(case.merge_job(part))

    # Tree keys alone in the last partition, from PART_FIRST 1
    size = 64
    record = add_record(case, high_bits(rng, random_tree(rng, size), size))
    seq = case.add_sequence(128 + size, 32, BF16, 256, heads=1)
    part = case.submit(tree_job(case, seq, size, record, 30, opcode=PARTITION, group=4, tokens=2,
                                part_pages=2, part_first=1, part_count=5))
    case.submit(case.merge_job(part))

    # Partitions 0 to 2 from another instance, placed as the model writes them
    size = 24
    record = add_record(case, high_bits(rng, random_tree(rng, size), size))
    seq = case.add_sequence(400 + size, 32, INT8, 64, heads=3, smode=TOKEN)
    options = dict(opcode=PARTITION, group=4, tokens=2, kvheads=2, kvfirst=1, smode=TOKEN,
                   part_pages=3)
    part = case.submit(tree_job(case, seq, size, record, 20, part_first=3, part_count=2,
                                **options))
    other = tree_job(case, clone_sequence(case, seq, TOKEN), size, record, 20, part_first=0,
                     part_count=3, **options)
    merge_other_instance(case, part, other, 3 * 2 * 8)
    return case


def scenario_tree_empty_row(seed):
    """Rows that attend no key: empty bitmaps with no prefix, and windows that leave whole
    partitions without a key."""
    case = tree_case(seed)
    rng = case.rng
    tail = ALL_BITS ^ 1

    # No prefix, nodes 3 and 5 empty (node 3 only with bits at or above N)
    size = 20
    bitmaps = random_tree(rng, size)
    bitmaps[3] = ALL_BITS ^ ((1 << size) - 1)
    bitmaps[5] = 0
    empty = add_record(case, bitmaps)
    seq = case.add_sequence(size, 16, FP8, 128, heads=2)
    case.submit(tree_job(case, seq, size, empty, 0, group=1, tokens=8, kvheads=2))
    copy = clone_sequence(case, seq)
    case.submit(tree_job(case, copy, size, empty, 5, group=8, tokens=1, kvheads=2, window=65))

    # A single draft token and no prefix, its bit clear
    record = add_record(case, [tail])
    seq = case.add_sequence(1, 16, INT8, 64, heads=1, smode=TOKEN)
    case.submit(tree_job(case, seq, 1, record, 0, group=2, tokens=1, smode=TOKEN))

    # Partitions below the window's bound, a partition of tree keys alone, an empty row
    size = 16
    bitmaps = random_tree(rng, size)
    bitmaps[2] = 0
    record = add_record(case, bitmaps)
    seq = case.add_sequence(640 + size, 16, FP8, 128, heads=1)
    part = case.submit(tree_job(case, seq, size, record, 0, opcode=PARTITION, group=2, tokens=4,
                                window=100, part_pages=2, part_count=21))
    case.submit(case.merge_job(part))
    copy = clone_sequence(case, seq)
    part = case.submit(tree_job(case, copy, size, record, 0, opcode=PARTITION, group=1,
                                tokens=8, window=100, part_pages=4, part_first=2,
                                part_count=3))
    case.submit(case.merge_job(part))

    # No prefix over three partitions, where the empty row stays empty after the merge
    size = 48
    bitmaps = random_tree(rng, size)
    bitmaps[9] = 0
    record = add_record(case, bitmaps)
    seq = case.add_sequence(size, 16, BF16, 64, heads=1)
    part = case.submit(tree_job(case, seq, size, record, 8, opcode=PARTITION, group=2, tokens=4,
                                part_pages=1, part_count=3))
    case.submit(case.merge_job(part))

    case.run()
    zeros = 0
    for desc in case.descs:
        if desc.opcode != PREFILL:
            continue
        out = output_rows(case, desc)
        for r, bits in enumerate(row_bitmaps(desc, bitmaps_of(case, desc))):
            if not attended(desc.length, desc.tsize, desc.window, bits).any():
                if out[:, r].any():
                    raise AssertionError("a row with no key does not write zeros")
                zeros += 1
    merged = output_rows(case, case.descs[-1])
    if zeros < 4 or merged[:, 2:4].any():
        raise AssertionError("the empty rows are not what the case is about")
    return case


def scenario_tree_nonfinite(seed):
    """Non-finite tree keys poison exactly the rows whose bitmaps name them."""
    case = tree_case(seed)
    rng = case.rng
    regs = case.regs
    checks = []

    def flag_key(seq, head, key, pool, code):
        eb = fp.element_bytes(seq.dtype)
        layout = Descriptor(dtype=seq.dtype, hd=HD_CODES[seq.head_dim],
                            ps=PS_CODES[seq.page_size])
        page = seq.pages[key // seq.page_size]
        addr = (model.page_slice_addr(layout, regs, pool, page, head)
                + (key % seq.page_size) * seq.head_dim * eb
                + int(rng.integers(0, seq.head_dim)) * eb)
        case.mem.write(addr, np.array([code], "<u2" if eb == 2 else "u1"))

    def named_by_some(bitmaps, first, count, group):
        """A tree token that some but not all rows of the job name."""
        rows = [bitmaps[first + r // group] for r in range(count * group)]
        for m in range(len(bitmaps)):
            hits = sum(bits >> m & 1 for bits in rows)
            if 0 < hits < len(rows):
                return m
        raise AssertionError("no tree token splits the rows")

    # K NaN in FP8, named by some rows of a G = 1 job
    size = 20
    bitmaps = random_tree(rng, size, 0.3)
    record = add_record(case, bitmaps)
    seq = case.add_sequence(100 + size, 16, FP8, 128, heads=1)
    m = named_by_some(bitmaps, 0, 8, 1)
    flag_key(seq, 0, 100 + m, regs.kpool_base, 0x7F)
    checks.append(case.submit(tree_job(case, seq, size, record, 0, group=1, tokens=8)))

    # Infinite V in BF16 at G = 2, second KV head only
    size = 30
    bitmaps = random_tree(rng, size, 0.3)
    record = add_record(case, high_bits(rng, bitmaps, size))
    seq = case.add_sequence(50 + size, 32, BF16, 128, heads=2)
    m = named_by_some(bitmaps, 10, 4, 2)
    flag_key(seq, 1, 50 + m, regs.vpool_base, 0xFF80)
    checks.append(case.submit(tree_job(case, seq, size, record, 10, group=2, tokens=4,
                                       kvheads=2)))

    # NaN per-token K scale of a tree key in INT8
    size = 64
    bitmaps = random_tree(rng, size, 0.5)
    record = add_record(case, bitmaps)
    seq = case.add_sequence(200 + size, 64, INT8, 64, heads=1, smode=TOKEN)
    m = named_by_some(bitmaps, 48, 8, 1)
    key = 200 + m
    page = seq.pages[key // 64]
    case.mem.write_u32(model.token_scale_addr(Descriptor(ps=P["PS_64"]), regs, regs.kscale_base,
                                              page, 0, key % 64), [0x7FC00000])
    checks.append(case.submit(tree_job(case, seq, size, record, 48, group=1, tokens=8,
                                       smode=TOKEN)))

    # A NaN key that no row of the job names leaves NONFINITE clear
    size = 16
    bitmaps = chain_tree(size)
    record = add_record(case, bitmaps)
    seq = case.add_sequence(40 + size, 16, FP8, 128, heads=1)
    flag_key(seq, 0, 40 + 15, regs.kpool_base, 0xFF)
    clean = case.submit(tree_job(case, seq, size, record, 0, group=4, tokens=2))
    checks.append(clean)

    # A NaN prefix key that the window gives to the shallow rows only
    size = 24
    bitmaps = chain_tree(size)
    record = add_record(case, bitmaps)
    seq = case.add_sequence(300 + size, 16, FP8, 128, heads=1)
    flag_key(seq, 0, 300 + 4 - 100, regs.vpool_base, 0x7F)
    checks.append(case.submit(tree_job(case, seq, size, record, 0, group=1, tokens=8,
                                       window=100)))

    # A poisoned tree key in a partition, merged
    size = 32
    bitmaps = random_tree(rng, size, 0.3)
    record = add_record(case, bitmaps)
    seq = case.add_sequence(224 + size, 32, FP8, 128, heads=1)
    m = named_by_some(bitmaps, 4, 4, 2)
    flag_key(seq, 0, 224 + m, regs.kpool_base, 0xFF)
    part = case.submit(tree_job(case, seq, size, record, 4, opcode=PARTITION, group=2, tokens=4,
                                part_pages=4, part_count=2))
    merge = case.submit(case.merge_job(part))

    case.run()
    for desc in checks:
        out = output_rows(case, desc)
        bits = row_bitmaps(desc, bitmaps_of(case, desc))
        poisoned = (out == NAN_BF16).all(axis=2)
        named = np.array([[bool(np.isin(np.flatnonzero(attended(desc.length, desc.tsize,
                                                                desc.window, b)),
                                        flagged_keys(case, desc, desc.kvfirst + k)).any())
                           for b in bits] for k in range(desc.kvheads)])
        if (poisoned != named).any():
            raise AssertionError("the poisoned rows are not those that attend the flagged key")
        if result_of(case, desc).nonfinite != named.any():
            raise AssertionError("NONFINITE does not match the poisoned rows")
        if desc is not clean and (named.all() or not named.any()):
            raise AssertionError("the flagged key does not split the rows")
    if result_of(case, clean).nonfinite:
        raise AssertionError("a key that no row names poisons the job")
    poisoned = (output_rows(case, merge) == NAN_BF16).all(axis=2)
    if not result_of(case, merge).nonfinite or poisoned.all() or not poisoned.any():
        raise AssertionError("the merge does not poison exactly the naming rows")
    return case


def flagged_keys(case, desc, head):
    """Keys of one KV head whose K, V or scales are non-finite."""
    regs = case.regs
    d = desc.head_dim
    eb = fp.element_bytes(desc.dtype)
    ps = desc.page_size
    keys = []
    table = case.mem.read_u32(desc.bt_addr, -(-desc.length // ps))
    for index, page in enumerate(table):
        for pool in (regs.kpool_base, regs.vpool_base):
            addr = model.page_slice_addr(desc, regs, pool, int(page), head)
            raw = case.mem.read(addr, ps * d * eb).view("<u2" if eb == 2 else "u1")
            bad = fp.element_nonfinite(raw, desc.dtype).reshape(ps, d).any(axis=1)
            keys += [index * ps + t for t in np.flatnonzero(bad)]
        if desc.smode == TOKEN:
            for scales in (regs.kscale_base, regs.vscale_base):
                addr = model.token_scale_addr(desc, regs, scales, int(page), head, 0)
                values = case.mem.read_u32(addr, ps).view("<f4")
                keys += [index * ps + t for t in np.flatnonzero(~np.isfinite(values))]
    return np.array(sorted(set(keys)), dtype=np.int64)


# THROUGHPUT


def perf_tree_of(group, dtype=FP8, head_dim=128):
    """A 4,096-token prefix and a 64-node tree, as tree jobs of floor(8 / G) nodes."""
    def build(seed):
        case = tree_case(seed, dring_log2=7, cring_log2=7)
        case.backpressure = 0  # no RVALID gaps, as in perf_case
        size = 64
        record = add_record(case, random_tree(case.rng, size))
        seq = case.add_sequence(4096 + size, 16, dtype, head_dim, heads=1)
        tokens = 8 // group
        for node in range(0, size, tokens):
            case.submit(tree_job(case, seq, size, record, node, group=group, tokens=tokens))
        return case
    return build


SCENARIOS = {
    "tree_chain": (scenario_tree_chain, 71),
    "tree_random_g1": (tree_random_of(1), 72),
    "tree_random_g2": (tree_random_of(2), 73),
    "tree_random_g8": (tree_random_of(8), 74),
    "tree_window": (scenario_tree_window, 75),
    "tree_split": (scenario_tree_split, 76),
    "tree_empty_row": (scenario_tree_empty_row, 77),
    "tree_nonfinite": (scenario_tree_nonfinite, 78),
    "perf_tree_g1": (perf_tree_of(1), 79),
    "perf_tree_g8": (perf_tree_of(8), 80),
    "perf_tree_bf16": (perf_tree_of(1, dtype=BF16), 85),
    "perf_tree_d256": (perf_tree_of(1, head_dim=256), 86),
}
