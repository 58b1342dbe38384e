import hh_model as model
from gen_case import FP8, INT8
from gen_tree_faults import RECORD, WORD, TreeCase, expect_code
from hh_params import P

PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
TOKEN = P["SMODE_TOKEN"]


def scenario_shared_beat_errors(seed):
    """Read errors on bytes that only share a beat with bytes the job needs, each faulted
    job followed by a clean one. The beat is read whole, so each job ends with the read's
    code. A scale beat, a bitmap beat and a K beat that no row needs carry faults too, and
    those jobs must complete."""
    case = TreeCase(seed)
    regs = case.regs
    expected = {}

    def good():
        seq = case.add_sequence(48, 16, FP8, 128, heads=1)
        case.submit(case.job(seq, group=4))

    def faulted(desc, first, last, code, response="SLVERR"):
        case.submit(desc)
        case.fault(first, last, response)
        expected[len(case.descs) - 1] = code
        good()

    def scale(seq, base, index, token):
        return base + seq.pages[index] * regs.scale_stride + 4 * token

    def record(desc):
        return regs.mask_base + RECORD * desc.tindex

    def key(seq, desc, pool, index, token, head=0):
        size = desc.head_dim * model.element_bytes(desc)
        addr = model.page_slice_addr(desc, regs, pool, seq.pages[index], head) + token * size
        return addr, addr + size - 1

    good()

    # BLOCK-TABLE BEATS
    # entries 0 to 2 needed, 3 to 7 faulted
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    faulted(case.job(seq, group=4), seq.bt_addr + 12, seq.bt_addr + 31, P["ERR_BT_READ"])

    # window of 30 at LENGTH 200 needs entries 10 to 12, entry 8 faulted
    seq = case.add_sequence(200, 16, FP8, 128, heads=1)
    faulted(case.job(seq, group=2, window=30), seq.bt_addr + 32, seq.bt_addr + 35,
            P["ERR_BT_READ"], "DECERR")

    # partition 1 of two KV heads over entries 4 to 7, entry 3 faulted
    seq = case.add_sequence(128, 16, FP8, 64, heads=2)
    faulted(case.job(seq, opcode=PARTITION, group=2, kvheads=2, part_pages=4, part_first=1,
                     part_count=1),
            seq.bt_addr + 12, seq.bt_addr + 15, P["ERR_BT_READ"])

    # PER-TOKEN SCALE BEATS
    # LENGTH 44: page 2 holds keys 32 to 43, the K scale of token 13 faulted
    seq = case.add_sequence(44, 16, INT8, 128, heads=1, smode=TOKEN)
    addr = scale(seq, regs.kscale_base, 2, 13)
    faulted(case.job(seq, group=4, smode=TOKEN), addr, addr + 3, P["ERR_K_READ"])

    # window of 5 at LENGTH 48 over pages of 32: tokens 11 to 15 of page 1, token 8 faulted
    seq = case.add_sequence(48, 32, FP8, 128, heads=1, smode=TOKEN)
    addr = scale(seq, regs.vscale_base, 1, 8)
    faulted(case.job(seq, group=8, smode=TOKEN, window=5), addr, addr, P["ERR_V_READ"],
            "DECERR")

    # prefill of tokens 33 to 36 at KV_FIRST 1: keys 32 to 36 of page 2, K scale of key 38
    seq = case.add_sequence(60, 16, INT8, 128, heads=2, smode=TOKEN)
    addr = scale(seq, regs.kscale_base, 2, 16 + 6)
    faulted(case.job(seq, opcode=PREFILL, group=2, tokens=4, qpos=33, kvfirst=1, smode=TOKEN),
            addr, addr + 3, P["ERR_K_READ"])

    # the same window with the V scales of tokens 0 to 7 of page 1 faulted, a beat no row needs
    seq = case.add_sequence(48, 32, FP8, 128, heads=1, smode=TOKEN)
    addr = scale(seq, regs.vscale_base, 1, 0)
    faulted(case.job(seq, group=8, smode=TOKEN, window=5), addr, addr + 31, 0)

    # PER-HEAD SCALE BEAT
    # KV head 1's pair needed, head 0's faulted
    seq = case.add_sequence(48, 16, FP8, 128, heads=2)
    desc = case.job(seq, group=4, kvfirst=1)
    faulted(desc, desc.aux_addr, desc.aux_addr + 7, P["ERR_Q_READ"])

    # BITMAP BEATS
    # nodes 1 and 2, the word of node 0 faulted
    seq = case.add_sequence(60, 16, FP8, 128, heads=1)
    desc = case.tree_job(seq, 12, 49, group=4, tokens=2)
    faulted(desc, record(desc), record(desc) + WORD - 1, P["ERR_MASK_READ"])

    # nodes 2 to 9 of a partition job over two KV heads, the word of node 10 faulted
    seq = case.add_sequence(300, 32, INT8, 128, heads=2, smode=TOKEN)
    desc = case.tree_job(seq, 24, 278, opcode=PARTITION, group=1, tokens=8, kvheads=2,
                         smode=TOKEN, part_pages=5, part_count=2)
    faulted(desc, record(desc) + 10 * WORD, record(desc) + 11 * WORD - 1, P["ERR_MASK_READ"],
            "DECERR")

    # nodes 5 to 8, the word of node 4 faulted
    seq = case.add_sequence(90, 16, FP8, 64, heads=1)
    desc = case.tree_job(seq, 20, 75, group=2, tokens=4)
    faulted(desc, record(desc) + 4 * WORD, record(desc) + 4 * WORD, P["ERR_MASK_READ"])

    # the same nodes with the words of nodes 12 to 15 faulted, a beat no pass reads
    seq = case.add_sequence(90, 16, FP8, 64, heads=1)
    desc = case.tree_job(seq, 20, 75, group=2, tokens=4)
    faulted(desc, record(desc) + 12 * WORD, record(desc) + 16 * WORD - 1, 0)

    # K AND V PAGE BEATS
    # d = 64 with one-byte elements puts two tokens in a 128-byte beat
    # window of 5 at LENGTH 48: keys 43 to 47, the K of key 42 faulted
    seq = case.add_sequence(48, 16, FP8, 64, heads=1)
    desc = case.job(seq, group=4, window=5)
    faulted(desc, *key(seq, desc, regs.kpool_base, 2, 10), P["ERR_K_READ"])

    # the same with INT8, per-token scales and the V of key 42 faulted
    seq = case.add_sequence(48, 16, INT8, 64, heads=1, smode=TOKEN)
    desc = case.job(seq, group=4, window=5, smode=TOKEN)
    faulted(desc, *key(seq, desc, regs.vpool_base, 2, 10), P["ERR_V_READ"], "DECERR")

    # prefill of tokens 40 to 43 at KV_FIRST 1 with a window of 20: keys 21 to 43, so page 1
    # is read from token 5, the V of key 20 faulted
    seq = case.add_sequence(60, 16, INT8, 64, heads=2, smode=TOKEN)
    desc = case.job(seq, opcode=PREFILL, group=2, tokens=4, qpos=40, kvfirst=1, window=20,
                    smode=TOKEN)
    faulted(desc, *key(seq, desc, regs.vpool_base, 1, 4, head=1), P["ERR_V_READ"])

    # decode at LENGTH 47 with key 46 last, the K of token 47 faulted
    seq = case.add_sequence(47, 16, INT8, 64, heads=1)
    desc = case.job(seq, group=8)
    faulted(desc, *key(seq, desc, regs.kpool_base, 2, 15), P["ERR_K_READ"], "DECERR")

    # the same decode over FP8 with the V of token 47 faulted
    seq = case.add_sequence(47, 16, FP8, 64, heads=1)
    desc = case.job(seq, group=8)
    faulted(desc, *key(seq, desc, regs.vpool_base, 2, 15), P["ERR_V_READ"])

    # at d = 128 with FP8 each token has its own beat, so the K of key 42 is never read
    seq = case.add_sequence(48, 16, FP8, 128, heads=1)
    desc = case.job(seq, group=4, window=5)
    faulted(desc, *key(seq, desc, regs.kpool_base, 2, 10), 0)

    case.run()
    for position, code in expected.items():
        expect_code(case, code, [position])
    expect_code(case, 0, [i for i in range(len(case.descs)) if i not in expected])
    return case


SCENARIOS = {
    "shared_beat_errors": (scenario_shared_beat_errors, 85),
}
