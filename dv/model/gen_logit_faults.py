from gen_case import BF16, FP8, INT8
from gen_fp4 import NV
from gen_logit import (ALIBI, BOTH, DECODE, MERGE, PARTITION, PREFILL, RECORD_BYTES, SOFTCAP,
                       TOKEN, LogitCase, set_logit)
from gen_rope import FULL, HALF, mixed_freqs
from gen_rope_faults import TOP_RECORD as TOP_ROPE_RECORD, TOP_ROPE_BASE, passes_with_keys
from gen_tree_faults import TOP_MASK_BASE, breadth_first_tree, expect_code, rejected_job
from hh_params import P

TOP_LOGIT_BASE = (1 << 48) - 128 * RECORD_BYTES  # records 0 to 127 end below 2^48
TOP_RECORD = 127
BEAT = 32


def record_beat(case, desc, beat):
    """First and last byte of one beat of the job's logit record."""
    first = case.regs.logit_base + RECORD_BYTES * desc.logit_index + BEAT * beat
    return first, first + BEAT - 1


def slope_beat(case, desc, q):
    """First and last byte of the beat that holds the slope of query head q."""
    return record_beat(case, desc, 1 + q // 8)


# PARSE CHECKS


def logit_rejections(case):
    """(check, descriptor) of every logit rejection, alone and behind an earlier check."""
    short = case.add_sequence(200, 16, FP8, 128, heads=2)
    index = case.add_tree(breadth_first_tree(case.rng, 16))
    decode = dict(opcode=DECODE, group=4, kvheads=2)
    prefill = dict(opcode=PREFILL, group=2, tokens=4, qpos=50)
    tree = dict(opcode=PREFILL, group=1, tokens=8, kvheads=2, qpos=184, tsize=16, tindex=index)
    partition = dict(opcode=PARTITION, group=4, kvheads=2, part_pages=4, part_count=4)
    merge = dict(opcode=MERGE, group=4, tokens=2, part_count=2)
    past = TOP_RECORD + 1
    table = [
        # 27 LOGIT_JOB: a merge with SOFTCAP or ALIBI, whatever its LOGIT_INDEX
        ("MAL_LOGIT_JOB", dict(merge, softcap=1)),
        ("MAL_LOGIT_JOB", dict(merge, alibi=1, logit_index=255)),
        ("MAL_LOGIT_JOB", dict(merge, softcap=1, alibi=1, logit_index=past)),

        # 28 LOGIT_RANGE: records from 128 end past 2^48, on every kind of logit job
        ("MAL_LOGIT_RANGE", dict(decode, softcap=1, logit_index=past)),
        ("MAL_LOGIT_RANGE", dict(prefill, alibi=1, logit_index=255)),
        ("MAL_LOGIT_RANGE", dict(tree, softcap=1, alibi=1, logit_index=200)),
        ("MAL_LOGIT_RANGE", dict(partition, alibi=1, logit_index=past)),
        ("MAL_LOGIT_RANGE", dict(decode, softcap=1, logit_index=past, rope_mode=1,
                                 rope_index=TOP_ROPE_RECORD)),

        # earlier checks hide both logit checks
        ("MAL_OPCODE", dict(decode, opcode=5, softcap=1, logit_index=255)),
        ("MAL_DTYPE", dict(decode, dtype=3, bfmt=3, alibi=1, logit_index=past)),
        ("MAL_TOKENS", dict(merge, tokens=3, alibi=1)),
        ("MAL_POSITION", dict(decode, qpos=1, softcap=1, logit_index=past)),
        ("MAL_ADDR_RANGE", dict(decode, bt_addr=1 << 48, alibi=1, logit_index=255)),
        ("MAL_SLICE_STRIDE", dict(decode, kvfirst=7, softcap=1, logit_index=past)),
        ("MAL_RESERVED", dict(decode, rsvd7b=1, softcap=1, logit_index=past)),
        ("MAL_RESERVED", dict(merge, rsvd1=2, alibi=1)),
        ("MAL_TREE_JOB", dict(merge, tsize=4, softcap=1)),
        ("MAL_TREE_RANGE", dict(tree, tindex=128, alibi=1, logit_index=past)),
        ("MAL_ROPE_MODE", dict(decode, rope_mode=3, softcap=1, logit_index=200)),
        ("MAL_ROPE_JOB", dict(merge, rope_mode=1, alibi=1)),
        ("MAL_ROPE_RANGE", dict(partition, rope_mode=2, rope_index=TOP_ROPE_RECORD + 1,
                                softcap=1, logit_index=past)),
    ]
    return [rejected_job(case, name, short, fields) for name, fields in table]


def quiet_logit_jobs(case, quiet):
    """Accepted jobs that read nothing: length-0 jobs with LOGIT_INDEX ignored or in range,
    whose passes have no key and so read no record beat."""
    jobs = []
    for fields in (dict(softcap=0, alibi=0, logit_index=255),
                   dict(softcap=1, alibi=0, logit_index=TOP_RECORD),
                   dict(softcap=0, alibi=1, logit_index=0),
                   dict(softcap=1, alibi=1, logit_index=TOP_RECORD)):
        desc = case.job(quiet, group=8, length=0)
        for key, value in fields.items():
            setattr(desc, key, value)
        jobs.append(desc)
    desc = case.job(quiet, opcode=PARTITION, group=2, length=0, part_pages=1, part_count=2)
    set_logit(desc, BOTH, TOP_RECORD)
    jobs.append(desc)
    return jobs


def top_case(seed, **options):
    """Case whose tree-mask, frequency and logit tables end at 2^48 after record 127."""
    return LogitCase(seed, logit_base=TOP_LOGIT_BASE, rope_base=TOP_ROPE_BASE,
                     mask_base=TOP_MASK_BASE, **options)


def scenario_logit_malformed(seed):
    """Checks 27 and 28 alone and behind every earlier kind of check, each rejected job
    followed by a length-0 job, some of them logit jobs. Nothing but descriptors may be
    read."""
    case = top_case(seed, page_stride=16 * 1024, dring_log2=7, cring_log2=7)
    quiet = case.add_sequence(16, 16, BF16, 128, heads=1)
    rejected = logit_rejections(case)
    quiet_jobs = quiet_logit_jobs(case, quiet)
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


def scenario_logit_parse_edges(seed):
    """Logit jobs on the last record below 2^48, the last KV heads at G = 8 reading its last
    slope beat (beat 64, query heads 504 to 511), and jobs whose LOGIT_INDEX is ignored:
    decode, prefill and partition jobs without logit bits and merges, all naming records
    past the table's end."""
    case = top_case(seed)
    last = case.add_logit(heads=512, index=TOP_RECORD)
    first = case.add_logit(heads=64, index=0)

    wide = case.add_sequence(20, 16, FP8, 64, heads=64)
    case.submit(case.logit_job(wide, BOTH, last, group=8, kvfirst=56, kvheads=8))
    case.submit(case.logit_job(wide, ALIBI, last, opcode=PREFILL, group=4, tokens=2, qpos=18,
                               kvfirst=63, kvheads=1))
    case.submit(case.logit_job(wide, SOFTCAP, last, opcode=PARTITION, group=1, kvfirst=63,
                               part_pages=1, part_count=2))

    # a tree job on the last tree record and the last logit record
    small = case.add_sequence(37, 16, INT8, 64, heads=2, smode=TOKEN)
    tree = case.add_tree(breadth_first_tree(case.rng, 37), index=127)
    case.submit(case.logit_job(small, ALIBI, last, opcode=PREFILL, tsize=37, qpos=29,
                               tindex=tree, group=8, tokens=1, kvfirst=1, smode=TOKEN))

    # LOGIT_INDEX ignored without logit bits, and on merges without them
    case.submit(case.job(small, group=4, smode=TOKEN, logit_index=255))
    case.submit(case.job(small, opcode=PREFILL, group=2, tokens=3, qpos=10, smode=TOKEN,
                         logit_index=TOP_RECORD + 1))
    part = case.submit(case.job(small, opcode=PARTITION, group=2, smode=TOKEN, part_pages=1,
                                part_count=3, logit_index=200))
    merge = case.submit(case.merge_job(part))
    merge.logit_index = 255
    part = case.submit(case.logit_job(small, BOTH, first, opcode=PARTITION, group=1,
                                      smode=TOKEN, part_pages=2, part_count=2))
    merge = case.submit(case.merge_job(part))
    merge.logit_index = TOP_RECORD + 1
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


# READ FAULTS


def scenario_logit_read_errors(seed):
    """Record reads answered SLVERR and DECERR: the CAP beat, a slope beat, the second slope
    beat of a pass whose slopes cross a beat, the ignored bytes 4 to 31 of the CAP beat,
    on decode, prefill, partition, tree and FP4 jobs, each faulted job followed by a clean
    logit job. Faults that no pass reads must not end a job: the CAP beat of an ALiBi job,
    the slope beats of a soft-cap job, the slopes of other query heads, the record of a job
    without logit bits, and the record of a job whose passes have no key. With a query or
    bitmap fault and a record fault in one pass, either code may come first."""
    case = LogitCase(seed)
    faulted = {}
    races = {}
    logit_read = P["ERR_LOGIT_READ"]

    def good():
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.logit_job(seq, BOTH, group=4))

    def submit(desc, span, response="SLVERR", code=logit_read):
        case.submit(desc)
        case.fault(span[0], span[1], response)
        faulted[len(case.descs) - 1] = code
        good()

    good()
    seq = case.add_sequence(100, 16, FP8, 128, heads=3)

    # the CAP beat, then its ignored bytes, then a slope beat of the second pass
    desc = case.logit_job(seq, SOFTCAP, group=8, kvheads=3)
    submit(desc, record_beat(case, desc, 0))
    desc = case.logit_job(seq, BOTH, group=4, kvheads=2)
    first, _ = record_beat(case, desc, 0)
    submit(desc, (first + 4, first + 31), "DECERR")
    desc = case.logit_job(seq, ALIBI, group=8, kvheads=2)
    submit(desc, slope_beat(case, desc, 8), "DECERR")

    # the second beat of slopes that cross one (G = 3, query heads 6 to 8), on a prefill
    small = case.add_sequence(70, 32, INT8, 64, heads=3, smode=TOKEN)
    desc = case.logit_job(small, ALIBI, opcode=PREFILL, group=3, tokens=2, qpos=40,
                          kvfirst=2, kvheads=1, smode=TOKEN)
    submit(desc, slope_beat(case, desc, 8))

    # a partition job with both bits, the CAP beat
    wide = case.add_sequence(200, 16, BF16, 256, heads=1)
    desc = case.logit_job(wide, BOTH, opcode=PARTITION, group=2, part_pages=4, part_count=4)
    submit(desc, record_beat(case, desc, 0), "DECERR")

    # an ALiBi tree job whose bitmap reads are clean, and an FP4 soft-cap job
    tree_seq = case.add_sequence(90, 16, FP8, 128, heads=1)
    desc = case.tree_job(tree_seq, 10, 80, group=2, tokens=2)
    set_logit(desc, ALIBI, case.add_logit(heads=8))
    submit(desc, slope_beat(case, desc, 0))
    fp4 = case.add_fp4_sequence(150, 32, NV, 128, heads=2)
    desc = case.logit_job(fp4, SOFTCAP, group=4, kvheads=2)
    submit(desc, record_beat(case, desc, 0), "DECERR")

    # a query beat and a slope beat of one pass, either of which may be seen first
    desc = case.logit_job(seq, ALIBI, group=4)
    races[len(case.descs)] = (P["ERR_Q_READ"], logit_read)
    submit(desc, (desc.q_addr + 256, desc.q_addr + 287), code=P["ERR_Q_READ"])
    case.fault(*slope_beat(case, desc, 2), "DECERR")

    # a bitmap beat and the CAP beat of an ALiBi tree pass
    desc = case.tree_job(tree_seq, 10, 82, group=4, tokens=2)
    set_logit(desc, BOTH, case.add_logit(heads=8))
    node = case.regs.mask_base + 512 * desc.tindex + 8 * 9
    races[len(case.descs)] = (P["ERR_MASK_READ"], logit_read)
    submit(desc, (node, node + 7), code=P["ERR_MASK_READ"])
    case.fault(*record_beat(case, desc, 0))

    # beats that no pass reads
    desc = case.submit(case.logit_job(seq, ALIBI, group=8, kvfirst=1, kvheads=1))
    case.fault(*record_beat(case, desc, 0), "DECERR")
    case.fault(record_beat(case, desc, 1)[0], record_beat(case, desc, 1)[1])
    case.fault(record_beat(case, desc, 3)[0], record_beat(case, desc, 64)[1])
    desc = case.submit(case.logit_job(seq, SOFTCAP, group=8))
    case.fault(record_beat(case, desc, 1)[0], record_beat(case, desc, 64)[1], "DECERR")
    good()
    plain = case.submit(case.job(seq, group=8))
    plain.logit_index = case.add_logit()
    case.fault(record_beat(case, plain, 0)[0], record_beat(case, plain, 64)[1])
    long = case.add_sequence(1000, 16, FP8, 128, heads=1)
    empty = case.submit(case.logit_job(long, BOTH, opcode=PARTITION, group=1, window=100,
                                       part_pages=4, part_count=3))
    case.fault(record_beat(case, empty, 0)[0], record_beat(case, empty, 64)[1])
    good()

    case.run()
    for position, code in faulted.items():
        expect_code(case, code, [position])
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    for position, codes in races.items():
        if set(case.results[position].codes) != set(codes):
            raise AssertionError(f"job {position} may end with {case.results[position].codes}")
    return case


