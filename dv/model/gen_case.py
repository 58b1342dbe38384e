#!/usr/bin/env python3
import argparse
import dataclasses
import pathlib
import sys

import numpy as np

import hh_fp as fp
import hh_model as model
from hh_desc import HD_CODES, PS_CODES, Descriptor
from hh_mem import Expect, Memory, write_case
from hh_params import P

BF16 = P["DTYPE_BF16"]
FP8 = P["DTYPE_FP8"]
INT8 = P["DTYPE_INT8"]
SENTINEL = 0xA5
GUARD_BYTES = 512

# ADDRESS MAP
DRING_BASE = 0x0000_0001_0000
CRING_BASE = 0x0000_0002_0000
DATA_BASE = 0x0000_0100_0000
KPOOL_BASE = 0x0012_0000_0000
VPOOL_BASE = 0x0034_0000_0000
KSCALE_BASE = 0x0056_0000_0000
VSCALE_BASE = 0x0078_0000_0000


@dataclasses.dataclass
class Sequence:
    length: int
    page_size: int
    dtype: int
    head_dim: int
    heads: int  # absolute KV heads 0 to heads - 1 are stored
    pages: list  # None for the entries of pages that are not stored
    bt_addr: int


class CaseBuilder:
    """Memory image, descriptor ring and expected results of one test case."""

    # Page size that replaces the one of every sequence a scenario adds (the
    # --page_size option), or 0 to keep the scenario's own
    forced_page_size = 0

    def __init__(self, seed, pool_pages=4096, page_stride=256 * 1024, scale_stride=4096,
                 dring_log2=6, cring_log2=6, data_base=DATA_BASE):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.mem = Memory()
        self.regs = model.Regs(dring_base=DRING_BASE, dring_log2=dring_log2,
                               cring_base=CRING_BASE, cring_log2=cring_log2,
                               kpool_base=KPOOL_BASE, vpool_base=VPOOL_BASE,
                               pool_pages=pool_pages, page_stride=page_stride,
                               kscale_base=KSCALE_BASE, vscale_base=VSCALE_BASE,
                               scale_stride=scale_stride)
        self.free_pages = list(self.rng.permutation(pool_pages))
        self.next_addr = data_base
        self.descs = []
        self.faults = []  # (first byte, last byte, response, "R" or "W", N or 0)
        self.guards = []  # (address, bytes) that no job may write
        self.regions = {}  # output region of each descriptor, by id
        self.results = None
        self.lat = (200, 400, 200, 400)
        self.reorder = 1
        self.backpressure = 10
        self.reset_wait = 0  # cycles from submit to a reset in mid-traffic, 0 for none

    # ALLOCATION

    def alloc(self, size, align=512):
        addr = -(-self.next_addr // align) * align
        self.next_addr = addr + size
        return addr

    def alloc_pages(self, count):
        if count > len(self.free_pages):
            raise ValueError("page pool exhausted")
        pages, self.free_pages = self.free_pages[:count], self.free_pages[count:]
        return [int(page) for page in pages]

    def guarded(self, size, align=512):
        """Region followed by a guard that must keep its sentinel bytes."""
        addr = self.alloc(size + GUARD_BYTES, align)
        self.mem.write(addr, np.full(size + GUARD_BYTES, SENTINEL, np.uint8))
        self.guards.append((addr + size, GUARD_BYTES))
        return addr

    # DATA

    def random_elements(self, shape, dtype, spread=1.0):
        if dtype == INT8:
            return self.rng.integers(-127, 128, size=shape).astype(np.float64)
        values = self.rng.standard_normal(shape) * spread
        if dtype == FP8:
            values = values * 64.0
        return values

    def add_sequence(self, length, page_size=16, dtype=FP8, head_dim=128, heads=1,
                     smode=P["SMODE_HEAD"], pages=None, keys=None, values=None, first=0):
        """Pages, block table and per-token scales of one sequence for KV heads 0 to heads - 1.

        Only the pages from the one that holds token first on are stored, and the block-table
        entries before them stay unwritten, so that a window near the end of a long sequence
        needs no more. keys and values, when given, are float arrays [heads, tokens, d]
        encoded to dtype, from the first stored token.
        """
        page_size = self.forced_page_size or page_size
        count = -(-length // page_size)
        skipped = first // page_size
        pages = self.alloc_pages(count - skipped) if pages is None else list(pages)
        bt_addr = self.alloc(max(4 * count, 4), 32)
        self.mem.write_u32(bt_addr + 4 * skipped, np.array(pages, dtype=np.uint32))
        eb = fp.element_bytes(dtype)
        slice_bytes = page_size * head_dim * eb
        stored = length - skipped * page_size
        shape = (heads, len(pages) * page_size, head_dim)
        random_keys = keys is None
        random_values = values is None
        if random_keys:
            keys = self.random_elements(shape, dtype)
        if random_values:
            values = self.random_elements(shape, dtype)
        k_codes = np.zeros(shape, np.uint16 if eb == 2 else np.uint8)
        v_codes = np.zeros_like(k_codes)
        k_codes[:, :keys.shape[1]] = fp.encode_elements(keys, dtype)
        v_codes[:, :values.shape[1]] = fp.encode_elements(values, dtype)
        if random_keys:
            self.sprinkle(k_codes, dtype)
        if random_values:
            self.sprinkle(v_codes, dtype)
        k_codes[:, stored:] = 0
        v_codes[:, stored:] = 0
        for index, page in enumerate(pages):
            if page >= self.regs.pool_pages:
                continue
            tokens = slice(index * page_size, (index + 1) * page_size)
            for head in range(heads):
                offset = page * self.regs.page_stride + head * slice_bytes
                self.mem.write(self.regs.kpool_base + offset, k_codes[head, tokens])
                self.mem.write(self.regs.vpool_base + offset, v_codes[head, tokens])
            if smode == P["SMODE_TOKEN"]:
                for base in (self.regs.kscale_base, self.regs.vscale_base):
                    scales = self.random_scales(heads * page_size)
                    self.mem.write_u32(base + page * self.regs.scale_stride, scales)
        return Sequence(length, page_size, dtype, head_dim, heads, [None] * skipped + pages,
                        bt_addr)

    def place_rope(self, index, steps, high=None):
        """Writes record index of the frequency table, placing the table on first use.
        steps are F_0, F_1, ... (48 bits) and high, when given, bits 63:48 of each word."""
        if not self.regs.rope_base:
            self.regs.rope_base = self.alloc(model.ROPE_RECORD << P["D_ROPE_INDEX_W"], 4096)
        words = np.asarray(steps, dtype=np.uint64)
        if high is not None:
            words = words | (np.asarray(high, dtype=np.uint64) << np.uint64(48))
        addr = self.regs.rope_base + model.ROPE_RECORD * index
        self.mem.write(addr, words.astype("<u8"))
        return addr

    def sprinkle(self, codes, dtype, fraction=0.02):
        """Replaces a few random codes by zeros, subnormals and the extremes of the format."""
        if dtype == FP8:
            special = [0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x08, 0x7E, 0xFE]
        elif dtype == INT8:
            special = [0x00, 0x80, 0x7F, 0x81, 0x01, 0xFF]
        else:
            special = [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x3F80, 0xBF80]
        mask = self.rng.random(codes.shape) < fraction
        codes[mask] = self.rng.choice(special, size=int(mask.sum()))

    def random_scales(self, count, low=-6.0, high=-2.0):
        exponents = self.rng.uniform(low, high, size=count)
        return fp.f32_bits(np.exp2(exponents).astype(np.float32))

    def add_queries(self, rows, head_dim, scale=1.0):
        values = self.rng.standard_normal((rows, head_dim)) * scale
        addr = self.alloc(rows * head_dim * 2, 512)
        self.mem.write(addr, fp.encode_elements(values, BF16))
        return addr

    def add_head_scales(self, heads):
        addr = self.alloc(8 * heads, 32)
        self.mem.write_u32(addr, self.random_scales(2 * heads))
        return addr

    # JOBS

    def job(self, seq, opcode=P["JOB_DECODE"], group=1, tokens=1, kvheads=1, kvfirst=0,
            smode=None, window=0, qpos=0, smscale=None, part_pages=0, part_count=0,
            part_first=0, length=None, q_scale=1.0, fence=0, **fields):
        """Descriptor of an attention job over a sequence, with its queries and outputs."""
        if smode is None:
            smode = P["SMODE_NONE"] if seq.dtype == BF16 else P["SMODE_HEAD"]
        d = seq.head_dim
        rows = kvheads * tokens * group
        if smscale is None:
            smscale = 1.0 / np.sqrt(d) / (64.0 if seq.dtype == FP8 else 1.0)
        desc = Descriptor(opcode=opcode, dtype=seq.dtype, smode=smode, hd=HD_CODES[d],
                          ps=PS_CODES[seq.page_size], fence=fence, group=group,
                          tokens=tokens, kvheads=kvheads, kvfirst=kvfirst,
                          length=seq.length if length is None else length, qpos=qpos,
                          window=window, part_pages=part_pages, part_count=part_count,
                          part_first=part_first, user_tag=int(self.rng.integers(1, 0x10000)),
                          smscale=int(fp.f32_bits(np.float32(smscale))), bt_addr=seq.bt_addr)
        desc.q_addr = self.add_queries(rows, d, q_scale)
        if opcode == P["JOB_PARTITION"]:
            size = (part_first + part_count) * kvheads * 8 * (32 + 4 * d)
        else:
            size = rows * d * 2
        desc.out_addr = self.guarded(size, 512)
        self.regions[id(desc)] = (desc.out_addr, size)
        desc.aux_addr = self.add_head_scales(kvfirst + kvheads) if smode == P[
            "SMODE_HEAD"] else self.alloc(32, 32)
        for name, value in fields.items():
            setattr(desc, name, value)
        return desc

    def merge_job(self, partition_desc):
        """Merge of a partition job's records, at the partition job's G and T."""
        d = partition_desc.head_dim
        rows = partition_desc.kvheads * partition_desc.tokens * partition_desc.group
        desc = Descriptor(opcode=P["JOB_MERGE"], dtype=0, smode=0, hd=partition_desc.hd, ps=0,
                          fence=1, group=partition_desc.group, tokens=partition_desc.tokens,
                          kvheads=partition_desc.kvheads, length=0, smscale=0,
                          part_first=partition_desc.part_first,
                          part_count=partition_desc.part_count,
                          user_tag=int(self.rng.integers(1, 0x10000)),
                          aux_addr=partition_desc.out_addr)
        desc.out_addr = self.guarded(rows * d * 2, 512)
        self.regions[id(desc)] = (desc.out_addr, rows * d * 2)
        return desc

    def submit(self, desc):
        self.descs.append(desc)
        return desc

    def fault(self, first, last, response="SLVERR", kind="R", nth=0):
        """Error range. With nth, only the nth read burst that touches it gets the error."""
        self.faults.append((first, last, response, kind, nth))

    # MODEL AND FILES

    def run(self):
        if len(self.descs) > (1 << self.regs.dring_log2):
            raise ValueError("more descriptors than ring slots")
        for index, desc in enumerate(self.descs):
            self.mem.write(self.regs.dring_base + 64 * index, desc.pack())
        image = self.mem.copy()
        faults = [(lo, hi, kind, nth) for lo, hi, _, kind, nth in self.faults]
        packed = [desc.pack() for desc in self.descs]
        self.results = model.run_ring(packed, self.regs, image, 0, faults)
        return self.results

    def expected(self):
        expect = Expect()

        # Slots of a completed job that it does not write keep their sentinel bytes.
        for desc, result in zip(self.descs, self.results):
            addr, size = self.regions.get(id(desc), (0, 0))
            if not result.code and size:
                expect.set(addr, np.full(size, SENTINEL, np.uint8))
        for result in self.results:
            if result.code:
                continue
            for addr, data in result.writes:
                expect.set(addr, data)
        for addr, size in self.guards:
            expect.set(addr, np.full(size, SENTINEL, np.uint8))
        rejected = (P["ERR_DESC_MALFORMED"], P["ERR_DESC_READ"])
        for desc, result in zip(self.descs, self.results):
            addr, size = self.regions.get(id(desc), (0, 0))
            if result.code in rejected and size:
                expect.set(addr, np.full(size, SENTINEL, np.uint8))
            elif result.code:
                for first, last in result.write_ranges:
                    expect.unset(first, last - first + 1)
        return expect

    def script(self, timeout):
        lines = [f"seed {self.seed}", "lat {} {} {} {}".format(*self.lat),
                 f"reorder {self.reorder}", f"bp {self.backpressure}", f"timeout {timeout}"]
        for lo, hi, response, kind, nth in self.faults:
            lines.append(f"err {lo:X} {hi:X} {response} {kind}" + (f" {nth}" if nth else ""))
        setup = [f"reg {offset:03X} {value:X}" for offset, value in self.regs.writes()]
        setup.append(f"reg {P['REG_CTRL']:03X} {1 << P['CTRL_ENABLE_BIT']:X}")
        count = len(self.descs)
        failed = sum(1 for result in self.results if result.code)
        if self.reset_wait:
            # The jobs are cut by the reset and run again from ring index 0, so the
            # expected results are those of one clean run.
            quiet = (1 << P["STATUS_IDLE_BIT"]) | (1 << P["STATUS_QUIET_BIT"])
            lines += setup + [f"submit {count}", f"wait {self.reset_wait}", "reset",
                              f"expect_reg {P['REG_ID']:03X} {P['HH_ID_VALUE']:X} FFFFFFFF",
                              f"expect_reg {P['REG_STATUS']:03X} {quiet:X} 70F"]
        lines += setup
        lines.append(f"submit {count}")
        ring = 1 << self.regs.cring_log2
        lines += [f"wait_cmpl {done}" for done in range(ring, count, ring)]
        lines += [f"wait_cmpl {count}",
                  f"expect_reg {P['REG_DRING_TAIL']:03X} {count:X} FFFF",
                  f"expect_reg {P['REG_CRING_PROD']:03X} {count:X} FFFF",
                  f"expect_reg {P['REG_JOBS_DONE']:03X} {count:X} FFFFFFFF",
                  f"expect_reg {P['REG_JOBS_FAILED']:03X} {failed:X} FFFFFFFF",
                  "end"]
        return lines

    def write(self, folder, timeout=None):
        if self.results is None:
            self.run()
        if timeout is None:
            keys = sum(max(1, desc.length) * max(1, desc.kvheads) * max(1, desc.part_count)
                       for desc in self.descs)
            timeout = 200000 + 8 * keys
        completions = [result.completion() for result in self.results]
        write_case(folder, self.script(timeout), self.mem, self.expected(), completions)


# SCENARIOS


def scenario_decode(dtype):
    def build(seed):
        case = CaseBuilder(seed)
        plans = [(1, 16, 1, 8), (3, 32, 2, 4), (16, 64, 1, 1), (17, 16, 3, 2),
                 (64, 32, 8, 8), (1000, 64, 4, 5), (4096, 16, 1, 8)]
        for length, page_size, kvheads, group in plans:
            seq = case.add_sequence(length, page_size, dtype, 128, heads=kvheads)
            case.submit(case.job(seq, group=group, kvheads=kvheads))
        return case
    return build


def scenario_decode_heads(seed):
    case = CaseBuilder(seed)
    for kvheads, group in zip(range(1, 9), (8, 7, 6, 5, 4, 3, 2, 1)):
        seq = case.add_sequence(40 + 7 * kvheads, 32, FP8, 128, heads=kvheads + 1,
                                smode=P["SMODE_TOKEN"])
        case.submit(case.job(seq, group=group, kvheads=kvheads, kvfirst=1,
                             smode=P["SMODE_TOKEN"]))
    return case


def scenario_decode_long(seed):
    case = CaseBuilder(seed)
    seq = case.add_sequence(4096, 16, FP8, 128, heads=8)
    case.submit(case.job(seq, group=8, kvheads=8))
    return case


def scenario_decode_16k(seed):
    """A 16K decode over one KV head at G = 8. Scores of a few tenths put most keys in the
    exponential tail once a substream holds a few hundred of them."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(16384, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=8, q_scale=0.3))
    return case


def scenario_split_16k(seed):
    """A 16K context at d = 256 with per-token INT8 scales, split over two partition jobs of
    two partitions each, which write into one record region, and their merge."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(16384, 64, INT8, 256, heads=1, smode=P["SMODE_TOKEN"])
    common = dict(opcode=P["JOB_PARTITION"], group=4, smode=P["SMODE_TOKEN"], part_pages=64,
                  part_count=2, smscale=0.02)
    later = case.job(seq, part_first=2, q_scale=0.3, **common)
    first = case.job(seq, part_first=0, **common)
    first.q_addr = later.q_addr
    first.out_addr = later.out_addr
    case.submit(first)
    case.submit(later)
    merge = case.merge_job(later)
    merge.part_first = 0
    merge.part_count = 4
    case.submit(merge)
    return case


def perf_case(seed, **options):
    """Throughput runs keep reordering and interleaving but no RVALID gaps, which would cap
    the K and V ports below one beat per cycle."""
    case = CaseBuilder(seed, **options)
    case.backpressure = 0
    return case


def scenario_gate_decode(seed):
    """One short FP8 decode over three pages, with short latencies for the gate-level run."""
    case = CaseBuilder(seed)
    case.lat = (20, 60, 20, 60)
    seq = case.add_sequence(40, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=8))
    return case


def scenario_perf_lone(seed):
    case = perf_case(seed)
    seq = case.add_sequence(4096, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=8))
    return case


