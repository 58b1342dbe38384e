import math
from fractions import Fraction

import numpy as np
import pytest

import accuracy
import gen_pwl_tables
import gen_tanh_table
import hh_arith as arith
import gen_case
import hh_fp as fp
import hh_model as model
from gen_case import BF16, FP8, INT8, CaseBuilder
from hh_desc import Descriptor, pack_completion, unpack_fields, CMPL_FIELDS
from hh_mem import read_case_memory
from hh_params import P


def bits_at(data, lsb, width):
    word = int.from_bytes(bytes(data), "little")
    return (word >> lsb) & ((1 << width) - 1)


def applied(case):
    """Memory after every job's writes, for reading the outputs back by address."""
    for result in case.results:
        for addr, data in result.writes:
            case.mem.write(addr, data)
    return case


# LAYOUTS


def test_descriptor_fields_sit_at_include_positions():
    desc = Descriptor(opcode=3, dtype=2, smode=1, hd=2, ps=1, fence=1, group=5, tokens=1,
                      kvheads=64, length=0xABCDEF, qpos=0x123456, window=0x654321,
                      part_pages=0x1234, part_count=0x5678, part_first=0x9ABC,
                      user_tag=0xDEF0, smscale=0x3E000000, kvfirst=0x2A, tsize=0x55,
                      tindex=0xC3A5, bt_addr=0x1234_5678_9AC0, q_addr=0xFFFF_FFFF_FE00,
                      out_addr=0x8000_0000_0020, aux_addr=0x20)
    data = desc.pack()
    assert data.size == 64
    assert bits_at(data, 0, 4) == 3
    assert bits_at(data, 4, 2) == 2
    assert bits_at(data, 6, 2) == 1
    assert bits_at(data, 8, 2) == 2
    assert bits_at(data, 10, 2) == 1
    assert bits_at(data, 12, 1) == 1
    assert bits_at(data, 16, 4) == 5
    assert bits_at(data, 24, 7) == 64
    assert bits_at(data, 32, 24) == 0xABCDEF
    assert bits_at(data, 64, 24) == 0x123456
    assert bits_at(data, 96, 24) == 0x654321
    assert bits_at(data, 128, 16) == 0x1234
    assert bits_at(data, 144, 16) == 0x5678
    assert bits_at(data, 160, 16) == 0x9ABC
    assert bits_at(data, 176, 16) == 0xDEF0
    assert bits_at(data, 192, 32) == 0x3E000000
    assert bits_at(data, 224, 6) == 0x2A
    assert bits_at(data, 230, 2) == 0
    assert bits_at(data, 232, 7) == 0x55
    assert bits_at(data, 239, 1) == 0
    assert bits_at(data, 240, 16) == 0xC3A5
    assert bits_at(data, 256, 64) == 0x1234_5678_9AC0
    assert bits_at(data, 320, 64) == 0xFFFF_FFFF_FE00
    assert bits_at(data, 384, 64) == 0x8000_0000_0020
    assert bits_at(data, 448, 64) == 0x20
    assert Descriptor.unpack(data) == desc


def test_reserved_bits_of_word_7():
    base = int.from_bytes(bytes(Descriptor().pack()), "little")
    for name, lsb in (("softcap", 230), ("alibi", 231), ("rsvd7b", 239)):
        data = Descriptor(**{name: 1}).pack()
        assert int.from_bytes(bytes(data), "little") ^ base == 1 << lsb
    assert Descriptor(softcap=1, alibi=1).pack()[28] == 0xC0
    assert Descriptor(rsvd7b=1).pack()[29] == 0x80
    assert Descriptor(tsize=0x7F).pack()[29] == 0x7F
    assert bytes(Descriptor(tindex=0xFFFF).pack()[30:32]) == b"\xff\xff"


def test_mask_base_registers_and_version():
    regs = model.Regs(mask_base=0xBEEF_1234_5000)
    writes = dict(regs.writes())
    assert writes[0x098] == 0x1234_5000 and writes[0x09C] == 0xBEEF
    assert model.Regs().mask_base == 0 and dict(model.Regs().writes())[0x098] == 0
    assert model.Regs(mask_base=0x1_0000_0000_0FFF).mask_table == 0
    assert model.VERSION == 0x0001_0004


def test_completion_entry_fields():
    entry = pack_completion(user_tag=0xBEEF, error=1, nonfinite=1, code=0x0A, subcode=0x0E,
                            dindex=0x1234)
    assert entry.size == 32
    assert bits_at(entry, 0, 16) == 0xBEEF
    assert bits_at(entry, 16, 1) == 1
    assert bits_at(entry, 17, 1) == 1
    assert bits_at(entry, 18, 6) == 0
    assert bits_at(entry, 24, 8) == 0x0A
    assert bits_at(entry, 32, 8) == 0x0E
    assert bits_at(entry, 40, 8) == 0
    assert bits_at(entry, 48, 16) == 0x1234
    assert bits_at(entry, 64, 192) == 0
    assert unpack_fields(entry, CMPL_FIELDS)["dindex"] == 0x1234


def test_query_and_output_offsets():
    desc = Descriptor(opcode=P["JOB_PREFILL"], hd=P["HD_64"], group=2, tokens=3, kvheads=4)
    # token t, member g of KV head index k at ((k T + t) G + g) 2 d
    for k in range(4):
        for t in range(3):
            for g in range(2):
                assert model.row_offset(desc, k, t * 2 + g) == ((k * 3 + t) * 2 + g) * 128


def test_partial_state_record_address():
    desc = Descriptor(opcode=P["JOB_PARTITION"], hd=P["HD_128"], kvheads=3)
    assert model.psrec_bytes(desc) == 32 + 512
    assert model.psrec_addr(desc, 0x1000, 2, 1, 5) == 0x1000 + ((2 * 3 + 1) * 8 + 5) * 544


def test_page_and_scale_addresses():
    desc = Descriptor(dtype=BF16, hd=P["HD_256"], ps=P["PS_32"])
    regs = model.Regs(page_stride=0x40000, scale_stride=0x400)
    assert model.slice_bytes(desc) == 32 * 256 * 2
    assert model.page_slice_addr(desc, regs, 0x1000000, 7, 3) == 0x1000000 + 7 * 0x40000 + 3 * 16384
    assert model.token_scale_addr(desc, regs, 0x2000, 5, 2, 9) == 0x2000 + 5 * 0x400 + (64 + 9) * 4


def test_case_memory_round_trip(tmp_path):
    case = gen_case.build("dr1_merge")
    case.write(tmp_path / "case")
    memory = read_case_memory(tmp_path / "case" / "mem.hex")
    for addr, data in case.mem.beats():
        assert np.array_equal(memory.read(addr, 32), data)
    text = (tmp_path / "case" / "case.txt").read_text().splitlines()
    assert text[0] == "seed 22"
    assert text[-1] == "end"
    lines = (tmp_path / "case" / "expect_cmpl.hex").read_text().split()
    assert len(lines[0]) == 64 and lines[1] == "FFFFFFFF"


# NUMBER FORMATS


def test_bf16_rounding_is_nearest_even_and_saturates():
    values = np.array([0x3F808000, 0x3F818000, 0x3F808001, 0x7F7FFFFF, 0xFF7F8000, 0x7F800000,
                       0x7FC12345, 0x80000000], np.uint32)
    expected = [0x3F80, 0x3F82, 0x3F81, 0x7F7F, 0xFF7F, 0x7F7F, 0x7FC0, 0x8000]
    assert list(fp.f32_to_bf16_bits(fp.bits_f32(values))) == expected


def test_element_decode_matches_value():
    for dtype, codes in ((FP8, np.arange(256)), (INT8, np.arange(256)),
                         (BF16, np.arange(0, 65536, 7))):
        sign, mag, exp = fp.decode_element(codes, dtype)
        finite = ~fp.element_nonfinite(codes, dtype)
        value = np.where(sign == 1, -1.0, 1.0) * mag * np.exp2(exp.astype(float))
        with np.errstate(invalid="ignore"):
            assert np.array_equal(value[finite], fp.element_values(codes, dtype)[finite])
        assert mag.max() < 256


def test_nonfinite_codes():
    assert list(np.flatnonzero(fp.element_nonfinite(np.arange(256), FP8))) == [0x7F, 0xFF]
    assert not fp.element_nonfinite(np.arange(256), INT8).any()
    flagged = fp.element_nonfinite(np.array([0x7F80, 0xFF80, 0x7FC0, 0x7F7F]), BF16)
    assert list(flagged) == [True, True, True, False]


# PARSE CHECKS


def valid_decode():
    return Descriptor(opcode=P["JOB_DECODE"], dtype=FP8, smode=1, hd=1, ps=0, group=8, tokens=1,
                      kvheads=2, length=100, bt_addr=0x1000, q_addr=0x2000, out_addr=0x4000,
                      aux_addr=0x6000)


REGS = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256)

MALFORMED = [
    ("MAL_OPCODE", dict(opcode=0)), ("MAL_OPCODE", dict(opcode=5)),
    ("MAL_DTYPE", dict(dtype=3, bfmt=2)), ("MAL_DTYPE", dict(dtype=3, bfmt=3, smode=2)),
    ("MAL_SCALE_MODE", dict(smode=3)), ("MAL_SCALE_MODE", dict(smode=0)),
    ("MAL_SCALE_MODE", dict(dtype=BF16, smode=1)),
    ("MAL_HEAD_DIM", dict(hd=3)),
    ("MAL_PAGE_SIZE", dict(ps=3)),
    ("MAL_GROUP", dict(group=0)), ("MAL_GROUP", dict(group=9)),
    ("MAL_TOKENS", dict(tokens=0)), ("MAL_TOKENS", dict(tokens=2, group=4)),
    ("MAL_TOKENS", dict(opcode=P["JOB_PREFILL"], group=3, tokens=3)),
    ("MAL_KV_HEADS", dict(kvheads=0)), ("MAL_KV_HEADS", dict(kvheads=65)),
    ("MAL_KV_HEADS", dict(kvfirst=63, kvheads=2)),
    ("MAL_LENGTH", dict(opcode=P["JOB_PREFILL"], length=0)),
    ("MAL_POSITION", dict(opcode=P["JOB_PREFILL"], qpos=99, tokens=2, group=4)),
    ("MAL_POSITION", dict(qpos=1)),
    ("MAL_POSITION", dict(opcode=P["JOB_PARTITION"], qpos=1, part_pages=1, part_count=1)),
    ("MAL_PARTITION", dict(opcode=P["JOB_MERGE"], part_count=0)),
    ("MAL_PARTITION", dict(opcode=P["JOB_MERGE"], part_count=2, part_first=65535)),
    ("MAL_PARTITION", dict(part_first=1)),
    ("MAL_PARTITION", dict(opcode=P["JOB_PARTITION"], part_pages=0, part_count=1)),
    ("MAL_PARTITION", dict(opcode=P["JOB_PARTITION"], part_pages=1, part_count=0)),
    ("MAL_PARTITION", dict(opcode=P["JOB_PARTITION"], part_pages=1, part_count=2,
                           part_first=65535)),
    ("MAL_ALIGN", dict(bt_addr=0x1004)), ("MAL_ALIGN", dict(aux_addr=0x6010)),
    ("MAL_ALIGN", dict(q_addr=0x2100)), ("MAL_ALIGN", dict(out_addr=0x4020)),
    ("MAL_ADDR_RANGE", dict(q_addr=1 << 48)), ("MAL_ADDR_RANGE", dict(aux_addr=1 << 63)),
    ("MAL_SLICE_STRIDE", dict(kvfirst=7, kvheads=2)),
    ("MAL_SLICE_STRIDE", dict(dtype=BF16, smode=0, kvheads=5)),
    ("MAL_SCALE_STRIDE", dict(smode=2, kvfirst=3, kvheads=2)),
    ("MAL_RESERVED", dict(rsvd0=1)), ("MAL_RESERVED", dict(rsvd0b=1)),
    ("MAL_RESERVED", dict(rsvd1=0x8)), ("MAL_RESERVED", dict(rsvd1=0x1)),
    ("MAL_RESERVED", dict(rsvd1=0x4)), ("MAL_RESERVED", dict(rsvd1=0x2)),
    ("MAL_RESERVED", dict(rsvd7b=1)),
]


@pytest.mark.parametrize("name, fields", MALFORMED)
def test_each_parse_check_rejects(name, fields):
    desc = valid_decode()
    for key, value in fields.items():
        setattr(desc, key, value)
    assert model.parse_check(desc, REGS) == P[name]
    result = model.run_job(desc.pack(), REGS, gen_case.Memory(), 5)
    assert result.code == P["ERR_DESC_MALFORMED"]
    assert result.writes == [] and result.reads == []
    entry, mask = result.completion()
    assert bits_at(entry, 16, 1) == 1 and bits_at(entry, 24, 8) == 1
    assert bits_at(entry, 32, 8) == P[name] and bits_at(entry, 48, 16) == 5
    assert mask == 0xFFFFFFFB


def test_valid_descriptors_pass():
    assert model.parse_check(valid_decode(), REGS) == 0
    desc = valid_decode()
    desc.opcode = P["JOB_PARTITION"]
    desc.part_pages = 4
    desc.part_count = 2
    desc.part_first = 65534
    desc.out_addr = 0x4020
    assert model.parse_check(desc, REGS) == 0
    desc = valid_decode()
    desc.kvfirst = 6
    desc.kvheads = 2
    assert model.parse_check(desc, REGS) == 0
    desc = valid_decode()
    desc.smode = P["SMODE_TOKEN"]
    desc.aux_addr = (1 << 60) + 3
    assert model.parse_check(desc, REGS) == 0
    desc.smode = P["SMODE_HEAD"]
    assert model.parse_check(desc, REGS) == P["MAL_ALIGN"]


def test_checks_in_order():
    desc = valid_decode()
    desc.rsvd7b = 1
    desc.q_addr = 0x2002
    desc.group = 0
    assert model.parse_check(desc, REGS) == P["MAL_GROUP"]
    desc.group = 8
    assert model.parse_check(desc, REGS) == P["MAL_ALIGN"]
    desc.q_addr = 0x2000
    assert model.parse_check(desc, REGS) == P["MAL_RESERVED"]


def test_merge_skips_ignored_fields():
    desc = Descriptor(opcode=P["JOB_MERGE"], dtype=3, bfmt=2, smode=3, hd=1, ps=3, group=4,
                      tokens=1,
                      kvheads=2, kvfirst=63, length=0, window=5, part_pages=0, part_count=3,
                      qpos=7,
                      smscale=0x7FC00000, bt_addr=1 << 60, q_addr=3, out_addr=0x400,
                      aux_addr=0x800)
    assert model.parse_check(desc, model.Regs()) == 0


# ROWS, BOUNDS AND FOLDING


def test_prefill_rows_fold_tokens_and_heads():
    desc = Descriptor(opcode=P["JOB_PREFILL"], group=2, tokens=3, length=50, qpos=20, window=4)
    rows, lo, hi = model.row_bounds(desc)
    assert list(rows) == [True] * 6 + [False] * 2
    assert list(hi[:6]) == [20, 20, 21, 21, 22, 22]
    assert list(lo[:6]) == [17, 17, 18, 18, 19, 19]


def test_decode_rows_and_window():
    desc = Descriptor(group=5, length=10, window=3)
    rows, lo, hi = model.row_bounds(desc)
    assert rows.sum() == 5
    assert list(lo[:5]) == [7] * 5 and list(hi[:5]) == [9] * 5
    desc.length = 0
    rows, lo, hi = model.row_bounds(desc)
    assert (lo[rows] > hi[rows]).all()


def test_partition_passes_clip_rows_and_order():
    desc = Descriptor(opcode=P["JOB_PARTITION"], ps=P["PS_16"], group=2, kvheads=2, length=100,
                      window=20, part_pages=2, part_count=4, part_first=0)
    passes = model.job_passes(desc)
    assert [(p.kvidx, p.partition) for p in passes] == [(k, q) for k in range(2)
                                                         for q in range(4)]
    # keys 80 to 99: partition 2 (64 to 95) and 3 (96 to 127)
    assert [p.empty for p in passes[:4]] == [True, True, False, False]
    assert (passes[2].kfirst, passes[2].klast) == (80, 95)
    assert (passes[3].kfirst, passes[3].klast) == (96, 99)
    assert model.needed_pages(desc, passes[2]) == [5]
    assert model.needed_pages(desc, passes[3]) == [6]


def test_window_skips_pages():
    case = CaseBuilder(3)
    seq = case.add_sequence(200, 16, FP8, 128, heads=1)
    desc = case.submit(case.job(seq, group=2, window=30))
    case.run()
    assert model.needed_pages(desc, model.job_passes(desc)[0]) == [10, 11, 12]
    # entries 10 to 12 lie in the beat of entries 8 to 15
    table = [r for r in case.results[0].reads if r[0] == P["ERR_BT_READ"]]
    assert table == [(P["ERR_BT_READ"], seq.bt_addr + 32, seq.bt_addr + 63)]


def test_inactive_rows_write_nothing():
    case = gen_case.build("decode_heads")
    for result in case.results:
        desc = result.desc
        span = desc.kvheads * desc.group * desc.head_dim * 2
        for addr, data in result.writes:
            assert desc.out_addr <= addr and addr + data.size <= desc.out_addr + span
        assert len(result.writes) == desc.kvheads * desc.group


# NUMERICS AGAINST FLOAT64


def check_against_f64(case, result, p999=accuracy.TARGET_P999, worst=accuracy.TARGET_MAX):
    for job_pass, state in result.rows:
        rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
        if not attend.any():
            continue
        logit = accuracy.logit_inputs(case, result, job_pass)
        reference = accuracy.attention_f64(q, k, v, scale, attend, logit)
        has_key = attend.any(axis=1)
        error = np.abs(state.o[rows][has_key] - reference[has_key]) / np.abs(v).max()
        assert np.percentile(error, 99.9) <= p999
        assert error.max() <= worst


@pytest.mark.parametrize("dtype", [FP8, INT8, BF16])
def test_decode_within_target(dtype):
    case = gen_case.build({FP8: "decode_fp8", INT8: "decode_int8", BF16: "decode_bf16"}[dtype])
    for result in case.results:
        assert result.code == 0
        check_against_f64(case, result)


@pytest.mark.parametrize("name", ["prefill", "dims", "decode_heads", "window", "partition_wide",
                                  "dr6_token_scales", "reset_decode", "merge_group1",
                                  "decode_group1"])
def test_scenario_within_target(name):
    case = gen_case.build(name)
    for result in case.results:
        assert result.code == 0
        if result.desc.opcode != P["JOB_MERGE"]:
            check_against_f64(case, result)


def test_accuracy_targets_can_fail():
    good = {name: (2.0 ** -10, 2.0 ** -8) for name in accuracy.TARGET_NAMES}
    assert accuracy.within_target(good)
    assert not accuracy.within_target(dict(good, whole_f64=(2.0 ** -8.9, 2.0 ** -8)))
    assert not accuracy.within_target(dict(good, whole_ort=(2.0 ** -10, 2.0 ** -6.9)))
    assert not accuracy.within_target(dict(good, split_f64=(2.0 ** -8, 2.0 ** -8)))
    assert not accuracy.within_target(dict(good, split_ort=(2.0 ** -8.5, 2.0 ** -8)))


def test_references_agree():
    rng = np.random.default_rng(2)
    q, k, v = rng.standard_normal((8, 64)), rng.standard_normal((50, 64)), rng.standard_normal(
        (50, 64))
    attend = rng.random((8, 50)) < 0.7
    reference = accuracy.attention_f64(q, k, v, 0.3, attend)
    assert np.abs(reference - accuracy.attention_ort(q, k, v, 0.3, attend)).max() < 1e-12
    row = 3
    logits = q[row] @ k[attend[row]].T * 0.3
    weights = np.exp(logits - logits.max())
    assert np.allclose(reference[row], weights @ v[attend[row]] / weights.sum())


@pytest.mark.parametrize("seed", [31, 32, 33])
def test_random_mix_within_target(seed):
    case = gen_case.build("random_mix", seed)
    assert not any(result.code for result in case.results)
    for result in case.results:
        if result.desc.opcode != P["JOB_MERGE"]:
            check_against_f64(case, result)
    lines = case.script(1000)
    waits = [int(line.split()[1]) for line in lines if line.startswith("wait_cmpl")]
    assert waits == list(range(4, len(case.descs), 4)) + [len(case.descs)]


