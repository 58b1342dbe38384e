#include <math.h>
#include <stdint.h>
#include <string.h>

static float bits_to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t float_to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int is_special(uint32_t bits) { return ((bits >> 23) & 0xFF) == 0xFF; }

static double operand(uint32_t bits) {
  if (((bits >> 23) & 0xFF) == 0) return 0.0;
  return (double)bits_to_float(bits);
}

/* R32 of an exact value held in a double: IEEE rounding, then the corrections.
   IEEE can round up to 2^-126 from below where R32 flushes, so 2^-126 is
   corrected too. */
static uint32_t r32(double exact) {
  float rounded = (float)exact;
  if (isinf(rounded)) return exact < 0 ? 0xFF7FFFFFu : 0x7F7FFFFFu;
  if (fabs((double)rounded) <= ldexp(1.0, -126)) {
    if (fabs(exact) >= ldexp(1.0, -126) * (1.0 - ldexp(1.0, -25))) {
      return exact < 0 ? 0x80800000u : 0x00800000u;
    }
    return 0;
  }
  return float_to_bits(rounded);
}

uint32_t ref_fp32_mul(uint32_t a, uint32_t b) {
  if (is_special(a) || is_special(b)) return 0x7FC00000u;
  return r32(operand(a) * operand(b));
}

/* The sum of two normal floats is rounded directly in single precision, which
   is exact below 2^-126, so no double rounding can occur. */
uint32_t ref_fp32_add(uint32_t a, uint32_t b) {
  if (is_special(a) || is_special(b)) return 0x7FC00000u;
  float sum = (float)operand(a) + (float)operand(b);
  if (isinf(sum)) return signbit(sum) ? 0xFF7FFFFFu : 0x7F7FFFFFu;
  if (fabsf(sum) < ldexpf(1.0f, -126)) return 0;
  return float_to_bits(sum);
}