def scenario_perf_heads(seed):
    case = perf_case(seed)
    seq = case.add_sequence(4096, 16, FP8, 128, heads=8)
    case.submit(case.job(seq, group=8, kvheads=8))
    return case


def scenario_perf_prefill(seed):
    """A 2,048-token causal prefill at G = 1 as 256 jobs of eight tokens."""
    case = perf_case(seed, dring_log2=8, cring_log2=8)
    seq = case.add_sequence(2048, 16, FP8, 128, heads=1)
    for qpos in range(0, 2048, 8):
        case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, qpos=qpos))
    return case


def scenario_perf_stream(seed):
    case = perf_case(seed)
    for _ in range(8):
        seq = case.add_sequence(4096, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=8))
    return case


def scenario_dims(seed):
    case = CaseBuilder(seed)
    for d, dtype in ((64, FP8), (64, BF16), (256, INT8), (256, BF16)):
        seq = case.add_sequence(77, 16, dtype, d, heads=2)
        case.submit(case.job(seq, group=4, kvheads=2))
    seq = case.add_sequence(200, 64, BF16, 256, heads=2)
    case.submit(case.job(seq, group=2, kvheads=2))
    return case


def scenario_prefill(seed):
    case = CaseBuilder(seed)
    seq = case.add_sequence(300, 32, FP8, 128, heads=2)
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, kvheads=2, qpos=0))
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=2, tokens=4, kvheads=2, qpos=150))
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, kvheads=1, qpos=292,
                         window=40))
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=4, tokens=2, kvheads=2, qpos=200,
                         window=1))
    return case


