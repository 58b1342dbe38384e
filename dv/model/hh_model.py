import dataclasses

import numpy as np

import hh_arith as arith
import hh_fp as fp
from hh_desc import Descriptor, pack_completion
from hh_params import P

NUM_ROWS = 8
ADDR_LIMIT = 1 << 48
MAX_KV_HEADS = 64
VERSION = P["HH_VERSION_VALUE"]
MASK_RECORD = 1 << P["MASK_REC_LOG2"]
MASK_WORD_BYTES = P["MASK_WORD_W"] // 8
BASE_ALIGN = 4096
BEAT_BYTES = P["M_BEAT_BYTES"]
KV_BEAT_BYTES = P["KV_BEAT_BYTES"]
ROPE_RECORD = 1 << P["ROPE_REC_LOG2"]
ROPE_WORD_BYTES = 8
LOGIT_RECORD = 1 << P["LOGIT_REC_LOG2"]

JOB_DECODE = P["JOB_DECODE"]
JOB_PREFILL = P["JOB_PREFILL"]
JOB_PARTITION = P["JOB_PARTITION"]
JOB_MERGE = P["JOB_MERGE"]

# REGISTERS


@dataclasses.dataclass
class Regs:
    dring_base: int = 0
    dring_log2: int = 0
    cring_base: int = 0
    cring_log2: int = 0
    kpool_base: int = 0
    vpool_base: int = 0
    pool_pages: int = 0
    page_stride: int = 0
    kscale_base: int = 0
    vscale_base: int = 0
    scale_stride: int = 0
    wdog_limit: int = 0
    mask_base: int = 0
    rope_base: int = 0
    logit_base: int = 0

    def writes(self):
        pairs = []
        for name, value in (("DRING_BASE", self.dring_base), ("CRING_BASE", self.cring_base),
                            ("KPOOL_BASE", self.kpool_base), ("VPOOL_BASE", self.vpool_base),
                            ("KSCALE_BASE", self.kscale_base),
                            ("VSCALE_BASE", self.vscale_base),
                            ("MASK_BASE", self.mask_base), ("ROPE_BASE", self.rope_base),
                            ("LOGIT_BASE", self.logit_base)):
            pairs.append((P[f"REG_{name}_LO"], value & 0xFFFFFFFF))
            pairs.append((P[f"REG_{name}_HI"], value >> 32))
        pairs += [(P["REG_DRING_SIZE"], self.dring_log2), (P["REG_CRING_SIZE"], self.cring_log2),
                  (P["REG_POOL_PAGES"], self.pool_pages),
                  (P["REG_PAGE_STRIDE"], self.page_stride),
                  (P["REG_SCALE_STRIDE"], self.scale_stride),
                  (P["REG_WDOG_LIMIT"], self.wdog_limit)]
        return pairs

    @property
    def mask_table(self):
        """MASK_BASE as the engine reads it: 48 bits, the low 12 bits zero."""
        return self.mask_base & (ADDR_LIMIT - BASE_ALIGN)

    @property
    def rope_table(self):
        """ROPE_BASE as the engine reads it: 48 bits, the low 12 bits zero."""
        return self.rope_base & (ADDR_LIMIT - BASE_ALIGN)

    @property
    def logit_table(self):
        """LOGIT_BASE as the engine reads it: 48 bits, the low 12 bits zero."""
        return self.logit_base & (ADDR_LIMIT - BASE_ALIGN)


# PARSE CHECKS


def is_tree(desc):
    return desc.opcode in (JOB_PREFILL, JOB_PARTITION) and desc.tsize != 0


def is_rope(desc):
    return (desc.opcode in (JOB_DECODE, JOB_PREFILL, JOB_PARTITION)
            and desc.rope_mode in (P["RMODE_INTERLEAVED"], P["RMODE_HALF"]))


def is_logit(desc):
    return (desc.opcode in (JOB_DECODE, JOB_PREFILL, JOB_PARTITION)
            and bool(desc.softcap or desc.alibi))


def element_bytes(desc):
    return fp.element_bytes(desc.dtype)


def token_bytes(desc):
    return desc.head_dim * fp.element_bits(desc.dtype) // 8


