#!/usr/bin/env python3
import os
import struct
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import hh_regmap  # noqa: E402

# REGISTERS
ID, VERSION, CTRL, STATUS = 0x000, 0x004, 0x008, 0x00C
IRQ_STATUS, IRQ_ENABLE = 0x010, 0x014
DRING_BASE_LO, DRING_BASE_HI, DRING_SIZE, DRING_HEAD, DRING_TAIL = 0x020, 0x024, 0x028, 0x02C, 0x030
CRING_BASE_LO, CRING_BASE_HI, CRING_SIZE, CRING_PROD, CRING_CONS = 0x040, 0x044, 0x048, 0x04C, 0x050
KPOOL_BASE_LO, KPOOL_BASE_HI, VPOOL_BASE_LO, VPOOL_BASE_HI = 0x060, 0x064, 0x068, 0x06C
POOL_PAGES, PAGE_STRIDE = 0x070, 0x074
KSCALE_BASE_LO, KSCALE_BASE_HI, VSCALE_BASE_LO, VSCALE_BASE_HI = 0x078, 0x07C, 0x080, 0x084
SCALE_STRIDE, WDOG_LIMIT = 0x088, 0x090
MASK_BASE_LO, MASK_BASE_HI = 0x098, 0x09C
OUTST_K, OUTST_V, OUTST_M = 0x0A0, 0x0A4, 0x0A8
CWERR_INDEX, CWERR_WORD0, CWERR_WORD1, CWERR_COUNT = 0x0B0, 0x0B4, 0x0B8, 0x0BC
JOBS_DONE, JOBS_FAILED = 0x0C0, 0x0C4
ROPE_BASE_LO, ROPE_BASE_HI = 0x0C8, 0x0CC
LOGIT_BASE_LO, LOGIT_BASE_HI = 0x0D0, 0x0D4


def spec_reset_values():
    """Reset value of every register, by offset, from the register table of the interface
    specification."""
    values = {register.offset: register.reset for register in hh_regmap.registers()}
    if VERSION not in values or LOGIT_BASE_HI not in values:
        raise SystemExit("interface.rst: register table not found")
    return values


RESET_VALUES = spec_reset_values()
READ_ONLY = [ID, VERSION, STATUS, DRING_TAIL, CRING_PROD, OUTST_K, OUTST_V, OUTST_M,
             CWERR_INDEX, CWERR_WORD0, CWERR_WORD1, CWERR_COUNT, JOBS_DONE, JOBS_FAILED]
# Bits each read-write register keeps. Every other bit reads as zero.
FULL = 0xFFFFFFFF
READ_WRITE = {
    IRQ_ENABLE: 0xF,
    DRING_BASE_LO: FULL & ~0x3F,
    DRING_BASE_HI: 0xFFFF,
    DRING_SIZE: 0xF,
    DRING_HEAD: 0xFFFF,
    CRING_BASE_LO: FULL & ~0x1F,
    CRING_BASE_HI: 0xFFFF,
    CRING_SIZE: 0xF,
    CRING_CONS: 0xFFFF,
    KPOOL_BASE_LO: FULL & ~0xFFF,
    KPOOL_BASE_HI: 0xFFFF,
    VPOOL_BASE_LO: FULL & ~0xFFF,
    VPOOL_BASE_HI: 0xFFFF,
    POOL_PAGES: FULL,
    PAGE_STRIDE: FULL & ~0xFFF,
    KSCALE_BASE_LO: FULL & ~0xFFF,
    KSCALE_BASE_HI: 0xFFFF,
    VSCALE_BASE_LO: FULL & ~0xFFF,
    VSCALE_BASE_HI: 0xFFFF,
    SCALE_STRIDE: FULL & ~0xFF,
    WDOG_LIMIT: FULL,
    MASK_BASE_LO: FULL & ~0xFFF,
    MASK_BASE_HI: 0xFFFF,
    ROPE_BASE_LO: FULL & ~0xFFF,
    ROPE_BASE_HI: 0xFFFF,
    LOGIT_BASE_LO: FULL & ~0xFFF,
    LOGIT_BASE_HI: 0xFFFF,
}
IDLE_ONLY = [DRING_BASE_LO, DRING_BASE_HI, DRING_SIZE, CRING_BASE_LO, CRING_BASE_HI, CRING_SIZE,
             KPOOL_BASE_LO, KPOOL_BASE_HI, VPOOL_BASE_LO, VPOOL_BASE_HI, POOL_PAGES, PAGE_STRIDE,
             KSCALE_BASE_LO, KSCALE_BASE_HI, VSCALE_BASE_LO, VSCALE_BASE_HI, SCALE_STRIDE,
             WDOG_LIMIT, MASK_BASE_LO, MASK_BASE_HI, ROPE_BASE_LO, ROPE_BASE_HI, LOGIT_BASE_LO,
             LOGIT_BASE_HI]
STATUS_IDLE, STATUS_QUIET, STATUS_QUIESCED = 0x1, 0x4, 0x8
IRQ_CMPL, IRQ_JOB_ERR, IRQ_IDLE = 0x1, 0x2, 0x8

# ADDRESS MAP
TOP_TABLE = (1 << 48) - 0x1000  # last 4 KB below 2^48: four frequency records, eight masks
TOP_LOGIT = (1 << 48) - 0x4000  # room for logit records 0 to 3 below 2^48
DRING_BASE = 0x10000
CRING_BASE = 0x20000
KPOOL_BASE = 0x1000000
VPOOL_BASE = 0x2000000
KSCALE_BASE = 0x3000000
VSCALE_BASE = 0x4000000
POOL = 0x100
STRIDE = 0x4000  # one FP8 slice of 16 tokens at d = 128 for 8 KV heads
SCALES = 0x100
BT_ADDR = 0x100000
Q_ADDR = 0x200000
OUT_ADDR = 0x300000
OUT_SPAN = 0x1000
AUX_ADDR = 0x400000
OUT_BYTES = 8 * 128 * 2  # eight rows of d = 128 in BF16
FILL = 0xA5

ERR_DESC_MALFORMED = 0x01
ERR_DESC_READ = 0x02
ERR_WATCHDOG = 0x0A
IRQ_CWERR = 0x4