def test_dr1_substream_keeps_both_keys():
    case = applied(gen_case.build("dr1_substream"))
    result = case.results[0]
    job_pass, state = result.rows[0]
    _, _, _, v, _, _ = accuracy.pass_inputs(case, result, job_pass)
    expected = (v[0] + v[8]) / 2
    assert np.abs(state.o[0] - expected).max() <= 2.0 ** -9 * np.abs(v).max()
    check_against_f64(case, result)


def test_dr1_merge_keeps_first_key():
    case = applied(gen_case.build("dr1_merge"))
    result = case.results[0]
    job_pass, state = result.rows[0]
    _, _, _, v, _, _ = accuracy.pass_inputs(case, result, job_pass)
    assert np.abs(state.o[0] - v[0]).max() <= 2.0 ** -9 * np.abs(v).max()


def test_score_steps_within_target():
    case = gen_case.build("score_steps")
    for result in case.results:
        assert not np.isnan(result.rows[0][1].o).any()
        check_against_f64(case, result)


def test_partition_merge_matches_decode():
    case = gen_case.build("partition")
    part, merge, decode = case.results
    for (_, merged), (job_pass, whole) in zip(merge.rows, decode.rows):
        rows = np.flatnonzero(job_pass.rows)
        v_max = np.abs(accuracy.pass_inputs(case, decode, job_pass)[3]).max()
        assert np.abs(merged.o[rows] - whole.o[rows]).max() <= 2.0 ** -9 * v_max
    check_against_f64(case, decode)


def test_partition_wide_merges_match_whole_context():
    case = gen_case.build("partition_wide")
    for part, merge in (case.results[0:2], case.results[2:4]):
        desc = part.desc
        assert len(part.writes) == desc.kvheads * desc.part_count * desc.group
        first = min(addr for addr, _ in part.writes)
        assert first == model.psrec_addr(desc, desc.out_addr, desc.part_first, 0, 0)
        for (job_pass, merged) in merge.rows:
            rows = np.flatnonzero(job_pass.rows)
            whole = model.Pass(job_pass.kvidx, desc.kvfirst + job_pass.kvidx, -1, job_pass.rows,
                               *model.row_bounds(desc)[1:], 0, desc.length - 1)
            lo = desc.part_first * desc.part_pages * desc.page_size
            hi = min(desc.length, (desc.part_first + desc.part_count) * desc.part_pages
                     * desc.page_size) - 1
            whole.lo = np.maximum(whole.lo, lo)
            whole.hi = np.minimum(whole.hi, hi)
            whole.kfirst, whole.klast = lo, hi
            _, q, k, v, scale, attend = accuracy.pass_inputs(case, part, whole)
            reference = accuracy.attention_f64(q, k, v, scale, attend)
            error = np.abs(merged.o[rows] - reference) / np.abs(v).max()
            assert error.max() <= 2.0 ** -9


def test_zero_length_writes_zeros_and_empty_states():
    case = gen_case.build("zero_length")
    decode, part, merge, _ = case.results
    assert all(not data.any() for _, data in decode.writes)
    for _, data in part.writes:
        header = data[:32].view("<u4")
        assert header[2] == 1 and not data[32:].any()
    assert all(not data.any() for _, data in merge.writes)
    assert not any(r.code for r in case.results)


# NON-FINITE INPUTS AND FAULTS


def test_nan_key_poisons_only_attending_rows():
    case = gen_case.build("nonfinite")
    shared, prefill, query, part, merge = case.results
    assert shared.nonfinite and all((data.view("<u2") == 0x7FC0).all()
                                    for _, data in shared.writes)
    # key 60 is attended by tokens 60 to 63 of the prefill at positions 56 to 63
    poisoned = [bool((data.view("<u2") == 0x7FC0).all()) for _, data in prefill.writes]
    assert poisoned == [False] * 4 + [True] * 4
    rows = [bool((data.view("<u2") == 0x7FC0).all()) for _, data in query.writes]
    assert rows == [False, False, True, False] + [True] * 4
    flags = [int(data[8]) for _, data in part.writes]
    assert flags == [0, 0, 0, 0, 2, 2]
    assert merge.nonfinite
    assert all((data.view("<u2") == 0x7FC0).all() for _, data in merge.writes)


def test_out_of_pool_aborts_before_reading_the_page():
    case = gen_case.build("out_of_pool")
    bad, good, bad_first, _ = case.results
    assert bad.code == P["ERR_BT_OUT_OF_POOL"] and good.code == 0
    assert bad_first.code == P["ERR_BT_OUT_OF_POOL"]
    k_reads = [addr for code, addr, _ in bad.reads if code == P["ERR_K_READ"]]
    assert len(k_reads) == 40
    assert not [r for r in bad_first.reads if r[0] in (P["ERR_K_READ"], P["ERR_V_READ"])]
    entry, mask = bad.completion()
    assert bits_at(entry, 24, 8) == 3 and bits_at(entry, 16, 1) == 1


def test_read_errors_get_their_codes():
    case = gen_case.build("read_errors")
    codes = [r.code for r in case.results]
    assert codes == [2, 0, 4, 0, 5, 0, 6, 0, 7, 0, 7, 0, 5, 0, 6, 0, 0, 8, 0, 9, 0]
    entry, _ = case.results[0].completion()
    assert bits_at(entry, 0, 16) == 0


def beat_fault_code(seed, fields, faults, length=48, page_size=16, heads=1, head_dim=128,
                    dtype=None):
    """Code of one decode whose faults are given as (first, last) by faults(case, seq, desc)."""
    case = CaseBuilder(seed)
    smode = fields.get("smode", P["SMODE_HEAD"])
    if dtype is None:
        dtype = FP8 if smode == P["SMODE_HEAD"] else INT8
    seq = case.add_sequence(length, page_size, dtype, head_dim, heads=heads, smode=smode)
    desc = case.submit(case.job(seq, group=4, **fields))
    for first, last in faults(case, seq, desc):
        case.fault(first, last)
    case.run()
    return case.results[0].code


def token_scale(case, seq, base, index, token):
    return base + seq.pages[index] * case.regs.scale_stride + 4 * token


def test_block_table_faults_charge_whole_beats():
    # entries 0 to 2 are needed, entry 3 and entry 7 only share their beat
    for entry in (3, 7):
        code = beat_fault_code(90, {}, lambda case, seq, desc: [(seq.bt_addr + 4 * entry,
                                                                  seq.bt_addr + 4 * entry)])
        assert code == P["ERR_BT_READ"]
    assert beat_fault_code(90, {}, lambda case, seq, desc: [(seq.bt_addr + 32,
                                                              seq.bt_addr + 63)]) == 0

    # window: keys 170 to 199 need entries 10 to 12, entry 8 is below the pass's range
    code = beat_fault_code(91, dict(window=30), lambda case, seq, desc: [(seq.bt_addr + 32,
                                                                          seq.bt_addr + 35)],
                           length=200)
    assert code == P["ERR_BT_READ"]


def test_token_scale_faults_charge_whole_beats():
    smode = dict(smode=P["SMODE_TOKEN"])
    regs = CaseBuilder(92).regs

    # LENGTH 44: page 2 holds keys 32 to 43, its beat of tokens 8 to 15 also tokens 12 to 15
    for base, code in ((regs.kscale_base, P["ERR_K_READ"]), (regs.vscale_base, P["ERR_V_READ"])):
        found = beat_fault_code(92, smode, lambda case, seq, desc: [
            (token_scale(case, seq, base, 2, 13), token_scale(case, seq, base, 2, 13) + 3)],
            length=44)
        assert found == code

    # window of 5 at LENGTH 48: tokens 11 to 15 of page 2, token 9 shares their beat
    window = dict(smode, window=5)
    base = regs.vscale_base
    found = beat_fault_code(92, window, lambda case, seq, desc: [
        (token_scale(case, seq, base, 2, 9), token_scale(case, seq, base, 2, 9))], length=48)
    assert found == P["ERR_V_READ"]

    # no row needs tokens 0 to 7 of page 2, page 1 or the scales of KV head 1
    for index, token in ((2, 7), (1, 15), (2, 16 + 11)):
        found = beat_fault_code(92, window, lambda case, seq, desc: [
            (token_scale(case, seq, base, index, token),
             token_scale(case, seq, base, index, token) + 3)], length=48, heads=2)
        assert found == 0


def test_head_scale_faults_charge_whole_beats():
    # KV head 1's scale pair shares its beat with head 0's, and head 4's with head 5's
    code = beat_fault_code(93, {}, lambda case, seq, desc: [(desc.aux_addr + 12,
                                                              desc.aux_addr + 15)])
    assert code == P["ERR_Q_READ"]
    code = beat_fault_code(93, dict(kvfirst=5), lambda case, seq, desc: [(desc.aux_addr + 32,
                                                                          desc.aux_addr + 39)],
                           heads=6)
    assert code == P["ERR_Q_READ"]
    code = beat_fault_code(93, {}, lambda case, seq, desc: [(desc.aux_addr + 32,
                                                              desc.aux_addr + 39)])
    assert code == 0


def kv_token(case, seq, desc, pool, index, token):
    """First and last byte of one token of KV head 0 in entry index's page."""
    size = desc.head_dim * model.element_bytes(desc)
    addr = model.page_slice_addr(desc, case.regs, pool, seq.pages[index], 0) + token * size
    return addr, addr + size - 1


def test_kv_faults_charge_whole_beats():
    regs = CaseBuilder(94).regs
    pools = ((regs.kpool_base, P["ERR_K_READ"]), (regs.vpool_base, P["ERR_V_READ"]))
    for dtype, smode in ((FP8, P["SMODE_HEAD"]), (INT8, P["SMODE_TOKEN"])):
        for pool, code in pools:
            # window of 5 at LENGTH 48: keys 43 to 47, key 42 shares the beat of key 43
            found = beat_fault_code(94, dict(smode=smode, window=5), lambda case, seq, desc: [
                kv_token(case, seq, desc, pool, 2, 10)], head_dim=64, dtype=dtype)
            assert found == code

            # LENGTH 47: key 46 is the last, token 15 of its page shares its beat
            found = beat_fault_code(94, dict(smode=smode), lambda case, seq, desc: [
                kv_token(case, seq, desc, pool, 2, 15)], length=47, head_dim=64, dtype=dtype)
            assert found == code

            # key 41 sits in the beat before the first one read
            found = beat_fault_code(94, dict(smode=smode, window=5), lambda case, seq, desc: [
                kv_token(case, seq, desc, pool, 2, 9)], head_dim=64, dtype=dtype)
            assert found == 0

    # at d = 128 with FP8 every token fills its own beat
    for pool, code in pools:
        found = beat_fault_code(94, dict(window=5), lambda case, seq, desc: [
            kv_token(case, seq, desc, pool, 2, 10)], dtype=FP8)
        assert found == 0
        found = beat_fault_code(94, {}, lambda case, seq, desc: [
            kv_token(case, seq, desc, pool, 2, 15)], length=47, dtype=FP8)
        assert found == 0
        found = beat_fault_code(94, dict(window=5), lambda case, seq, desc: [
            kv_token(case, seq, desc, pool, 2, 11)], dtype=FP8)
        assert found == code


def test_generated_case_expects_guards_and_rejections():
    case = gen_case.build("malformed")
    expect = case.expected()
    for addr, size in case.guards:
        assert (expect.mask.read(addr, size) == 1).all()
        assert (expect.data.read(addr, size) == gen_case.SENTINEL).all()
    for desc, result in zip(case.descs[:-1], case.results[:-1]):
        addr, size = case.regions[id(desc)]
        assert result.code == P["ERR_DESC_MALFORMED"]
        assert (expect.data.read(addr, size) == gen_case.SENTINEL).all()


# BIT-EXACT ARITHMETIC AGAINST SCALAR REFERENCES


def r32_fraction(value):
    """R32 of an exact rational, with Python integers only."""
    if value == 0:
        return 0.0
    sign = -1 if value < 0 else 1
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    integer = scaled.numerator // scaled.denominator
    remainder = scaled - integer
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and integer % 2 == 1):
        integer += 1
    rounded = Fraction(integer) * Fraction(2) ** (exponent - 23)
    if rounded > Fraction(float(np.finfo(np.float32).max)):
        return sign * float(np.finfo(np.float32).max)
    if rounded < Fraction(2) ** -126:
        return 0.0
    return sign * float(rounded)


def random_f32(rng, count, low=-140, high=128):
    exponents = rng.integers(low, high, size=count).astype(float)
    values = rng.uniform(1, 2, size=count) * np.exp2(exponents) * rng.choice([-1, 1], count)
    with np.errstate(over="ignore"):
        values = values.astype(np.float32)
    values[~np.isfinite(values)] = np.float32(3.0e38)
    close = rng.random(count) < 0.3
    values[close] = (values[close] * np.float32(1.0 + 2.0 ** -20)).astype(np.float32)
    return values


def flushed(value):
    return 0.0 if abs(value) < 2.0 ** -126 else float(value)


def test_r32_add_mul_against_fractions():
    rng = np.random.default_rng(7)
    a = random_f32(rng, 3000)
    b = random_f32(rng, 3000)
    b[:1000] = -a[:1000] * np.float32(1 + 2.0 ** -22)
    b[1000:1500] = a[1000:1500] * np.float32(2.0 ** -30)
    got_add = arith.add(a, b)
    got_mul = arith.mul(a, b)
    for i in range(a.size):
        fa, fb = Fraction(flushed(a[i])), Fraction(flushed(b[i]))
        assert float(got_add[i]) == r32_fraction(fa + fb), (a[i], b[i])
        assert float(got_mul[i]) == r32_fraction(fa * fb), (a[i], b[i])
        assert not np.signbit(got_add[i]) or got_add[i] != 0


def test_fused_update_against_fractions():
    rng = np.random.default_rng(8)
    o = random_f32(rng, 2000, -60, 60)
    omw = (rng.integers(0, 1 << 24, 2000) / 2.0 ** 24).astype(np.float32)
    v = fp.element_values(rng.integers(0, 256, 2000), FP8)
    v[~np.isfinite(v)] = 1.0
    c = random_f32(rng, 2000, -60, 60)
    got = arith.fused(o, omw, v * c.astype(np.float64))
    for i in range(o.size):
        exact = Fraction(float(o[i])) * Fraction(float(omw[i])) + Fraction(v[i]) * Fraction(
            float(c[i]))
        assert float(got[i]) == r32_fraction(exact)


def decode_scalar(code, dtype):
    code = int(code)
    if dtype == INT8:
        value = code - 256 if code >= 128 else code
        return int(value < 0), abs(value), 0
    if dtype == FP8:
        e, m = (code >> 3) & 0xF, code & 7
        return code >> 7, (8 if e else 0) + m, max(e, 1) - 10
    e, m = (code >> 7) & 0xFF, code & 0x7F
    return code >> 15, (128 if e else 0) + m, max(e, 1) - 134


def chunk_scalar(q_codes, k_codes, dtype):
    terms = []
    for qc, kc in zip(q_codes, k_codes):
        qs, qm, qe = decode_scalar(qc, BF16)
        ks, km, ke = decode_scalar(kc, dtype)
        if qm * km:
            terms.append((qs ^ ks, qm * km, qe + ke))
    if not terms:
        return 0.0
    top = max(e for _, _, e in terms)
    total = 0
    for sign, magnitude, exponent in terms:
        aligned = (magnitude << 16) >> (top - exponent) if top - exponent < 32 else 0
        total += -aligned if sign else aligned
    return r32_fraction(Fraction(total) * Fraction(2) ** (top - 16))


@pytest.mark.parametrize("dtype", [FP8, INT8, BF16])
def test_chunk_sum_against_scalar(dtype):
    rng = np.random.default_rng(9 + dtype)
    rows, keys, d = 3, 6, 128
    q = rng.integers(0, 1 << 16, size=(rows, d)).astype(np.uint16)
    q[0] = fp.encode_elements(rng.standard_normal(d), BF16)
    q[1, ::2] = 0
    q = np.where(fp.element_nonfinite(q, BF16), 0x3F80, q).astype(np.uint16)
    top = 1 << 16 if dtype == BF16 else 256
    k = rng.integers(0, top, size=(keys, d))
    k[0] = 0
    k[1, 1:] = 0
    k = np.where(fp.element_nonfinite(k, dtype), 1, k)
    got = arith.dot_products(q, k, dtype)
    for r in range(rows):
        for n in range(keys):
            assert float(got[r, n]) == chunk_scalar(q[r], k[n], dtype)


def key_chunk_scalar(q_codes, key, window=40):
    """Chunk value of BF16 query codes against key-format elements [(sign, mag, exp)]."""
    terms = []
    for qc, (ks, km, ke) in zip(q_codes, key):
        ks, km, ke = int(ks), int(km), int(ke)
        qs, qm, qe = decode_scalar(qc, BF16)
        if qm * km:
            terms.append((qs ^ ks, qm * km, qe + ke))
    if not terms:
        return 0.0
    top = max(e for _, _, e in terms)
    total = 0
    for sign, magnitude, exponent in terms:
        aligned = (magnitude << 16) >> (top - exponent) if top - exponent < window else 0
        assert aligned < 1 << 40
        total += -aligned if sign else aligned
    return r32_fraction(Fraction(total) * Fraction(2) ** (top - 16))


def test_key_chunk_sum_against_scalar():
    rng = np.random.default_rng(19)
    rows, keys, d = 3, 8, 128
    q = fp.encode_elements(rng.standard_normal((rows, d)), BF16)
    q[2, ::3] = 0
    sign = rng.integers(0, 2, size=(keys, d))
    mag = rng.integers(0, 1 << 16, size=(keys, d))
    mag[:, ::5] = rng.integers(0, 256, size=(keys, d))[:, ::5]
    exp = rng.integers(-150, -100, size=(keys, d))
    # Two large products cancel, and products 36 binades below them stay in the wider
    # window only.
    q[1] = 0x3F80
    sign[1], mag[1], exp[1] = 0, 0xFFFF, -136
    sign[1, 1], exp[1, :2] = 1, -100
    mag[2, 1:] = 0
    got = arith.key_dot_products(q, sign, mag, exp)
    widths = {32: 0, 40: 0}
    for r in range(rows):
        for n in range(keys):
            key = list(zip(sign[n], mag[n], exp[n]))
            assert float(got[r, n]) == key_chunk_scalar(q[r], key)
            widths[32] += float(got[r, n]) != key_chunk_scalar(q[r], key, window=32)
    assert widths[32] > 0


