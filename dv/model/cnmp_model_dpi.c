#include <math.h>
#include <stdint.h>
#include <string.h>

#define CNMP_CANON_NAN 0x7FC00000u

static float bits_to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t float_to_bits(float value) {
  uint32_t bits;
  if (isnan(value)) return CNMP_CANON_NAN;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

#ifdef __cplusplus
extern "C" {
#endif

uint32_t cnmp_dpi_fp32_add(uint32_t a, uint32_t b) {
  return float_to_bits(bits_to_float(a) + bits_to_float(b));
}

uint32_t cnmp_dpi_fp32_mul(uint32_t a, uint32_t b) {
  return float_to_bits(bits_to_float(a) * bits_to_float(b));
}

// One rounding for scale*q + bias, so fmaf rather than a multiply then an add.
uint32_t cnmp_dpi_fp32_fma(uint32_t a, uint32_t b, uint32_t c) {
  return float_to_bits(fmaf(bits_to_float(a), bits_to_float(b), bits_to_float(c)));
}

uint32_t cnmp_dpi_fp32_div(uint32_t a, uint32_t b) {
  return float_to_bits(bits_to_float(a) / bits_to_float(b));
}

uint32_t cnmp_dpi_u32_to_fp32(uint32_t n) {
  return float_to_bits((float)n);
}

double cnmp_dpi_fp32_to_real(uint32_t a) {
  return (double)bits_to_float(a);
}

#ifdef __cplusplus
}
#endif
