import ml_dtypes
import numpy as np

from hh_params import P

BF16 = ml_dtypes.bfloat16
FP8 = ml_dtypes.float8_e4m3fn
FP4 = ml_dtypes.float4_e2m1fn
E8M0 = ml_dtypes.float8_e8m0fnu
FP32_MAX = np.float32(np.finfo(np.float32).max)
BF16_MAX_BITS = 0x7F7F
BF16_NAN_BITS = P["BF16_CANON_NAN"]


# BIT VIEWS


def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def bits_f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def bf16_bits_to_f32(bits):
    return (np.asarray(bits, dtype=np.uint32) << 16).view(np.float32)


# CACHE ELEMENTS


def element_values(raw, dtype):
    """Exact value of every stored element, as float64 (NaN for a non-finite code)."""
    raw = np.asarray(raw)
    if dtype == P["DTYPE_BF16"]:
        return bf16_bits_to_f32(raw.astype(np.uint16)).astype(np.float64)
    if dtype == P["DTYPE_FP8"]:
        return raw.astype(np.uint8).view(FP8).astype(np.float64)
    if dtype == P["DTYPE_INT8"]:
        return raw.astype(np.uint8).view(np.int8).astype(np.float64)
    raise ValueError(dtype)


def element_nonfinite(raw, dtype):
    raw = np.asarray(raw)
    if dtype == P["DTYPE_BF16"]:
        return (raw.astype(np.uint16) & 0x7F80) == 0x7F80
    if dtype == P["DTYPE_FP8"]:
        return (raw.astype(np.uint8) & 0x7F) == 0x7F
    return np.zeros(raw.shape, dtype=bool)


def decode_element(raw, dtype):
    """Sign, magnitude and exponent of the decoded element format."""
    raw = np.asarray(raw).astype(np.int64)
    if dtype == P["DTYPE_INT8"]:
        signed = np.where(raw >= 128, raw - 256, raw)
        return (signed < 0).astype(np.int64), np.abs(signed), np.zeros_like(raw)
    if dtype == P["DTYPE_FP8"]:
        sign = (raw >> 7) & 1
        exponent = (raw >> 3) & 0xF
        mantissa = raw & 0x7
        return sign, ((exponent != 0) << 3) | mantissa, np.maximum(exponent, 1) - 10
    if dtype == P["DTYPE_BF16"]:
        sign = (raw >> 15) & 1
        exponent = (raw >> 7) & 0xFF
        mantissa = raw & 0x7F
        return sign, ((exponent != 0) << 7) | mantissa, np.maximum(exponent, 1) - 134
    raise ValueError(dtype)


def element_bytes(dtype):
    return 2 if dtype == P["DTYPE_BF16"] else 1


def element_bits(dtype):
    if dtype == P["DTYPE_FP4"]:
        return 4
    return 8 * element_bytes(dtype)


def encode_elements(values, dtype):
    """Stored codes nearest to float values (INT8 rounds and clips)."""
    values = np.asarray(values, dtype=np.float64)
    if dtype == P["DTYPE_BF16"]:
        return values.astype(np.float32).astype(BF16).view(np.uint16)
    if dtype == P["DTYPE_FP8"]:
        clipped = np.clip(values, -448.0, 448.0)
        return clipped.astype(FP8).view(np.uint8)
    if dtype == P["DTYPE_INT8"]:
        return np.clip(np.rint(values), -127, 127).astype(np.int8).view(np.uint8)
    raise ValueError(dtype)


# BF16 OUTPUT


def f32_to_bf16_bits(values):
    """Round to nearest even with saturation to the largest finite value."""
    bits = f32_bits(values).astype(np.uint64)
    nan = ((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x7FFFFF) != 0)
    lower = bits & 0xFFFF
    upper = bits >> 16
    round_up = (lower > 0x8000) | ((lower == 0x8000) & ((upper & 1) == 1))
    result = upper + round_up
    overflow = (result & 0x7F80) == 0x7F80
    sign = result & 0x8000
    result = np.where(overflow, sign | BF16_MAX_BITS, result)
    result = np.where(nan, BF16_NAN_BITS, result)
    return result.astype(np.uint16)