@pytest.mark.parametrize("dtype", [FP8, INT8, BF16])
def test_plain_keys_score_as_with_a_32_bit_window(dtype):
    rng = np.random.default_rng(29 + dtype)
    codes = np.arange(256) if dtype != BF16 else rng.integers(0, 1 << 16, 4096)
    codes = codes[~fp.element_nonfinite(codes, dtype)]
    d = 128
    k = np.resize(codes, (-(-codes.size // d), d))
    q = rng.integers(0, 1 << 16, size=(4, d)).astype(np.uint16)
    q = np.where(fp.element_nonfinite(q, BF16), 0x3F80, q).astype(np.uint16)
    q[0] = fp.encode_elements(rng.standard_normal(d) * np.exp2(rng.integers(-30, 30, d)), BF16)
    got = arith.dot_products(q, k, dtype)
    sign, mag, exp = fp.decode_element(k, dtype)
    assert mag.max() < 256
    for r in range(q.shape[0]):
        for n in range(k.shape[0]):
            assert float(got[r, n]) == chunk_scalar(q[r], k[n], dtype)
            key = list(zip(sign[n], mag[n], exp[n]))
            assert float(got[r, n]) == key_chunk_scalar(q[r], key, window=32)


def test_d256_adds_two_chunks():
    rng = np.random.default_rng(4)
    q = fp.encode_elements(rng.standard_normal((2, 256)), BF16)
    k = rng.integers(0, 256, size=(3, 256))
    k = np.where(fp.element_nonfinite(k, FP8), 0, k)
    got = arith.dot_products(q, k, FP8)
    for r in range(2):
        for n in range(3):
            c0 = chunk_scalar(q[r, :128], k[n, :128], FP8)
            c1 = chunk_scalar(q[r, 128:], k[n, 128:], FP8)
            assert float(got[r, n]) == r32_fraction(Fraction(c0) + Fraction(c1))


def test_weight_units_match_table_evaluation():
    x = np.arange(-6 << 24, (11 << 24) + 1, 4099, dtype=np.int64)
    w, y = arith.sigmoid_units(x)
    ref_w, ref_y = gen_pwl_tables.eval_sig(x, gen_pwl_tables.sigmoid_table())
    assert np.array_equal(w, ref_w) and np.array_equal(y, ref_y)
    exact = 1.0 / (1.0 + np.exp(-x / 2.0 ** 24))
    assert np.abs(w / 2.0 ** 24 - exact).max() < 3.2e-5
    assert np.abs(y / 2.0 ** 24 - np.log(exact)).max() < 8.3e-5
    assert (w >= 41470).all() and (w < 1 << 24).all() and (y < 0).all()
    xt = np.arange(-20 << 24, -6 << 24, 3001, dtype=np.int64)
    tail_w, tail_r, tail_q = arith.exp_tail(xt)
    exact = 1.0 / (1.0 + np.exp(-xt / 2.0 ** 24))
    assert np.abs(tail_w / exact - 1).max() < 2.7e-5
    assert np.abs((xt - tail_r + tail_q) / 2.0 ** 24 - np.log(exact)).max() < 1.3e-7
    assert tail_r.max() <= 41586 and tail_q.max() <= 52 and (tail_r >= 2 * tail_q).all()
    omw = ((1 << 24) - tail_r + 2 * tail_q) / 2.0 ** 24
    assert np.abs(tail_w.astype(np.float64) + omw - 1).max() <= 1.5 * 2.0 ** -24


@pytest.mark.parametrize("x", [(-6 << 24) - 1, (-6 << 24) - 256, (-6 << 24) - 257,
                               -20 << 24, (-20 << 24) + 255, (-20 << 24) + 256])
def test_tail_band_ends(x):
    region, w, omw, new_l = arith.weights(np.array([x], np.int64))
    case, scalar_w, scalar_omw, scalar_l = scalar_weights(x)
    assert region[0] == 2 and case == "mix"
    assert Fraction(float(w[0])) == scalar_w and Fraction(float(omw[0])) == scalar_omw
    assert int(new_l[0]) == scalar_l
    exact = 1.0 / (1.0 + np.exp(-x / 2.0 ** 24))
    assert abs(float(w[0]) / exact - 1) < 2.7e-5
    assert abs(int(new_l[0]) / 2.0 ** 24 - np.log(exact)) < 1.3e-7
    if x >= -7 << 24:
        _, r, q = arith.exp_tail(np.array([x], np.int64))
        assert 41_000 < r[0] <= 41586 and q[0] in (51, 52)
    else:
        assert float(w[0]) < 2.1e-9 and float(omw[0]) == 1.0


def test_weight_regions_and_items():
    x = np.array([12 << 24, (11 << 24) + 1, 11 << 24, 0, -6 << 24, (-6 << 24) - 1, -20 << 24,
                  (-20 << 24) - 1], dtype=np.int64)
    region, w, omw, new_l = arith.weights(x)
    assert list(region) == [3, 3, 1, 1, 1, 2, 2, 0]
    assert w[0] == 1 and omw[0] == 0 and new_l[0] == 0
    assert w[-1] == 0 and omw[-1] == 1
    sig_w = w[3].astype(np.float64) * 2 ** 24
    assert sig_w == int(sig_w) and omw[3] == (2 ** 24 - sig_w) / 2 ** 24
    _, r, q = arith.exp_tail(x[5:6])
    assert new_l[5] == x[5] - r[0] + q[0]
    assert omw[5] == ((1 << 24) - r[0] + 2 * q[0]) / 2 ** 24


def test_x_conversion_limits():
    d = np.array([0.5, -1.0e4, 3.0e38, 2.0 ** -25, 3 * 2.0 ** -25, 127.99999], np.float32)
    x = arith.x_of(d)
    assert list(x[:5]) == [1 << 23, -128 << 24, 128 << 24, 0, 2]
    assert x[5] == round(float(d[5]) * 2 ** 24)


def test_dr1_worked_examples():
    case = gen_case.build("dr1_merge")
    state = case.results[0].rows[0][1]
    assert state.s[0] == 20.0 and state.lnw[0] == -20 << 24 and not state.empty[0]
    case = gen_case.build("dr1_substream")
    state = case.results[0].rows[0][1]
    assert state.s[0] == 0.0
    assert state.lnw[0] == arith.sigmoid_units(np.array([0]))[1][0]


def test_substream_merge_items():
    rows = 8
    s = np.zeros((4, rows), np.float32)
    lnw = np.zeros((4, rows), np.int64)
    empty = np.ones((4, rows), bool)
    empty[0, 1] = False  # row 1: only substream 0, merges hold
    empty[1, 2] = False  # row 2: only substream 1, copied into 0
    empty[:, 3] = False  # row 3: four equal states, mixed
    empty[:2, 4] = False
    s[1, 4] = 100.0  # row 4: substream 1 takes over
    poison = np.zeros(rows, bool)
    poison[5] = True
    empty[:, 5] = False
    items, final = arith.substream_merge(s, lnw, empty, poison)
    assert [(i.sub, i.sub_b) for i in items[:6]] == [(0, 1), (2, 3), (0, 1), (2, 3), (0, 2),
                                                      (0, 2)]
    ops = np.array([i.op for i in items[:6]])
    assert list(ops[:, 1]) == [arith.OP_HOLD] * 6
    assert list(ops[:, 2]) == [0, 0, arith.OP_COPY, 0, 0, 0]
    assert list(ops[:, 3]) == [arith.OP_SCALE, arith.OP_SCALE, arith.OP_MERGE, arith.OP_MERGE,
                               arith.OP_SCALE, arith.OP_MERGE]
    assert list(ops[:, 4]) == [0, 0, arith.OP_COPY, 0, 0, 0]
    assert list(ops[:, 5]) == [arith.OP_HOLD] * 6
    s_end, lnw_end, empty_end, poison_end = final
    assert list(empty_end) == [True, False, False, False, False, False, True, True]
    assert s_end[4] == 100.0 and lnw_end[4] == 0
    assert poison_end[5] and s_end[5] == 0 and lnw_end[5] == 0
    assert items[6].op[5] == 2 and items[6].op[0] == 1
    # four equal states: ln w = 2 ln sigma(0) through the table, about -ln 4
    assert abs(lnw_end[3] / 2 ** 24 + np.log(4)) < 2e-4
    for item in items[:6]:
        assert (item.w[item.op == arith.OP_HOLD] == 0).all()
        assert (item.omw[item.op == arith.OP_HOLD] == 1).all()
        assert (item.w[item.op == arith.OP_COPY] == 1).all()


def test_partial_state_round_trip():
    case = gen_case.build("partition")
    part = case.results[0]
    for (job_pass, state), (addr, data) in zip(part.rows, part.writes[::4]):
        record = arith.unpack_partial_states(data[None, :], 128)
        assert record.s[0] == state.s[0] and record.lnw[0] == state.lnw[0]
        assert np.array_equal(record.o[0], state.o[0])


# SCALAR RECURRENCE, ONE ROW AT A TIME


SIG_TABLE = gen_pwl_tables.sigmoid_table()
EXP2_TABLE = gen_pwl_tables.exp2_table()


def scalar_exp2(t):
    """2^(t / 2^16) from the table, exactly, and its RNE in format W."""
    n, f = t >> 16, t % (1 << 16)
    eb, es = (int(v) for v in EXP2_TABLE[f >> 10])
    m = eb + ((es * (f % 1024) + (1 << 7)) >> 8)
    exact = Fraction(m) * Fraction(2) ** (n + 1)
    p = exact.numerator // exact.denominator
    rest = exact - p
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and p % 2):
        p += 1
    return Fraction(m) * Fraction(2) ** (n - 23), p


def scalar_weights(x):
    """(case, w, 1 - w, new L) of an argument x in format X, with Python integers."""
    if x > 11 << 24:
        return "take", Fraction(1), Fraction(0), 0
    if x >= -6 << 24:
        seg = (x >> 20) + 96
        dx = (x >> 4) % (1 << 16)
        sb, ss, lb, ls = (int(v) for v in SIG_TABLE[seg])
        big_w = sb + ((ss * dx + (1 << 13)) >> 14)
        y = lb + ((ls * dx + (1 << 11)) >> 12)
        return "mix", Fraction(big_w, 1 << 24), Fraction((1 << 24) - big_w, 1 << 24), y
    if x >= -20 << 24:
        t1 = ((x >> 8) * 1512775) >> 20
        e1, r = scalar_exp2(t1)
        e2, q = scalar_exp2(2 * t1 - (1 << 16))
        return "mix", Fraction(r32_fraction(e1 - 2 * e2)), Fraction((1 << 24) - r + 2 * q,
                                                                     1 << 24), x - r + q
    return "drop", Fraction(0), Fraction(1), 0


def scalar_x(difference):
    scaled = Fraction(difference) * (1 << 24)
    base = scaled.numerator // scaled.denominator
    rest = scaled - base
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and base % 2):
        base += 1
    return max(-128 << 24, min(128 << 24, base))


def scalar_merge(a, b):
    if b["empty"]:
        return a
    if a["empty"]:
        return b
    x = scalar_x(r32_fraction(Fraction(b["s"]) - Fraction(a["s"]))) + a["l"] - b["l"]
    case, w, omw, y = scalar_weights(x)
    if case == "take":
        return b
    if case == "drop":
        return a
    o = [r32_fraction(Fraction(oa) * omw + Fraction(r32_fraction(Fraction(ob) * w)))
         for oa, ob in zip(a["o"], b["o"])]
    return dict(s=b["s"], l=max(-(1 << 31), min((1 << 31) - 1, b["l"] + y)), empty=False, o=o)


def scalar_row(scores, attend, values, v_scale):
    """FP32 result and (s, L, empty) of one row, four substreams, merged at the end."""
    subs = [dict(s=0.0, l=0, empty=True, o=[0.0] * len(values[0])) for _ in range(4)]
    for i, score in enumerate(scores):
        sub = subs[i % 4]
        if not attend[i]:
            continue
        x = scalar_x(r32_fraction(Fraction(float(score)) - Fraction(sub["s"]))) + sub["l"]
        case, w, omw, new_l = scalar_weights(x)
        if sub["empty"] or case == "take":
            sub.update(s=float(score), l=0, empty=False,
                       o=[r32_fraction(Fraction(v) * Fraction(v_scale)) for v in values[i]])
        elif case == "mix":
            c = Fraction(r32_fraction(w * Fraction(v_scale)))
            sub.update(s=float(score), l=new_l,
                       o=[r32_fraction(Fraction(o) * omw + Fraction(v) * c)
                          for o, v in zip(sub["o"], values[i])])

    return scalar_merge(scalar_merge(subs[0], subs[1]), scalar_merge(subs[2], subs[3]))


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_recurrence_against_scalar_rows(seed):
    rng = np.random.default_rng(seed)
    rows, keys, lanes = 8, 90, 4
    levels = np.array([0.0, 5.0, -5.0, 1.0e4, -1.0e4, 3.4028235e38, -3.4028235e38, 11.0, -20.0],
                      np.float32)
    scores = (rng.standard_normal((rows, keys)) * rng.choice([0.3, 4.0, 30.0], (rows, 1)))
    scores = scores.astype(np.float32)
    pick = rng.random((rows, keys)) < 0.15
    scores[pick] = rng.choice(levels, pick.sum())
    scores[7] = np.float32(0.01) * np.arange(keys, dtype=np.float32)
    attend = rng.random((rows, keys)) < 0.85
    v_codes = rng.integers(0, 256, (keys, lanes))
    v_codes = np.where(fp.element_nonfinite(v_codes, FP8), 0, v_codes)
    values = fp.element_values(v_codes, FP8)
    v_scale = np.float32(0.0123)
    items, merges, final = arith.weight_pass(scores, attend, np.zeros(keys, bool),
                                             np.zeros(rows, bool), 4)
    with np.errstate(all="ignore"):
        o = arith.output_pass(items, merges, values, np.full(keys, v_scale), 4, rows, lanes)
    for r in range(rows):
        expected = scalar_row(scores[r], attend[r], values, float(v_scale))
        assert bool(final[2][r]) == expected["empty"]
        if expected["empty"]:
            continue
        assert float(final[0][r]) == expected["s"]
        assert int(final[1][r]) == expected["l"]
        assert [float(v) for v in o[0, r]] == expected["o"]


# CASE FILES


def regs_from_script(lines):
    values = {}
    for line in lines:
        fields = line.split()
        if fields and fields[0] == "reg":
            values[int(fields[1], 16)] = int(fields[2], 16)

    def wide(name):
        return values.get(P[f"REG_{name}_LO"], 0) | values.get(P[f"REG_{name}_HI"], 0) << 32

    return model.Regs(dring_base=wide("DRING_BASE"), dring_log2=values[P["REG_DRING_SIZE"]],
                      cring_base=wide("CRING_BASE"), cring_log2=values[P["REG_CRING_SIZE"]],
                      kpool_base=wide("KPOOL_BASE"), vpool_base=wide("VPOOL_BASE"),
                      pool_pages=values[P["REG_POOL_PAGES"]],
                      page_stride=values[P["REG_PAGE_STRIDE"]],
                      kscale_base=wide("KSCALE_BASE"), vscale_base=wide("VSCALE_BASE"),
                      scale_stride=values[P["REG_SCALE_STRIDE"]],
                      mask_base=wide("MASK_BASE"), rope_base=wide("ROPE_BASE"),
                      logit_base=wide("LOGIT_BASE"))


@pytest.mark.parametrize("name", ["partition", "nonfinite", "read_errors"])
def test_case_files_reproduce_expected(tmp_path, name):
    case = gen_case.build(name)
    case.write(tmp_path)
    script = (tmp_path / "case.txt").read_text().splitlines()
    regs = regs_from_script(script)
    count = int(next(line for line in script if line.startswith("submit")).split()[1])
    faults = []
    for line in script:
        fields = line.split()
        if fields and fields[0] == "err":
            faults.append((int(fields[1], 16), int(fields[2], 16), fields[4]))
    memory = read_case_memory(tmp_path / "mem.hex")
    descs = [memory.read(regs.dring_base + 64 * i, 64) for i in range(count)]
    results = model.run_ring(descs, regs, memory, 0, faults)
    entries = (tmp_path / "expect_cmpl.hex").read_text().split("\n")
    for result, line in zip(results, entries):
        entry, mask = result.completion()
        data, mask_text = line.split()
        assert data == bytes(entry[::-1]).hex().upper() and int(mask_text, 16) == mask
    for line in (tmp_path / "expect_mem.hex").read_text().splitlines():
        addr, data, mask = line.split()
        beat = bytes.fromhex(data)[::-1]
        actual = memory.read(int(addr, 16), 32)
        for i in range(32):
            if int(mask, 16) >> i & 1:
                assert actual[i] == beat[i], (name, addr, i)


def test_committed_tables_match_the_fit():
    assert np.array_equal(np.array(gen_pwl_tables.sigmoid_table(), np.int64), arith.SIG_TABLE)
    assert np.array_equal(np.array(gen_pwl_tables.exp2_table(), np.int64), arith.EXP2_TABLE)


def test_reset_script():
    case = gen_case.build("reset_decode")
    lines = case.script(1000)
    reset = lines.index("reset")
    assert lines[reset - 2:reset] == ["submit 3", "wait 5500"]
    assert lines[reset + 1] == "expect_reg 000 48484154 FFFFFFFF"
    assert lines[reset + 2] == "expect_reg 00C 5 70F"
    setup = [line for line in lines[:reset] if line.startswith("reg ")]
    assert lines[reset + 3:reset + 3 + len(setup)] == setup
    assert lines[-7:-5] == ["submit 3", "wait_cmpl 3"]


def test_partition_merge_against_scalar():
    rng = np.random.default_rng(12)
    rows, lanes = 8, 6

    def random_state():
        s = (rng.standard_normal(rows) * rng.choice([1.0, 30.0, 1e4], rows)).astype(np.float32)
        lnw = rng.integers(-30 << 24, 1, rows).astype(np.int64)
        lnw[:2] = [-(1 << 31), (1 << 31) - 1]
        o = random_f32(rng, rows * lanes, -10, 10).reshape(rows, lanes)
        empty = rng.random(rows) < 0.2
        return arith.RowState(s, lnw, o, empty, np.zeros(rows, bool))

    for _ in range(20):
        a, b = random_state(), random_state()
        got = arith.merge_states(a, b)
        for r in range(rows):
            expected = scalar_merge(
                dict(s=float(a.s[r]), l=int(a.lnw[r]), empty=bool(a.empty[r]),
                     o=[float(v) for v in a.o[r]]),
                dict(s=float(b.s[r]), l=int(b.lnw[r]), empty=bool(b.empty[r]),
                     o=[float(v) for v in b.o[r]]))
            assert bool(got.empty[r]) == expected["empty"]
            if expected["empty"]:
                continue
            assert float(got.s[r]) == expected["s"] and int(got.lnw[r]) == expected["l"]
            assert [float(v) for v in got.o[r]] == expected["o"]


@pytest.mark.parametrize("seed", [38, 39, 40])
def test_random_faults_hit_one_job_each(seed):
    case = gen_case.build("random_faults", seed)
    codes = [result.code for result in case.results]
    assert sum(code not in (0, P["ERR_BT_OUT_OF_POOL"]) for code in codes) == len(case.faults)
    for result in case.results:
        if result.code == 0:
            check_against_f64(case, result)


@pytest.mark.parametrize("seed", [41, 42, 43])
def test_random_nonfinite_poisons_exactly_the_attending_rows(seed):
    case = gen_case.build("random_nonfinite", seed)
    poisoned_rows = 0
    for result in case.results:
        assert result.code == 0
        if result.desc.opcode == P["JOB_MERGE"]:
            continue
        for job_pass, state in result.rows:
            if job_pass.empty:
                continue
            rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
            with np.errstate(invalid="ignore"):
                key_bad = ~np.isfinite(k).all(axis=1) | ~np.isfinite(v).all(axis=1)
                row_bad = ~np.isfinite(q).all(axis=1) | (not np.isfinite(scale))
            expected = (attend & key_bad[None, :]).any(axis=1) | (row_bad & attend.any(axis=1))
            assert np.array_equal(state.poison[rows], expected)
            poisoned_rows += int(expected.sum())
            clean = ~expected & attend.any(axis=1)
            if clean.any():
                k_clean = np.where(np.isfinite(k), k, 0.0)
                v_clean = np.where(np.isfinite(v), v, 0.0)
                reference = accuracy.attention_f64(q[clean], k_clean, v_clean, scale,
                                                   attend[clean])
                error = np.abs(state.o[rows][clean] - reference) / np.abs(v_clean).max()
                assert error.max() <= accuracy.TARGET_MAX
    assert poisoned_rows > 0


# TREE JOBS


def tree_pair(case, seq, words, qpos, group=2, tokens=4, window=0, tindex=3, nodes=None,
              **fields):
    """A tree prefill over seq and a prefill with its queries and scales, both submitted."""
    accuracy.place_tree(case, tindex, words)
    nodes = nodes or len(words)
    tree = case.job(seq, opcode=P["JOB_PREFILL"], group=group, tokens=tokens, qpos=qpos,
                    window=window, tsize=nodes, tindex=tindex, **fields)
    plain = case.job(seq, opcode=P["JOB_PREFILL"], group=group, tokens=tokens, qpos=qpos,
                     window=window, **fields)
    plain.q_addr, plain.aux_addr = tree.q_addr, tree.aux_addr
    case.submit(tree)
    case.submit(plain)
    return tree, plain


def same_writes(a, b):
    return len(a.writes) == len(b.writes) and all(
        np.array_equal(x[1], y[1]) for x, y in zip(a.writes, b.writes))


@pytest.mark.parametrize("dtype, group, tokens", [(FP8, 2, 4), (INT8, 1, 8), (BF16, 8, 1)])
def test_chain_tree_matches_causal_prefill(dtype, group, tokens):
    case = CaseBuilder(61)
    length, nodes = 300, 40
    seq = case.add_sequence(length, 16, dtype, 128, heads=2)
    prefix = length - nodes
    pairs = [tree_pair(case, seq, accuracy.chain_tree(nodes), prefix + 7, group, tokens,
                       kvheads=2),
             tree_pair(case, seq, accuracy.chain_tree(nodes), prefix, group, tokens,
                       window=100, tindex=5, kvheads=2),
             tree_pair(case, seq, accuracy.chain_tree(nodes), length - tokens, group, tokens,
                       window=65, tindex=6, kvheads=2)]
    case.run()
    results = case.results
    for tree, plain in zip(results[0::2], results[1::2]):
        assert tree.code == 0 and plain.code == 0
        assert not all(data.view("<u2").max() == 0 for _, data in tree.writes)
    assert same_writes(results[0], results[1])
    assert same_writes(results[2], results[3])
    # the tree's keys start at PREFIX - W + 1, the prefill's at QPOS - W + 1
    assert results[4].rows[0][0].kfirst == prefix - 64
    check_against_f64(case, results[4])
    for tree, plain in zip(results[4].rows, results[5].rows):
        tree_rows = accuracy.pass_inputs(case, results[4], tree[0])[5]
        plain_rows = accuracy.pass_inputs(case, results[5], plain[0])[5]
        assert np.array_equal(tree_rows[:, -plain_rows.shape[1]:], plain_rows)
        assert not tree_rows[:, :-plain_rows.shape[1]].any()


def test_tree_attend_rule():
    desc = Descriptor(opcode=P["JOB_PREFILL"], group=4, tokens=2, length=110, qpos=103,
                      tsize=10, window=70)
    rows, lo, hi = model.row_bounds(desc)
    assert list(lo[:8]) == [31] * 8 and list(hi[:8]) == [109] * 8
    assert list(model.tree_nodes(desc)[:8]) == [3] * 4 + [4] * 4
    job_pass, = model.job_passes(desc)
    assert (job_pass.kfirst, job_pass.klast) == (31, 109)
    bitmaps = np.array([0b1001, 0b1001, 0, 0, 0b10110, 0b10110, 0b10110, 0b10110], np.uint64)
    attend = model.attend_matrix(desc, job_pass, bitmaps)
    keys = np.arange(31, 110)
    # node 3: two bits, lo_r = 100 + 2 - 70 = 32; tree keys 100 and 103
    assert list(keys[attend[0]]) == list(range(32, 100)) + [100, 103]
    # an empty bitmap counts as one bit: lo_r = 31
    assert list(keys[attend[2]]) == list(range(31, 100))
    # node 4: three bits, lo_r = 33
    assert list(keys[attend[7]]) == list(range(33, 100)) + [101, 102, 104]
    desc.window = 0
    rows, lo, hi = model.row_bounds(desc)
    job_pass, = model.job_passes(desc)
    attend = model.attend_matrix(desc, job_pass, bitmaps)
    assert job_pass.kfirst == 0 and list(np.flatnonzero(attend[4])) == list(range(100)) + [
        101, 102, 104]


def test_tree_bits_above_size_and_other_nodes_are_ignored():
    case = CaseBuilder(62)
    length, nodes = 90, 20
    seq = case.add_sequence(length, 16, FP8, 64)
    rng = np.random.default_rng(3)
    clean = accuracy.random_tree(rng, nodes)
    noisy = [word | (int(rng.integers(0, 1 << 44)) << nodes) for word in clean]
    noisy += [int(rng.integers(0, 1 << 63)) for _ in range(64 - nodes)]
    first, _ = tree_pair(case, seq, clean, length - nodes + 5, tindex=2)
    second, _ = tree_pair(case, seq, noisy, length - nodes + 5, tindex=9, nodes=nodes)
    second.q_addr, second.aux_addr = first.q_addr, first.aux_addr
    case.run()
    assert same_writes(case.results[0], case.results[2])
    words = model.tree_bitmaps(case.results[2].desc, case.regs, case.mem)
    assert [int(w) for w in words] == [clean[5 + r // 2] for r in range(8)]
    check_against_f64(case, case.results[0])


def test_empty_bitmaps_without_prefix_write_zeros():
    case = CaseBuilder(63)
    nodes = 24
    seq = case.add_sequence(nodes, 16, BF16, 128)
    words = [0] * nodes
    words[6] = 1 << 6
    accuracy.place_tree(case, 0, words)
    prefill = case.job(seq, opcode=P["JOB_PREFILL"], group=4, tokens=2, qpos=5, tsize=nodes)
    part = case.job(seq, opcode=P["JOB_PARTITION"], group=4, tokens=2, qpos=5, tsize=nodes,
                    part_pages=1, part_count=2)
    case.submit(prefill)
    case.submit(part)
    case.submit(accuracy.merge_job(case, part))
    case.run()
    prefill, part, merge = case.results
    assert [r.code for r in case.results] == [0, 0, 0]
    # node 5 attends nothing, node 6 only itself
    assert [bool(data.any()) for _, data in prefill.writes] == [False] * 4 + [True] * 4
    flags = [int(data[8]) for _, data in part.writes]
    assert flags == [1] * 4 + [0] * 4 + [1] * 8
    assert [bool(data.any()) for _, data in merge.writes] == [False] * 4 + [True] * 4
    for (_, a), (_, b) in zip(prefill.writes, merge.writes):
        assert np.array_equal(a, b)


def test_tree_partition_merge_matches_whole_tree():
    case = CaseBuilder(64)
    length, nodes, group = 700, 64, 2
    seq = case.add_sequence(length, 16, INT8, 128, heads=2)
    accuracy.place_tree(case, 4, accuracy.random_tree(np.random.default_rng(8), nodes))
    fields = dict(group=group, tokens=4, qpos=length - 10, tsize=nodes, tindex=4, kvheads=2)
    prefill = case.job(seq, opcode=P["JOB_PREFILL"], **fields)
    whole = case.job(seq, opcode=P["JOB_PARTITION"], part_pages=44, part_count=1, **fields)
    split = case.job(seq, opcode=P["JOB_PARTITION"], part_pages=10, part_count=5, **fields)
    for desc in (whole, split):
        desc.q_addr, desc.aux_addr = prefill.q_addr, prefill.aux_addr
    case.submit(prefill)
    for desc in (whole, split):
        case.submit(desc)
        case.submit(accuracy.merge_job(case, desc))
    case.run()
    prefill, whole, whole_merge, split, split_merge = case.results
    assert not any(r.code for r in case.results)
    assert whole_merge.desc.tokens == 4 and len(split_merge.writes) == 2 * 8
    # one partition is taken as it is, so its merge is the prefill bit for bit
    assert same_writes(prefill, whole_merge)
    offsets = [addr - whole_merge.desc.out_addr for addr, _ in whole_merge.writes]
    assert offsets == [model.row_offset(prefill.desc, k, r) for k in range(2) for r in range(8)]
    for (job_pass, merged), (_, direct) in zip(split_merge.rows, prefill.rows):
        rows = np.flatnonzero(job_pass.rows)
        v_max = np.abs(accuracy.pass_inputs(case, prefill, prefill.rows[0][0])[3]).max()
        assert np.abs(merged.o[rows] - direct.o[rows]).max() <= 2.0 ** -9 * v_max
    check_against_f64(case, prefill)


def test_references_take_the_tree_mask():
    case = CaseBuilder(65)
    length, nodes = 72, 64
    seq = case.add_sequence(length, 16, BF16, 128)
    accuracy.place_tree(case, 0, accuracy.random_tree(np.random.default_rng(6), nodes))
    case.submit(case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, qpos=length - 20,
                         tsize=nodes, smscale=0.5))
    case.run()
    result = case.results[0]
    check_against_f64(case, result)
    (job_pass, state), = result.rows
    rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
    assert 0 < attend[:, 8:].sum() < 8 * nodes // 2
    wrong = accuracy.attention_f64(q, k, v, scale, np.ones_like(attend))
    assert (np.abs(state.o[rows] - wrong) / np.abs(v).max()).max() > accuracy.TARGET_MAX


def tree_nan_case(seed, bad_key, corrupt="k"):
    case = CaseBuilder(seed)
    length, nodes, d = 120, 16, 128
    values = case.random_elements((1, length, d), FP8)
    keys = case.random_elements((1, length, d), FP8)
    (keys if corrupt == "k" else values)[0, bad_key, 3] = np.nan
    seq = case.add_sequence(length, 16, FP8, d, keys=keys, values=values)
    words = accuracy.random_tree(np.random.default_rng(seed), nodes)
    accuracy.place_tree(case, 0, words)
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, qpos=length - 8,
                   tsize=nodes)
    case.submit(job)
    case.run()
    return case, words


@pytest.mark.parametrize("seed, corrupt", [(71, "k"), (72, "v"), (73, "k")])
def test_nan_tree_key_poisons_the_rows_naming_it(seed, corrupt):
    prefix, member = 104, 9
    case, words = tree_nan_case(seed, prefix + member, corrupt)
    result = case.results[0]
    expected = [bool(words[8 + r] >> member & 1) for r in range(8)]
    assert any(expected) and not all(expected)
    poisoned = [bool((data.view("<u2") == 0x7FC0).all()) for _, data in result.writes]
    assert poisoned == expected and result.nonfinite
    case, _ = tree_nan_case(seed, 50, corrupt)
    assert all((data.view("<u2") == 0x7FC0).all() for _, data in case.results[0].writes)


def test_flagged_query_of_a_row_without_keys_writes_zeros():
    case = CaseBuilder(74)
    seq = case.add_sequence(16, 16, FP8, 64)
    accuracy.place_tree(case, 0, [0] * 8 + [0b11] * 8)
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, qpos=6, tsize=16)
    case.submit(job)
    case.mem.write(job.q_addr, np.full(64 * 8, 0x7FC0, "<u2"))
    case.run()
    result = case.results[0]
    rows = [data.view("<u2") for _, data in result.writes]
    assert [int(row.max()) for row in rows] == [0, 0] + [0x7FC0] * 6


