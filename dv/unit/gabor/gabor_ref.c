/* Pass 3 reference from the specification */
#include <stdint.h>
#include <string.h>

#include "../common/ngb_kernel_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

#define REF_MAX_WIDTH 256
#define REF_MAX_HEIGHT 400
#define REF_MAX_BLOCKS ((REF_MAX_WIDTH / 16) * (REF_MAX_HEIGHT / 16))

static int ref_width;
static int ref_height;
static uint8_t ref_frame[REF_MAX_WIDTH * REF_MAX_HEIGHT];
static int8_t ref_normalized[REF_MAX_WIDTH * REF_MAX_HEIGHT];
static uint8_t ref_image[REF_MAX_WIDTH * REF_MAX_HEIGHT];
static int8_t ref_odd_image[REF_MAX_WIDTH * REF_MAX_HEIGHT];
static uint32_t ref_records[REF_MAX_BLOCKS];
static uint32_t ref_odd_kernels[REF_KERNEL_WORDS][REF_LANES];

/* Floor shift of a signed value */
static int64_t shift_floor(int64_t value, int amount) {
  int64_t divisor = (int64_t)1 << amount;
  if (value >= 0) {
    return value / divisor;
  }
  return -((-value + divisor - 1) / divisor);
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

void ref_reset(int width, int height) {
  ref_width = width;
  ref_height = height;
  memset(ref_frame, 0, sizeof(ref_frame));
  memset(ref_records, 0, sizeof(ref_records));
}

void ref_set_pixel(int y, int x, int value) { ref_frame[y * ref_width + x] = (uint8_t)value; }

void ref_set_record(int block, int record) { ref_records[block] = (uint32_t)record; }

/* Kernel and transform of an orientation bin */
static void kernel_select(int k, int f, int *q, int *t) {
  int o;
  if (k <= 4) {
    o = k;
    *t = 0;
  } else if (k <= 8) {
    o = 8 - k;
    *t = 1;
  } else if (k <= 12) {
    o = k - 8;
    *t = 2;
  } else {
    o = 16 - k;
    *t = 3;
  }
  *q = 8 * o + f;
}

/* Odd kernel words, word 0 being kernel SRAM word 400 */
void ref_set_odd_kernel_lane(int word, int lane, int value) {
  ref_odd_kernels[word][lane] = (uint32_t)value;
}

/* Odd canonical coefficient i of kernel q, 10 bits two's complement. A stored
   -512 reads as -511, so that the mirror and the bin sign can negate every odd
   coefficient within the 10 bits of a coefficient file. */
static int odd_canonical(int q, int i) {
  int word = 10 * q + i / 12;
  int bit = 10 * (i % 12);
  int field = 0;
  int k;
  for (k = 0; k < 10; k++) {
    int b = bit + k;
    field |= (int)((ref_odd_kernels[word][b / 32] >> (b % 32)) & 1u) << k;
  }
  if (field == 512) {
    return -511;
  }
  return field > 512 ? field - 1024 : field;
}

/* Odd kernel coefficient at offset (dr, dc) under transform t, with the bin sign */
static int odd_tap(int q, int t, int dr, int dc) {
  int s = ref_tap_source(t, dr, dc);
  int value;
  if (s == REF_LAST) {
    value = 0;
  } else if (s > REF_LAST) {
    value = -odd_canonical(q, 2 * REF_LAST - s);
  } else {
    value = odd_canonical(q, s);
  }
  /* Transforms 1 and 2 serve bins 5 to 12, whose sign is -1 */
  return (t == 1 || t == 2) ? -value : value;
}

/* Coefficient i of the odd half of the file for kernel q and transform t */
int ref_odd_coefficient(int q, int t, int i) {
  return odd_tap(q, t, i / REF_TAPS - REF_RADIUS, i % REF_TAPS - REF_RADIUS);
}

static int ref_taps[40][8][REF_TAPS * REF_TAPS];
static int ref_odd_taps[40][8][REF_TAPS * REF_TAPS];

/* Correlate the normalized frame around (y, x) with one kernel */
static int64_t correlate_taps(int y, int x, const int *taps) {
  int64_t acc = 0;
  int dr;
  int dc;
  for (dr = -REF_RADIUS; dr <= REF_RADIUS; dr++) {
    int row = (int)clamp64(y + dr, 0, ref_height - 1);
    for (dc = -REF_RADIUS; dc <= REF_RADIUS; dc++) {
      int col = (int)clamp64(x + dc, 0, ref_width - 1);
      acc += (int64_t)taps[(dr + REF_RADIUS) * REF_TAPS + dc + REF_RADIUS] *
             ref_normalized[row * ref_width + col];
    }
  }
  return acc;
}

static int64_t correlate(int y, int x, int q, int t) { return correlate_taps(y, x, ref_taps[q][t]); }

static int64_t correlate_odd(int y, int x, int q, int t) {
  return correlate_taps(y, x, ref_odd_taps[q][t]);
}

/* Kernel and bin of a block, or of the own block when outside the frame or background */
static int block_kernel(int by, int bx, uint32_t own, int *q, int *t) {
  int bw = ref_width / 16;
  int bh = ref_height / 16;
  uint32_t record = own;
  if (by >= 0 && by < bh && bx >= 0 && bx < bw) {
    uint32_t candidate = ref_records[by * bw + bx];
    if ((candidate >> 7) & 1) {
      record = candidate;
    }
  }
  kernel_select((int)(record & 15), (int)((record >> 4) & 7), q, t);
  return (int)(record & 15);
}

/* Round and shift an odd sum, then saturate it to a signed byte */
static int8_t odd_value(int64_t sum, int shift) {
  int64_t r = sum;
  if (shift != 0) {
    r = shift_floor(sum + ((int64_t)1 << (shift - 1)), shift);
  }
  return (int8_t)clamp64(r, -128, 127);
}

/* Pass 3 in plain mode, or blended over the four blocks around each pixel,
   with the odd image in quad mode */
void ref_run_quad(int output_shift, int output_offset, int fill_value, int blend, int odd_shift) {
  int bw = ref_width / 16;
  int y;
  int x;
  int q;
  int t;
  int dr;
  int dc;
  /* Build every transformed kernel once */
  for (q = 0; q < 40; q++) {
    for (t = 0; t < 8; t++) {
      for (dr = -REF_RADIUS; dr <= REF_RADIUS; dr++) {
        for (dc = -REF_RADIUS; dc <= REF_RADIUS; dc++) {
          ref_taps[q][t][(dr + REF_RADIUS) * REF_TAPS + dc + REF_RADIUS] = ref_kernel_tap(q, t, dr, dc);
          ref_odd_taps[q][t][(dr + REF_RADIUS) * REF_TAPS + dc + REF_RADIUS] = odd_tap(q, t, dr, dc);
        }
      }
    }
  }
  for (y = 0; y < ref_height; y++) {
    for (x = 0; x < ref_width; x++) {
      uint32_t record = ref_records[(y / 16) * bw + x / 16];
      int64_t mean = (record >> 16) & 255;
      int64_t gain = (record >> 24) & 255;
      int64_t product = ((int64_t)ref_frame[y * ref_width + x] - mean) * gain;
      ref_normalized[y * ref_width + x] = (int8_t)clamp64(shift_floor(product + 16, 5), -128, 127);
    }
  }
  for (y = 0; y < ref_height; y++) {
    for (x = 0; x < ref_width; x++) {
      int by = y / 16;
      int bx = x / 16;
      uint32_t record = ref_records[by * bw + bx];
      int64_t r;
      if (((record >> 7) & 1) == 0) {
        ref_image[y * ref_width + x] = (uint8_t)fill_value;
        ref_odd_image[y * ref_width + x] = 0;
        continue;
      }
      if (!blend) {
        kernel_select((int)(record & 15), (int)((record >> 4) & 7), &q, &t);
        r = correlate(y, x, q, t);
        if (output_shift != 0) {
          r = shift_floor(r + ((int64_t)1 << (output_shift - 1)), output_shift);
        }
        ref_odd_image[y * ref_width + x] = odd_value(correlate_odd(y, x, q, t), odd_shift);
      } else {
        int u = y % 16;
        int v = x % 16;
        int ny = u < 8 ? by - 1 : by + 1;
        int nx = v < 8 ? bx - 1 : bx + 1;
        int dy = 2 * u - 15 < 0 ? 15 - 2 * u : 2 * u - 15;
        int dx = 2 * v - 15 < 0 ? 15 - 2 * v : 2 * v - 15;
        int rows[4] = {by, by, ny, ny};
        int cols[4] = {bx, nx, bx, nx};
        int64_t weights[4] = {(32 - dy) * (32 - dx), (32 - dy) * dx, dy * (32 - dx), dy * dx};
        int64_t sum = 0;
        int64_t odd_sum = 0;
        int own_bin = (int)(record & 15);
        int block;
        for (block = 0; block < 4; block++) {
          int bin = block_kernel(rows[block], cols[block], record, &q, &t);
          int distance = bin > own_bin ? bin - own_bin : own_bin - bin;
          int64_t odd_term = weights[block] * correlate_odd(y, x, q, t);
          sum += weights[block] * correlate(y, x, q, t);
          /* Normals more than 90 degrees apart add with the opposite sign */
          odd_sum += distance > 8 ? -odd_term : odd_term;
        }
        r = shift_floor(sum + ((int64_t)1 << (output_shift + 9)), output_shift + 10);
        ref_odd_image[y * ref_width + x] = odd_value(odd_sum, odd_shift + 10);
      }
      ref_image[y * ref_width + x] = (uint8_t)clamp64(r + output_offset, 0, 255);
    }
  }
}

void ref_run_mode(int output_shift, int output_offset, int fill_value, int blend) {
  ref_run_quad(output_shift, output_offset, fill_value, blend, 0);
}

void ref_run(int output_shift, int output_offset, int fill_value) {
  ref_run_mode(output_shift, output_offset, fill_value, 0);
}

int ref_output(int y, int x) { return ref_image[y * ref_width + x]; }

int ref_odd_output(int y, int x) { return ref_odd_image[y * ref_width + x]; }

int ref_normalized_pixel(int y, int x) { return ref_normalized[y * ref_width + x]; }

#ifdef __cplusplus
}
#endif
