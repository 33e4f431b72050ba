/* Ningbo-GFB model self tests */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ngb_model.h"

static int passed;
static int failed;

static void check(int condition, const char *what, long long seen, long long expected) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: seen %lld, expected %lld\n", what, seen, expected);
  }
}

#define CHECK_EQUAL(what, seen, expected) \
  check((long long)(seen) == (long long)(expected), what, (long long)(seen), (long long)(expected))

static void section(const char *name) {
  printf("test: %s (%d passed, %d failed so far)\n", name, passed, failed);
  fflush(stdout);
}

/* Pack coefficient i of kernel q into a kernel image */
static void pack_coefficient(uint8_t *bytes, int q, int i, int value) {
  int word = i / 12;
  int bit = 10 * (i % 12);
  uint8_t *base = bytes + 16 * (10 * q + word);
  uint32_t field = (uint32_t)value & 0x3FF;
  int b;

  for (b = 0; b < 10; b++) {
    int position = bit + b;
    if (field & (1u << b)) {
      base[position / 8] |= (uint8_t)(1u << (position % 8));
    } else {
      base[position / 8] &= (uint8_t)~(1u << (position % 8));
    }
  }
}

static void test_shift_right(void) {
  section("floor shift");
  CHECK_EQUAL("-1 >> 1", ngb_shift_right(-1, 1), -1);
  CHECK_EQUAL("-3 >> 1", ngb_shift_right(-3, 1), -2);
  CHECK_EQUAL("-4 >> 2", ngb_shift_right(-4, 2), -1);
  CHECK_EQUAL("-5 >> 2", ngb_shift_right(-5, 2), -2);
  CHECK_EQUAL("5 >> 1", ngb_shift_right(5, 1), 2);
  CHECK_EQUAL("-1024 >> 10", ngb_shift_right(-1024, 10), -1);
  CHECK_EQUAL("-1025 >> 10", ngb_shift_right(-1025, 10), -2);
  CHECK_EQUAL("-7 >> 0", ngb_shift_right(-7, 0), -7);
}

static void test_cordic(void) {
  /* Exact values from a separate Python transcription of the CORDIC text */
  static const struct {
    int64_t x, y, magnitude;
    uint32_t angle;
    int bin;
  } cases[] = {
      {1000, 0, 1649, 11, 8},       {0, 1000, 1647, 16391, 12},   {-1000, 0, 1649, 32779, 0},
      {0, -1000, 1649, 49163, 4},   {1000, 1000, 2333, 8189, 10}, {-1, 0, 14, 30971, 0},
      {-1000, -1, 1652, 32781, 0},  {100000, -57735, 190153, 60075, 7},
  };
  /* Nominal angles and gain-scaled radii, to a tolerance */
  static const struct {
    int64_t x, y;
    double angle, radius;
  } nominal[] = {{1000, 0, 0, 1000}, {0, 1000, 16384, 1000}, {-1000, 0, 32768, 1000},
                 {0, -1000, 49152, 1000}, {1000, 1000, 8192, 1414.2}};
  size_t n;
  char what[96];

  section("CORDIC");
  for (n = 0; n < sizeof(cases) / sizeof(cases[0]); n++) {
    int64_t magnitude;
    uint32_t angle;
    ngb_cordic(cases[n].x, cases[n].y, &magnitude, &angle);
    snprintf(what, sizeof(what), "cordic(%lld, %lld) magnitude", (long long)cases[n].x,
             (long long)cases[n].y);
    CHECK_EQUAL(what, magnitude, cases[n].magnitude);
    snprintf(what, sizeof(what), "cordic(%lld, %lld) angle", (long long)cases[n].x,
             (long long)cases[n].y);
    CHECK_EQUAL(what, angle, cases[n].angle);
    snprintf(what, sizeof(what), "orientation bin of (%lld, %lld)", (long long)cases[n].x,
             (long long)cases[n].y);
    CHECK_EQUAL(what, ngb_orientation_bin(cases[n].x, cases[n].y), cases[n].bin);
  }
  for (n = 0; n < sizeof(nominal) / sizeof(nominal[0]); n++) {
    int64_t magnitude;
    uint32_t angle;
    double error;
    double expected_magnitude = 1.646760 * nominal[n].radius;
    ngb_cordic(nominal[n].x, nominal[n].y, &magnitude, &angle);
    error = (double)angle - nominal[n].angle;
    snprintf(what, sizeof(what), "cordic(%lld, %lld) angle within 16 of nominal",
             (long long)nominal[n].x, (long long)nominal[n].y);
    check(error > -16 && error < 16, what, angle, (long long)nominal[n].angle);
    snprintf(what, sizeof(what), "cordic(%lld, %lld) magnitude within 1%% of nominal",
             (long long)nominal[n].x, (long long)nominal[n].y);
    check(magnitude > 0.99 * expected_magnitude && magnitude < 1.01 * expected_magnitude, what,
          magnitude, (long long)expected_magnitude);
  }
}

static void test_orientation_bins(void) {
  section("orientation bins and edges");
  CHECK_EQUAL("zero vector bin", ngb_orientation_bin(0, 0), 0);
  CHECK_EQUAL("angle 0 is 90 degrees, bin 8", ngb_angle_bin(0), 8);
  CHECK_EQUAL("angle 2047 below edge", ngb_angle_bin(2047), 8);
  CHECK_EQUAL("angle 2048 on edge goes up", ngb_angle_bin(2048), 9);
  CHECK_EQUAL("angle 30719 in bin 15", ngb_angle_bin(30719), 15);
  CHECK_EQUAL("angle 30720 wraps to bin 0", ngb_angle_bin(30720), 0);
  CHECK_EQUAL("angle 32768 is 180 degrees, bin 0", ngb_angle_bin(32768), 0);
  CHECK_EQUAL("angle 34815 in bin 0", ngb_angle_bin(34815), 0);
  CHECK_EQUAL("angle 34816 on edge goes up", ngb_angle_bin(34816), 1);
  CHECK_EQUAL("angle 63487 in bin 7", ngb_angle_bin(63487), 7);
  CHECK_EQUAL("angle 63488 on edge goes up", ngb_angle_bin(63488), 8);
  CHECK_EQUAL("angle 65535 in bin 8", ngb_angle_bin(65535), 8);
}

static void test_block_sums(void) {
  static uint8_t frame[64 * 64];
  ngb_sums_t sums;
  int32_t vx;
  int32_t vy;
  uint32_t t;
  int y;
  int x;

  /* Column ramp p = 2x: gx is 16 inside and 8 on the border columns */
  section("pass 1 sums on a ramp");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)(2 * x);
    }
  }
  ngb_block_sums(frame, 64, 64, 0, 0, &sums);
  CHECK_EQUAL("ramp GXX block (0, 0)", sums.gxx, 16 * (64 + 15 * 256));
  CHECK_EQUAL("ramp GYY block (0, 0)", sums.gyy, 0);
  CHECK_EQUAL("ramp GXY block (0, 0)", sums.gxy, 0);
  CHECK_EQUAL("ramp S1 block (0, 0)", sums.pixel_sum, 3840);
  CHECK_EQUAL("ramp S2 block (0, 0)", sums.square_sum, 79360);
  ngb_block_sums(frame, 64, 64, 2, 3, &sums);
  CHECK_EQUAL("ramp GXX block (2, 3)", sums.gxx, 16 * (64 + 15 * 256));
  ngb_block_sums(frame, 64, 64, 1, 1, &sums);
  CHECK_EQUAL("ramp GXX block (1, 1)", sums.gxx, 256 * 256);
  ngb_block_vector(&sums, &vx, &vy, &t);
  CHECK_EQUAL("ramp vx", vx, 64);
  CHECK_EQUAL("ramp vy", vy, 0);
  CHECK_EQUAL("ramp t", t, 64);
  CHECK_EQUAL("ramp coherence saturates", ngb_coherence(&sums), 255);
  CHECK_EQUAL("ramp mean", ngb_mean(sums.pixel_sum), (16 * (32 + 62) * 8 + 128) / 256);
  ngb_block_sums(frame, 64, 64, 0, 0, &sums);
  CHECK_EQUAL("ramp variance is 4 var(0..15)", ngb_variance(sums.pixel_sum, sums.square_sum), 85);
  CHECK_EQUAL("ramp mean block (0, 0)", ngb_mean(sums.pixel_sum), 15);

  /* Diagonal ramp p = x + y gives GXY = GXX = GYY inside */
  section("pass 1 sums on a diagonal");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)(x + y);
    }
  }
  ngb_block_sums(frame, 64, 64, 1, 1, &sums);
  CHECK_EQUAL("diagonal GXX", sums.gxx, 256 * 64);
  CHECK_EQUAL("diagonal GYY", sums.gyy, 256 * 64);
  CHECK_EQUAL("diagonal GXY", sums.gxy, 256 * 64);
  ngb_block_vector(&sums, &vx, &vy, &t);
  CHECK_EQUAL("diagonal vx", vx, 0);
  CHECK_EQUAL("diagonal vy", vy, 32);
  CHECK_EQUAL("diagonal t", t, 32);

  /* Negative cross term floors */
  sums.gxx = 100;
  sums.gyy = 1000;
  sums.gxy = -1;
  ngb_block_vector(&sums, &vx, &vy, &t);
  CHECK_EQUAL("vx floors toward minus infinity", vx, -1);
  CHECK_EQUAL("vy floors toward minus infinity", vy, -1);
  CHECK_EQUAL("t of small sums", t, 1);

  /* Zero gradient */
  section("flat block");
  memset(frame, 77, sizeof(frame));
  ngb_block_sums(frame, 64, 64, 1, 2, &sums);
  CHECK_EQUAL("flat GXX", sums.gxx, 0);
  CHECK_EQUAL("flat coherence with t = 0", ngb_coherence(&sums), 0);
  CHECK_EQUAL("flat variance", ngb_variance(sums.pixel_sum, sums.square_sum), 0);
  CHECK_EQUAL("flat mean", ngb_mean(sums.pixel_sum), 77);
  CHECK_EQUAL("mean rounds half up", ngb_mean(128), 1);
  CHECK_EQUAL("mean below half", ngb_mean(127), 0);
}

static void test_smoothing(void) {
  int32_t vx[20];
  int32_t vy[20];
  int64_t sx;
  int64_t sy;
  int b;

  section("smoothing weights and frame edge");
  for (b = 0; b < 20; b++) {
    vx[b] = 1;
    vy[b] = -2;
  }
  ngb_smooth(vx, vy, 4, 5, 0, 0, &sx, &sy);
  CHECK_EQUAL("corner sx", sx, 36);
  CHECK_EQUAL("corner sy", sy, -72);
  ngb_smooth(vx, vy, 4, 5, 1, 1, &sx, &sy);
  CHECK_EQUAL("block (1, 1) sx", sx, 64);
  ngb_smooth(vx, vy, 4, 5, 2, 1, &sx, &sy);
  CHECK_EQUAL("block (2, 1) sx", sx, 9 * 8);
  memset(vx, 0, sizeof(vx));
  vx[2 * 4 + 2] = 1;
  ngb_smooth(vx, vy, 4, 5, 2, 2, &sx, &sy);
  CHECK_EQUAL("centre weight 9", sx, 9);
  ngb_smooth(vx, vy, 4, 5, 0, 1, &sx, &sy);
  CHECK_EQUAL("weight 1 x 2 at offset (2, 1)", sx, 2);
}