def desc(opcode=1, dtype=1, smode=1, hd=1, ps=0, fence=0, group=8, tokens=1, kvheads=1,
         length=0, qpos=0, window=0, part_pages=0, part_count=0, part_first=0, tag=0,
         sm_scale=0x3DB504F3, kvfirst=0, bt=BT_ADDR, q=Q_ADDR, out=OUT_ADDR, aux=AUX_ADDR,
         rsvd_bit31=0, tree_size=0, tree_index=0, rope_mode=0, rope_dim=0, rope_index=0,
         bfmt=0, softcap=0, alibi=0, logit_index=0):
    word0 = (opcode | dtype << 4 | smode << 6 | hd << 8 | ps << 10 | fence << 12 | bfmt << 13
             | group << 16 | tokens << 20 | kvheads << 24 | rsvd_bit31 << 31)
    words = [word0, length | rope_mode << 24 | rope_dim << 26, qpos | rope_index << 24,
             window | logit_index << 24, part_pages | part_count << 16, part_first | tag << 16,
             sm_scale, kvfirst | softcap << 6 | alibi << 7 | tree_size << 8 | tree_index << 16]
    return struct.pack("<8I4Q", *words, bt, q, out, aux)


def completion(tag, dindex, code=0, subcode=0):
    word0 = tag | (1 << 16 if code else 0) | code << 24
    word1 = subcode | dindex << 16
    return struct.pack("<2I24x", word0, word1)


def hexbeat(data):
    return data[::-1].hex().upper()


class Case:
    def __init__(self, name):
        self.name = name
        self.settings = []
        self.script = []
        self.mem = {}
        self.expect_mem = {}
        self.expect_cmpl = []

    def put(self, addr, data):
        for offset in range(0, len(data), 32):
            self.mem[addr + offset] = data[offset:offset + 32].ljust(32, b"\0")

    def reg(self, offset, value):
        self.script.append(f"reg {offset:03X} {value:X}")

    def refused(self, offset, value):
        """Register write that must be answered SLVERR."""
        self.script.append(f"reg_refused {offset:03X} {value:X}")

    def expect_reg(self, offset, value, mask=0xFFFFFFFF):
        self.script.append(f"expect_reg {offset:03X} {value:X} {mask:X}")

    def line(self, text):
        self.script.append(text)

    def setup(self, dring_log2, cring_log2, enable=True, irq_enable=0):
        for offset, value in [
            (DRING_BASE_LO, DRING_BASE), (DRING_BASE_HI, 0), (DRING_SIZE, dring_log2),
            (CRING_BASE_LO, CRING_BASE), (CRING_BASE_HI, 0), (CRING_SIZE, cring_log2),
            (KPOOL_BASE_LO, KPOOL_BASE), (KPOOL_BASE_HI, 0),
            (VPOOL_BASE_LO, VPOOL_BASE), (VPOOL_BASE_HI, 0),
            (KSCALE_BASE_LO, KSCALE_BASE), (KSCALE_BASE_HI, 0),
            (VSCALE_BASE_LO, VSCALE_BASE), (VSCALE_BASE_HI, 0),
            (POOL_PAGES, POOL), (PAGE_STRIDE, STRIDE), (SCALE_STRIDE, SCALES),
            (IRQ_ENABLE, irq_enable),
        ]:
            self.reg(offset, value)
        if enable:
            self.reg(CTRL, 1)

    def slot(self, index, data):
        self.put(DRING_BASE + 64 * index, data)

    def zero_output(self, slot):
        """Output block of a length-0 decode job: filled beforehand, zeros expected."""
        addr = OUT_ADDR + OUT_SPAN * slot
        self.put(addr, bytes([FILL]) * OUT_BYTES)
        for offset in range(0, OUT_BYTES, 32):
            self.expect_mem[addr + offset] = bytes(32)

    def expect_nothing(self):
        """A completion entry whose write fails leaves its slot as it was."""
        self.expect_cmpl.append(None)

    def write(self):
        folder = os.path.join(HERE, "cases", self.name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "case.txt"), "w") as handle:
            handle.write("\n".join(self.settings + self.script + ["end"]) + "\n")
        with open(os.path.join(folder, "mem.hex"), "w") as handle:
            for addr in sorted(self.mem):
                handle.write(f"{addr:X} {hexbeat(self.mem[addr])}\n")
        with open(os.path.join(folder, "expect_mem.hex"), "w") as handle:
            for addr in sorted(self.expect_mem):
                handle.write(f"{addr:X} {hexbeat(self.expect_mem[addr])} FFFFFFFF\n")
        with open(os.path.join(folder, "expect_cmpl.hex"), "w") as handle:
            for entry in self.expect_cmpl:
                if entry is None:
                    handle.write(f"{hexbeat(bytes(32))} 00000000\n")
                elif isinstance(entry, tuple):
                    count = f" {entry[2]}" if len(entry) > 2 else ""
                    handle.write(f"{hexbeat(entry[0])} {entry[1]:08X}{count}\n")
                else:
                    handle.write(f"{hexbeat(entry)}\n")


# MALFORMED DESCRIPTORS
# One per parse check, in sub-code order, each failing only its own check.
MALFORMED = [
    (1, dict(opcode=0)),
    (2, dict(dtype=3, bfmt=2)),
    (3, dict(dtype=0, smode=1)),
    (4, dict(hd=3)),
    (5, dict(ps=3)),
    (6, dict(group=9)),
    (7, dict(group=4, tokens=2)),
    (8, dict(kvheads=0)),
    (9, dict(opcode=2, length=0)),
    (10, dict(qpos=1)),
    (11, dict(part_pages=1)),
    (12, dict(q=Q_ADDR + 0x100)),
    (13, dict(bt=BT_ADDR | 1 << 48)),
    (14, dict(kvfirst=8, kvheads=1)),
    (15, dict(smode=2, kvheads=8)),
    (16, dict(rsvd_bit31=1)),
]

# The RoPE checks alone and behind an earlier failing check, with MASK_BASE and
# ROPE_BASE at TOP_TABLE. Merge jobs ignore ROPE_DIM and ROPE_INDEX.
TREE_PREFILL = dict(opcode=2, length=4, qpos=3, tree_size=4)
MERGE = dict(opcode=4, part_count=1)
ROPE_MALFORMED = [
    (23, dict(rope_mode=3)),
    (24, dict(rope_mode=1, rope_dim=3)),
    (25, dict(MERGE, rope_mode=1)),
    (26, dict(rope_mode=2, rope_index=4)),
    (26, dict(TREE_PREFILL, rope_mode=1, rope_dim=2, rope_index=255)),
    (13, dict(rope_mode=1, rope_index=4, bt=BT_ADDR | 1 << 48)),
    (16, dict(rope_mode=3, rsvd_bit31=1)),
    (22, dict(TREE_PREFILL, tree_index=8, rope_mode=1, rope_index=4)),
    (23, dict(MERGE, rope_mode=3)),
    (24, dict(rope_mode=2, rope_dim=3, rope_index=4)),
    (25, dict(MERGE, rope_mode=2, rope_dim=3, rope_index=4)),
]

