import numpy as np

import hh_model as model
from gen_case import BF16, FP8, INT8
from hh_desc import Descriptor
from hh_params import P
import tree_mask
from tree_mask import RECORD_BYTES as RECORD, TREE_NODES, tree_from_parents, write_record

PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
MERGE = P["JOB_MERGE"]
DECODE = P["JOB_DECODE"]
MASK_BASE = 0x009A_0000_0000
TOP_MASK_BASE = (1 << 48) - 0x1_0000  # room for records 0 to 127 below 2^48
WORD = P["MASK_WORD_W"] // 8


class TreeCase(tree_mask.TreeCase):
    """Tree case at this file's table base, with records at the lowest free TREE_INDEX."""

    def __init__(self, seed, mask_base=MASK_BASE, **options):
        super().__init__(seed, mask_base, **options)

    def add_tree(self, bitmaps, index=None):
        """Writes one record and returns its TREE_INDEX. Words past the tree get junk."""
        if index is None:
            index = min(set(range(len(self.records) + 1)) - self.records)
        self.records.add(index)
        junk = self.rng.integers(0, 1 << 63, size=TREE_NODES, dtype=np.uint64)
        write_record(self, index, bitmaps, junk)
        return index

    def tree_job(self, seq, tree_size, qpos, bitmaps=None, **fields):
        """Tree job over the last tree_size keys of seq, with its own record."""
        if bitmaps is None:
            bitmaps = breadth_first_tree(self.rng, tree_size)
        if "tindex" not in fields:
            fields["tindex"] = self.add_tree(bitmaps)
        fields.setdefault("opcode", PREFILL)
        return self.job(seq, tsize=tree_size, qpos=qpos, **fields)

    def quiet_job(self, seq):
        """Length-0 BF16 decode, which reads nothing and writes zeros."""
        return self.submit(self.job(seq, group=8, length=0))


def breadth_first_tree(rng, size, junk=True):
    """Bitmaps of a random tree in breadth-first order, with junk above bit size - 1."""
    parents = [-1]
    parent = 0
    for node in range(1, size):
        if node > 1 and rng.random() < 0.45 and parent + 1 < node:
            parent += 1
        parents.append(parent)
    words = np.array(tree_from_parents(parents), dtype=np.uint64)
    if junk and size < 64:
        words |= rng.integers(0, 1 << 63, size=size, dtype=np.uint64) << np.uint64(size)
    return words


def expect_code(case, code, positions):
    """The model's code for the given jobs, so that a scenario cannot drift from its aim."""
    for position in positions:
        found = case.results[position].code
        if found != code:
            raise AssertionError(f"job {position} ends with code {found:#x}, not {code:#x}")


# PARSE CHECKS