static void test_segmentation(void) {
  uint8_t raw[36];
  uint8_t final_mask[36];
  int b;
  int ones;

  section("gain");
  CHECK_EQUAL("gain variance 400 target 40", ngb_gain(400, 40), 64);
  CHECK_EQUAL("gain variance 0", ngb_gain(0, 40), 255);
  CHECK_EQUAL("gain variance 0 target 0", ngb_gain(0, 0), 255);
  CHECK_EQUAL("gain variance 100 target 40", ngb_gain(100, 40), 128);
  CHECK_EQUAL("gain variance 4 target 1", ngb_gain(4, 1), 16);
  CHECK_EQUAL("gain saturates", ngb_gain(1, 255), 255);
  CHECK_EQUAL("gain variance 16256 target 40", ngb_gain(16256, 40), 10);
  CHECK_EQUAL("gain variance 1023, e 0", ngb_gain(1023, 100), 100);
  CHECK_EQUAL("gain variance 1024, e 1", ngb_gain(1024, 100), 100);
  CHECK_EQUAL("gain variance 255, e -1", ngb_gain(255, 100), 200);
  CHECK_EQUAL("gain variance 3, e -4", ngb_gain(3, 10), 185);
  CHECK_EQUAL("gain variance 16383, e 2", ngb_gain(16383, 255), 64);
  CHECK_EQUAL("gain variance 5000 target 200", ngb_gain(5000, 200), 91);
  CHECK_EQUAL("gain target 0", ngb_gain(400, 0), 0);

  section("raw mask thresholds");
  CHECK_EQUAL("raw at both thresholds", ngb_raw_foreground(100, 40, 100, 40), 1);
  CHECK_EQUAL("raw below variance", ngb_raw_foreground(99, 40, 100, 40), 0);
  CHECK_EQUAL("raw below coherence", ngb_raw_foreground(100, 39, 100, 40), 0);

  section("morphology edge rule");
  memset(raw, 1, sizeof(raw));
  ngb_morphology(raw, 6, 6, final_mask);
  for (b = 0, ones = 0; b < 36; b++) {
    ones += final_mask[b];
  }
  CHECK_EQUAL("full mask keeps its edge", ones, 36);

  memset(raw, 0, sizeof(raw));
  raw[0] = raw[1] = raw[6] = raw[7] = 1;
  ngb_morphology(raw, 6, 6, final_mask);
  for (b = 0, ones = 0; b < 36; b++) {
    ones += final_mask[b];
  }
  CHECK_EQUAL("corner 2 x 2 survives", ones, 4);
  CHECK_EQUAL("corner 2 x 2 block (1, 1)", final_mask[7], 1);

  memset(raw, 0, sizeof(raw));
  raw[2 * 6 + 2] = raw[2 * 6 + 3] = raw[3 * 6 + 2] = raw[3 * 6 + 3] = 1;
  ngb_morphology(raw, 6, 6, final_mask);
  for (b = 0, ones = 0; b < 36; b++) {
    ones += final_mask[b];
  }
  CHECK_EQUAL("interior 2 x 2 vanishes", ones, 0);

  memset(raw, 0, sizeof(raw));
  raw[0] = 1;
  ngb_morphology(raw, 6, 6, final_mask);
  for (b = 0, ones = 0; b < 36; b++) {
    ones += final_mask[b];
  }
  CHECK_EQUAL("single corner block vanishes", ones, 0);

  memset(raw, 1, sizeof(raw));
  raw[2 * 6 + 3] = 0;
  ngb_morphology(raw, 6, 6, final_mask);
  CHECK_EQUAL("close fills a hole", final_mask[2 * 6 + 3], 1);

  /* A 3 x 3 square at the top edge survives, a 2-wide bar does not */
  memset(raw, 0, sizeof(raw));
  for (b = 0; b < 3; b++) {
    raw[0 * 6 + 1 + b] = raw[1 * 6 + 1 + b] = raw[2 * 6 + 1 + b] = 1;
  }
  ngb_morphology(raw, 6, 6, final_mask);
  for (b = 0, ones = 0; b < 36; b++) {
    ones += final_mask[b];
  }
  CHECK_EQUAL("edge 3 x 3 square closes the gap to the edge", ones, 12);
  CHECK_EQUAL("gap column filled", final_mask[1 * 6 + 0], 1);
}

static void test_signature(void) {
  static uint8_t frame[64 * 64];
  uint32_t signature[32];
  int y;
  int x;
  int i;
  int good;

  /* Horizontal ridges every 8 rows, bin 0: sig[i] = 16 p(40 - i) for block (1, 1) */
  section("stripe signature, bin 0");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)(y % 8 == 0 ? 200 : 50);
    }
  }
  ngb_frequency_signature(frame, 64, 64, 1, 1, 0, signature);
  for (i = 0, good = 1; i < 32; i++) {
    uint32_t expected = (40 - i) % 8 == 0 ? 3200u : 800u;
    if (signature[i] != expected) {
      good = 0;
      printf("  sig[%d] = %u, expected %u\n", i, signature[i], expected);
    }
  }
  CHECK_EQUAL("stripe signature samples", good, 1);
  CHECK_EQUAL("stripe period 8 is bin 2", ngb_frequency_bin(signature), 2);

  /* Vertical ridges every 10 columns, bin 8: sig[i] = 16 p(cx + i - 16) */
  section("stripe signature, bin 8");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)(x % 10 == 3 ? 250 : 10);
    }
  }
  ngb_frequency_signature(frame, 64, 64, 2, 1, 8, signature);
  for (i = 0, good = 1; i < 32; i++) {
    uint32_t expected = (24 + i - 16) % 10 == 3 ? 4000u : 160u;
    if (signature[i] != expected) {
      good = 0;
      printf("  sig[%d] = %u, expected %u\n", i, signature[i], expected);
    }
  }
  CHECK_EQUAL("vertical stripe signature samples", good, 1);
  CHECK_EQUAL("vertical stripe period 10 is bin 4", ngb_frequency_bin(signature), 4);

  /* Clamp at the frame corner: block (0, 0) bin 0 rows below 0 repeat row 0 */
  section("signature clamps at the corner");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)y;
    }
  }
  ngb_frequency_signature(frame, 64, 64, 0, 0, 0, signature);
  CHECK_EQUAL("corner sig[0] is row 24", signature[0], 16 * 24);
  CHECK_EQUAL("corner sig[24] is row 0", signature[24], 0);
  CHECK_EQUAL("corner sig[31] clamps to row 0", signature[31], 0);
}

static void set_peaks(uint32_t signature[32], const int *positions, int count) {
  int n;

  memset(signature, 0, 32 * sizeof(uint32_t));
  for (n = 0; n < count; n++) {
    signature[positions[n]] = 100;
  }
}

static void test_frequency_bins(void) {
  static const int period5[] = {2, 7, 12, 17, 22, 27};
  static const int period6_25[] = {2, 8, 15, 21, 27};
  static const int period6[] = {2, 8, 14, 20, 26};
  static const int period15[] = {2, 17};
  static const int period16[] = {2, 18};
  static const int period4_75[] = {2, 7, 11, 16, 21};
  static const int period8_75[] = {3, 12, 20, 29};
  static const int single[] = {10};
  static const int outside[] = {1, 30};
  uint32_t signature[32];

  section("frequency bin edges");
  set_peaks(signature, period5, 6);
  CHECK_EQUAL("period 5 is bin 0", ngb_frequency_bin(signature), 0);
  set_peaks(signature, period6, 5);
  CHECK_EQUAL("period 6 is bin 0", ngb_frequency_bin(signature), 0);
  set_peaks(signature, period6_25, 5);
  CHECK_EQUAL("period 6.25 is bin 1", ngb_frequency_bin(signature), 1);
  set_peaks(signature, period8_75, 4);
  CHECK_EQUAL("period 8.67 is bin 2", ngb_frequency_bin(signature), 2);
  set_peaks(signature, period15, 2);
  CHECK_EQUAL("period 15 is bin 7", ngb_frequency_bin(signature), 7);
  set_peaks(signature, period16, 2);
  CHECK_EQUAL("period 16 fails", ngb_frequency_bin(signature), -1);
  set_peaks(signature, period4_75, 5);
  CHECK_EQUAL("period 4.75 fails", ngb_frequency_bin(signature), -1);
  set_peaks(signature, single, 1);
  CHECK_EQUAL("one peak fails", ngb_frequency_bin(signature), -1);
  set_peaks(signature, outside, 2);
  CHECK_EQUAL("peaks at 1 and 30 are not counted", ngb_frequency_bin(signature), -1);
  memset(signature, 0, sizeof(signature));
  CHECK_EQUAL("flat signature fails", ngb_frequency_bin(signature), -1);

  /* A plateau counts once, at its first position */
  memset(signature, 0, sizeof(signature));
  signature[5] = signature[6] = 100;
  signature[16] = signature[17] = 100;
  CHECK_EQUAL("plateaus at 5 and 16, period 11, bin 4", ngb_frequency_bin(signature), 4);
}

static void test_fill_in(void) {
  uint8_t foreground[9];
  int8_t measured[9];
  uint8_t frequency[9];
  uint8_t row_foreground[7];
  int8_t row_measured[7];
  uint8_t row_frequency[7];
  int b;

  section("fill-in rounding");
  memset(foreground, 1, sizeof(foreground));
  memset(measured, -1, sizeof(measured));
  measured[0] = 1;
  measured[1] = 2;
  foreground[2] = foreground[3] = foreground[5] = foreground[6] = foreground[7] = foreground[8] = 0;
  ngb_fill_in(foreground, measured, 3, 3, 6, frequency);
  CHECK_EQUAL("bins 1 and 2 round up to 2", frequency[4], 2);
  CHECK_EQUAL("valid block keeps its bin", frequency[0], 1);
  CHECK_EQUAL("background block is 0", frequency[2], 0);

  memset(foreground, 1, sizeof(foreground));
  memset(measured, -1, sizeof(measured));
  measured[0] = 0;
  measured[1] = 1;
  measured[2] = 1;
  foreground[3] = foreground[5] = foreground[6] = foreground[7] = foreground[8] = 0;
  ngb_fill_in(foreground, measured, 3, 3, 6, frequency);
  CHECK_EQUAL("bins 0, 1, 1 give 1", frequency[4], 1);

  memset(foreground, 1, sizeof(foreground));
  memset(measured, 3, sizeof(measured));
  measured[0] = 2;
  measured[4] = -1;
  ngb_fill_in(foreground, measured, 3, 3, 6, frequency);
  CHECK_EQUAL("bins 2 and seven 3s give 3", frequency[4], 3);

  /* A valid background block does not count */
  memset(foreground, 1, sizeof(foreground));
  memset(measured, -1, sizeof(measured));
  measured[0] = 7;
  foreground[0] = 0;
  ngb_fill_in(foreground, measured, 3, 3, 5, frequency);
  CHECK_EQUAL("no valid neighbour gives the default", frequency[4], 5);
  CHECK_EQUAL("background with a measured bin is 0", frequency[0], 0);

  section("fill-in iterations");
  memset(row_foreground, 1, sizeof(row_foreground));
  memset(row_measured, -1, sizeof(row_measured));
  row_measured[0] = 6;
  ngb_fill_in(row_foreground, row_measured, 7, 1, 1, row_frequency);
  for (b = 1; b <= 4; b++) {
    CHECK_EQUAL("filled within 4 steps", row_frequency[b], 6);
  }
  CHECK_EQUAL("step 5 takes the default", row_frequency[5], 1);
  CHECK_EQUAL("step 6 takes the default", row_frequency[6], 1);
}

