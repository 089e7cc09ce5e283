#include "cqf_bfp.h"

#include <string.h>

int cqf_bfp_width(unsigned comp_hdr) {
  unsigned width = comp_hdr >> 4;
  if (comp_hdr == 0x00) return 0;
  if (comp_hdr > 0xFF || (comp_hdr & 0xF) != 1) return -1;
  if (width == 0) width = 16;
  return width >= 8 ? (int)width : -1;
}

int cqf_bfp_prb_bytes(unsigned comp_hdr) {
  int width = cqf_bfp_width(comp_hdr);
  if (width < 0) return -1;
  return width ? 3 * width + 1 : 48;
}

static int bit_length(uint32_t value) {
  int length = 0;
  while (value >> length) length++;
  return length;
}

int cqf_bfp_compress_prb(const int16_t values[24], unsigned comp_hdr, unsigned remask, uint8_t out[49]) {
  int width = cqf_bfp_width(comp_hdr);
  int32_t value[CQF_BFP_VALUES];

  if (width < 0) return -1;
  memset(out, 0, CQF_BFP_MAX_BYTES);

  /* RE mask */
  for (int k = 0; k < 12; k++) {
    int keep = (remask >> (11 - k)) & 1;
    value[2 * k] = keep ? values[2 * k] : 0;
    value[2 * k + 1] = keep ? values[2 * k + 1] : 0;
  }

  if (width == 0) {
    for (int v = 0; v < CQF_BFP_VALUES; v++) {
      out[2 * v] = (uint8_t)((uint16_t)value[v] >> 8);
      out[2 * v + 1] = (uint8_t)value[v];
    }
    return 48;
  }

  /* Exponent */
  uint32_t magnitude = 0;
  for (int v = 0; v < CQF_BFP_VALUES; v++) magnitude |= (uint32_t)(value[v] >= 0 ? value[v] : -value[v] - 1);
  int exponent = bit_length(magnitude) + 1 - width;
  if (exponent < 0) exponent = 0;
  out[0] = (uint8_t)exponent;

  /* Round, saturate and pack */
  int32_t high = (1 << (width - 1)) - 1;
  int32_t low = -(1 << (width - 1));
  int32_t round = exponent ? 1 << (exponent - 1) : 0;
  int position = 8;
  for (int v = 0; v < CQF_BFP_VALUES; v++) {
    int32_t mantissa = (value[v] + round) >> exponent;
    if (mantissa > high) mantissa = high;
    if (mantissa < low) mantissa = low;
    for (int b = width - 1; b >= 0; b--, position++)
      if ((mantissa >> b) & 1) out[position >> 3] |= (uint8_t)(0x80 >> (position & 7));
  }
  return 3 * width + 1;
}

int cqf_bfp_decompress_prb(const uint8_t *in, unsigned comp_hdr, int16_t values[24]) {
  int width = cqf_bfp_width(comp_hdr);

  if (width < 0) return -1;
  if (width == 0) {
    for (int v = 0; v < CQF_BFP_VALUES; v++) values[v] = (int16_t)(in[2 * v] << 8 | in[2 * v + 1]);
    return 48;
  }

  /* The upper four bits of the exponent byte are ignored. */
  int exponent = in[0] & 0xF;
  int position = 8;
  for (int v = 0; v < CQF_BFP_VALUES; v++) {
    uint32_t raw = 0;
    for (int b = 0; b < width; b++, position++) raw = raw << 1 | ((in[position >> 3] >> (7 - (position & 7))) & 1);
    int32_t mantissa = (int32_t)(raw << (32 - width)) >> (32 - width);
    values[v] = (int16_t)(uint16_t)((uint32_t)mantissa << exponent);
  }
  return 3 * width + 1;
}
