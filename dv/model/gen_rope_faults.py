import hh_model as model
from gen_case import BF16, FP8, INT8
from gen_rope import (DECODE, FULL, HALF, HALF_WIDTH, INTERLEAVED, MERGE, PARTITION, PREFILL,
                      QUARTER, RECORD_BYTES, TOKEN, RopeCase, mixed_freqs)
from gen_tree_faults import TOP_MASK_BASE, breadth_first_tree, expect_code, rejected_job
from hh_params import P

TOP_ROPE_BASE = (1 << 48) - 128 * RECORD_BYTES  # records 0 to 127 end below 2^48
TOP_RECORD = 127
WORD = 8


# PARSE CHECKS


def rope_rejections(case):
    """(check, descriptor) of every RoPE rejection, alone and behind an earlier check."""
    short = case.add_sequence(200, 16, FP8, 128, heads=2)
    index = case.add_tree(breadth_first_tree(case.rng, 16))
    decode = dict(opcode=DECODE, group=4, kvheads=2)
    prefill = dict(opcode=PREFILL, group=2, tokens=4, qpos=50)
    tree = dict(opcode=PREFILL, group=1, tokens=8, kvheads=2, qpos=184, tsize=16, tindex=index)
    partition = dict(opcode=PARTITION, group=4, kvheads=2, part_pages=4, part_count=4)
    merge = dict(opcode=MERGE, group=4, tokens=2, part_count=2)
    table = [
        # 23 ROPE_MODE 3, on every job type and before the other RoPE checks
        ("MAL_ROPE_MODE", dict(decode, rope_mode=3)),
        ("MAL_ROPE_MODE", dict(prefill, rope_mode=3, rope_dim=3, rope_index=255)),
        ("MAL_ROPE_MODE", dict(partition, rope_mode=3, rope_dim=1)),
        ("MAL_ROPE_MODE", dict(tree, rope_mode=3, rope_index=TOP_RECORD + 1)),
        ("MAL_ROPE_MODE", dict(merge, rope_mode=3, rope_dim=3)),

        # 24 ROPE_DIM 3 on a RoPE job, before its record's range
        ("MAL_ROPE_DIM", dict(decode, rope_mode=1, rope_dim=3)),
        ("MAL_ROPE_DIM", dict(tree, rope_mode=2, rope_dim=3, rope_index=255)),
        ("MAL_ROPE_DIM", dict(partition, rope_mode=2, rope_dim=3)),

        # 25 ROPE_JOB: a merge with RoPE, whatever its ROPE_DIM and ROPE_INDEX
        ("MAL_ROPE_JOB", dict(merge, rope_mode=1)),
        ("MAL_ROPE_JOB", dict(merge, rope_mode=2, rope_dim=3, rope_index=255)),

        # 26 ROPE_RANGE: records from 128 end past 2^48
        ("MAL_ROPE_RANGE", dict(decode, rope_mode=1, rope_index=TOP_RECORD + 1)),
        ("MAL_ROPE_RANGE", dict(prefill, rope_mode=2, rope_dim=2, rope_index=255)),
        ("MAL_ROPE_RANGE", dict(tree, rope_mode=1, rope_dim=1, rope_index=200)),
        ("MAL_ROPE_RANGE", dict(partition, rope_mode=2, rope_index=TOP_RECORD + 1)),

        # earlier checks hide every RoPE check
        ("MAL_OPCODE", dict(decode, opcode=5, rope_mode=3)),
        ("MAL_DTYPE", dict(decode, dtype=3, bfmt=3, rope_mode=1, rope_dim=3)),
        ("MAL_TOKENS", dict(merge, tokens=3, rope_mode=1)),
        ("MAL_POSITION", dict(decode, qpos=1, rope_mode=1, rope_index=255)),
        ("MAL_ADDR_RANGE", dict(decode, bt_addr=1 << 48, rope_mode=2, rope_dim=3)),
        ("MAL_SLICE_STRIDE", dict(decode, kvfirst=7, rope_mode=3)),
        ("MAL_RESERVED", dict(decode, rsvd1=1, rope_mode=3)),
        ("MAL_RESERVED", dict(prefill, rsvd1=8, rope_mode=1, rope_index=TOP_RECORD + 1)),
        ("MAL_RESERVED", dict(tree, rsvd7b=1, rope_mode=1, rope_dim=3)),
        ("MAL_TREE_WINDOW", dict(tree, window=10, rope_mode=3)),
        ("MAL_TREE_RANGE", dict(tree, tindex=128, rope_mode=1, rope_index=TOP_RECORD + 1)),
        ("MAL_TREE_JOB", dict(merge, tsize=4, rope_mode=3)),
    ]
    return [rejected_job(case, name, short, fields) for name, fields in table]