static void test_kernels(void) {
  static uint8_t bytes[NGB_KERNEL_BYTES];
  int16_t canonical[NGB_COEFFICIENTS];
  int16_t window[8][NGB_KERNEL_WINDOW];
  int16_t block[NGB_KERNEL_WINDOW];
  int16_t file[NGB_COEFFICIENTS];
  int q;
  int i;
  int t;
  int k;
  int good;

  /* Distinct coefficients, point symmetric by construction */
  section("kernel packing");
  memset(bytes, 0xA5, sizeof(bytes));
  for (q = 0; q < NGB_KERNEL_COUNT; q++) {
    for (i = 0; i < NGB_COEFFICIENTS; i++) {
      pack_coefficient(bytes, q, i, ((q * 7 + i * 9) % 1024) - 512);
    }
  }
  for (q = 0, good = 1; q < NGB_KERNEL_COUNT; q++) {
    ngb_canonical_coefficients(bytes, q, canonical);
    for (i = 0; i < NGB_COEFFICIENTS; i++) {
      if (canonical[i] != ((q * 7 + i * 9) % 1024) - 512) {
        good = 0;
      }
    }
  }
  CHECK_EQUAL("coefficients unpack with sign", good, 1);
  ngb_canonical_coefficients(bytes, 0, canonical);
  CHECK_EQUAL("coefficient 0 of kernel 0", canonical[0], -512);
  CHECK_EQUAL("coefficient 112 of kernel 0, word 9 lane 4", canonical[112], 1008 % 1024 - 512);

  section("dihedral transforms");
  ngb_canonical_coefficients(bytes, 13, canonical);
  for (t = 0; t < 8; t++) {
    ngb_transformed_kernel(bytes, 13, t, window[t]);
  }
  for (i = 0, good = 1; i < NGB_COEFFICIENTS; i++) {
    if (window[0][i] != canonical[i] || window[0][224 - i] != canonical[i]) {
      good = 0;
    }
  }
  CHECK_EQUAL("transform 0 is the canonical kernel, point symmetric", good, 1);
  for (t = 0; t < 4; t++) {
    char what[64];
    snprintf(what, sizeof(what), "transform %d equals transform %d", t + 4, t);
    CHECK_EQUAL(what, memcmp(window[t], window[t + 4], sizeof(window[t])), 0);
  }
  for (i = 0, good = 1; i < NGB_KERNEL_WINDOW; i++) {
    int r = i / 15;
    int c = i % 15;
    if (window[1][i] != window[0][c * 15 + r]) {
      good = 0;
    }
    if (window[3][i] != window[0][(14 - r) * 15 + c]) {
      good = 0;
    }
    if (window[2][i] != window[0][c * 15 + (14 - r)]) {
      good = 0;
    }
  }
  CHECK_EQUAL("transforms 1, 2, 3 are transpose, rotation, flip", good, 1);
  CHECK_EQUAL("transform 1 tap (-7, -6) is canonical (-6, -7)", window[1][1], canonical[15]);
  CHECK_EQUAL("transform 2 tap (-7, -7) is canonical (-7, 7)", window[2][0], canonical[14]);
  CHECK_EQUAL("transform 3 tap (-7, 0) is canonical (7, 0)", window[3][7], canonical[224 - 217]);

  section("bin table and coefficient file");
  for (k = 0, good = 1; k < 16; k++) {
    static const int expected_o[16] = {0, 1, 2, 3, 4, 3, 2, 1, 0, 1, 2, 3, 4, 3, 2, 1};
    static const int expected_t[16] = {0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3};
    int o;
    int f;
    ngb_kernel_select(k, &o, &t);
    if (o != expected_o[k] || t != expected_t[k]) {
      good = 0;
    }
    for (f = 0; f < 8; f++) {
      ngb_block_kernel(bytes, k, f, block);
      ngb_transformed_kernel(bytes, 8 * o + f, t, window[0]);
      if (memcmp(block, window[0], sizeof(block)) != 0) {
        good = 0;
      }
      ngb_coefficient_file(bytes, 8 * o + f, t, file);
      if (memcmp(file, block, sizeof(file)) != 0) {
        good = 0;
      }
      for (i = 0; i < NGB_COEFFICIENTS; i++) {
        if (block[224 - i] != file[i]) {
          good = 0;
        }
      }
    }
  }
  CHECK_EQUAL("block kernel follows the bin table, file is its first 113 taps", good, 1);
}

static void test_pass3_arithmetic(void) {
  section("normalize");
  CHECK_EQUAL("normalize saturates high", ngb_normalize(200, 100, 64), 127);
  CHECK_EQUAL("normalize 1 step", ngb_normalize(101, 100, 32), 1);
  CHECK_EQUAL("normalize half rounds up", ngb_normalize(99, 100, 16), 0);
  CHECK_EQUAL("normalize floors below half", ngb_normalize(99, 100, 17), -1);
  CHECK_EQUAL("normalize saturates low", ngb_normalize(0, 255, 255), -128);
  CHECK_EQUAL("normalize gain 2.0", ngb_normalize(110, 100, 64), 20);

  section("output pixel");
  CHECK_EQUAL("shift 0 saturates", ngb_output_pixel(1000, 0, 0), 255);
  CHECK_EQUAL("shift 0 adds offset", ngb_output_pixel(-5, 0, 10), 5);
  CHECK_EQUAL("shift 0 below zero", ngb_output_pixel(-11, 0, 10), 0);
  CHECK_EQUAL("shift 1 rounds -3 to -1", ngb_output_pixel(-3, 1, 128), 127);
  CHECK_EQUAL("shift 1 rounds -2 to -1", ngb_output_pixel(-2, 1, 128), 127);
  CHECK_EQUAL("shift 1 rounds 3 to 2", ngb_output_pixel(3, 1, 128), 130);
  CHECK_EQUAL("shift 13", ngb_output_pixel(900000, 13, 100), 210);
  CHECK_EQUAL("shift 31", ngb_output_pixel(33554431, 31, 7), 7);
  CHECK_EQUAL("shift 31 negative", ngb_output_pixel(-33554432, 31, 7), 7);
  CHECK_EQUAL("shift 31 floors", ngb_output_pixel(-1073741825LL, 31, 7), 6);

  section("record packing");
  CHECK_EQUAL("record fields", ngb_record(15, 7, 1, 0xAB, 0xCD, 0xEF), 0xEFCDABFFu);
  CHECK_EQUAL("record background", ngb_record(3, 0, 0, 1, 2, 3), 0x03020103u);
}

static void test_job(void) {
  static uint8_t frame[64 * 64];
  static uint8_t image[64 * 64];
  static uint8_t bytes[NGB_KERNEL_BYTES];
  static ngb_trace_t trace;
  uint32_t records[16];
  ngb_config_t config;
  int b;
  int y;
  int x;
  int good;

  memset(bytes, 0, sizeof(bytes));
  memset(&config, 0, sizeof(config));

  section("job size checks");
  config.height = 64;
  config.width = 48;
  CHECK_EQUAL("width 48 refused", ngb_run_job(&config, frame, bytes, records, image, NULL),
              NGB_ERROR_SIZE);
  config.width = 272;
  CHECK_EQUAL("width 272 refused", ngb_run_job(&config, frame, bytes, records, image, NULL),
              NGB_ERROR_SIZE);
  config.width = 72;
  CHECK_EQUAL("width 72 refused", ngb_run_job(&config, frame, bytes, records, image, NULL),
              NGB_ERROR_SIZE);
  config.width = 64;
  config.height = 416;
  CHECK_EQUAL("height 416 refused", ngb_run_job(&config, frame, bytes, records, image, NULL),
              NGB_ERROR_SIZE);

  /* Flat frame, everything background by the variance threshold */
  section("job on a flat frame");
  memset(frame, 128, sizeof(frame));
  config.height = 64;
  config.variance_threshold = 1;
  config.fill_value = 33;
  config.target_deviation = 40;
  CHECK_EQUAL("flat job runs", ngb_run_job(&config, frame, bytes, records, image, NULL), NGB_OK);
  for (b = 0, good = 1; b < 16; b++) {
    if (records[b] != 0xFF800000u) {
      good = 0;
    }
  }
  CHECK_EQUAL("flat background records", records[5], 0xFF800000u);
  CHECK_EQUAL("flat background records all equal", good, 1);
  for (y = 0, good = 1; y < 64 * 64; y++) {
    if (image[y] != 33) {
      good = 0;
    }
  }
  CHECK_EQUAL("flat background image is the fill value", good, 1);

  /* Flat frame, all foreground: no peaks anywhere, default bin */
  config.variance_threshold = 0;
  config.default_frequency = 5;
  config.output_offset = 77;
  ngb_run_job(&config, frame, bytes, records, image, &trace);
  CHECK_EQUAL("flat foreground record", records[9], 0xFF8000D0u);
  CHECK_EQUAL("flat foreground measured bin fails", trace.measured_frequency[9], -1);
  CHECK_EQUAL("flat foreground pixel is the offset", image[1000], 77);

  /* Horizontal stripes of period 8 with a one-tap pair kernel at (0, -1) and (0, 1) */
  section("job on horizontal stripes");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)((y % 8 == 0 ? 200 : 50) + (x % 3));
    }
  }
  for (b = 0; b < NGB_KERNEL_COUNT; b++) {
    pack_coefficient(bytes, b, 111, 1);
  }
  memset(&config, 0, sizeof(config));
  config.width = 64;
  config.height = 64;
  config.target_deviation = 40;
  config.output_offset = 128;
  ngb_run_job(&config, frame, bytes, records, image, &trace);
  for (b = 0, good = 1; b < 16; b++) {
    if ((records[b] & 0xFF) != 0xA0) {
      good = 0;
      printf("  record %d = %08x\n", b, records[b]);
    }
  }
  CHECK_EQUAL("stripes give bin 0, frequency 2, foreground", good, 1);
  for (y = 0, good = 1; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      int left = x > 0 ? x - 1 : 0;
      int right = x < 63 ? x + 1 : 63;
      uint32_t left_record = records[(y / 16) * 4 + left / 16];
      uint32_t right_record = records[(y / 16) * 4 + right / 16];
      int expected = 128 +
                     ngb_normalize(frame[y * 64 + left], (left_record >> 16) & 255,
                                   left_record >> 24) +
                     ngb_normalize(frame[y * 64 + right], (right_record >> 16) & 255,
                                   right_record >> 24);
      expected = expected < 0 ? 0 : expected > 255 ? 255 : expected;
      if (image[y * 64 + x] != expected) {
        good = 0;
      }
    }
  }
  CHECK_EQUAL("pair kernel sums the left and right neighbours", good, 1);

  /* Vertical stripes use transform 1, so the pair becomes (-1, 0) and (1, 0) */
  section("job on vertical stripes");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)((x % 8 == 0 ? 200 : 50) + (y % 3));
    }
  }
  ngb_run_job(&config, frame, bytes, records, image, &trace);
  for (b = 0, good = 1; b < 16; b++) {
    if ((records[b] & 0xFF) != 0xA8) {
      good = 0;
      printf("  record %d = %08x\n", b, records[b]);
    }
  }
  CHECK_EQUAL("vertical stripes give bin 8, frequency 2, foreground", good, 1);
  for (y = 0, good = 1; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      int up = y > 0 ? y - 1 : 0;
      int down = y < 63 ? y + 1 : 63;
      uint32_t up_record = records[(up / 16) * 4 + x / 16];
      uint32_t down_record = records[(down / 16) * 4 + x / 16];
      int expected =
          128 + ngb_normalize(frame[up * 64 + x], (up_record >> 16) & 255, up_record >> 24) +
          ngb_normalize(frame[down * 64 + x], (down_record >> 16) & 255, down_record >> 24);
      expected = expected < 0 ? 0 : expected > 255 ? 255 : expected;
      if (image[y * 64 + x] != expected) {
        good = 0;
      }
    }
  }
  CHECK_EQUAL("pair kernel sums the upper and lower neighbours", good, 1);
  CHECK_EQUAL("trace orientation", trace.orientation[5], 8);
  CHECK_EQUAL("trace records", trace.records[5], records[5]);
}

/* Fixed-seed generator for the random jobs */
static uint32_t random_state = 12345;

static uint32_t next_random(void) {
  random_state = random_state * 1103515245u + 12345u;
  return random_state >> 8;
}

