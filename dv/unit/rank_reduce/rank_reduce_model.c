#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CANONICAL_NAN 0x7FC00000u

static float from_bits(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  if (isnan(value)) {
    return CANONICAL_NAN;
  }
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint32_t model_add(uint32_t a, uint32_t b) { return to_bits(from_bits(a) + from_bits(b)); }

uint32_t model_mul(uint32_t a, uint32_t b) { return to_bits(from_bits(a) * from_bits(b)); }

uint32_t model_dequant(uint32_t scale, uint32_t q, uint32_t bias) {
  return to_bits(fmaf(from_bits(scale), (float)q, from_bits(bias)));
}

uint32_t model_canon(uint32_t x) { return to_bits(from_bits(x)); }

uint32_t model_fp16(uint32_t half) {
  uint32_t sign = (half >> 15) & 1u;
  uint32_t exponent = (half >> 10) & 0x1Fu;
  uint32_t mantissa = half & 0x3FFu;
  float value;
  if (exponent == 0) {
    value = ldexpf((float)mantissa, -24);
  } else if (exponent == 31) {
    value = mantissa ? NAN : INFINITY;
  } else {
    value = ldexpf((float)(mantissa | 0x400u), (int)exponent - 25);
  }
  return to_bits(sign ? -value : value);
}

#ifdef __cplusplus
}
#endif