def rejected_descriptors(case):
    """(check, descriptor) of every tree-related rejection, alone and behind an earlier one."""
    short = case.add_sequence(200, 16, FP8, 128, heads=2)
    long = case.add_sequence(1000, 16, FP8, 128, heads=1)
    index = case.add_tree(breadth_first_tree(case.rng, 16))
    prefill = dict(opcode=PREFILL, group=1, tokens=8, kvheads=2, qpos=184, tsize=16, tindex=index)
    partition = dict(prefill, opcode=PARTITION, qpos=192, part_pages=4, part_count=4)
    table = [
        # 7 TOKENS: T above 1 only on tree jobs and merges
        ("MAL_TOKENS", short, dict(opcode=DECODE, group=4, tokens=2)),
        ("MAL_TOKENS", short, dict(partition, tsize=0, qpos=0, tokens=2)),
        ("MAL_TOKENS", short, dict(prefill, group=2, tokens=5)),
        ("MAL_TOKENS", short, dict(opcode=MERGE, group=4, tokens=3, part_count=2)),
        ("MAL_GROUP", short, dict(opcode=DECODE, group=0, tokens=2)),
        ("MAL_DTYPE", short, dict(partition, tsize=0, qpos=0, tokens=2, dtype=3,
                                  bfmt=2)),

        # 10 POSITION on tree jobs, and the partition job past its tree
        ("MAL_POSITION", long, dict(opcode=PARTITION, group=1, tokens=8, qpos=999, tsize=64,
                                    part_pages=8, part_count=8, tindex=index)),
        ("MAL_POSITION", short, dict(prefill, qpos=195)),
        ("MAL_POSITION", short, dict(partition, qpos=193)),
        ("MAL_KV_HEADS", long, dict(opcode=PARTITION, group=1, tokens=8, qpos=999, tsize=64,
                                    part_pages=8, part_count=8, kvfirst=60, kvheads=5,
                                    tindex=index)),

        # 16 RESERVED: word 7 bit 15, word 1 bits 31:28
        ("MAL_RESERVED", short, dict(prefill, rsvd7b=1)),
        ("MAL_RESERVED", short, dict(prefill, rsvd1=4)),
        ("MAL_RESERVED", short, dict(partition, rsvd7b=1)),
        ("MAL_RESERVED", short, dict(opcode=DECODE, group=4, rsvd7b=1)),
        ("MAL_ADDR_RANGE", short, dict(prefill, bt_addr=1 << 48, rsvd7b=1)),

        # 17 TREE_SIZE
        ("MAL_TREE_SIZE", short, dict(prefill, tsize=65, qpos=136)),
        ("MAL_TREE_SIZE", short, dict(partition, tsize=127, qpos=192)),
        ("MAL_RESERVED", short, dict(prefill, tsize=65, qpos=136, rsvd1=3)),

        # 18 TREE_JOB on decode and merge
        ("MAL_TREE_JOB", short, dict(opcode=DECODE, group=4, tsize=8)),
        ("MAL_TREE_JOB", short, dict(opcode=MERGE, group=4, tokens=2, part_count=2, tsize=1)),
        ("MAL_TREE_SIZE", short, dict(opcode=DECODE, group=4, tsize=70)),
        ("MAL_TOKENS", short, dict(opcode=MERGE, group=4, tokens=3, part_count=2, tsize=8)),
        ("MAL_TOKENS", short, dict(opcode=DECODE, group=4, tokens=2, tsize=8)),

        # 19 TREE_LENGTH
        ("MAL_TREE_LENGTH", short, dict(prefill, length=10, qpos=0)),
        ("MAL_TREE_LENGTH", short, dict(partition, length=15, qpos=0)),
        ("MAL_POSITION", short, dict(prefill, length=10, qpos=5)),
        ("MAL_TREE_SIZE", short, dict(prefill, length=50, tsize=65, qpos=0)),

        # 20 TREE_POSITION: QPOS below PREFIX
        ("MAL_TREE_POSITION", short, dict(prefill, qpos=183, tokens=1)),
        ("MAL_TREE_POSITION", short, dict(partition, qpos=0)),
        ("MAL_POSITION", short, dict(prefill, length=100, tsize=1, qpos=98, tokens=3)),
        ("MAL_RESERVED", short, dict(prefill, qpos=100, rsvd7b=1)),

        # 21 TREE_WINDOW
        ("MAL_TREE_WINDOW", short, dict(prefill, window=1)),
        ("MAL_TREE_WINDOW", short, dict(partition, window=64)),
        ("MAL_TREE_POSITION", short, dict(prefill, qpos=180, window=10)),

        # 22 TREE_RANGE: records from 128 end past 2^48
        ("MAL_TREE_RANGE", short, dict(prefill, tindex=128)),
        ("MAL_TREE_RANGE", short, dict(partition, tindex=0xFFFF)),
        ("MAL_TREE_WINDOW", short, dict(prefill, tindex=128, window=64)),
    ]
    descs = [rejected_job(case, name, seq, fields) for name, seq, fields in table]

    # Q_ADDR off its alignment behind TREE_RANGE
    descs.append(rejected_job(case, "MAL_ALIGN", short, dict(prefill, tindex=0xFFFF),
                              misalign=True))
    return descs