static void test_extremes(void) {
  static uint8_t frame[64 * 64];
  ngb_sums_t sums;
  int y;
  int x;

  /* Columns 0, 0, 255, 255 give |gx| = 1020 at every inner pixel */
  section("largest sums");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)(x % 4 >= 2 ? 255 : 0);
    }
  }
  ngb_block_sums(frame, 64, 64, 1, 1, &sums);
  CHECK_EQUAL("largest GXX", sums.gxx, 256 * 1020 * 1020);
  CHECK_EQUAL("largest GXX fits 28 bits", sums.gxx < (1u << 28), 1);
  CHECK_EQUAL("largest S1", sums.pixel_sum, 128 * 255);
  CHECK_EQUAL("largest S2", sums.square_sum, 128 * 255 * 255);
  CHECK_EQUAL("largest variance", ngb_variance(sums.pixel_sum, sums.square_sum), 16256);
  CHECK_EQUAL("gain of the largest variance", ngb_gain(16256, 255), 64);
}

static void test_blend_arithmetic(void) {
  static const uint8_t mask[9] = {1, 0, 1, 1, 1, 0, 1, 1, 1};
  int32_t weights[NGB_BLEND_TERMS];
  int64_t acc[NGB_BLEND_TERMS] = {1000, -200, 3000, 7};
  int blocks[NGB_BLEND_TERMS];
  int y;
  int x;
  int good;
  int symmetric;

  section("blend weights");
  for (y = 0, good = 1, symmetric = 1; y < 16; y++) {
    for (x = 0; x < 16; x++) {
      int32_t mirror[NGB_BLEND_TERMS];
      int dy = 2 * y - 15 < 0 ? 15 - 2 * y : 2 * y - 15;
      int dx = 2 * x - 15 < 0 ? 15 - 2 * x : 2 * x - 15;
      ngb_blend_weights(16 * 3 + y, 16 * 5 + x, weights);
      if (weights[0] + weights[1] + weights[2] + weights[3] != 1024 ||
          weights[NGB_BLEND_OWN] != (32 - dy) * (32 - dx) ||
          weights[NGB_BLEND_HORIZONTAL] != (32 - dy) * dx ||
          weights[NGB_BLEND_VERTICAL] != dy * (32 - dx) || weights[NGB_BLEND_DIAGONAL] != dy * dx ||
          weights[NGB_BLEND_DIAGONAL] < 1 || weights[NGB_BLEND_OWN] < 289) {
        good = 0;
      }
      ngb_blend_weights(15 - y, 15 - x, mirror);
      if (memcmp(mirror, weights, sizeof(mirror)) != 0) {
        symmetric = 0;
      }
    }
  }
  CHECK_EQUAL("weights of all 256 (u, v) follow the table and sum to 1024", good, 1);
  CHECK_EQUAL("weights are mirror symmetric about the block centre", symmetric, 1);
  ngb_blend_weights(0, 0, weights);
  CHECK_EQUAL("corner own weight", weights[NGB_BLEND_OWN], 289);
  CHECK_EQUAL("corner horizontal weight", weights[NGB_BLEND_HORIZONTAL], 255);
  CHECK_EQUAL("corner vertical weight", weights[NGB_BLEND_VERTICAL], 255);
  CHECK_EQUAL("corner diagonal weight", weights[NGB_BLEND_DIAGONAL], 225);
  ngb_blend_weights(7, 8, weights);
  CHECK_EQUAL("centre own weight", weights[NGB_BLEND_OWN], 961);
  CHECK_EQUAL("centre diagonal weight", weights[NGB_BLEND_DIAGONAL], 1);
  ngb_blend_weights(20, 28, weights);
  CHECK_EQUAL("(20, 28) own weight", weights[NGB_BLEND_OWN], 575);
  CHECK_EQUAL("(20, 28) horizontal weight", weights[NGB_BLEND_HORIZONTAL], 225);
  CHECK_EQUAL("(20, 28) vertical weight", weights[NGB_BLEND_VERTICAL], 161);
  CHECK_EQUAL("(20, 28) diagonal weight", weights[NGB_BLEND_DIAGONAL], 63);

  /* Mask of 3 x 3 blocks, row by row: 1 0 1 / 1 1 0 / 1 1 1 */
  section("blend neighbours");
  ngb_blend_blocks(mask, 3, 3, 16 + 2, 16 + 3, blocks);
  CHECK_EQUAL("upper left: own", blocks[NGB_BLEND_OWN], 4);
  CHECK_EQUAL("upper left: horizontal is block 3", blocks[NGB_BLEND_HORIZONTAL], 3);
  CHECK_EQUAL("upper left: background vertical takes own", blocks[NGB_BLEND_VERTICAL], 4);
  CHECK_EQUAL("upper left: diagonal is block 0", blocks[NGB_BLEND_DIAGONAL], 0);
  ngb_blend_blocks(mask, 3, 3, 16 + 8, 16 + 15, blocks);
  CHECK_EQUAL("lower right: background horizontal takes own", blocks[NGB_BLEND_HORIZONTAL], 4);
  CHECK_EQUAL("lower right: vertical is block 7", blocks[NGB_BLEND_VERTICAL], 7);
  CHECK_EQUAL("lower right: diagonal is block 8", blocks[NGB_BLEND_DIAGONAL], 8);
  ngb_blend_blocks(mask, 3, 3, 16 + 7, 16 + 8, blocks);
  CHECK_EQUAL("upper right: diagonal is block 2", blocks[NGB_BLEND_DIAGONAL], 2);
  ngb_blend_blocks(mask, 3, 3, 3, 4, blocks);
  CHECK_EQUAL("frame corner: horizontal outside takes own", blocks[NGB_BLEND_HORIZONTAL], 0);
  CHECK_EQUAL("frame corner: vertical outside takes own", blocks[NGB_BLEND_VERTICAL], 0);
  CHECK_EQUAL("frame corner: diagonal outside takes own", blocks[NGB_BLEND_DIAGONAL], 0);
  ngb_blend_blocks(mask, 3, 3, 47, 47, blocks);
  CHECK_EQUAL("far corner: all outside take own",
              blocks[1] == 8 && blocks[2] == 8 && blocks[3] == 8, 1);
  ngb_blend_blocks(mask, 3, 3, 36, 3, blocks);
  CHECK_EQUAL("left edge: horizontal outside takes own", blocks[NGB_BLEND_HORIZONTAL], 6);
  CHECK_EQUAL("left edge: vertical is block 3", blocks[NGB_BLEND_VERTICAL], 3);
  CHECK_EQUAL("left edge: diagonal outside takes own", blocks[NGB_BLEND_DIAGONAL], 6);

  section("blend sum and output");
  ngb_blend_weights(0, 0, weights);
  CHECK_EQUAL("four-term sum", ngb_blend_sum(acc, weights),
              289 * 1000 - 255 * 200 + 255 * 3000 + 225 * 7);
  CHECK_EQUAL("shift 0 rounds 511 down", ngb_blend_output_pixel(511, 0, 100), 100);
  CHECK_EQUAL("shift 0 rounds 512 up", ngb_blend_output_pixel(512, 0, 100), 101);
  CHECK_EQUAL("shift 0 rounds -512 up", ngb_blend_output_pixel(-512, 0, 100), 100);
  CHECK_EQUAL("shift 0 rounds -513 down", ngb_blend_output_pixel(-513, 0, 100), 99);
  CHECK_EQUAL("shift 13 is a shift of 23", ngb_blend_output_pixel(3LL << 22, 13, 128), 130);
  CHECK_EQUAL("shift 13 saturates high", ngb_blend_output_pixel(1LL << 35, 13, 128), 255);
  CHECK_EQUAL("shift 13 saturates low", ngb_blend_output_pixel(-(1LL << 35), 13, 128), 0);
  CHECK_EQUAL("shift 31 largest sum", ngb_blend_output_pixel((1LL << 35) - 1024, 31, 7), 7);
  CHECK_EQUAL("shift 31 smallest sum", ngb_blend_output_pixel(-(1LL << 35), 31, 7), 7);
  for (x = -40000, good = 1; x <= 40000; x += 7) {
    uint32_t shift;
    for (shift = 0; shift < 32; shift += 3) {
      if (ngb_blend_output_pixel(1024LL * x, shift, 90) != ngb_output_pixel(x, shift, 90)) {
        good = 0;
      }
    }
  }
  CHECK_EQUAL("1024 acc gives the plain output at every shift", good, 1);
}

/* Horizontal stripes of period 8 in block column 0 and 12 in column 1, flat columns 2 and 3 */
static void blend_frame(uint8_t *frame) {
  static const int8_t period8[8] = {60, 42, 0, -42, -60, -42, 0, 42};
  static const int8_t period12[12] = {60, 52, 30, 0, -30, -52, -60, -52, -30, 0, 30, 52};
  int y;
  int x;

  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      int value = 128;
      if (x < 16) {
        value += period8[y % 8];
      } else if (x < 32) {
        value += period12[y % 12];
      }
      frame[y * 64 + x] = (uint8_t)value;
    }
  }
}

/* The one coefficient of kernel q in the hand-computed jobs */
static int hand_coefficient(int q) { return q == 2 ? 100 : q == 5 ? -60 : q == 6 ? 40 : 1; }

/* Job registers of the hand-computed jobs on the blend frame */
static void hand_config(ngb_config_t *config) {
  memset(config, 0, sizeof(*config));
  config->width = 64;
  config->height = 64;
  config->variance_threshold = 100;
  config->target_deviation = 40;
  config->output_shift = 3;
  config->output_offset = 128;
  config->fill_value = 9;
}