def scenario_window(seed):
    case = CaseBuilder(seed)
    seq = case.add_sequence(500, 16, INT8, 128, heads=1)
    case.submit(case.job(seq, group=8, window=33))
    # Partitions before the window hold no key of any row and write empty states.
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=8, window=33,
                                part_pages=4, part_count=8, part_first=0))
    case.submit(case.merge_job(part))
    return case


def scenario_partition(seed):
    case = CaseBuilder(seed)
    seq = case.add_sequence(1000, 16, FP8, 128, heads=2)
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=4, kvheads=2,
                                part_pages=16, part_count=4, part_first=0))
    case.submit(case.merge_job(part))
    decode = case.submit(case.job(seq, group=4, kvheads=2))
    decode.q_addr = part.q_addr
    decode.aux_addr = part.aux_addr
    return case


def scenario_partition_wide(seed):
    """Partitions from PART_FIRST = 3 at d = 256 and 64, records across 4 KB boundaries."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(700, 32, BF16, 256, heads=3)
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=8, kvheads=2, kvfirst=1,
                                part_pages=5, part_count=3, part_first=2))
    case.submit(case.merge_job(part))
    seq = case.add_sequence(333, 16, INT8, 64, heads=1, smode=P["SMODE_TOKEN"])
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=3, smode=P["SMODE_TOKEN"],
                                part_pages=7, part_count=2, part_first=1))
    case.submit(case.merge_job(part))
    return case


def scenario_merge_group1(seed):
    """Merges of several KV heads at G = 1, where a head's records sit 8 rows apart."""
    case = CaseBuilder(seed)
    for kvheads, page_size, length, part_pages, part_count, smode in (
            (3, 64, 33, 1, 1, P["SMODE_TOKEN"]), (2, 16, 64, 2, 2, P["SMODE_HEAD"]),
            (4, 32, 150, 2, 3, P["SMODE_HEAD"])):
        seq = case.add_sequence(length, page_size, FP8, 128, heads=kvheads, smode=smode)
        part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=1, kvheads=kvheads,
                                    smode=smode, part_pages=part_pages, part_count=part_count))
        case.submit(case.merge_job(part))
    return case


def scenario_decode_group1(seed):
    """Short decodes at G = 1 over many KV heads, so that the passes' writes follow closely."""
    case = CaseBuilder(seed)
    for length, kvheads, dtype in ((1, 8, FP8), (3, 6, INT8), (17, 8, BF16), (40, 5, FP8)):
        seq = case.add_sequence(length, 16, dtype, 128, heads=kvheads)
        case.submit(case.job(seq, group=1, kvheads=kvheads))
    part_seq = case.add_sequence(20, 16, FP8, 64, heads=4)
    part = case.submit(case.job(part_seq, opcode=P["JOB_PARTITION"], group=1, kvheads=4,
                                part_pages=1, part_count=2))
    case.submit(case.merge_job(part))
    return case