def parse_check(desc, regs):
    """Sub-code of the first failing parse check, 0 when the descriptor is accepted."""
    op = desc.opcode
    merge = op == JOB_MERGE
    if op not in (JOB_DECODE, JOB_PREFILL, JOB_PARTITION, JOB_MERGE):
        return P["MAL_OPCODE"]
    fp4 = not merge and desc.fp4
    if fp4 and desc.bfmt not in (P["BFMT_MX"], P["BFMT_NV"]):
        return P["MAL_DTYPE"]
    if not merge:
        bf16 = desc.dtype == P["DTYPE_BF16"]
        if fp4:
            bad_mode = desc.smode in (P["SMODE_TOKEN"], 3)
        else:
            bad_mode = desc.smode == 3 or (bf16 and desc.smode != 0) or (
                not bf16 and desc.smode == 0)
        if bad_mode:
            return P["MAL_SCALE_MODE"]
    if desc.hd == 3:
        return P["MAL_HEAD_DIM"]
    if not merge and desc.ps == 3:
        return P["MAL_PAGE_SIZE"]
    if desc.group == 0 or desc.group > 8:
        return P["MAL_GROUP"]
    tree = is_tree(desc)
    single = op == JOB_DECODE or (op == JOB_PARTITION and not tree)
    if desc.tokens == 0 or desc.tokens > 8 // desc.group or (single and desc.tokens != 1):
        return P["MAL_TOKENS"]
    kvfirst = 0 if merge else desc.kvfirst
    if desc.kvheads == 0 or desc.kvheads > MAX_KV_HEADS or kvfirst + desc.kvheads > MAX_KV_HEADS:
        return P["MAL_KV_HEADS"]
    if op == JOB_PREFILL and desc.length == 0:
        return P["MAL_LENGTH"]
    if op == JOB_PREFILL or tree:
        if desc.qpos + desc.tokens > desc.length:
            return P["MAL_POSITION"]
    elif not merge and desc.qpos != 0:
        return P["MAL_POSITION"]
    if op in (JOB_DECODE, JOB_PREFILL):
        if desc.part_pages or desc.part_count or desc.part_first:
            return P["MAL_PARTITION"]
    else:
        pages_zero = desc.part_pages == 0 and not merge
        if pages_zero or desc.part_count == 0 or desc.part_first + desc.part_count > 65536:
            return P["MAL_PARTITION"]
    aux_used = merge or desc.smode == P["SMODE_HEAD"]
    out_align = 32 if op == JOB_PARTITION else 512
    misaligned = desc.out_addr % out_align or (aux_used and desc.aux_addr % 32)
    if not merge:
        misaligned = misaligned or desc.bt_addr % 32 or desc.q_addr % 512
    if misaligned:
        return P["MAL_ALIGN"]
    used = [desc.out_addr] + ([desc.aux_addr] if aux_used else [])
    if not merge:
        used += [desc.bt_addr, desc.q_addr]
    if any(addr >= ADDR_LIMIT for addr in used):
        return P["MAL_ADDR_RANGE"]
    # Every region a job uses must also end below 2^48.
    d = desc.head_dim
    rows_bytes = desc.kvheads * desc.tokens * desc.group * 2 * d
    records_bytes = (desc.part_first + desc.part_count) * desc.kvheads * 8 * (32 + 4 * d)
    regions = [(desc.out_addr, records_bytes if op == JOB_PARTITION else rows_bytes)]
    if aux_used:
        regions.append((desc.aux_addr, records_bytes if merge else 512))
    if not merge:
        pages = -(-desc.length // desc.page_size)
        regions += [(desc.bt_addr, 4 * pages), (desc.q_addr, rows_bytes)]
    if any(base + size > ADDR_LIMIT for base, size in regions):
        return P["MAL_ADDR_RANGE"]
    if not merge:
        heads = desc.kvfirst + desc.kvheads
        if heads * desc.page_size * token_bytes(desc) > regs.page_stride:
            return P["MAL_SLICE_STRIDE"]
        if fp4 and heads * desc.page_size * desc.block_bytes > regs.scale_stride:
            return P["MAL_SCALE_STRIDE"]
        if desc.smode == P["SMODE_TOKEN"] and heads * desc.page_size * 4 > regs.scale_stride:
            return P["MAL_SCALE_STRIDE"]
    if desc.rsvd0 or desc.rsvd0b or desc.rsvd1 or desc.rsvd7b:
        return P["MAL_RESERVED"]
    if desc.tsize > P["TREE_MAX"]:
        return P["MAL_TREE_SIZE"]
    if desc.tsize and op in (JOB_DECODE, JOB_MERGE):
        return P["MAL_TREE_JOB"]
    if tree:
        if desc.tsize > desc.length:
            return P["MAL_TREE_LENGTH"]
        if desc.qpos + desc.tsize < desc.length:
            return P["MAL_TREE_POSITION"]
        if 1 <= desc.window <= P["TREE_MAX"]:
            return P["MAL_TREE_WINDOW"]
        if regs.mask_table + MASK_RECORD * (desc.tindex + 1) > ADDR_LIMIT:
            return P["MAL_TREE_RANGE"]
    if desc.rope_mode == 3:
        return P["MAL_ROPE_MODE"]
    rope = is_rope(desc)
    if rope and desc.rope_dim == 3:
        return P["MAL_ROPE_DIM"]
    if merge and desc.rope_mode:
        return P["MAL_ROPE_JOB"]
    if rope and regs.rope_table + ROPE_RECORD * (desc.rope_index + 1) > ADDR_LIMIT:
        return P["MAL_ROPE_RANGE"]
    if merge and (desc.softcap or desc.alibi):
        return P["MAL_LOGIT_JOB"]
    if is_logit(desc) and regs.logit_table + LOGIT_RECORD * (desc.logit_index + 1) > ADDR_LIMIT:
        return P["MAL_LOGIT_RANGE"]
    return 0


# ROWS AND PASSES


@dataclasses.dataclass
class Pass:
    kvidx: int  # KV head index within the job
    head: int  # absolute KV head
    partition: int  # absolute partition, -1 for decode and prefill
    rows: np.ndarray  # active rows
    lo: np.ndarray  # first key per row
    hi: np.ndarray  # last key per row, lo > hi is empty
    kfirst: int
    klast: int

    @property
    def empty(self):
        return self.kfirst > self.klast


def tree_prefix(desc):
    return desc.length - desc.tsize


def row_bounds(desc):
    rows = np.arange(NUM_ROWS) < desc.tokens * desc.group
    token = np.arange(NUM_ROWS) // max(desc.group, 1)
    if is_tree(desc):
        # Every row of a tree job shares the bounds of the whole tree
        prefix = tree_prefix(desc)
        lo = max(0, prefix - desc.window + 1) if desc.window else 0
        lo = np.where(rows, lo, 1).astype(np.int64)
        hi = np.where(rows, desc.length - 1, 0).astype(np.int64)
        return rows, lo, hi
    if desc.opcode == JOB_PREFILL:
        position = desc.qpos + token
    else:
        position = np.full(NUM_ROWS, desc.length - 1)
    lo = np.maximum(0, position - desc.window + 1) if desc.window else np.zeros(NUM_ROWS, int)
    hi = np.minimum(position, desc.length - 1)
    lo = np.where(rows, lo, 1)
    hi = np.where(rows, hi, 0)
    return rows, lo.astype(np.int64), hi.astype(np.int64)


def job_passes(desc):
    rows, lo, hi = row_bounds(desc)
    if desc.opcode == JOB_PARTITION:
        span = desc.part_pages * desc.page_size
        partitions = range(desc.part_first, desc.part_first + desc.part_count)
    else:
        span = None
        partitions = [-1]
    passes = []
    for kvidx in range(desc.kvheads):
        for partition in partitions:
            row_lo, row_hi = lo, hi
            if span is not None:
                row_lo = np.maximum(lo, partition * span)
                row_hi = np.minimum(hi, (partition + 1) * span - 1)
            live = rows & (row_lo <= row_hi)
            kfirst = int(row_lo[live].min()) if live.any() else 1
            klast = int(row_hi[live].max()) if live.any() else 0
            passes.append(Pass(kvidx, desc.kvfirst + kvidx, partition, rows, row_lo, row_hi,
                               kfirst, klast))
    return passes


def needed_pages(desc, job_pass):
    """Page indices of the sequence that hold a key of an active row of the pass."""
    ps = desc.page_size
    needed = set()
    for r in np.flatnonzero(job_pass.rows):
        if job_pass.lo[r] <= job_pass.hi[r]:
            needed.update(range(int(job_pass.lo[r]) // ps, int(job_pass.hi[r]) // ps + 1))
    return sorted(needed)


# TREE MASKS


def tree_nodes(desc):
    """Node of each row of a tree job."""
    token = np.arange(NUM_ROWS) // max(desc.group, 1)
    return desc.qpos - tree_prefix(desc) + token


def mask_word_addr(desc, regs, node):
    return regs.mask_table + MASK_RECORD * desc.tindex + MASK_WORD_BYTES * node


def mask_burst(desc, regs):
    """First and last byte of the beats that hold the bitmap words of a tree pass."""
    first = mask_word_addr(desc, regs, desc.qpos - tree_prefix(desc))
    return beat_span(first, first + MASK_WORD_BYTES * desc.tokens - 1)


def tree_bitmaps(desc, regs, mem):
    """Bitmap of each active row of a tree job, bits at or above TREE_SIZE cleared."""
    keep = (1 << desc.tsize) - 1
    rows = np.arange(NUM_ROWS) < desc.tokens * desc.group
    words = [int(mem.read(mask_word_addr(desc, regs, int(node)), MASK_WORD_BYTES)
                 .view("<u8")[0]) & keep if active else 0
             for node, active in zip(tree_nodes(desc), rows)]
    return np.array(words, dtype=np.uint64)


def tree_words(desc, regs, mem):
    """Bitmap words of nodes 0 to N - 1, bits at or above TREE_SIZE cleared."""
    keep = (1 << desc.tsize) - 1
    words = mem.read(mask_word_addr(desc, regs, 0), MASK_WORD_BYTES * desc.tsize).view("<u8")
    return [int(word) & keep for word in words]


def tree_record_burst(desc, regs):
    """First and last byte of the beats that hold the bitmap words of all N nodes."""
    first = mask_word_addr(desc, regs, 0)
    return beat_span(first, first + MASK_WORD_BYTES * desc.tsize - 1)


def attend_matrix(desc, job_pass, bitmaps=None):
    """[rows, keys kfirst to klast]: row r attends key j."""
    positions = np.arange(job_pass.kfirst, job_pass.klast + 1)
    attend = (job_pass.rows[:, None] & (positions[None, :] >= job_pass.lo[:, None])
              & (positions[None, :] <= job_pass.hi[:, None]))
    if not is_tree(desc):
        return attend
    prefix = tree_prefix(desc)
    counts = np.array([bin(int(word)).count("1") for word in bitmaps])
    counts = np.maximum(counts, 1)
    if desc.window:
        row_lo = np.maximum(0, prefix + counts - desc.window)
    else:
        row_lo = np.zeros(NUM_ROWS, np.int64)
    member = np.clip(positions - prefix, 0, P["TREE_MAX"] - 1).astype(np.uint64)
    named = ((bitmaps[:, None] >> member[None, :]) & np.uint64(1)) == 1
    in_tree = (positions >= prefix)[None, :]
    return attend & (positions[None, :] >= row_lo[:, None]) & (~in_tree | named)


# KEY ROTATION


def rope_record_addr(desc, regs):
    return regs.rope_table + ROPE_RECORD * desc.rope_index


def rope_burst(desc, regs):
    """First and last byte of the beats that hold the first R / 2 words of the record."""
    first = rope_record_addr(desc, regs)
    return beat_span(first, first + ROPE_WORD_BYTES * (desc.rope_width // 2) - 1)


def rope_steps(desc, regs, mem):
    """Phase steps F_i of pairs 0 to R / 2 - 1, bits 63:48 of each word dropped."""
    words = mem.read(rope_record_addr(desc, regs), ROPE_WORD_BYTES * (desc.rope_width // 2))
    return (words.view("<u8") & np.uint64(arith.PHASE_MASK)).astype(np.int64)


def key_positions(desc, job_pass, words=None):
    """Rotation position of keys kfirst to klast: p = j, and in a tree job
    PREFIX + c_m - 1 for tree key PREFIX + m, from the words of all N nodes."""
    positions = np.arange(job_pass.kfirst, job_pass.klast + 1, dtype=np.int64)
    if is_tree(desc):
        prefix = tree_prefix(desc)
        depth = np.maximum([bin(word).count("1") for word in words], 1)
        tree = positions >= prefix
        positions[tree] = prefix + depth[positions[tree] - prefix] - 1
    return positions


# LOGIT RECORDS


def logit_record_addr(desc, regs):
    return regs.logit_table + LOGIT_RECORD * desc.logit_index


def slope_addr(desc, regs, head, member):
    """Byte address of the slope of query head (KV_FIRST + h) x G + g, for the absolute KV
    head KV_FIRST + h."""
    return logit_record_addr(desc, regs) + 32 + 4 * (head * desc.group + member)


def logit_bursts(desc, regs, head):
    """First and last byte of each record burst of a pass of an absolute KV head: the CAP
    beat with SOFTCAP, then the beats that hold the G slopes with ALIBI."""
    bursts = []
    if desc.softcap:
        first = logit_record_addr(desc, regs)
        bursts.append(beat_span(first, first + 3))
    if desc.alibi:
        bursts.append(beat_span(slope_addr(desc, regs, head, 0),
                                slope_addr(desc, regs, head, desc.group - 1) + 3))
    return bursts


def logit_cap(desc, regs, mem):
    return np.uint32(mem.read_u32(logit_record_addr(desc, regs))[0])


def logit_slopes(desc, regs, mem, head):
    """FP32 bits of the slope of each row, row r taking member r mod G; 0 for inactive
    rows."""
    rows = np.arange(NUM_ROWS) < desc.tokens * desc.group
    return np.array([mem.read_u32(slope_addr(desc, regs, head, r % desc.group))[0] if on
                     else 0 for r, on in enumerate(rows)], dtype=np.uint32)


def query_positions(desc, words=None):
    """Query position of each row: LENGTH - 1 for decode and partition rows, QPOS + r / G for
    prefill rows, and PREFIX + c - 1 for a tree row whose node has depth c (the set bits of
    its word below N, at least 1), from the words of all N nodes. 0 for inactive rows."""
    rows = np.arange(NUM_ROWS) < desc.tokens * desc.group
    token = np.arange(NUM_ROWS) // max(desc.group, 1)
    if is_tree(desc):
        nodes = tree_nodes(desc)
        depth = [max(bin(words[int(node)]).count("1"), 1) if on else 1
                 for node, on in zip(nodes, rows)]
        positions = tree_prefix(desc) + np.array(depth, np.int64) - 1
    elif desc.opcode == JOB_PREFILL:
        positions = desc.qpos + token
    else:
        positions = np.full(NUM_ROWS, max(desc.length - 1, 0))
    return np.where(rows, positions, 0).astype(np.int64)


# ADDRESSES


def beat_span(first, last, beat=BEAT_BYTES):
    """First and last byte of the aligned beats that hold bytes first to last."""
    return first - first % beat, last - last % beat + beat - 1


def row_offset(desc, kvidx, row):
    return (kvidx * desc.tokens * desc.group + row) * desc.head_dim * 2


def psrec_bytes(desc):
    return 32 + 4 * desc.head_dim


def psrec_addr(desc, base, partition, kvidx, row):
    return base + ((partition * desc.kvheads + kvidx) * 8 + row) * psrec_bytes(desc)


def slice_bytes(desc):
    return desc.page_size * token_bytes(desc)


def page_slice_addr(desc, regs, pool_base, page, head):
    return pool_base + page * regs.page_stride + head * slice_bytes(desc)


def token_scale_addr(desc, regs, scale_base, page, head, token):
    return scale_base + page * regs.scale_stride + (head * desc.page_size + token) * 4


def block_scale_addr(desc, regs, scale_base, page, head, token, block=0):
    bytes_per_token = desc.block_bytes
    return (scale_base + page * regs.scale_stride
            + (head * desc.page_size + token) * bytes_per_token + block)


# RESULT OF ONE JOB


@dataclasses.dataclass
class JobResult:
    dindex: int
    desc: Descriptor
    code: int = 0
    subcode: int = 0
    nonfinite: bool = False
    writes: list = dataclasses.field(default_factory=list)  # (address, bytes)
    reads: list = dataclasses.field(default_factory=list)  # (code, first byte, last byte)
    write_ranges: list = dataclasses.field(default_factory=list)  # (first byte, last byte)
    rows: list = dataclasses.field(default_factory=list)  # per pass: RowState of the rows
    codes: tuple = ()  # every code the job may end with, when faults race
    unordered: list = dataclasses.field(default_factory=list)  # per pass, see run_job

    def completion(self):
        error = int(self.code != 0)
        user_tag = 0 if self.code == P["ERR_DESC_READ"] else self.desc.user_tag
        entry = pack_completion(user_tag=user_tag, error=error, nonfinite=int(self.nonfinite),
                                code=self.code, subcode=self.subcode,
                                dindex=self.dindex & 0xFFFF)
        mask = 0xFFFFFFFF
        if len(self.codes) > 1:
            # Byte 3 holds only CODE, and more than one code is correct
            mask &= ~(1 << 3)
        if self.code:
            # NONFINITE of a job that ends with an error code is not specified, and it
            # shares byte 2 with ERROR, which JOBS_FAILED covers.
            mask &= ~(1 << 2)
        return entry, mask


def _hit(item, faults, kind):
    first, last = item[-2], item[-1]
    return any(fault_kind == kind and first <= hi and lo <= last
               for lo, hi, fault_kind in faults)


def _overlaps(ranges, faults, kind):
    for lo, hi, fault_kind in faults:
        if fault_kind != kind:
            continue
        for item in ranges:
            first, last = item[-2], item[-1]
            if first <= hi and lo <= last:
                return item
    return None


# JOB MODEL


def _counted_hits(reads, faults, counts):
    """Codes of the job's reads that meet the Nth read of a counted range. counts holds
    the reads of each range before this job and is advanced past the job's own. The model
    counts read items, which are single bursts only for bitmap, frequency and logit-record
    reads."""
    codes = []
    for number, (lo, hi, kind, nth) in enumerate(faults):
        if not nth:
            continue
        touching = [read for read in reads if read[-2] <= hi and lo <= read[-1]]
        for read in touching:
            if read[0] not in (P["ERR_MASK_READ"], P["ERR_ROPE_READ"], P["ERR_LOGIT_READ"]):
                raise ValueError(f"counted fault {lo:#x} meets a read of code {read[0]:#x}")
        index = nth - counts[number] - 1
        if 0 <= index < len(touching):
            codes.append(touching[index][0])
        counts[number] += len(touching)
    return codes


def run_job(desc_bytes, regs, mem, dindex, faults=(), counts=None):
    """Expected writes and completion of one descriptor.

    faults lists (first byte, last byte, "R" or "W") ranges answered with an error. A job
    keeps the first fault it sees, which the model cannot time, so with several faults the
    lowest code is returned and the caller must make sure that it is also the first. Where
    the order is not specified, codes lists every code the job may end with, and the
    completion mask leaves CODE unchecked.

    A read range may carry a fourth field N, and then only the Nth read that touches it is
    answered with the error, counted over the ring in counts. Such a range must be read by
    one job alone, because the order of two jobs' reads is not specified.
    """
    counted = [(*fault, 0)[:4] for fault in faults]
    faults = [fault[:3] for fault in counted if not fault[3]]
    if counts is None:
        counts = [0] * len(counted)
    desc = Descriptor.unpack(desc_bytes)
    result = JobResult(dindex=dindex, desc=desc)
    slot = regs.dring_base + 64 * (dindex % (1 << regs.dring_log2))
    if _overlaps([(slot, slot + 63)], faults, "R"):
        result.code = P["ERR_DESC_READ"]
        return result
    result.subcode = parse_check(desc, regs)
    if result.subcode:
        result.code = P["ERR_DESC_MALFORMED"]
        return result

    if desc.opcode == JOB_MERGE:
        _run_merge(desc, regs, mem, result)
    else:
        _run_attention(desc, regs, mem, result)

    fault_write = _overlaps(result.write_ranges, faults, "W")
    codes = [read[0] for read in result.reads if _hit(read, faults, "R")]
    codes += _counted_hits(result.reads, counted, counts)
    if result.code:
        codes.append(result.code)
    if fault_write:
        codes.append(P["ERR_OUT_WRITE"])
    if codes:
        result.code = min(codes)
        result.codes = (result.code,)
        result.nonfinite = False
        result.writes = []

        # The query, scale-table, bitmap and frequency reads of one pass may go in any
        # order, so with faults on two of them the first response decides between the codes
        racing = set()
        for group in result.unordered:
            hit = {result.reads[i][0] for i in group if _hit(result.reads[i], faults, "R")}
            if result.code in hit:
                racing |= hit
        if len(racing) > 1:
            result.codes = tuple(sorted(racing))
    return result


def _queries(desc, mem, job_pass, result):
    d = desc.head_dim
    raw = np.zeros((NUM_ROWS, d), dtype=np.uint16)
    for r in np.flatnonzero(job_pass.rows):
        addr = desc.q_addr + row_offset(desc, job_pass.kvidx, r)
        raw[r] = mem.read(addr, 2 * d).view("<u2")
        result.reads.append((P["ERR_Q_READ"], *beat_span(addr, addr + 2 * d - 1)))
    return raw


def _head_scales(desc, mem, head, result):
    if desc.smode != P["SMODE_HEAD"]:
        return None
    addr = desc.aux_addr + 8 * head
    result.reads.append((P["ERR_Q_READ"], *beat_span(addr, addr + 7)))
    return mem.read(addr, 8).view("<u4").copy()


def _pass_keys(desc, regs, mem, job_pass, result):
    """K and V codes and scales of keys kfirst to klast, with the block scales of an FP4
    job, and the out-of-pool cut."""
    d = desc.head_dim
    ps = desc.page_size
    eb = element_bytes(desc)
    tb = token_bytes(desc)
    fp4 = desc.fp4
    count = job_pass.klast - job_pass.kfirst + 1
    k_raw = np.zeros((count, d), dtype=np.uint16)
    v_raw = np.zeros((count, d), dtype=np.uint16)
    k_scale = np.zeros(count, dtype=np.uint32)
    v_scale = np.zeros(count, dtype=np.uint32)
    nblocks = desc.block_bytes if fp4 else 0
    k_blocks = np.zeros((count, nblocks), dtype=np.uint8)
    v_blocks = np.zeros((count, nblocks), dtype=np.uint8)
    word = "<u2" if eb == 2 else "u1"
    table_beat = None
    for index in needed_pages(desc, job_pass):
        entry_addr = desc.bt_addr + 4 * index

        # An entry that shares its beat with a needed one is read with it.
        entry_beat = beat_span(entry_addr, entry_addr + 3)
        if entry_beat != table_beat:
            table_beat = entry_beat
            result.reads.append((P["ERR_BT_READ"], *table_beat))
        page = int(mem.read_u32(entry_addr)[0])
        if page >= regs.pool_pages:
            return None, index
        first = max(job_pass.kfirst, index * ps)
        last = min(job_pass.klast, index * ps + ps - 1)
        tokens = slice(first - index * ps, last - index * ps + 1)
        keys = slice(first - job_pass.kfirst, last - job_pass.kfirst + 1)
        ntok = last - first + 1
        for pool_base, raw, code in ((regs.kpool_base, k_raw, P["ERR_K_READ"]),
                                     (regs.vpool_base, v_raw, P["ERR_V_READ"])):
            addr = page_slice_addr(desc, regs, pool_base, page, job_pass.head)
            addr += tokens.start * tb
            data = mem.read(addr, ntok * tb)
            if fp4:
                raw[keys] = fp.unpack_fp4(data.reshape(ntok, tb))
            else:
                raw[keys] = data.view(word).reshape(ntok, d)
            result.reads.append((code, *beat_span(addr, addr + ntok * tb - 1,
                                                  KV_BEAT_BYTES)))
        if fp4:
            for scale_base, blocks, code in ((regs.kscale_base, k_blocks, P["ERR_K_READ"]),
                                             (regs.vscale_base, v_blocks, P["ERR_V_READ"])):
                addr = block_scale_addr(desc, regs, scale_base, page, job_pass.head,
                                        tokens.start)
                blocks[keys] = mem.read(addr, ntok * nblocks).reshape(ntok, nblocks)
                result.reads.append((code, *beat_span(addr, addr + ntok * nblocks - 1)))
        if desc.smode == P["SMODE_TOKEN"]:
            for scale_base, scales, code in ((regs.kscale_base, k_scale, P["ERR_K_READ"]),
                                             (regs.vscale_base, v_scale, P["ERR_V_READ"])):
                addr = token_scale_addr(desc, regs, scale_base, page, job_pass.head,
                                        tokens.start)
                scales[keys] = mem.read_u32(addr, ntok)
                result.reads.append((code, *beat_span(addr, addr + 4 * ntok - 1)))
    return (k_raw, v_raw, k_scale, v_scale, k_blocks, v_blocks), None


def _run_attention(desc, regs, mem, result):
    d = desc.head_dim
    rope = is_rope(desc)
    logit = is_logit(desc)
    for job_pass in job_passes(desc):
        state = arith.empty_state(NUM_ROWS, d)
        if not job_pass.empty:
            first_read = len(result.reads)
            queries = _queries(desc, mem, job_pass, result)
            head_scales = _head_scales(desc, mem, job_pass.head, result)
            bitmaps = None
            words = None
            if is_tree(desc):
                # RoPE and ALiBi tree passes take their key positions from every node
                if rope or (logit and desc.alibi):
                    result.reads.append((P["ERR_MASK_READ"], *tree_record_burst(desc, regs)))
                    words = tree_words(desc, regs, mem)
                    active = np.arange(NUM_ROWS) < desc.tokens * desc.group
                    bitmaps = np.array([words[int(node)] if on else 0
                                        for node, on in zip(tree_nodes(desc), active)],
                                       dtype=np.uint64)
                else:
                    result.reads.append((P["ERR_MASK_READ"], *mask_burst(desc, regs)))
                    bitmaps = tree_bitmaps(desc, regs, mem)
            rotation = None
            if rope:
                result.reads.append((P["ERR_ROPE_READ"], *rope_burst(desc, regs)))
                phase = arith.phases(key_positions(desc, job_pass, words),
                                     rope_steps(desc, regs, mem))
                rotation = (desc.rope_mode, desc.rope_width, phase)
            bias = None
            if logit:
                for first, last in logit_bursts(desc, regs, job_pass.head):
                    result.reads.append((P["ERR_LOGIT_READ"], first, last))
                bias = arith.LogitPass(
                    softcap=bool(desc.softcap), alibi=bool(desc.alibi),
                    cap=logit_cap(desc, regs, mem) if desc.softcap else np.uint32(0),
                    slopes=(logit_slopes(desc, regs, mem, job_pass.head) if desc.alibi
                            else np.zeros(NUM_ROWS, np.uint32)),
                    qpos=query_positions(desc, words) if desc.alibi else None,
                    kpos=key_positions(desc, job_pass, words) if desc.alibi else None)
            result.unordered.append(list(range(first_read, len(result.reads))))
            keys, cut = _pass_keys(desc, regs, mem, job_pass, result)
            if cut is not None:
                result.code = P["ERR_BT_OUT_OF_POOL"]
                return
            k_raw, v_raw, k_scale, v_scale, k_blocks, v_blocks = keys
            if desc.smode == P["SMODE_HEAD"]:
                k_scale[:] = head_scales[0]
                v_scale[:] = head_scales[1]
            elif desc.smode == P["SMODE_NONE"]:
                k_scale[:] = P["FP32_ONE"]
                v_scale[:] = P["FP32_ONE"]
            attend = attend_matrix(desc, job_pass, bitmaps)
            blocks = (desc.bfmt, k_blocks, v_blocks) if desc.fp4 else None
            state = arith.attention_pass(queries, k_raw, v_raw, k_scale, v_scale, desc.dtype,
                                         desc.smscale, attend, rotation, blocks, bias)
        result.rows.append((job_pass, state))
        _write_pass(desc, job_pass, state, result)


def _write_pass(desc, job_pass, state, result):
    d = desc.head_dim
    for r in np.flatnonzero(job_pass.rows):
        if state.poison[r]:
            result.nonfinite = True
        if desc.opcode == JOB_PARTITION:
            addr = psrec_addr(desc, desc.out_addr, job_pass.partition, job_pass.kvidx, r)
            data = arith.pack_partial_state(state, r)
        else:
            addr = desc.out_addr + row_offset(desc, job_pass.kvidx, r)
            data = arith.output_row(state, r).view(np.uint8)
        result.writes.append((addr, data))
        result.write_ranges.append((addr, addr + data.size - 1))


def _run_merge(desc, regs, mem, result):
    d = desc.head_dim
    rows = np.arange(NUM_ROWS) < desc.tokens * desc.group
    size = psrec_bytes(desc)
    for kvidx in range(desc.kvheads):
        states = []
        for partition in range(desc.part_first, desc.part_first + desc.part_count):
            records = np.zeros((NUM_ROWS, size), dtype=np.uint8)
            for r in np.flatnonzero(rows):
                addr = psrec_addr(desc, desc.aux_addr, partition, kvidx, r)
                records[r] = mem.read(addr, size)
                result.reads.append((P["ERR_PS_READ"], *beat_span(addr, addr + size - 1)))
            states.append(arith.unpack_partial_states(records, d))
        state = states[0]
        for other in states[1:]:
            state = arith.merge_states(state, other)
        job_pass = Pass(kvidx, kvidx, -1, rows, np.zeros(NUM_ROWS, int), np.zeros(NUM_ROWS, int),
                        0, 0)
        result.rows.append((job_pass, state))
        _write_pass(desc, job_pass, state, result)


# RING OF JOBS


def run_ring(descs, regs, mem, first_index=0, faults=()):
    """Runs descriptors in ring order against one memory, applying each job's writes."""
    results = []
    counts = [0] * len(faults)
    for offset, desc_bytes in enumerate(descs):
        result = run_job(desc_bytes, regs, mem, first_index + offset, faults, counts)
        for addr, data in result.writes:
            mem.write(addr, data)
        results.append(result)
    return results
