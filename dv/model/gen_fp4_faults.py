import hh_fp as fp
import hh_model as model
from gen_case import BF16, FP8, INT8
from gen_fp4 import HEAD, MX, NONE, NV, PARTITION, PREFILL, Fp4Case
from gen_tree_faults import expect_code
from hh_params import P

TOKEN = P["SMODE_TOKEN"]
KSCALE_BASE = 0x0056_0000_0000
HELD_PAGE = 5  # the reset case's first page, whose K scale run the test list holds


def checked(case, desc, name):
    """Submits desc after checking that parse rejects it with check name, or accepts it
    when name is None."""
    found = model.parse_check(desc, case.regs)
    wanted = 0 if name is None else P[name]
    if found != wanted:
        raise AssertionError(f"descriptor meant for {name} gives sub-code {found}")
    return case.submit(desc)


def with_fields(desc, **fields):
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def misaligned(desc, fields):
    """fields with Q_ADDR, OUT_ADDR or AUX_ADDR given as None moved off their alignment."""
    steps = dict(q_addr=32, out_addr=32, aux_addr=8)
    return {key: getattr(desc, key) + steps[key] if value is None and key in steps else value
            for key, value in fields.items()}


def heads_past(case, desc):
    """KV_FIRST + KV_HEADS less the most KV heads that checks 14 and 15 admit, the second
    None for a reserved BLOCK_FMT."""
    heads = desc.kvfirst + desc.kvheads
    slice_heads = case.regs.page_stride // (desc.page_size * desc.head_dim // 2)
    if desc.bfmt not in (MX, NV):
        return heads - slice_heads, None
    run = desc.page_size * fp.block_bytes(desc.head_dim, desc.bfmt)
    return heads - slice_heads, heads - case.regs.scale_stride // run


# PARSE CHECKS


def scenario_fp4_malformed(seed):
    """Checks 2, 3, 14 and 15 for FP4 jobs, each alone and behind an earlier failing check,
    and the FP4 checks hiding later ones. PAGE_STRIDE 128 KB and SCALE_STRIDE 4 KB, so that
    check 15 fails one KV head past its bound in scale modes 0 and 1 while check 14
    holds. Every descriptor is rejected, so the job reads nothing."""
    case = Fp4Case(seed, page_stride=128 * 1024, scale_stride=4096)
    mx = case.add_fp4_sequence(40, 64, MX, 128, heads=1)
    nv = case.add_fp4_sequence(40, 64, NV, 64, heads=1)
    mx256 = case.add_fp4_sequence(40, 64, MX, 256, heads=1)
    plan = [
        # alone
        ("MAL_DTYPE", mx, dict(bfmt=2)),
        ("MAL_DTYPE", nv, dict(bfmt=3)),
        ("MAL_SCALE_MODE", mx, dict(smode=TOKEN)),
        ("MAL_SCALE_MODE", nv, dict(smode=3)),
        ("MAL_SLICE_STRIDE", mx256, dict(kvfirst=16, kvheads=1)),
        ("MAL_SCALE_STRIDE", nv, dict(smode=NONE, kvfirst=16, kvheads=1)),
        ("MAL_SCALE_STRIDE", nv, dict(smode=HEAD, kvfirst=15, kvheads=2)),
        ("MAL_SCALE_STRIDE", mx, dict(smode=HEAD, kvfirst=16, kvheads=1)),
        ("MAL_SCALE_STRIDE", mx, dict(smode=NONE, opcode=PARTITION, part_pages=1,
                                      part_count=1, kvfirst=0, kvheads=17)),

        # behind an earlier check
        ("MAL_OPCODE", mx, dict(opcode=7, bfmt=2)),
        ("MAL_DTYPE", nv, dict(bfmt=3, smode=TOKEN, kvfirst=40)),
        ("MAL_SCALE_MODE", mx, dict(smode=TOKEN, kvfirst=40)),
        ("MAL_KV_HEADS", mx256, dict(kvfirst=60, kvheads=5)),
        ("MAL_ALIGN", nv, dict(q_addr=None, kvfirst=20)),
        ("MAL_SLICE_STRIDE", mx256, dict(kvfirst=20, kvheads=1)),

        # hiding later ones
        ("MAL_SCALE_STRIDE", nv, dict(smode=NONE, kvfirst=16, rsvd0=1)),
        ("MAL_SCALE_STRIDE", mx, dict(kvfirst=16, rope_mode=3)),
        ("MAL_SCALE_STRIDE", nv, dict(kvfirst=16, tsize=70)),
    ]
    for name, seq, fields in plan:
        desc = case.fp4_job(seq, HEAD, group=4)
        if fields.get("q_addr", 0) is None:
            fields = dict(fields, q_addr=desc.q_addr + 32)
        checked(case, with_fields(desc, **fields), name)

    # check 15 one KV head past its bound, behind an earlier check
    for name, seq, smode, fields in (("MAL_ALIGN", nv, NONE, dict(out_addr=None)),
                                     ("MAL_ALIGN", nv, HEAD, dict(aux_addr=None)),
                                     ("MAL_POSITION", mx, NONE, dict(qpos=1)),
                                     ("MAL_PARTITION", mx, HEAD, dict(part_pages=1))):
        desc = case.fp4_job(seq, smode, group=4, kvfirst=16)
        with_fields(desc, **misaligned(desc, fields))
        slice_past, scale_past = heads_past(case, desc)
        if scale_past != 1 or slice_past > 0:
            raise AssertionError("the descriptor is not one KV head past the bound of check 15")
        checked(case, desc, name)
    return case