def rejected_job(case, name, seq, fields, misalign=False):
    """Descriptor with the given fields, which the model must reject with sub-code name."""
    fields = dict(fields)
    base = {key: fields.pop(key) for key in ("opcode", "group", "tokens", "kvheads", "qpos",
                                              "part_pages", "part_count", "length")
            if key in fields}
    if base.get("opcode") == MERGE:
        desc = Descriptor(opcode=MERGE, hd=1, group=base["group"], tokens=base["tokens"],
                          kvheads=1, part_count=base["part_count"],
                          user_tag=int(case.rng.integers(1, 0x10000)),
                          out_addr=case.alloc(4096), aux_addr=case.alloc(4096, 32))
    else:
        desc = case.job(seq, **base)
    if misalign:
        desc.q_addr += 32
    for key, value in fields.items():
        setattr(desc, key, value)
    found = model.parse_check(desc, case.regs)
    if found != P[name]:
        raise AssertionError(f"{name} descriptor {fields} gets sub-code {found}")
    return desc


def scenario_tree_malformed(seed):
    """Every tree parse check, alone and behind an earlier check, each rejected job followed
    by a length-0 decode. Nothing but descriptors may be read."""
    case = TreeCase(seed, mask_base=TOP_MASK_BASE, dring_log2=7, cring_log2=7)
    quiet = case.add_sequence(16, 16, BF16, 128, heads=1)
    for desc in rejected_descriptors(case):
        case.submit(desc)
        case.quiet_job(quiet)
    case.run()
    expect_code(case, P["ERR_DESC_MALFORMED"], range(0, len(case.descs), 2))
    expect_code(case, 0, range(1, len(case.descs), 2))
    return case


def scenario_tree_parse_edges(seed):
    """Tree jobs just inside every bound that parse draws, run to the end and merged."""
    case = TreeCase(seed, mask_base=TOP_MASK_BASE)
    seq = case.add_sequence(1000, 16, FP8, 128, heads=2)

    # partition tree job whose last node is the last key, and its merge at T = 8
    part = case.submit(case.tree_job(seq, 64, 992, opcode=PARTITION, group=1, tokens=8,
                                     part_pages=16, part_count=4))
    case.submit(case.merge_job(part))

    # G = 4, T = 2 from a node inside the tree, window just above the tree, last record
    last = case.add_tree(breadth_first_tree(case.rng, 40), index=127)
    part = case.submit(case.tree_job(seq, 40, 970, opcode=PARTITION, group=4, tokens=2,
                                     kvheads=2, window=65, part_pages=20, part_count=4,
                                     tindex=last))
    case.submit(case.merge_job(part))

    # TREE_SIZE 64, and a tree of the whole sequence
    case.submit(case.tree_job(seq, 64, 936, group=2, tokens=4, kvheads=2))
    small = case.add_sequence(37, 32, INT8, 64, heads=1)
    case.submit(case.tree_job(small, 37, 0, group=1, tokens=8))
    case.submit(case.tree_job(small, 37, 29, group=8, tokens=1, window=100))

    # TREE_INDEX is ignored outside tree jobs
    case.submit(case.job(small, group=4, tindex=0xFFFF))
    case.submit(case.job(small, opcode=PREFILL, group=2, tokens=3, qpos=10, tindex=0xFFFF))
    part = case.submit(case.job(small, opcode=PARTITION, group=2, part_pages=1, part_count=2,
                                tindex=0xFFFF))
    merge = case.submit(case.merge_job(part))
    merge.tindex = 0xFFFF
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


# READ FAULTS


