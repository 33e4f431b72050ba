/* Ningbo-GFB reference model */
#include "ngb_model.h"

#include <stdlib.h>
#include <string.h>

/* CORDIC angle steps in units of 360/65536 degrees */
static const int64_t cordic_steps[14] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                         81,   41,   20,   10,   5,   3,   1};

/* Reciprocal square root seeds, round(65536 / sqrt(16 i + 8)) for i = 16 to 63 */
static const int64_t gain_seeds[48] = {
    4033, 3917, 3809, 3710, 3619, 3533, 3454, 3380, 3310, 3245, 3183, 3124,
    3069, 3017, 2967, 2919, 2874, 2831, 2789, 2750, 2712, 2675, 2641, 2607,
    2574, 2543, 2513, 2484, 2456, 2429, 2403, 2377, 2353, 2329, 2306, 2283,
    2261, 2240, 2219, 2199, 2180, 2161, 2142, 2124, 2106, 2089, 2072, 2056};

/* Sampling steps, 256 cos and 256 sin of 11.25 k degrees */
static const int64_t bin_cosine[16] = {256, 251, 237, 213, 181, 142, 98,   50,
                                       0,   -50, -98, -142, -181, -213, -237, -251};
static const int64_t bin_sine[16] = {0,   50,  98,  142, 181, 213, 237, 251,
                                     256, 251, 237, 213, 181, 142, 98,  50};

/* Frequency bin edges, four times the period */
static const int64_t frequency_edges[7] = {25, 30, 35, 40, 45, 50, 55};

/* Smoothing weights */
static const int64_t smooth_weights[5] = {1, 2, 3, 2, 1};

int64_t ngb_shift_right(int64_t value, int amount) {
  /* Right shift of a negative value is implementation defined in C, so floor it by hand */
  if (value >= 0) {
    return value >> amount;
  }
  return -((-(value + 1)) >> amount) - 1;
}

int64_t ngb_clamp(int64_t value, int64_t low, int64_t high) {
  if (value < low) {
    return low;
  }
  if (value > high) {
    return high;
  }
  return value;
}

static int64_t modulo(int64_t value, int64_t divisor) {
  int64_t result = value % divisor;
  return result < 0 ? result + divisor : result;
}

void ngb_cordic(int64_t x, int64_t y, int64_t *magnitude, uint32_t *angle) {
  int64_t z = 0;
  int i;

  /* Fold the left half plane */
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }

  /* Rotate toward the x axis */
  for (i = 0; i < 14; i++) {
    int64_t x_step = ngb_shift_right(x, i);
    int64_t y_step = ngb_shift_right(y, i);
    if (y >= 0) {
      x = x + y_step;
      y = y - x_step;
      z = z + cordic_steps[i];
    } else {
      x = x - y_step;
      y = y + x_step;
      z = z - cordic_steps[i];
    }
  }

  if (magnitude) {
    *magnitude = x;
  }
  if (angle) {
    *angle = (uint32_t)modulo(z, 65536);
  }
}

static int64_t border_pixel(const uint8_t *frame, int width, int height, int64_t y, int64_t x) {
  y = ngb_clamp(y, 0, height - 1);
  x = ngb_clamp(x, 0, width - 1);
  return frame[y * width + x];
}

void ngb_block_sums(const uint8_t *frame, int width, int height, int br, int bc,
                    ngb_sums_t *sums) {
  int64_t gxx = 0;
  int64_t gyy = 0;
  int64_t gxy = 0;
  int64_t pixel_sum = 0;
  int64_t square_sum = 0;
  int row;
  int col;

  for (row = 16 * br; row < 16 * br + 16; row++) {
    for (col = 16 * bc; col < 16 * bc + 16; col++) {
      /* Sobel with replicated border */
      int64_t up_left = border_pixel(frame, width, height, row - 1, col - 1);
      int64_t up = border_pixel(frame, width, height, row - 1, col);
      int64_t up_right = border_pixel(frame, width, height, row - 1, col + 1);
      int64_t left = border_pixel(frame, width, height, row, col - 1);
      int64_t right = border_pixel(frame, width, height, row, col + 1);
      int64_t down_left = border_pixel(frame, width, height, row + 1, col - 1);
      int64_t down = border_pixel(frame, width, height, row + 1, col);
      int64_t down_right = border_pixel(frame, width, height, row + 1, col + 1);
      int64_t pixel = border_pixel(frame, width, height, row, col);
      int64_t gx = up_right + 2 * right + down_right - up_left - 2 * left - down_left;
      int64_t gy = down_left + 2 * down + down_right - up_left - 2 * up - up_right;

      /* Accumulate */
      gxx += gx * gx;
      gyy += gy * gy;
      gxy += gx * gy;
      pixel_sum += pixel;
      square_sum += pixel * pixel;
    }
  }

  sums->gxx = (uint32_t)gxx;
  sums->gyy = (uint32_t)gyy;
  sums->gxy = (int32_t)gxy;
  sums->pixel_sum = (uint32_t)pixel_sum;
  sums->square_sum = (uint32_t)square_sum;
}

void ngb_block_vector(const ngb_sums_t *sums, int32_t *vx, int32_t *vy, uint32_t *t) {
  int64_t gxx = sums->gxx;
  int64_t gyy = sums->gyy;
  int64_t gxy = sums->gxy;

  *vx = (int32_t)ngb_shift_right(gxx - gyy, 10);
  *vy = (int32_t)ngb_shift_right(2 * gxy, 10);
  *t = (uint32_t)ngb_shift_right(gxx + gyy, 10);
}