# FP4 ELEMENTS AND BLOCK SCALES


def block_elements(bfmt):
    return 32 if bfmt == P["BFMT_MX"] else 16


def block_bytes(head_dim, bfmt):
    """B, the block-scale bytes of one token."""
    return head_dim // block_elements(bfmt)


def pack_fp4(codes):
    """Bytes of FP4 codes [..., d], element 2i in bits 3:0 and 2i + 1 in bits 7:4."""
    codes = np.asarray(codes).astype(np.uint8) & 0xF
    return (codes[..., 0::2] | (codes[..., 1::2] << 4)).astype(np.uint8)


def unpack_fp4(data):
    """FP4 codes [..., 2n] of bytes [..., n]."""
    data = np.asarray(data).astype(np.uint8)
    codes = np.empty(data.shape[:-1] + (2 * data.shape[-1],), np.uint8)
    codes[..., 0::2] = data & 0xF
    codes[..., 1::2] = data >> 4
    return codes


def encode_fp4(values):
    """Nearest FP4 E2M1 codes, saturating at 6."""
    clipped = np.clip(np.asarray(values, dtype=np.float64), -6.0, 6.0)
    return clipped.astype(np.float32).astype(FP4).view(np.uint8) & 0xF


def _element_scales(blocks, bfmt, d):
    """Block-scale code of every element [..., d] from the codes of the blocks [..., B]."""
    return np.repeat(np.asarray(blocks).astype(np.int64), block_elements(bfmt), axis=-1)[..., :d]


def decode_fp4(codes, blocks, bfmt):
    """Sign, magnitude and exponent of FP4 elements [..., d] with their block scales folded
    in, in the decoded-element format."""
    codes = np.asarray(codes).astype(np.int64)
    sign = (codes >> 3) & 1
    exponent = (codes >> 1) & 3
    mag = ((exponent != 0) << 1) | (codes & 1)
    exp = np.maximum(exponent, 1) - 2
    scale = _element_scales(blocks, bfmt, codes.shape[-1])
    if bfmt == P["BFMT_MX"]:
        return sign, mag, exp + scale - 127
    scale_sign, scale_mag, scale_exp = decode_element(scale, P["DTYPE_FP8"])
    return sign ^ scale_sign, mag * scale_mag, exp + scale_exp


def scale_values(blocks, bfmt):
    """Block scales as float64, NaN for a non-finite code."""
    blocks = np.asarray(blocks).astype(np.uint8)
    return blocks.view(E8M0 if bfmt == P["BFMT_MX"] else FP8).astype(np.float64)


def fp4_values(codes, blocks, bfmt):
    """Element times block scale of FP4 elements [..., d], as float64 (NaN for a
    non-finite scale)."""
    codes = np.asarray(codes).astype(np.uint8)
    elements = codes.view(FP4).astype(np.float64)
    scales = np.repeat(scale_values(blocks, bfmt), block_elements(bfmt), axis=-1)
    return elements * scales[..., :codes.shape[-1]]


def fp4_nonfinite(codes, blocks, bfmt):
    """Per key [...]: a non-finite block scale, or a folded element of 2^128 or more."""
    blocks = np.asarray(blocks).astype(np.int64)
    if bfmt == P["BFMT_MX"]:
        bad_scale = (blocks == 255).any(axis=-1)
    else:
        bad_scale = ((blocks & 0x7F) == 0x7F).any(axis=-1)
    _, mag, exp = decode_fp4(codes, blocks, bfmt)
    big = np.ldexp(mag.astype(np.float64), exp.astype(np.int32)) >= 2.0 ** 128
    return bad_scale | big.any(axis=-1)
