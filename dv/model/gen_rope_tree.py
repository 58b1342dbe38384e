import gen_tree
from gen_case import BF16, FP8, INT8
from gen_rope import (FULL, HALF, HALF_WIDTH, HEAD, INTERLEAVED, NONE, PARTITION, PREFILL,
                      QUARTER, ROPE_BASE, STYLES, TOKEN, WIDTHS, RopeCase, mixed_freqs,
                      rotated_width, set_rope, write_freqs)
from gen_tree import add_record, chain_pair, chain_tree, high_bits, same_writes, tree_job
from hh_params import P

TREE_MAX = P["TREE_MAX"]


def rope_case(seed, **options):
    return RopeCase(seed, mask_base=gen_tree.MASK_BASE, **options)


def depth_positions(desc, bitmaps):
    """Position of every tree key of a tree job: PREFIX + c_m - 1."""
    keep = (1 << desc.tsize) - 1
    prefix = desc.length - desc.tsize
    return [prefix + max(1, bin(bitmaps[m] & keep).count("1")) - 1 for m in range(desc.tsize)]


# CHAIN TREES


def scenario_rope_tree_chain(seed):
    """Chain trees with RoPE against the prefill with RoPE, or for the last node the plain
    partition job and merge, over copies of the same data with the same queries and the same
    frequency record. A chain node's depth is its own index, so every output must match bit
    for bit."""
    case = rope_case(seed)
    rng = case.rng
    pairs = []
    used = {}  # id to sequence, so that no id is reused while the scenario runs

    def pair(seq, size, record, node, rope, smode=None, **options):
        tree, ref = chain_pair(case, used, seq, size, record, node, smode,
                               finish=lambda desc: set_rope(desc, *rope), **options)
        pairs.append((tree, ref))
        return tree, ref

    def freqs(style, width, d):
        return (style, width, case.add_freqs(mixed_freqs(rng, rotated_width(d, width) // 2)))

    # FP8 at G = 1, T = 8 over the whole chain, two KV heads
    size = 24
    record = add_record(case, high_bits(rng, chain_tree(size), size))
    seq = case.add_sequence(200 + size, 16, FP8, 128, heads=2)
    rope = freqs(INTERLEAVED, FULL, 128)
    for node in (0, 8, 16):
        pair(seq, size, record, node, rope, group=1, tokens=8, kvheads=2)

    # INT8 with per-token scales at G = 2, T = 4, and a window above 64. The first node is a
    # multiple of the substream count, so that both passes keep their keys on the same
    # substreams.
    size = 64
    record = add_record(case, high_bits(rng, chain_tree(size), size))
    seq = case.add_sequence(150 + size, 32, INT8, 64, heads=2, smode=TOKEN)
    pair(seq, size, record, 60, freqs(HALF, HALF_WIDTH, 64), smode=TOKEN, group=2, tokens=4,
         kvfirst=1, window=100)
    pair(seq, size, record, 4, freqs(HALF, QUARTER, 64), smode=TOKEN, group=2, tokens=4,
         window=65)

    # BF16 at d = 256 with no prefix, half pairs across both chunks, G = 8 and 4
    size = 40
    record = add_record(case, chain_tree(size))
    seq = case.add_sequence(size, 64, BF16, 256, heads=1)
    rope = freqs(HALF, FULL, 256)
    pair(seq, size, record, size - 1, rope, group=8, tokens=1)
    pair(seq, size, record, 17, rope, group=4, tokens=2)

    # The last node as a partition job, whose records and merge match the plain ones
    size = 33
    record = add_record(case, high_bits(rng, chain_tree(size), size))
    seq = case.add_sequence(500 + size, 16, FP8, 128, heads=1)
    merges = []
    for window, rope in ((0, freqs(INTERLEAVED, QUARTER, 128)),
                         (300, freqs(HALF, HALF_WIDTH, 128))):
        tree, ref = pair(seq, size, record, size - 1, rope, opcode=PARTITION, group=4,
                         tokens=1, window=window, part_pages=8, part_count=5)
        merges.append((case.submit(case.merge_job(tree)), case.submit(case.merge_job(ref))))

    case.run()
    for tree, ref in pairs + merges:
        same_writes(case, tree, ref)
    return case


# RANDOM TREES


def rope_tree_random_of(group):
    """The random trees of the tree tests (1, 17 and 64 nodes over every cache type and scale
    mode, head dimension and page size) with every job rotating its keys, each with a pair
    style, a rotated width and a record of its own. Tree keys then sit at their depth, which
    differs from their index in some attended key of the case."""
    build_tree = gen_tree.tree_random_of(group)

    def build(seed):
        case = build_tree(seed)
        rng = case.rng
        case.regs.rope_base = ROPE_BASE
        shift = int(rng.integers(0, 3))
        moved = 0
        for n, desc in enumerate(case.descs):
            width = WIDTHS[(n // 2 + shift) % 3]
            write_freqs(case, n, mixed_freqs(rng, rotated_width(desc, width) // 2))
            set_rope(desc, STYLES[n % 2], width, n)
            bitmaps = gen_tree.bitmaps_of(case, desc)
            prefix = desc.length - desc.tsize
            moved += sum(p != prefix + m for m, p in enumerate(depth_positions(desc, bitmaps)))
        if moved < 10:
            raise AssertionError("too few tree keys sit away from their index")
        return case
    return build


# RP-1: ROPE AND PLAIN PASSES BACK TO BACK


def scenario_rope_alternate(seed):
    """RoPE and plain jobs in turn at full rate (short latency, no backpressure): decode,
    prefill, tree and partition jobs, a rejected RoPE descriptor and a merge between them, so
    that a RoPE pass's END is followed at once by a plain pass's START and the other way
    round. Rejected descriptors have ROPE_MODE 3, a RoPE job's ROPE_DIM 3 or a merge with
    RoPE."""
    case = rope_case(seed, dring_log2=7, cring_log2=5)
    rng = case.rng
    case.lat = (20, 80, 20, 80)
    case.backpressure = 0
    rejects = [dict(rope_mode=3), dict(rope_mode=1, rope_dim=3), dict(rope_mode=3, rope_dim=3)]
    for number, (dtype, smode, d) in enumerate(((FP8, HEAD, 128), (INT8, TOKEN, 64),
                                                (BF16, NONE, 256), (FP8, TOKEN, 128))):
        size = 16
        seq = case.add_sequence(int(rng.integers(200, 400)), 16 << (number % 3), dtype, d,
                                heads=2, smode=smode)
        tree = add_record(case, gen_tree.random_tree(rng, size))
        style = STYLES[number % 2]
        width = WIDTHS[number % 3]
        record = case.add_freqs(mixed_freqs(rng, rotated_width(d, width) // 2))
        rope = (style, width, record)
        common = dict(smode=smode, kvheads=2)
        prefill = dict(opcode=PREFILL, group=1, tokens=8, qpos=seq.length - 8 - number)
        partition = dict(opcode=PARTITION, group=8, part_pages=4,
                         part_count=-(-seq.length // (4 * seq.page_size)))
        jobs = [(dict(group=8), True), (dict(group=8), False),
                (prefill, True), (dict(group=4, **rejects[number % 3]), None),
                (prefill, False),
                (dict(tree=0, group=2, tokens=4), True), (dict(tree=8, group=2, tokens=4), False),
                (dict(tree=4, group=1, tokens=8), True),
                (partition, True), (dict(group=2), False)]
        for options, rotates in jobs:
            options = dict(options, **common)
            node = options.pop("tree", None)
            if node is None:
                desc = case.job(seq, **options)
            else:
                desc = tree_job(case, seq, size, tree, node, **options)
            if rotates:
                set_rope(desc, *rope)
            case.submit(desc)
            if options.get("opcode") == PARTITION:
                merge = case.submit(case.merge_job(desc))
                if number % 2:
                    merge.rope_mode = 1 + number % 2
                    merge.rope_dim = 3
    case.run()
    codes = [result.code for result in case.results]
    if codes.count(P["ERR_DESC_MALFORMED"]) != 6 or codes.count(0) != len(codes) - 6:
        raise AssertionError(f"unexpected codes {codes}")
    return case


SCENARIOS = {
    "rope_tree_chain": (scenario_rope_tree_chain, 94),
    "rope_tree_random_g1": (rope_tree_random_of(1), 95),
    "rope_tree_random_g2": (rope_tree_random_of(2), 96),
    "rope_tree_random_g8": (rope_tree_random_of(8), 97),
    "rope_alternate": (scenario_rope_alternate, 98),
}