uint32_t ngb_coherence_of_vector(int32_t vx, int32_t vy, uint32_t t) {
  int64_t magnitude;
  int64_t coherence;

  if (t == 0) {
    return 0;
  }
  ngb_cordic(vx, vy, &magnitude, NULL);
  coherence = (155 * magnitude) / (int64_t)t;
  return (uint32_t)(coherence > 255 ? 255 : coherence);
}

uint32_t ngb_coherence(const ngb_sums_t *sums) {
  int32_t vx;
  int32_t vy;
  uint32_t t;

  ngb_block_vector(sums, &vx, &vy, &t);
  return ngb_coherence_of_vector(vx, vy, t);
}

void ngb_smooth(const int32_t *vx, const int32_t *vy, int bw, int bh, int br, int bc, int64_t *sx,
                int64_t *sy) {
  int64_t sum_x = 0;
  int64_t sum_y = 0;
  int di;
  int dj;

  for (di = -2; di <= 2; di++) {
    for (dj = -2; dj <= 2; dj++) {
      int row = br + di;
      int col = bc + dj;
      int64_t weight = smooth_weights[di + 2] * smooth_weights[dj + 2];
      /* Leave out blocks outside the frame */
      if (row < 0 || row >= bh || col < 0 || col >= bw) {
        continue;
      }
      sum_x += weight * vx[row * bw + col];
      sum_y += weight * vy[row * bw + col];
    }
  }
  *sx = sum_x;
  *sy = sum_y;
}

int ngb_angle_bin(uint32_t angle) {
  return (int)(modulo((int64_t)angle + 34816, 65536) >> 12);
}

int ngb_orientation_bin(int64_t sx, int64_t sy) {
  uint32_t angle;

  if (sx == 0 && sy == 0) {
    return 0;
  }
  ngb_cordic(sx, sy, NULL, &angle);
  return ngb_angle_bin(angle);
}

uint32_t ngb_mean(uint32_t pixel_sum) {
  return (uint32_t)(((int64_t)pixel_sum + 128) >> 8);
}

uint32_t ngb_variance(uint32_t pixel_sum, uint32_t square_sum) {
  /* The difference is never negative for sums of real pixels */
  int64_t s1 = pixel_sum;
  int64_t s2 = square_sum;
  int64_t variance = ngb_shift_right(256 * s2 - s1 * s1, 16);
  return variance < 0 ? 0 : (uint32_t)variance;
}

int ngb_raw_foreground(uint32_t variance, uint32_t coherence, uint32_t variance_threshold,
                       uint32_t coherence_threshold) {
  return variance >= variance_threshold && coherence >= coherence_threshold;
}

static void morphology_step(const uint8_t *in, int bw, int bh, uint8_t *out, int dilate) {
  int row;
  int col;

  for (row = 0; row < bh; row++) {
    for (col = 0; col < bw; col++) {
      int any = 0;
      int all = 1;
      int dr;
      int dc;
      /* Scan the neighbourhood inside the frame */
      for (dr = -1; dr <= 1; dr++) {
        for (dc = -1; dc <= 1; dc++) {
          int r = row + dr;
          int c = col + dc;
          if (r < 0 || r >= bh || c < 0 || c >= bw) {
            continue;
          }
          if (in[r * bw + c]) {
            any = 1;
          } else {
            all = 0;
          }
        }
      }
      out[row * bw + col] = (uint8_t)(dilate ? any : all);
    }
  }
}

void ngb_dilate(const uint8_t *in, int bw, int bh, uint8_t *out) {
  morphology_step(in, bw, bh, out, 1);
}

void ngb_erode(const uint8_t *in, int bw, int bh, uint8_t *out) {
  morphology_step(in, bw, bh, out, 0);
}

void ngb_morphology(const uint8_t *raw, int bw, int bh, uint8_t *final_mask) {
  uint8_t first[NGB_MAX_BLOCKS];
  uint8_t second[NGB_MAX_BLOCKS];

  /* Close then open */
  ngb_dilate(raw, bw, bh, first);
  ngb_erode(first, bw, bh, second);
  ngb_erode(second, bw, bh, first);
  ngb_dilate(first, bw, bh, final_mask);
}

uint32_t ngb_gain(uint32_t variance, uint32_t target_deviation) {
  int64_t v = variance;
  int64_t m = 0;
  int64_t seed;
  int64_t a;
  int64_t b;
  int64_t y1;
  int64_t gain;
  int e;
  int found = 0;

  if (variance == 0) {
    return 255;
  }

  /* Pick the exponent that brings the variance into 256 to 1023 */
  for (e = -4; e <= 2; e++) {
    m = e <= 0 ? v << (-2 * e) : v >> (2 * e);
    if (m >= 256 && m <= 1023) {
      found = 1;
      break;
    }
  }
  /* A variance of 16384 or more has no exponent and cannot come from 8-bit pixels */
  if (!found) {
    return 0;
  }

  /* Seed and one Newton step */
  seed = gain_seeds[(m >> 4) - 16];
  a = seed * seed;
  b = (m * a) >> 16;
  y1 = ngb_shift_right(seed * (196608 - b), 17);
  gain = ngb_shift_right((int64_t)target_deviation * y1 + ((int64_t)1 << (10 + e)), 11 + e);
  return (uint32_t)ngb_clamp(gain, 0, 255);
}