def scenario_tree_read_errors(seed):
    """Bitmap reads answered SLVERR and DECERR, each job followed by a clean tree job. A
    fault on a record beat that no pass reads, or on the record of a job whose passes have
    no key, must not end the job."""
    case = TreeCase(seed)
    faulted = []

    def good():
        seq = case.add_sequence(60, 16, FP8, 128, heads=1)
        case.submit(case.tree_job(seq, 12, 50, group=2, tokens=4))

    def record(desc):
        return case.regs.mask_base + RECORD * desc.tindex

    good()

    # first node's word of a prefill over two KV heads
    seq = case.add_sequence(300, 32, FP8, 128, heads=2)
    desc = case.submit(case.tree_job(seq, 24, 276, group=2, tokens=4, kvheads=2))
    case.fault(record(desc), record(desc) + 7, "SLVERR")
    faulted.append(len(case.descs) - 1)
    good()

    # last beat alone of a three-beat burst (nodes 2 to 9) of a partition job
    seq = case.add_sequence(500, 16, INT8, 128, heads=1, smode=P["SMODE_TOKEN"])
    desc = case.submit(case.tree_job(seq, 30, 472, opcode=PARTITION, group=1, tokens=8,
                                     smode=P["SMODE_TOKEN"], part_pages=8, part_count=4))
    case.fault(record(desc) + 72, record(desc) + 79, "DECERR")
    faulted.append(len(case.descs) - 1)
    good()

    # BF16 prefill with the words of nodes 16 to 19 faulted and the job on nodes 0 to 3
    seq = case.add_sequence(90, 16, BF16, 64, heads=1)
    desc = case.submit(case.tree_job(seq, 20, 70, group=2, tokens=4))
    case.fault(record(desc) + 128, record(desc) + 159, "SLVERR")
    good()

    # window above the tree: the passes of partitions 0 and 1 have no key and read nothing
    seq = case.add_sequence(1000, 16, FP8, 128, heads=1)
    desc = case.submit(case.tree_job(seq, 8, 992, opcode=PARTITION, group=1, tokens=8,
                                     window=100, part_pages=4, part_count=2))
    case.fault(record(desc), record(desc) + RECORD - 1, "DECERR")
    good()

    case.run()
    expect_code(case, P["ERR_MASK_READ"], faulted)
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    return case


def scenario_tree_late_errors(seed):
    """Bitmap reads that fail only on a later pass of a tree job of several passes, SLVERR
    and DECERR. The Nth burst that touches the faulted word gets the error and the passes
    before it read their bitmaps cleanly. Every record is read by its own job alone, and
    each faulted job is followed by a short clean tree job."""
    case = TreeCase(seed)
    faulted = []

    def good():
        seq = case.add_sequence(60, 16, FP8, 128, heads=1)
        case.submit(case.tree_job(seq, 12, 50, group=2, tokens=4))

    def submit(desc, nth, response, node):
        passes = sum(not job_pass.empty for job_pass in model.job_passes(desc))
        if not 2 <= nth <= passes:
            raise AssertionError(f"burst {nth} of {passes} passes")
        case.submit(desc)
        addr = case.regs.mask_base + RECORD * desc.tindex + WORD * node
        case.fault(addr, addr + WORD - 1, response, nth=nth)
        faulted.append(len(case.descs) - 1)
        good()

    good()

    # prefill over three KV heads on nodes 4 to 7, the third pass
    seq = case.add_sequence(300, 32, FP8, 128, heads=3)
    submit(case.tree_job(seq, 24, 280, group=2, tokens=4, kvheads=3), 3, "SLVERR", 5)

    # partition job of four partitions, nodes 2 to 9, the last beat of the fourth pass
    seq = case.add_sequence(500, 16, INT8, 128, heads=1, smode=P["SMODE_TOKEN"])
    desc = case.tree_job(seq, 30, 472, opcode=PARTITION, group=1, tokens=8,
                         smode=P["SMODE_TOKEN"], part_pages=8, part_count=4)
    submit(desc, 4, "DECERR", 9)

    # one node at G = 8 over two KV heads with a window, the second pass
    seq = case.add_sequence(400, 16, BF16, 64, heads=2)
    submit(case.tree_job(seq, 40, 380, group=8, tokens=1, kvheads=2, window=200), 2,
           "DECERR", 20)

    # prefill over four KV heads at G = 1, the second pass
    seq = case.add_sequence(200, 64, FP8, 256, heads=4)
    submit(case.tree_job(seq, 16, 190, group=1, tokens=8, kvheads=4), 2, "SLVERR", 6)

    case.run()
    expect_code(case, P["ERR_MASK_READ"], faulted)
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in faulted])
    return case


def named_keys(case, desc):
    """Keys that some row's bitmap names, with the bits at or above TREE_SIZE cleared."""
    prefix = desc.length - desc.tsize
    addr = case.regs.mask_base + RECORD * desc.tindex + WORD * (desc.qpos - prefix)
    below = (1 << desc.tsize) - 1
    return {prefix + m for word in case.mem.read(addr, WORD * desc.tokens).view("<u8")
            for m in range(desc.tsize) if (int(word) & below) >> m & 1}


