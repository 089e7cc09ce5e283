#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cqf_bfp.h"

static int failures;
static int checks;

static void expect_int(const char *what, long got, long want) {
  checks++;
  if (got != want) {
    failures++;
    printf("FAIL %s: got %ld, want %ld\n", what, got, want);
  }
}

static void expect_bytes(const char *what, const uint8_t *got, const uint8_t *want, int count) {
  checks++;
  for (int b = 0; b < count; b++)
    if (got[b] != want[b]) {
      failures++;
      printf("FAIL %s: byte %d is 0x%02x, want 0x%02x\n", what, b, got[b], want[b]);
      return;
    }
}

static void fill(int16_t *values, int16_t value) {
  for (int v = 0; v < CQF_BFP_VALUES; v++) values[v] = value;
}

static unsigned header_of(int width) { return (unsigned)(width & 15) << 4 | 1; }

/* SUPPORTED HEADERS */
static void check_headers(void) {
  static const unsigned refused[] = {0x10, 0x11, 0x71, 0x02, 0x90, 0x92, 0x9F, 0xFF, 0x191, 0x100};
  int16_t values[CQF_BFP_VALUES] = {0};
  uint8_t out[CQF_BFP_MAX_BYTES];

  for (unsigned r = 0; r < sizeof refused / sizeof refused[0]; r++) {
    char what[64];
    snprintf(what, sizeof what, "header 0x%x refused", refused[r]);
    expect_int(what, cqf_bfp_compress_prb(values, refused[r], 0xFFF, out), -1);
    expect_int(what, cqf_bfp_decompress_prb(out, refused[r], values), -1);
  }
  expect_int("uncompressed bytes", cqf_bfp_compress_prb(values, 0x00, 0xFFF, out), 48);
  for (int width = 8; width <= 16; width++) {
    char what[64];
    snprintf(what, sizeof what, "width %d bytes", width);
    expect_int(what, cqf_bfp_compress_prb(values, header_of(width), 0xFFF, out), 3 * width + 1);
    expect_int(what, cqf_bfp_decompress_prb(out, header_of(width), values), 3 * width + 1);
  }
}

/* UNCOMPRESSED */
static void check_uncompressed(void) {
  int16_t values[CQF_BFP_VALUES], back[CQF_BFP_VALUES];
  uint8_t out[CQF_BFP_MAX_BYTES], want[CQF_BFP_MAX_BYTES] = {0};

  for (int v = 0; v < CQF_BFP_VALUES; v++) values[v] = (int16_t)(v % 2 ? -0x1234 - v : 0x0100 + v);
  for (int v = 0; v < CQF_BFP_VALUES; v++) {
    uint16_t raw = v % 2 ? (uint16_t)(0xEDCC - v) : (uint16_t)(0x0100 + v);
    want[2 * v] = (uint8_t)(raw >> 8);
    want[2 * v + 1] = (uint8_t)raw;
  }

  /* RE 1 and RE 11 masked */
  want[4] = want[5] = want[6] = want[7] = 0;
  want[44] = want[45] = want[46] = want[47] = 0;
  cqf_bfp_compress_prb(values, 0x00, 0xBFE, out);
  expect_bytes("uncompressed with reMask", out, want, CQF_BFP_MAX_BYTES);

  expect_int("uncompressed decompress bytes", cqf_bfp_decompress_prb(out, 0x00, back), 48);
  expect_int("uncompressed I0", back[0], 0x0100);
  expect_int("uncompressed Q0", back[1], -0x1235);
  expect_int("uncompressed I1", back[2], 0);
  expect_int("uncompressed Q10", back[21], -0x1234 - 21);
}

/* FULL SCALE AT 9 BITS */
static void check_full_scale(void) {
  static const uint8_t positive[9] = {0x7F, 0xBF, 0xDF, 0xEF, 0xF7, 0xFB, 0xFD, 0xFE, 0xFF};
  static const uint8_t negative[9] = {0x80, 0x40, 0x20, 0x10, 0x08, 0x04, 0x02, 0x01, 0x00};
  int16_t values[CQF_BFP_VALUES], back[CQF_BFP_VALUES];
  uint8_t out[CQF_BFP_MAX_BYTES], want[CQF_BFP_MAX_BYTES] = {0};

  /* 0x7FFF rounds up to 256 and saturates to 255 */
  fill(values, 0x7FFF);
  want[0] = 7;
  for (int b = 0; b < 27; b++) want[1 + b] = positive[b % 9];
  expect_int("full scale positive bytes", cqf_bfp_compress_prb(values, 0x91, 0xFFF, out), 28);
  expect_bytes("full scale positive", out, want, CQF_BFP_MAX_BYTES);
  cqf_bfp_decompress_prb(out, 0x91, back);
  expect_int("full scale positive back", back[23], 255 << 7);

  /* -32768 rounds to -256 and fits */
  fill(values, -0x8000);
  for (int b = 0; b < 27; b++) want[1 + b] = negative[b % 9];
  cqf_bfp_compress_prb(values, 0x91, 0xFFF, out);
  expect_bytes("full scale negative", out, want, CQF_BFP_MAX_BYTES);
  cqf_bfp_decompress_prb(out, 0x91, back);
  expect_int("full scale negative back", back[0], -0x8000);

  /* one 0x7FFF among zeros saturates alone */
  fill(values, 0);
  values[0] = 0x7FFF;
  memset(want, 0, sizeof want);
  want[0] = 7;
  want[1] = 0x7F;
  want[2] = 0x80;
  cqf_bfp_compress_prb(values, 0x91, 0xFFF, out);
  expect_bytes("lone 0x7fff at 9 bits", out, want, CQF_BFP_MAX_BYTES);
}