def quiet_rope_jobs(case, quiet):
    """Accepted jobs that read nothing: length-0 jobs with ROPE_DIM and ROPE_INDEX ignored
    or in range, whose passes have no key and so read no frequency word."""
    jobs = []
    for fields in (dict(rope_mode=0, rope_dim=3, rope_index=255),
                   dict(rope_mode=1, rope_dim=0, rope_index=TOP_RECORD),
                   dict(rope_mode=2, rope_dim=2, rope_index=0)):
        desc = case.job(quiet, group=8, length=0)
        for key, value in fields.items():
            setattr(desc, key, value)
        jobs.append(desc)
    desc = case.job(quiet, opcode=PARTITION, group=2, length=0, part_pages=1, part_count=2)
    desc.rope_mode = 2
    desc.rope_index = TOP_RECORD
    jobs.append(desc)
    return jobs


def scenario_rope_malformed(seed):
    """Every RoPE parse check, alone and behind an earlier check, each rejected job followed
    by a length-0 job, some of them RoPE jobs. Nothing but descriptors may be read."""
    case = RopeCase(seed, rope_base=TOP_ROPE_BASE, mask_base=TOP_MASK_BASE,
                    page_stride=16 * 1024, dring_log2=7, cring_log2=7)
    quiet = case.add_sequence(16, 16, BF16, 128, heads=1)
    rejected = rope_rejections(case)
    quiet_jobs = quiet_rope_jobs(case, quiet)
    for number, desc in enumerate(rejected):
        case.submit(desc)
        if number < len(quiet_jobs):
            case.submit(quiet_jobs[number])
        else:
            case.quiet_job(quiet)
    case.run()
    expect_code(case, P["ERR_DESC_MALFORMED"], range(0, len(case.descs), 2))
    expect_code(case, 0, range(1, len(case.descs), 2))
    return case


def scenario_rope_parse_edges(seed):
    """RoPE jobs just inside every bound, with the last record below 2^48 read whole, and
    jobs whose ignored RoPE fields hold codes that a RoPE job could not take."""
    case = RopeCase(seed, rope_base=TOP_ROPE_BASE, mask_base=TOP_MASK_BASE)
    rng = case.rng
    last = case.add_freqs(mixed_freqs(rng, 128), index=TOP_RECORD)
    first = case.add_freqs(mixed_freqs(rng, 8), index=0)

    # the last record whole (d = 256, R = d), and its first two beats (d = 64, R = d / 4)
    seq = case.add_sequence(300, 32, BF16, 256, heads=1)
    case.submit(case.rope_job(seq, HALF, FULL, last, group=4))
    small = case.add_sequence(37, 16, INT8, 64, heads=2, smode=TOKEN)
    case.submit(case.rope_job(small, INTERLEAVED, QUARTER, last, opcode=PREFILL, group=2,
                              tokens=4, qpos=20, kvheads=2, smode=TOKEN))

    # a tree job on the last tree record and the last frequency record
    tree = case.add_tree(breadth_first_tree(rng, 37), index=127)
    case.submit(case.rope_job(small, HALF, HALF_WIDTH, last, opcode=PREFILL, tsize=37, qpos=29,
                              tindex=tree, group=8, tokens=1, smode=TOKEN))

    # ROPE_DIM and ROPE_INDEX ignored without RoPE, and on a merge with ROPE_MODE 0
    case.submit(case.rope_job(small, 0, 3, 255, group=4, smode=TOKEN))
    part = case.submit(case.rope_job(small, 0, 3, 200, opcode=PARTITION, group=2, smode=TOKEN,
                                     part_pages=1, part_count=3))
    merge = case.submit(case.merge_job(part))
    merge.rope_dim = 3
    merge.rope_index = 255
    part = case.submit(case.rope_job(small, INTERLEAVED, FULL, first, opcode=PARTITION,
                                     group=1, smode=TOKEN, part_pages=2, part_count=2))
    merge = case.submit(case.merge_job(part))
    merge.rope_dim = 2
    merge.rope_index = TOP_RECORD + 1
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


# READ FAULTS


def record_addr(case, desc, word=0):
    return case.regs.rope_base + RECORD_BYTES * desc.rope_index + WORD * word