static void test_blend_job(void) {
  static uint8_t frame[64 * 64];
  static uint8_t plain[64 * 64];
  static uint8_t blended[64 * 64];
  static uint8_t bytes[NGB_KERNEL_BYTES];
  static ngb_trace_t trace;
  uint32_t records[16];
  ngb_config_t config;
  uint32_t random = 777;
  int q;
  int i;
  int good;
  int shift;

  /* Centre tap only, so acc = c(q) n(y, x) whatever the transform */
  section("blend job, hand-computed pixels");
  blend_frame(frame);
  memset(bytes, 0, sizeof(bytes));
  for (q = 0; q < NGB_KERNEL_COUNT; q++) {
    pack_coefficient(bytes, q, 112, hand_coefficient(q));
  }
  hand_config(&config);
  config.blend = 1;
  CHECK_EQUAL("blend job runs", ngb_run_job(&config, frame, bytes, records, blended, &trace),
              NGB_OK);

  /* Check the field the pixels below rely on */
  CHECK_EQUAL("block (0, 0) bin 0, frequency 2, foreground", records[0] & 0xFF, 0xA0);
  CHECK_EQUAL("block (0, 1) bin 0, frequency 6, foreground", records[1] & 0xFF, 0xE0);
  CHECK_EQUAL("block (0, 2) background", records[2] & 0x80, 0);
  CHECK_EQUAL("block (1, 0) bin 0, frequency 2, foreground", records[4] & 0xFF, 0xA0);
  CHECK_EQUAL("block (1, 1) bin 0, frequency 5, foreground", records[5] & 0xFF, 0xD0);
  CHECK_EQUAL("block (1, 1) mean", (records[5] >> 16) & 0xFF, 116);
  CHECK_EQUAL("block (1, 1) gain", records[5] >> 24, 30);
  CHECK_EQUAL("block (1, 2) background", records[6] & 0x80, 0);
  CHECK_EQUAL("pixel (20, 20) is 98", frame[20 * 64 + 20], 98);
  CHECK_EQUAL("n(20, 20) = (-18 * 30 + 16) >> 5", ngb_normalize(98, 116, 30), -17);

  /* (20, 20): u = v = 4, dy = dx = 7. Own 625 with kernel 5, vertical 175 with kernel 6,
   * horizontal 175 and diagonal 49 with kernel 2. S = -17 (625 (-60) + 175 40 + 224 100). */
  CHECK_EQUAL("(20, 20): S = 137700, (S + 4096) >> 13 = 17, plus 128", blended[20 * 64 + 20],
              145);

  /* (20, 28): u = 4, v = 12, dy = 7, dx = 9. Horizontal (1, 2) and diagonal (0, 2) are
   * background and take kernel 5: S = -17 ((575 + 225 + 63) (-60) + 161 40) = 770780. */
  CHECK_EQUAL("(20, 28): S = 770780, (S + 4096) >> 13 = 94, plus 128", blended[20 * 64 + 28],
              222);

  /* (3, 28): vertical and diagonal are outside the frame, horizontal (0, 2) is background, so
   * S = 1024 acc with kernel 6 and n = ((128 - 137) 31 + 16) >> 5 = -9 */
  CHECK_EQUAL("block (0, 1) mean", (records[1] >> 16) & 0xFF, 137);
  CHECK_EQUAL("block (0, 1) gain", records[1] >> 24, 31);
  CHECK_EQUAL("(3, 28): S = 1024 (40 (-9)), (S + 4096) >> 13 = -45, plus 128",
              blended[3 * 64 + 28], 83);
  CHECK_EQUAL("pixel (2, 33) of a background block is the fill value", blended[2 * 64 + 33], 9);

  /* Equal kernels everywhere: every kernel the same and invariant under the transforms */
  section("blend job with equal kernels");
  memset(bytes, 0, sizeof(bytes));
  for (q = 0; q < NGB_KERNEL_COUNT; q++) {
    for (i = 0; i < NGB_COEFFICIENTS; i++) {
      int dr = i / 15 - 7;
      int dc = i % 15 - 7;
      int a = dr < 0 ? -dr : dr;
      int b = dc < 0 ? -dc : dc;
      int low = a < b ? a : b;
      int high = a < b ? b : a;
      pack_coefficient(bytes, q, i, (int)((low * 37 + high * 101 + low * high * 13) % 1023) - 511);
    }
  }
  for (shift = 0, good = 1; shift < 32; shift += 1) {
    config.output_shift = (uint32_t)shift;
    config.blend = 0;
    ngb_run_job(&config, frame, bytes, records, plain, NULL);
    config.blend = 1;
    ngb_run_job(&config, frame, bytes, records, blended, NULL);
    if (memcmp(plain, blended, sizeof(plain)) != 0) {
      good = 0;
      printf("  shift %d: blend differs from plain\n", shift);
    }
  }
  CHECK_EQUAL("blend equals plain at every shift when the kernels are equal", good, 1);
  config.output_shift = 13;

  /* Distinct random kernels: pixels whose other blocks are outside, background or share the
   * own kernel still equal plain mode, and the others mostly differ */
  section("blend job with distinct kernels");
  for (i = 0; i < NGB_KERNEL_BYTES; i++) {
    random = random * 1103515245u + 12345u;
    bytes[i] = (uint8_t)(random >> 8);
  }
  config.output_shift = 10;
  config.blend = 0;
  ngb_run_job(&config, frame, bytes, records, plain, &trace);
  config.blend = 1;
  ngb_run_job(&config, frame, bytes, records, blended, &trace);
  {
    int same_expected = 0;
    int same_seen = 0;
    int differ = 0;
    int y;
    int x;
    for (y = 0; y < 64; y++) {
      for (x = 0; x < 64; x++) {
        int blocks[NGB_BLEND_TERMS];
        int own = (y / 16) * 4 + x / 16;
        int j;
        int one_kernel = 1;
        ngb_blend_blocks(trace.final_mask, 4, 4, y, x, blocks);
        for (j = 1; j < NGB_BLEND_TERMS; j++) {
          if ((records[blocks[j]] & 0x7F) != (records[own] & 0x7F)) {
            one_kernel = 0;
          }
        }
        if (!trace.final_mask[own]) {
          if (blended[y * 64 + x] != 9) {
            good = 0;
          }
        } else if (one_kernel) {
          same_expected++;
          same_seen += plain[y * 64 + x] == blended[y * 64 + x];
        } else {
          differ += plain[y * 64 + x] != blended[y * 64 + x];
        }
      }
    }
    printf("  %d pixels with one kernel, %d pixels with more differ from plain\n",
           same_expected, differ);
    CHECK_EQUAL("pixels with one kernel equal plain mode", same_seen, same_expected);
    CHECK_EQUAL("pixels with one kernel include the frame edge and the background side",
                same_expected >= 2 * 16 * 8, 1);
    CHECK_EQUAL("background pixels are the fill value", good, 1);
    CHECK_EQUAL("some pixels with two or more kernels differ from plain", differ > 100, 1);
  }
}

static void test_quad_kernels(void) {
  static uint8_t bytes[NGB_KERNEL_BYTES];
  int16_t canonical[NGB_COEFFICIENTS];
  int16_t window[4][NGB_KERNEL_WINDOW];
  int16_t block[NGB_KERNEL_WINDOW];
  int16_t file[NGB_COEFFICIENTS];
  int q;
  int i;
  int t;
  int k;
  int good;

  section("odd bin signs");
  for (k = 0, good = 1; k < 16; k++) {
    int expected = (k >= 5 && k <= 12) ? -1 : 1;
    if (ngb_odd_sign(k) != expected) {
      good = 0;
      printf("  bin %d sign %d\n", k, ngb_odd_sign(k));
    }
  }
  CHECK_EQUAL("sign -1 for bins 5 to 12, +1 for the rest", good, 1);

  /* Distinct coefficients with coefficient 112 set, which the odd kernel ignores */
  section("odd kernel centre and mirror");
  memset(bytes, 0x5A, sizeof(bytes));
  for (q = 0; q < NGB_KERNEL_COUNT; q++) {
    for (i = 0; i < NGB_COEFFICIENTS; i++) {
      pack_coefficient(bytes, q, i, ((q * 11 + i * 7) % 1023) - 511);
    }
  }
  ngb_odd_canonical_coefficients(bytes, 17, canonical);
  CHECK_EQUAL("stored coefficient 112 is not zero", ((17 * 11 + 112 * 7) % 1023) - 511 != 0, 1);
  CHECK_EQUAL("odd coefficient 112 reads as 0", canonical[112], 0);
  CHECK_EQUAL("odd coefficient 111 unpacks", canonical[111], ((17 * 11 + 111 * 7) % 1023) - 511);
  pack_coefficient(bytes, 17, 5, -512);
  pack_coefficient(bytes, 17, 6, 511);
  ngb_odd_canonical_coefficients(bytes, 17, canonical);
  CHECK_EQUAL("odd coefficient -512 reads as -511", canonical[5], -511);
  CHECK_EQUAL("odd coefficient 511 reads as 511", canonical[6], 511);
  for (t = 0; t < 4; t++) {
    ngb_odd_transformed_kernel(bytes, 17, t, window[t]);
  }
  for (i = 0, good = 1; i < NGB_KERNEL_WINDOW; i++) {
    int r = i / 15;
    int c = i % 15;
    if (window[0][i] != -window[0][224 - i]) {
      good = 0;
    }
    if (i < 112 && window[0][i] != canonical[i]) {
      good = 0;
    }
    if (window[1][i] != window[0][c * 15 + r] || window[3][i] != window[0][(14 - r) * 15 + c] ||
        window[2][i] != window[0][c * 15 + (14 - r)]) {
      good = 0;
    }
  }
  CHECK_EQUAL("transform 0 is the canonical odd kernel, point antisymmetric", good, 1);
  CHECK_EQUAL("odd centre is 0", window[0][112], 0);
  CHECK_EQUAL("transform 3 tap (-7, -7) is minus canonical 224 - 210", window[3][0],
              -canonical[14]);
  CHECK_EQUAL("transform 1 tap (-7, -6) is canonical 15", window[1][1], canonical[15]);
  CHECK_EQUAL("transform 2 tap (-7, -7) is canonical 14", window[2][0], canonical[14]);
  CHECK_EQUAL("transform 0 tap (7, 7) is minus canonical 0", window[0][224], -canonical[0]);

  section("odd block kernel and coefficient file");
  for (k = 0, good = 1; k < 16; k++) {
    int o;
    int f;
    ngb_kernel_select(k, &o, &t);
    for (f = 0; f < 8; f++) {
      int16_t transformed[NGB_KERNEL_WINDOW];
      ngb_odd_block_kernel(bytes, k, f, block);
      ngb_odd_transformed_kernel(bytes, 8 * o + f, t, transformed);
      ngb_odd_coefficient_file(bytes, 8 * o + f, t, file);
      for (i = 0; i < NGB_KERNEL_WINDOW; i++) {
        if (block[i] != ngb_odd_sign(k) * transformed[i]) {
          good = 0;
        }
      }
      for (i = 0; i < NGB_COEFFICIENTS; i++) {
        if (file[i] != transformed[i] || transformed[224 - i] != -file[i]) {
          good = 0;
        }
      }
    }
  }
  CHECK_EQUAL("block kernel is the signed transform, file its first 113 taps", good, 1);
  ngb_odd_block_kernel(bytes, 5, 2, block);
  CHECK_EQUAL("bin 5 tap (-7, -6) is minus kernel 26 coefficient 15", block[1],
              -(((26 * 11 + 15 * 7) % 1023) - 511));

  /* A ramp along the normal, exact on the grid at 0 and 45 degrees: the bin's kernel must be
   * the ramp of the bin's own direction, dc sin(theta) - dr cos(theta) */
  section("odd kernel takes the bin's normal");
  memset(bytes, 0, sizeof(bytes));
  for (i = 0; i < NGB_ODD_COEFFICIENTS; i++) {
    int dr = i / 15 - 7;
    int dc = i % 15 - 7;
    int f;
    for (f = 0; f < 8; f++) {
      pack_coefficient(bytes, f, i, -dr);
      pack_coefficient(bytes, 32 + f, i, dc - dr);
    }
  }
  {
    static const int bins[4] = {0, 4, 8, 12};
    int n;
    for (n = 0; n < 4; n++) {
      ngb_odd_block_kernel(bytes, bins[n], 3, block);
      for (i = 0, good = 1; i < NGB_KERNEL_WINDOW; i++) {
        int dr = i / 15 - 7;
        int dc = i % 15 - 7;
        /* Ridge directions 0, 45, 90 and 135 degrees, the 45-degree ones scaled by sqrt 2 */
        int expected = bins[n] == 0 ? -dr : bins[n] == 4 ? dc - dr : bins[n] == 8 ? dc : dc + dr;
        if (block[i] != expected) {
          good = 0;
        }
      }
      {
        char what[64];
        snprintf(what, sizeof(what), "bin %d odd kernel is the ramp of its direction", bins[n]);
        CHECK_EQUAL(what, good, 1);
      }
    }
  }
}

static void test_quad_arithmetic(void) {
  int64_t acc[NGB_BLEND_TERMS] = {1000, -300, 200, 50};
  int32_t weights[NGB_BLEND_TERMS] = {575, 225, 161, 63};
  int32_t signs[NGB_BLEND_TERMS] = {1, -1, 1, -1};

  section("odd byte");
  CHECK_EQUAL("shift 0 saturates high", ngb_odd_pixel(200, 0), 127);
  CHECK_EQUAL("shift 0 saturates low", ngb_odd_pixel(-200, 0), -128);
  CHECK_EQUAL("shift 0 keeps -128", ngb_odd_pixel(-128, 0), -128);
  CHECK_EQUAL("shift 1 rounds -3 to -1", ngb_odd_pixel(-3, 1), -1);
  CHECK_EQUAL("shift 1 rounds 3 to 2", ngb_odd_pixel(3, 1), 2);
  CHECK_EQUAL("shift 13 rounds half up", ngb_odd_pixel(4096, 13), 1);
  CHECK_EQUAL("shift 13 rounds -half up to 0", ngb_odd_pixel(-4096, 13), 0);
  CHECK_EQUAL("shift 13 floors below -half", ngb_odd_pixel(-4097, 13), -1);
  CHECK_EQUAL("shift 31", ngb_odd_pixel(-1073741825LL, 31), -1);

  section("blend odd signs and sum");
  CHECK_EQUAL("bins 0 and 8 keep the sign", ngb_blend_odd_sign(8, 0), 1);
  CHECK_EQUAL("bins 0 and 9 flip", ngb_blend_odd_sign(9, 0), -1);
  CHECK_EQUAL("bins 15 and 0 flip across the seam", ngb_blend_odd_sign(15, 0), -1);
  CHECK_EQUAL("bins 0 and 15 flip across the seam", ngb_blend_odd_sign(0, 15), -1);
  CHECK_EQUAL("bins 15 and 7 keep the sign", ngb_blend_odd_sign(15, 7), 1);
  CHECK_EQUAL("bins 6 and 15 flip", ngb_blend_odd_sign(6, 15), -1);
  CHECK_EQUAL("equal bins keep the sign", ngb_blend_odd_sign(11, 11), 1);
  CHECK_EQUAL("S_o = 575000 + 67500 + 32200 - 3150", ngb_blend_odd_sum(acc, weights, signs),
              671550);
  CHECK_EQUAL("blend odd byte rounds 512 up at shift 0", ngb_blend_odd_pixel(512, 0), 1);
  CHECK_EQUAL("blend odd byte rounds -512 up at shift 0", ngb_blend_odd_pixel(-512, 0), 0);
  CHECK_EQUAL("blend odd byte floors -513 at shift 0", ngb_blend_odd_pixel(-513, 0), -1);
  CHECK_EQUAL("blend odd byte of 1024 acc is the plain byte", ngb_blend_odd_pixel(-3 * 1024, 1),
              ngb_odd_pixel(-3, 1));
  CHECK_EQUAL("blend odd byte saturates", ngb_blend_odd_pixel(671550, 0), 127);
  CHECK_EQUAL("blend odd byte at shift 3", ngb_blend_odd_pixel(671550, 3), 82);
}