void ngb_frequency_signature(const uint8_t *frame, int width, int height, int br, int bc,
                             int orientation_bin, uint32_t signature[NGB_SIGNATURE_LENGTH]) {
  int64_t cx = 16 * (int64_t)bc + 8;
  int64_t cy = 16 * (int64_t)br + 8;
  int64_t c = bin_cosine[orientation_bin & 15];
  int64_t s = bin_sine[orientation_bin & 15];
  int i;
  int j;

  for (i = 0; i < NGB_SIGNATURE_LENGTH; i++) {
    uint32_t sum = 0;
    for (j = 0; j < NGB_SIGNATURE_SAMPLES; j++) {
      int64_t u = i - 16;
      int64_t v = j - 8;
      int64_t x = ngb_clamp(ngb_shift_right(256 * cx + u * s + v * c + 128, 8), 0, width - 1);
      int64_t y = ngb_clamp(ngb_shift_right(256 * cy - u * c + v * s + 128, 8), 0, height - 1);
      sum += frame[y * width + x];
    }
    signature[i] = sum;
  }
}

int ngb_frequency_bin(const uint32_t signature[NGB_SIGNATURE_LENGTH]) {
  int64_t smoothed[NGB_SIGNATURE_LENGTH];
  int64_t count = 0;
  int64_t first = -1;
  int64_t last = -1;
  int64_t span;
  int bin = 0;
  int i;

  /* Smooth positions 1 to 30 */
  for (i = 1; i < NGB_SIGNATURE_LENGTH - 1; i++) {
    smoothed[i] = (int64_t)signature[i - 1] + 2 * (int64_t)signature[i] + signature[i + 1];
  }

  /* Find peaks at positions 2 to 29 */
  for (i = 2; i < NGB_SIGNATURE_LENGTH - 2; i++) {
    if (smoothed[i] > smoothed[i - 1] && smoothed[i] >= smoothed[i + 1]) {
      if (first < 0) {
        first = i;
      }
      last = i;
      count++;
    }
  }

  /* Check the mean period against 5 and 15 pixels */
  if (count < 2) {
    return NGB_FREQUENCY_FAILED;
  }
  span = last - first;
  if (4 * span < 20 * (count - 1) || 4 * span > 60 * (count - 1)) {
    return NGB_FREQUENCY_FAILED;
  }

  /* Count the edges below the period */
  for (i = 0; i < 7; i++) {
    if (4 * span >= frequency_edges[i] * (count - 1)) {
      bin++;
    }
  }
  return bin;
}

void ngb_fill_in(const uint8_t *foreground, const int8_t *measured, int bw, int bh,
                 uint32_t default_frequency, uint8_t *frequency) {
  ngb_fill_in_source(foreground, measured, bw, bh, default_frequency, frequency, NULL);
}

void ngb_fill_in_source(const uint8_t *foreground, const int8_t *measured, int bw, int bh,
                        uint32_t default_frequency, uint8_t *frequency, int8_t *source) {
  uint8_t valid[NGB_MAX_BLOCKS];
  uint8_t next_valid[NGB_MAX_BLOCKS];
  uint8_t bins[NGB_MAX_BLOCKS];
  uint8_t next_bins[NGB_MAX_BLOCKS];
  int blocks = bw * bh;
  int iteration;
  int b;

  /* Start from the measured bins */
  for (b = 0; b < blocks; b++) {
    valid[b] = (uint8_t)(foreground[b] && measured[b] >= 0);
    bins[b] = (uint8_t)(valid[b] ? measured[b] : 0);
    if (source) {
      source[b] = (int8_t)(foreground[b] ? (valid[b] ? 0 : NGB_FILL_IN_ITERATIONS + 1) : -1);
    }
  }

  /* Fill from valid neighbours as they were at the start of each iteration */
  for (iteration = 0; iteration < NGB_FILL_IN_ITERATIONS; iteration++) {
    memcpy(next_valid, valid, (size_t)blocks);
    memcpy(next_bins, bins, (size_t)blocks);
    for (b = 0; b < blocks; b++) {
      int row = b / bw;
      int col = b % bw;
      int64_t count = 0;
      int64_t sum = 0;
      int dr;
      int dc;
      if (!foreground[b] || valid[b]) {
        continue;
      }
      for (dr = -1; dr <= 1; dr++) {
        for (dc = -1; dc <= 1; dc++) {
          int r = row + dr;
          int c = col + dc;
          if ((dr == 0 && dc == 0) || r < 0 || r >= bh || c < 0 || c >= bw) {
            continue;
          }
          if (valid[r * bw + c]) {
            count++;
            sum += bins[r * bw + c];
          }
        }
      }
      if (count > 0) {
        next_bins[b] = (uint8_t)((2 * sum + count) / (2 * count));
        next_valid[b] = 1;
        if (source) {
          source[b] = (int8_t)(iteration + 1);
        }
      }
    }
    memcpy(valid, next_valid, (size_t)blocks);
    memcpy(bins, next_bins, (size_t)blocks);
  }

  /* Give the rest the default bin, background bin 0 */
  for (b = 0; b < blocks; b++) {
    if (!foreground[b]) {
      frequency[b] = 0;
    } else if (valid[b]) {
      frequency[b] = bins[b];
    } else {
      frequency[b] = (uint8_t)(default_frequency & 7);
    }
  }
}

void ngb_kernel_select(int orientation_bin, int *canonical_orientation, int *transform) {
  int k = orientation_bin & 15;

  if (k <= 4) {
    *canonical_orientation = k;
    *transform = 0;
  } else if (k <= 8) {
    *canonical_orientation = 8 - k;
    *transform = 1;
  } else if (k <= 12) {
    *canonical_orientation = k - 8;
    *transform = 2;
  } else {
    *canonical_orientation = 16 - k;
    *transform = 3;
  }
}