def scenario_rope_read_errors(seed):
    """Frequency reads answered SLVERR and DECERR on the first and the last beat of the
    burst, of one pass among several and of two jobs sharing a record, each faulted job
    followed by a clean RoPE job. Faults that no pass reads must not end a job: words past
    R / 2, the record of a job without RoPE, the record of a job whose passes have no key,
    and bitmap words past TREE_SIZE. A RoPE tree pass reads every node's word, so a fault
    on a word of a node that no row holds ends it with MASK_READ. With a query or bitmap
    fault and a frequency fault in one pass, either code may come first."""
    case = RopeCase(seed)
    rng = case.rng
    faulted = {}

    def good():
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.rope_job(seq, HALF, HALF_WIDTH, group=4))

    def submit(desc, code, first, last, response="SLVERR"):
        case.submit(desc)
        case.fault(first, last, response)
        faulted[len(case.descs) - 1] = code
        good()

    good()
    seq = case.add_sequence(100, 16, FP8, 128, heads=3)

    # word 0 of a 16-beat burst (R = d = 128), then its last word
    desc = case.rope_job(seq, INTERLEAVED, FULL, group=8, kvheads=3)
    submit(desc, P["ERR_ROPE_READ"], record_addr(case, desc), record_addr(case, desc) + 7)
    desc = case.rope_job(seq, HALF, FULL, group=4, kvheads=2)
    addr = record_addr(case, desc, 63)
    submit(desc, P["ERR_ROPE_READ"], addr, addr + 7, "DECERR")

    # the last beat of two (d = 64, R = d / 4), on a prefill with per-token scales
    small = case.add_sequence(70, 32, INT8, 64, heads=1, smode=TOKEN)
    desc = case.rope_job(small, INTERLEAVED, QUARTER, opcode=PREFILL, group=1, tokens=8,
                         qpos=40, smode=TOKEN)
    addr = record_addr(case, desc, 4)
    submit(desc, P["ERR_ROPE_READ"], addr, addr + 31, "DECERR")

    # the 32nd beat of the whole record (d = 256, R = d) of a partition job
    wide = case.add_sequence(200, 16, BF16, 256, heads=1)
    desc = case.rope_job(wide, HALF, FULL, opcode=PARTITION, group=2, part_pages=4,
                         part_count=4)
    addr = record_addr(case, desc, 127)
    submit(desc, P["ERR_ROPE_READ"], addr, addr + 7)

    # two jobs that share a faulted record
    desc = case.rope_job(seq, HALF, HALF_WIDTH, group=2)
    addr = record_addr(case, desc, 10)
    submit(desc, P["ERR_ROPE_READ"], addr, addr + 7)
    shared = case.job(small, opcode=PREFILL, group=2, tokens=4, qpos=5, smode=TOKEN)
    shared.rope_mode, shared.rope_dim, shared.rope_index = HALF, FULL, desc.rope_index
    case.submit(shared)
    faulted[len(case.descs) - 1] = P["ERR_ROPE_READ"]
    good()

    # a query beat and the frequency burst of one pass, either of which may be seen first
    races = {}
    desc = case.rope_job(seq, INTERLEAVED, QUARTER, group=4)
    races[len(case.descs)] = (P["ERR_Q_READ"], P["ERR_ROPE_READ"])
    submit(desc, P["ERR_Q_READ"], desc.q_addr + 256, desc.q_addr + 287)
    case.fault(record_addr(case, desc, 2), record_addr(case, desc, 2) + 7, "DECERR")

    # the words just past R / 2 (R = d / 2 at d = 128: words 32 to 127)
    desc = case.submit(case.rope_job(seq, INTERLEAVED, HALF_WIDTH, group=8))
    case.fault(record_addr(case, desc, 32), record_addr(case, desc, 127) + 7, "DECERR")
    good()

    # a job without RoPE that names a faulted record
    plain = case.submit(case.job(seq, group=8))
    plain.rope_dim, plain.rope_index = 3, desc.rope_index
    good()

    # partitions below the window's cut have no key and read no frequency word
    long = case.add_sequence(1000, 16, FP8, 128, heads=1)
    empty = case.submit(case.rope_job(long, HALF, QUARTER, opcode=PARTITION, group=1,
                                      window=100, part_pages=4, part_count=3))
    case.fault(record_addr(case, empty), record_addr(case, empty) + RECORD_BYTES - 1)
    good()

    # a RoPE tree job: a faulted word of a node past its rows, then words past TREE_SIZE
    tree_seq = case.add_sequence(90, 16, FP8, 128, heads=1)
    bitmaps = breadth_first_tree(rng, 10)
    desc = case.tree_job(tree_seq, 10, 80, bitmaps=bitmaps, group=2, tokens=2)
    desc.rope_mode, desc.rope_dim = INTERLEAVED, FULL
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 64))
    node = case.regs.mask_base + 512 * desc.tindex + WORD * 7
    submit(desc, P["ERR_MASK_READ"], node, node + 7)
    desc = case.tree_job(tree_seq, 10, 82, bitmaps=bitmaps, group=4, tokens=2)
    desc.rope_mode, desc.rope_dim = HALF, QUARTER
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 16))
    node = case.regs.mask_base + 512 * desc.tindex + WORD * 9
    races[len(case.descs)] = (P["ERR_MASK_READ"], P["ERR_ROPE_READ"])
    submit(desc, P["ERR_MASK_READ"], node, node + 7)
    case.fault(record_addr(case, desc, 7), record_addr(case, desc, 7) + 7)
    desc = case.tree_job(tree_seq, 10, 84, bitmaps=bitmaps, group=1, tokens=6)
    desc.rope_mode, desc.rope_dim = HALF, HALF_WIDTH
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 32))
    case.submit(desc)
    words = case.regs.mask_base + 512 * desc.tindex
    case.fault(words + WORD * 12, words + 511, "DECERR")
    good()

    case.run()
    for position, code in faulted.items():
        expect_code(case, code, [position])
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    for position, codes in races.items():
        if set(case.results[position].codes) != set(codes):
            raise AssertionError(f"job {position} may end with {case.results[position].codes}")
    return case