static void test_quad_job(void) {
  static uint8_t frame[64 * 64];
  static uint8_t plain[64 * 64];
  static uint8_t image[64 * 64];
  static uint8_t odd[64 * 64];
  static uint8_t plain_odd[64 * 64];
  static uint8_t bytes[NGB_KERNEL_BYTES];
  static uint8_t odd_bytes[NGB_KERNEL_BYTES];
  static int64_t sums[64 * 64];
  static ngb_trace_t trace;
  uint32_t records[16];
  uint32_t quad_records[16];
  ngb_config_t config;
  uint32_t random = 4242;
  int q;
  int i;
  int good;
  int shift;
  int blend;

  /* One tap pair: K(0, -1) = c and K(0, 1) = -c in canonical position, so with bin 0 the odd
   * sum is c (n(y, x - 1) - n(y, x + 1)) */
  section("quad job, hand-computed pixels");
  blend_frame(frame);
  memset(bytes, 0, sizeof(bytes));
  memset(odd_bytes, 0, sizeof(odd_bytes));
  for (q = 0; q < NGB_KERNEL_COUNT; q++) {
    pack_coefficient(bytes, q, 112, hand_coefficient(q));
    pack_coefficient(odd_bytes, q, 111, hand_coefficient(q));
  }
  hand_config(&config);
  config.odd_shift = 2;
  ngb_run_job(&config, frame, bytes, records, plain, NULL);
  config.quad = 1;
  CHECK_EQUAL("plain quad job runs",
              ngb_run_quad_job(&config, frame, bytes, odd_bytes, quad_records, image, odd, sums,
                               &trace),
              NGB_OK);
  CHECK_EQUAL("quad records equal plain", memcmp(records, quad_records, sizeof(records)), 0);
  CHECK_EQUAL("quad image equals plain", memcmp(plain, image, sizeof(image)), 0);

  /* Block (1, 1) has bin 0 and frequency 5, so kernel 5 with c = -60, mean 116 and gain 30.
   * Pixel (20, 20) and its neighbours (20, 19) and (20, 21) lie in it. */
  CHECK_EQUAL("pixel (20, 19)", frame[20 * 64 + 19], 98);
  CHECK_EQUAL("pixel (20, 21)", frame[20 * 64 + 21], 98);
  CHECK_EQUAL("(20, 20): equal neighbours give acc_o 0", sums[20 * 64 + 20], 0);
  /* (20, 16) in block (1, 1): left (20, 15) is in block (1, 0), mean and gain from its record */
  {
    int left = ngb_normalize(frame[20 * 64 + 15], (records[4] >> 16) & 0xFF, records[4] >> 24);
    int right = ngb_normalize(frame[20 * 64 + 17], 116, 30);
    int64_t expected = -60 * (left - right);
    CHECK_EQUAL("(20, 16): acc_o = -60 (n(20, 15) - n(20, 17))", sums[20 * 64 + 16], expected);
    CHECK_EQUAL("(20, 16): odd byte", (int8_t)odd[20 * 64 + 16], ngb_odd_pixel(expected, 2));
    CHECK_EQUAL("(20, 16): odd byte is not zero", odd[20 * 64 + 16] != 0, 1);
  }
  CHECK_EQUAL("block (0, 2) background", records[2] & 0x80, 0);
  CHECK_EQUAL("odd byte of a background block is 0", odd[2 * 64 + 33], 0);
  CHECK_EQUAL("odd sum of a background block is 0", sums[2 * 64 + 33], 0);
  memcpy(plain_odd, odd, sizeof(odd));

  /* Blend quad: (20, 20) has own 625 with kernel 5, vertical 175 with kernel 6, horizontal and
   * diagonal 224 with kernel 2, all bin 0, so every sign is +1 */
  config.blend = 1;
  CHECK_EQUAL("blend quad job runs",
              ngb_run_quad_job(&config, frame, bytes, odd_bytes, quad_records, image, odd, sums,
                               NULL),
              NGB_OK);
  CHECK_EQUAL("blend quad records equal plain", memcmp(records, quad_records, sizeof(records)),
              0);
  {
    int y = 20;
    int x = 12;
    /* (20, 12): u = 4, v = 12, dy = 7, dx = 9. Own (1, 0) kernel 2, horizontal (1, 1) kernel 5,
     * vertical (0, 0) kernel 2, diagonal (0, 1) kernel 6 */
    int n_left = ngb_normalize(frame[y * 64 + x - 1], (records[4] >> 16) & 0xFF, records[4] >> 24);
    int n_right = ngb_normalize(frame[y * 64 + x + 1], (records[4] >> 16) & 0xFF, records[4] >> 24);
    int64_t difference = n_left - n_right;
    int64_t expected = (575 + 161) * 100 * difference + 225 * -60 * difference +
                       63 * 40 * difference;
    CHECK_EQUAL("(20, 12) kernels 2, 5, 2, 6 by the records", (records[4] & 0x7F) == 0x20 &&
                (records[5] & 0x7F) == 0x50 && (records[0] & 0x7F) == 0x20 &&
                (records[1] & 0x7F) == 0x60, 1);
    CHECK_EQUAL("(20, 12): S_o of the four terms", sums[y * 64 + x], expected);
    CHECK_EQUAL("(20, 12): blended odd byte", (int8_t)odd[y * 64 + x],
                ngb_blend_odd_pixel(expected, 2));
  }
  CHECK_EQUAL("blend odd byte of a background block is 0", odd[2 * 64 + 33], 0);

  /* Equal odd kernels everywhere, invariant under the transforms up to the bin sign, and all
   * bins 0: blend equals plain at every odd shift */
  section("blend quad job with equal kernels");
  memset(odd_bytes, 0, sizeof(odd_bytes));
  for (q = 0; q < NGB_KERNEL_COUNT; q++) {
    for (i = 0; i < NGB_ODD_COEFFICIENTS; i++) {
      pack_coefficient(odd_bytes, q, i, (i * 37) % 1023 - 511);
    }
  }
  for (i = 0, good = 1; i < 16; i++) {
    if ((records[i] & 0x80) && (records[i] & 0xF) != 0) {
      good = 0;
    }
  }
  CHECK_EQUAL("every foreground block has bin 0", good, 1);
  for (shift = 0, good = 1; shift < 32; shift++) {
    config.odd_shift = (uint32_t)shift;
    config.blend = 0;
    ngb_run_quad_job(&config, frame, odd_bytes, odd_bytes, records, image, plain_odd, NULL, NULL);
    config.blend = 1;
    ngb_run_quad_job(&config, frame, odd_bytes, odd_bytes, records, image, odd, NULL, NULL);
    if (memcmp(plain_odd, odd, sizeof(odd)) != 0) {
      good = 0;
      printf("  odd shift %d: blend differs from plain\n", shift);
    }
  }
  CHECK_EQUAL("blend odd image equals plain at every odd shift when the kernels are equal", good,
              1);

  /* Random kernels and registers: QUAD changes neither the image nor the records, and with QUAD
   * clear the odd image and sums are 0 */
  section("quad leaves the image and records alone");
  for (blend = 0, good = 1; blend < 2; blend++) {
    int run;
    for (run = 0; run < 4; run++) {
      for (i = 0; i < NGB_KERNEL_BYTES; i++) {
        random = random * 1103515245u + 12345u;
        bytes[i] = (uint8_t)(random >> 8);
        random = random * 1103515245u + 12345u;
        odd_bytes[i] = (uint8_t)(random >> 8);
      }
      config.blend = (uint32_t)blend;
      config.output_shift = 8 + (uint32_t)run;
      config.odd_shift = 9 + (uint32_t)run;
      config.quad = 0;
      ngb_run_job(&config, frame, bytes, records, plain, NULL);
      memset(odd, 0x77, sizeof(odd));
      for (i = 0; i < 64 * 64; i++) {
        sums[i] = 5;
      }
      ngb_run_quad_job(&config, frame, bytes, odd_bytes, quad_records, image, odd, sums, NULL);
      for (i = 0; i < 64 * 64; i++) {
        if (odd[i] != 0 || sums[i] != 0) {
          good = 0;
        }
      }
      if (memcmp(plain, image, sizeof(image)) != 0 ||
          memcmp(records, quad_records, sizeof(records)) != 0) {
        good = 0;
      }
      config.quad = 1;
      ngb_run_quad_job(&config, frame, bytes, odd_bytes, quad_records, image, odd, sums, NULL);
      if (memcmp(plain, image, sizeof(image)) != 0 ||
          memcmp(records, quad_records, sizeof(records)) != 0) {
        good = 0;
      }
      /* ngb_run_job ignores QUAD */
      ngb_run_job(&config, frame, bytes, quad_records, image, NULL);
      if (memcmp(plain, image, sizeof(image)) != 0) {
        good = 0;
      }
    }
  }
  CHECK_EQUAL("image and records equal the QUAD-clear job, odd image 0 with QUAD clear", good,
              1);
  config.quad = 1;
  CHECK_EQUAL("quad job without odd kernels is refused",
              ngb_run_quad_job(&config, frame, bytes, NULL, records, image, odd, NULL, NULL), -1);
  CHECK_EQUAL("quad job without an odd image is refused",
              ngb_run_quad_job(&config, frame, bytes, odd_bytes, records, image, NULL, NULL, NULL),
              -1);
  config.width = 48;
  CHECK_EQUAL("quad job size check", ngb_run_quad_job(&config, frame, bytes, odd_bytes, records,
                                                      image, odd, NULL, NULL),
              NGB_ERROR_SIZE);
}

/* Stripes of period 8 with ridge directions 168.75 degrees left of column 64 and 11.25
 * degrees right of it, so the blocks take bins 15, 15, 15, 0, 0, 1, 1, 1 */
static void seam_frame(uint8_t *frame) {
  static const int8_t period8[8] = {60, 42, 0, -42, -60, -42, 0, 42};
  int y;
  int x;

  for (y = 0; y < 64; y++) {
    for (x = 0; x < 128; x++) {
      int cosine = x < 64 ? -251 : 251;
      int phase = (int)ngb_shift_right(50 * x - cosine * y, 8);
      frame[y * 128 + x] = (uint8_t)(128 + period8[((phase % 8) + 8) % 8]);
    }
  }
}