# The logit checks alone and behind an earlier failing check, with LOGIT_BASE at
# TOP_LOGIT, so that records 0 to 3 end below 2^48 and record 4 at 2^48 + 4 KB. Merge
# jobs ignore LOGIT_INDEX.
LOGIT_MALFORMED = [
    (27, dict(MERGE, softcap=1)),
    (27, dict(MERGE, alibi=1, logit_index=255)),
    (28, dict(softcap=1, logit_index=4)),
    (28, dict(TREE_PREFILL, alibi=1, logit_index=255)),
    (28, dict(opcode=3, part_pages=1, part_count=1, softcap=1, alibi=1, logit_index=4)),
    (13, dict(alibi=1, logit_index=4, bt=BT_ADDR | 1 << 48)),
    (16, dict(softcap=1, logit_index=4, rsvd_bit31=1)),
    (26, dict(rope_mode=2, rope_index=4, softcap=1, logit_index=4)),
    (25, dict(MERGE, rope_mode=1, softcap=1)),
    (18, dict(MERGE, tree_size=2, alibi=1)),
]


def case_reg_reset():
    case = Case("reg_reset")
    case.settings += ["seed 1", "timeout 20000"]
    case.expect_reg(ID, RESET_VALUES[ID])
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIET)
    for offset, value in RESET_VALUES.items():
        case.expect_reg(offset, value)
    case.line("wait 4200")
    case.expect_reg(STATUS, STATUS_IDLE)
    return case


def case_reg_access():
    case = Case("reg_access")
    case.settings += ["seed 2", "timeout 40000"]
    pattern = 0xA5C3_5A3C

    # read-write registers keep their bits
    for offset, bits in READ_WRITE.items():
        case.reg(offset, pattern)
        case.expect_reg(offset, pattern & bits)
        case.reg(offset, ~pattern & FULL)
        case.expect_reg(offset, ~pattern & bits)
        case.reg(offset, 0)
        case.expect_reg(offset, 0)

    # read-only registers ignore writes
    for offset in READ_ONLY:
        case.reg(offset, pattern)
        if offset != STATUS:
            case.expect_reg(offset, RESET_VALUES[offset])
    # the quiet interval may still run
    case.expect_reg(STATUS, STATUS_IDLE, 0x70B)

    # write-one-to-clear with no cause set stays zero
    case.reg(IRQ_STATUS, 0xF)
    case.expect_reg(IRQ_STATUS, 0)

    # unmapped offsets read zero
    for offset in (0x018, 0x01C, 0x034, 0x054, 0x08C, 0x094, 0x0AC, 0x0D8, 0x100, 0xFFC):
        case.reg(offset, pattern)
        case.expect_reg(offset, 0)

    # control bits
    case.reg(CTRL, 0x3)
    case.expect_reg(CTRL, 0x3)
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIESCED, 0x70B)
    case.reg(CTRL, 0)
    case.expect_reg(CTRL, 0)

    # idle-only registers refuse writes while enabled
    case.reg(DRING_BASE_LO, DRING_BASE)
    case.reg(CTRL, 1)
    for offset in IDLE_ONLY:
        case.refused(offset, pattern)
        case.expect_reg(offset, DRING_BASE if offset == DRING_BASE_LO else 0)
    case.reg(CTRL, 0)
    case.reg(DRING_BASE_LO, pattern)
    case.expect_reg(DRING_BASE_LO, pattern & READ_WRITE[DRING_BASE_LO])
    return case


def case_reg_idle_only():
    # Write responses take over 2,000 cycles, so a length-0 job is still in flight when
    # ENABLE is cleared. Idle-only registers refuse writes until its entry is written.
    # The job is a RoPE and logit job whose frequency and logit records end at 2^48
    # exactly, so it passes.
    case = Case("reg_idle_only")
    case.settings += ["seed 15", "lat 100 200 2000 2500", "timeout 100000"]
    case.slot(0, desc(tag=0xA00, rope_mode=2, rope_dim=1, rope_index=3, softcap=1, alibi=1,
                      logit_index=3))
    case.zero_output(0)
    case.expect_cmpl.append(completion(0xA00, 0))
    mask_base = 0x0000_7FFF_F123_4000
    rope_base = TOP_TABLE
    logit_base = TOP_LOGIT
    case.setup(dring_log2=2, cring_log2=2, enable=False)
    case.reg(MASK_BASE_LO, mask_base & FULL | 0xABC)
    case.reg(MASK_BASE_HI, mask_base >> 32 | 0x5A5A_0000)
    case.reg(ROPE_BASE_LO, rope_base & FULL | 0x800)
    case.reg(ROPE_BASE_HI, rope_base >> 32 | 0xA5A5_0000)
    case.expect_reg(MASK_BASE_LO, mask_base & FULL)
    case.expect_reg(MASK_BASE_HI, mask_base >> 32)
    case.expect_reg(ROPE_BASE_LO, rope_base & FULL)
    case.expect_reg(ROPE_BASE_HI, rope_base >> 32)
    case.reg(LOGIT_BASE_LO, logit_base & FULL | 0xFFF)
    case.reg(LOGIT_BASE_HI, logit_base >> 32 | 0xFFFF_0000)
    case.expect_reg(LOGIT_BASE_LO, logit_base & FULL)
    case.expect_reg(LOGIT_BASE_HI, logit_base >> 32)

    # refused while the job is in flight with ENABLE clear
    case.reg(CTRL, 1)
    case.line("submit 1")
    case.line("wait 4600")
    case.reg(CTRL, 0)
    case.expect_reg(STATUS, 0, STATUS_IDLE)
    case.expect_reg(CRING_PROD, 0, 0xFFFF)
    held = {DRING_BASE_LO: DRING_BASE, DRING_SIZE: 2, CRING_BASE_LO: CRING_BASE, CRING_SIZE: 2,
            KPOOL_BASE_LO: KPOOL_BASE, VPOOL_BASE_LO: VPOOL_BASE, POOL_PAGES: POOL,
            PAGE_STRIDE: STRIDE, KSCALE_BASE_LO: KSCALE_BASE, VSCALE_BASE_LO: VSCALE_BASE,
            SCALE_STRIDE: SCALES, MASK_BASE_LO: mask_base & FULL, MASK_BASE_HI: mask_base >> 32,
            ROPE_BASE_LO: rope_base & FULL, ROPE_BASE_HI: rope_base >> 32,
            LOGIT_BASE_LO: logit_base & FULL, LOGIT_BASE_HI: logit_base >> 32}
    for offset in IDLE_ONLY:
        case.refused(offset, ~held.get(offset, 0) & READ_WRITE[offset])
        case.expect_reg(offset, held.get(offset, 0))
    case.expect_reg(STATUS, 0, STATUS_IDLE)
    case.expect_reg(CRING_PROD, 0, 0xFFFF)

    # taken again once idle
    case.line("wait_cmpl 1")
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(MASK_BASE_LO, 0xFFFF_F000)
    case.reg(MASK_BASE_HI, 0xFFFF)
    case.expect_reg(MASK_BASE_LO, 0xFFFF_F000)
    case.expect_reg(MASK_BASE_HI, 0xFFFF)
    case.reg(ROPE_BASE_LO, 0x1234_5000)
    case.reg(ROPE_BASE_HI, 0)
    case.expect_reg(ROPE_BASE_LO, 0x1234_5000)
    case.expect_reg(ROPE_BASE_HI, 0)
    case.reg(LOGIT_BASE_LO, 0x89AB_C000)
    case.reg(LOGIT_BASE_HI, 0x7FFF)
    case.expect_reg(LOGIT_BASE_LO, 0x89AB_C000)
    case.expect_reg(LOGIT_BASE_HI, 0x7FFF)
    case.expect_reg(JOBS_DONE, 1)
    return case