def scenario_logit_late_errors(seed):
    """Record reads that fail only on a later pass of a job of several passes, SLVERR and
    DECERR: the Nth burst that touches the faulted beat gets the error and the passes before
    it read the record cleanly. Every record is read by its own job alone, so that the count
    is that job's, and each faulted job is followed by a short clean logit job."""
    case = LogitCase(seed)
    faulted = []

    def good():
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.logit_job(seq, ALIBI, group=4))

    def submit(desc, nth, response, span):
        if not 2 <= nth <= passes_with_keys(desc):
            raise AssertionError(f"burst {nth} of {passes_with_keys(desc)} passes")
        case.submit(desc)
        case.fault(span[0], span[1], response, nth=nth)
        faulted.append(len(case.descs) - 1)
        good()

    good()

    # decode over four KV heads, the CAP beat of the third pass
    seq = case.add_sequence(300, 16, FP8, 128, heads=4)
    desc = case.logit_job(seq, SOFTCAP, group=8, kvheads=4)
    submit(desc, 3, "SLVERR", record_beat(case, desc, 0))

    # prefill over three KV heads at G = 2, whose slopes share beat 1, on the last pass
    small = case.add_sequence(200, 32, INT8, 64, heads=3, smode=TOKEN)
    desc = case.logit_job(small, ALIBI, opcode=PREFILL, group=2, tokens=4, qpos=150,
                          kvheads=3, smode=TOKEN)
    submit(desc, 3, "DECERR", slope_beat(case, desc, 5))

    # partition job of four partitions over two KV heads, the CAP beat of the second pass
    wide = case.add_sequence(256, 16, BF16, 256, heads=2)
    desc = case.logit_job(wide, BOTH, opcode=PARTITION, group=2, kvheads=2, part_pages=4,
                          part_count=4)
    submit(desc, 2, "DECERR", record_beat(case, desc, 0))

    # decode over two KV heads at G = 4 with both bits, slope beat 1 on the second pass
    desc = case.logit_job(seq, BOTH, group=4, kvheads=2)
    submit(desc, 2, "SLVERR", slope_beat(case, desc, 0))

    case.run()
    expect_code(case, P["ERR_LOGIT_READ"], faulted)
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    return case