def scenario_fp4_stride_zero(seed):
    """SCALE_STRIDE left at 0: FP4 jobs in scale modes 0 and 1, with MX and NV (FP-3),
    fail check 15 alone, behind an earlier check and hiding a later one, and are hidden
    behind check 14 one KV head past its bound."""
    case = Fp4Case(seed, scale_stride=0)
    seqs = []
    for bfmt, d in ((MX, 64), (MX, 256), (NV, 128)):
        seq = case.add_fp4_sequence(40, 16, bfmt, d, heads=1)
        seqs.append(seq)
        for smode in (NONE, HEAD):
            checked(case, case.fp4_job(seq, smode, group=8), "MAL_SCALE_STRIDE")
            checked(case, case.fp4_job(seq, smode, opcode=PREFILL, group=2, tokens=4, qpos=3),
                    "MAL_SCALE_STRIDE")
        checked(case, case.fp4_job(seq, HEAD, group=8, rsvd0=1), "MAL_SCALE_STRIDE")
        desc = case.fp4_job(seq, HEAD, group=8)
        checked(case, with_fields(desc, out_addr=desc.out_addr + 32), "MAL_ALIGN")
        checked(case, case.fp4_job(seq, HEAD, group=8, bfmt=2), "MAL_DTYPE")

    # scale mode 0 behind check 12, and check 14 one KV head past its bound in front of 15
    for seq in seqs:
        desc = case.fp4_job(seq, NONE, group=8)
        checked(case, with_fields(desc, out_addr=desc.out_addr + 32), "MAL_ALIGN")
    for bfmt in (MX, NV):
        seq = case.add_fp4_sequence(40, 64, bfmt, 256, heads=1)
        for smode in (NONE, HEAD):
            desc = case.fp4_job(seq, smode, group=8, kvfirst=32)
            if heads_past(case, desc)[0] != 1:
                raise AssertionError("the descriptor is not one KV head past the bound of "
                                     "check 14")
            checked(case, desc, "MAL_SLICE_STRIDE")
    return case