def case_malformed_only():
    case = Case("malformed_only")
    case.settings += ["seed 3", "lat 200 400 200 400", "timeout 200000"]
    case.setup(dring_log2=6, cring_log2=6, enable=False)
    for offset in (MASK_BASE_LO, ROPE_BASE_LO):
        case.reg(offset, TOP_TABLE & FULL)
        case.reg(offset + 4, TOP_TABLE >> 32)
    case.reg(LOGIT_BASE_LO, TOP_LOGIT & FULL)
    case.reg(LOGIT_BASE_HI, TOP_LOGIT >> 32)
    case.reg(CTRL, 1)
    rejected = MALFORMED + ROPE_MALFORMED + LOGIT_MALFORMED
    for index, (subcode, fields) in enumerate(rejected):
        tag = 0x101 + index
        case.slot(index, desc(tag=tag, **fields))
        case.expect_cmpl.append(completion(tag, index, ERR_DESC_MALFORMED, subcode))
    count = len(rejected)
    case.line(f"submit {count}")
    case.line(f"wait_cmpl {count}")
    case.expect_reg(DRING_TAIL, count, 0xFFFF)
    case.expect_reg(CRING_PROD, count, 0xFFFF)
    case.expect_reg(JOBS_DONE, count)
    case.expect_reg(JOBS_FAILED, count)
    case.expect_reg(OUTST_K, 0)
    case.expect_reg(OUTST_V, 0)
    case.expect_reg(OUTST_M, 0)
    return case


# Every job of these cases is either rejected at parse or a decode job of length 0,
# whose rows write zeros, so no arithmetic enters the expected values.
# RoPE fields of the length-0 jobs. A job without a key reads no frequency word, and
# ROPE_DIM and ROPE_INDEX of a job with ROPE_MODE 0 are not checked.
ROPE_ACCEPTED = [dict(), dict(rope_mode=1), dict(rope_mode=2, rope_dim=2, rope_index=255),
                 dict(rope_dim=3, rope_index=0x5A)]