def scenario_rope_tree_read_errors(seed):
    """Frequency reads of RoPE tree passes answered SLVERR and DECERR with the bitmap read
    clean, so that the job ends with ROPE_READ: the first and the last beat of the burst, a
    tree partition job and a tree at d = 256 whose half pairs span both chunks. Each is
    followed by a clean RoPE tree job on the same tree, and a prefill of several passes
    faults on a middle beat."""
    case = RopeCase(seed)
    rng = case.rng
    faulted = {}
    bitmaps = breadth_first_tree(rng, 24)
    tree_seq = case.add_sequence(150, 16, FP8, 128, heads=2)

    def good(group=2, tokens=4):
        desc = case.tree_job(tree_seq, 24, 150 - 24 + 8, bitmaps=bitmaps, group=group,
                             tokens=tokens, kvheads=2)
        desc.rope_mode, desc.rope_dim = INTERLEAVED, HALF_WIDTH
        desc.rope_index = case.add_freqs(mixed_freqs(rng, 32))
        case.submit(desc)

    def submit(desc, first, last, response):
        case.submit(desc)
        case.fault(first, last, response)
        faulted[len(case.descs) - 1] = P["ERR_ROPE_READ"]
        good()

    good()

    # word 0, then the last beat of a 16-beat burst, at G = 2 and 1
    desc = case.tree_job(tree_seq, 24, 126, bitmaps=bitmaps, group=2, tokens=4, kvheads=2)
    desc.rope_mode, desc.rope_dim = INTERLEAVED, FULL
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 64))
    submit(desc, record_addr(case, desc), record_addr(case, desc) + 7, "SLVERR")
    desc = case.tree_job(tree_seq, 24, 142, bitmaps=bitmaps, group=1, tokens=8)
    desc.rope_mode, desc.rope_dim = HALF, FULL
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 64))
    addr = record_addr(case, desc, 60)
    submit(desc, addr, addr + 31, "DECERR")

    # a tree partition job, R = d / 4
    size = 40
    long = case.add_sequence(600 + size, 16, INT8, 64, heads=1, smode=TOKEN)
    desc = case.tree_job(long, size, 600 + size - 1, group=8, tokens=1, smode=TOKEN,
                         opcode=PARTITION, part_pages=8, part_count=6)
    desc.rope_mode, desc.rope_dim = HALF, QUARTER
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 8))
    addr = record_addr(case, desc, 4)
    submit(desc, addr, addr + 7, "SLVERR")

    # d = 256, half pairs across both chunks, the 32nd beat
    wide = case.add_sequence(90 + 17, 32, BF16, 256, heads=1)
    desc = case.tree_job(wide, 17, 90 + 9, group=1, tokens=8)
    desc.rope_mode, desc.rope_dim = HALF, FULL
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 128))
    addr = record_addr(case, desc, 124)
    submit(desc, addr, addr + 31, "DECERR")

    # a prefill whose three KV heads are three passes, faulted on a middle beat
    seq = case.add_sequence(300, 64, FP8, 128, heads=3)
    desc = case.rope_job(seq, INTERLEAVED, FULL, opcode=PREFILL, group=1, tokens=8, qpos=200,
                         kvheads=3, window=77)
    addr = record_addr(case, desc, 28)
    submit(desc, addr, addr + 7, "SLVERR")

    case.run()
    for position, code in faulted.items():
        expect_code(case, code, [position])
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    return case