/* FULL SCALE AT 16 BITS */
static void check_sixteen(void) {
  int16_t values[CQF_BFP_VALUES];
  uint8_t out[CQF_BFP_MAX_BYTES], want[CQF_BFP_MAX_BYTES] = {0};

  for (int v = 0; v < CQF_BFP_VALUES; v++) values[v] = (int16_t)(v % 2 ? -0x8000 : 0x7FFF);
  for (int v = 0; v < CQF_BFP_VALUES; v++) {
    want[1 + 2 * v] = v % 2 ? 0x80 : 0x7F;
    want[2 + 2 * v] = v % 2 ? 0x00 : 0xFF;
  }
  expect_int("16-bit bytes", cqf_bfp_compress_prb(values, 0x01, 0xFFF, out), 49);
  expect_bytes("16-bit full scale", out, want, CQF_BFP_MAX_BYTES);
}

/* EVERY WIDTH */
static void check_widths(void) {
  for (int width = 8; width <= 16; width++) {
    int16_t values[CQF_BFP_VALUES], back[CQF_BFP_VALUES];
    uint8_t out[CQF_BFP_MAX_BYTES], want[CQF_BFP_MAX_BYTES];
    unsigned header = header_of(width);
    int bytes = 3 * width + 1;
    char what[80];

    /* zeros */
    fill(values, 0);
    memset(want, 0, sizeof want);
    cqf_bfp_compress_prb(values, header, 0xFFF, out);
    snprintf(what, sizeof what, "zeros at width %d", width);
    expect_bytes(what, out, want, CQF_BFP_MAX_BYTES);

    /* -1 everywhere needs no shift and gives all ones */
    fill(values, -1);
    memset(want + 1, 0xFF, (size_t)bytes - 1);
    cqf_bfp_compress_prb(values, header, 0xFFF, out);
    snprintf(what, sizeof what, "minus one at width %d", width);
    expect_bytes(what, out, want, CQF_BFP_MAX_BYTES);

    /* 0x4000 at Q of RE 5 gives the largest exponent, 16 - w, and mantissa 2^(w-2) */
    fill(values, 0);
    values[11] = 0x4000;
    memset(want, 0, sizeof want);
    want[0] = (uint8_t)(16 - width);
    want[1 + (11 * width + 1) / 8] = (uint8_t)(0x80 >> ((11 * width + 1) % 8));
    cqf_bfp_compress_prb(values, header, 0xFFF, out);
    snprintf(what, sizeof what, "largest exponent at width %d", width);
    expect_bytes(what, out, want, CQF_BFP_MAX_BYTES);
    cqf_bfp_decompress_prb(out, header, back);
    expect_int(what, back[11], 0x4000);

    /* the same value masked leaves an all-zero PRB */
    cqf_bfp_compress_prb(values, header, 0xFFF & ~(1u << 6), out);
    memset(want, 0, sizeof want);
    snprintf(what, sizeof what, "masked RE 5 at width %d", width);
    expect_bytes(what, out, want, CQF_BFP_MAX_BYTES);
  }
}