static void test_quad_seam(void) {
  static uint8_t frame[128 * 64];
  static uint8_t image[128 * 64];
  static uint8_t odd[128 * 64];
  static uint8_t bytes[NGB_KERNEL_BYTES];
  static uint8_t odd_bytes[NGB_KERNEL_BYTES];
  static int64_t sums[128 * 64];
  static int8_t normalized[128 * 64];
  uint32_t records[32];
  ngb_config_t config;
  uint32_t random = 99;
  int i;
  int y;
  int x;
  int flipped = 0;
  int good = 1;

  section("blend quad job across the 0/180-degree seam");
  seam_frame(frame);
  for (i = 0; i < NGB_KERNEL_BYTES; i++) {
    random = random * 1103515245u + 12345u;
    odd_bytes[i] = (uint8_t)(random >> 8);
  }
  memset(bytes, 0, sizeof(bytes));
  memset(&config, 0, sizeof(config));
  config.width = 128;
  config.height = 64;
  config.variance_threshold = 100;
  config.target_deviation = 40;
  config.blend = 1;
  config.quad = 1;
  config.odd_shift = 12;
  CHECK_EQUAL("seam job runs",
              ngb_run_quad_job(&config, frame, bytes, odd_bytes, records, image, odd, sums, NULL),
              NGB_OK);
  CHECK_EQUAL("block (1, 2) bin 15, foreground", records[10] & 0x8F, 0x8F);
  CHECK_EQUAL("block (1, 3) bin 0, foreground", records[11] & 0x8F, 0x80);
  for (i = 0; i < 128 * 64; i++) {
    int block = (i / 128 / 16) * 8 + (i % 128) / 16;
    normalized[i] = (int8_t)ngb_normalize(frame[i], (records[block] >> 16) & 0xFF,
                                          records[block] >> 24);
  }

  /* Rebuild S_o of every pixel next to the seam from the record bins */
  for (y = 0; y < 64; y++) {
    for (x = 40; x < 56; x++) {
      uint8_t foreground[32];
      int blocks[NGB_BLEND_TERMS];
      int32_t weights[NGB_BLEND_TERMS];
      int32_t signs[NGB_BLEND_TERMS];
      int64_t acc[NGB_BLEND_TERMS];
      int own = (y / 16) * 8 + x / 16;
      int j;
      for (i = 0; i < 32; i++) {
        foreground[i] = (uint8_t)((records[i] >> 7) & 1);
      }
      ngb_blend_blocks(foreground, 8, 4, y, x, blocks);
      ngb_blend_weights(y, x, weights);
      for (j = 0; j < NGB_BLEND_TERMS; j++) {
        int16_t kernel[NGB_KERNEL_WINDOW];
        int bin = (int)(records[blocks[j]] & 15);
        ngb_odd_block_kernel(odd_bytes, bin, (int)((records[blocks[j]] >> 4) & 7), kernel);
        acc[j] = ngb_correlate(normalized, 128, 64, y, x, kernel);
        signs[j] = ngb_blend_odd_sign(bin, (int)(records[own] & 15));
        flipped += signs[j] < 0;
      }
      if (sums[y * 128 + x] != ngb_blend_odd_sum(acc, weights, signs) ||
          (int8_t)odd[y * 128 + x] != ngb_blend_odd_pixel(sums[y * 128 + x], 12)) {
        good = 0;
      }
    }
  }
  CHECK_EQUAL("terms across the seam take sign -1", flipped > 0, 1);
  CHECK_EQUAL("S_o and odd bytes by the record bins and signs", good, 1);
}

static void test_random_jobs(void) {
  static uint8_t frame[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
  static uint8_t image[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
  static uint8_t bytes[NGB_KERNEL_BYTES];
  static ngb_trace_t trace;
  uint32_t records[NGB_MAX_BLOCKS];
  int job;

  /* Random sizes, registers and frames; check field widths and record consistency */
  section("random jobs");
  for (job = 0; job < 24; job++) {
    ngb_config_t config;
    int width = 16 * (4 + (int)(next_random() % 13));
    int height = 16 * (4 + (int)(next_random() % 22));
    int style = job % 3;
    int blocks;
    int b;
    int i;
    int good = 1;

    for (i = 0; i < NGB_KERNEL_BYTES; i++) {
      bytes[i] = (uint8_t)next_random();
    }
    for (i = 0; i < width * height; i++) {
      int y = i / width;
      int x = i % width;
      if (style == 0) {
        frame[i] = (uint8_t)next_random();
      } else if (style == 1) {
        frame[i] = (uint8_t)(((x / 2 + y / 3) % 2) ? 255 : 0);
      } else {
        frame[i] = (uint8_t)(128 + (int)(100.0 * ((x * 7 + y * 3) % 9 - 4) / 4.0));
      }
    }
    config.width = (uint32_t)width;
    config.height = (uint32_t)height;
    config.variance_threshold = next_random() % 3000;
    config.coherence_threshold = next_random() % 120;
    config.target_deviation = next_random() % 256;
    config.default_frequency = next_random() % 8;
    config.output_shift = next_random() % 32;
    config.output_offset = next_random() % 256;
    config.fill_value = next_random() % 256;
    config.blend = (uint32_t)(job & 1);
    config.quad = 0;
    config.odd_shift = 0;
    if (ngb_run_job(&config, frame, bytes, records, image, &trace) != NGB_OK) {
      check(0, "random job runs", job, 0);
      continue;
    }
    blocks = (width / 16) * (height / 16);
    for (b = 0; b < blocks; b++) {
      uint32_t record = records[b];
      int foreground = (int)((record >> 7) & 1);
      /* Sums fit the widths of the shared package */
      if (trace.sums[b].gxx >= (1u << 29) || trace.sums[b].gyy >= (1u << 29) ||
          trace.sums[b].gxy >= (1 << 28) || trace.sums[b].gxy < -(1 << 28) ||
          trace.sums[b].pixel_sum >= (1u << 16) || trace.sums[b].square_sum >= (1u << 24)) {
        good = 0;
      }
      if (foreground != trace.final_mask[b] || (!foreground && ((record >> 4) & 7) != 0) ||
          ((record >> 8) & 255) != trace.coherence[b] || (record & 15) != trace.orientation[b]) {
        good = 0;
      }
      if (!foreground && image[(b / (width / 16)) * 16 * width + (b % (width / 16)) * 16] !=
                             config.fill_value) {
        good = 0;
      }
    }
    check(good, "random job records and widths", job, 1);
  }
}

/* Pixel image from rows of '#' and '.' */
static void draw(uint8_t *pixels, int width, int height, const char *const *rows) {
  int y;
  int x;

  for (y = 0; y < height; y++) {
    for (x = 0; x < width; x++) {
      pixels[y * width + x] = (uint8_t)(rows[y][x] == '#');
    }
  }
}

/* Compare a pixel image with rows of '#' and '.', printing the first difference */
static int same_image(const uint8_t *pixels, int width, int height, const char *const *rows) {
  int y;
  int x;

  for (y = 0; y < height; y++) {
    for (x = 0; x < width; x++) {
      if (pixels[y * width + x] != (rows[y][x] == '#')) {
        printf("  pixel (%d, %d) is %d\n", y, x, pixels[y * width + x]);
        return 0;
      }
    }
  }
  return 1;
}

static int count_pixels(const uint8_t *pixels, int count) {
  int total = 0;
  int i;

  for (i = 0; i < count; i++) {
    total += pixels[i] != 0;
  }
  return total;
}

static void check_status(const char *what, ngb_thin_status_t status, uint32_t iterations,
                         uint32_t converged, uint32_t passes) {
  char name[128];

  snprintf(name, sizeof(name), "%s iterations", what);
  CHECK_EQUAL(name, status.iterations, iterations);
  snprintf(name, sizeof(name), "%s converged", what);
  CHECK_EQUAL(name, status.converged, converged);
  snprintf(name, sizeof(name), "%s passes", what);
  CHECK_EQUAL(name, status.passes, passes);
}

static void test_binarize(void) {
  /* 32 x 16 pixels, block 0 foreground and block 1 background */
  static uint8_t image[32 * 16];
  static uint8_t binary[32 * 16];
  uint8_t mask[2] = {1, 0};
  int i;

  section("binarization");
  for (i = 0; i < 32 * 16; i++) {
    image[i] = (uint8_t)(i % 32 < 16 ? 100 + i % 16 : 0);
  }

  /* Take e < 105 with POLARITY 0 */
  ngb_binarize(image, mask, 32, 16, 105, 0, binary);
  CHECK_EQUAL("e 104 below 105 is ridge", binary[4], 1);
  CHECK_EQUAL("e 105 not below 105", binary[5], 0);
  CHECK_EQUAL("background byte 0 is 0", binary[20], 0);
  CHECK_EQUAL("ridge pixels, 5 per row", count_pixels(binary, 32 * 16), 5 * 16);

  /* Take e > 105 with POLARITY 1, threshold field bits only */
  ngb_binarize(image, mask, 32, 16, 0x100 + 105, 3, binary);
  CHECK_EQUAL("e 106 above 105 is ridge", binary[6], 1);
  CHECK_EQUAL("e 105 not above 105", binary[5], 0);
  CHECK_EQUAL("ridge pixels, 10 per row", count_pixels(binary, 32 * 16), 10 * 16);

  /* Check the empty thresholds */
  ngb_binarize(image, mask, 32, 16, 0, 0, binary);
  CHECK_EQUAL("threshold 0, polarity 0 is empty", count_pixels(binary, 32 * 16), 0);
  memset(image, 255, sizeof(image));
  ngb_binarize(image, mask, 32, 16, 255, 1, binary);
  CHECK_EQUAL("threshold 255, polarity 1 is empty", count_pixels(binary, 32 * 16), 0);
  mask[1] = 1;
  ngb_binarize(image, mask, 32, 16, 0, 1, binary);
  CHECK_EQUAL("all foreground above 0", count_pixels(binary, 32 * 16), 32 * 16);
}

static void test_thin_cases(void) {
  /* Isolated pixel, B = 0 */
  static const char *const isolated[] = {".....", ".....", "..#..", ".....", "....."};
  /* 2 x 2 square: every pixel has B = 3, A = 1 and passes the first subiteration */
  static const char *const square[] = {"....", ".##.", ".##.", "...."};
  static const char *const empty4[] = {"....", "....", "....", "...."};
  /* L one pixel wide: line pixels have B = 2, A = 2, the ends B = 1 */
  static const char *const thin_l[] = {"......", ".#....", ".#....", ".#....", ".####.", "......"};
  /* Bar 3 x 7, worked pixel by pixel from the rule */
  static const char *const bar[] = {".........", ".#######.", ".#######.", ".#######.",
                                    "........."};
  static const char *const bar_first[] = {".........", "..#####..", ".######..", ".........",
                                          "........."};
  static const char *const bar_skeleton[] = {".........", ".........", "..####...", ".........",
                                             "........."};
  /* L two pixels wide, from a separate Python transcription of the rule */
  static const char *const thick_l[] = {".......", ".##....", ".##....", ".##....",
                                        ".#####.", ".#####.", "......."};
  static const char *const thick_l_skeleton[] = {".......", ".......", ".#.....", ".#.....",
                                                 ".####..", ".......", "......."};
  uint8_t pixels[9 * 5];
  uint8_t copy[9 * 5];
  ngb_thin_status_t status;
  int removed;

  section("thinning of small cases");
  draw(pixels, 5, 5, isolated);
  status = ngb_thin(pixels, 5, 5, 15);
  CHECK_EQUAL("isolated pixel kept", same_image(pixels, 5, 5, isolated), 1);
  check_status("isolated pixel", status, 0, 1, 3);

  draw(pixels, 4, 4, square);
  removed = ngb_thin_subiteration(pixels, 4, 4, 0);
  CHECK_EQUAL("square, first subiteration removes 4", removed, 4);
  CHECK_EQUAL("square is gone", same_image(pixels, 4, 4, empty4), 1);
  draw(pixels, 4, 4, square);
  removed = ngb_thin_subiteration(pixels, 4, 4, 1);
  CHECK_EQUAL("square, second subiteration removes 4", removed, 4);
  draw(pixels, 4, 4, square);
  status = ngb_thin(pixels, 4, 4, 15);
  check_status("square", status, 1, 1, 5);

  draw(pixels, 6, 6, thin_l);
  removed = ngb_thin_subiteration(pixels, 6, 6, 0);
  CHECK_EQUAL("thin L, first subiteration removes none", removed, 0);
  removed = ngb_thin_subiteration(pixels, 6, 6, 1);
  CHECK_EQUAL("thin L, second subiteration removes none", removed, 0);
  status = ngb_thin(pixels, 6, 6, 15);
  CHECK_EQUAL("thin L kept whole", same_image(pixels, 6, 6, thin_l), 1);
  check_status("thin L", status, 0, 1, 3);

  section("thinning of a 3-wide bar");
  draw(pixels, 9, 5, bar);
  removed = ngb_thin_subiteration(pixels, 9, 5, 0);
  CHECK_EQUAL("bar, first subiteration removes 10", removed, 10);
  CHECK_EQUAL("bar after the first subiteration", same_image(pixels, 9, 5, bar_first), 1);
  removed = ngb_thin_subiteration(pixels, 9, 5, 1);
  CHECK_EQUAL("bar, second subiteration removes 7", removed, 7);
  CHECK_EQUAL("bar after the first iteration", same_image(pixels, 9, 5, bar_skeleton), 1);
  draw(pixels, 9, 5, bar);
  status = ngb_thin(pixels, 9, 5, 15);
  CHECK_EQUAL("bar skeleton one pixel wide", same_image(pixels, 9, 5, bar_skeleton), 1);
  check_status("bar", status, 1, 1, 5);

  /* Stop at MAX_ITER 0 and 1 */
  section("thinning with MAX_ITER 0 and 1");
  draw(pixels, 9, 5, bar);
  memcpy(copy, pixels, sizeof(copy));
  status = ngb_thin(pixels, 9, 5, 0);
  CHECK_EQUAL("MAX_ITER 0 keeps the binary image", memcmp(pixels, copy, sizeof(copy)), 0);
  check_status("MAX_ITER 0", status, 0, 0, 2);
  draw(pixels, 9, 5, bar);
  status = ngb_thin(pixels, 9, 5, 1);
  CHECK_EQUAL("MAX_ITER 1 skeleton", same_image(pixels, 9, 5, bar_skeleton), 1);
  check_status("MAX_ITER 1", status, 1, 0, 3);
  draw(pixels, 9, 5, bar);
  status = ngb_thin(pixels, 9, 5, 16);
  check_status("MAX_ITER 16 takes field bits, 0", status, 0, 0, 2);
  draw(pixels, 4, 4, empty4);
  status = ngb_thin(pixels, 4, 4, 1);
  check_status("empty image", status, 0, 1, 3);

  section("thinning of a 2-wide L");
  {
    uint8_t shape[7 * 7];
    draw(shape, 7, 7, thick_l);
    status = ngb_thin(shape, 7, 7, 15);
    CHECK_EQUAL("2-wide L skeleton", same_image(shape, 7, 7, thick_l_skeleton), 1);
    check_status("2-wide L", status, 1, 1, 5);
  }
}

static void test_thin_blob(void) {
  /* 60 x 60 square loses about one ring per iteration, so 15 are not enough */
  static uint8_t pixels[64 * 64];
  ngb_thin_status_t status;
  int y;
  int x;

  section("wide blob not converged in 15 iterations");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      pixels[y * 64 + x] = (uint8_t)(y >= 2 && y < 62 && x >= 2 && x < 62);
    }
  }
  status = ngb_thin(pixels, 64, 64, 15);
  check_status("blob", status, 15, 0, 31);
  CHECK_EQUAL("blob pixels left, separate Python transcription", count_pixels(pixels, 64 * 64),
              899);
  CHECK_EQUAL("blob ring 15 removed", pixels[16 * 64 + 16], 0);
  CHECK_EQUAL("blob centre kept", pixels[32 * 64 + 32], 1);
}