def mixed_ring(case, slots):
    """Fill every slot: length-0 decode jobs in even slots, rejected jobs in odd ones."""
    jobs = []
    for slot in range(slots):
        tag = 0x200 + slot
        if slot % 2 == 0:
            rope = ROPE_ACCEPTED[slot // 2 % len(ROPE_ACCEPTED)]
            case.slot(slot, desc(tag=tag, out=OUT_ADDR + OUT_SPAN * slot, fence=(slot % 8 == 4),
                                 **rope))
            case.zero_output(slot)
            jobs.append((tag, 0, 0))
        else:
            subcode, fields = MALFORMED[slot % len(MALFORMED)]
            case.slot(slot, desc(tag=tag, **fields))
            jobs.append((tag, ERR_DESC_MALFORMED, subcode))
    return jobs


def case_ring_wrap():
    # Four descriptor slots and two completion slots: the rings wrap several times and
    # the completion ring fills while jobs wait.
    case = Case("ring_wrap")
    case.settings += ["seed 4", "lat 100 200 100 200", "timeout 400000"]
    case.setup(dring_log2=2, cring_log2=1)
    jobs = mixed_ring(case, 4)
    total = 0
    for batch in range(5):
        case.line("submit 4")
        for _ in range(2):
            if batch == 0 and total == 0:
                case.line("wait 8000")
                case.expect_reg(CRING_PROD, 2, 0xFFFF)
                case.expect_reg(STATUS, 2 << 8, 0x701)
            total += 2
            case.line(f"wait_cmpl {total}")
        for index in range(total - 4, total):
            tag, code, subcode = jobs[index % 4]
            case.expect_cmpl.append(completion(tag, index, code, subcode))
    case.expect_reg(DRING_TAIL, total, 0xFFFF)
    case.expect_reg(CRING_PROD, total, 0xFFFF)
    case.expect_reg(JOBS_DONE, total)
    case.expect_reg(JOBS_FAILED, total // 2)
    return case


def case_ring_index_wrap():
    # The 16-bit ring indices run through 0xFFFF. Rejected jobs, which read and write
    # nothing but their entry, bring the indices near the wrap. Software then rewrites
    # twelve slots as length-0 decode jobs, which are in flight while TAIL and PROD wrap.
    case = Case("ring_index_wrap")
    case.settings += ["seed 7", "lat 1 4 1 4", "bp 0", "timeout 3000000"]
    case.setup(dring_log2=8, cring_log2=8)
    slots = 256
    rejected = dict(opcode=0, tag=0x5151)
    for slot in range(slots):
        case.slot(slot, desc(**rejected))

    # bulk run up to the wrap, two half rings ahead of the checks
    wrap_start = 0xFFF8
    head = min(slots, wrap_start)
    case.line(f"submit {head}")
    done = 0
    while done < wrap_start:
        done = min(done + slots // 2, wrap_start)
        case.line(f"wait_cmpl {done}")
        if head < wrap_start:
            count = min(slots // 2, wrap_start - head)
            case.line(f"submit {count}")
            head += count
    case.expect_reg(DRING_TAIL, wrap_start, 0xFFFF)
    case.expect_reg(CRING_PROD, wrap_start, 0xFFFF)
    case.expect_reg(STATUS, STATUS_IDLE, 0x701)
    case.expect_cmpl.append((completion(0x5151, 0, ERR_DESC_MALFORMED, 1), 0xFFFFFFFF,
                             wrap_start))

    # length-0 jobs from index 0xFFFA to 0x0005, rejected ones around them
    jobs = []
    for index in range(wrap_start, wrap_start + 16):
        slot = index % slots
        if 0xFFFA <= index <= 0x10005:
            number = index - 0xFFFA
            tag = 0x2000 + number
            data = desc(tag=tag, out=OUT_ADDR + OUT_SPAN * number)
            case.line(f"mem {DRING_BASE + 64 * slot:X} {hexbeat(data[:32])}")
            case.line(f"mem {DRING_BASE + 64 * slot + 32:X} {hexbeat(data[32:])}")
            case.zero_output(number)
            jobs.append(completion(tag, index & 0xFFFF))
        else:
            jobs.append(completion(0x5151, index & 0xFFFF, ERR_DESC_MALFORMED, 1))
    case.expect_cmpl += jobs
    case.line("submit 16")
    case.line(f"wait_cmpl {wrap_start + 16}")
    total = wrap_start + 16
    case.expect_reg(DRING_TAIL, total & 0xFFFF, 0xFFFF)
    case.expect_reg(CRING_PROD, total & 0xFFFF, 0xFFFF)
    case.expect_reg(CRING_CONS, total & 0xFFFF, 0xFFFF)
    case.expect_reg(JOBS_DONE, total)
    case.expect_reg(JOBS_FAILED, total - 12)

    # rejected jobs again from slot 8, past the wrap
    case.line("submit 8")
    case.line(f"wait_cmpl {total + 8}")
    case.expect_cmpl.append((completion(0x5151, total & 0xFFFF, ERR_DESC_MALFORMED, 1),
                             0xFFFFFFFF, 8))
    case.expect_reg(DRING_TAIL, (total + 8) & 0xFFFF, 0xFFFF)
    case.expect_reg(CRING_PROD, (total + 8) & 0xFFFF, 0xFFFF)
    case.expect_reg(JOBS_DONE, total + 8)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def case_cmpl_order():
    # Rejected jobs finish long before the length-0 jobs around them, and every eighth
    # job is fenced: the entries must still follow descriptor order.
    case = Case("cmpl_order")
    case.settings += ["seed 5", "lat 200 400 200 400", "timeout 800000"]
    case.setup(dring_log2=4, cring_log2=5)
    jobs = mixed_ring(case, 16)
    total = 48
    case.line("submit 16")
    head = 16
    done = 0
    while done < total:
        done += 8
        case.line(f"wait_cmpl {done}")
        if head < total:
            case.line("submit 8")
            head += 8
    for index in range(total):
        tag, code, subcode = jobs[index % 16]
        case.expect_cmpl.append(completion(tag, index, code, subcode))
    case.expect_reg(JOBS_DONE, total)
    case.expect_reg(JOBS_FAILED, total // 2)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def case_irq():
    case = Case("irq")
    case.settings += ["seed 6", "lat 100 200 100 200", "timeout 200000"]
    case.setup(dring_log2=2, cring_log2=2, irq_enable=IRQ_CMPL | IRQ_JOB_ERR)
    case.slot(0, desc(tag=0x300))
    case.zero_output(0)
    subcode, fields = MALFORMED[0]
    case.slot(1, desc(tag=0x301, **fields))
    case.slot(2, desc(tag=0x302, out=OUT_ADDR + OUT_SPAN * 2))
    case.zero_output(2)
    case.expect_cmpl += [
        completion(0x300, 0),
        completion(0x301, 1, ERR_DESC_MALFORMED, subcode),
        completion(0x302, 2),
    ]

    # completion cause
    case.line("submit 1")
    case.line("wait_irq")
    case.expect_reg(IRQ_STATUS, IRQ_CMPL, 0xF)
    case.line("wait_cmpl 1")
    case.reg(IRQ_STATUS, IRQ_CMPL)
    case.expect_reg(IRQ_STATUS, 0, 0xF)

    # error cause
    case.line("submit 1")
    case.line("wait_irq")
    case.line("wait_cmpl 2")
    case.expect_reg(IRQ_STATUS, IRQ_CMPL | IRQ_JOB_ERR, 0xF)
    case.reg(IRQ_STATUS, IRQ_JOB_ERR)
    case.expect_reg(IRQ_STATUS, IRQ_CMPL, 0xF)
    case.reg(IRQ_STATUS, IRQ_CMPL)
    case.expect_reg(IRQ_STATUS, 0, 0xF)

    # a cause is recorded while its enable is clear
    case.reg(IRQ_ENABLE, 0)
    case.line("submit 1")
    case.line("wait_cmpl 3")
    case.expect_reg(IRQ_STATUS, IRQ_CMPL, 0xF)
    case.reg(IRQ_ENABLE, IRQ_CMPL)
    case.line("wait_irq")
    case.reg(IRQ_STATUS, 0xF)
    case.expect_reg(IRQ_STATUS, 0, 0xF)
    case.expect_reg(JOBS_DONE, 3)
    case.expect_reg(JOBS_FAILED, 1)
    return case


def case_quiesce():
    # Reads are fast and writes slow, so a job whose descriptor has been read is still
    # in flight a few hundred cycles later.
    case = Case("quiesce")
    case.settings += ["seed 7", "lat 100 200 1000 1500", "timeout 400000"]
    case.setup(dring_log2=3, cring_log2=3, irq_enable=IRQ_IDLE)
    jobs = mixed_ring(case, 8)
    for index in range(8):
        tag, code, subcode = jobs[index]
        case.expect_cmpl.append(completion(tag, index, code, subcode))

    case.line("submit 3")
    case.line("wait_cmpl 3")
    case.reg(CTRL, 0x3)
    case.line("wait_irq")
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIESCED, 0x70F)
    case.expect_reg(IRQ_STATUS, IRQ_IDLE, IRQ_IDLE)
    case.reg(IRQ_STATUS, IRQ_IDLE)

    # no fetch while quiesced
    case.line("submit 3")
    case.line("wait 3000")
    case.expect_reg(DRING_TAIL, 3, 0xFFFF)
    case.expect_reg(CRING_PROD, 3, 0xFFFF)
    case.reg(CTRL, 0x1)
    case.line("wait_cmpl 6")

    # quiesce with jobs in flight, then reset
    case.line("submit 2")
    case.line("wait 600")
    case.reg(CTRL, 0x3)
    case.line("wait_cmpl 8")
    case.line("wait_irq")
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIESCED, 0x70F)
    case.expect_reg(OUTST_M, 0)
    case.line("reset")
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIET, 0x70F)
    case.expect_reg(CTRL, 0)
    case.expect_reg(DRING_TAIL, 0)
    return case


def case_reset_mid():
    # Reset falls while descriptor, query and output traffic of the first jobs is in
    # flight, before any completion can be acknowledged (that takes three memory
    # round trips of at least 200 cycles after the quiet interval). The memory keeps
    # answering, so stale responses arrive in the quiet interval.
    case = Case("reset_mid")
    case.settings += ["seed 8", "lat 200 400 200 400", "timeout 400000"]
    for slot in range(4):
        case.slot(slot, desc(tag=0x400 + slot, out=OUT_ADDR + OUT_SPAN * slot))
        case.zero_output(slot)

    case.setup(dring_log2=2, cring_log2=2)
    case.line("submit 4")
    case.line("wait 4350")
    case.line("reset")

    # first cycle after reset, then every register back at its reset value
    case.expect_reg(ID, RESET_VALUES[ID])
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIET, 0x70F)
    for offset, value in RESET_VALUES.items():
        case.expect_reg(offset, value)

    # a second reset during the quiet interval
    case.line("wait 1000")
    case.line("reset")
    case.reg(DRING_BASE_LO, DRING_BASE)
    case.expect_reg(DRING_BASE_LO, DRING_BASE)

    # the same jobs again after the quiet interval
    case.setup(dring_log2=2, cring_log2=2)
    case.line("submit 4")
    case.line("wait_cmpl 4")
    for slot in range(4):
        case.expect_cmpl.append(completion(0x400 + slot, slot))
    case.expect_reg(JOBS_DONE, 4)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def case_ring_errors():
    # The descriptor read of slot 2 and the completion write of slot 1 are answered
    # SLVERR. Both end only their own job, and the engine goes on.
    case = Case("ring_errors")
    slot2 = DRING_BASE + 2 * 64
    slot1_entry = CRING_BASE + 32
    case.settings += ["seed 9", "lat 100 200 100 200", "timeout 200000",
                      f"err {slot2:X} {slot2 + 63:X} SLVERR R",
                      f"err {slot1_entry:X} {slot1_entry + 31:X} SLVERR W"]
    case.setup(dring_log2=2, cring_log2=2, irq_enable=IRQ_CWERR)
    subcode, fields = MALFORMED[5]
    case.slot(0, desc(tag=0x500))
    case.zero_output(0)
    case.slot(1, desc(tag=0x501, **fields))
    case.slot(2, desc(tag=0x502, out=OUT_ADDR + OUT_SPAN * 2))
    case.slot(3, desc(tag=0x503, out=OUT_ADDR + OUT_SPAN * 3))
    case.zero_output(3)
    case.expect_cmpl.append(completion(0x500, 0))
    case.expect_nothing()
    case.expect_cmpl.append(completion(0, 2, ERR_DESC_READ))
    case.expect_cmpl.append(completion(0x503, 3))

    case.line("submit 4")
    case.line("wait_cmpl 4")
    case.line("wait_irq")
    case.expect_reg(IRQ_STATUS, IRQ_CWERR, IRQ_CWERR)
    case.expect_reg(CWERR_INDEX, 1, 0xFFFF)
    word0, word1 = struct.unpack("<2I", completion(0x501, 1, ERR_DESC_MALFORMED, subcode)[:8])
    case.expect_reg(CWERR_WORD0, word0)
    case.expect_reg(CWERR_WORD1, word1)
    case.expect_reg(CWERR_COUNT, 1)
    case.expect_reg(CRING_PROD, 4, 0xFFFF)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def case_ring_stop():
    # A descriptor ring of size 0 and a clear ENABLE both stop fetches, and the jobs
    # go on once the ring is sized or the engine enabled again.
    case = Case("ring_stop")
    case.settings += ["seed 10", "lat 100 200 100 200", "timeout 200000"]
    case.setup(dring_log2=0, cring_log2=2)
    jobs = mixed_ring(case, 4)
    for index in range(4):
        tag, code, subcode = jobs[index]
        case.expect_cmpl.append(completion(tag, index, code, subcode))

    case.line("submit 2")
    case.line("wait 6000")
    case.expect_reg(DRING_TAIL, 0, 0xFFFF)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(CTRL, 0)
    case.reg(DRING_SIZE, 2)
    case.expect_reg(DRING_SIZE, 2, 0xF)
    case.reg(CTRL, 1)
    case.line("wait_cmpl 2")

    case.reg(CTRL, 0)
    case.line("submit 2")
    case.line("wait 3000")
    case.expect_reg(DRING_TAIL, 2, 0xFFFF)
    case.expect_reg(CRING_PROD, 2, 0xFFFF)
    case.reg(CTRL, 1)
    case.line("wait_cmpl 4")
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def case_drain():
    # The K page of job 0 is answered only after 20,000 cycles (the test list holds the
    # range). The watchdog aborts the job, the engine drains with the burst
    # outstanding, and once it arrives the job completes with its code and job 1 runs.
    case = Case("drain")
    case.settings += ["seed 11", "lat 100 200 100 200", "timeout 200000"]
    page = 5
    case.put(BT_ADDR, struct.pack("<I", page))
    case.slot(0, desc(tag=0x600, length=16))
    case.slot(1, desc(tag=0x601, out=OUT_ADDR + OUT_SPAN))
    case.zero_output(1)
    case.setup(dring_log2=2, cring_log2=2, enable=False)
    case.reg(WDOG_LIMIT, 3000)
    case.reg(CTRL, 1)
    abort = bytearray(completion(0x600, 0, ERR_WATCHDOG))
    case.expect_cmpl.append((bytes(abort), 0xFFFFFFFB))
    case.expect_cmpl.append(completion(0x601, 1))

    case.line("submit 2")
    case.line("wait 12000")
    case.expect_reg(STATUS, 0x2, 0x3)
    case.expect_reg(OUTST_K, 1)
    case.expect_reg(CRING_PROD, 0, 0xFFFF)
    case.line("wait_cmpl 2")
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.expect_reg(OUTST_K, 0)
    case.expect_reg(JOBS_FAILED, 1)
    return case


def case_ring_config():
    # Ring sizes keep four bits, a consumer index ahead of the producer reads as a full
    # ring, the indices run on across a change of ring size, and a completion ring of
    # size 0 stops fetches until it is sized again.
    case = Case("ring_config")
    case.settings += ["seed 12", "lat 100 200 100 200", "timeout 300000"]
    case.slot(0, desc(tag=0x700))
    case.zero_output(0)
    subcode, fields = MALFORMED[3]
    case.slot(1, desc(tag=0x701, **fields))
    case.slot(2, desc(tag=0x702, out=OUT_ADDR + OUT_SPAN * 2))
    case.zero_output(2)
    for slot in (3, 4, 5):
        case.slot(slot, desc(tag=0x700 + slot, out=OUT_ADDR + OUT_SPAN * slot))
        case.zero_output(slot)
    case.expect_cmpl += [
        completion(0x700, 0),
        completion(0x701, 1, ERR_DESC_MALFORMED, subcode),
    ] + [completion(0x700 + index, index) for index in range(2, 6)]

    # size registers keep bits 3:0
    for offset in (DRING_SIZE, CRING_SIZE):
        for value, kept in ((0x10, 0), (0x1F, 0xF), (0x12, 2)):
            case.reg(offset, value)
            case.expect_reg(offset, kept)

    # a descriptor ring size of 16 is size 0, tried after the quiet interval
    case.line("wait 4200")
    case.setup(dring_log2=2, cring_log2=2, enable=False)
    case.reg(DRING_SIZE, 0x10)
    case.reg(CTRL, 1)
    case.line("submit 2")
    case.line("wait 3000")
    case.expect_reg(DRING_TAIL, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(CTRL, 0)
    case.reg(DRING_SIZE, 2)
    case.reg(CTRL, 1)
    case.line("wait_cmpl 2")

    # consumer index one ahead of the producer
    case.reg(CRING_CONS, 3)
    case.line("submit 1")
    case.line("wait 3000")
    case.expect_reg(DRING_TAIL, 3)
    case.expect_reg(CRING_PROD, 2)
    case.expect_reg(STATUS, 1 << 8, 0x70F)
    case.reg(CRING_CONS, 2)
    case.line("wait_cmpl 3")

    # larger rings, same indices
    case.reg(CTRL, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(DRING_SIZE, 3)
    case.reg(CRING_SIZE, 3)
    case.reg(CTRL, 1)
    case.line("submit 3")
    case.line("wait_cmpl 6")
    case.expect_reg(DRING_TAIL, 6)
    case.expect_reg(CRING_PROD, 6)

    # smaller rings, same indices: 6 and 7 sit in slots 0 and 1
    case.reg(CTRL, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(DRING_SIZE, 1)
    case.reg(CRING_SIZE, 1)
    for index in (6, 7):
        data = desc(tag=0x700 + index, out=OUT_ADDR + OUT_SPAN * index)
        slot_addr = DRING_BASE + 64 * (index % 2)
        case.line(f"mem {slot_addr:X} {hexbeat(data[:32])}")
        case.line(f"mem {slot_addr + 32:X} {hexbeat(data[32:])}")
        case.zero_output(index)
        case.expect_cmpl.append(completion(0x700 + index, index))
    case.reg(CTRL, 1)
    case.line("submit 2")
    case.line("wait_cmpl 8")
    case.expect_reg(DRING_TAIL, 8)
    case.expect_reg(CRING_PROD, 8)

    # a completion ring size of 16 is size 0: nothing is fetched and the engine stays
    # idle, so the size can be written again
    case.reg(CTRL, 0)
    case.reg(CRING_SIZE, 0x10)
    case.expect_reg(CRING_SIZE, 0)
    data = desc(tag=0x708, out=OUT_ADDR + OUT_SPAN * 8)
    case.line(f"mem {DRING_BASE:X} {hexbeat(data[:32])}")
    case.line(f"mem {DRING_BASE + 32:X} {hexbeat(data[32:])}")
    case.zero_output(8)
    case.expect_cmpl.append(completion(0x708, 8))
    case.reg(CTRL, 1)
    case.line("submit 1")
    case.line("wait 3000")
    case.expect_reg(DRING_TAIL, 8)
    case.expect_reg(CRING_PROD, 8)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(CTRL, 0)
    case.reg(CRING_SIZE, 1)
    case.expect_reg(CRING_SIZE, 1)
    case.reg(CTRL, 1)
    case.line("wait_cmpl 9")
    case.expect_reg(DRING_TAIL, 9)
    case.expect_reg(CRING_PROD, 9)
    case.line("reset")
    case.expect_reg(STATUS, STATUS_IDLE | STATUS_QUIET)
    case.expect_reg(DRING_TAIL, 0)
    case.expect_reg(CRING_PROD, 0)
    return case


def case_watchdog_charge():
    # Output writes take 3,000 cycles to be answered, and so does the completion write.
    # A length-0 job is charged for its own writes but not for its completion entry,
    # nor while the completion ring is full.
    case = Case("watchdog_charge")
    case.settings += ["seed 13", "lat 1 4 3000 3000", "timeout 200000"]
    case.setup(dring_log2=3, cring_log2=1, enable=False)
    case.slot(0, desc(tag=0x800))
    abort = completion(0x800, 0, ERR_WATCHDOG)
    case.expect_cmpl.append((abort, 0xFFFFFFFB))
    case.slot(1, desc(tag=0x801, out=OUT_ADDR + OUT_SPAN))
    case.zero_output(1)
    case.expect_cmpl.append(completion(0x801, 1))
    subcode, fields = MALFORMED[0]
    for slot in (2, 3):
        case.slot(slot, desc(tag=0x800 + slot, **fields))
        case.expect_cmpl.append(completion(0x800 + slot, slot, ERR_DESC_MALFORMED, subcode))
    case.slot(4, desc(tag=0x804, out=OUT_ADDR + OUT_SPAN * 4))
    case.zero_output(4)
    case.expect_cmpl.append(completion(0x804, 4))

    # output writes outlast the limit
    case.reg(WDOG_LIMIT, 2000)
    case.reg(CTRL, 1)
    case.line("submit 1")
    case.line("wait_cmpl 1")

    # the limit falls between the last output response and the entry's response
    case.reg(CTRL, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(WDOG_LIMIT, 4500)
    case.expect_reg(WDOG_LIMIT, 4500)
    case.reg(CTRL, 1)
    case.line("submit 1")
    case.line("wait_cmpl 2")

    # Two rejected jobs fill the ring. The next job then runs past the limit uncharged.
    case.reg(CTRL, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(WDOG_LIMIT, 2000)
    case.expect_reg(WDOG_LIMIT, 2000)
    case.reg(CTRL, 1)
    case.line("submit 2")
    case.line("wait 8000")
    case.expect_reg(CRING_PROD, 4)
    case.line("submit 1")
    case.line("wait 10000")
    case.expect_reg(CRING_PROD, 4)
    case.expect_reg(STATUS, 1 << 8, 0x70F)
    case.expect_reg(OUTST_M, 0)
    case.line("wait_cmpl 4")
    case.line("wait_cmpl 5")
    case.expect_reg(JOBS_FAILED, 3)
    return case


def case_ring_cons_early():
    # CRING_CONS is written to the entry's index + 1 after the entry's AW and long
    # before its write response, which takes over 2,000 cycles. The entry completes
    # normally. In the later rounds one entry is left unread, so the ring reads full
    # for the second job until the CONS write releases its slot.
    case = Case("ring_cons_early")
    case.settings += ["seed 16", "lat 100 200 2000 2200", "timeout 400000"]
    case.setup(dring_log2=3, cring_log2=1)
    total = 7
    for index in range(total):
        case.slot(index, desc(tag=0xB00 + index, out=OUT_ADDR + OUT_SPAN * index))
        case.zero_output(index)
        case.expect_cmpl.append(completion(0xB00 + index, index))

    # one job at a time
    for index in range(3):
        case.line("submit 1")
        case.line(f"wait_cmpl_aw {index + 1}")
        case.reg(CRING_CONS, index + 1)
        case.expect_reg(CRING_PROD, index)
        case.line(f"wait_cmpl {index + 1}")
        case.expect_reg(CRING_PROD, index + 1)
        case.expect_reg(JOBS_DONE, index + 1)

    # two jobs, the second held by the unread entry
    for index in (3, 5):
        case.reg(CRING_CONS, index - 1)
        case.line("submit 2")
        case.line(f"wait_cmpl_aw {index + 1}")
        case.line("wait 1200")
        case.line(f"expect_cmpl_aw {index + 1}")
        case.reg(CRING_CONS, index + 1)
        case.expect_reg(CRING_PROD, index)
        case.line(f"wait_cmpl {index + 2}")
        case.expect_reg(CRING_PROD, index + 2)
        case.expect_reg(JOBS_DONE, index + 2)

    case.expect_reg(DRING_TAIL, total)
    case.expect_reg(JOBS_FAILED, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def case_ring_cons_rewind():
    # CRING_CONS is rewound to the entry's index - 2 while the entry is in flight, so
    # the ring reads full. Writes take 3,000 cycles to be answered. The entry completes,
    # and no later entry is written until CONS is written back. Two jobs submitted once
    # the entry is answered run their output writes past WDOG_LIMIT as the oldest jobs
    # in flight, and must not be charged while the ring reads full.
    case = Case("ring_cons_rewind")
    case.settings += ["seed 17", "lat 1 4 3000 3000", "timeout 300000"]
    case.setup(dring_log2=2, cring_log2=1)
    case.slot(0, desc(tag=0xC00))
    case.zero_output(0)
    subcode, fields = MALFORMED[0]
    case.slot(1, desc(tag=0xC01, **fields))
    for index in (2, 3):
        case.slot(index, desc(tag=0xC00 + index, out=OUT_ADDR + OUT_SPAN * index))
        case.zero_output(index)
    case.expect_cmpl += [
        completion(0xC00, 0),
        completion(0xC01, 1, ERR_DESC_MALFORMED, subcode),
        completion(0xC02, 2),
        completion(0xC03, 3),
    ]

    # rewound across index 0 for 200 cycles
    case.line("submit 1")
    case.line("wait_cmpl_aw 1")
    case.reg(CRING_CONS, 0xFFFE)
    case.expect_reg(CRING_PROD, 0)
    case.line("wait 200")
    case.reg(CRING_CONS, 1)
    case.expect_reg(CRING_PROD, 0)
    case.line("wait_cmpl 1")
    case.expect_reg(CRING_PROD, 1)
    case.expect_reg(JOBS_DONE, 1)

    # rewound while a rejected job's entry is in flight, then two more jobs
    case.reg(CTRL, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.reg(WDOG_LIMIT, 2000)
    case.reg(CTRL, 1)
    case.line("submit 1")
    case.line("wait_cmpl_aw 2")
    case.reg(CRING_CONS, 0xFFFF)
    case.expect_reg(CRING_PROD, 1)
    case.line("wait 4000")
    case.expect_reg(CRING_PROD, 2)
    case.expect_reg(JOBS_DONE, 2)
    case.line("submit 2")
    case.line("wait 10000")
    case.line("expect_cmpl_aw 2")
    case.expect_reg(CRING_PROD, 2)
    case.expect_reg(JOBS_DONE, 2)
    case.expect_reg(OUTST_M, 0)
    case.expect_reg(STATUS, 2 << 8, 0x70F)

    # reading entry 1 writes CONS back to 2
    case.line("wait_cmpl 2")
    case.line("wait_cmpl 4")
    case.expect_reg(CRING_PROD, 4)
    case.expect_reg(JOBS_DONE, 4)
    case.expect_reg(JOBS_FAILED, 1)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case

def case_reg_overlap():
    # The register checks of reg_access, run with reads that meet their writes in the
    # same and in the following cycles (the test list sets the testbench options).
    case = case_reg_access()
    case.name = "reg_overlap"
    return case


def case_reset_access():
    # A register write and a read of one register wait on the bus through each reset and
    # are taken after it: with the engine idle, inside the quiet interval of the reset
    # before, with descriptor reads in flight, and in that quiet interval again.
    case = Case("reset_access")
    case.settings += ["seed 14", "lat 200 400 200 400", "timeout 400000"]
    for slot in range(4):
        case.slot(slot, desc(tag=0x900 + slot, out=OUT_ADDR + OUT_SPAN * slot))
        case.zero_output(slot)

    case.line(f"reset_access {DRING_BASE_LO:03X} 0 {DRING_BASE:X}")
    case.line(f"reset_access {IRQ_ENABLE:03X} 0 F")
    case.line("wait 4200")

    case.setup(dring_log2=2, cring_log2=2)
    case.line("submit 4")
    case.line("wait 250")
    case.line(f"reset_access {WDOG_LIMIT:03X} 0 1234")
    case.line("wait 300")
    case.line(f"reset_access {KPOOL_BASE_LO:03X} 0 {KPOOL_BASE:X}")

    case.line("wait 4200")
    case.expect_reg(OUTST_M, 0)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    case.setup(dring_log2=2, cring_log2=2)
    case.line("submit 4")
    case.line("wait_cmpl 4")
    for slot in range(4):
        case.expect_cmpl.append(completion(0x900 + slot, slot))
    case.expect_reg(JOBS_DONE, 4)
    case.expect_reg(STATUS, STATUS_IDLE, 0x70F)
    return case


def main():
    for build in (case_reg_reset, case_reg_access, case_reg_idle_only, case_malformed_only,
                  case_ring_wrap,
                  case_ring_index_wrap,
                  case_cmpl_order, case_irq, case_quiesce, case_reset_mid, case_ring_errors,
                  case_ring_stop, case_drain, case_ring_config, case_watchdog_charge,
                  case_ring_cons_early, case_ring_cons_rewind, case_reg_overlap,
                  case_reset_access):
        build().write()


if __name__ == "__main__":
    main()