def scenario_fp4_slice_bounds(seed):
    """Check 14 one KV head past its bound while check 15 holds, in scale modes 0 and 1,
    alone and behind an earlier check. At PAGE_STRIDE 64 KB and SCALE_STRIDE 8 KB an MX job
    meets the bound of check 14 at half the KV heads that check 15 admits. Every descriptor
    is rejected, so the job reads nothing."""
    case = Fp4Case(seed, page_stride=64 * 1024, scale_stride=8192)
    wide = case.add_fp4_sequence(40, 64, MX, 256, heads=1)
    narrow = case.add_fp4_sequence(40, 32, MX, 128, heads=1)
    plan = [
        # alone
        ("MAL_SLICE_STRIDE", wide, NONE, 8, 1, {}),
        ("MAL_SLICE_STRIDE", wide, HEAD, 0, 9, {}),
        ("MAL_SLICE_STRIDE", narrow, NONE, 30, 3, {}),
        ("MAL_SLICE_STRIDE", narrow, HEAD, 32, 1, {}),
        ("MAL_SLICE_STRIDE", wide, NONE, 8, 1, dict(opcode=PARTITION, part_pages=1,
                                                    part_count=1)),

        # behind an earlier check
        ("MAL_DTYPE", wide, NONE, 8, 1, dict(bfmt=2)),
        ("MAL_GROUP", narrow, HEAD, 32, 1, dict(group=0)),
        ("MAL_TOKENS", wide, HEAD, 7, 2, dict(tokens=2)),
        ("MAL_ALIGN", wide, NONE, 8, 1, dict(out_addr=None)),
        ("MAL_ALIGN", narrow, HEAD, 31, 2, dict(aux_addr=None)),
    ]
    for name, seq, smode, kvfirst, kvheads, fields in plan:
        desc = case.fp4_job(seq, smode, group=4, kvfirst=kvfirst, kvheads=kvheads)
        with_fields(desc, **misaligned(desc, fields))
        slice_past, scale_past = heads_past(case, desc)
        if slice_past != 1 or (scale_past is not None and scale_past > 0):
            raise AssertionError("the descriptor is not one KV head past the bound of check "
                                 "14 alone")
        checked(case, desc, name)
    return case


def scenario_fp4_parse_edges(seed):
    """Jobs just inside checks 14 and 15 for FP4 (PAGE_STRIDE 64 KB and SCALE_STRIDE 4 KB
    filled exactly) in scale modes 0 and 1, and BLOCK_FMT codes on jobs that ignore them:
    FP8, INT8 and BF16 jobs and a merge job with DTYPE 3. All complete bit-exactly."""
    case = Fp4Case(seed, page_stride=64 * 1024, scale_stride=4096)
    plan = [(MX, 256, 64, 7, 1, NONE), (MX, 128, 16, 62, 2, HEAD), (NV, 128, 64, 6, 2, HEAD),
            (NV, 64, 32, 31, 1, NONE)]
    for bfmt, d, page_size, kvfirst, kvheads, smode in plan:
        heads = kvfirst + kvheads
        blocks = fp.block_bytes(d, bfmt)
        if heads * page_size * blocks != 4096:
            raise AssertionError("the plan does not fill SCALE_STRIDE")
        seq = case.add_fp4_sequence(45, page_size, bfmt, d, heads=heads, gain=1.0)
        checked(case, case.fp4_job(seq, smode, group=8 // kvheads, kvheads=kvheads,
                                   kvfirst=kvfirst), None)
    for dtype, smode, bfmt in ((FP8, HEAD, 3), (INT8, TOKEN, 2), (BF16, NONE, 1)):
        seq = case.add_sequence(50, 16, dtype, 128, heads=2, smode=smode)
        checked(case, case.job(seq, group=4, kvheads=2, smode=smode, bfmt=bfmt), None)
    seq = case.add_fp4_sequence(120, 16, NV, 128, heads=2)
    part = checked(case, case.fp4_job(seq, HEAD, opcode=PARTITION, group=4, kvheads=2,
                                      part_pages=3, part_count=3), None)
    merge = case.merge_job(part)
    checked(case, with_fields(merge, dtype=3, bfmt=3, smode=3), None)
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


# READ FAULTS