# RESET


def scenario_logit_reset(seed):
    """Reset of the engine while the first logit job's record reads are outstanding, then
    the same jobs again. The test list holds every read of record 0 for 3,000 cycles, so
    that their answers come after the reset at 5,500 cycles, whatever latencies the seed
    draws."""
    case = LogitCase(seed)
    case.reset_wait = 5500
    record = case.add_logit(heads=16, index=0)
    seq = case.add_sequence(1200, 16, FP8, 128, heads=2)
    case.submit(case.logit_job(seq, BOTH, record, group=8, kvheads=2))
    part = case.submit(case.logit_job(seq, SOFTCAP, record, opcode=PARTITION, group=2,
                                      kvheads=2, part_pages=25, part_count=3))
    case.submit(case.merge_job(part))
    seq = case.add_sequence(900, 32, INT8, 128, heads=1, smode=TOKEN)
    desc = case.submit(case.tree_job(seq, 33, 867, group=8, tokens=1, window=200,
                                     smode=TOKEN))
    set_logit(desc, ALIBI, case.add_logit(heads=8))
    desc.rope_mode, desc.rope_dim = HALF, FULL
    desc.rope_index = case.add_freqs(mixed_freqs(case.rng, 64))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


SCENARIOS = {
    "logit_malformed": (scenario_logit_malformed, 321),
    "logit_parse_edges": (scenario_logit_parse_edges, 322),
    "logit_read_errors": (scenario_logit_read_errors, 323),
    "logit_late_errors": (scenario_logit_late_errors, 324),
    "logit_reset": (scenario_logit_reset, 325),
}