void ngb_canonical_coefficients(const uint8_t *kernel_bytes, int q,
                                int16_t coefficients[NGB_COEFFICIENTS]) {
  int i;

  for (i = 0; i < NGB_COEFFICIENTS; i++) {
    int word = i / 12;
    int lane = i % 12;
    int bit = 10 * lane;
    const uint8_t *base = kernel_bytes + 16 * (NGB_KERNEL_WORDS * q + word);
    uint32_t field = 0;
    int byte;
    /* Gather the three bytes that hold the 10-bit field */
    for (byte = 0; byte < 3 && bit / 8 + byte < 16; byte++) {
      field |= (uint32_t)base[bit / 8 + byte] << (8 * byte);
    }
    field = (field >> (bit % 8)) & 0x3FF;
    coefficients[i] = (int16_t)(field >= 512 ? (int32_t)field - 1024 : (int32_t)field);
  }
}

static void transform_offset(int t, int dr, int dc, int *sr, int *sc) {
  switch (t & 7) {
    case 0:
      *sr = dr;
      *sc = dc;
      break;
    case 1:
      *sr = dc;
      *sc = dr;
      break;
    case 2:
      *sr = dc;
      *sc = -dr;
      break;
    case 3:
      *sr = -dr;
      *sc = dc;
      break;
    case 4:
      *sr = -dr;
      *sc = -dc;
      break;
    case 5:
      *sr = -dc;
      *sc = -dr;
      break;
    case 6:
      *sr = -dc;
      *sc = dr;
      break;
    default:
      *sr = dr;
      *sc = -dc;
      break;
  }
}

/* Number of the canonical coefficient at window offset (dr, dc) under transform t. Sets
 * *mirrored when the offset is reached through its point-symmetric partner. */
static int canonical_number(int t, int dr, int dc, int *mirrored) {
  int sr;
  int sc;
  int s;

  transform_offset(t, dr, dc, &sr, &sc);
  s = 15 * (sr + 7) + (sc + 7);
  *mirrored = s > 112;
  return s > 112 ? 224 - s : s;
}

void ngb_transformed_kernel(const uint8_t *kernel_bytes, int q, int t,
                            int16_t coefficients[NGB_KERNEL_WINDOW]) {
  int16_t canonical[NGB_COEFFICIENTS];
  int dr;
  int dc;

  ngb_canonical_coefficients(kernel_bytes, q, canonical);
  for (dr = -NGB_KERNEL_RADIUS; dr <= NGB_KERNEL_RADIUS; dr++) {
    for (dc = -NGB_KERNEL_RADIUS; dc <= NGB_KERNEL_RADIUS; dc++) {
      int mirrored;
      int s = canonical_number(t, dr, dc, &mirrored);
      coefficients[(dr + 7) * 15 + (dc + 7)] = canonical[s];
    }
  }
}

void ngb_block_kernel(const uint8_t *kernel_bytes, int orientation_bin, int frequency_bin,
                      int16_t coefficients[NGB_KERNEL_WINDOW]) {
  int o;
  int t;

  ngb_kernel_select(orientation_bin, &o, &t);
  ngb_transformed_kernel(kernel_bytes, 8 * o + (frequency_bin & 7), t, coefficients);
}

void ngb_coefficient_file(const uint8_t *kernel_bytes, int q, int t,
                          int16_t file[NGB_COEFFICIENTS]) {
  int16_t window[NGB_KERNEL_WINDOW];

  ngb_transformed_kernel(kernel_bytes, q, t, window);
  memcpy(file, window, sizeof(int16_t) * NGB_COEFFICIENTS);
}

int32_t ngb_normalize(uint32_t pixel, uint32_t mean, uint32_t gain) {
  int64_t product = ((int64_t)pixel - (int64_t)mean) * (int64_t)gain;
  return (int32_t)ngb_clamp(ngb_shift_right(product + 16, 5), -128, 127);
}

int64_t ngb_correlate(const int8_t *normalized, int width, int height, int y, int x,
                      const int16_t coefficients[NGB_KERNEL_WINDOW]) {
  int64_t acc = 0;
  int dr;
  int dc;

  for (dr = -NGB_KERNEL_RADIUS; dr <= NGB_KERNEL_RADIUS; dr++) {
    int64_t row = ngb_clamp(y + dr, 0, height - 1);
    for (dc = -NGB_KERNEL_RADIUS; dc <= NGB_KERNEL_RADIUS; dc++) {
      int64_t col = ngb_clamp(x + dc, 0, width - 1);
      acc += (int64_t)coefficients[(dr + 7) * 15 + (dc + 7)] * normalized[row * width + col];
    }
  }
  return acc;
}

uint32_t ngb_output_pixel(int64_t acc, uint32_t output_shift, uint32_t output_offset) {
  int64_t r = acc;

  if (output_shift != 0) {
    r = ngb_shift_right(acc + ((int64_t)1 << (output_shift - 1)), (int)output_shift);
  }
  return (uint32_t)ngb_clamp(r + (int64_t)output_offset, 0, 255);
}

void ngb_blend_weights(int y, int x, int32_t weights[NGB_BLEND_TERMS]) {
  /* Measure the distances to the block centre in 32nds of a block */
  int32_t dy = 2 * (y % NGB_BLOCK_SIZE) - 15;
  int32_t dx = 2 * (x % NGB_BLOCK_SIZE) - 15;

  dy = dy < 0 ? -dy : dy;
  dx = dx < 0 ? -dx : dx;
  weights[NGB_BLEND_OWN] = (32 - dy) * (32 - dx);
  weights[NGB_BLEND_HORIZONTAL] = (32 - dy) * dx;
  weights[NGB_BLEND_VERTICAL] = dy * (32 - dx);
  weights[NGB_BLEND_DIAGONAL] = dy * dx;
}

