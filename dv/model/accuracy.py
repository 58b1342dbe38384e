#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import os
import sys
import time
import types

# One BLAS thread: the products here are small, and idle BLAS threads spinning on a busy
# machine made a single 8 x 16K by 16K x 128 product take seconds.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402
import onnx  # noqa: E402
import onnxruntime  # noqa: E402
from onnx import TensorProto, helper  # noqa: E402

import hh_arith as arith  # noqa: E402
import hh_fp as fp  # noqa: E402
import hh_model as model  # noqa: E402
from gen_case import FP8, INT8, BF16, CaseBuilder  # noqa: E402
from hh_params import P  # noqa: E402
from tree_mask import chain_tree, tree_from_parents, write_record  # noqa: E402, F401

TARGET_P999 = 2.0 ** -9
TARGET_MAX = 2.0 ** -7
DTYPE_NAMES = {FP8: "fp8", INT8: "int8", BF16: "bf16"}
FP32_MAX = float(np.finfo(np.float32).max)
TARGET_NAMES = ("whole_f64", "whole_ort", "split_f64", "split_ort")
CACHES = {
    "bf16": (BF16, P["SMODE_NONE"]),
    "fp8": (FP8, P["SMODE_HEAD"]),
    "fp8/tok": (FP8, P["SMODE_TOKEN"]),
    "int8": (INT8, P["SMODE_HEAD"]),
    "int8/tok": (INT8, P["SMODE_TOKEN"]),
}

# Scores of the tail case rise by TAIL_SLOPE per key of a substream, just under
# ln(1 + e^-6) = 0.002476, where the argument of every key settles just below -6. The rows
# scale it by TAIL_FACTORS, which are exact in BF16.
TAIL_SLOPE = 0.0024
TAIL_FACTORS = np.array([0.75, 0.8125, 0.875, 0.9375, 1.0, 1.03125, 1.0625, 1.25])

# REFERENCES


def attention_f64(q, k, v, scale, attend, logit=None):
    """Softmax attention in float64. q [R, d], k and v [N, d], attend [R, N]. logit, when
    given, caps the scores at c tanh(u) and adds m (p_k - p_q) (see logit_inputs)."""
    with np.errstate(over="ignore"):
        logits = np.clip((q @ k.T) * scale, -FP32_MAX, FP32_MAX)
    if logit is not None:
        if logit.cap is not None:
            logits = logit.cap * np.tanh(logits)
        if logit.slopes is not None:
            logits = logits + logit_bias_f64(logit)
    logits = np.where(attend, logits, -np.inf)
    top = logits.max(axis=1, keepdims=True)
    top = np.where(np.isfinite(top), top, 0.0)
    weights = np.exp(logits - top)
    total = weights.sum(axis=1, keepdims=True)
    total = np.where(total > 0, total, 1.0)
    return (weights / total) @ v


def _ort_graph():
    tensor = TensorProto.DOUBLE
    nodes = [
        helper.make_node("Transpose", ["K"], ["KT"], perm=[1, 0]),
        helper.make_node("MatMul", ["Q", "KT"], ["S"]),
        helper.make_node("Mul", ["S", "SCALE"], ["SS"]),
        helper.make_node("Add", ["SS", "MASK"], ["SM"]),
        helper.make_node("Softmax", ["SM"], ["P"], axis=-1),
        helper.make_node("MatMul", ["P", "V"], ["O"]),
    ]
    inputs = [helper.make_tensor_value_info("Q", tensor, ["R", "D"]),
              helper.make_tensor_value_info("K", tensor, ["N", "D"]),
              helper.make_tensor_value_info("V", tensor, ["N", "D"]),
              helper.make_tensor_value_info("SCALE", tensor, []),
              helper.make_tensor_value_info("MASK", tensor, ["R", "N"])]
    outputs = [helper.make_tensor_value_info("O", tensor, ["R", "D"])]
    graph = helper.make_graph(nodes, "attention", inputs, outputs)
    onnx_model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    onnx.checker.check_model(onnx_model)
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    return onnxruntime.InferenceSession(onnx_model.SerializeToString(), options,
                                        providers=["CPUExecutionProvider"])


def _ort_capped_graph():
    """MatMul, Mul, Tanh, Mul, Add, Softmax, MatMul: the scale, the cap c tanh(u), and the
    bias with the mask in one addend."""
    tensor = TensorProto.DOUBLE
    nodes = [
        helper.make_node("MatMul", ["Q", "KT"], ["S"]),
        helper.make_node("Mul", ["S", "SCALE"], ["U"]),
        helper.make_node("Tanh", ["U"], ["T"]),
        helper.make_node("Mul", ["T", "CAP"], ["C"]),
        helper.make_node("Add", ["C", "BIAS"], ["SB"]),
        helper.make_node("Softmax", ["SB"], ["P"], axis=-1),
        helper.make_node("MatMul", ["P", "V"], ["O"]),
    ]
    inputs = [helper.make_tensor_value_info("Q", tensor, ["R", "D"]),
              helper.make_tensor_value_info("KT", tensor, ["D", "N"]),
              helper.make_tensor_value_info("V", tensor, ["N", "D"]),
              helper.make_tensor_value_info("SCALE", tensor, []),
              helper.make_tensor_value_info("CAP", tensor, []),
              helper.make_tensor_value_info("BIAS", tensor, ["R", "N"])]
    outputs = [helper.make_tensor_value_info("O", tensor, ["R", "D"])]
    graph = helper.make_graph(nodes, "capped_attention", inputs, outputs)
    onnx_model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    onnx.checker.check_model(onnx_model)
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    return onnxruntime.InferenceSession(onnx_model.SerializeToString(), options,
                                        providers=["CPUExecutionProvider"])


_SESSION = None
_CAPPED_SESSION = None


def attention_ort(q, k, v, scale, attend, logit=None):
    """The graph of attention_f64 in onnxruntime. A soft cap takes the graph with Tanh, and
    a bias without it rides on the mask's Add."""
    global _SESSION, _CAPPED_SESSION
    mask = np.where(attend, 0.0, -1.0e300)
    if logit is not None and logit.slopes is not None:
        mask = mask + logit_bias_f64(logit)
    if logit is not None and logit.cap is not None:
        if _CAPPED_SESSION is None:
            _CAPPED_SESSION = _ort_capped_graph()
        feeds = {"Q": q, "KT": np.ascontiguousarray(k.T), "V": v,
                 "SCALE": np.array(scale, np.float64), "CAP": np.array(logit.cap, np.float64),
                 "BIAS": mask}
        return _CAPPED_SESSION.run(["O"], feeds)[0]
    if _SESSION is None:
        _SESSION = _ort_graph()
    feeds = {"Q": q, "K": k, "V": v, "SCALE": np.array(scale, np.float64), "MASK": mask}
    return _SESSION.run(["O"], feeds)[0]


# ROTATION IN FLOAT64


def rope_positions(desc, regs, mem, first, last):
    """Positions of keys first to last: j, and PREFIX + c_m - 1 for tree key PREFIX + m,
    with c_m the set bits of node m's word below N, at least 1."""
    positions = np.arange(first, last + 1)
    if desc.tsize:
        prefix = desc.length - desc.tsize
        record = regs.mask_base % 2 ** 48 // 4096 * 4096 + 512 * desc.tindex
        words = mem.read(record, 8 * desc.tsize).view("<u8") & np.uint64(2 ** desc.tsize - 1)
        depth = np.array([max(bin(int(word)).count("1"), 1) for word in words])
        tree = positions >= prefix
        positions[tree] = prefix + depth[positions[tree] - prefix] - 1
    return positions