def scenario_fp4_read_errors(seed):
    """K and V block-scale reads and FP4 page reads answered SLVERR and DECERR, a fault on
    scale bytes of an unneeded token in a scale beat that a pass reads, and one on a scale
    beat that no pass reads. Each job is followed by a clean one."""
    case = Fp4Case(seed)
    responses = ("SLVERR", "DECERR")
    rng = case.rng

    def good():
        seq = case.add_fp4_sequence(300, 16, NV, 128, heads=1)
        case.submit(case.fp4_job(seq, HEAD, group=8))

    expected = []
    for number, (bfmt, d, smode) in enumerate(((MX, 128, HEAD), (NV, 256, NONE),
                                               (NV, 64, HEAD), (MX, 256, NONE))):
        for side in range(2):
            seq = case.add_fp4_sequence(200, 32, bfmt, d, heads=2)
            case.submit(case.fp4_job(seq, smode, group=4, kvheads=2))
            run = case.scale_run(seq, side, int(rng.integers(0, 6)), int(rng.integers(0, 2)))
            beat = 32 * int(rng.integers(0, fp.block_bytes(d, bfmt)))
            case.fault(run + beat, run + beat + 31, responses[(number + side) % 2])
            expected.append((len(case.descs) - 1, (P["ERR_K_READ"], P["ERR_V_READ"])[side]))
            good()

    # K and V pages of FP4 slices
    for side, pool in enumerate((case.regs.kpool_base, case.regs.vpool_base)):
        seq = case.add_fp4_sequence(100, 16, MX, 64, heads=1)
        case.submit(case.fp4_job(seq, NONE, group=8))
        addr = pool + seq.pages[3] * case.regs.page_stride + 128 * side
        case.fault(addr, addr + 127, responses[side])
        expected.append((len(case.descs) - 1, (P["ERR_K_READ"], P["ERR_V_READ"])[side]))
        good()

    # A window that starts mid beat: the scale bytes of the token before it share a beat
    # with needed ones, and the beat before that is never read.
    for side, code in ((0, P["ERR_K_READ"]), (1, 0)):
        seq = case.add_fp4_sequence(100, 32, NV, 128, heads=1)
        case.submit(case.fp4_job(seq, HEAD, group=8, window=50))
        run = case.scale_run(seq, side, 1, 0)
        token = 50 - 32 - 1 if side == 0 else 8
        case.fault(run + 8 * token, run + 8 * token + 7, "SLVERR")
        expected.append((len(case.descs) - 1, code))
        good()
    case.run()
    codes = dict(expected)
    for position in range(len(case.descs)):
        expect_code(case, codes.get(position, 0), [position])
    return case