void ngb_blend_blocks(const uint8_t *foreground, int bw, int bh, int y, int x,
                      int blocks[NGB_BLEND_TERMS]) {
  int br = y / NGB_BLOCK_SIZE;
  int bc = x / NGB_BLOCK_SIZE;
  int vertical_row = y % NGB_BLOCK_SIZE < 8 ? br - 1 : br + 1;
  int horizontal_col = x % NGB_BLOCK_SIZE < 8 ? bc - 1 : bc + 1;
  int rows[NGB_BLEND_TERMS];
  int cols[NGB_BLEND_TERMS];
  int own = br * bw + bc;
  int j;

  rows[NGB_BLEND_OWN] = br;
  cols[NGB_BLEND_OWN] = bc;
  rows[NGB_BLEND_HORIZONTAL] = br;
  cols[NGB_BLEND_HORIZONTAL] = horizontal_col;
  rows[NGB_BLEND_VERTICAL] = vertical_row;
  cols[NGB_BLEND_VERTICAL] = bc;
  rows[NGB_BLEND_DIAGONAL] = vertical_row;
  cols[NGB_BLEND_DIAGONAL] = horizontal_col;

  /* Give a neighbour outside the frame or in the background the own block's kernel */
  for (j = 0; j < NGB_BLEND_TERMS; j++) {
    int inside = rows[j] >= 0 && rows[j] < bh && cols[j] >= 0 && cols[j] < bw;
    blocks[j] = own;
    if (inside && foreground[rows[j] * bw + cols[j]]) {
      blocks[j] = rows[j] * bw + cols[j];
    }
  }
}

int64_t ngb_blend_sum(const int64_t acc[NGB_BLEND_TERMS],
                      const int32_t weights[NGB_BLEND_TERMS]) {
  int64_t sum = 0;
  int j;

  for (j = 0; j < NGB_BLEND_TERMS; j++) {
    sum += (int64_t)weights[j] * acc[j];
  }
  return sum;
}

uint32_t ngb_blend_output_pixel(int64_t sum, uint32_t output_shift, uint32_t output_offset) {
  /* The shift is at least 10, so the sum is always rounded */
  int shift = (int)output_shift + NGB_BLEND_WEIGHT_SHIFT;
  int64_t r = ngb_shift_right(sum + ((int64_t)1 << (shift - 1)), shift);
  return (uint32_t)ngb_clamp(r + (int64_t)output_offset, 0, 255);
}

int ngb_odd_sign(int orientation_bin) {
  int o;
  int t;

  /* Transforms 1 and 2 turn the canonical normal into the opposite of the bin's normal */
  ngb_kernel_select(orientation_bin, &o, &t);
  return (t == 1 || t == 2) ? -1 : 1;
}

void ngb_odd_canonical_coefficients(const uint8_t *odd_kernel_bytes, int q,
                                    int16_t coefficients[NGB_COEFFICIENTS]) {
  int s;

  /* Take the centre as 0, whatever coefficient 112 holds */
  ngb_canonical_coefficients(odd_kernel_bytes, q, coefficients);
  coefficients[NGB_COEFFICIENTS - 1] = 0;

  /* Read -512 as -511, so that every odd coefficient can be negated in 10 bits */
  for (s = 0; s < NGB_COEFFICIENTS - 1; s++) {
    if (coefficients[s] < -NGB_ODD_COEFFICIENT_MAX) {
      coefficients[s] = -NGB_ODD_COEFFICIENT_MAX;
    }
  }
}

void ngb_odd_transformed_kernel(const uint8_t *odd_kernel_bytes, int q, int t,
                                int16_t coefficients[NGB_KERNEL_WINDOW]) {
  int16_t canonical[NGB_COEFFICIENTS];
  int dr;
  int dc;

  ngb_odd_canonical_coefficients(odd_kernel_bytes, q, canonical);
  for (dr = -NGB_KERNEL_RADIUS; dr <= NGB_KERNEL_RADIUS; dr++) {
    for (dc = -NGB_KERNEL_RADIUS; dc <= NGB_KERNEL_RADIUS; dc++) {
      int mirrored;
      int s = canonical_number(t, dr, dc, &mirrored);
      /* Negate a coefficient reached through its mirror */
      coefficients[(dr + 7) * 15 + (dc + 7)] = (int16_t)(mirrored ? -canonical[s] : canonical[s]);
    }
  }
}

void ngb_odd_block_kernel(const uint8_t *odd_kernel_bytes, int orientation_bin,
                          int frequency_bin, int16_t coefficients[NGB_KERNEL_WINDOW]) {
  int o;
  int t;
  int sign = ngb_odd_sign(orientation_bin);
  int i;

  ngb_kernel_select(orientation_bin, &o, &t);
  ngb_odd_transformed_kernel(odd_kernel_bytes, 8 * o + (frequency_bin & 7), t, coefficients);
  for (i = 0; i < NGB_KERNEL_WINDOW; i++) {
    coefficients[i] = (int16_t)(sign * coefficients[i]);
  }
}

void ngb_odd_coefficient_file(const uint8_t *odd_kernel_bytes, int q, int t,
                              int16_t file[NGB_COEFFICIENTS]) {
  int16_t window[NGB_KERNEL_WINDOW];

  ngb_odd_transformed_kernel(odd_kernel_bytes, q, t, window);
  memcpy(file, window, sizeof(int16_t) * NGB_COEFFICIENTS);
}

int32_t ngb_odd_pixel(int64_t acc, uint32_t odd_shift) {
  int64_t r = acc;

  if (odd_shift != 0) {
    r = ngb_shift_right(acc + ((int64_t)1 << (odd_shift - 1)), (int)odd_shift);
  }
  return (int32_t)ngb_clamp(r, NGB_ODD_MIN, NGB_ODD_MAX);
}

