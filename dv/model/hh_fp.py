import ml_dtypes
import numpy as np

from hh_params import P

BF16 = ml_dtypes.bfloat16
FP8 = ml_dtypes.float8_e4m3fn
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