def test_tree_reads_every_page_from_lo_and_its_bitmap_beats():
    case = CaseBuilder(75, pool_pages=512)
    length, nodes = 200, 64
    seq = case.add_sequence(length, 16, FP8, 128)
    words = [1 << n for n in range(nodes)]
    accuracy.place_tree(case, 7, words)
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=4, tokens=2, qpos=length - 5,
                   window=70, tsize=nodes, tindex=7)
    case.submit(job)
    case.run()
    result = case.results[0]
    # keys 67 to 199: entries 4 to 12, although the rows name only keys 68 onwards
    assert model.needed_pages(job, model.job_passes(job)[0]) == list(range(4, 13))
    beats = [addr for code, addr, _ in result.reads if code == P["ERR_BT_READ"]]
    assert beats == [seq.bt_addr, seq.bt_addr + 32]
    record = case.regs.mask_base + 512 * 7
    # nodes 59 and 60, bytes 472 to 487 of the record
    assert [r for r in result.reads if r[0] == P["ERR_MASK_READ"]] == [
        (P["ERR_MASK_READ"], record + 448, record + 511)]
    desc = result.desc
    desc.qpos = length - 4
    assert model.mask_burst(desc, case.regs) == (record + 480, record + 511)
    desc.qpos, desc.tokens, desc.group = length - nodes + 3, 8, 1
    assert model.mask_burst(desc, case.regs) == (record, record + 95)


def test_tree_out_of_pool_page_that_no_bitmap_names():
    case = CaseBuilder(76, pool_pages=512)
    length, nodes = 160, 48
    pages = case.alloc_pages(10)
    pages[8] = 600
    seq = case.add_sequence(length, 16, FP8, 128, pages=pages)
    # keys 128 to 143 (page 8) are tree tokens 16 to 31, named by no node
    words = [(1 << n) | 1 for n in range(nodes)]
    accuracy.place_tree(case, 0, words)
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=8, tokens=1, qpos=length - 2,
                   tsize=nodes)
    case.submit(job)
    case.run()
    assert case.results[0].code == P["ERR_BT_OUT_OF_POOL"]


def test_empty_tree_pass_reads_no_bitmap():
    case = CaseBuilder(77)
    length, nodes = 400, 10
    seq = case.add_sequence(length, 16, FP8, 128)
    accuracy.place_tree(case, 0, accuracy.chain_tree(nodes))
    job = case.job(seq, opcode=P["JOB_PARTITION"], group=4, tokens=2, qpos=length - 2,
                   window=100, tsize=nodes, part_pages=8, part_count=4)
    case.submit(job)
    case.run()
    result = case.results[0]
    # keys 291 to 399: partitions 2 and 3 hold keys, 0 and 1 none
    assert [job_pass.empty for job_pass, _ in result.rows] == [True, True, False, False]
    assert sum(1 for r in result.reads if r[0] == P["ERR_MASK_READ"]) == 2
    flags = [int(data[8]) for _, data in result.writes]
    assert flags == [1] * 16 + [0] * 16


def tree_fault_case(faults, tokens=4):
    case = CaseBuilder(78)
    length, nodes = 100, 30
    seq = case.add_sequence(length, 16, FP8, 128)
    record = accuracy.place_tree(case, 2, accuracy.random_tree(case.rng, nodes))
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=2, tokens=tokens, qpos=length - 30,
                   tsize=nodes, tindex=2)
    case.submit(job)
    for first, last in faults(job, record):
        case.fault(first, last)
    case.run()
    return case.results[0]


def test_tree_mask_read_errors():
    # nodes 0 to 3 are bytes 0 to 31 of the record, one beat
    result = tree_fault_case(lambda job, record: [(record + 31, record + 31)])
    assert result.code == P["ERR_MASK_READ"] and result.codes == (P["ERR_MASK_READ"],)
    entry, mask = result.completion()
    assert bits_at(entry, 24, 8) == 0x0B and mask == 0xFFFFFFFB
    result = tree_fault_case(lambda job, record: [(record + 32, record + 40)])
    assert result.code == 0
    # nodes 0 and 1 only: node 3's word shares their beat
    result = tree_fault_case(lambda job, record: [(record + 24, record + 31)], tokens=2)
    assert result.code == P["ERR_MASK_READ"]
    result = tree_fault_case(lambda job, record: [(record + 32, record + 32)], tokens=2)
    assert result.code == 0
    result = tree_fault_case(lambda job, record: [(record + 24, record + 24),
                                                  (job.q_addr, job.q_addr)])
    assert result.code == P["ERR_Q_READ"]
    assert result.codes == (P["ERR_Q_READ"], P["ERR_MASK_READ"])
    entry, mask = result.completion()
    assert mask == 0xFFFFFFF3
    result = tree_fault_case(lambda job, record: [(record, record), (job.bt_addr, job.bt_addr)])
    assert result.code == P["ERR_BT_READ"] and result.codes == (P["ERR_BT_READ"],)


# TREE PARSE CHECKS


def valid_tree(**fields):
    desc = valid_decode()
    desc.opcode = P["JOB_PARTITION"]
    desc.group, desc.tokens = 4, 2
    desc.part_pages, desc.part_count = 7, 1
    desc.out_addr = 0x4020
    desc.qpos, desc.tsize, desc.tindex = 95, 10, 5
    for key, value in fields.items():
        setattr(desc, key, value)
    if desc.opcode != P["JOB_PARTITION"] and "out_addr" not in fields:
        desc.out_addr = 0x4000
    return desc


TREE_REGS = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256,
                       mask_base=(1 << 48) - 8 * 512)

TREE_MALFORMED = [
    ("MAL_TOKENS", dict(tsize=0, qpos=0)),
    ("MAL_TOKENS", dict(tokens=3)),
    ("MAL_TOKENS", dict(opcode=P["JOB_DECODE"], tsize=0, qpos=0, part_pages=0, part_count=0)),
    ("MAL_TOKENS", dict(opcode=P["JOB_MERGE"], tokens=3, tsize=0)),
    ("MAL_POSITION", dict(qpos=99)),
    ("MAL_POSITION", dict(opcode=P["JOB_PREFILL"], qpos=99, part_pages=0, part_count=0)),
    ("MAL_POSITION", dict(tsize=0, tokens=1)),
    ("MAL_RESERVED", dict(rsvd7b=1)),
    ("MAL_TREE_SIZE", dict(tsize=65)),
    ("MAL_TREE_SIZE", dict(opcode=P["JOB_DECODE"], tokens=1, qpos=0, part_pages=0,
                           part_count=0, tsize=127)),
    ("MAL_TREE_SIZE", dict(opcode=P["JOB_MERGE"], tsize=100)),
    ("MAL_TREE_JOB", dict(opcode=P["JOB_DECODE"], tokens=1, qpos=0, part_pages=0,
                          part_count=0)),
    ("MAL_TREE_JOB", dict(opcode=P["JOB_MERGE"], tsize=64)),
    ("MAL_TREE_LENGTH", dict(length=50, tsize=60, qpos=45)),
    ("MAL_TREE_POSITION", dict(qpos=89)),
    ("MAL_TREE_WINDOW", dict(window=1)),
    ("MAL_TREE_WINDOW", dict(window=64)),
    ("MAL_TREE_RANGE", dict(tindex=8)),
    ("MAL_TREE_RANGE", dict(tindex=0xFFFF)),
]


@pytest.mark.parametrize("name, fields", TREE_MALFORMED)
def test_each_tree_check_rejects(name, fields):
    desc = valid_tree(**fields)
    assert model.parse_check(desc, TREE_REGS) == P[name]
    result = model.run_job(desc.pack(), TREE_REGS, gen_case.Memory(), 2)
    assert result.code == P["ERR_DESC_MALFORMED"] and result.reads == []


# (fields, earlier check), each pair failing both
TREE_PAIRS = [
    (dict(tsize=65), dict(rsvd1=1), "MAL_RESERVED"),
    (dict(tsize=65), dict(group=0), "MAL_GROUP"),
    (dict(opcode=P["JOB_MERGE"], tsize=70), dict(rsvd0=1), "MAL_RESERVED"),
    (dict(opcode=P["JOB_DECODE"], tokens=1, qpos=0, part_pages=0, part_count=0),
     dict(tsize=66), "MAL_TREE_SIZE"),
    (dict(opcode=P["JOB_MERGE"], tsize=64), dict(part_count=0), "MAL_PARTITION"),
    (dict(length=50, tsize=60, qpos=45), dict(rsvd7b=1), "MAL_RESERVED"),
    (dict(length=50, tsize=60, qpos=45), dict(qpos=49), "MAL_POSITION"),
    (dict(qpos=89), dict(kvheads=0), "MAL_KV_HEADS"),
    (dict(qpos=60), dict(window=3, length=60), "MAL_POSITION"),
    (dict(qpos=60), dict(tokens=8), "MAL_TOKENS"),
    (dict(window=5), dict(qpos=80), "MAL_TREE_POSITION"),
    (dict(window=5), dict(q_addr=0x2100), "MAL_ALIGN"),
    (dict(tindex=8), dict(window=10), "MAL_TREE_WINDOW"),
    (dict(tindex=8), dict(length=9, qpos=0, tokens=1), "MAL_TREE_LENGTH"),
    (dict(tindex=8), dict(rsvd7b=1), "MAL_RESERVED"),
]


@pytest.mark.parametrize("fields, earlier, name", TREE_PAIRS)
def test_tree_checks_in_order(fields, earlier, name):
    assert model.parse_check(valid_tree(**fields), TREE_REGS) != 0
    assert model.parse_check(valid_tree(**dict(fields, **earlier)), TREE_REGS) == P[name]


def test_valid_tree_descriptors_pass():
    assert model.parse_check(valid_tree(), TREE_REGS) == 0
    assert model.parse_check(valid_tree(tindex=7), TREE_REGS) == 0
    assert model.parse_check(valid_tree(window=65), TREE_REGS) == 0
    assert model.parse_check(valid_tree(tsize=64, length=64, qpos=0, tokens=1), TREE_REGS) == 0
    assert model.parse_check(valid_tree(opcode=P["JOB_PREFILL"], part_pages=0, part_count=0,
                                        out_addr=0x4000), TREE_REGS) == 0
    merge = valid_tree(opcode=P["JOB_MERGE"], tsize=0, tokens=2, group=4, tindex=0xFFFF)
    assert model.parse_check(merge, TREE_REGS) == 0
    # TREE_INDEX outside tree jobs is ignored
    for fields in (dict(opcode=P["JOB_DECODE"], tokens=1, qpos=0, part_pages=0, part_count=0,
                        out_addr=0x4000), dict(tokens=1, qpos=0)):
        assert model.parse_check(valid_tree(tsize=0, tindex=0xFFFF, **fields), TREE_REGS) == 0
    # the low bits of MASK_BASE read as zero
    regs = model.Regs(pool_pages=100, page_stride=16384, mask_base=(1 << 48) - 1)
    assert model.parse_check(valid_tree(tindex=7), regs) == 0


# KEY ROTATION

# The angle table and gain constant of the arithmetic specification, Key rotation
SPEC_ANGLES = [1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215, 2608, 1304,
               652, 326, 163, 81, 41]
SPEC_GAIN = 450251
ROTATION_BOUND = 2.0 ** -13.1  # of the larger abs element of the pair
QUARTER = 1 << 46