static void test_pack_bits(void) {
  static uint8_t pixels[80 * 2];
  uint8_t bytes[2 * 16];
  int i;

  section("bit image layout");
  CHECK_EQUAL("row bytes at W 64", ngb_bit_row_bytes(64), 8);
  CHECK_EQUAL("row bytes at W 80", ngb_bit_row_bytes(80), 16);
  CHECK_EQUAL("row bytes at W 144", ngb_bit_row_bytes(144), 24);
  CHECK_EQUAL("row bytes at W 256", ngb_bit_row_bytes(256), 32);
  CHECK_EQUAL("pass bound 256 x 400", ngb_thin_pass_bound(256, 400), 2032);
  CHECK_EQUAL("pass bound 80 x 80", ngb_thin_pass_bound(80, 80), 272);
  CHECK_EQUAL("pass bound 64 x 64", ngb_thin_pass_bound(64, 64), 160);

  /* Fill row 0, then pixels 0, 9 and 65 of row 1 */
  memset(pixels, 0, sizeof(pixels));
  memset(pixels, 1, 80);
  pixels[80 + 0] = 1;
  pixels[80 + 9] = 1;
  pixels[80 + 65] = 1;
  memset(bytes, 0xA5, sizeof(bytes));
  ngb_pack_bits(pixels, 80, 2, bytes);
  for (i = 0; i < 10; i++) {
    CHECK_EQUAL("full row byte", bytes[i], 0xFF);
  }
  for (i = 10; i < 16; i++) {
    CHECK_EQUAL("bits past W are 0", bytes[i], 0);
  }
  CHECK_EQUAL("row 1 byte 0, pixel 0 in bit 0", bytes[16], 0x01);
  CHECK_EQUAL("row 1 byte 1, pixel 9 in bit 1", bytes[17], 0x02);
  CHECK_EQUAL("row 1 byte 8, pixel 65 in bit 1", bytes[24], 0x02);
  CHECK_EQUAL("row 1 byte 9 empty", bytes[25], 0);
}

static void test_thin_job(void) {
  static uint8_t frame[64 * 64];
  static uint8_t image[64 * 64];
  static uint8_t plain_image[64 * 64];
  static uint8_t bytes[NGB_KERNEL_BYTES];
  static uint8_t binary[64 * 8];
  static uint8_t skeleton[64 * 8];
  static uint8_t pixels[64 * 64];
  static uint8_t packed[64 * 8];
  static ngb_trace_t trace;
  uint32_t records[16];
  uint32_t plain_records[16];
  ngb_config_t config;
  ngb_thin_status_t status;
  int code;
  int y;
  int x;

  /* Flat frame, all foreground, every pixel the offset 77 */
  section("thin job on a flat frame");
  memset(frame, 128, sizeof(frame));
  memset(bytes, 0, sizeof(bytes));
  memset(&config, 0, sizeof(config));
  config.width = 64;
  config.height = 64;
  config.target_deviation = 40;
  config.output_offset = 77;
  config.thin = 1;
  config.thin_threshold = 78;
  config.thin_max_iterations = 0;
  code = ngb_run_thin_job(&config, frame, bytes, NULL, records, image, NULL, NULL, binary,
                          skeleton, &status, &trace);
  CHECK_EQUAL("thin job runs", code, NGB_OK);
  CHECK_EQUAL("77 below 78 fills the binary image", count_pixels(binary, sizeof(binary)), 512);
  CHECK_EQUAL("binary byte is 0xFF", binary[100], 0xFF);
  CHECK_EQUAL("MAX_ITER 0 skeleton equals binary", memcmp(binary, skeleton, sizeof(binary)), 0);
  check_status("flat MAX_ITER 0", status, 0, 0, 2);

  config.thin_threshold = 77;
  ngb_run_thin_job(&config, frame, bytes, NULL, records, image, NULL, NULL, binary, skeleton,
                   &status, NULL);
  CHECK_EQUAL("77 not below 77 leaves it empty", count_pixels(binary, sizeof(binary)), 0);
  config.thin_polarity = 1;
  config.thin_threshold = 76;
  config.thin_max_iterations = 15;
  ngb_run_thin_job(&config, frame, bytes, NULL, records, image, NULL, NULL, binary, skeleton,
                   &status, NULL);
  CHECK_EQUAL("77 above 76 fills the binary image", count_pixels(binary, sizeof(binary)), 512);
  check_status("full frame, separate Python transcription", status, 15, 0, 31);

  /* Stripes with the pair kernel, the skeleton against the steps */
  section("thin job on stripes against the steps");
  for (y = 0; y < 64; y++) {
    for (x = 0; x < 64; x++) {
      frame[y * 64 + x] = (uint8_t)((y % 8 < 3 ? 200 : 50) + (x % 3));
    }
  }
  for (x = 0; x < NGB_KERNEL_COUNT; x++) {
    pack_coefficient(bytes, x, 111, 1);
  }
  config.output_offset = 128;
  config.thin_threshold = 150;
  config.thin_polarity = 1;
  config.thin_max_iterations = 15;
  config.blend = 1;
  ngb_run_thin_job(&config, frame, bytes, NULL, records, image, NULL, NULL, binary, skeleton,
                   &status, &trace);
  ngb_binarize(image, trace.final_mask, 64, 64, 150, 1, pixels);
  ngb_pack_bits(pixels, 64, 64, packed);
  CHECK_EQUAL("binary bytes are the packed binarization", memcmp(binary, packed, 512), 0);
  CHECK_EQUAL("stripes give ridge pixels", count_pixels(pixels, 64 * 64) > 0, 1);
  {
    ngb_thin_status_t steps = ngb_thin(pixels, 64, 64, 15);
    ngb_pack_bits(pixels, 64, 64, packed);
    CHECK_EQUAL("skeleton bytes are the packed thinning", memcmp(skeleton, packed, 512), 0);
    check_status("stripes job status against the steps", status, steps.iterations,
                 steps.converged, steps.passes);
  }

  /* Images and map equal those of the job with THIN clear */
  config.thin = 0;
  ngb_run_quad_job(&config, frame, bytes, NULL, plain_records, plain_image, NULL, NULL, NULL);
  CHECK_EQUAL("image unchanged by THIN", memcmp(image, plain_image, sizeof(image)), 0);
  CHECK_EQUAL("map unchanged by THIN", memcmp(records, plain_records, sizeof(records)), 0);

  /* THIN clear gives zero bit images and status */
  section("job with THIN clear");
  memset(binary, 0xA5, sizeof(binary));
  memset(skeleton, 0xA5, sizeof(skeleton));
  status.iterations = 9;
  status.converged = 1;
  status.passes = 9;
  ngb_run_thin_job(&config, frame, bytes, NULL, records, image, NULL, NULL, binary, skeleton,
                   &status, NULL);
  CHECK_EQUAL("THIN clear, binary image zero", count_pixels(binary, sizeof(binary)), 0);
  CHECK_EQUAL("THIN clear, skeleton zero", count_pixels(skeleton, sizeof(skeleton)), 0);
  check_status("THIN clear", status, 0, 0, 0);
  CHECK_EQUAL("THIN clear image", memcmp(image, plain_image, sizeof(image)), 0);

  config.width = 48;
  code = ngb_run_thin_job(&config, frame, bytes, NULL, records, image, NULL, NULL, binary,
                          skeleton, &status, NULL);
  CHECK_EQUAL("thin job size check", code, NGB_ERROR_SIZE);
}

int main(void) {
  test_shift_right();
  test_cordic();
  test_orientation_bins();
  test_block_sums();
  test_smoothing();
  test_segmentation();
  test_signature();
  test_frequency_bins();
  test_fill_in();
  test_kernels();
  test_pass3_arithmetic();
  test_job();
  test_extremes();
  test_blend_arithmetic();
  test_blend_job();
  test_quad_kernels();
  test_quad_arithmetic();
  test_quad_job();
  test_quad_seam();
  test_random_jobs();
  test_binarize();
  test_thin_cases();
  test_thin_blob();
  test_pack_bits();
  test_thin_job();
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