def unnamed_entry(case, desc, entry):
    """Fails unless no bitmap of the job names a key of block-table entry entry."""
    ps = desc.page_size
    if named_keys(case, desc) & set(range(entry * ps, (entry + 1) * ps)):
        raise AssertionError(f"a bitmap names a key of the out-of-pool entry {entry}")


def scenario_tree_out_of_pool(seed):
    """A tree pass needs every page from its lower bound to LENGTH - 1: an out-of-pool entry
    whose page no bitmap names still ends the job, and the next job goes on."""
    case = TreeCase(seed, pool_pages=1024)

    def good():
        seq = case.add_sequence(70, 16, FP8, 128, heads=1)
        case.submit(case.tree_job(seq, 16, 60, group=2, tokens=4))

    # LENGTH 4,160 (entries 0 to 259), N = 64, nodes 0 to 7, last entry out of the pool
    tree = breadth_first_tree(case.rng, 64, junk=False)
    pages = case.alloc_pages(260)
    pages[259] = 1024 + 259
    seq = case.add_sequence(4160, 16, FP8, 128, heads=1, pages=pages)
    desc = case.submit(case.tree_job(seq, 64, 4096, bitmaps=tree, group=1, tokens=8))
    unnamed_entry(case, desc, 259)
    bad = [len(case.descs) - 1]
    good()

    # partition over entries 256 to 259 only, nodes 8 to 15, entry 258 out of the pool
    pages = case.alloc_pages(260)
    pages[258] = 1024 + 3000
    seq = case.add_sequence(4160, 16, FP8, 128, heads=1, pages=pages)
    desc = case.submit(case.tree_job(seq, 64, 4104, bitmaps=tree, opcode=PARTITION,
                                   group=1, tokens=8, part_pages=4, part_first=64,
                                   part_count=1))
    unnamed_entry(case, desc, 258)
    bad.append(len(case.descs) - 1)
    good()

    # the first job again with every entry in the pool
    seq = case.add_sequence(4160, 16, FP8, 128, heads=1)
    case.submit(case.tree_job(seq, 64, 4096, bitmaps=tree, group=1, tokens=8))
    case.run()
    expect_code(case, P["ERR_BT_OUT_OF_POOL"], bad)
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in bad])
    return case


# RESET


def scenario_tree_reset(seed):
    """Reset of the engine while the first tree job's bitmap reads are outstanding, then the
    same jobs again."""
    case = TreeCase(seed)

    # The engine issues nothing in the 4,096-cycle quiet interval after the first reset, so
    # the first job's bitmap reads go out between that and the reset at 5,500 cycles. The
    # test list holds every read of record 0 for 3,000 cycles, which places their answers
    # after the reset and inside the next quiet interval, whatever latencies the seed draws.
    case.reset_wait = 5500
    seq = case.add_sequence(1200, 16, FP8, 128, heads=2)
    case.submit(case.tree_job(seq, 64, 1136, group=1, tokens=8, kvheads=2))
    part = case.submit(case.tree_job(seq, 48, 1160, opcode=PARTITION, group=2, tokens=4,
                                     kvheads=2, part_pages=25, part_count=3))
    case.submit(case.merge_job(part))
    seq = case.add_sequence(900, 32, INT8, 128, heads=1, smode=P["SMODE_TOKEN"])
    case.submit(case.tree_job(seq, 33, 867, group=8, tokens=1, window=200,
                              smode=P["SMODE_TOKEN"]))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


SCENARIOS = {
    "tree_malformed": (scenario_tree_malformed, 64),
    "tree_parse_edges": (scenario_tree_parse_edges, 65),
    "tree_read_errors": (scenario_tree_read_errors, 66),
    "tree_out_of_pool": (scenario_tree_out_of_pool, 67),
    "tree_late_errors": (scenario_tree_late_errors, 164),
    "tree_reset": (scenario_tree_reset, 68),
}
