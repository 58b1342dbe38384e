#!/usr/bin/env python3
import argparse
import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

import hh_fp as fp
import hh_model as model
from gen_case import FP8, INT8, BF16, CaseBuilder
from hh_params import P

TARGET_P999 = 2.0 ** -9
TARGET_MAX = 2.0 ** -7
DTYPE_NAMES = {FP8: "fp8", INT8: "int8", BF16: "bf16"}
FP32_MAX = float(np.finfo(np.float32).max)

# REFERENCES


def attention_f64(q, k, v, scale, attend):
    """Softmax attention in float64. q [R, d], k and v [N, d], attend [R, N]."""
    with np.errstate(over="ignore"):
        logits = np.clip((q @ k.T) * scale, -FP32_MAX, FP32_MAX)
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


_SESSION = None


def attention_ort(q, k, v, scale, attend):
    global _SESSION
    if _SESSION is None:
        _SESSION = _ort_graph()
    mask = np.where(attend, 0.0, -1.0e300)
    feeds = {"Q": q, "K": k, "V": v, "SCALE": np.array(scale, np.float64), "MASK": mask}
    return _SESSION.run(["O"], feeds)[0]


# DEQUANTIZED INPUTS OF A PASS


def pass_inputs(case, result, job_pass):
    """float64 Q, dequantized K and V, score scale and attend mask of one pass."""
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
    for i, position in enumerate(positions):
        page = int(bt[position // ps])
        token = position % ps
        offset = (page * regs.page_stride + job_pass.head * model.slice_bytes(desc)
                  + token * d * eb)
        k[i] = fp.element_values(mem.read(regs.kpool_base + offset, d * eb).view(word),
                                 desc.dtype)
        v[i] = fp.element_values(mem.read(regs.vpool_base + offset, d * eb).view(word),
                                 desc.dtype)
        if desc.smode == P["SMODE_TOKEN"]:
            k_scale[i] = fp.bits_f32(mem.read_u32(
                model.token_scale_addr(desc, regs, regs.kscale_base, page, job_pass.head,
                                       token)))[0]
            v_scale[i] = fp.bits_f32(mem.read_u32(
                model.token_scale_addr(desc, regs, regs.vscale_base, page, job_pass.head,
                                       token)))[0]
    attend = ((positions[None, :] >= job_pass.lo[rows, None])
              & (positions[None, :] <= job_pass.hi[rows, None]))
    scale = float(fp.bits_f32(np.uint32(desc.smscale)))
    with np.errstate(invalid="ignore"):
        return rows, q, k * k_scale[:, None], v * v_scale[:, None], scale, attend


# SWEEP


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
    case.submit(decode)
    pages = -(-length // 16)
    partition = case.job(seq, opcode=P["JOB_PARTITION"], group=group, kvheads=heads,
                         smscale=1.0, part_pages=pages, part_count=1)
    split = case.job(seq, opcode=P["JOB_PARTITION"], group=group, kvheads=heads,
                     smscale=1.0, part_pages=-(-pages // splits), part_count=splits)
    for twin in (partition, split):
        twin.q_addr = decode.q_addr
        twin.aux_addr = decode.aux_addr
        case.submit(twin)
    case.submit(case.merge_job(split))

    # Set the softmax scale from the raw scores so that each row spans about the spread.
    results = model.run_ring([desc.pack() for desc in case.descs], case.regs, case.mem.copy())
    widths = []
    for job_pass, _ in results[0].rows:
        _, q, k, _, _, attend = pass_inputs(case, results[0], job_pass)
        logits = q @ k.T
        widths.append(np.median(logits.max(axis=1) - logits.min(axis=1)))
    scale = np.float32(spread / max(np.median(widths), 1e-30))
    if spread == 0:
        scale = np.float32(0)
    for desc in case.descs[:3]:
        desc.smscale = int(fp.f32_bits(scale))
    case.run()
    return case


def measure(case):
    decode, partition, _, merge = case.results
    d = decode.desc.head_dim
    errors = {"fp32_f64": [], "fp32_ort": [], "split_f64": [], "bf16_f64": [], "bf16_ort": []}
    rounding_mismatch = 0
    for (job_pass, state_out), (_, state_part), (_, state_split) in zip(
            decode.rows, partition.rows, merge.rows):
        rows, q, k, v, scale, attend = pass_inputs(case, decode, job_pass)
        reference = attention_f64(q, k, v, scale, attend)
        onnx_reference = attention_ort(q, k, v, scale, attend)
        vmax = np.abs(v).max()
        fp32 = state_part.o[rows].astype(np.float64)
        bf16_bits = np.stack([model.arith.output_row(state_out, r) for r in rows])
        rounding_mismatch += int((fp.f32_to_bf16_bits(state_part.o[rows]) != bf16_bits).sum())
        bf16 = fp.bf16_bits_to_f32(bf16_bits).astype(np.float64)
        errors["fp32_f64"].append(np.abs(fp32 - reference).ravel() / vmax)
        errors["fp32_ort"].append(np.abs(fp32 - onnx_reference).ravel() / vmax)
        split = state_split.o[rows].astype(np.float64)
        errors["split_f64"].append(np.abs(split - reference).ravel() / vmax)
        errors["bf16_f64"].append(np.abs(bf16 - reference).ravel() / vmax)
        errors["bf16_ort"].append(np.abs(bf16 - onnx_reference).ravel() / vmax)
    figures = {}
    for name, parts in errors.items():
        values = np.concatenate(parts)
        figures[name] = (np.percentile(values, 99.9), values.max())
    return figures, rounding_mismatch, d


def within_target(figures):
    worst = [figures["fp32_f64"], figures["fp32_ort"], figures["split_f64"]]
    return all(p <= TARGET_P999 and m <= TARGET_MAX for p, m in worst)


def run_sweep(lengths, spreads, dtypes, seed, ordered=False, d=128):
    failures = 0
    print(f"d = {d}, G = 8, one KV head, seed {seed}{', V ordered' if ordered else ''}")
    header = ("dtype", "keys", "spread", "fp32 p99.9", "fp32 max", "ort p99.9", "ort max",
              "split p99.9", "split max", "bf16 p99.9", "bf16 max", "rne")
    print(("{:>5} {:>6} {:>6}" + " {:>11}" * 8 + " {:>4}").format(*header))
    for dtype in dtypes:
        for length in lengths:
            for spread in spreads:
                case = spread_case(dtype, length, spread, seed, ordered=ordered, d=d)
                figures, mismatch, _ = measure(case)
                ok = within_target(figures) and mismatch == 0
                failures += not ok
                print(("{:>5} {:>6} {:>6}" + " {:11.3e}" * 8 + " {:>4}{}").format(
                    DTYPE_NAMES[dtype], length, spread, *figures["fp32_f64"],
                    *figures["fp32_ort"], *figures["split_f64"], *figures["bf16_f64"], mismatch,
                    "" if ok else "  FAIL"))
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
    parser.add_argument("--no-directed", action="store_true", help="leave out the directed cases")
    args = parser.parse_args(argv)
    names = {name: code for code, name in DTYPE_NAMES.items()}
    failures = run_sweep(args.lengths, args.spreads, [names[n] for n in args.dtypes], args.seed,
                         args.ordered, args.head_dim)
    if not args.no_directed:
        failures += run_directed()
    print(f"targets: p99.9 <= {TARGET_P999:.3e}, max <= {TARGET_MAX:.3e} of max |V| "
          f"for the FP32 result, whole and split; {failures} configurations missed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