def scenario_bank_empty_pass(seed):
    """A pass with no key between loaded passes, so that its END must free only its own bank."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(4096, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=8, kvheads=1))
    seq = case.add_sequence(768, 16, FP8, 128, heads=2)
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=4, kvheads=2, window=400,
                                part_pages=16, part_count=3, part_first=0))
    case.submit(case.merge_job(part))
    return case


def scenario_short_lengths(seed):
    """Lengths 1, 3 and 17 at every head dimension, against page size and substream count."""
    case = CaseBuilder(seed)
    for d in (64, 128, 256):
        for length, page_size, dtype in ((1, 16, FP8), (3, 32, BF16), (17, 16, INT8)):
            seq = case.add_sequence(length, page_size, dtype, d, heads=1)
            case.submit(case.job(seq, group=4))
    return case


def scenario_zero_length(seed):
    case = CaseBuilder(seed)
    seq = case.add_sequence(16, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=8, length=0))
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=2, length=0, part_pages=1,
                                part_count=2))
    case.submit(case.merge_job(part))
    case.submit(case.job(seq, group=8))
    return case


def dr1_values(case, length, d):
    return case.rng.standard_normal((1, length, d))


def scenario_dr1_substream(seed):
    """Keys 0 and 8 score 0, keys 1 to 7 score -1e4, at length 9."""
    case = CaseBuilder(seed)
    d = 128
    targets = np.array([0.0] + [-1.0e4] * 7 + [0.0])
    keys = np.zeros((1, 9, d))
    keys[0, :, 0] = targets
    seq = case.add_sequence(9, 16, BF16, d, heads=1, keys=keys, values=dr1_values(case, 9, d))
    query = np.zeros((1, d))
    query[0, 0] = 1.0
    desc = case.job(seq, group=1, smscale=1.0)
    case.mem.write(desc.q_addr, fp.encode_elements(query, BF16))
    case.submit(desc)
    return case


def scenario_dr1_merge(seed):
    """Scores 40, -MAX and 20 at length 3, one key per substream."""
    case = CaseBuilder(seed)
    d = 128
    keys = np.zeros((1, 3, d))
    keys[0, :, 0] = [40.0 * 2.0 ** -100, -(2.0 ** 100), 20.0 * 2.0 ** -100]
    seq = case.add_sequence(3, 16, BF16, d, heads=1, keys=keys, values=dr1_values(case, 3, d))
    query = np.zeros((1, d))
    query[0, 0] = 2.0 ** 100
    desc = case.job(seq, group=1, smscale=1.0)
    case.mem.write(desc.q_addr, fp.encode_elements(query, BF16))
    case.submit(desc)
    return case


def scenario_score_steps(seed):
    """Consecutive keys far past both saturation bounds, INT8 with large scales."""
    case = CaseBuilder(seed)
    d = 128
    length = 257
    rng = case.rng
    levels = rng.choice([-127.0, 127.0, 0.0, 3.0], size=length)
    keys = np.zeros((1, length, d))
    keys[0, :, :] = levels[:, None]
    seq = case.add_sequence(length, 16, INT8, d, heads=1, keys=keys)
    desc = case.job(seq, group=8, smscale=1.0e3)
    case.submit(desc)
    big = case.job(seq, group=2, smscale=3.0e38)
    case.submit(big)
    return case


def scenario_malformed(seed):
    """One descriptor per parse check, each followed by the engine going on."""
    case = CaseBuilder(seed, page_stride=16 * 1024, scale_stride=256)
    seq = case.add_sequence(40, 16, FP8, 128, heads=2)
    bad = {
        "MAL_OPCODE": dict(opcode=7),
        "MAL_DTYPE": dict(dtype=3, bfmt=2),
        "MAL_SCALE_MODE": dict(smode=0),
        "MAL_HEAD_DIM": dict(hd=3),
        "MAL_PAGE_SIZE": dict(ps=3),
        "MAL_GROUP": dict(group=9),
        "MAL_TOKENS": dict(tokens=2),
        "MAL_KV_HEADS": dict(kvfirst=60, kvheads=5),
        "MAL_LENGTH": dict(opcode=P["JOB_PREFILL"], tokens=2, length=0),
        "MAL_POSITION": dict(qpos=1),
        "MAL_PARTITION": dict(part_count=1),
        "MAL_ALIGN": dict(q_addr=None),
        "MAL_ADDR_RANGE": dict(bt_addr=1 << 48),
        "MAL_SLICE_STRIDE": dict(kvheads=2, kvfirst=7),
        "MAL_SCALE_STRIDE": dict(smode=P["SMODE_TOKEN"], kvheads=1, kvfirst=4),
        "MAL_RESERVED": dict(rsvd7b=1),
    }
    for name, fields in bad.items():
        desc = case.job(seq, group=2)
        if fields.get("q_addr", 0) is None:
            fields = dict(q_addr=desc.q_addr + 32)
        for key, value in fields.items():
            setattr(desc, key, value)
        if model.parse_check(desc, case.regs) != P[name]:
            raise AssertionError(f"{name} descriptor does not fail its own check")
        case.submit(desc)
    # Regions that start below 2^48 and end past it.
    ends = (dict(opcode=P["JOB_PARTITION"], part_pages=1, part_count=1, part_first=1000,
                 kvheads=2, out_addr=(1 << 48) - (1 << 20)),
            dict(kvheads=2, q_addr=(1 << 48) - 512))
    for fields in ends:
        desc = case.job(seq, group=2)
        for key, value in fields.items():
            setattr(desc, key, value)
        if model.parse_check(desc, case.regs) != P["MAL_ADDR_RANGE"]:
            raise AssertionError("region-end descriptor does not fail check 13")
        case.submit(desc)
    case.submit(case.job(seq, group=2))
    return case


def scenario_out_of_pool(seed):
    case = CaseBuilder(seed, pool_pages=1024)
    pages = case.alloc_pages(64)
    bad_pages = list(pages)
    bad_pages[40] = 1024 + 5
    seq_bad = case.add_sequence(64 * 16, 16, FP8, 128, heads=1, pages=bad_pages)
    case.submit(case.job(seq_bad, group=8))
    seq_good = case.add_sequence(200, 16, FP8, 128, heads=1)
    case.submit(case.job(seq_good, group=8))
    bad_first = case.add_sequence(32, 16, FP8, 128, heads=1, pages=[0xFFFFFFFF, 3000])
    case.submit(case.job(bad_first, group=4))
    case.submit(case.job(seq_good, group=4))
    return case


def scenario_out_of_pool_busy(seed):
    """An out-of-pool entry met while the K and V ports hold all 32 bursts (8-beat slices)."""
    case = CaseBuilder(seed, pool_pages=1024)
    pages = case.alloc_pages(200)
    bad_pages = list(pages)
    bad_pages[150] = 1024 + 7
    seq_bad = case.add_sequence(200 * 16, 16, FP8, 64, heads=1, pages=bad_pages)
    case.submit(case.job(seq_bad, group=8))
    seq_good = case.add_sequence(300, 16, FP8, 64, heads=1)
    case.submit(case.job(seq_good, group=8))
    return case


def scenario_read_errors(seed):
    case = CaseBuilder(seed)
    regs = case.regs

    def good():
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=4))

    # Descriptor read
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=4))
    slot = regs.dring_base + 64 * (len(case.descs) - 1)
    case.fault(slot, slot + 63, "DECERR")
    good()

    # Block table
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=4))
    case.fault(seq.bt_addr + 4, seq.bt_addr + 7)
    good()

    # K page and V page
    for pool, response in ((regs.kpool_base, "SLVERR"), (regs.vpool_base, "DECERR")):
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=4))
        addr = pool + seq.pages[2] * regs.page_stride
        case.fault(addr, addr + 127, response)
        good()

    # Queries and per-head scale table
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=4))
    case.fault(desc.q_addr + 256, desc.q_addr + 287)
    good()
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=4))
    case.fault(desc.aux_addr, desc.aux_addr + 7)
    good()

    # Per-token scale arrays
    for base in (regs.kscale_base, regs.vscale_base):
        seq = case.add_sequence(48, 16, INT8, 128, heads=1, smode=P["SMODE_TOKEN"])
        case.submit(case.job(seq, group=4, smode=P["SMODE_TOKEN"]))
        addr = base + seq.pages[1] * regs.scale_stride
        case.fault(addr, addr + 3)
        good()

    # Partial states of a merge, then an output write
    seq = case.add_sequence(96, 16, FP8, 128, heads=1)
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=2, part_pages=2,
                                part_count=3))
    merge = case.submit(case.merge_job(part))
    addr = model.psrec_addr(merge, merge.aux_addr, 1, 0, 1)
    case.fault(addr, addr + 31)
    good()
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=4))
    case.fault(desc.out_addr + 256, desc.out_addr + 511, "SLVERR", "W")
    good()
    return case


def scenario_write_errors(seed):
    """Output write errors on five jobs in a row, so that a tag faults again after reuse."""
    case = CaseBuilder(seed)
    for _ in range(5):
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        desc = case.submit(case.job(seq, group=4))
        case.fault(desc.out_addr + 256, desc.out_addr + 511, "SLVERR", "W")
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=4))
    return case


def scenario_nonfinite(seed):
    case = CaseBuilder(seed)
    d = 128
    nan_fp8 = np.nan

    # NaN key shared by a whole query group
    keys = case.random_elements((1, 40, d), FP8)
    keys[0, 21, 5] = nan_fp8
    seq = case.add_sequence(40, 16, FP8, d, heads=1, keys=keys)
    case.submit(case.job(seq, group=8))

    # NaN value of a key that only some rows of a prefill attend
    values = case.random_elements((1, 64, d), BF16)
    values[0, 60, 100] = np.inf
    seq = case.add_sequence(64, 32, BF16, d, heads=1, values=values)
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], tokens=8, group=1, qpos=56))

    # Non-finite query of one row and a NaN per-head scale of a second KV head
    seq = case.add_sequence(50, 16, INT8, d, heads=2)
    desc = case.job(seq, group=4, kvheads=2)
    case.mem.write(desc.q_addr + 2 * 2 * d + 6, np.array([0x7F80], "<u2"))
    case.mem.write_u32(desc.aux_addr + 8 + 4, [0x7FC00000])
    case.submit(desc)

    # Poisoned partition merged with clean ones
    keys = case.random_elements((1, 96, d), FP8)
    keys[0, 70, 0] = nan_fp8
    seq = case.add_sequence(96, 16, FP8, d, heads=1, keys=keys)
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=2, part_pages=2,
                                part_count=3))
    case.submit(case.merge_job(part))
    return case


def scenario_watchdog(seed):
    case = CaseBuilder(seed)
    case.regs.wdog_limit = 20000
    seq = case.add_sequence(4096, 16, FP8, 128, heads=8)
    case.submit(case.job(seq, group=8, kvheads=8))
    small = case.add_sequence(64, 16, FP8, 128, heads=1)
    case.submit(case.job(small, group=8))
    case.run()
    case.results[0].code = P["ERR_WATCHDOG"]
    return case


def scenario_dr4_late_bt_error(seed):
    """Entry 0 out of the pool while the block-table beats after it come back with SLVERR."""
    case = CaseBuilder(seed, pool_pages=1024)
    case.lat = (400, 400, 200, 400)
    pages = case.alloc_pages(64)
    pages[0] = 1024 + 77
    bad = case.add_sequence(64 * 16, 16, FP8, 128, heads=1, pages=pages)
    case.submit(case.job(bad, group=8))
    case.fault(bad.bt_addr + 32, bad.bt_addr + 4 * 64 - 1)
    for _ in range(4):
        seq = case.add_sequence(300, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=8))
    return case


def scenario_bt_error_second_beat(seed):
    """A block-table read error on entry 8 of 40, the first entry of the second beat."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(640, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=2))
    case.fault(seq.bt_addr + 32, seq.bt_addr + 35)
    seq_good = case.add_sequence(40, 16, FP8, 128, heads=1)
    case.submit(case.job(seq_good, group=4))
    return case