def rotate_f64(k, desc, regs, mem, first, last):
    """Keys first to last [keys, d] turned in float64 at 2 pi (p F_i mod 2^48) / 2^48."""
    width = desc.head_dim >> desc.rope_dim
    pairs = np.arange(width // 2)
    record = regs.rope_base % 2 ** 48 // 4096 * 4096 + 1024 * desc.rope_index
    steps = mem.read(record, 4 * width).view("<u8") & np.uint64(2 ** 48 - 1)
    positions = rope_positions(desc, regs, mem, first, last).astype(np.uint64)
    # uint64 products wrap modulo 2^64, a multiple of 2^48
    turns = (positions[:, None] * steps[None, :]) & np.uint64(2 ** 48 - 1)
    angle = 2 * np.pi * (turns.astype(np.float64) / 2.0 ** 48)
    if desc.rope_mode == 1:
        x, y = 2 * pairs, 2 * pairs + 1
    else:
        x, y = pairs, pairs + width // 2
    turned = k.copy()
    turned[:, x] = k[:, x] * np.cos(angle) - k[:, y] * np.sin(angle)
    turned[:, y] = k[:, x] * np.sin(angle) + k[:, y] * np.cos(angle)
    return turned


# SOFT CAP AND ALIBI IN FLOAT64

LogitInputs = collections.namedtuple("LogitInputs", "cap slopes qpos kpos")


def alibi_slopes(heads):
    """The usual ALiBi slopes of a model with the given number of heads: 2^(-8 i / n) for
    i = 1 to n when n is a power of two, and otherwise the slopes of the power of two p
    below n followed by the first n - p of every other slope of 2p."""
    def geometric(n):
        return [2.0 ** (-8.0 * i / n) for i in range(1, n + 1)]
    power = 1 << (heads.bit_length() - 1)
    if power == heads:
        return geometric(heads)
    return geometric(power) + geometric(2 * power)[0::2][:heads - power]


def _f32_words(values):
    values = np.atleast_1d(np.asarray(values))
    if values.dtype.kind == "u":
        return values.astype("<u4")
    return fp.f32_bits(values.astype(np.float32)).astype("<u4")


def place_logit(case, index, cap=None, slopes=None):
    """Writes record index of the logit table, placing the table on first use: CAP at byte
    0 and the slope of query head q at byte 32 + 4q, from query head 0. Floats are rounded
    to FP32, and unsigned integers are written as FP32 bits."""
    if not case.regs.logit_base:
        case.regs.logit_base = case.alloc(model.LOGIT_RECORD * 256, 4096)
    record = case.regs.logit_base + model.LOGIT_RECORD * index
    if cap is not None:
        case.mem.write(record, _f32_words(cap))
    if slopes is not None:
        case.mem.write(record + 32, _f32_words(slopes))
    return record


def query_positions(desc, mem, regs):
    """Position of each active row's query, the one at which the host rotates it: LENGTH - 1
    for decode and partition rows, QPOS + t for token t of a prefill row, and PREFIX + c - 1
    for token t of a tree job, with c the set bits below N of its node's word (at least 1)."""
    rows = desc.tokens * desc.group
    token = np.arange(rows) // desc.group
    if desc.tsize:
        prefix = desc.length - desc.tsize
        record = regs.mask_base % 2 ** 48 // 4096 * 4096 + 512 * desc.tindex
        words = mem.read(record, 8 * desc.tsize).view("<u8") & np.uint64(2 ** desc.tsize - 1)
        nodes = desc.qpos - prefix + token
        return prefix + np.array([max(bin(int(words[n])).count("1"), 1) for n in nodes]) - 1
    if desc.opcode == P["JOB_PREFILL"]:
        return desc.qpos + token
    return np.full(rows, desc.length - 1)


def logit_inputs(case, result, job_pass):
    """CAP (None without SOFTCAP), the slope of each active row (None without ALIBI), and
    the query and key positions of a pass, read from the memory as the interface
    specification lays them out. None for a job without SOFTCAP and ALIBI."""
    desc = result.desc
    if desc.opcode == P["JOB_MERGE"] or not (desc.softcap or desc.alibi):
        return None
    regs = case.regs
    mem = case.mem
    record = regs.logit_base % 2 ** 48 // 4096 * 4096 + 4096 * desc.logit_index
    rows = np.flatnonzero(job_pass.rows)
    cap = None
    slopes = None
    if desc.softcap:
        cap = float(fp.bits_f32(mem.read_u32(record)[0]))
    if desc.alibi:
        heads = (desc.kvfirst + job_pass.kvidx) * desc.group + rows % desc.group
        slopes = np.array([float(fp.bits_f32(mem.read_u32(record + 32 + 4 * int(q))[0]))
                           for q in heads])
    qpos = query_positions(desc, mem, regs)[rows]
    kpos = rope_positions(desc, regs, mem, job_pass.kfirst, job_pass.klast)
    return LogitInputs(cap, slopes, qpos, kpos)


def logit_bias_f64(logit):
    """m (p_k - p_q) [rows, keys] in float64."""
    distance = logit.kpos[None, :].astype(np.float64) - logit.qpos[:, None]
    return logit.slopes[:, None] * distance


# DEQUANTIZED INPUTS OF A PASS


def pass_inputs(case, result, job_pass, rotate=True):
    """float64 Q, dequantized K and V, score scale and attend mask of one pass. The keys of
    a RoPE job are rotated unless rotate is False."""
    desc = result.desc
    regs = case.regs
    mem = case.mem
    d = desc.head_dim
    rows = np.flatnonzero(job_pass.rows)
    q_raw = np.stack([mem.read(desc.q_addr + model.row_offset(desc, job_pass.kvidx, r), 2 * d)
                      .view("<u2") for r in rows])
    q = fp.bf16_bits_to_f32(q_raw).astype(np.float64)
    positions = np.arange(job_pass.kfirst, job_pass.klast + 1)
    ps = desc.page_size
    eb = fp.element_bytes(desc.dtype)
    word = "<u2" if eb == 2 else "u1"
    bt = mem.read_u32(desc.bt_addr, -(-desc.length // ps))
    k = np.zeros((positions.size, d))
    v = np.zeros((positions.size, d))
    k_scale = np.ones(positions.size)
    v_scale = np.ones(positions.size)
    if desc.smode == P["SMODE_HEAD"]:
        pair = fp.bits_f32(mem.read_u32(desc.aux_addr + 8 * job_pass.head, 2))
        k_scale[:] = pair[0]
        v_scale[:] = pair[1]
    # One read per page, because the tokens of a page lie side by side in the pools
    # and in the scale tables.
    i = 0
    while i < positions.size:
        page = int(bt[positions[i] // ps])
        token = int(positions[i] % ps)
        count = min(ps - token, positions.size - i)
        if desc.fp4:
            # element x block scale, from ml_dtypes' FP4, E8M0 and E4M3 values
            for t in range(count):
                offset = (page * regs.page_stride + job_pass.head * model.slice_bytes(desc)
                          + (token + t) * d // 2)
                for pool, scales, out in ((regs.kpool_base, regs.kscale_base, k),
                                          (regs.vpool_base, regs.vscale_base, v)):
                    codes = fp.unpack_fp4(mem.read(pool + offset, d // 2))
                    blocks = mem.read(model.block_scale_addr(desc, regs, scales, page,
                                                             job_pass.head, token + t),
                                      desc.block_bytes)
                    out[i + t] = fp.fp4_values(codes, blocks, desc.bfmt)
            i += count
            continue
        offset = (page * regs.page_stride + job_pass.head * model.slice_bytes(desc)
                  + token * d * eb)
        for pool, values in ((regs.kpool_base, k), (regs.vpool_base, v)):
            raw = mem.read(pool + offset, count * d * eb).view(word)
            values[i:i + count] = fp.element_values(raw, desc.dtype).reshape(count, d)
        if desc.smode == P["SMODE_TOKEN"]:
            for base, scales in ((regs.kscale_base, k_scale), (regs.vscale_base, v_scale)):
                scales[i:i + count] = fp.bits_f32(mem.read_u32(model.token_scale_addr(
                    desc, regs, base, page, job_pass.head, token), count))
        i += count
    if rotate and desc.rope_mode in (1, 2):
        with np.errstate(invalid="ignore", over="ignore"):
            k = rotate_f64(k, desc, regs, mem, job_pass.kfirst, job_pass.klast)
    bitmaps = model.tree_bitmaps(desc, regs, mem) if model.is_tree(desc) else None
    attend = model.attend_matrix(desc, job_pass, bitmaps)[rows]
    scale = float(fp.bits_f32(np.uint32(desc.smscale)))
    with np.errstate(invalid="ignore"):
        return rows, q, k * k_scale[:, None], v * v_scale[:, None], scale, attend


# CONTEXTS


def score_scale(case, desc, spread):
    """Softmax scale that makes the median row's scores span about spread."""
    if spread == 0:
        return np.float32(0)
    widths = []
    for job_pass in model.job_passes(desc):
        _, q, k, _, _, _ = pass_inputs(case, types.SimpleNamespace(desc=desc), job_pass)
        logits = q @ k.T
        widths.append(np.median(logits.max(axis=1) - logits.min(axis=1)))
    return np.float32(spread / max(np.median(widths), 1e-30))


def spread_case(dtype, length, spread, seed, heads=1, group=8, splits=4, ordered=False, d=128):
    """A decode job whose scaled scores span about spread, its one-partition twin, and the
    same context split into partitions and merged."""
    case = CaseBuilder(seed)
    values = None
    if ordered:
        # V rising along the context is the worst case for a drift of ln w.
        ramp = np.linspace(-1.0, 1.0, length)[None, :, None] * np.ones((heads, 1, d))
        values = ramp * {FP8: 400.0, INT8: 120.0, BF16: 1.0}[dtype]
    seq = case.add_sequence(length, 16, dtype, d, heads=heads, values=values)
    decode = case.job(seq, group=group, kvheads=heads, smscale=1.0)
    pages = -(-length // 16)
    partition = case.job(seq, opcode=P["JOB_PARTITION"], group=group, kvheads=heads,
                         smscale=1.0, part_pages=pages, part_count=1)
    split = case.job(seq, opcode=P["JOB_PARTITION"], group=group, kvheads=heads,
                     smscale=1.0, part_pages=-(-pages // splits), part_count=splits)
    scale = int(fp.f32_bits(score_scale(case, decode, spread)))
    for desc in (decode, partition, split):
        desc.q_addr = decode.q_addr
        desc.aux_addr = decode.aux_addr
        desc.smscale = scale
        case.submit(desc)
    case.submit(case.merge_job(split))
    case.run()
    return case


def context_case(cache, length, d, seed, spread=None, keys=None, values=None, queries=None,
                 splits=4, group=8):
    """One KV head's context as a single partition and split into partitions, each followed
    by its merge job. The single partition holds the FP32 result and its merge writes the
    BF16 output, so that no decode job repeats the pass."""
    dtype, smode = CACHES[cache]
    case = CaseBuilder(seed)
    seq = case.add_sequence(length, 16, dtype, d, smode=smode, keys=keys, values=values)
    pages = -(-length // 16)
    whole = case.job(seq, opcode=P["JOB_PARTITION"], group=group, smode=smode, smscale=1.0,
                     part_pages=pages, part_count=1)
    if queries is not None:
        case.mem.write(whole.q_addr, fp.encode_elements(queries, BF16))
    split = case.job(seq, opcode=P["JOB_PARTITION"], group=group, smode=smode, smscale=1.0,
                     part_pages=-(-pages // splits), part_count=splits)
    return run_whole_and_split(case, whole, split, spread)


def run_whole_and_split(case, whole, split, spread):
    """Runs a partition job whole and split over the same queries, each with its merge."""
    split.q_addr = whole.q_addr
    split.aux_addr = whole.aux_addr
    if spread is not None:
        scale = int(fp.f32_bits(score_scale(case, whole, spread)))
        whole.smscale = split.smscale = scale
    for desc in (whole, split):
        case.submit(desc)
        case.submit(case.merge_job(desc))
    case.run()
    return case


# TREE JOBS


def random_tree(rng, nodes):
    """Bitmaps of a random tree in which every node follows an earlier one or the prefix."""
    return tree_from_parents([int(rng.integers(-1, n)) if n else -1 for n in range(nodes)])


def place_tree(case, index, words):
    """Writes record index of a tree-mask table, placing the table on first use."""
    if not case.regs.mask_base:
        case.regs.mask_base = case.alloc(model.MASK_RECORD * 64, 4096)
    write_record(case, index, words)
    return case.regs.mask_base + model.MASK_RECORD * index


# The model tests still call this name.
merge_job = CaseBuilder.merge_job


def tree_case(cache, d, group, spread, seed, prefix=4096, nodes=64, splits=4):
    """A tree over a prefix, whole and split into partitions, each with its merge. The job
    checks T = 8 / G consecutive nodes from a random first node."""
    dtype, smode = CACHES[cache]
    case = CaseBuilder(seed)
    length = prefix + nodes
    seq = case.add_sequence(length, 16, dtype, d, smode=smode)
    place_tree(case, 1, random_tree(case.rng, nodes))
    tokens = 8 // group
    qpos = prefix + int(case.rng.integers(0, nodes - tokens + 1))
    pages = -(-length // 16)
    fields = dict(opcode=P["JOB_PARTITION"], group=group, tokens=tokens, qpos=qpos,
                  smode=smode, smscale=1.0, tsize=nodes, tindex=1)
    whole = case.job(seq, part_pages=pages, part_count=1, **fields)
    split = case.job(seq, part_pages=-(-pages // splits), part_count=splits, **fields)
    return run_whole_and_split(case, whole, split, spread)


# ERRORS


def figure(errors):
    """99.9th percentile and largest error."""
    values = np.ravel(errors)
    return np.percentile(values, 99.9), values.max()


def within_target(figures, names=TARGET_NAMES):
    return all(figures[name][0] <= TARGET_P999 and figures[name][1] <= TARGET_MAX
               for name in names)


def result_errors(case, result, job_pass, outputs):
    """Errors of each named result [rows, d] against both references, as fractions of the
    head's largest abs(V)."""
    rows, q, k, v, scale, attend = pass_inputs(case, result, job_pass)
    logit = logit_inputs(case, result, job_pass)
    references = {"f64": attention_f64(q, k, v, scale, attend, logit),
                  "ort": attention_ort(q, k, v, scale, attend, logit)}
    vmax = np.abs(v).max()
    errors = {}
    for name, values in outputs.items():
        for reference_name, reference in references.items():
            errors[f"{name}_{reference_name}"] = (
                np.abs(values[rows].astype(np.float64) - reference) / vmax)
    return errors


def measure(case):
    """Figures of a spread case: the partition's FP32 result, the merged split and the
    decode's BF16 output, and the count of BF16 words that are not the RNE of FP32."""
    decode, partition, _, merge = case.results
    parts = {}
    rounding_mismatch = 0
    for (job_pass, state_out), (_, state_part), (_, state_split) in zip(
            decode.rows, partition.rows, merge.rows):
        rows = np.flatnonzero(job_pass.rows)
        bf16_bits = np.zeros(state_out.o.shape, np.uint16)
        bf16_bits[rows] = np.stack([arith.output_row(state_out, r) for r in rows])
        rounding_mismatch += int((fp.f32_to_bf16_bits(state_part.o[rows]) != bf16_bits[rows])
                                 .sum())
        outputs = {"whole": state_part.o, "split": state_split.o,
                   "bf16": fp.bf16_bits_to_f32(bf16_bits)}
        for name, errors in result_errors(case, decode, job_pass, outputs).items():
            parts.setdefault(name, []).append(errors)
    figures = {name: figure(np.concatenate(values)) for name, values in parts.items()}
    return figures, rounding_mismatch


def context_errors(case):
    """Errors [rows, d] of a context case: FP32 whole and split, and the BF16 output."""
    whole, whole_merge, _, split_merge = case.results
    (job_pass, state_whole), = whole.rows
    (_, state_out), = whole_merge.rows
    (_, state_split), = split_merge.rows
    rows = np.flatnonzero(job_pass.rows)
    bf16_bits = np.zeros(state_out.o.shape, np.uint16)
    bf16_bits[rows] = np.stack([arith.output_row(state_out, r) for r in rows])
    outputs = {"whole": state_whole.o, "split": state_split.o,
               "bf16": fp.bf16_bits_to_f32(bf16_bits)}
    return result_errors(case, whole, job_pass, outputs)


# REPORT

COLUMNS = ("whole_f64", "whole_ort", "split_f64", "split_ort", "bf16_f64")


def table_header(*labels):
    names = " ".join(f"{label:>{width}}" for label, width in labels)
    figures = " ".join(f"{name.replace('_', ' '):>21}" for name in COLUMNS)
    print(f"{names} {figures}")


def table_row(cells, figures, note=""):
    values = " ".join(f"{figures[name][0]:10.3e} {figures[name][1]:10.3e}" for name in COLUMNS)
    print(f"{cells} {values}{note}")


# SWEEP


def run_sweep(lengths, spreads, dtypes, seed, ordered=False, d=128):
    failures = 0
    print(f"d = {d}, G = 8, one KV head, seed {seed}{', V ordered' if ordered else ''}, "
          "p99.9 and max per column")
    table_header(("dtype", 5), ("keys", 6), ("spread", 6), ("rne", 4))
    for dtype in dtypes:
        for length in lengths:
            for spread in spreads:
                case = spread_case(dtype, length, spread, seed, ordered=ordered, d=d)
                figures, mismatch = measure(case)
                ok = within_target(figures) and mismatch == 0
                failures += not ok
                table_row(f"{DTYPE_NAMES[dtype]:>5} {length:>6} {spread:>6g} {mismatch:>4}",
                          figures, "" if ok else "  FAIL")
    return failures


# DOMAIN AT 16K


def domain_configs(full=False):
    """(cache, d, spread) of the 16K sweep. Unless full, each cache type runs every d and
    every spread once in a Latin square, 15 of the 45 combinations."""
    spreads = (10.0, 20.0, 40.0)
    dims = (64, 128, 256)
    configs = []
    for index, cache in enumerate(CACHES):
        for offset, spread in enumerate(spreads):
            if full:
                configs += [(cache, d, spread) for d in dims]
            else:
                configs.append((cache, dims[(index + offset) % 3], spread))
    return configs


def domain_figures(config, length, seed):
    cache, d, spread = config
    errors = context_errors(context_case(cache, length, d, seed, spread=spread))
    return {name: figure(values) for name, values in errors.items()}


def run_domain(configs, length, seed, jobs=1):
    failures = 0
    print(f"{length} keys, G = 8, one KV head, seed {seed}, whole and split into four "
          "partitions, p99.9 and max per column over every element of the eight rows")
    if len(configs) < 45:
        print(f"{len(configs)} of the 45 combinations of cache type, d and spread, in which "
              "each cache type meets every d and every spread (--full-domain runs all)")
    table_header(("cache", 8), ("d", 4), ("spread", 6))
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(domain_figures, configs, [length] * len(configs),
                           [seed] * len(configs))
        for (cache, d, spread), figures in zip(configs, results):
            ok = within_target(figures)
            failures += not ok
            table_row(f"{cache:>8} {d:>4} {spread:>6g}", figures, "" if ok else "  FAIL")
    return failures


# TREE SWEEP


def tree_configs():
    """(cache, d, G, spread): every cache and d at G 1 and 8, the spread turning with them."""
    spreads = (10.0, 20.0, 40.0)
    configs = []
    for index, (cache, d, group) in enumerate(
            (cache, d, group) for cache in ("fp8", "int8", "bf16") for d in (128, 256)
            for group in (1, 8)):
        configs.append((cache, d, group, spreads[index % 3]))
    return configs


def tree_figures(config, seed):
    cache, d, group, spread = config
    errors = context_errors(tree_case(cache, d, group, spread, seed))
    return {name: figure(values) for name, values in errors.items()}


def run_tree(seed, jobs=1):
    failures = 0
    configs = tree_configs()
    print(f"tree of 64 nodes over 4,096 keys, one KV head, T = 8 / G nodes, seed {seed}, "
          "whole and split into four partitions, p99.9 and max per column")
    table_header(("cache", 5), ("d", 4), ("G", 2), ("spread", 6))
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(tree_figures, configs, [seed] * len(configs))
        for (cache, d, group, spread), figures in zip(configs, results):
            ok = within_target(figures)
            failures += not ok
            table_row(f"{cache:>5} {d:>4} {group:>2} {spread:>6g}", figures,
                      "" if ok else "  FAIL")
    return failures


# EXPONENTIAL TAIL


def tail_case(d, length=16384, seed=9):
    """BF16 context whose scores rise by TAIL_SLOPE per key of a substream (times the row's
    factor), so that the argument settles just below TAIL_X, and whose V changes sign in
    blocks of 100 to 800 keys, a different block and phase on every lane."""
    subs = arith.substreams(d)
    rng = np.random.default_rng(seed)
    scores = TAIL_SLOPE * (np.arange(length) - length // 2) / subs
    keys = np.zeros((1, length, d))

    # Three BF16 terms carry the score to about 2^-27 of its size.
    rest = scores
    for j in range(3):
        keys[0, :, j] = fp.element_values(fp.encode_elements(rest, BF16), BF16)
        rest = rest - keys[0, :, j]
    queries = np.zeros((TAIL_FACTORS.size, d))
    queries[:, :3] = TAIL_FACTORS[:, None]
    block = rng.integers(100, 801, d)
    phase = rng.integers(0, 800, d)
    sign = ((np.arange(length)[:, None] + phase) // block) % 2
    values = np.where(sign == 0, 1.0, -1.0)[None]
    return context_case("bf16", length, d, seed, keys=keys, values=values, queries=queries)


def run_tail(dims, length, seed):
    failures = 0
    print(f"exponential tail, {length} keys, BF16, V = +-1 in blocks, seed {seed}, one row per "
          "slope, p99.9 and max per column")
    table_header(("d", 4), ("S", 2), ("slope", 8), ("spread", 6))
    for d in dims:
        subs = arith.substreams(d)
        errors = context_errors(tail_case(d, length, seed))
        for row, factor in enumerate(TAIL_FACTORS):
            figures = {name: figure(values[row]) for name, values in errors.items()}
            slope = TAIL_SLOPE * factor
            ok = within_target(figures)
            failures += not ok
            table_row(f"{d:>4} {subs:>2} {slope:>8.6f} {slope * (length - 1) / subs:>6.1f}",
                      figures, "" if ok else "  FAIL")
    return failures


# ROTARY POSITION EMBEDDING

LAST_LENGTH = (1 << 24) - 1  # the largest LENGTH, keys up to position 2^24 - 2
ROPE_INDEX = 2


def llama_steps(pairs, base=10000.0):
    """Phase steps of theta_i = base^(-i / pairs) radians per position."""
    theta = base ** (-np.arange(pairs) / pairs)
    return np.round(theta / (2 * np.pi) * 2.0 ** 48).astype(np.int64)


def rope_configs():
    """(cache, d, ROPE_MODE, ROPE_DIM, spread, at the last positions, steps). Each pair
    style meets every R at least twice, every cache type, d and spread occurs, and half of
    the runs sit at the end of a sequence of LENGTH 2^24 - 1."""
    return [("fp8", 128, 1, 0, 10.0, False, "llama"), ("fp8", 128, 2, 0, 40.0, True, "llama"),
            ("int8/tok", 64, 1, 1, 20.0, False, "random"),
            ("int8", 256, 2, 1, 10.0, True, "llama"),
            ("bf16", 128, 1, 2, 40.0, False, "llama"), ("bf16", 256, 2, 2, 20.0, False, "llama"),
            ("fp8/tok", 256, 1, 0, 40.0, True, "random"),
            ("int8", 128, 2, 2, 40.0, False, "random"), ("bf16", 64, 2, 0, 10.0, True, "llama"),
            ("fp8", 64, 1, 2, 20.0, True, "llama")]


def rope_case(config, length, seed):
    """A RoPE context of length keys as one partition and split into four, each with its
    merge, over positions from 0 or ending at 2^24 - 2."""
    cache, d, mode, rdim, spread, last, kind = config
    dtype, smode = CACHES[cache]
    case = CaseBuilder(seed)
    pairs = (d >> rdim) // 2
    steps = llama_steps(pairs) if kind == "llama" else case.rng.integers(0, 1 << 48, pairs)
    case.place_rope(ROPE_INDEX, steps)
    fields = dict(opcode=P["JOB_PARTITION"], group=8, smode=smode, smscale=1.0,
                  rope_mode=mode, rope_dim=rdim, rope_index=ROPE_INDEX)
    if last:
        # Pages of 64 tokens: partition 7 of 2^15 entries ends exactly at LENGTH.
        first = LAST_LENGTH - length
        span = length // 4
        seq = case.add_sequence(LAST_LENGTH, 64, dtype, d, smode=smode, first=first)
        whole = case.job(seq, window=length, part_pages=1 << 15, part_first=7, part_count=1,
                         **fields)
        split = case.job(seq, window=length, part_pages=span // 64, part_first=first // span,
                         part_count=(LAST_LENGTH - 1) // span - first // span + 1, **fields)
    else:
        seq = case.add_sequence(length, 16, dtype, d, smode=smode)
        pages = -(-length // 16)
        whole = case.job(seq, part_pages=pages, part_count=1, **fields)
        split = case.job(seq, part_pages=-(-pages // 4), part_count=4, **fields)
    return run_whole_and_split(case, whole, split, spread)


def pair_bound(case):
    """Largest abs(q_j) M_j sc over rows, keys and rotated elements, with M_j the larger abs
    element of k_j's pair, and the largest sum of their squares over one key."""
    whole = case.results[0]
    desc = whole.desc
    (job_pass, _), = whole.rows
    rows, q, k, _, _, _ = pass_inputs(case, whole, job_pass, rotate=False)
    width = desc.head_dim >> desc.rope_dim
    half = np.arange(width // 2)
    x, y = (2 * half, 2 * half + 1) if desc.rope_mode == 1 else (half, half + width // 2)
    larger = np.maximum(np.abs(k[:, x]), np.abs(k[:, y]))
    sc = float(fp.bits_f32(np.uint32(desc.smscale)))
    terms_x = np.abs(q[:, None, x]) * larger[None] * sc
    terms_y = np.abs(q[:, None, y]) * larger[None] * sc
    largest = max(terms_x.max(), terms_y.max())
    squares = ((terms_x ** 2).sum(axis=2) + (terms_y ** 2).sum(axis=2)).max()
    return largest, squares


def rope_figures(config, length, seed):
    case = rope_case(config, length, seed)
    errors = context_errors(case)
    figures = {name: figure(values) for name, values in errors.items()}
    return figures, pair_bound(case), case.results[0].rows[0][0].klast


def run_rope(length, seed, jobs=1):
    failures = 0
    print(f"RoPE, {length} keys, G = 8, one KV head, seed {seed}, whole and split into four "
          "partitions, p99.9 and max per column; pair: log2 of the largest abs(q_j) M_j sc "
          "and of the largest sum of its squares over a key")
    table_header(("cache", 8), ("d", 4), ("mode", 4), ("R", 4), ("spread", 6),
                 ("last key", 9), ("steps", 6), ("pair", 5), ("sq", 5))
    configs = rope_configs()
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(rope_figures, configs, [length] * len(configs),
                           [seed] * len(configs))
        for config, (figures, (largest, squares), last_key) in zip(configs, results):
            cache, d, mode, rdim, spread, _, kind = config
            ok = within_target(figures)
            failures += not ok
            cells = (f"{cache:>8} {d:>4} {mode:>4} {d >> rdim:>4} {spread:>6g} {last_key:>9} "
                     f"{kind:>6} {np.log2(largest):>5.1f} {np.log2(squares):>5.1f}")
            table_row(cells, figures, "" if ok else "  FAIL")
    return failures


def pair_bound_case(query_y, key, phase_steps):
    """A one-row BF16 RoPE decode at d = 128 with interleaved pairs. Pair 0 of the query is
    (2^-20, query_y), key is [2, 2] (pair 0 of keys 0 and 1, the rest zero), V is -1 for
    key 0 and +1 for key 1, and phase_steps is F_0."""
    d = 128
    keys = np.zeros((2, d))
    keys[:, :2] = key
    values = np.stack([-np.ones(d), np.ones(d)])
    query = np.zeros(d)
    query[:2] = (2.0 ** -20, query_y)
    case = CaseBuilder(3)
    seq = case.add_sequence(2, 16, BF16, d, heads=1, keys=keys[None], values=values[None])
    case.place_rope(0, [phase_steps] + [0] * 63)
    partition = case.job(seq, opcode=P["JOB_PARTITION"], group=1, smscale=1.0, part_pages=1,
                         part_count=1, rope_mode=1)
    case.mem.write(partition.q_addr, fp.encode_elements(query[None], BF16))
    case.submit(partition)
    case.run()
    result = case.results[0]
    (job_pass, state), = result.rows
    rows, q, k, v, scale, attend = pass_inputs(case, result, job_pass)
    reference = attention_f64(q, k, v, scale, attend)
    error = np.abs(state.o[rows].astype(np.float64) - reference) / np.abs(v).max()
    return error.max(), float(state.o[0, 0]), float(reference[0, 0])


def pair_bound_cases():
    """RP-3 of the design review. Outside the pair bound: key 0 = (1, 2^-20) at angle 0 and
    a query pair (2^-20, 2^20), so abs(q_1) M sc = 2^20 and the small element, which the
    alignment drops, carries a score of 1. Just inside: key 1 = (1, 2^-20) turned by
    asin(1/16) and a query pair (2^-20, 2^4), abs(q_1) M sc = 2^4."""
    inside_step = int(round(np.arcsin(1 / 16) / (2 * np.pi) * 2.0 ** 48))
    pair = (1.0, 2.0 ** -20)
    return [("pair bound, just inside", True, 2.0 ** 4, [(0.0, 0.0), pair], inside_step),
            ("pair bound, outside", False, 2.0 ** 20, [pair, (0.0, 0.0)],
             int(round(2.0 ** 48 / (2 * np.pi))))]


def run_pair_bound():
    failures = 0
    print("RoPE pair bound, d = 128, BF16, interleaved, one row, V = -1 and +1")
    for name, in_domain, query_y, key, step in pair_bound_cases():
        worst, got, want = pair_bound_case(query_y, key, step)
        ok = worst <= TARGET_MAX
        failures += in_domain and not ok
        note = "" if ok else ("  FAIL" if in_domain else "  outside the stated domain")
        print(f"{name:>28}: max {worst:.3e}, output {got:.6f} against {want:.6f}{note}")
    return failures


# FP4 CACHES


def fp4_configs():
    """(block format, d, scale mode, spread, 16K or not). Every block format, d and scale
    mode meet, and every spread occurs with each format."""
    mx, nv = P["BFMT_MX"], P["BFMT_NV"]
    none, head = P["SMODE_NONE"], P["SMODE_HEAD"]
    return [(mx, 64, none, 10.0, True), (mx, 128, head, 40.0, True),
            (mx, 256, none, 20.0, False), (nv, 64, head, 20.0, False),
            (nv, 128, none, 40.0, True), (nv, 256, head, 10.0, True),
            (mx, 128, none, 20.0, False), (nv, 128, head, 40.0, False),
            (mx, 64, head, 20.0, False), (mx, 256, head, 40.0, False),
            (nv, 64, none, 40.0, False), (nv, 256, none, 20.0, False)]


def fp4_case(config, length, seed):
    """An FP4 context as one partition and split into four, each with its merge. Every
    block of a key takes a gain of its own, from 2^-3 to 2^3, so its block scales differ."""
    import gen_fp4
    bfmt, d, smode, spread, _ = config
    case = gen_fp4.Fp4Case(seed)
    seq = case.add_fp4_sequence(length, 16, bfmt, d, heads=1, gain=3.0)
    pages = -(-length // 16)
    fields = dict(opcode=P["JOB_PARTITION"], group=8, smscale=1.0)
    whole = case.fp4_job(seq, smode, part_pages=pages, part_count=1, **fields)
    split = case.fp4_job(seq, smode, part_pages=-(-pages // 4), part_count=4, **fields)
    return run_whole_and_split(case, whole, split, spread)


def chunk_sums(case):
    """Largest sum of abs(q_j k_j) over one chunk, with k_j element x block scale (the
    arithmetic note's chunk condition), over the rows and keys of a context case."""
    whole = case.results[0]
    (job_pass, _), = whole.rows
    _, q, k, _, _, _ = pass_inputs(case, whole, job_pass)
    if whole.desc.smode == P["SMODE_HEAD"]:
        pair = fp.bits_f32(case.mem.read_u32(whole.desc.aux_addr + 8 * job_pass.head, 1))
        k = k / float(pair[0])
    largest = 0.0
    for start in range(0, k.shape[1], 128):
        part = slice(start, start + 128)
        largest = max(largest, (np.abs(q[:, part]) @ np.abs(k[:, part]).T).max())
    return largest


def fp4_figures(config, length, seed):
    case = fp4_case(config, length, seed)
    errors = context_errors(case)
    return {name: figure(values) for name, values in errors.items()}, chunk_sums(case)


def run_fp4(length, seed, jobs=1):
    failures = 0
    print(f"FP4, G = 8, one KV head, seed {seed}, whole and split into four partitions, "
          "block gains 2^-3 to 2^3 across each key, p99.9 and max per column; chunk: log2 "
          "of the largest sum of abs(q_j k_j) over a chunk")
    table_header(("format", 6), ("d", 4), ("mode", 4), ("keys", 6), ("spread", 6),
                 ("chunk", 6))
    configs = fp4_configs()
    lengths = [length if long else 4096 for *_, long in configs]
    names = {P["BFMT_MX"]: "MX", P["BFMT_NV"]: "NV"}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(fp4_figures, configs, lengths, [seed] * len(configs))
        for config, keys, (figures, largest) in zip(configs, lengths, results):
            bfmt, d, smode, spread, _ = config
            ok = within_target(figures) and largest < 2.0 ** 127
            failures += not ok
            cells = (f"{names[bfmt]:>6} {d:>4} {smode:>4} {keys:>6} {spread:>6g} "
                     f"{np.log2(largest):>6.1f}")
            table_row(cells, figures, "" if ok else "  FAIL")
    return failures


def fp1_case(block_code, k_scale_log2):
    """The FP-1 decode of the design review as a one-partition job: MX at d = 128, scale
    mode 1, SM_SCALE 2^-4, every query element 2.0, key A all +6 and key B all +4 at one
    block code, V +1 and -1."""
    import gen_fp4
    codes, k_log2 = gen_fp4.fp1_keys(block_code, k_scale_log2)
    case = gen_fp4.Fp4Case(3)
    seq = case.add_fp4_sequence(2, 16, P["BFMT_MX"], 128, heads=1, codes=codes,
                                sprinkled=False)
    desc = case.fp4_job(seq, P["SMODE_HEAD"], opcode=P["JOB_PARTITION"], group=1,
                        smscale=2.0 ** -4, part_pages=1, part_count=1)
    case.mem.write(desc.q_addr, fp.encode_elements(np.full(128, 2.0), BF16))
    case.mem.write_u32(desc.aux_addr, fp.f32_bits(np.array([2.0 ** k_log2, 1.0], np.float32)))
    case.submit(desc)
    case.run()
    result = case.results[0]
    (job_pass, state), = result.rows
    rows, q, k, v, scale, attend = pass_inputs(case, result, job_pass)
    reference = attention_f64(q, k, v, scale, attend)
    error = np.abs(state.o[rows].astype(np.float64) - reference) / np.abs(v).max()
    return error.max(), float(state.o[0, 0]), float(reference[0, 0]), chunk_sums(case)


def run_fp1():
    """FP-1 of the design review: chunk sums of 1.5 x 2^128 and 2^128, outside the chunk
    condition, reported; and 1.5 x 2^126 and 2^126, just inside it, held to the target."""
    failures = 0
    print("FP-1, FP4 MX, d = 128, one row, scores 96 and 64, V = +1 and -1")
    for name, in_domain, block_code, k_log2 in (("chunk sums 2^126, inside", True, 243, -116),
                                                ("chunk sums 2^128, outside", False, 245,
                                                 -118)):
        worst, got, want, largest = fp1_case(block_code, k_log2)
        ok = worst <= TARGET_MAX
        failures += in_domain and not ok
        note = "" if ok else ("  FAIL" if in_domain else "  outside the stated domain")
        print(f"{name:>28}: chunk 2^{np.log2(largest):.2f}, max {worst:.3e}, output "
              f"{got:.6f} against {want:.6f}{note}")
    return failures


# SOFT CAP AND ALIBI

LOGIT_INDEX = 5
TANH_BOUND = 2.0 ** -18
# a model with slopes up to 1: 1, 1/2, ..., 2^-7 over eight heads
SLOPES_TO_ONE = [2.0 ** -i for i in range(8)]


def slope_set(name):
    return SLOPES_TO_ONE if name == "1" else alibi_slopes(int(name))


def logit_configs():
    """(cache, d, CAP or None, ALiBi set or None, G, KV_FIRST, spread of u, kind, 16K or
    not). kind is "" for a plain context, "rope" (usual steps), "last" (half pairs at the
    end of a sequence of LENGTH 2^24 - 1), "mx" and "nv" (FP4) or "tree" (64 nodes over a
    4,096-key prefix). Every cap from 5 to 100 and every slope set occurs, each of SOFTCAP
    and ALIBI alone and both, the spreads of u run from 0.4 to 40, and the passes take the
    steepest and the flattest slopes of the larger sets."""
    return [("fp8", 128, 30.0, None, 8, 0, 2.0, "", True),
            ("int8", 256, 50.0, None, 8, 0, 1.0, "", True),
            ("bf16", 64, 5.0, None, 8, 0, 10.0, "", True),
            ("fp8/tok", 128, 100.0, None, 8, 0, 0.4, "", True),
            ("int8/tok", 128, 100.0, None, 8, 0, 40.0, "", False),
            ("bf16", 128, 5.0, None, 8, 0, 40.0, "", False),
            ("fp8", 128, None, "8", 8, 0, 20.0, "", True),
            ("int8", 256, None, "12", 4, 2, 10.0, "", True),
            ("bf16", 128, None, "16", 8, 1, 40.0, "", True),
            ("int8/tok", 64, None, "64", 8, 7, 20.0, "", True),
            ("fp8", 128, None, "1", 8, 0, 10.0, "", True),
            ("fp8", 128, 50.0, "64", 8, 0, 1.0, "rope", True),
            ("bf16", 128, 20.0, "12", 6, 1, 2.0, "last", True),
            ("fp8", 128, 30.0, "8", 8, 0, 1.5, "mx", True),
            ("fp8", 256, None, "16", 8, 1, 20.0, "nv", True),
            ("bf16", 128, 20.0, "16", 8, 0, 2.0, "tree", False),
            ("int8", 256, None, "64", 1, 5, 20.0, "tree", False),
            ("fp8", 128, 5.0, None, 2, 0, 10.0, "tree", False)]


def logit_case(config, length, seed):
    """A logit context over one KV head as one partition and split into four, each with
    its merge."""
    import gen_fp4
    cache, d, cap, slopes, group, kvfirst, spread, kind, _ = config
    dtype, smode = CACHES[cache]
    heads = kvfirst + 1
    fields = dict(opcode=P["JOB_PARTITION"], group=group, kvfirst=kvfirst, smscale=1.0,
                  softcap=int(cap is not None), alibi=int(slopes is not None),
                  logit_index=LOGIT_INDEX)
    if kind in ("mx", "nv"):
        bfmt = P["BFMT_MX"] if kind == "mx" else P["BFMT_NV"]
        case = gen_fp4.Fp4Case(seed)
        seq = case.add_fp4_sequence(length, 16, bfmt, d, heads=heads, gain=3.0)
        smode = P["SMODE_HEAD"]
        fields["bfmt"] = bfmt
    else:
        case = CaseBuilder(seed)
    place_logit(case, LOGIT_INDEX, 0.0 if cap is None else cap,
                None if slopes is None else slope_set(slopes))
    fields["smode"] = smode
    if kind in ("rope", "last"):
        steps = llama_steps(d // 2)
        case.place_rope(ROPE_INDEX, steps)
        fields.update(rope_mode=1 if kind == "rope" else 2, rope_index=ROPE_INDEX)
    if kind == "last":
        first = LAST_LENGTH - length
        span = length // 4
        seq = case.add_sequence(LAST_LENGTH, 64, dtype, d, smode=smode, heads=heads,
                                first=first)
        whole = case.job(seq, window=length, part_pages=1 << 15, part_first=7, part_count=1,
                         **fields)
        split = case.job(seq, window=length, part_pages=span // 64, part_first=first // span,
                         part_count=(LAST_LENGTH - 1) // span - first // span + 1, **fields)
        return run_whole_and_split(case, whole, split, spread)
    if kind == "tree":
        nodes = 64
        seq = case.add_sequence(length + nodes, 16, dtype, d, smode=smode, heads=heads)
        place_tree(case, 1, random_tree(case.rng, nodes))
        tokens = 8 // group
        fields.update(tokens=tokens, tsize=nodes, tindex=1,
                      qpos=length + int(case.rng.integers(0, nodes - tokens + 1)))
        length += nodes
    elif kind not in ("mx", "nv"):
        seq = case.add_sequence(length, 16, dtype, d, smode=smode, heads=heads)
    pages = -(-length // 16)
    job = case.fp4_job if kind in ("mx", "nv") else case.job
    whole = job(seq, part_pages=pages, part_count=1, **fields)
    split = job(seq, part_pages=-(-pages // 4), part_count=4, **fields)
    return run_whole_and_split(case, whole, split, spread)


def chunk_bound(case):
    """log2 of the largest abs(q_j k_j) sc of the pass, times CAP in a SOFTCAP job (the
    arithmetic note's condition on the products, restated for the soft cap)."""
    whole = case.results[0]
    (job_pass, _), = whole.rows
    _, q, k, _, scale, _ = pass_inputs(case, whole, job_pass, rotate=False)
    largest = (np.abs(q).max(axis=0) * np.abs(k).max(axis=0)).max() * scale
    logit = logit_inputs(case, whole, job_pass)
    if logit.cap is not None:
        largest *= abs(logit.cap)
    return np.log2(largest)


def logit_figures(config, length, seed):
    case = logit_case(config, length, seed)
    errors = context_errors(case)
    whole = case.results[0]
    (job_pass, _), = whole.rows
    reads = sum(1 for read in whole.reads if read[0] == P["ERR_LOGIT_READ"])
    figures = {name: figure(values) for name, values in errors.items()}
    return figures, chunk_bound(case), job_pass.klast - job_pass.kfirst + 1, reads


def run_logit(length, seed, jobs=1):
    failures = 0
    print(f"soft cap and ALiBi, one KV head, seed {seed}, whole and split into four "
          "partitions, p99.9 and max per column; set: ALiBi slopes of a model with that "
          "many heads (1: slopes 1 to 2^-7), q0: first query head of the pass; chunk: log2 "
          "of the largest abs(q_j k_j) sc, times CAP with a soft cap")
    table_header(("cache", 8), ("d", 4), ("kind", 4), ("cap", 5), ("set", 3), ("q0", 3),
                 ("keys", 6), ("spread", 6), ("chunk", 5))
    configs = logit_configs()
    lengths = [length if long else 4096 for *_, long in configs]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        results = pool.map(logit_figures, configs, lengths, [seed] * len(configs))
        for config, (figures, bound, keys, reads) in zip(configs, results):
            cache, d, cap, slopes, group, kvfirst, spread, kind, _ = config
            ok = within_target(figures) and reads == int(cap is not None) + int(
                slopes is not None)
            failures += not ok
            cells = (f"{cache:>8} {d:>4} {kind or 'ctx':>4} {cap or '-':>5} "
                     f"{slopes or '-':>3} {kvfirst * group:>3} {keys:>6} {spread:>6g} "
                     f"{bound:>5.1f}")
            note = "" if ok else "  FAIL"
            if ok and bound > 4:
                note = "  products outside the stated domain, held to the target"
            table_row(cells, figures, note)
    return failures


def tanh_sample(rng, count, per_segment=1 << 14, per_binade=1 << 13):
    """FP32 bits spread over every binade, both signs, with each segment edge of T and
    its neighbours, and the bound beyond which T is +-1."""
    edges = np.asarray(arith.TANH_EDGES, np.float32).view(np.uint32).astype(np.int64)
    near = (edges[:, None] + np.arange(-256, 257)[None, :]).ravel()
    inside = np.concatenate([edge + rng.integers(0, step, per_segment) for edge, step in
                             zip(edges[:-1], np.diff(edges))])
    exps = np.concatenate([np.arange(1, 255)] * per_binade)
    binades = exps << 23 | rng.integers(0, 1 << 23, exps.size)
    small = rng.integers(0, 1 << 23, 1 << 12)  # subnormals, read as zero
    parts = np.concatenate([near, inside, binades, small])
    parts = parts[(parts >= 0) & (parts < 0x7F800000)]
    rest = max(0, count // 2 - parts.size)
    fill = rng.integers(0, 0x7F800000, rest)
    magnitudes = np.concatenate([parts, fill])
    return np.concatenate([magnitudes, magnitudes | (1 << 31)]).astype(np.uint32)


def run_tanh_sweep(seed, count=1 << 24, **sizes):
    """T against float64 tanh of the operand as read (a subnormal u is zero): the worst
    relative error, oddness, the bounds and monotony over the sorted sample."""
    rng = np.random.default_rng(seed)
    sample = tanh_sample(rng, count, **sizes)
    worst, worst_u, problems = 0.0, 0.0, []
    chunk = 1 << 21
    values = np.empty(sample.size, np.float64)
    for start in range(0, sample.size, chunk):
        u_bits = sample[start:start + chunk]
        u = fp.bits_f32(u_bits)
        t = arith.tanh_t(u).astype(np.float64)
        values[start:start + chunk] = t
        reference = np.tanh(arith.operand(u).astype(np.float64))
        zero = reference == 0
        if (t[zero] != 0).any() or np.signbit(t[zero]).any():
            problems.append("T of a zero operand is not +0")
        rel = np.abs(t[~zero] - reference[~zero]) / np.abs(reference[~zero])
        if rel.size and rel.max() > worst:
            worst = float(rel.max())
            worst_u = float(u[~zero][int(np.argmax(rel))])
        if (np.abs(t) > 1).any():
            problems.append("T leaves [-1, 1]")
        beyond = np.abs(u) >= arith.TANH_ONE
        if (np.abs(t[beyond]) != 1).any():
            problems.append("T is not +-1 beyond its bound")
    half = sample.size // 2
    odd = values[:half] == -values[half:]
    odd |= (values[:half] == 0) & (values[half:] == 0)
    if not odd.all():
        problems.append("T is not odd")
    order = np.argsort(fp.bits_f32(sample).astype(np.float64), kind="stable")
    if (np.diff(values[order]) < 0).any():
        problems.append("T decreases")
    ok = worst <= TANH_BOUND and not problems
    print(f"T against float64 tanh over {sample.size:,} FP32 values: worst relative error "
          f"{worst:.3e} (2^{np.log2(max(worst, 1e-300)):.2f}) at u = {worst_u:.9g}, bound "
          f"2^-18; odd, monotone, within [-1, 1] and +-1 from {arith.TANH_ONE:g} on: "
          f"{'yes' if not problems else '; '.join(sorted(set(problems)))}"
          f"{'' if ok else '  FAIL'}")
    return 0 if ok else 1


def sc1_case(sm_scale, cap=100.0):
    """SC-1 of the design review as a one-row partition job: d = 128, FP8, scale mode 1 at
    1.0. Key A holds the products 2^-9 and -2^-9, which cancel, beside 126 products of
    1935 x 2^-36, whose low four bits the chunk window cuts. Key B holds the 126 products
    alone, computed exactly, so both keys have the same true score. V is +1 for A and -1
    for B, so float64 gives 0."""
    d = 128
    keys = np.zeros((2, d))
    keys[:, 2:] = 15 * 2.0 ** -9
    keys[0, :2] = 2.0 ** -9
    values = np.stack([np.ones(d), -np.ones(d)])
    query = np.full(d, 129 * 2.0 ** -27)
    query[:2] = (1.0, -1.0)
    case = CaseBuilder(4)
    seq = case.add_sequence(2, 16, FP8, d, heads=1, keys=keys[None], values=values[None])
    place_logit(case, 0, cap)
    desc = case.job(seq, opcode=P["JOB_PARTITION"], group=1, smscale=sm_scale, part_pages=1,
                    part_count=1, softcap=1)
    case.mem.write(desc.q_addr, fp.encode_elements(query[None], BF16))
    case.mem.write_u32(desc.aux_addr, fp.f32_bits(np.array([1.0, 1.0], np.float32)))
    case.submit(desc)
    case.run()
    result = case.results[0]
    (job_pass, state), = result.rows
    rows, q, k, v, scale, attend = pass_inputs(case, result, job_pass)
    logit = logit_inputs(case, result, job_pass)
    reference = attention_f64(q, k, v, scale, attend, logit)
    error = np.abs(state.o[rows].astype(np.float64) - reference) / np.abs(v).max()
    largest = (np.abs(q[0]) * np.abs(k).max(axis=0)).max() * scale
    return error.max(), float(state.o[0, 0]), float(reference[0, 0]), largest


def run_sc1():
    """SC-1: with the largest abs(q_j k_j) sc at the old bound of 2^4, reported with its
    figure; with sc CAP at 2^4, the restated domain, held to the target."""
    failures = 0
    print("SC-1, soft cap 100, d = 128, FP8, one row, V = +1 and -1")
    cap = 100.0
    for name, in_domain, sm_scale in (("sc CAP at 2^4, inside", True, 2.0 ** 13 / cap),
                                      ("sc at 2^4, old condition", False, 2.0 ** 13)):
        worst, got, want, largest = sc1_case(sm_scale, cap)
        ok = worst <= TARGET_MAX
        failures += in_domain and not ok
        note = "" if ok else ("  FAIL" if in_domain else "  outside the stated domain")
        print(f"{name:>28}: largest abs(q_j k_j) sc 2^{np.log2(largest):.2f}, times CAP "
              f"2^{np.log2(largest * cap):.2f}, max {worst:.3e} (2^{np.log2(worst):.2f}), "
              f"output {got:.6f} against {want:.6f}{note}")
    return failures


# DIRECTED CASES
# Rows of the design review: cancellation in the aligned window and scores near
# 2^17 lie outside the arithmetic note's stated domain; a flat context whose V
# steps from -1 to +1 shows the bias of the exponential tail inside it.


def directed_case(keys, values, query, seed=1):
    """A one-row BF16 decode with the given K, V [N, d] and query [d], and its FP32 twin."""
    length, d = keys.shape
    case = CaseBuilder(seed)
    seq = case.add_sequence(length, 16, BF16, d, heads=1, keys=keys[None], values=values[None])
    decode = case.job(seq, group=1, smscale=1.0)
    case.mem.write(decode.q_addr, fp.encode_elements(query[None], BF16))
    partition = case.job(seq, opcode=P["JOB_PARTITION"], group=1, smscale=1.0,
                         part_pages=-(-length // 16), part_count=1)
    partition.q_addr = decode.q_addr
    case.submit(decode)
    case.submit(partition)
    case.run()
    return case


def directed_error(case):
    decode, partition = case.results
    (job_pass, _), (_, state) = decode.rows[0], partition.rows[0]
    rows, q, k, v, scale, attend = pass_inputs(case, decode, job_pass)
    reference = attention_f64(q, k, v, scale, attend)
    error = np.abs(state.o[rows].astype(np.float64) - reference) / np.abs(v).max()
    return np.percentile(error, 99.9), error.max()


def directed_cases():
    d = 128
    cancel_q = np.ones(d)
    cancel_q[:2] = 1024.0
    cancel_k = np.zeros((2, d))
    cancel_k[0, :2] = (1024.0, -1024.0)
    cancel_k[0, 2:] = 255.0 * 2.0 ** -18
    wide_q = np.zeros(d)
    wide_q[:2] = (256.0, 1.0)
    wide_k = np.zeros((2, d))
    wide_k[:, 0] = 512.0
    wide_k[1, 1] = 0.00769
    pair_v = np.stack([np.ones(d), -np.ones(d)])
    step = np.where(np.arange(2800) < 1620, -1.0, 1.0)[:, None] * np.ones((1, d))
    return [
        ("window cancellation", False, cancel_k, pair_v, cancel_q),
        ("scores near 2^17", False, wide_k, pair_v, wide_q),
        ("flat, V steps at key 1620", True, np.zeros((2800, d)), step, np.zeros(d)),
    ]


def run_directed():
    """Directed cases; those outside the stated domain are reported, not held to the target."""
    failures = 0
    print("directed cases, d = 128, BF16, one row")
    for name, in_domain, keys, values, query in directed_cases():
        p999, worst = directed_error(directed_case(keys, values, query))
        ok = p999 <= TARGET_P999 and worst <= TARGET_MAX
        failures += in_domain and not ok
        note = "" if ok else ("  FAIL" if in_domain else "  outside the stated domain")
        print(f"{name:>28}: p99.9 {p999:.3e} max {worst:.3e}{note}")
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Accuracy of the reference model.")
    parser.add_argument("--lengths", type=int, nargs="*", default=[1024, 4096])
    parser.add_argument("--spreads", type=float, nargs="*", default=[10.0, 40.0])
    parser.add_argument("--dtypes", nargs="*", default=["fp8", "int8", "bf16"])
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--ordered", action="store_true",
                        help="V rising along the context instead of random")
    parser.add_argument("--head-dim", type=int, default=128, choices=[64, 128, 256])
    parser.add_argument("--domain-length", type=int, default=16384)
    parser.add_argument("--full-domain", action="store_true",
                        help="every cache type, d and spread at the domain length, and "
                        "the tree sweep")
    parser.add_argument("--jobs", type=int, default=1,
                        help="processes for the 16K domain")
    parser.add_argument("--skip", nargs="*", default=[],
                        choices=["sweep", "domain", "tree", "rope", "fp4", "logit",
                                 "tanh", "tail", "directed"],
                        help="parts to leave out")
    args = parser.parse_args(argv)
    names = {name: code for code, name in DTYPE_NAMES.items()}
    parts = {
        "sweep": lambda: run_sweep(args.lengths, args.spreads, [names[n] for n in args.dtypes],
                                   args.seed, args.ordered, args.head_dim),
        "domain": lambda: run_domain(domain_configs(args.full_domain), args.domain_length,
                                     args.seed, args.jobs),
        "tree": lambda: run_tree(args.seed, args.jobs),
        "rope": lambda: run_rope(args.domain_length, args.seed, args.jobs) + run_pair_bound(),
        "fp4": lambda: run_fp4(args.domain_length, args.seed, args.jobs) + run_fp1(),
        "logit": lambda: run_logit(args.domain_length, args.seed, args.jobs) + run_sc1(),
        "tanh": lambda: run_tanh_sweep(args.seed),
        "tail": lambda: run_tail((128, 256), args.domain_length, args.seed),
        "directed": run_directed,
    }
    failures = 0
    for name, run in parts.items():
        if name in args.skip or (name == "tree" and not args.full_domain):
            continue
        start = time.monotonic()
        failures += run()
        print(f"{name}: {time.monotonic() - start:.0f} s\n")
    print(f"targets: p99.9 <= {TARGET_P999:.3e}, max <= {TARGET_MAX:.3e} of max |V| "
          f"for the FP32 result, whole and split; {failures} configurations missed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