def scenario_fp4_scale_runs(seed):
    """Block-scale runs of 1 KB (NV, d = 256, 64-token pages) and 512 bytes (MX, d = 256)
    at SCALE_STRIDE 4,608, so that runs of four KV heads cross 4 KB boundaries and are read
    in bursts on both sides of them."""
    case = Fp4Case(seed, scale_stride=4608)
    for bfmt, smode in ((NV, HEAD), (MX, NONE)):
        seq = case.add_fp4_sequence(2100, 64, bfmt, 256, heads=4)
        case.submit(case.fp4_job(seq, smode, group=2, kvheads=4))
        case.submit(case.fp4_job(seq, smode, opcode=PREFILL, group=1, tokens=8, kvheads=4,
                                 qpos=1500, window=700))
    crossing = 0
    for desc in case.descs:
        blocks = desc.block_bytes
        for page in range(-(-desc.length // desc.page_size)):
            number = int(case.mem.read_u32(desc.bt_addr + 4 * page)[0])
            for head in range(desc.kvheads):
                first = number * 4608 + head * 64 * blocks
                crossing += first // 4096 != (first + 64 * blocks - 1) // 4096
    if crossing < 20:
        raise AssertionError(f"only {crossing} runs cross a 4 KB boundary")
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case



def scenario_fp4_run_lengths(seed):
    """Block-scale runs of every length from 1 to 32 beats: NV decodes at d = 256 over one
    64-token page, whose windows of 2 n keys read the last n beats of the page's run. At
    SCALE_STRIDE 4,608 a run of a page numbered 7 mod 8 ends 512 bytes past a 4 KB boundary,
    so the runs of 17 beats and more are cut there, and the 528 beats of each ring wrap it.
    MX passes at d = 64 start at every quarter of a beat and NV passes at d = 128 at the
    second half."""
    case = Fp4Case(seed, scale_stride=4608)
    crossing = [int(page) for page in case.free_pages if page % 8 == 7]
    cut = 0
    for beats in range(1, 33):
        pages = None
        if beats > 16:
            pages = [crossing.pop()]
            case.free_pages.remove(pages[0])
        seq = case.add_fp4_sequence(64, 64, NV, 256, heads=1, pages=pages)
        case.submit(case.fp4_job(seq, (NONE, HEAD)[beats % 2], group=8, window=2 * beats))
        for side in range(2):
            last = case.scale_run(seq, side, 0, 0) + 64 * 16 - 1
            cut += (last - 32 * beats + 1) // 4096 != last // 4096
    if cut != 32:
        raise AssertionError(f"{cut} runs cross a 4 KB boundary, not the 32 of 17 beats and more")
    for quarter in range(4):
        seq = case.add_fp4_sequence(40, 16, MX, 64, heads=1)
        case.submit(case.fp4_job(seq, (NONE, HEAD)[quarter % 2], group=8, window=20 - quarter))
    seq = case.add_fp4_sequence(40, 16, NV, 128, heads=1)
    case.submit(case.fp4_job(seq, HEAD, group=8, window=19))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case

def scenario_fp4_out_of_pool(seed):
    """An out-of-pool entry in mid FP4 job while the K and V ports hold many bursts (d = 64,
    four-beat slices) and block-scale reads are outstanding, MX and NV, each followed by a
    valid FP4 job."""
    case = Fp4Case(seed, pool_pages=1024)
    for bfmt, smode, bad in ((NV, HEAD, 150), (MX, NONE, 40)):
        pages = case.alloc_pages(200)
        pages[bad] = 1024 + 7
        seq = case.add_fp4_sequence(200 * 16, 16, bfmt, 64, heads=1, pages=pages)
        case.submit(case.fp4_job(seq, smode, group=8))
        good = case.add_fp4_sequence(300, 16, bfmt, 64, heads=1)
        case.submit(case.fp4_job(good, smode, group=8))
    case.run()
    expect_code(case, P["ERR_BT_OUT_OF_POOL"], [0, 2])
    expect_code(case, 0, [1, 3])
    return case


def scenario_fp4_abort_long_runs(seed):
    """NV and MX jobs at d = 256 over 64-token pages and two KV heads (block-scale runs of
    1 KB and 512 bytes) that end early at latencies of 100 to 600 cycles: an out-of-pool
    entry at page 8 to 29, a K and a V page beat answered SLVERR, and a K and a V scale beat
    one to three beats before the end of a run that a 4 KB boundary cuts, answered DECERR.
    A short clean job follows each."""
    case = Fp4Case(seed, scale_stride=4352, pool_pages=2048)
    case.lat = (100, 600, 100, 600)
    rng = case.rng
    regs = case.regs
    expected = []

    def faulty(bfmt, smode, code, pages=None):
        length = 64 * (len(pages) if pages else 30)
        seq = case.add_fp4_sequence(length, 64, bfmt, 256, heads=2, pages=pages)
        case.submit(case.fp4_job(seq, smode, group=4, kvheads=2))
        expected.append((len(case.descs) - 1, code))
        return seq

    def clean(bfmt):
        # Kept short, so that its entry can follow the error entry within 2,000 cycles at
        # latencies of 600 cycles.
        seq = case.add_fp4_sequence(int(rng.integers(8, 49)), 64, bfmt, 256, heads=1)
        case.submit(case.fp4_job(seq, int(rng.choice([NONE, HEAD])), group=8))
        expected.append((len(case.descs) - 1, 0))

    for bfmt in (NV, MX):
        run = 64 * fp.block_bytes(256, bfmt)

        # out of pool in mid job
        pages = case.alloc_pages(40)
        pages[int(rng.integers(8, 30))] = regs.pool_pages + int(rng.integers(0, 1 << 20))
        faulty(bfmt, NONE, P["ERR_BT_OUT_OF_POOL"], pages)
        clean(bfmt)

        # K and V page beats
        for pool, code in ((regs.kpool_base, P["ERR_K_READ"]),
                           (regs.vpool_base, P["ERR_V_READ"])):
            seq = faulty(bfmt, HEAD, code)
            page = seq.pages[int(rng.integers(5, 25))]
            addr = pool + page * regs.page_stride + 128 * int(rng.integers(0, 128))
            case.fault(addr, addr + 127, "SLVERR")
            clean(bfmt)

        # K and V scale beats past a 4 KB cut
        for side, code in ((0, P["ERR_K_READ"]), (1, P["ERR_V_READ"])):
            head = int(rng.integers(0, 2))
            pages = case.alloc_pages(30)
            index = int(rng.integers(5, 25))
            page = next(page for page in case.free_pages
                        if (page * regs.scale_stride + head * run) % 4096 + run > 4096)
            case.free_pages.remove(page)
            pages[index] = int(page)
            seq = faulty(bfmt, (NONE, HEAD)[side], code, pages)
            addr = case.scale_run(seq, side, index, head) + run - 32 * int(rng.integers(1, 4))
            if addr // 4096 == case.scale_run(seq, side, index, head) // 4096:
                raise AssertionError("the faulted scale beat is not past a 4 KB cut")
            case.fault(addr, addr + 31, "DECERR")
            clean(bfmt)
    case.run()
    for position, code in expected:
        expect_code(case, code, [position])
    return case


def scenario_fp4_reset(seed):
    """Reset of the engine while the first FP4 job's first block-scale read is held, then
    the same jobs again. The test list holds every read of the K scale run of page 5 for
    3,000 cycles, so that its answer comes after the reset at 5,500 cycles."""
    case = Fp4Case(seed)
    case.reset_wait = 5500
    case.free_pages.remove(HELD_PAGE)
    pages = [HELD_PAGE] + case.alloc_pages(74)
    seq = case.add_fp4_sequence(1200, 16, MX, 128, heads=2, pages=pages)
    if case.scale_run(seq, 0, 0, 0) != KSCALE_BASE + HELD_PAGE * case.regs.scale_stride:
        raise AssertionError("the held run moved")
    case.submit(case.fp4_job(seq, HEAD, group=8, kvheads=2))
    seq = case.add_fp4_sequence(900, 32, NV, 256, heads=1)
    part = case.submit(case.fp4_job(seq, NONE, opcode=PARTITION, group=4, part_pages=8,
                                    part_count=4))
    case.submit(case.merge_job(part))
    case.submit(case.fp4_job(seq, HEAD, opcode=PREFILL, group=2, tokens=4, qpos=600))
    case.run()
    expect_code(case, 0, range(len(case.descs)))
    return case


SCENARIOS = {
    "fp4_malformed": (scenario_fp4_malformed, 221),
    "fp4_stride_zero": (scenario_fp4_stride_zero, 222),
    "fp4_slice_bounds": (scenario_fp4_slice_bounds, 229),
    "fp4_parse_edges": (scenario_fp4_parse_edges, 223),
    "fp4_read_errors": (scenario_fp4_read_errors, 224),
    "fp4_scale_runs": (scenario_fp4_scale_runs, 225),
    "fp4_run_lengths": (scenario_fp4_run_lengths, 228),
    "fp4_out_of_pool": (scenario_fp4_out_of_pool, 226),
    "fp4_abort_long_runs": (scenario_fp4_abort_long_runs, 267),
    "fp4_reset": (scenario_fp4_reset, 227),
}