def scenario_bt_error_deep(seed):
    """A block-table read error on entry 150 of 200, with per-token scales."""
    case = CaseBuilder(seed, pool_pages=1024)
    seq = case.add_sequence(200 * 16, 16, INT8, 64, heads=1, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=8, smode=P["SMODE_TOKEN"]))
    case.fault(seq.bt_addr + 4 * 150, seq.bt_addr + 4 * 150 + 3)
    seq_good = case.add_sequence(300, 16, FP8, 64, heads=1)
    case.submit(case.job(seq_good, group=8))
    return case


def scenario_dr6_token_scales(seed):
    """d = 256, FP8, 64-token pages with per-token scales (throughput of the scale reads)."""
    case = perf_case(seed)
    seq = case.add_sequence(4096, 64, FP8, 256, heads=1, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=8, smode=P["SMODE_TOKEN"]))
    return case


def perf_stream_of(seed, page_size, dtype, head_dim, smode):
    """Eight single-KV-head jobs of 4,096 keys at G = 8, back to back."""
    case = perf_case(seed)
    for _ in range(8):
        seq = case.add_sequence(4096, page_size, dtype, head_dim, heads=1, smode=smode)
        case.submit(case.job(seq, group=8, smode=smode))
    return case


def scenario_perf_tok_stream(seed):
    return perf_stream_of(seed, 16, FP8, 128, P["SMODE_TOKEN"])


def scenario_perf_tok_heads(seed):
    case = perf_case(seed)
    seq = case.add_sequence(4096, 16, FP8, 128, heads=8, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=8, kvheads=8, smode=P["SMODE_TOKEN"]))
    return case


def scenario_perf_tok_d256(seed):
    return perf_stream_of(seed, 64, FP8, 256, P["SMODE_TOKEN"])


def scenario_perf_bf16(seed):
    return perf_stream_of(seed, 16, BF16, 128, P["SMODE_NONE"])


def scenario_perf_d256(seed):
    return perf_stream_of(seed, 16, FP8, 256, P["SMODE_HEAD"])


def scenario_dr10_watchdog_fence(seed):
    """Jobs that wait behind a long predecessor or on a fence must not be charged for it."""
    case = CaseBuilder(seed)
    case.regs.wdog_limit = 22000
    seq = case.add_sequence(4096, 16, FP8, 128, heads=3)
    case.submit(case.job(seq, group=8, kvheads=3))
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=8, kvheads=3,
                                part_pages=64, part_count=4))
    case.submit(case.merge_job(part))
    return case


def scenario_reset_decode(seed):
    """Reset of the engine in mid K/V traffic, then the same jobs again."""
    case = CaseBuilder(seed)
    case.reset_wait = 5500
    for _ in range(3):
        seq = case.add_sequence(1000, 16, FP8, 128, heads=2)
        case.submit(case.job(seq, group=8, kvheads=2))
    return case