def rotate_scalar(x, y, phase):
    """The rotation steps on Python integers, checking the word widths as they go."""
    elements = [tuple(int(v) for v in x), tuple(int(v) for v in y)]
    tops = [e + m.bit_length() - 1 for _, m, e in elements if m]
    if not tops:
        return (0, 0, 0), (0, 0, 0)
    top = max(tops)

    def aligned(s, m, e):
        value = (m * SPEC_GAIN) >> (top - e)
        return -value if s else value

    u, v = aligned(*elements[0]), aligned(*elements[1])
    assert abs(u) < 1 << 20 and abs(v) < 1 << 20
    phase = int(phase)
    quarter = ((phase >> 46) + ((phase >> 45) & 1)) % 4
    z = (phase >> 24) & ((1 << 22) - 1)
    z = z - (1 << 22) if z >= 1 << 21 else z
    for i, angle in enumerate(SPEC_ANGLES, start=1):
        d = 1 if z >= 0 else -1
        u, v = u - d * (v >> i), v + d * (u >> i)
        z -= d * angle
        assert abs(u) < 1 << 21 and abs(v) < 1 << 21 and abs(z) <= 1 << 21
    for _ in range(quarter):
        u, v = -v, u

    def element(w):
        mag = (abs(w) + 16) >> 5
        return (int(w < 0), mag, top - 14) if mag else (0, 0, 0)

    return element(u), element(v)


def key_values(element):
    """float64 values of elements (sign, mag, exp)."""
    sign, mag, exp = (np.asarray(part) for part in element)
    return np.where(sign == 1, -1.0, 1.0) * mag * np.exp2(exp.astype(np.float64))


def rotation_error(x, y, phase):
    """Largest error of both rotated elements against float64, as a fraction of the
    larger abs element of the pair (pairs of zeros left out)."""
    got_x, got_y = arith.rotate_pairs(x, y, phase)
    xv, yv = key_values(x), key_values(y)
    angle = 2 * np.pi * (np.asarray(phase, np.float64) / 2.0 ** 48)
    exact_x = xv * np.cos(angle) - yv * np.sin(angle)
    exact_y = xv * np.sin(angle) + yv * np.cos(angle)
    largest = np.maximum(np.abs(xv), np.abs(yv))
    error = np.maximum(np.abs(key_values(got_x) - exact_x), np.abs(key_values(got_y) - exact_y))
    live = largest > 0
    return error[live] / largest[live]


def random_pairs(rng, dtype, count):
    top = 1 << 16 if dtype == BF16 else 256
    codes = rng.integers(0, top, size=(2, count))
    return fp.decode_element(codes[0], dtype), fp.decode_element(codes[1], dtype)


def edge_phases(rng, count):
    """Random phases, with a third near quarter-turn and eighth-turn edges."""
    phase = rng.integers(0, 1 << 48, count)
    edge = rng.random(count) < 0.33
    eighths = rng.integers(0, 8, count) << 45
    phase[edge] = (eighths[edge] + rng.integers(-(1 << 25), 1 << 25, edge.sum())) % (1 << 48)
    return phase


def test_rotation_constants_match_the_specification():
    assert list(arith.ROPE_ANGLES) == SPEC_ANGLES and arith.ROPE_GAIN == SPEC_GAIN
    fresh = [round(2.0 ** 24 * np.arctan(2.0 ** -i) / (2 * np.pi)) for i in range(1, 17)]
    gain = np.prod([np.sqrt(1 + 2.0 ** (-2 * i)) for i in range(1, 17)])
    assert fresh == SPEC_ANGLES and round(2.0 ** 19 / gain) == SPEC_GAIN
    assert abs(gain - 1.1644353) < 1e-7 and sum(SPEC_ANGLES) > 1 << 21


@pytest.mark.parametrize("dtype", [FP8, INT8, BF16])
def test_rotation_against_scalar_steps(dtype):
    rng = np.random.default_rng(40 + dtype)
    x, y = random_pairs(rng, dtype, 3000)
    phase = edge_phases(rng, 3000)
    phase[:8] = [0, 1 << 45, (1 << 45) - 1, 3 << 45, (1 << 48) - 1, 1 << 24, (1 << 24) - 1,
                 (1 << 47) + (1 << 45)]
    got_x, got_y = arith.rotate_pairs(x, y, phase)
    for i in range(phase.size):
        want_x, want_y = rotate_scalar([part[i] for part in x], [part[i] for part in y],
                                       phase[i])
        assert tuple(int(part[i]) for part in got_x) == want_x, i
        assert tuple(int(part[i]) for part in got_y) == want_y, i


def test_zero_pair_stays_zero():
    rng = np.random.default_rng(44)
    phase = edge_phases(rng, 64)
    for sign_x, sign_y in ((0, 0), (1, 0), (1, 1)):
        zero_x = (np.full(64, sign_x), np.zeros(64, int), rng.integers(-133, 122, 64))
        zero_y = (np.full(64, sign_y), np.zeros(64, int), rng.integers(-133, 122, 64))
        for element in arith.rotate_pairs(zero_x, zero_y, phase):
            assert not np.any(element[0]) and not np.any(element[1]) and not np.any(element[2])


@pytest.mark.parametrize("dtype", [FP8, INT8, BF16])
def test_angle_zero_returns_the_pair_within_the_bound(dtype):
    rng = np.random.default_rng(45 + dtype)
    x, y = random_pairs(rng, dtype, 20000)
    for phase in (0, (1 << 24) - 1, 1 << 48):
        error = rotation_error(x, y, np.full(20000, phase % (1 << 48)))
        assert error.max() < ROTATION_BOUND
    # bits 23:0 of the phase are dropped
    a = arith.rotate_pairs(x, y, np.zeros(20000, np.int64))
    b = arith.rotate_pairs(x, y, np.full(20000, (1 << 24) - 1))
    assert all(np.array_equal(p, q) for p, q in zip(a[0] + a[1], b[0] + b[1]))


def test_quarter_turns_fold_exactly():
    rng = np.random.default_rng(46)
    x, y = random_pairs(rng, BF16, 5000)
    phase = rng.integers(0, 1 << 48, 5000)
    base_x, base_y = arith.rotate_pairs(x, y, phase)
    def negate(element):
        return element[0] ^ (element[1] != 0), element[1], element[2]

    for turns, (want_x, want_y) in ((1, (negate(base_y), base_x)),
                                    (2, (negate(base_x), negate(base_y))),
                                    (3, (base_y, negate(base_x)))):
        got_x, got_y = arith.rotate_pairs(x, y, (phase + turns * QUARTER) % (1 << 48))
        for got, want in ((got_x, want_x), (got_y, want_y)):
            assert all(np.array_equal(g, w) for g, w in zip(got, want)), turns


def test_rotation_symmetries_within_the_bound():
    rng = np.random.default_rng(47)
    x, y = random_pairs(rng, BF16, 20000)
    phase = edge_phases(rng, 20000)
    def negated(element):
        return 1 - element[0], element[1], element[2]

    plain = [key_values(e) for e in arith.rotate_pairs(x, y, phase)]
    flipped = [key_values(e) for e in arith.rotate_pairs(negated(x), negated(y), phase)]
    swapped = [key_values(e) for e in arith.rotate_pairs(y, negated(x), phase)]
    largest = np.maximum(np.abs(key_values(x)), np.abs(key_values(y)))
    live = largest > 0
    for a, b in ((plain[0], -flipped[0]), (plain[1], -flipped[1]),
                 (plain[0], -swapped[1]), (plain[1], swapped[0])):
        assert (np.abs(a - b)[live] / largest[live]).max() < 2 * ROTATION_BOUND


@pytest.mark.parametrize("dtype", [FP8, INT8])
def test_every_code_pair_against_float64(dtype):
    codes = np.arange(256)
    first, second = np.meshgrid(codes, codes, indexing="ij")
    x = fp.decode_element(first.ravel(), dtype)
    y = fp.decode_element(second.ravel(), dtype)
    rng = np.random.default_rng(48 + dtype)
    error = rotation_error(x, y, edge_phases(rng, first.size))
    assert error.max() < ROTATION_BOUND


def test_every_exponent_against_float64():
    rng = np.random.default_rng(49)
    rows = []
    for biased in range(0, 256):
        for gap in (0, 1, 7, 8, 15, 16, 20, 26, 27, 40):
            count = 24
            high = (biased << 7) | rng.integers(0, 128, count)
            low_exp = np.maximum(biased - gap, 0)
            low = (low_exp << 7) | rng.integers(0, 128, count)
            signs = rng.integers(0, 2, (2, count)) << 15
            rows.append(np.stack([high | signs[0], low | signs[1]]))
    rows.append(np.array([[0x0001, 0x8001, 0x0001, 0x7F7F], [0x0000, 0x0001, 0x8002, 0x0001]]))
    codes = np.concatenate(rows, axis=1)
    swap = rng.random(codes.shape[1]) < 0.5
    codes[:, swap] = codes[::-1][:, swap]
    x = fp.decode_element(codes[0], BF16)
    y = fp.decode_element(codes[1], BF16)
    phase = edge_phases(rng, codes.shape[1])
    finite = ~(fp.element_nonfinite(codes[0], BF16) | fp.element_nonfinite(codes[1], BF16))
    error = rotation_error([p[finite] for p in x], [p[finite] for p in y], phase[finite])
    assert error.max() < ROTATION_BOUND
    exp_limit = 1 << (P["KEY_EXP_W"] - 1)
    top = np.maximum(np.where(x[1] > 0, x[2] + np.frexp(x[1].astype(float))[1] - 1, -999),
                     np.where(y[1] > 0, y[2] + np.frexp(y[1].astype(float))[1] - 1, -999))
    for element in arith.rotate_pairs(x, y, phase):
        sign, mag, exp = element
        assert mag.max() < 1 << P["KEY_MAG_W"]
        assert (-exp_limit <= exp).all() and (exp < exp_limit).all()
        assert np.array_equal(exp[mag > 0], (top - 14)[mag > 0])
        assert (sign[mag == 0] == 0).all() and (exp[mag == 0] == 0).all()
    assert top.min() == -133 and top.max() == 128


def test_largest_bf16_pair_at_45_degrees():
    x = fp.decode_element(np.array([0x7F7F, 0xFF7F]), BF16)
    y = fp.decode_element(np.array([0x7F7F, 0x7F7F]), BF16)
    got_x, got_y = arith.rotate_pairs(x, y, np.full(2, 1 << 45))
    assert got_x[2].max() == 127 - 14 and got_y[1].max() < 1 << 16
    values = key_values(got_y)
    assert np.isfinite(values).all()
    assert abs(values[0] / (np.sqrt(2) * 3.3895e38) - 1) < 1e-3


def test_key_words_pack_the_include_fields():
    assert P["KEY_W"] == 27 and P["KEY_SIGN_BIT"] == 26 and P["KEY_EXP_LSB"] == 16
    words = arith.pack_key([1, 0, 0], [0xABCD, 1, 0], [-147, 114, 0])
    assert list(words) == [1 << 26 | (1024 - 147) << 16 | 0xABCD, 114 << 16 | 1, 0]


def test_phases_are_exact_products():
    rng = np.random.default_rng(50)
    positions = np.concatenate([rng.integers(0, 1 << 24, 200), [0, 1, (1 << 24) - 1]])
    steps = np.concatenate([rng.integers(0, 1 << 48, 60), [0, 1, (1 << 48) - 1, 1 << 47]])
    got = arith.phases(positions, steps)
    for i, p in enumerate(positions):
        for k, f in enumerate(steps):
            assert int(got[i, k]) == (int(p) * int(f)) % (1 << 48)


@pytest.mark.parametrize("mode, width", [(1, 128), (1, 64), (1, 32), (2, 128), (2, 64),
                                         (2, 32), (1, 256), (2, 256)])