/* ROUNDING AND THE NEGATIVE MAGNITUDE */
static void check_rounding(void) {
  int16_t values[CQF_BFP_VALUES];
  uint8_t out[CQF_BFP_MAX_BYTES];

  /* 192 at 8 bits: n = 8, e = 1, (192 + 1) >> 1 = 96 */
  fill(values, 0);
  values[0] = 192;
  cqf_bfp_compress_prb(values, 0x81, 0xFFF, out);
  expect_int("192 exponent", out[0], 1);
  expect_int("192 mantissa", out[1], 96);

  /* 191 at 8 bits: (191 + 1) >> 1 = 96, the half rounds up */
  values[0] = 191;
  cqf_bfp_compress_prb(values, 0x81, 0xFFF, out);
  expect_int("191 mantissa", out[1], 96);

  /* -193 at 8 bits: m = 192, e = 1, (-193 + 1) >> 1 = -96 */
  values[0] = -193;
  cqf_bfp_compress_prb(values, 0x81, 0xFFF, out);
  expect_int("-193 exponent", out[0], 1);
  expect_int("-193 mantissa", out[1], 0xA0);

  /* -128 at 8 bits: m = 127, n = 7, e = 0 */
  values[0] = -128;
  cqf_bfp_compress_prb(values, 0x81, 0xFFF, out);
  expect_int("-128 exponent", out[0], 0);
  expect_int("-128 mantissa", out[1], 0x80);

  /* -16384 has m = 16383 and e = 7 at 8 bits, -16385 has m = 16384 and e = 8 */
  values[0] = -16384;
  cqf_bfp_compress_prb(values, 0x81, 0xFFF, out);
  expect_int("-16384 exponent", out[0], 7);
  expect_int("-16384 mantissa", out[1], 0x80);
  values[0] = -16385;
  cqf_bfp_compress_prb(values, 0x81, 0xFFF, out);
  expect_int("-16385 exponent", out[0], 8);
  expect_int("-16385 mantissa", out[1], 0xC0);

  /* masked RE 0 does not raise the exponent of RE 1 */
  fill(values, 0);
  values[0] = 0x7FFF;
  values[3] = 3;
  cqf_bfp_compress_prb(values, 0x91, 0x7FF, out);
  expect_int("masked peak exponent", out[0], 0);
  expect_int("masked peak RE 0", out[1], 0);
  expect_int("masked peak Q1 high", out[4], 0x00);
  expect_int("masked peak Q1 low", out[5], 0x30);
}

/* ROUND TRIP */
static int expected_exponent(const int32_t *values, int width) {
  for (int exponent = 0;; exponent++) {
    int fits = 1;
    for (int v = 0; v < CQF_BFP_VALUES; v++) {
      int32_t shifted = values[v] >= 0 ? values[v] >> exponent : -((-values[v] - 1) >> exponent) - 1;
      if (shifted > (1 << (width - 1)) - 1 || shifted < -(1 << (width - 1))) fits = 0;
    }
    if (fits) return exponent;
  }
}

static void check_round_trip(void) {
  unsigned state = 12345;
  int saturated = 0;

  for (int trial = 0; trial < 20000; trial++) {
    int width = 8 + trial % 9;
    unsigned header = header_of(width);
    unsigned remask = trial % 4 ? 0xFFF : (state >> 7) & 0xFFF;
    int16_t values[CQF_BFP_VALUES], back[CQF_BFP_VALUES];
    int32_t masked[CQF_BFP_VALUES];
    uint8_t out[CQF_BFP_MAX_BYTES];
    int scale = (trial / 9) % 17;

    for (int v = 0; v < CQF_BFP_VALUES; v++) {
      state = state * 1103515245u + 12345u;
      int32_t value = (int32_t)(state >> 8) & 0xFFFF;
      value = (int16_t)value >> (16 - (scale ? scale : 1));
      if (trial % 7 == 0) value = state & 0x100 ? 0x7FFF - (int32_t)(state >> 24) % 4 : value;
      values[v] = (int16_t)value;
      masked[v] = (remask >> (11 - v / 2)) & 1 ? value : 0;
    }

    cqf_bfp_compress_prb(values, header, remask, out);
    cqf_bfp_decompress_prb(out, header, back);
    int exponent = out[0];
    char what[80];
    snprintf(what, sizeof what, "trial %d exponent at width %d", trial, width);
    expect_int(what, exponent, expected_exponent(masked, width));

    for (int v = 0; v < CQF_BFP_VALUES; v++) {
      long error = labs((long)back[v] - masked[v]);
      int limit = exponent ? 1 << (exponent - 1) : 0;
      int top = ((1 << (width - 1)) - 1) << exponent;
      if (back[v] == top && error > limit) {
        saturated++;
        limit = (1 << exponent) - 1;
      }
      snprintf(what, sizeof what, "trial %d value %d error at width %d", trial, v, width);
      checks++;
      if (error > limit) {
        failures++;
        printf("FAIL %s: %d came back as %d, exponent %d\n", what, masked[v], back[v], exponent);
      }
    }
  }
  expect_int("saturated values seen", saturated > 0, 1);
}

int main(void) {
  check_headers();
  check_uncompressed();
  check_full_scale();
  check_sixteen();
  check_widths();
  check_rounding();
  check_round_trip();
  printf("%d checks, %d failures\n", checks, failures);
  if (failures) return 1;
  printf("test cqf_bfp_check passed\n");
  return 0;
}