def passes_with_keys(desc):
    return sum(not job_pass.empty for job_pass in model.job_passes(desc))


def scenario_rope_late_errors(seed):
    """Frequency reads that fail only on a later pass of a job of several passes, SLVERR
    and DECERR. The Nth burst that touches the faulted word gets the error and the passes
    before it read the record cleanly. Every record is read by its own job alone, so that
    the count is that job's, and each faulted job is followed by a short clean RoPE job."""
    case = RopeCase(seed)
    faulted = []

    def good():
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.rope_job(seq, HALF, HALF_WIDTH, group=4))

    def submit(desc, nth, response, word=0):
        if not 2 <= nth <= passes_with_keys(desc):
            raise AssertionError(f"burst {nth} of {passes_with_keys(desc)} passes")
        case.submit(desc)
        addr = record_addr(case, desc, word)
        case.fault(addr, addr + WORD - 1, response, nth=nth)
        faulted.append(len(case.descs) - 1)
        good()

    good()

    # decode over four KV heads, word 0 of the third pass
    seq = case.add_sequence(300, 16, FP8, 128, heads=4)
    submit(case.rope_job(seq, INTERLEAVED, FULL, group=8, kvheads=4), 3, "SLVERR")

    # prefill over three KV heads with per-token scales, the last word of the last pass
    small = case.add_sequence(200, 32, INT8, 64, heads=3, smode=TOKEN)
    desc = case.rope_job(small, HALF, HALF_WIDTH, opcode=PREFILL, group=2, tokens=4,
                         qpos=150, kvheads=3, smode=TOKEN)
    submit(desc, 3, "DECERR", word=15)

    # partition job of four partitions over two KV heads, the 32nd beat of the second pass
    wide = case.add_sequence(256, 16, BF16, 256, heads=2)
    desc = case.rope_job(wide, HALF, FULL, opcode=PARTITION, group=2, kvheads=2,
                         part_pages=4, part_count=4)
    submit(desc, 2, "DECERR", word=127)

    # decode over two KV heads, a middle word of the second pass
    submit(case.rope_job(seq, INTERLEAVED, HALF_WIDTH, group=4, kvheads=2), 2, "SLVERR",
           word=20)

    case.run()
    expect_code(case, P["ERR_ROPE_READ"], faulted)
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    return case


# RESET


def scenario_rope_reset(seed):
    """Reset of the engine while the first RoPE job's frequency reads are outstanding, then
    the same jobs again. The test list holds every read of record 0 for 3,000 cycles, so
    that their answers come after the reset at 5,500 cycles, whatever latencies the seed
    draws."""
    case = RopeCase(seed)
    rng = case.rng
    case.reset_wait = 5500
    record = case.add_freqs(mixed_freqs(rng, 64), index=0)
    seq = case.add_sequence(1200, 16, FP8, 128, heads=2)
    case.submit(case.rope_job(seq, INTERLEAVED, FULL, record, group=8, kvheads=2))
    part = case.submit(case.rope_job(seq, HALF, FULL, record, opcode=PARTITION, group=2,
                                     kvheads=2, part_pages=25, part_count=3))
    case.submit(case.merge_job(part))
    seq = case.add_sequence(900, 32, INT8, 128, heads=1, smode=TOKEN)
    case.submit(case.tree_job(seq, 33, 867, group=8, tokens=1, window=200, smode=TOKEN))
    desc = case.descs[-1]
    desc.rope_mode, desc.rope_dim = HALF, QUARTER
    desc.rope_index = case.add_freqs(mixed_freqs(rng, 16))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


SCENARIOS = {
    "rope_malformed": (scenario_rope_malformed, 99),
    "rope_parse_edges": (scenario_rope_parse_edges, 148),
    "rope_read_errors": (scenario_rope_read_errors, 149),
    "rope_tree_read_errors": (scenario_rope_tree_read_errors, 159),
    "rope_late_errors": (scenario_rope_late_errors, 162),
    "rope_reset": (scenario_rope_reset, 151),
}