def test_rotate_key_pairs_and_passes_the_rest(mode, width):
    rng = np.random.default_rng(51 + width + mode)
    d = max(128, width)
    raw = rng.integers(0, 1 << 16, size=(5, d))
    key = fp.decode_element(raw, BF16)
    phase = rng.integers(0, 1 << 48, size=(5, width // 2))
    got = arith.rotate_key(key, phase, mode, width)
    for n in range(5):
        for i in range(width // 2):
            a, b = (2 * i, 2 * i + 1) if mode == 1 else (i, i + width // 2)
            want = rotate_scalar([part[n, a] for part in key], [part[n, b] for part in key],
                                 phase[n, i])
            assert tuple(int(part[n, a]) for part in got) == want[0]
            assert tuple(int(part[n, b]) for part in got) == want[1]
    for before, after in zip(key, got):
        assert np.array_equal(before[:, width:], after[:, width:])


# ROPE JOBS


def test_rope_descriptor_fields_sit_at_include_positions():
    desc = Descriptor(length=0xABCDEF, rope_mode=2, rope_dim=1, rsvd1=0xA, qpos=0x123456,
                      rope_index=0xC5)
    data = desc.pack()
    assert bits_at(data, 32, 24) == 0xABCDEF and bits_at(data, 56, 2) == 2
    assert bits_at(data, 58, 2) == 1 and bits_at(data, 60, 4) == 0xA
    assert bits_at(data, 64, 24) == 0x123456 and bits_at(data, 88, 8) == 0xC5
    assert Descriptor.unpack(data) == desc
    assert [Descriptor(hd=hd, rope_dim=code).rope_width for hd in (0, 1, 2)
            for code in (0, 1, 2)] == [64, 32, 16, 128, 64, 32, 256, 128, 64]


def test_rope_base_registers():
    regs = model.Regs(rope_base=0xF00D_8765_4FFF)
    writes = dict(regs.writes())
    assert writes[0x0C8] == 0x8765_4FFF and writes[0x0CC] == 0xF00D
    assert regs.rope_table == 0xF00D_8765_4000
    assert model.Regs(rope_base=0x1_0000_0000_1000).rope_table == 0x1000


ROPE_REGS = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256,
                       rope_base=(1 << 48) - 8 * 1024)


def rope_desc(**fields):
    desc = valid_decode()
    desc.rope_mode, desc.rope_dim, desc.rope_index = 1, 0, 7
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


MERGE_FIELDS = dict(opcode=P["JOB_MERGE"], part_count=2, dtype=0, smode=0)

ROPE_MALFORMED = [
    ("MAL_ROPE_MODE", dict(rope_mode=3)),
    ("MAL_ROPE_MODE", dict(rope_mode=3, rope_dim=3, rope_index=255)),
    ("MAL_ROPE_MODE", dict(MERGE_FIELDS, rope_mode=3)),
    ("MAL_ROPE_DIM", dict(rope_dim=3)),
    ("MAL_ROPE_DIM", dict(rope_mode=2, rope_dim=3, rope_index=255)),
    ("MAL_ROPE_JOB", dict(MERGE_FIELDS, rope_mode=1)),
    ("MAL_ROPE_JOB", dict(MERGE_FIELDS, rope_mode=2, rope_dim=3, rope_index=255)),
    ("MAL_ROPE_RANGE", dict(rope_index=8)),
    ("MAL_ROPE_RANGE", dict(rope_mode=2, rope_index=255)),
    ("MAL_ROPE_RANGE", dict(opcode=P["JOB_PARTITION"], part_pages=4, part_count=1,
                            out_addr=0x4020, rope_index=9)),
]


@pytest.mark.parametrize("name, fields", ROPE_MALFORMED)
def test_each_rope_check_rejects(name, fields):
    desc = rope_desc(**fields)
    assert model.parse_check(desc, ROPE_REGS) == P[name]
    result = model.run_job(desc.pack(), ROPE_REGS, gen_case.Memory(), 3)
    assert result.code == P["ERR_DESC_MALFORMED"] and result.reads == [] and not result.writes
    entry, _ = result.completion()
    assert bits_at(entry, 32, 8) == P[name] == {"MAL_ROPE_MODE": 23, "MAL_ROPE_DIM": 24,
                                                "MAL_ROPE_JOB": 25, "MAL_ROPE_RANGE": 26}[name]


# (fields failing a RoPE check, an earlier failing check, the sub-code)
ROPE_PAIRS = [
    (dict(rope_mode=3), dict(rsvd1=1), "MAL_RESERVED"),
    (dict(rope_mode=3), dict(group=0), "MAL_GROUP"),
    (dict(rope_dim=3), dict(rsvd0=1), "MAL_RESERVED"),
    (dict(rope_index=8), dict(q_addr=0x2100), "MAL_ALIGN"),
    (dict(rope_index=8), dict(rope_mode=3), "MAL_ROPE_MODE"),
    (dict(rope_index=8), dict(rope_dim=3), "MAL_ROPE_DIM"),
    (dict(rope_index=8), dict(tsize=3), "MAL_TREE_JOB"),
    (dict(MERGE_FIELDS, rope_mode=1), dict(part_count=0), "MAL_PARTITION"),
    (dict(MERGE_FIELDS, rope_mode=1), dict(tsize=1), "MAL_TREE_JOB"),
]


@pytest.mark.parametrize("fields, earlier, name", ROPE_PAIRS)
def test_rope_checks_come_last(fields, earlier, name):
    assert model.parse_check(rope_desc(**fields), ROPE_REGS) != 0
    assert model.parse_check(rope_desc(**dict(fields, **earlier)), ROPE_REGS) == P[name]


def test_rope_fields_ignored_where_unused():
    assert model.parse_check(rope_desc(), ROPE_REGS) == 0
    # the record of index 7 ends exactly at 2^48
    assert model.parse_check(rope_desc(rope_mode=2, rope_dim=2), ROPE_REGS) == 0
    assert model.parse_check(rope_desc(rope_mode=0, rope_dim=3, rope_index=255), ROPE_REGS) == 0
    merge = rope_desc(**MERGE_FIELDS, rope_mode=0, rope_dim=3, rope_index=255)
    assert model.parse_check(merge, ROPE_REGS) == 0
    # the low bits of ROPE_BASE read as zero
    regs = model.Regs(pool_pages=100, page_stride=16384, rope_base=(1 << 48) - 8 * 1024 + 0xFFF)
    assert model.parse_check(rope_desc(rope_index=7), regs) == 0
    assert model.parse_check(rope_desc(rope_index=8), regs) == P["MAL_ROPE_RANGE"]


def rope_case(seed, mode=1, rdim=0, dtype=FP8, d=128, length=300, steps=None, high=None,
              index=3, page_size=16, first=0, smode=None, **fields):
    """A case with one RoPE job over a fresh sequence; the job is returned, not submitted."""
    case = CaseBuilder(seed)
    smode = P["SMODE_NONE"] if dtype == BF16 else (smode or P["SMODE_HEAD"])
    seq = case.add_sequence(length, page_size, dtype, d, smode=smode, first=first)
    width = d >> rdim
    if steps is None:
        steps = case.rng.integers(0, 1 << 48, width // 2)
    case.place_rope(index, steps, high)
    fields = dict(dict(group=4), **fields)
    job = case.job(seq, smode=smode, rope_mode=mode, rope_dim=rdim, rope_index=index, **fields)
    return case, seq, job


def job_states(result):
    return [state for _, state in result.rows]


def same_states(a, b):
    return all(np.array_equal(x.o, y.o) and np.array_equal(x.poison, y.poison)
               for x, y in zip(job_states(a), job_states(b)))


@pytest.mark.parametrize("mode, rdim, d, dtype", [(1, 0, 128, FP8), (2, 1, 128, INT8),
                                                  (2, 0, 256, BF16), (1, 2, 64, FP8)])
def test_rope_decode_reads_its_record_and_meets_the_target(mode, rdim, d, dtype):
    case, seq, job = rope_case(80 + d + mode, mode, rdim, dtype, d, length=200)
    case.submit(job)
    case.run()
    result = case.results[0]
    assert result.code == 0
    record = case.regs.rope_base + 1024 * 3
    width = d >> rdim
    reads = [r for r in result.reads if r[0] == P["ERR_ROPE_READ"]]
    assert reads == [(P["ERR_ROPE_READ"], record, record + 4 * width - 1)]
    assert (4 * width) // 32 == width // 8
    check_against_f64(case, result)


def test_rope_reference_needs_the_rotation():
    case, seq, job = rope_case(85, length=64, steps=np.full(64, 1 << 44), smscale=1 / 256)
    case.submit(job)
    case.run()
    result = case.results[0]
    check_against_f64(case, result)
    job_pass, state = result.rows[0]
    rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
    result.desc.rope_mode = 0
    plain = accuracy.pass_inputs(case, result, job_pass)
    assert not np.allclose(plain[2], k)
    wrong = accuracy.attention_f64(q, plain[2], v, scale, attend)
    assert (np.abs(state.o[rows] - wrong) / np.abs(v).max()).max() > accuracy.TARGET_MAX


def test_rope_partition_reads_the_record_per_loaded_pass():
    case, seq, job = rope_case(86, 2, 1, length=400, opcode=P["JOB_PARTITION"], window=100,
                               part_pages=8, part_count=4, kvheads=1)
    case.submit(job)
    case.run()
    result = case.results[0]
    loaded = [not job_pass.empty for job_pass, _ in result.rows]
    assert loaded == [False, False, True, True]
    assert sum(1 for r in result.reads if r[0] == P["ERR_ROPE_READ"]) == 2


def test_rope_record_high_bits_are_ignored():
    rng = np.random.default_rng(87)
    steps = rng.integers(0, 1 << 48, 64)
    results = []
    for high in (None, rng.integers(1, 1 << 16, 64)):
        case, seq, job = rope_case(87, steps=steps, high=high, length=120)
        case.submit(job)
        case.run()
        results.append(case.results[0])
        if high is not None:
            assert list(model.rope_steps(job, case.regs, case.mem)) == list(steps)
    assert same_writes(*results) and results[0].writes


def test_rope_energy_past_r_scores_as_without_rope():
    """Queries that are zero on the rotated elements give the plain job's outputs."""
    for mode, rdim in ((1, 1), (2, 2)):
        case, seq, job = rope_case(88 + mode, mode, rdim, length=150)
        width = 128 >> rdim
        queries = case.mem.read(job.q_addr, 8 * 256).view("<u2").reshape(8, 128).copy()
        queries[:, :width] = 0
        case.mem.write(job.q_addr, queries)
        plain = Descriptor(**{**job.__dict__, "rope_mode": 0, "rope_dim": 0})
        case.submit(job)
        case.submit(plain)
        case.run()
        assert same_writes(*case.results) and case.results[0].writes
        # the rotation does change the key
        key = arith.key_format(np.arange(128) % 100 + 1, FP8)
        turned = arith.rotate_key([np.tile(part, (1, 1)) for part in key],
                                  np.full((1, width // 2), 1 << 44), mode, width)
        assert not np.array_equal(turned[1][0, :width], key[1][:width])


def test_rope_zero_steps_stay_close_to_the_plain_job():
    case, seq, job = rope_case(90, 2, 0, length=200, steps=np.zeros(64, np.int64))
    plain = Descriptor(**{**job.__dict__, "rope_mode": 0})
    case.submit(job)
    case.submit(plain)
    case.run()
    rope_result, plain_result = case.results
    v_max = np.abs(accuracy.pass_inputs(case, plain_result, plain_result.rows[0][0])[3]).max()
    for a, b in zip(job_states(rope_result), job_states(plain_result)):
        assert np.abs(a.o - b.o).max() <= 2.0 ** -9 * v_max
    check_against_f64(case, rope_result)


def test_rope_positions_are_absolute_in_partitions_and_windows():
    case, seq, job = rope_case(91, 1, 0, length=700, group=2, kvheads=1)
    steps = case.mem.read(case.regs.rope_base + 1024 * 3, 512).view("<u8").copy()
    whole = Descriptor(**{**job.__dict__, "opcode": P["JOB_PARTITION"], "part_pages": 44,
                          "part_count": 1})
    whole.out_addr = case.guarded(8 * 544, 512)
    split = Descriptor(**{**whole.__dict__, "part_pages": 5, "part_count": 9})
    split.out_addr = case.guarded(9 * 8 * 544, 512)
    window = Descriptor(**{**job.__dict__, "window": 77})
    window.out_addr = case.guarded(8 * 256, 512)
    for desc in (job, whole, split, window):
        case.submit(desc)
    case.submit(case.merge_job(split))
    case.run()
    decode, whole, split, window, merge = case.results
    assert not any(r.code for r in case.results)
    # one partition holding every key is the decode, bit for bit
    assert np.array_equal(decode.rows[0][1].o, whole.rows[0][1].o)
    v_max = np.abs(accuracy.pass_inputs(case, decode, decode.rows[0][0])[3]).max()
    assert np.abs(merge.rows[0][1].o - decode.rows[0][1].o).max() <= 2.0 ** -9 * v_max
    for result in (decode, window):
        check_against_f64(case, result)
    assert window.rows[0][0].kfirst == 700 - 77
    assert len(steps) == 64


def test_rope_near_the_last_position():
    length = (1 << 24) - 1
    case, seq, job = rope_case(92, 2, 0, BF16, 128, length=length, first=length - 70,
                               window=60, steps=[(1 << 48) - 1, 1 << 47, 12345678901] * 21 + [3])
    case.submit(job)
    case.run()
    result = case.results[0]
    assert result.code == 0 and result.rows[0][0].klast == length - 1
    check_against_f64(case, result)
    positions = model.key_positions(job, result.rows[0][0])
    assert positions[-1] == (1 << 24) - 2


def test_rope_read_errors():
    def run(faults, tokens=1, group=4):
        case, seq, job = rope_case(93, 1, 1, length=90, group=group, tokens=tokens)
        record = case.regs.rope_base + 1024 * 3
        case.submit(job)
        for first, last in faults(job, record):
            case.fault(first, last)
        case.run()
        return case.results[0]

    # R = 64: 32 words, bytes 0 to 255 of the record
    result = run(lambda job, record: [(record + 255, record + 255)])
    assert result.code == P["ERR_ROPE_READ"] == 0x0C and result.codes == (0x0C,)
    entry, mask = result.completion()
    assert bits_at(entry, 24, 8) == 0x0C and mask == 0xFFFFFFFB and not result.writes
    assert run(lambda job, record: [(record + 256, record + 1023)]).code == 0
    result = run(lambda job, record: [(record, record), (job.q_addr, job.q_addr)])
    assert result.code == P["ERR_Q_READ"]
    assert result.codes == (P["ERR_Q_READ"], P["ERR_ROPE_READ"])
    assert result.completion()[1] == 0xFFFFFFF3
    result = run(lambda job, record: [(record, record), (job.bt_addr, job.bt_addr)])
    assert result.code == P["ERR_BT_READ"] and result.codes == (P["ERR_BT_READ"],)


def test_rope_chain_tree_matches_rope_prefill():
    case = CaseBuilder(94)
    length, nodes = 260, 40
    seq = case.add_sequence(length, 16, INT8, 128, heads=1)
    case.place_rope(5, case.rng.integers(0, 1 << 48, 64))
    rope = dict(rope_mode=2, rope_dim=1, rope_index=5)
    pairs = [tree_pair(case, seq, accuracy.chain_tree(nodes), length - nodes + 9, 2, 4, **rope),
             tree_pair(case, seq, accuracy.chain_tree(nodes), length - 4, 2, 4, window=100,
                       tindex=4, **rope)]
    case.run()
    results = case.results
    assert not any(r.code for r in results)
    assert same_writes(results[0], results[1])
    check_against_f64(case, results[0])
    check_against_f64(case, results[2])
    record = case.regs.mask_base + 512 * 3
    masks = [r for r in results[0].reads if r[0] == P["ERR_MASK_READ"]]
    assert masks == [(P["ERR_MASK_READ"], record, record + 319)]
    assert len(pairs) == 2


def test_rope_tree_keys_sit_at_their_depth():
    case = CaseBuilder(95)
    length, nodes = 150, 17
    seq = case.add_sequence(length, 16, BF16, 64)
    words = accuracy.random_tree(np.random.default_rng(9), nodes)
    accuracy.place_tree(case, 0, words)
    case.place_rope(1, case.rng.integers(0, 1 << 48, 32))
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, qpos=length - 12,
                   tsize=nodes, rope_mode=1, rope_index=1)
    case.submit(job)
    case.run()
    result = case.results[0]
    job_pass = result.rows[0][0]
    positions = model.key_positions(job, job_pass, model.tree_words(job, case.regs, case.mem))
    prefix = length - nodes
    want = [j if j < prefix else prefix + bin(words[j - prefix]).count("1") - 1
            for j in range(job_pass.kfirst, job_pass.klast + 1)]
    assert list(positions) == want and want != list(range(job_pass.kfirst, length))
    check_against_f64(case, result)
    record = case.regs.mask_base
    assert [r for r in result.reads if r[0] == P["ERR_MASK_READ"]] == [
        (P["ERR_MASK_READ"], record, record + 159)]


def test_rope_nan_in_a_pair_poisons_the_attending_rows():
    case = CaseBuilder(96)
    length = 64
    keys = case.random_elements((1, length, 128), FP8)
    keys[0, 60, 5] = np.nan  # element 5 pairs with 4 (interleaved)
    seq = case.add_sequence(length, 16, FP8, 128, keys=keys)
    case.place_rope(0, case.rng.integers(0, 1 << 48, 64))
    job = case.job(seq, opcode=P["JOB_PREFILL"], group=1, tokens=8, qpos=56, rope_mode=1)
    case.submit(job)
    case.run()
    result = case.results[0]
    poisoned = [bool((data.view("<u2") == 0x7FC0).all()) for _, data in result.writes]
    assert poisoned == [False] * 4 + [True] * 4 and result.nonfinite


# FP4 CACHES

MX = P["BFMT_MX"]
NV = P["BFMT_NV"]
FP4 = P["DTYPE_FP4"]


def fp4_descriptor(**fields):
    desc = valid_decode()
    desc.dtype = FP4
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


@pytest.mark.parametrize("bfmt", [MX, NV])
def test_fp4_fold_is_exact_for_every_code_and_scale(bfmt):
    """The decoded element (sign, mag, exp) of every FP4 code under every scale code equals
    element x scale from ml_dtypes, and stays in the decoded-element format's ranges."""
    block = fp.block_elements(bfmt)
    codes = np.tile(np.resize(np.arange(16, dtype=np.uint8), block), (256, 1))
    scales = np.arange(256, dtype=np.uint8)[:, None]
    sign, mag, exp = fp.decode_fp4(codes, scales, bfmt)
    with np.errstate(invalid="ignore"):
        values = fp.fp4_values(codes, scales, bfmt)
    folded = np.where(sign == 1, -1.0, 1.0) * np.ldexp(mag.astype(float), exp.astype(np.int32))
    finite = ~np.isnan(values)
    assert np.array_equal(folded[finite], values[finite])
    assert mag.max() < 1 << P["DEC_MAG_W"]
    if bfmt == MX:
        assert (exp.min(), exp.max()) == (-128, 129)
        assert np.isnan(values[255]).all() and finite[:255].all()
    else:
        assert (exp.min(), exp.max(), mag.max()) == (-10, 6, 45)
        assert np.isnan(values[[0x7F, 0xFF]]).all() and finite.sum() == 254 * block
    assert -(1 << (P["DEC_EXP_W"] - 1)) <= exp.min() and exp.max() < 1 << (P["DEC_EXP_W"] - 1)


def test_fp4_element_codes():
    values = np.arange(16, dtype=np.uint8).view(fp.FP4).astype(float)
    assert list(values[:8]) == [0, 0.5, 1, 1.5, 2, 3, 4, 6]
    sign, mag, exp = fp.decode_fp4(np.arange(16), np.array([127, 127]), MX)
    assert list(mag[:8]) == [0, 1, 2, 3, 2, 3, 2, 3]
    assert list(exp[:8]) == [-1, -1, -1, -1, 0, 0, 1, 1]
    assert list(sign) == [0] * 8 + [1] * 8


def test_fp4_pack_order():
    codes = np.array([[1, 2, 3, 4, 15, 0]], np.uint8)
    packed = fp.pack_fp4(codes)
    assert list(packed[0]) == [0x21, 0x43, 0x0F]
    assert np.array_equal(fp.unpack_fp4(packed), codes)


def test_fp4_nonfinite_rule():
    """MX 255 and NV NaN scales flag whatever the elements, a folded element of 2^128 or
    more flags, and one just below does not (FP-2)."""
    zero = np.zeros((1, 32), np.uint8)
    assert fp.fp4_nonfinite(zero, np.array([[255]]), MX)[0]
    assert not fp.fp4_nonfinite(zero, np.array([[254]]), MX)[0]
    for code, scale, flagged in ((0x4, 254, True), (0x3, 254, False), (0xB, 254, False),
                                 (0xC, 254, True), (0x6, 253, True), (0x5, 253, False),
                                 (0xF, 253, True), (0x7, 252, False)):
        codes = zero.copy()
        codes[0, 7] = code
        assert fp.fp4_nonfinite(codes, np.array([[scale]]), MX)[0] == flagged, (code, scale)
    zero16 = np.zeros((1, 16), np.uint8)
    for scale, flagged in ((0x7F, True), (0xFF, True), (0x7E, False), (0xFE, False),
                           (0x00, False), (0x80, False)):
        codes = zero16.copy()
        codes[0, 3] = 0x7
        assert fp.fp4_nonfinite(codes, np.array([[scale]]), NV)[0] == flagged


def test_fp4_nv_scale_sign_and_zero():
    codes = np.array([[0x2] * 16 + [0xA] * 16])
    sign, mag, exp = fp.decode_fp4(codes, np.array([[0xB8, 0x00]]), NV)  # -1.0 and +0
    values = np.where(sign == 1, -1, 1) * np.ldexp(mag.astype(float), exp.astype(np.int32))
    assert list(values[0, :16]) == [-1.0] * 16 and not values[0, 16:].any()


@pytest.mark.parametrize("name, fields", [
    ("MAL_DTYPE", dict(bfmt=2)), ("MAL_DTYPE", dict(bfmt=3, smode=2)),
    ("MAL_SCALE_MODE", dict(smode=2)), ("MAL_SCALE_MODE", dict(smode=3)),
    ("MAL_SLICE_STRIDE", dict(kvfirst=16, kvheads=1, bfmt=MX)),
    ("MAL_SCALE_STRIDE", dict(kvfirst=4, kvheads=1, smode=0)),
    ("MAL_SCALE_STRIDE", dict(kvfirst=2, kvheads=1, smode=1, bfmt=NV)),
    ("MAL_RESERVED", dict(rsvd0=1, kvheads=1)),
])
def test_fp4_parse_checks(name, fields):
    """With PAGE_STRIDE 16 KB and SCALE_STRIDE 256 at d = 128 and 16-token pages: an FP4
    slice is 1 KB, and a token's block scales 4 bytes (MX) or 8 (NV)."""
    regs = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256)
    desc = fp4_descriptor(**fields)
    assert model.parse_check(desc, regs) == P[name]


def test_fp4_stride_bounds():
    regs = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256)
    for bfmt, heads in ((MX, 4), (NV, 2)):
        for smode in (0, 1):
            desc = fp4_descriptor(bfmt=bfmt, smode=smode, kvfirst=heads - 1, kvheads=1)
            assert model.parse_check(desc, regs) == 0
            desc.kvfirst = heads
            assert model.parse_check(desc, regs) == P["MAL_SCALE_STRIDE"]
    regs.scale_stride = 0
    assert model.parse_check(fp4_descriptor(), regs) == P["MAL_SCALE_STRIDE"]
    regs.scale_stride = 4096
    assert model.parse_check(fp4_descriptor(kvfirst=15, kvheads=1), regs) == 0
    assert model.parse_check(fp4_descriptor(kvfirst=16, kvheads=1), regs) == P[
        "MAL_SLICE_STRIDE"]
    # BLOCK_FMT is ignored by other cache types
    desc = fp4_descriptor(dtype=FP8, bfmt=3, kvfirst=0)
    assert model.parse_check(desc, regs) == 0


def test_fp4_job_reads_and_matches_float64():
    """An NV decode reads the beats of its block scales per page, K and V, and its FP32
    result is within the target of float64 on element x block scale x per-head scale."""
    import gen_fp4
    case = gen_fp4.Fp4Case(501)
    seq = case.add_fp4_sequence(70, 32, NV, 128, heads=2)
    desc = case.submit(case.fp4_job(seq, P["SMODE_HEAD"], group=8, kvheads=1, kvfirst=1,
                                    window=50))
    case.run()
    result = case.results[0]
    assert result.code == 0
    check_against_f64(case, result)
    # keys 20 to 69: page 0 tokens 20-31, page 1 all, page 2 tokens 0-5, 8 bytes a token
    k_reads = sorted(read[1:] for read in result.reads if read[0] == P["ERR_K_READ"]
                     and case.regs.kscale_base <= read[1] < case.regs.vscale_base)
    expected = []
    for index, (first, last) in enumerate(((20, 31), (0, 31), (0, 5))):
        base = case.scale_run(seq, 0, index, 1)
        expected.append((base + first * 8 // 32 * 32, base + (last * 8 + 7) // 32 * 32 + 31))
    assert k_reads == sorted(expected)
    v_reads = [read for read in result.reads if read[0] == P["ERR_V_READ"]
               and read[1] >= case.regs.vscale_base]
    assert len(v_reads) == 3


def test_fp4_flagged_value_poisons_attending_rows_only():
    """FP-2: V of key 0 is +6 at E8M0 254 and V of key 1 -4 at 254, both beyond FP32, so
    every row that attends them is poisoned."""
    import gen_fp4
    case = gen_fp4.Fp4Case(502)
    d = 128
    k_codes = np.zeros((1, 16, d), np.uint8)
    k_blocks = np.full((1, 16, d // 32), 127, np.uint8)
    v_codes = np.full((1, 16, d), 0x2, np.uint8)
    v_blocks = np.full((1, 16, d // 32), 127, np.uint8)
    v_codes[0, 0, 0] = 0x7
    v_blocks[0, 0, 0] = 254
    v_codes[0, 9, 33] = 0x3  # 1.5 x 2^127, finite
    v_blocks[0, 9, 1] = 254
    seq = case.add_fp4_sequence(16, 16, MX, d, codes=(k_codes, k_blocks, v_codes, v_blocks),
                                sprinkled=False)
    case.submit(case.fp4_job(seq, P["SMODE_NONE"], opcode=P["JOB_PREFILL"], group=1, tokens=8,
                             qpos=0, window=3))
    case.run()
    (_, state), = case.results[0].rows
    assert list(state.poison) == [True, True, True] + [False] * 5
    assert case.results[0].nonfinite


def test_fp1_chunk_saturates_before_the_head_scale():
    case = gen_case.build("fp4_saturate")
    outside = case.results[0].rows[0][1]
    inside = case.results[1].rows[0][1]
    assert abs(float(outside.o[0, 0])) < 0.01 and abs(float(inside.o[0, 0]) - 1.0) < 1e-3


@pytest.mark.parametrize("name", ["fp4_decode", "fp4_codes", "fp4_prefill"])
def test_fp4_scenario_within_target(name):
    case = gen_case.build(name)
    for result in case.results:
        assert result.code == 0
        if result.desc.opcode != P["JOB_MERGE"]:
            check_against_f64(case, result)


# SOFT CAP AND ALIBI: FIELDS, REGISTER AND PARSE CHECKS

DECODE = P["JOB_DECODE"]
PREFILL = P["JOB_PREFILL"]
PARTITION = P["JOB_PARTITION"]
LOGIT_READ = P["ERR_LOGIT_READ"]


def test_logit_descriptor_fields_sit_at_include_positions():
    desc = Descriptor(window=0x654321, logit_index=0xA7, kvfirst=0x2A, softcap=1, tsize=0x55)
    data = desc.pack()
    assert bits_at(data, 96, 24) == 0x654321 and bits_at(data, 120, 8) == 0xA7
    assert bits_at(data, 224, 6) == 0x2A and bits_at(data, 230, 2) == 1
    assert bits_at(data, 232, 7) == 0x55
    assert Descriptor.unpack(data) == desc
    assert bits_at(Descriptor(alibi=1).pack(), 230, 2) == 2
    assert Descriptor(logit_index=0xFF).pack()[15] == 0xFF


def test_logit_base_registers():
    regs = model.Regs(logit_base=0xBEEF_8765_4FFF)
    writes = dict(regs.writes())
    assert writes[0x0D0] == 0x8765_4FFF and writes[0x0D4] == 0xBEEF
    assert regs.logit_table == 0xBEEF_8765_4000
    assert model.Regs(logit_base=0x1_0000_0000_1000).logit_table == 0x1000
    assert dict(model.Regs().writes())[0x0D0] == 0 and dict(model.Regs().writes())[0x0D4] == 0
    assert P["LOGIT_REC_LOG2"] == 12 and LOGIT_READ == 0x0D


# records 0 to 7 of the logit table and of the frequency table end at or below 2^48
LOGIT_REGS = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256,
                        rope_base=(1 << 48) - 8 * 1024, logit_base=(1 << 48) - 8 * 4096)


def logit_desc(**fields):
    desc = valid_decode()
    desc.softcap, desc.logit_index = 1, 7
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


LOGIT_MALFORMED = [
    ("MAL_LOGIT_JOB", dict(MERGE_FIELDS)),
    ("MAL_LOGIT_JOB", dict(MERGE_FIELDS, softcap=0, alibi=1, logit_index=255)),
    ("MAL_LOGIT_JOB", dict(MERGE_FIELDS, alibi=1, logit_index=8)),
    ("MAL_LOGIT_RANGE", dict(logit_index=8)),
    ("MAL_LOGIT_RANGE", dict(softcap=0, alibi=1, logit_index=255)),
    ("MAL_LOGIT_RANGE", dict(alibi=1, logit_index=9, opcode=PARTITION, part_pages=4,
                             part_count=1, out_addr=0x4020)),
    ("MAL_LOGIT_RANGE", dict(softcap=0, alibi=1, logit_index=8, opcode=PREFILL, group=2,
                             tokens=4, qpos=90, tsize=10, tindex=1)),
]


@pytest.mark.parametrize("name, fields", LOGIT_MALFORMED)
def test_each_logit_check_rejects(name, fields):
    desc = logit_desc(**fields)
    assert model.parse_check(desc, LOGIT_REGS) == P[name]
    result = model.run_job(desc.pack(), LOGIT_REGS, gen_case.Memory(), 4)
    assert result.code == P["ERR_DESC_MALFORMED"] and result.reads == [] and not result.writes
    entry, mask = result.completion()
    assert bits_at(entry, 32, 8) == P[name] == {"MAL_LOGIT_JOB": 27,
                                                "MAL_LOGIT_RANGE": 28}[name]
    assert mask == 0xFFFFFFFB


# (fields failing a logit check, an earlier failing check, the sub-code)
LOGIT_PAIRS = [
    (dict(logit_index=8), dict(rsvd1=1), "MAL_RESERVED"),
    (dict(logit_index=8), dict(rsvd7b=1), "MAL_RESERVED"),
    (dict(logit_index=8), dict(group=0), "MAL_GROUP"),
    (dict(logit_index=8), dict(q_addr=0x2100), "MAL_ALIGN"),
    (dict(logit_index=8), dict(rope_mode=3), "MAL_ROPE_MODE"),
    (dict(logit_index=8), dict(rope_mode=1, rope_dim=3), "MAL_ROPE_DIM"),
    (dict(logit_index=8), dict(rope_mode=2, rope_index=8), "MAL_ROPE_RANGE"),
    (dict(logit_index=8), dict(tsize=3), "MAL_TREE_JOB"),
    (dict(alibi=1, logit_index=200), dict(tsize=65), "MAL_TREE_SIZE"),
    (dict(MERGE_FIELDS), dict(rope_mode=1), "MAL_ROPE_JOB"),
    (dict(MERGE_FIELDS), dict(rope_mode=3), "MAL_ROPE_MODE"),
    (dict(MERGE_FIELDS), dict(part_count=0), "MAL_PARTITION"),
    (dict(MERGE_FIELDS, alibi=1), dict(tsize=1), "MAL_TREE_JOB"),
    (dict(MERGE_FIELDS, alibi=1), dict(rsvd7b=1), "MAL_RESERVED"),
    (dict(MERGE_FIELDS, logit_index=200), dict(group=9), "MAL_GROUP"),
]


@pytest.mark.parametrize("fields, earlier, name", LOGIT_PAIRS)
def test_logit_checks_come_last(fields, earlier, name):
    assert model.parse_check(logit_desc(**fields), LOGIT_REGS) in (P["MAL_LOGIT_JOB"],
                                                                   P["MAL_LOGIT_RANGE"])
    assert model.parse_check(logit_desc(**dict(fields, **earlier)), LOGIT_REGS) == P[name]


def test_logit_fields_are_not_reserved_and_ignored_where_unused():
    # the record of index 7 ends exactly at 2^48
    assert model.parse_check(logit_desc(), LOGIT_REGS) == 0
    assert model.parse_check(logit_desc(softcap=0, alibi=1), LOGIT_REGS) == 0
    assert model.parse_check(logit_desc(alibi=1, logit_index=0), LOGIT_REGS) == 0
    # check 16 no longer covers word 3 bits 31:24 and word 7 bits 7:6
    regs = model.Regs(pool_pages=100, page_stride=16384, scale_stride=256)
    assert model.parse_check(logit_desc(alibi=1, logit_index=0xFF), regs) == 0
    # LOGIT_INDEX outside logit jobs is ignored, SOFTCAP and ALIBI clear on a merge too
    assert model.parse_check(logit_desc(softcap=0, logit_index=0xFF), LOGIT_REGS) == 0
    merge = logit_desc(**MERGE_FIELDS, softcap=0, logit_index=0xFF)
    assert model.parse_check(merge, LOGIT_REGS) == 0
    # the low bits of LOGIT_BASE read as zero, and the sum is compared without a wrap
    regs = model.Regs(pool_pages=100, page_stride=16384, logit_base=(1 << 48) - 8 * 4096 + 0xFFF)
    assert model.parse_check(logit_desc(logit_index=7), regs) == 0
    assert model.parse_check(logit_desc(logit_index=8), regs) == P["MAL_LOGIT_RANGE"]
    regs = model.Regs(pool_pages=100, page_stride=16384, logit_base=(1 << 48) - 4096)
    assert model.parse_check(logit_desc(logit_index=0), regs) == 0
    assert model.parse_check(logit_desc(logit_index=255), regs) == P["MAL_LOGIT_RANGE"]
    regs.logit_base = (1 << 64) - 4096
    assert model.parse_check(logit_desc(logit_index=0), regs) == 0


# SOFT CAP AND ALIBI: RECORD READS


def logit_job_case(seed, group=8, kvheads=1, kvfirst=0, length=40, d=64, dtype=FP8, cap=30.0,
                   slopes=None, index=3, **fields):
    """A case with a logit record at index and one job over a fresh sequence; the job is
    returned, not submitted. The slopes default to the 64-head ALiBi set, repeated over
    every query head."""
    case = CaseBuilder(seed)
    seq = case.add_sequence(length, 16, dtype, d, heads=kvfirst + kvheads)
    if slopes is None:
        slopes = accuracy.alibi_slopes(64) * 8
    accuracy.place_logit(case, index, cap, slopes)
    job = case.job(seq, group=group, kvheads=kvheads, kvfirst=kvfirst, logit_index=index,
                   **fields)
    return case, seq, job


def logit_reads(result):
    return [read[1:] for read in result.reads if read[0] == LOGIT_READ]


@pytest.mark.parametrize("group, kvfirst, kvheads", [(3, 1, 5), (5, 0, 4), (6, 2, 4),
                                                     (7, 3, 5), (8, 62, 2), (8, 0, 1)])
def test_slope_beats_of_each_pass(group, kvfirst, kvheads):
    """ALIBI reads beats 1 + floor(q0 / 8) to 1 + floor((q0 + G - 1) / 8) of the record,
    q0 = (KV_FIRST + h) G; SOFTCAP beat 0; both bits both bursts, with the queries."""
    for softcap, alibi in ((1, 1), (0, 1), (1, 0)):
        case, seq, job = logit_job_case(20 + group, group, kvheads, kvfirst, length=20,
                                        softcap=softcap, alibi=alibi)
        case.submit(job)
        case.run()
        result = case.results[0]
        assert result.code == 0
        record = case.regs.logit_base + 4096 * 3
        expected = []
        for h in range(kvheads):
            q0 = (kvfirst + h) * group
            if softcap:
                expected.append((record, record + 31))
            if alibi:
                expected.append((record + 32 * (1 + q0 // 8),
                                 record + 32 * (1 + (q0 + group - 1) // 8) + 31))
        assert logit_reads(result) == expected
        # each burst is read with the queries of its pass, in the same unordered group
        for group_reads in result.unordered:
            codes = [result.reads[i][0] for i in group_reads]
            assert codes.count(LOGIT_READ) == softcap + alibi
            assert P["ERR_Q_READ"] in codes
        if not alibi:
            continue
        spans = {(last - first + 1) // 32 for first, last in expected[softcap::1 + softcap]}
        if group in (3, 5, 6, 7):
            assert spans == {1, 2}
        if kvfirst + kvheads == 64:
            # query head 511 is the last slope, bytes 2076 to 2079 of the record (beat 64)
            assert expected[-1] == (record + 32 * 64, record + 32 * 64 + 31)


def test_logit_reads_follow_loaded_passes_only():
    case, seq, job = logit_job_case(30, 4, 2, 0, length=400, softcap=1, alibi=1,
                                    opcode=PARTITION, window=100, part_pages=8, part_count=4)
    case.submit(job)
    case.run()
    result = case.results[0]
    loaded = [not job_pass.empty for job_pass, _ in result.rows]
    assert loaded == [False, False, True, True] * 2
    assert len(logit_reads(result)) == 2 * 4
    flags = [int(data[8]) for _, data in result.writes]
    assert flags == ([1] * 8 + [0] * 8) * 2


def test_plain_jobs_ignore_the_logit_record():
    """A job without SOFTCAP and ALIBI reads no record whatever LOGIT_INDEX holds, and
    writes what it writes with LOGIT_INDEX 0."""
    case, seq, job = logit_job_case(31, 4, 2, 0, length=90, cap=np.uint32(0x7FC00000),
                                    slopes=np.full(64, 0x7F800000, np.uint32), index=255)
    plain = Descriptor(**{**job.__dict__, "logit_index": 0})
    case.submit(job)
    case.submit(plain)
    case.run()
    assert same_writes(*case.results) and case.results[0].writes
    assert not logit_reads(case.results[0]) and not case.results[0].nonfinite


def logit_fault_case(faults, seed=32, **fields):
    fields = dict(dict(softcap=1, alibi=1, kvheads=2, group=8), **fields)
    case, seq, job = logit_job_case(seed, length=50, **fields)
    record = case.regs.logit_base + 4096 * 3
    case.submit(job)
    for fault in faults(job, record):
        case.fault(*fault)
    case.run()
    return case.results[0]


def test_logit_read_errors():
    # bytes 4 to 31 are ignored but read with the CAP
    result = logit_fault_case(lambda job, record: [(record + 31, record + 31)])
    assert result.code == LOGIT_READ and result.codes == (LOGIT_READ,) and not result.writes
    entry, mask = result.completion()
    assert bits_at(entry, 24, 8) == 0x0D and bits_at(entry, 16, 1) == 1
    assert mask == 0xFFFFFFFB
    # KV head 1's slopes (beat 2) are read by the second pass alone
    result = logit_fault_case(lambda job, record: [(record + 64, record + 64)])
    assert result.code == LOGIT_READ
    assert logit_fault_case(lambda job, record: [(record + 96, record + 4095)]).code == 0
    # a CAP that the job does not use is not read, nor are slopes
    assert logit_fault_case(lambda job, record: [(record, record + 31)], softcap=0).code == 0
    assert logit_fault_case(lambda job, record: [(record + 32, record + 95)], alibi=0).code == 0
    # DECERR counts the same
    result = logit_fault_case(lambda job, record: [(record + 40, record + 40, "DECERR")],
                              kvheads=1)
    assert result.code == LOGIT_READ
    # racing with the query read of the same pass
    result = logit_fault_case(lambda job, record: [(record, record), (job.q_addr, job.q_addr)])
    assert result.code == P["ERR_Q_READ"] and result.codes == (P["ERR_Q_READ"], LOGIT_READ)
    assert result.completion()[1] == 0xFFFFFFF3
    result = logit_fault_case(lambda job, record: [(record, record), (job.bt_addr, job.bt_addr)])
    assert result.code == P["ERR_BT_READ"] and result.codes == (P["ERR_BT_READ"],)


def test_counted_logit_faults_place_an_error_on_a_later_pass():
    def counted(nth, jobs=1):
        case, seq, job = logit_job_case(33, group=8, kvheads=2, length=50, softcap=1)
        record = case.regs.logit_base + 4096 * 3
        for _ in range(jobs):
            case.submit(Descriptor(**job.__dict__))
        case.fault(record, record, nth=nth)
        case.run()
        return [result.code for result in case.results]

    assert counted(1) == [LOGIT_READ]
    assert counted(2) == [LOGIT_READ]
    assert counted(3) == [0]
    # the count runs over the ring: the third read is the first pass of the second job
    assert counted(3, jobs=2) == [0, LOGIT_READ]


# SOFT CAP AND ALIBI: POSITIONS


def test_query_positions_of_each_job_type():
    last = (1 << 24) - 1
    desc = Descriptor(opcode=DECODE, group=5, length=1000)
    assert list(model.query_positions(desc)) == [999] * 5 + [0] * 3
    desc = Descriptor(opcode=PARTITION, group=8, length=last, part_pages=1, part_count=1)
    assert list(model.query_positions(desc)) == [last - 1] * 8
    desc = Descriptor(opcode=PREFILL, group=2, tokens=3, length=50, qpos=20)
    assert list(model.query_positions(desc)) == [20, 20, 21, 21, 22, 22, 0, 0]
    desc = Descriptor(opcode=PREFILL, group=1, tokens=8, length=last, qpos=last - 8)
    assert list(model.query_positions(desc)) == list(range(last - 8, last))


def test_tree_rows_and_keys_sit_at_their_depth():
    # PREFIX 100, nodes 3 to 6; node 3 has two bits, node 4 none (depth 1), node 5 four,
    # node 6 one
    words = [0b1, 0b11, 0b101, 0b1001, 0, 0b100111, 0b1000000, 0b10000001, 0, 0b1111111111]
    for opcode, fields in ((PREFILL, {}), (PARTITION, dict(part_pages=7, part_count=1))):
        desc = Descriptor(opcode=opcode, group=2, tokens=4, length=110, qpos=103, tsize=10,
                          **fields)
        assert list(model.query_positions(desc, words)) == [101, 101, 100, 100, 103, 103,
                                                            100, 100]
        job_pass, = model.job_passes(desc)
        positions = model.key_positions(desc, job_pass, words)
        assert list(positions[:100]) == list(range(100))
        assert list(positions[100:]) == [100, 101, 101, 101, 100, 103, 100, 101, 100, 109]
    desc = Descriptor(opcode=PREFILL, group=8, tokens=1, length=110, qpos=109, tsize=10)
    assert list(model.query_positions(desc, words)) == [109] * 8


def logit_tree_case(seed, words, qpos, group=1, tokens=8, length=120, softcap=0, alibi=1,
                    rope=False, **fields):
    case = CaseBuilder(seed)
    seq = case.add_sequence(length, 16, BF16, 64)
    accuracy.place_tree(case, 2, words)
    accuracy.place_logit(case, 1, 4.0, [0.5, 0.25, 0.125, 1.0, 2.0 ** -5, 0.75, 0.0625, 2.0])
    if rope:
        case.place_rope(0, case.rng.integers(0, 1 << 48, 16))
        fields = dict(fields, rope_mode=2, rope_dim=1)
    job = case.job(seq, opcode=PREFILL, group=group, tokens=tokens, qpos=qpos,
                   tsize=len(words), tindex=2, softcap=softcap, alibi=alibi, logit_index=1,
                   smscale=0.25, **fields)
    case.submit(job)
    case.run()
    return case, case.results[0]


@pytest.mark.parametrize("softcap, alibi, rope", [(0, 1, False), (1, 1, True), (1, 0, False)])
def test_logit_tree_jobs_read_their_words_and_meet_the_target(softcap, alibi, rope):
    nodes = 30
    words = accuracy.random_tree(np.random.default_rng(7), nodes)
    case, result = logit_tree_case(34, words, 120 - nodes + 11, softcap=softcap, alibi=alibi,
                                   rope=rope)
    assert result.code == 0
    record = case.regs.mask_base + 512 * 2
    masks = [read[1:] for read in result.reads if read[0] == P["ERR_MASK_READ"]]
    if alibi or rope:
        # every node's word: 240 bytes, beats 0 to 7
        assert masks == [(record, record + 255)]
    else:
        # nodes 11 to 18: bytes 88 to 151
        assert masks == [(record + 64, record + 159)]
    check_against_f64(case, result)


def test_alibi_reference_needs_the_depth_positions():
    """A tree whose nodes sit two levels deep: with key positions j the bias differs."""
    nodes = 16
    words = accuracy.tree_from_parents([-1, -1] + list(range(0, 14)))
    case, result = logit_tree_case(35, words, 120 - 8, alibi=1)
    check_against_f64(case, result)
    (job_pass, state), = result.rows
    rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
    logit = accuracy.logit_inputs(case, result, job_pass)
    flat = logit._replace(kpos=np.arange(job_pass.kfirst, job_pass.klast + 1),
                          qpos=np.array([112 + r for r in range(8)]))
    assert not np.array_equal(flat.kpos, logit.kpos)
    wrong = accuracy.attention_f64(q, k, v, scale, attend, flat)
    assert (np.abs(state.o[rows] - wrong) / np.abs(v).max()).max() > accuracy.TARGET_MAX
    assert len(words) == nodes


@pytest.mark.parametrize("softcap, alibi", [(0, 1), (1, 1), (1, 0)])
def test_chain_tree_with_logit_matches_causal_prefill(softcap, alibi):
    """SC-3: without a window the chain tree writes exactly what the prefill writes; with a
    window it is held to float64."""
    case = CaseBuilder(36 + softcap)
    length, nodes = 200, 40
    seq = case.add_sequence(length, 16, INT8, 128, heads=2)
    accuracy.place_logit(case, 6, 20.0, accuracy.alibi_slopes(8))
    logit = dict(softcap=softcap, alibi=alibi, logit_index=6, kvheads=2)
    tree_pair(case, seq, accuracy.chain_tree(nodes), length - nodes + 5, 2, 4, **logit)
    tree_pair(case, seq, accuracy.chain_tree(nodes), length - 4, 2, 4, window=100, tindex=4,
              **logit)
    case.run()
    results = case.results
    assert not any(r.code for r in results)
    assert same_writes(results[0], results[1])
    for result in results:
        check_against_f64(case, result)
    counts = [len(logit_reads(result)) for result in results]
    assert counts == [2 * (softcap + alibi)] * 4


# SOFT CAP AND ALIBI: NON-FINITE CAP AND SLOPES


def poisoned_rows(result):
    return [bool((data.view("<u2") == 0x7FC0).all()) for _, data in result.writes]


@pytest.mark.parametrize("bits", [0x7FC00000, 0x7F800000, 0xFF800000, 0x7F800001])
def test_nonfinite_cap_flags_every_row_with_a_key(bits):
    results = []
    for softcap, alibi in ((1, 0), (1, 1), (0, 1)):
        case = CaseBuilder(37)
        seq = case.add_sequence(16, 16, FP8, 64)
        accuracy.place_tree(case, 0, [0] * 8 + [0b11] * 8)
        accuracy.place_logit(case, 0, np.uint32(bits), [0.5])
        job = case.job(seq, opcode=PREFILL, group=1, tokens=8, qpos=6, tsize=16,
                       softcap=softcap, alibi=alibi)
        case.submit(job)
        case.run()
        results.append(case.results[0])
        rows = [data.view("<u2") for _, data in case.results[0].writes]
        # nodes 6 and 7 attend no key and write zeros
        assert [int(row.max()) for row in rows[:2]] == [0, 0]
    assert poisoned_rows(results[0]) == [False] * 2 + [True] * 6 and results[0].nonfinite
    assert poisoned_rows(results[1]) == [False] * 2 + [True] * 6
    assert not any(poisoned_rows(results[2])) and not results[2].nonfinite


def test_nonfinite_slopes_flag_their_own_rows():
    nan, inf, ninf = (np.uint32(0x7FC00000), np.uint32(0x7F800000), np.uint32(0xFF800000))
    slopes = np.array([0x3F800000, nan, 0x3F000000, inf, 0x00000001, ninf, 0x80000000,
                       0x3E800000], np.uint32)
    results = []
    for softcap, alibi, nan_key in ((0, 1, False), (1, 1, True), (1, 0, False)):
        case = CaseBuilder(38)
        keys = case.random_elements((2, 48, 64), FP8)
        if nan_key:
            keys[0, 41, 7] = np.nan
        seq = case.add_sequence(48, 16, FP8, 64, heads=2, keys=keys)
        accuracy.place_logit(case, 9, 16.0, slopes)
        # KV head 0 at G = 4 takes query heads 0 to 3 (1.0, NaN, 0.5 and inf), and KV
        # head 1 query heads 4 to 7 (a subnormal, -inf, -0 and 0.25)
        job = case.job(seq, opcode=PREFILL, group=4, tokens=2, qpos=40, window=2, kvheads=2,
                       softcap=softcap, alibi=alibi, logit_index=9)
        case.submit(job)
        case.run()
        results.append(case.results[0])
    head_1 = [False, True, False, False] * 2
    assert poisoned_rows(results[0]) == [False, True] * 4 + head_1 and results[0].nonfinite
    # key 41 of KV head 0 is seen by token 1 alone (rows 4 to 7)
    assert poisoned_rows(results[1]) == [False, True, False, True] + [True] * 4 + head_1
    assert not any(poisoned_rows(results[2])) and not results[2].nonfinite


# SOFT CAP AND ALIBI: SCORES OF WHOLE JOBS


def test_zero_slopes_write_what_the_plain_job_writes():
    results = []
    for slope in (0x00000000, 0x80000000, 0x00000001, 0x807FFFFF):
        case, seq, job = logit_job_case(39, 4, 2, 0, length=150, dtype=INT8, alibi=1,
                                        slopes=np.full(8, slope, np.uint32))
        case.submit(job)
        case.submit(Descriptor(**{**job.__dict__, "alibi": 0}))
        case.run()
        assert same_writes(*case.results) and case.results[0].writes
        results.append(case.results[0])
    assert all(same_writes(results[0], other) for other in results[1:])


def logit_spread_job(seed, cap, slopes, spread, **fields):
    case = CaseBuilder(seed)
    seq = case.add_sequence(700, 16, FP8, 128, heads=1)
    accuracy.place_logit(case, 0, cap, slopes)
    job = case.job(seq, group=8, softcap=int(cap is not None), alibi=int(slopes is not None),
                   **fields)
    job.smscale = int(fp.f32_bits(accuracy.score_scale(case, job, spread)))
    return case, seq, job


@pytest.mark.parametrize("cap, slopes, spread", [(30.0, None, 2.0), (None, "8", 20.0),
                                                 (5.0, "12", 10.0), (100.0, "64", 0.3)])
def test_logit_decode_partitions_merge_and_meet_the_target(cap, slopes, spread):
    """One partition holding every key is the decode bit for bit, and the split
    partitions merge within the target, because every partition uses the same p_q."""
    if slopes is not None:
        slopes = accuracy.alibi_slopes(int(slopes))[:8]
    case, seq, job = logit_spread_job(40, cap, slopes, spread)
    whole = Descriptor(**{**job.__dict__, "opcode": PARTITION, "part_pages": 44,
                          "part_count": 1})
    whole.out_addr = case.guarded(8 * 544, 512)
    split = Descriptor(**{**whole.__dict__, "part_pages": 5, "part_count": 9})
    split.out_addr = case.guarded(9 * 8 * 544, 512)
    for desc in (job, whole, split):
        case.submit(desc)
    case.submit(case.merge_job(split))
    case.run()
    decode, whole, split, merge = case.results
    assert not any(r.code for r in case.results)
    assert np.array_equal(decode.rows[0][1].o, whole.rows[0][1].o)
    assert len(logit_reads(split)) == 9 * len(logit_reads(decode))
    check_against_f64(case, decode)
    v_max = np.abs(accuracy.pass_inputs(case, decode, decode.rows[0][0])[3]).max()
    assert np.abs(merge.rows[0][1].o - decode.rows[0][1].o).max() <= 2.0 ** -9 * v_max


def test_alibi_near_the_last_position():
    length = (1 << 24) - 1
    case = CaseBuilder(41)
    seq = case.add_sequence(length, 64, BF16, 128, first=length - 200)
    accuracy.place_logit(case, 0, None, [1.0, 0.5, 2.0 ** -4, 2.0 ** -8])
    job = case.job(seq, group=4, window=150, alibi=1, smscale=0.3)
    case.submit(job)
    case.run()
    result = case.results[0]
    assert result.code == 0 and result.rows[0][0].klast == length - 1
    check_against_f64(case, result)


def test_alibi_reference_needs_the_bias():
    case, seq, job = logit_spread_job(42, None, accuracy.alibi_slopes(8), 5.0)
    case.submit(job)
    case.run()
    result = case.results[0]
    check_against_f64(case, result)
    (job_pass, state), = result.rows
    rows, q, k, v, scale, attend = accuracy.pass_inputs(case, result, job_pass)
    wrong = accuracy.attention_f64(q, k, v, scale, attend)
    assert (np.abs(state.o[rows] - wrong) / np.abs(v).max()).max() > accuracy.TARGET_MAX


def one_key_case(seed, slopes, cap=None, group=4, opcode=PARTITION):
    """A BF16 job at d = 64 over nine keys. Key 0 scores 1.5, and keys 1 to 8 score -1000
    and are dropped, so a partition job's state holds key 0's transformed score with
    ln w = 0. The query sits at position 8, so key 0's distance is -8."""
    d = 64
    keys = np.zeros((1, 9, d))
    keys[0, 0, 0] = 1.5
    keys[0, 1:, 0] = -1000.0
    values = np.zeros((1, 9, d))
    values[0, 0, :] = np.arange(d) / 32 - 1
    values[0, 1:, :] = 7.0
    case = CaseBuilder(seed)
    seq = case.add_sequence(9, 16, BF16, d, keys=keys, values=values)
    accuracy.place_logit(case, 0, cap, slopes)
    fields = dict(part_pages=1, part_count=1) if opcode == PARTITION else {}
    job = case.job(seq, opcode=opcode, group=group, softcap=int(cap is not None),
                   alibi=int(slopes is not None), smscale=1.0, **fields)
    query = np.zeros((job.group, d))
    query[:, 0] = 1.0
    case.mem.write(job.q_addr, fp.encode_elements(query, BF16))
    case.submit(job)
    case.run()
    return case.results[0], values[0, 0]


def header_scores(result):
    return [float(data.view("<f4")[0]) for _, data in result.writes]


def test_bias_by_hand():
    # s' = 1.5 + m (0 - 8)
    result, v0 = one_key_case(43, [0.25, 0.5, 0.125, 1.0])
    assert header_scores(result) == [-0.5, -2.5, 0.5, -6.5]
    assert all(int(data.view("<u4")[1]) == 0 for _, data in result.writes)
    for _, data in result.writes:
        assert np.array_equal(data.view("<f4")[8:], v0.astype(np.float32))


# SOFT CAP AND ALIBI: TANH


def tanh_bits(values):
    return fp.f32_bits(arith.tanh_t(fp.bits_f32(np.asarray(values, np.uint32)))).astype(np.int64)


def test_tanh_outside_the_table():
    cases = {
        0x00000000: 0x00000000, 0x80000000: 0x00000000,  # zeros read as +0
        0x00000001: 0x00000000, 0x807FFFFF: 0x00000000,  # subnormals read as zero
        0x00800000: 0x00800000, 0x80800000: 0x80800000,  # T = u below 2^-13
        0x38FFFFFF: 0x38FFFFFF, 0xB8FFFFFF: 0xB8FFFFFF,  # 2^-13 - 2^-37
        0x41000000: 0x3F800000, 0xC1000000: 0xBF800000,  # 8 and above: +-1
        0x7F7FFFFF: 0x3F800000, 0xFF7FFFFF: 0xBF800000,
        0x7F800000: 0x7FC00000, 0xFF800000: 0x7FC00000,  # non-finite u
        0x7FC00000: 0x7FC00000, 0xFFFFFFFF: 0x7FC00000, 0x7F800001: 0x7FC00000,
    }
    assert list(tanh_bits(list(cases))) == list(cases.values())


def tanh_by_hand(u):
    """T(u) of the table, step by step as the arithmetic note states it, on integers."""
    u_bits = int(fp.f32_bits(np.float32(u)))
    biased, frac = (u_bits >> 23) & 0xFF, u_bits & 0x7FFFFF
    e = biased - 127
    assert 114 <= biased <= 129
    if e < 0:
        k, x, p = 16 * (e + 13) + (frac >> 19), frac & 0x7FFFF, e
    else:
        k, x, p = 208 + 32 * e + (frac >> 18), frac & 0x3FFFF, 0
    a0, a1, a2 = (int(v) for v in arith.TANH_TABLE[k])
    q = (x * x) >> 20
    y = a0 + ((a1 * x + 4 * a2 * q) >> 18)
    magnitude = r32_fraction(Fraction(y) * Fraction(2) ** (p - 26))
    return k, y, -magnitude if u_bits >> 31 else magnitude


def test_tanh_segments_by_hand():
    # u = 1: binade 0, k = 208, x = 0, so T = R32(A0 2^-26)
    k, y, value = tanh_by_hand(1.0)
    assert k == 208 and y == arith.TANH_TABLE[208][0]
    # u = 2^-1 (1 + 2^-5): k = 192, x = 2^18, q = 2^16, so Y = A0 + A1 + A2
    k, y, value = tanh_by_hand(0.515625)
    assert k == 192 and y == sum(int(v) for v in arith.TANH_TABLE[192])
    for u in (1.0, 0.515625, -0.515625, 2.0 ** -13, 7.99999952, 1.0 + 2.0 ** -19, 3.0,
              -0.1234567, 2.0 ** -13 * 1.9999999):
        k, y, value = tanh_by_hand(u)
        assert float(arith.tanh_t(np.float32(u))) == value, u
        assert abs(value - math.tanh(float(np.float32(u)))) <= 2.0 ** -18 * abs(
            math.tanh(float(np.float32(u))))


def test_tanh_against_both_readings_of_the_note():
    """The model's T and the generator's evaluation agree on every edge and at random."""
    rng = np.random.default_rng(44)
    edges = fp.f32_bits(np.asarray(arith.TANH_EDGES, np.float32)).astype(np.int64)
    values = np.concatenate([(edges[:, None] + np.arange(-3, 4)).ravel(),
                             rng.integers(0, 1 << 32, 1 << 16)]) & 0xFFFFFFFF
    values = np.concatenate([values, values ^ (1 << 31)])
    table = gen_tanh_table.committed_table()
    assert np.array_equal(tanh_bits(values), gen_tanh_table.tanh_bits(values, table))
    assert np.array_equal(np.array(table, np.int64), arith.TANH_TABLE)
    assert len(table) == 304 and len(arith.TANH_EDGES) == 305


def test_committed_tanh_table_matches_the_fit():
    table, _ = gen_tanh_table.tanh_table()
    assert np.array_equal(np.array(table, np.int64), arith.TANH_TABLE)


def tanh_sample():
    """Every binade, both signs, each segment edge with its neighbours and random points
    in every segment."""
    rng = np.random.default_rng(45)
    edges = fp.f32_bits(np.asarray(arith.TANH_EDGES, np.float32)).astype(np.int64)
    near = (edges[:, None] + np.arange(-4, 5)).ravel()
    inside = np.concatenate([lo + rng.integers(0, hi - lo, 64) for lo, hi in
                             zip(edges[:-1], edges[1:])])
    binades = (np.arange(256)[:, None] << 23 | rng.integers(0, 1 << 23, (256, 16))).ravel()
    values = np.concatenate([near, inside, binades, [0x7F7FFFFF, 0x00800000, 0]])
    values = values[(values & 0x7F800000) != 0x7F800000]
    return np.unique(values)


def test_tanh_is_odd_monotone_and_bounded():
    magnitudes = tanh_sample()
    positive = fp.bits_f32(tanh_bits(magnitudes)).astype(np.float64)
    negative = fp.bits_f32(tanh_bits(magnitudes | (1 << 31))).astype(np.float64)
    assert np.array_equal(negative, -positive)
    # positive FP32 bit patterns sort as their values
    assert (np.diff(positive) >= 0).all()
    assert (np.abs(positive) <= 1).all()
    u = fp.bits_f32(magnitudes).astype(np.float64)
    assert (positive[u >= 8] == 1).all() and (positive[u < 8] < 1).all()
    assert positive[u >= 2.0 ** -126].min() > 0 and not positive[u < 2.0 ** -126].any()


def test_tanh_within_its_bound_of_math_tanh():
    magnitudes = tanh_sample()
    u = fp.bits_f32(magnitudes).astype(np.float64)
    got = fp.bits_f32(tanh_bits(magnitudes)).astype(np.float64)
    worst = 0.0
    for value, t in zip(u, got):
        reference = math.tanh(value if value >= 2.0 ** -126 else 0.0)
        if reference == 0:
            assert t == 0
            continue
        worst = max(worst, abs(t - reference) / reference)
    assert 2.0 ** -22 < worst <= 2.0 ** -18


def test_cap_by_hand():
    cap = np.float32(30.0)
    big = np.float32(9.0)
    # beyond 8 T is 1, so c is CAP, with the sign of u, and a negative CAP flips it
    assert float(arith.capped(big, cap)) == 30.0 and float(arith.capped(-big, cap)) == -30.0
    assert float(arith.capped(big, np.float32(-20.0))) == -20.0
    assert float(arith.capped(np.float32(3e38), np.float32(3e38))) == float(np.float32(3e38))
    # zero, subnormal and zero-CAP products are +0
    for u, c in ((0.0, 30.0), (-0.0, 30.0), (1e-40, 30.0), (5.0, 0.0), (5.0, -0.0),
                 (5.0, 1e-40), (-5.0, -1e-40)):
        got = arith.capped(np.float32(u), np.float32(c))
        assert int(fp.f32_bits(got)) == 0, (u, c)
    # below 2^-13 T is u, so c = R32(CAP u): 30 (1 + 2^-23) 2^-14 is 30 2^-14 plus 1.875
    # ulps of 2^-33, which round to two
    u = np.float32(2.0 ** -14 * (1 + 2.0 ** -23))
    assert float(arith.capped(u, cap)) == r32_fraction(30 * Fraction(float(u)))
    assert float(arith.capped(u, cap)) == 30 * 2.0 ** -14 + 2.0 ** -32
    # u = 1: c = R32(30 R32(A0 2^-26))
    t = tanh_by_hand(1.0)[2]
    assert float(arith.capped(np.float32(1.0), cap)) == r32_fraction(30 * Fraction(t))
    # non-finite u or CAP
    for u, c in ((np.inf, 30.0), (np.nan, 30.0), (1.0, np.inf), (1.0, -np.inf), (1.0, np.nan)):
        got = arith.capped(np.float32(u), np.float32(c))
        assert int(fp.f32_bits(got)) == 0x7FC00000


def test_bias_and_sum_by_hand():
    def b(m, distance):
        return float(arith.bias(np.float32(m), distance))

    def s(c, bias_value):
        return float(arith.biased(np.float32(c), np.float32(bias_value)))

    assert b(0.5, -3) == -1.5 and b(-0.25, 8) == -2.0
    # 3 (1 + 2^-23) = 3 + 1.5 ulps of 3: the tie goes to the even 3 + 2^-21
    assert b(1 + 2.0 ** -23, 3) == 3 + 2.0 ** -21
    # the largest distances are exact, and the product saturates
    assert b(1.0, (1 << 24) - 1) == (1 << 24) - 1 and b(1.0, -(1 << 24) + 1) == -(1 << 24) + 1
    assert b(2.0 ** 120, (1 << 24) - 1) == float(np.finfo(np.float32).max)
    assert b(-2.0 ** 120, (1 << 24) - 1) == -float(np.finfo(np.float32).max)
    # zero distance, zero and subnormal slopes give +0
    for m, distance in ((-0.75, 0), (-0.0, 7), (1e-40, (1 << 24) - 1), (-1e-40, 3)):
        assert int(fp.f32_bits(arith.bias(np.float32(m), distance))) == 0
    assert b(2.0 ** -126, -1) == -2.0 ** -126
    assert int(fp.f32_bits(arith.bias(np.float32(np.nan), 0))) == 0x7FC00000
    assert int(fp.f32_bits(arith.bias(np.float32(-np.inf), 5))) == 0x7FC00000
    # s' = R32(c + b)
    assert s(1.25, -1.5) == -0.25
    assert int(fp.f32_bits(arith.biased(np.float32(1.0), np.float32(-1.0)))) == 0
    assert s(2.0 ** 24, 1.0) == 2.0 ** 24 and s(2.0 ** 24, 3.0) == 2.0 ** 24 + 4
    assert s(3e38, 3e38) == float(np.finfo(np.float32).max)
    assert s(1e-40, 1.0) == 1.0
    assert int(fp.f32_bits(arith.biased(np.float32(np.inf), np.float32(-1.0)))) == 0x7FC00000


def test_bias_against_fractions():
    rng = np.random.default_rng(46)
    slopes = random_f32(rng, 2000, -140, 110)
    distance = rng.integers(-(1 << 24) + 1, 1 << 24, 2000)
    distance[:300] = rng.integers(-3, 4, 300)
    c = random_f32(rng, 2000, -30, 30)
    b = arith.bias(slopes, distance)
    s = arith.biased(c, b)
    for i in range(2000):
        want_b = r32_fraction(Fraction(flushed(slopes[i])) * int(distance[i]))
        assert float(b[i]) == want_b
        assert float(s[i]) == r32_fraction(Fraction(flushed(c[i])) + Fraction(want_b))


def test_cap_and_bias_of_a_job_by_hand():
    # SOFTCAP alone: s = R32(16 T(1.5)), exact because 16 is a power of two. The other
    # keys cap at -16, more than 20 below.
    result, v0 = one_key_case(47, None, cap=16.0, group=2)
    t = tanh_by_hand(1.5)[2]
    assert header_scores(result) == [16 * t] * 2
    # both: s' = R32(16 T(1.5) + m (0 - 8))
    result, v0 = one_key_case(48, [0.25, 1.0, 0.125], cap=16.0, group=3)
    assert header_scores(result) == [r32_fraction(Fraction(16 * t) - 8 * Fraction(m))
                                     for m in (0.25, 1.0, 0.125)]
    # a decode writes key 0's V as BF16
    result, v0 = one_key_case(49, [0.25, 1.0], cap=16.0, group=2, opcode=DECODE)
    for _, data in result.writes:
        assert np.array_equal(data.view("<u2"), fp.f32_to_bf16_bits(v0.astype(np.float32)))


# SOFT CAP AND ALIBI: ACCURACY CHECKS


def test_sc1_case_inside_and_outside_the_restated_domain():
    worst, got, want, largest = accuracy.sc1_case(2.0 ** 13 / 100, 100.0)
    assert largest * 100 == pytest.approx(16.0) and worst <= accuracy.TARGET_MAX
    worst, got, want, largest = accuracy.sc1_case(2.0 ** 13, 100.0)
    assert largest == 16.0 and worst > accuracy.TARGET_MAX and want == 0.0
    assert 2.0 ** -7 < abs(got) < 2.0 ** -6


def test_tanh_sweep_can_fail(monkeypatch, capsys):
    sizes = dict(count=1 << 16, per_segment=16, per_binade=8)
    assert accuracy.run_tanh_sweep(3, **sizes) == 0
    good = arith.tanh_t
    monkeypatch.setattr(arith, "tanh_t", lambda u: (good(u) * np.float32(1 + 2.0 ** -17)))
    assert accuracy.run_tanh_sweep(3, **sizes) == 1
    monkeypatch.setattr(arith, "tanh_t", lambda u: good(np.abs(u)))
    assert accuracy.run_tanh_sweep(3, **sizes) == 1
    assert "FAIL" in capsys.readouterr().out


def test_logit_references_agree():
    rng = np.random.default_rng(50)
    q, k, v = (rng.standard_normal((n, 64)) for n in (8, 50, 50))
    attend = rng.random((8, 50)) < 0.7
    for cap, slopes in ((30.0, None), (None, np.linspace(0.1, 1, 8)), (5.0, np.ones(8))):
        logit = accuracy.LogitInputs(cap, slopes, np.arange(40, 48), np.arange(50))
        reference = accuracy.attention_f64(q, k, v, 0.05, attend, logit)
        other = accuracy.attention_ort(q, k, v, 0.05, attend, logit)
        assert np.abs(reference - other).max() < 1e-12
        row = 5
        u = q[row] @ k[attend[row]].T * 0.05
        s = u if cap is None else cap * np.tanh(u)
        if slopes is not None:
            s = s + slopes[row] * (np.arange(50)[attend[row]] - (40 + row))
        weights = np.exp(s - s.max())
        assert np.allclose(reference[row], weights @ v[attend[row]] / weights.sum())