int32_t ngb_blend_odd_sign(int term_bin, int own_bin) {
  int difference = (term_bin & 15) - (own_bin & 15);

  return (difference > 8 || difference < -8) ? -1 : 1;
}

int64_t ngb_blend_odd_sum(const int64_t acc[NGB_BLEND_TERMS],
                          const int32_t weights[NGB_BLEND_TERMS],
                          const int32_t signs[NGB_BLEND_TERMS]) {
  int64_t sum = 0;
  int j;

  for (j = 0; j < NGB_BLEND_TERMS; j++) {
    sum += (int64_t)signs[j] * weights[j] * acc[j];
  }
  return sum;
}

int32_t ngb_blend_odd_pixel(int64_t sum, uint32_t odd_shift) {
  int shift = (int)odd_shift + NGB_BLEND_WEIGHT_SHIFT;
  int64_t r = ngb_shift_right(sum + ((int64_t)1 << (shift - 1)), shift);
  return (int32_t)ngb_clamp(r, NGB_ODD_MIN, NGB_ODD_MAX);
}

uint32_t ngb_record(int orientation_bin, int frequency_bin, int foreground, uint32_t coherence,
                    uint32_t mean, uint32_t gain) {
  return ((uint32_t)(orientation_bin & 15) << NGB_RECORD_ORIENTATION_SHIFT) |
         ((uint32_t)(frequency_bin & 7) << NGB_RECORD_FREQUENCY_SHIFT) |
         ((uint32_t)(foreground ? 1 : 0) << NGB_RECORD_FOREGROUND_SHIFT) |
         ((coherence & 255) << NGB_RECORD_COHERENCE_SHIFT) |
         ((mean & 255) << NGB_RECORD_MEAN_SHIFT) | ((gain & 255) << NGB_RECORD_GAIN_SHIFT);
}