def random_job(case, rng):
    """One random decode, prefill or partition job and its merge, over a new sequence."""
    d = int(rng.choice([64, 128, 256]))
    dtype = int(rng.choice([FP8, INT8, BF16]))
    page_size = int(rng.choice([16, 32, 64]))
    smode = P["SMODE_NONE"] if dtype == BF16 else int(rng.choice([P["SMODE_HEAD"],
                                                                   P["SMODE_TOKEN"]]))
    kvheads = int(rng.integers(1, 4))
    kvfirst = int(rng.integers(0, 3))
    length = int(rng.choice([1, 2, 5, 16, 33, 100, 257, 600]))
    window = int(rng.choice([0, 0, 1, 7, 50]))
    group = int(rng.integers(1, 9))
    seq = case.add_sequence(length, page_size, dtype, d, heads=kvfirst + kvheads, smode=smode)
    kind = rng.choice(["decode", "prefill", "split"])
    common = dict(group=group, kvheads=kvheads, kvfirst=kvfirst, smode=smode, window=window,
                  smscale=float(rng.uniform(0.01, 0.3)))
    if kind == "prefill":
        tokens = int(rng.integers(1, 8 // group + 1))
        tokens = min(tokens, length)
        qpos = int(rng.integers(0, length - tokens + 1))
        return seq, case.submit(case.job(seq, opcode=P["JOB_PREFILL"], tokens=tokens, qpos=qpos,
                                         **common))
    if kind == "split":
        pages = -(-length // page_size)
        part_pages = int(rng.integers(1, pages + 1))
        count = -(-pages // part_pages)
        part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], part_pages=part_pages,
                                    part_count=count, **common))
        case.submit(case.merge_job(part))
        return seq, part
    return seq, case.submit(case.job(seq, **common))


def scenario_random_mix(seed):
    """Random jobs of every type over shared sequences, with data high in the address space."""
    case = CaseBuilder(seed, data_base=0xFFF0_0000_0000, cring_log2=2)
    for _ in range(10):
        random_job(case, case.rng)
    return case


def scenario_random_nonfinite(seed):
    """Random jobs with NaN and infinite elements, scales and queries here and there."""
    case = CaseBuilder(seed, cring_log2=3)
    rng = case.rng
    regs = case.regs
    for _ in range(10):
        seq, desc = random_job(case, rng)
        d = seq.head_dim
        eb = fp.element_bytes(seq.dtype)
        head = desc.kvfirst + int(rng.integers(0, desc.kvheads))
        position = int(rng.integers(0, seq.length))
        page = seq.pages[position // seq.page_size]
        if rng.random() < 0.5 and seq.dtype != INT8:
            codes = [0x7F80, 0xFF80, 0x7FC0] if seq.dtype == BF16 else [0x7F, 0xFF]
            base = regs.kpool_base if rng.random() < 0.5 else regs.vpool_base
            addr = (base + page * regs.page_stride + head * seq.page_size * d * eb
                    + (position % seq.page_size) * d * eb + int(rng.integers(0, d)) * eb)
            code = int(rng.choice(codes))
            case.mem.write(addr, np.array([code], "<u2" if eb == 2 else "u1"))
        elif rng.random() < 0.5 and desc.smode == P["SMODE_TOKEN"]:
            base = regs.kscale_base if rng.random() < 0.5 else regs.vscale_base
            addr = base + page * regs.scale_stride + (head * seq.page_size
                                                      + position % seq.page_size) * 4
            case.mem.write_u32(addr, [int(rng.choice([0x7F800000, 0xFFC00000]))])
        elif desc.smode == P["SMODE_HEAD"]:
            case.mem.write_u32(desc.aux_addr + 8 * head + 4 * int(rng.integers(0, 2)),
                               [0x7FC00000])
        if rng.random() < 0.2:
            rows = desc.kvheads * desc.tokens * desc.group
            addr = desc.q_addr + int(rng.integers(0, rows)) * 2 * d + 2 * int(rng.integers(0, d))
            case.mem.write(addr, np.array([0xFF80], "<u2"))
        if rng.random() < 0.1:
            desc.smscale = 0x7FC00000
    return case


def scenario_random_faults(seed):
    """Random decodes, about half of them with one fault of a random class."""
    case = CaseBuilder(seed, pool_pages=2048, cring_log2=3)
    rng = case.rng
    regs = case.regs
    classes = ["desc", "bt", "pool", "k", "v", "q", "head_scale", "token_scale", "write"]
    for _ in range(12):
        dtype = int(rng.choice([FP8, INT8, BF16]))
        smode = P["SMODE_NONE"] if dtype == BF16 else int(rng.choice([P["SMODE_HEAD"],
                                                                       P["SMODE_TOKEN"]]))
        page_size = int(rng.choice([16, 32, 64]))
        length = int(rng.integers(1, 600))
        group = int(rng.integers(1, 9))
        window = int(rng.choice([0, 0, 40]))
        pages = -(-length // page_size)
        first_page = max(0, length - window) // page_size if window else 0
        needed = int(rng.integers(first_page, pages))
        kind = rng.choice(classes) if rng.random() < 0.6 else None
        if kind == "head_scale" and smode != P["SMODE_HEAD"]:
            kind = None
        if kind == "token_scale" and smode != P["SMODE_TOKEN"]:
            kind = None
        page_list = case.alloc_pages(pages)
        if kind == "pool":
            page_list[needed] = regs.pool_pages + int(rng.integers(0, 1 << 20))
        seq = case.add_sequence(length, page_size, dtype, 128, heads=2, smode=smode,
                                pages=page_list)
        desc = case.submit(case.job(seq, group=group, kvheads=int(rng.integers(1, 3)),
                                    smode=smode, window=window))
        slot = regs.dring_base + 64 * (len(case.descs) - 1)
        page = page_list[needed]
        lowest = max(0, length - window) if window else 0
        token = max(lowest, needed * page_size) - needed * page_size
        if kind == "desc":
            case.fault(slot, slot + 63, "DECERR")
        elif kind == "bt":
            case.fault(seq.bt_addr + 4 * needed, seq.bt_addr + 4 * needed + 3)
        elif kind in ("k", "v"):
            base = regs.kpool_base if kind == "k" else regs.vpool_base
            addr = base + page * regs.page_stride + token * 128 * fp.element_bytes(dtype)
            case.fault(addr, addr, str(rng.choice(["SLVERR", "DECERR"])))
        elif kind == "q":
            row = int(rng.integers(0, group))
            case.fault(desc.q_addr + 256 * row, desc.q_addr + 256 * row + 31)
        elif kind == "head_scale":
            case.fault(desc.aux_addr, desc.aux_addr + 7)
        elif kind == "token_scale":
            base = rng.choice([regs.kscale_base, regs.vscale_base])
            addr = int(base) + page * regs.scale_stride + token * 4
            case.fault(addr, addr + 3)
        elif kind == "write":
            case.fault(desc.out_addr, desc.out_addr + 31, "SLVERR", "W")
    return case


# FAULT REPORT ORDER


def scenario_write_fault_reuse(seed):
    """Output write errors on every fourth job, so each reuses the tag of the last faulting job.

    Between them run one long decode and two malformed descriptors, which write nothing. The
    faulting job's single write is then often answered right behind the long job's, before
    the long job is done, because responses to one ID return in order.
    """
    case = CaseBuilder(seed, page_stride=64 * 1024)
    case.lat = (200, 400, 50, 1500)
    case.backpressure = 0
    short = case.add_sequence(16, 16, FP8, 64, heads=1)
    long = case.add_sequence(4096, 64, FP8, 64, heads=1)
    for _ in range(6):
        desc = case.submit(case.job(short, group=1, length=0))
        case.fault(desc.out_addr, desc.out_addr + 127, "SLVERR", "W")
        case.submit(case.job(long, group=1))
        for _ in range(2):
            desc = case.job(short, group=1)
            desc.opcode = 7
            case.submit(desc)
    desc = case.submit(case.job(short, group=1, length=0))
    case.fault(desc.out_addr, desc.out_addr + 127, "SLVERR", "W")
    case.submit(case.job(short, group=1))
    return case


SCENARIOS = {
    "decode_fp8": (scenario_decode(FP8), 11),
    "decode_int8": (scenario_decode(INT8), 12),
    "decode_bf16": (scenario_decode(BF16), 13),
    "decode_heads": (scenario_decode_heads, 14),
    "decode_long": (scenario_decode_long, 15),
    "gate_decode": (scenario_gate_decode, 46),
    "perf_lone": (scenario_perf_lone, 29),
    "perf_heads": (scenario_perf_heads, 15),
    "perf_stream": (scenario_perf_stream, 30),
    "perf_prefill": (scenario_perf_prefill, 39),
    "dims": (scenario_dims, 16),
    "prefill": (scenario_prefill, 17),
    "window": (scenario_window, 18),
    "partition": (scenario_partition, 19),
    "zero_length": (scenario_zero_length, 20),
    "short_lengths": (scenario_short_lengths, 45),
    "bank_empty_pass": (scenario_bank_empty_pass, 42),
    "partition_wide": (scenario_partition_wide, 36),
    "merge_group1": (scenario_merge_group1, 37),
    "decode_group1": (scenario_decode_group1, 40),
    "dr1_substream": (scenario_dr1_substream, 21),
    "dr1_merge": (scenario_dr1_merge, 22),
    "score_steps": (scenario_score_steps, 23),
    "malformed": (scenario_malformed, 24),
    "out_of_pool": (scenario_out_of_pool, 25),
    "out_of_pool_busy": (scenario_out_of_pool_busy, 44),
    "read_errors": (scenario_read_errors, 26),
    "nonfinite": (scenario_nonfinite, 27),
    "write_errors": (scenario_write_errors, 43),
    "watchdog": (scenario_watchdog, 28),
    "random_mix": (scenario_random_mix, 31),
    "random_faults": (scenario_random_faults, 38),
    "random_nonfinite": (scenario_random_nonfinite, 41),
    "dr4_late_bt_error": (scenario_dr4_late_bt_error, 32),
    "bt_error_second_beat": (scenario_bt_error_second_beat, 52),
    "bt_error_deep": (scenario_bt_error_deep, 44),
    "dr6_token_scales": (scenario_dr6_token_scales, 33),
    "perf_tok_stream": (scenario_perf_tok_stream, 46),
    "perf_tok_heads": (scenario_perf_tok_heads, 47),
    "perf_tok_d256": (scenario_perf_tok_d256, 48),
    "perf_bf16": (scenario_perf_bf16, 49),
    "perf_d256": (scenario_perf_d256, 50),
    "dr10_watchdog_fence": (scenario_dr10_watchdog_fence, 34),
    "reset_decode": (scenario_reset_decode, 35),
    "write_fault_reuse": (scenario_write_fault_reuse, 50),
}

SCENARIOS.update({
    "decode_16k": (scenario_decode_16k, 46),
    "split_16k": (scenario_split_16k, 47),
})


# SCENARIOS OF THE TOP-LEVEL CHECKS


class PhasedCase(CaseBuilder):
    """Case whose read latency range changes at given cycles of the run."""

    def __init__(self, seed, phases, **options):
        super().__init__(seed, **options)
        self.phases = phases

    def script(self, timeout):
        lines = super().script(timeout)
        phases = [f"latphase {cycle} {low} {high}" for cycle, low, high in self.phases]
        return lines[:2] + phases + lines[2:]


def scenario_latency_drop(seed):
    """Read latency falls from 200-400 to 1-16 cycles in the middle of a 4,096-key pass and
    rises again, twice, with RVALID gaps kept. Phases count from the first K or V beat."""
    case = PhasedCase(seed, [(1800, 1, 16), (3300, 200, 400), (6500, 1, 16), (8000, 200, 400)])
    seq = case.add_sequence(4096, 16, FP8, 128, heads=1)
    case.submit(case.job(seq, group=8))
    seq = case.add_sequence(2000, 32, INT8, 128, heads=2)
    case.submit(case.job(seq, group=4, kvheads=2))
    return case


def scenario_shared_pages(seed):
    """Jobs in flight together over the pages of one sequence, so that each page is read
    once by every job that needs it."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(700, 16, FP8, 128, heads=3)
    case.submit(case.job(seq, group=8, kvheads=3))
    case.submit(case.job(seq, group=4, kvheads=2, kvfirst=1, window=300))
    case.submit(case.job(seq, group=8, kvheads=3, length=450))
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=2, tokens=4, qpos=200, kvheads=2))
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=8, kvheads=3,
                                part_pages=16, part_count=3))
    case.submit(case.job(seq, group=8, kvheads=1, kvfirst=2))
    case.submit(case.merge_job(part))
    return case


def scenario_repeated_page(seed):
    """Block tables that name one page in several entries, each entry read for its own
    tokens: a decode over two KV heads, a partition job whose partitions share the page
    and its merge, and a per-token-scale decode whose two entries name one page."""
    case = CaseBuilder(seed)
    first, second, third = case.alloc_pages(3)
    seq = case.add_sequence(75, 16, FP8, 128, heads=2,
                            pages=[first, second, first, third, first])
    case.submit(case.job(seq, group=8, kvheads=2))
    part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=4, kvheads=2,
                                part_pages=2, part_count=3))
    case.submit(case.merge_job(part))
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=2, tokens=4, qpos=30))
    page = case.alloc_pages(1)[0]
    seq = case.add_sequence(60, 32, INT8, 64, heads=1, smode=P["SMODE_TOKEN"],
                            pages=[page, page])
    case.submit(case.job(seq, group=4, smode=P["SMODE_TOKEN"]))
    return case


SCENARIOS.update({
    "latency_drop": (scenario_latency_drop, 46),
    "shared_pages": (scenario_shared_pages, 47),
    "repeated_page": (scenario_repeated_page, 51),
})


# SCENARIOS OF TREE JOBS
# The scenario files import this one, so it is named before they load, also when it runs
# as the main script.
sys.modules.setdefault("gen_case", sys.modules[__name__])
import gen_tree  # noqa: E402

SCENARIOS.update(gen_tree.SCENARIOS)


# SCENARIOS OF THE PORT CHECKS


def scenario_burst_edge_errors(seed):
    """Read errors on the first beat alone and on the last beat alone of K, V and M bursts,
    SLVERR and DECERR, each job followed by a clean one."""
    case = CaseBuilder(seed)
    regs = case.regs
    responses = ("SLVERR", "DECERR")

    def good():
        seq = case.add_sequence(40, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=4))

    # K and V slices of one burst (16 beats) and of four 2 KB bursts, at the 4 KB boundary
    for number, pool in enumerate((regs.kpool_base, regs.vpool_base)):
        for edge in range(2):
            seq = case.add_sequence(48, 16, FP8, 128, heads=2)
            case.submit(case.job(seq, group=4, kvheads=2))
            addr = pool + seq.pages[1] * regs.page_stride + 2048 + edge * 15 * 128
            case.fault(addr, addr + 127, responses[(number + edge) % 2])
            good()
        for edge in range(2):
            seq = case.add_sequence(40, 16, BF16, 256, heads=1)
            case.submit(case.job(seq, group=2))
            addr = pool + seq.pages[1] * regs.page_stride + 4096 - 128 + edge * 128
            case.fault(addr, addr + 127, responses[edge])
            good()

    # descriptor, one beat of the two
    for edge in range(2):
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=4))
        slot = regs.dring_base + 64 * (len(case.descs) - 1) + 32 * edge
        case.fault(slot, slot + 31, responses[edge])
        good()

    # block table of 40 entries, its first and its last beat
    for edge in range(2):
        seq = case.add_sequence(640, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=2))
        addr = seq.bt_addr + edge * 4 * 32
        case.fault(addr, addr + 31, responses[edge])
        good()

    # queries of four rows
    for edge in range(2):
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        desc = case.submit(case.job(seq, group=4))
        addr = desc.q_addr + edge * (4 * 256 - 32)
        case.fault(addr, addr + 31, responses[edge])
        good()

    # per-token scale runs of a 64-token page (eight beats)
    for edge, base in enumerate((regs.kscale_base, regs.vscale_base)):
        seq = case.add_sequence(150, 64, INT8, 128, heads=1, smode=P["SMODE_TOKEN"])
        case.submit(case.job(seq, group=4, smode=P["SMODE_TOKEN"]))
        addr = base + seq.pages[1] * regs.scale_stride + edge * 7 * 32
        case.fault(addr, addr + 31, responses[edge])
        good()

    # partial-state records of a merge (17 beats each), header and last beat
    for edge in range(2):
        seq = case.add_sequence(96, 16, FP8, 128, heads=1)
        part = case.submit(case.job(seq, opcode=P["JOB_PARTITION"], group=2, part_pages=2,
                                    part_count=3))
        merge = case.submit(case.merge_job(part))
        addr = model.psrec_addr(merge, merge.aux_addr, 1, 0, 1) + edge * (32 + 4 * 128 - 32)
        case.fault(addr, addr + 31, responses[edge])
        good()
    return case


class ResetPortsCase(CaseBuilder):
    """Reset in mid traffic on every port. After the quiet interval nothing may be left
    outstanding, and the jobs then run again from ring index 0."""

    def script(self, timeout):
        lines = super().script(timeout)
        after = lines.index("reset") + 3
        idle = 1 << P["STATUS_IDLE_BIT"]
        checks = [f"wait {P['QUIET_CYCLES'] + 100}",
                  f"expect_reg {P['REG_OUTST_K']:03X} 0 FFFFFFFF",
                  f"expect_reg {P['REG_OUTST_V']:03X} 0 FFFFFFFF",
                  f"expect_reg {P['REG_OUTST_M']:03X} 0 FFFFFFFF",
                  f"expect_reg {P['REG_STATUS']:03X} {idle:X} 70F"]
        return lines[:after] + checks + lines[after:]


def scenario_reset_ports(seed):
    """A long per-token-scale decode keeps K and V beats and M scale reads in flight, and
    the outputs of short decodes ahead of it wait for slow write responses, when the
    engine is reset about 2,300 cycles after the quiet interval of power-on."""
    case = ResetPortsCase(seed)
    case.lat = (200, 400, 1000, 2000)
    case.reset_wait = 6300
    for length in (48, 80, 128):
        seq = case.add_sequence(length, 16, FP8, 128, heads=2)
        case.submit(case.job(seq, group=4, kvheads=2))
    seq = case.add_sequence(3000, 16, FP8, 128, heads=1, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=8, smode=P["SMODE_TOKEN"]))
    for length in (300, 500):
        seq = case.add_sequence(length, 16, FP8, 128, heads=2)
        case.submit(case.job(seq, group=4, kvheads=2))
    return case


def scenario_kv_stall(seed):
    """Short read latency against a slow gate (d = 64 at one byte, so a key is half a beat),
    so that returns meet unread slots and the K and V write queues fill. Slices of 16 beats
    let 32 bursts share the 512-beat buffer, so that every ID can be open at a stall."""
    case = CaseBuilder(seed)
    case.lat = (1, 40, 200, 400)
    case.backpressure = 0
    seq = case.add_sequence(2000, 32, FP8, 64, heads=8)
    case.submit(case.job(seq, group=8, kvheads=8))
    seq = case.add_sequence(1500, 16, INT8, 64, heads=4, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=4, kvheads=4, smode=P["SMODE_TOKEN"]))
    return case


def scenario_kv_stall_errors(seed):
    """The stall of kv_stall with a K error on the last beat of a slice and a V error on the
    first beat of another, each in the middle of a job, and a clean job behind them."""
    case = CaseBuilder(seed)
    case.lat = (1, 40, 200, 400)
    case.backpressure = 0
    regs = case.regs
    slice_bytes = 32 * 64
    for pool, head, response in ((regs.kpool_base, 5, "SLVERR"), (regs.vpool_base, 2, "DECERR")):
        seq = case.add_sequence(2000, 32, FP8, 64, heads=8)
        case.submit(case.job(seq, group=8, kvheads=8))
        addr = pool + seq.pages[40] * regs.page_stride + head * slice_bytes
        if pool == regs.kpool_base:
            addr += slice_bytes - 128
        case.fault(addr, addr + 127, response)
    seq = case.add_sequence(1500, 16, INT8, 64, heads=4, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=4, kvheads=4, smode=P["SMODE_TOKEN"]))
    return case


class StallResetCase(ResetPortsCase):
    """Reset in the first cycle with K or V RREADY low after the usual wait."""

    def script(self, timeout):
        lines = super().script(timeout)
        at = lines.index("reset")
        return lines[:at] + ["wait_stall"] + lines[at:]


def scenario_kv_stall_reset(seed):
    """The stall of kv_stall cut by a reset while RREADY is low, about 1,000 cycles into
    the first job's keys."""
    case = StallResetCase(seed)
    case.lat = (1, 40, 200, 400)
    case.backpressure = 0
    case.reset_wait = 5000
    seq = case.add_sequence(2000, 32, FP8, 64, heads=8)
    case.submit(case.job(seq, group=8, kvheads=8))
    seq = case.add_sequence(1500, 16, INT8, 64, heads=4, smode=P["SMODE_TOKEN"])
    case.submit(case.job(seq, group=4, kvheads=4, smode=P["SMODE_TOKEN"]))
    return case


SCENARIOS.update({
    "burst_edge_errors": (scenario_burst_edge_errors, 52),
    "reset_ports": (scenario_reset_ports, 53),
    "kv_stall": (scenario_kv_stall, 54),
    "kv_stall_errors": (scenario_kv_stall_errors, 60),
    "kv_stall_reset": (scenario_kv_stall_reset, 61),
})


# SCENARIOS OF THE TREE-MASK FAULTS
# The scenario modules import this one, which may be running as the main script.
sys.modules.setdefault("gen_case", sys.modules[__name__])
from gen_tree_faults import SCENARIOS as TREE_FAULT_SCENARIOS  # noqa: E402

SCENARIOS.update(TREE_FAULT_SCENARIOS)

# SCENARIOS OF READ FAULTS ON SHARED BEATS
from gen_beat_faults import SCENARIOS as BEAT_FAULT_SCENARIOS  # noqa: E402

SCENARIOS.update(BEAT_FAULT_SCENARIOS)

# SCENARIOS OF KEY ROTATION
from gen_rope import SCENARIOS as ROPE_SCENARIOS  # noqa: E402

SCENARIOS.update(ROPE_SCENARIOS)

# SCENARIOS OF READS THAT MEET WRITES
from gen_overlap import SCENARIOS as OVERLAP_SCENARIOS  # noqa: E402

SCENARIOS.update(OVERLAP_SCENARIOS)

# SCENARIOS OF FP4 CACHES
from gen_fp4 import SCENARIOS as FP4_SCENARIOS  # noqa: E402
from gen_fp4_faults import SCENARIOS as FP4_FAULT_SCENARIOS  # noqa: E402

SCENARIOS.update(FP4_SCENARIOS)
SCENARIOS.update(FP4_FAULT_SCENARIOS)

# SCENARIOS OF SOFT CAP AND ALIBI
from gen_logit import SCENARIOS as LOGIT_SCENARIOS  # noqa: E402

SCENARIOS.update(LOGIT_SCENARIOS)


def build(name, seed=None):
    builder, default_seed = SCENARIOS[name]
    case = builder(default_seed if seed is None else seed)
    if case.results is None:
        case.run()
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write test cases from the reference model.")
    parser.add_argument("scenarios", nargs="*", help="scenario names (default: all)")
    parser.add_argument("--out", default="build/cases", help="folder of the case folders")
    parser.add_argument("--seed", type=int, help="override the scenario's own seed")
    parser.add_argument("--list", action="store_true", help="list the scenarios")
    parser.add_argument("--page_size", type=int, choices=(16, 32, 64),
                        help="page size of every sequence, in place of the scenario's own")
    args = parser.parse_args(argv)
    CaseBuilder.forced_page_size = args.page_size or 0
    if args.list:
        print("\n".join(SCENARIOS))
        return 0
    names = args.scenarios or list(SCENARIOS)
    for name in names:
        if name not in SCENARIOS:
            print(f"unknown scenario {name}", file=sys.stderr)
            return 2
        case = build(name, args.seed)
        case.write(pathlib.Path(args.out) / name)
        codes = [result.code for result in case.results]
        if len(codes) > 32:
            summary = f"{codes.count(0)} clean, {len(codes) - codes.count(0)} with a code"
        else:
            summary = "codes " + " ".join(f"{code:X}" for code in codes)
        print(f"{name}: {len(codes)} jobs, {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