/* Working state of one job: the traced values of every block, then the filter inputs */
typedef struct {
  ngb_trace_t values;
  int16_t kernel[NGB_MAX_BLOCKS][NGB_KERNEL_WINDOW];
  int16_t odd_kernel[NGB_MAX_BLOCKS][NGB_KERNEL_WINDOW];
  int8_t normalized[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
} job_state_t;

static int size_valid(uint32_t size, uint32_t low, uint32_t high) {
  return size >= low && size <= high && size % NGB_BLOCK_SIZE == 0;
}

int ngb_run_job(const ngb_config_t *config, const uint8_t *frame, const uint8_t *kernel_bytes,
                uint32_t *records, uint8_t *image, ngb_trace_t *trace) {
  ngb_config_t even_only = *config;

  even_only.quad = 0;
  return ngb_run_quad_job(&even_only, frame, kernel_bytes, NULL, records, image, NULL, NULL,
                          trace);
}

int ngb_run_quad_job(const ngb_config_t *config, const uint8_t *frame,
                     const uint8_t *kernel_bytes, const uint8_t *odd_kernel_bytes,
                     uint32_t *records, uint8_t *image, uint8_t *odd_image, int64_t *odd_sums,
                     ngb_trace_t *trace) {
  /* Take the register field bits */
  uint32_t width = config->width & 0x1FF;
  uint32_t height = config->height & 0x1FF;
  uint32_t variance_threshold = config->variance_threshold & 0xFFFF;
  uint32_t coherence_threshold = config->coherence_threshold & 0xFF;
  uint32_t target_deviation = config->target_deviation & 0xFF;
  uint32_t default_frequency = config->default_frequency & 0x7;
  uint32_t output_shift = config->output_shift & 0x1F;
  uint32_t output_offset = config->output_offset & 0xFF;
  uint32_t fill_value = config->fill_value & 0xFF;
  uint32_t blend = config->blend & 0x1;
  uint32_t quad = config->quad & 0x1;
  uint32_t odd_shift = config->odd_shift & 0x1F;
  job_state_t *state;
  ngb_trace_t *values;
  int w;
  int h;
  int bw;
  int bh;
  int blocks;
  int b;
  int y;
  int x;

  if (!size_valid(width, NGB_MIN_WIDTH, NGB_MAX_WIDTH) ||
      !size_valid(height, NGB_MIN_HEIGHT, NGB_MAX_HEIGHT)) {
    return NGB_ERROR_SIZE;
  }
  if (quad && (!odd_kernel_bytes || !odd_image)) {
    return -1;
  }
  w = (int)width;
  h = (int)height;
  bw = w / NGB_BLOCK_SIZE;
  bh = h / NGB_BLOCK_SIZE;
  blocks = bw * bh;

  state = (job_state_t *)calloc(1, sizeof(job_state_t));
  if (!state) {
    return -1;
  }
  values = &state->values;

  /* Pass 1 sums, vector, coherence, mean, variance and gain */
  for (b = 0; b < blocks; b++) {
    ngb_block_sums(frame, w, h, b / bw, b % bw, &values->sums[b]);
    ngb_block_vector(&values->sums[b], &values->vx[b], &values->vy[b], &values->t[b]);
    values->coherence[b] = ngb_coherence_of_vector(values->vx[b], values->vy[b], values->t[b]);
    values->mean[b] = ngb_mean(values->sums[b].pixel_sum);
    values->variance[b] = ngb_variance(values->sums[b].pixel_sum, values->sums[b].square_sum);
    values->gain[b] = ngb_gain(values->variance[b], target_deviation);
    values->raw_mask[b] = (uint8_t)ngb_raw_foreground(values->variance[b], values->coherence[b],
                                                      variance_threshold, coherence_threshold);
  }

  /* Smooth and bin the orientation */
  for (b = 0; b < blocks; b++) {
    ngb_smooth(values->vx, values->vy, bw, bh, b / bw, b % bw, &values->sx[b], &values->sy[b]);
    values->orientation[b] = (uint8_t)ngb_orientation_bin(values->sx[b], values->sy[b]);
  }

  /* Close and open the mask */
  ngb_morphology(values->raw_mask, bw, bh, values->final_mask);

  /* Pass 2 over foreground blocks, then fill-in */
  for (b = 0; b < blocks; b++) {
    if (!values->final_mask[b]) {
      values->measured_frequency[b] = NGB_FREQUENCY_NOT_VISITED;
      continue;
    }
    ngb_frequency_signature(frame, w, h, b / bw, b % bw, values->orientation[b],
                            values->signature[b]);
    values->measured_frequency[b] = (int8_t)ngb_frequency_bin(values->signature[b]);
  }
  ngb_fill_in(values->final_mask, values->measured_frequency, bw, bh, default_frequency,
              values->frequency);

  /* Write the records */
  for (b = 0; b < blocks; b++) {
    records[b] = ngb_record(values->orientation[b], values->frequency[b], values->final_mask[b],
                            values->coherence[b], values->mean[b], values->gain[b]);
  }

  /* Normalize every pixel with its own block */
  for (y = 0; y < h; y++) {
    for (x = 0; x < w; x++) {
      int block = (y / 16) * bw + x / 16;
      state->normalized[y * w + x] =
          (int8_t)ngb_normalize(frame[y * w + x], values->mean[block], values->gain[block]);
    }
  }

  /* Choose each foreground block's kernels */
  for (b = 0; b < blocks; b++) {
    if (values->final_mask[b]) {
      ngb_block_kernel(kernel_bytes, values->orientation[b], values->frequency[b],
                       state->kernel[b]);
      if (quad) {
        ngb_odd_block_kernel(odd_kernel_bytes, values->orientation[b], values->frequency[b],
                             state->odd_kernel[b]);
      }
    }
  }

  /* Filter pass 3 */
  for (y = 0; y < h; y++) {
    for (x = 0; x < w; x++) {
      int block = (y / 16) * bw + x / 16;
      int64_t odd_sum = 0;
      int32_t odd = 0;
      if (!values->final_mask[block]) {
        image[y * w + x] = (uint8_t)fill_value;
      } else if (!blend) {
        int64_t acc = ngb_correlate(state->normalized, w, h, y, x, state->kernel[block]);
        image[y * w + x] = (uint8_t)ngb_output_pixel(acc, output_shift, output_offset);
        if (quad) {
          odd_sum = ngb_correlate(state->normalized, w, h, y, x, state->odd_kernel[block]);
          odd = ngb_odd_pixel(odd_sum, odd_shift);
        }
      } else {
        int blocks[NGB_BLEND_TERMS];
        int32_t weights[NGB_BLEND_TERMS];
        int64_t acc[NGB_BLEND_TERMS];
        int j;
        /* Sum all four terms, equal kernels included */
        ngb_blend_blocks(values->final_mask, bw, bh, y, x, blocks);
        ngb_blend_weights(y, x, weights);
        for (j = 0; j < NGB_BLEND_TERMS; j++) {
          acc[j] = ngb_correlate(state->normalized, w, h, y, x, state->kernel[blocks[j]]);
        }
        image[y * w + x] = (uint8_t)ngb_blend_output_pixel(ngb_blend_sum(acc, weights),
                                                           output_shift, output_offset);
        if (quad) {
          int32_t signs[NGB_BLEND_TERMS];
          /* A substituted term carries the own block, so its bin and sign follow */
          for (j = 0; j < NGB_BLEND_TERMS; j++) {
            acc[j] = ngb_correlate(state->normalized, w, h, y, x, state->odd_kernel[blocks[j]]);
            signs[j] =
                ngb_blend_odd_sign(values->orientation[blocks[j]], values->orientation[block]);
          }
          odd_sum = ngb_blend_odd_sum(acc, weights, signs);
          odd = ngb_blend_odd_pixel(odd_sum, odd_shift);
        }
      }
      if (odd_image) {
        odd_image[y * w + x] = (uint8_t)(odd & 0xFF);
      }
      if (odd_sums) {
        odd_sums[y * w + x] = odd_sum;
      }
    }
  }

  /* Copy the intermediate values */
  if (trace) {
    values->block_width = bw;
    values->block_height = bh;
    memcpy(values->records, records, sizeof(uint32_t) * (size_t)blocks);
    memcpy(trace, values, sizeof(*trace));
  }

  free(state);
  return NGB_OK;
}

int ngb_bit_row_bytes(int width) {
  return 8 * ((width + NGB_THIN_WORD_PIXELS - 1) / NGB_THIN_WORD_PIXELS);
}

uint32_t ngb_thin_pass_bound(int width, int height) {
  int words = (width + NGB_THIN_WORD_PIXELS - 1) / NGB_THIN_WORD_PIXELS;
  return (uint32_t)(height * (words + 1) + NGB_THIN_PASS_OVERHEAD);
}

void ngb_binarize(const uint8_t *image, const uint8_t *final_mask, int width, int height,
                  uint32_t threshold, uint32_t polarity, uint8_t *binary) {
  int bw = (width + NGB_BLOCK_SIZE - 1) / NGB_BLOCK_SIZE;
  uint32_t level = threshold & 0xFF;
  int y;
  int x;

  for (y = 0; y < height; y++) {
    for (x = 0; x < width; x++) {
      uint32_t e = image[y * width + x];
      int foreground = final_mask[(y / NGB_BLOCK_SIZE) * bw + x / NGB_BLOCK_SIZE] != 0;
      int ridge = (polarity & 1) ? e > level : e < level;
      binary[y * width + x] = (uint8_t)(foreground && ridge);
    }
  }
}

/* Pixel of an image, 0 outside the frame */
static int bit_at(const uint8_t *pixels, int width, int height, int y, int x) {
  if (y < 0 || y >= height || x < 0 || x >= width) {
    return 0;
  }
  return pixels[y * width + x] != 0;
}

int ngb_thin_subiteration(uint8_t *pixels, int width, int height, int subiteration) {
  /* Neighbour offsets P2 to P9: N, NE, E, SE, S, SW, W, NW */
  static const int row_step[8] = {-1, -1, 0, 1, 1, 1, 0, -1};
  static const int column_step[8] = {0, 1, 1, 1, 0, -1, -1, -1};
  uint8_t *old;
  int removed = 0;
  int y;
  int x;

  /* Decide every pixel from the image at the start */
  old = (uint8_t *)malloc((size_t)width * (size_t)height);
  if (!old) {
    return -1;
  }
  memcpy(old, pixels, (size_t)width * (size_t)height);
  for (y = 0; y < height; y++) {
    for (x = 0; x < width; x++) {
      int p[10];
      int neighbours = 0;
      int steps = 0;
      int k;
      int keep;

      if (!old[y * width + x]) {
        continue;
      }
      for (k = 0; k < 8; k++) {
        p[k + 2] = bit_at(old, width, height, y + row_step[k], x + column_step[k]);
        neighbours += p[k + 2];
      }
      for (k = 2; k <= 9; k++) {
        int next = k == 9 ? p[2] : p[k + 1];
        steps += !p[k] && next;
      }
      if (subiteration == 0) {
        keep = (p[2] && p[4] && p[6]) || (p[4] && p[6] && p[8]);
      } else {
        keep = (p[2] && p[4] && p[8]) || (p[2] && p[6] && p[8]);
      }
      if (neighbours >= 2 && neighbours <= 6 && steps == 1 && !keep) {
        pixels[y * width + x] = 0;
        removed++;
      }
    }
  }
  free(old);
  return removed;
}

ngb_thin_status_t ngb_thin(uint8_t *pixels, int width, int height, uint32_t max_iterations) {
  ngb_thin_status_t status;
  uint32_t limit = max_iterations & NGB_THIN_MAX_ITERATIONS;
  uint32_t run = 0;

  status.iterations = 0;
  status.converged = 0;
  while (run < limit) {
    int removed = ngb_thin_subiteration(pixels, width, height, 0);
    removed += ngb_thin_subiteration(pixels, width, height, 1);
    run++;
    if (removed == 0) {
      status.converged = 1;
      break;
    }
    status.iterations++;
  }

  /* Two read-only passes without iterations, else a read-out pass after them */
  status.passes = limit == 0 ? 2 : 2 * run + 1;
  return status;
}

void ngb_pack_bits(const uint8_t *pixels, int width, int height, uint8_t *bytes) {
  int row_bytes = ngb_bit_row_bytes(width);
  int y;
  int x;

  memset(bytes, 0, (size_t)row_bytes * (size_t)height);
  for (y = 0; y < height; y++) {
    for (x = 0; x < width; x++) {
      if (pixels[y * width + x]) {
        bytes[y * row_bytes + x / 8] |= (uint8_t)(1u << (x % 8));
      }
    }
  }
}

int ngb_run_thin_job(const ngb_config_t *config, const uint8_t *frame, const uint8_t *kernel_bytes,
                     const uint8_t *odd_kernel_bytes, uint32_t *records, uint8_t *image,
                     uint8_t *odd_image, int64_t *odd_sums, uint8_t *binary_bytes,
                     uint8_t *skeleton_bytes, ngb_thin_status_t *status, ngb_trace_t *trace) {
  ngb_trace_t *values = trace;
  uint8_t *pixels;
  ngb_thin_status_t result = {0, 0, 0};
  size_t image_bytes;
  int w;
  int h;
  int code;

  /* Run the job, keeping the final mask */
  if (!values) {
    values = (ngb_trace_t *)calloc(1, sizeof(ngb_trace_t));
    if (!values) {
      return -1;
    }
  }
  code = ngb_run_quad_job(config, frame, kernel_bytes, odd_kernel_bytes, records, image,
                          odd_image, odd_sums, values);
  w = (int)(config->width & 0x1FF);
  h = (int)(config->height & 0x1FF);
  image_bytes = code == NGB_OK ? (size_t)ngb_bit_row_bytes(w) * (size_t)h : 0;

  /* Fill the outputs of a job with THIN clear or a failed job with 0 */
  if (binary_bytes && image_bytes) {
    memset(binary_bytes, 0, image_bytes);
  }
  if (skeleton_bytes && image_bytes) {
    memset(skeleton_bytes, 0, image_bytes);
  }

  /* Binarize, pack, thin and pack again */
  if (code == NGB_OK && (config->thin & 1)) {
    pixels = (uint8_t *)malloc((size_t)w * (size_t)h);
    if (!pixels) {
      code = -1;
    } else {
      ngb_binarize(image, values->final_mask, w, h, config->thin_threshold,
                   config->thin_polarity, pixels);
      if (binary_bytes) {
        ngb_pack_bits(pixels, w, h, binary_bytes);
      }
      result = ngb_thin(pixels, w, h, config->thin_max_iterations);
      if (skeleton_bytes) {
        ngb_pack_bits(pixels, w, h, skeleton_bytes);
      }
      free(pixels);
    }
  }
  if (status) {
    *status = result;
  }
  if (values != trace) {
    free(values);
  }
  return code;
}
