/* Ningbo-GFB model DPI-C wrapper */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ngb_model.h"
#include "svdpi.h"

#ifdef __cplusplus
#define NGB_DPI extern "C"
#else
#define NGB_DPI
#endif

/* Intermediate values of the last job call */
static ngb_trace_t *last_trace;

static int open_length(const svOpenArrayHandle handle) {
  return svDimensions(handle) == 1 ? svSize(handle, 1) : -1;
}

static void *open_element(const svOpenArrayHandle handle, int index) {
  return svGetArrElemPtr1(handle, svLow(handle, 1) + index);
}

/* Check an open array against the length the call needs */
static int check_length(const char *function, const char *name, const svOpenArrayHandle handle,
                        int needed) {
  int length = open_length(handle);
  if (length < needed) {
    fprintf(stderr, "%s: %s holds %d elements, needs %d\n", function, name, length, needed);
    return 0;
  }
  return 1;
}

static void copy_bytes_in(const svOpenArrayHandle handle, uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) {
    bytes[i] = *(const uint8_t *)open_element(handle, i);
  }
}

/* Job registers of a DPI call */
static ngb_config_t make_config(unsigned int width, unsigned int height,
                                unsigned int variance_threshold, unsigned int coherence_threshold,
                                unsigned int target_deviation, unsigned int default_frequency,
                                unsigned int output_shift, unsigned int output_offset,
                                unsigned int fill_value, unsigned int blend, unsigned int quad,
                                unsigned int odd_shift, unsigned int thin,
                                unsigned int thin_threshold, unsigned int thin_polarity,
                                unsigned int thin_max_iterations) {
  ngb_config_t config;
  config.width = width;
  config.height = height;
  config.variance_threshold = variance_threshold;
  config.coherence_threshold = coherence_threshold;
  config.target_deviation = target_deviation;
  config.default_frequency = default_frequency;
  config.output_shift = output_shift;
  config.output_offset = output_offset;
  config.fill_value = fill_value;
  config.blend = blend;
  config.quad = quad;
  config.odd_shift = odd_shift;
  config.thin = thin;
  config.thin_threshold = thin_threshold;
  config.thin_polarity = thin_polarity;
  config.thin_max_iterations = thin_max_iterations;
  return config;
}

/* Bit images, status and size of the last job of any of the three job calls */
#define BIT_IMAGE_BYTES (NGB_MAX_HEIGHT * NGB_MAX_WIDTH / 8)
static uint8_t staged_binary[BIT_IMAGE_BYTES];
static uint8_t staged_skeleton[BIT_IMAGE_BYTES];
static ngb_thin_status_t staged_thin_status;
static int staged_bit_bytes;

/* Run the whole job and keep its bit images */
static int run_staged_job(const ngb_config_t *config, const uint8_t *frame,
                          const uint8_t *kernel_bytes, const uint8_t *odd_kernel_bytes,
                          uint32_t *records, uint8_t *image, uint8_t *odd_image,
                          int64_t *odd_sums) {
  int status;

  memset(staged_binary, 0, sizeof(staged_binary));
  memset(staged_skeleton, 0, sizeof(staged_skeleton));
  staged_bit_bytes = 0;
  status = ngb_run_thin_job(config, frame, kernel_bytes, odd_kernel_bytes, records, image,
                            odd_image, odd_sums, staged_binary, staged_skeleton,
                            &staged_thin_status, last_trace);
  if (status != NGB_OK) {
    memset(&staged_thin_status, 0, sizeof(staged_thin_status));
  } else if (config->thin & 1) {
    staged_bit_bytes = ngb_bit_row_bytes((int)(config->width & 0x1FF)) *
                       (int)(config->height & 0x1FF);
  }
  return status;
}

/* Odd kernels of the element-wise calls, and the odd image and odd sums of the last job */
static uint8_t staged_odd_kernels[NGB_KERNEL_BYTES];
static uint8_t staged_odd_image[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
static int64_t staged_odd_sums[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];

/* Run a job on open arrays. odd_kernels and odd_image may be NULL, and the staged odd kernels
 * are used then. The odd image and sums of the job are kept for ngb_dpi_get_odd_byte and
 * ngb_dpi_trace_odd_sum. */
static int run_open_job(const char *function, const ngb_config_t *config,
                        const svOpenArrayHandle frame, const svOpenArrayHandle kernels,
                        const svOpenArrayHandle odd_kernels, const svOpenArrayHandle records,
                        const svOpenArrayHandle image, const svOpenArrayHandle odd_image) {
  uint8_t *frame_bytes;
  uint8_t *image_bytes;
  uint8_t kernel_bytes[NGB_KERNEL_BYTES];
  uint8_t odd_kernel_bytes[NGB_KERNEL_BYTES];
  uint32_t record_words[NGB_MAX_BLOCKS];
  unsigned int width = config->width & 0x1FF;
  unsigned int height = config->height & 0x1FF;
  int pixels;
  int blocks;
  int status;
  int i;

  /* Check the array sizes against the register field bits */
  pixels = (int)(width * height);
  blocks = (int)((width / 16) * (height / 16));
  if (!check_length(function, "kernels", kernels, NGB_KERNEL_BYTES)) {
    return -1;
  }
  if (odd_kernels && !check_length(function, "odd_kernels", odd_kernels, NGB_KERNEL_BYTES)) {
    return -1;
  }
  if (!last_trace) {
    last_trace = (ngb_trace_t *)calloc(1, sizeof(ngb_trace_t));
  }
  frame_bytes = (uint8_t *)calloc((size_t)pixels + 1, 1);
  image_bytes = (uint8_t *)calloc((size_t)pixels + 1, 1);
  if (!last_trace || !frame_bytes || !image_bytes) {
    free(frame_bytes);
    free(image_bytes);
    return -1;
  }

  /* Run the job */
  copy_bytes_in(kernels, kernel_bytes, NGB_KERNEL_BYTES);
  if (odd_kernels) {
    copy_bytes_in(odd_kernels, odd_kernel_bytes, NGB_KERNEL_BYTES);
  } else {
    memcpy(odd_kernel_bytes, staged_odd_kernels, NGB_KERNEL_BYTES);
  }
  status = NGB_ERROR_SIZE;
  if (open_length(frame) >= pixels) {
    copy_bytes_in(frame, frame_bytes, pixels);
    status = run_staged_job(config, frame_bytes, kernel_bytes, odd_kernel_bytes, record_words,
                            image_bytes, staged_odd_image, staged_odd_sums);
  }

  /* Return the records and the images */
  if (status == NGB_OK) {
    if (!check_length(function, "records", records, blocks) ||
        !check_length(function, "image", image, pixels) ||
        (odd_image && !check_length(function, "odd_image", odd_image, pixels))) {
      status = -1;
    } else {
      for (i = 0; i < blocks; i++) {
        *(uint32_t *)open_element(records, i) = record_words[i];
      }
      for (i = 0; i < pixels; i++) {
        *(uint8_t *)open_element(image, i) = image_bytes[i];
      }
      for (i = 0; odd_image && i < pixels; i++) {
        *(uint8_t *)open_element(odd_image, i) = staged_odd_image[i];
      }
    }
  } else if (status == NGB_ERROR_SIZE && open_length(frame) < pixels &&
             width >= NGB_MIN_WIDTH) {
    check_length(function, "frame", frame, pixels);
  }
  free(frame_bytes);
  free(image_bytes);
  return status;
}

NGB_DPI int ngb_dpi_run_job(unsigned int width, unsigned int height,
                            unsigned int variance_threshold, unsigned int coherence_threshold,
                            unsigned int target_deviation, unsigned int default_frequency,
                            unsigned int output_shift, unsigned int output_offset,
                            unsigned int fill_value, const svOpenArrayHandle frame,
                            const svOpenArrayHandle kernels, const svOpenArrayHandle records,
                            const svOpenArrayHandle image, unsigned int blend, unsigned int quad,
                            unsigned int odd_shift, unsigned int thin,
                            unsigned int thin_threshold, unsigned int thin_polarity,
                            unsigned int thin_max_iterations) {
  ngb_config_t config =
      make_config(width, height, variance_threshold, coherence_threshold, target_deviation,
                  default_frequency, output_shift, output_offset, fill_value, blend, quad,
                  odd_shift, thin, thin_threshold, thin_polarity, thin_max_iterations);
  return run_open_job("ngb_dpi_run_job", &config, frame, kernels, NULL, records, image, NULL);
}

NGB_DPI int ngb_dpi_run_quad_job(unsigned int width, unsigned int height,
                                 unsigned int variance_threshold,
                                 unsigned int coherence_threshold, unsigned int target_deviation,
                                 unsigned int default_frequency, unsigned int output_shift,
                                 unsigned int output_offset, unsigned int fill_value,
                                 const svOpenArrayHandle frame, const svOpenArrayHandle kernels,
                                 const svOpenArrayHandle odd_kernels,
                                 const svOpenArrayHandle records, const svOpenArrayHandle image,
                                 const svOpenArrayHandle odd_image, unsigned int blend,
                                 unsigned int odd_shift, unsigned int thin,
                                 unsigned int thin_threshold, unsigned int thin_polarity,
                                 unsigned int thin_max_iterations) {
  ngb_config_t config =
      make_config(width, height, variance_threshold, coherence_threshold, target_deviation,
                  default_frequency, output_shift, output_offset, fill_value, blend, 1,
                  odd_shift, thin, thin_threshold, thin_polarity, thin_max_iterations);
  return run_open_job("ngb_dpi_run_quad_job", &config, frame, kernels, odd_kernels, records,
                      image, odd_image);
}

NGB_DPI void ngb_dpi_trace_block(int block, unsigned int *gxx, unsigned int *gyy, int *gxy,
                                 unsigned int *pixel_sum, unsigned int *square_sum, int *vx,
                                 int *vy, unsigned int *t, long long *sx, long long *sy,
                                 unsigned char *raw_mask, signed char *measured_frequency) {
  const ngb_trace_t *trace = last_trace;
  if (!trace || block < 0 || block >= NGB_MAX_BLOCKS) {
    fprintf(stderr, "ngb_dpi_trace_block: no job run or block %d out of range\n", block);
    return;
  }
  *gxx = trace->sums[block].gxx;
  *gyy = trace->sums[block].gyy;
  *gxy = trace->sums[block].gxy;
  *pixel_sum = trace->sums[block].pixel_sum;
  *square_sum = trace->sums[block].square_sum;
  *vx = trace->vx[block];
  *vy = trace->vy[block];
  *t = trace->t[block];
  *sx = trace->sx[block];
  *sy = trace->sy[block];
  *raw_mask = trace->raw_mask[block];
  *measured_frequency = trace->measured_frequency[block];
}

NGB_DPI void ngb_dpi_trace_signature(int block, const svOpenArrayHandle signature) {
  int i;
  if (!last_trace || block < 0 || block >= NGB_MAX_BLOCKS ||
      !check_length("ngb_dpi_trace_signature", "signature", signature, NGB_SIGNATURE_LENGTH)) {
    return;
  }
  for (i = 0; i < NGB_SIGNATURE_LENGTH; i++) {
    *(uint32_t *)open_element(signature, i) = last_trace->signature[block][i];
  }
}

NGB_DPI void ngb_dpi_cordic(long long x, long long y, long long *magnitude, unsigned int *angle) {
  int64_t m;
  uint32_t z;
  ngb_cordic(x, y, &m, &z);
  *magnitude = m;
  *angle = z;
}

NGB_DPI void ngb_dpi_block_sums(const svOpenArrayHandle frame, int width, int height, int br,
                                int bc, unsigned int *gxx, unsigned int *gyy, int *gxy,
                                unsigned int *pixel_sum, unsigned int *square_sum) {
  ngb_sums_t sums;
  uint8_t *bytes;
  if (width <= 0 || height <= 0 ||
      !check_length("ngb_dpi_block_sums", "frame", frame, width * height)) {
    return;
  }
  bytes = (uint8_t *)malloc((size_t)(width * height));
  if (!bytes) {
    return;
  }
  copy_bytes_in(frame, bytes, width * height);
  ngb_block_sums(bytes, width, height, br, bc, &sums);
  free(bytes);
  *gxx = sums.gxx;
  *gyy = sums.gyy;
  *gxy = sums.gxy;
  *pixel_sum = sums.pixel_sum;
  *square_sum = sums.square_sum;
}

NGB_DPI void ngb_dpi_block_vector(unsigned int gxx, unsigned int gyy, int gxy, int *vx, int *vy,
                                  unsigned int *t) {
  ngb_sums_t sums;
  int32_t x;
  int32_t y;
  uint32_t total;
  memset(&sums, 0, sizeof(sums));
  sums.gxx = gxx;
  sums.gyy = gyy;
  sums.gxy = gxy;
  ngb_block_vector(&sums, &x, &y, &total);
  *vx = x;
  *vy = y;
  *t = total;
}

NGB_DPI unsigned int ngb_dpi_coherence(unsigned int gxx, unsigned int gyy, int gxy) {
  ngb_sums_t sums;
  memset(&sums, 0, sizeof(sums));
  sums.gxx = gxx;
  sums.gyy = gyy;
  sums.gxy = gxy;
  return ngb_coherence(&sums);
}

NGB_DPI unsigned int ngb_dpi_coherence_of_vector(int vx, int vy, unsigned int t) {
  return ngb_coherence_of_vector(vx, vy, t);
}

NGB_DPI void ngb_dpi_smooth(const svOpenArrayHandle vx, const svOpenArrayHandle vy, int bw, int bh,
                            int br, int bc, long long *sx, long long *sy) {
  int32_t x[NGB_MAX_BLOCKS];
  int32_t y[NGB_MAX_BLOCKS];
  int64_t sum_x;
  int64_t sum_y;
  int i;
  if (bw <= 0 || bh <= 0 || bw * bh > NGB_MAX_BLOCKS ||
      !check_length("ngb_dpi_smooth", "vx", vx, bw * bh) ||
      !check_length("ngb_dpi_smooth", "vy", vy, bw * bh)) {
    return;
  }
  for (i = 0; i < bw * bh; i++) {
    x[i] = *(const int32_t *)open_element(vx, i);
    y[i] = *(const int32_t *)open_element(vy, i);
  }
  ngb_smooth(x, y, bw, bh, br, bc, &sum_x, &sum_y);
  *sx = sum_x;
  *sy = sum_y;
}

NGB_DPI int ngb_dpi_orientation_bin(long long sx, long long sy) {
  return ngb_orientation_bin(sx, sy);
}

NGB_DPI unsigned int ngb_dpi_mean(unsigned int pixel_sum) {
  return ngb_mean(pixel_sum);
}

NGB_DPI unsigned int ngb_dpi_variance(unsigned int pixel_sum, unsigned int square_sum) {
  return ngb_variance(pixel_sum, square_sum);
}

NGB_DPI unsigned int ngb_dpi_gain(unsigned int variance, unsigned int target_deviation) {
  return ngb_gain(variance, target_deviation);
}

NGB_DPI void ngb_dpi_morphology(const svOpenArrayHandle raw, int bw, int bh,
                                const svOpenArrayHandle final_mask) {
  uint8_t in[NGB_MAX_BLOCKS];
  uint8_t out[NGB_MAX_BLOCKS];
  int i;
  if (bw <= 0 || bh <= 0 || bw * bh > NGB_MAX_BLOCKS ||
      !check_length("ngb_dpi_morphology", "raw", raw, bw * bh) ||
      !check_length("ngb_dpi_morphology", "final_mask", final_mask, bw * bh)) {
    return;
  }
  for (i = 0; i < bw * bh; i++) {
    in[i] = (uint8_t)(*(const uint8_t *)open_element(raw, i) != 0);
  }
  ngb_morphology(in, bw, bh, out);
  for (i = 0; i < bw * bh; i++) {
    *(uint8_t *)open_element(final_mask, i) = out[i];
  }
}

NGB_DPI int ngb_dpi_block_frequency(const svOpenArrayHandle frame, int width, int height, int br,
                                    int bc, int orientation_bin,
                                    const svOpenArrayHandle signature) {
  uint32_t values[NGB_SIGNATURE_LENGTH];
  uint8_t *bytes;
  int i;
  if (width <= 0 || height <= 0 ||
      !check_length("ngb_dpi_block_frequency", "frame", frame, width * height) ||
      !check_length("ngb_dpi_block_frequency", "signature", signature, NGB_SIGNATURE_LENGTH)) {
    return -2;
  }
  bytes = (uint8_t *)malloc((size_t)(width * height));
  if (!bytes) {
    return -2;
  }
  copy_bytes_in(frame, bytes, width * height);
  ngb_frequency_signature(bytes, width, height, br, bc, orientation_bin, values);
  free(bytes);
  for (i = 0; i < NGB_SIGNATURE_LENGTH; i++) {
    *(uint32_t *)open_element(signature, i) = values[i];
  }
  return ngb_frequency_bin(values);
}

NGB_DPI int ngb_dpi_frequency_bin(const svOpenArrayHandle signature) {
  uint32_t values[NGB_SIGNATURE_LENGTH];
  int i;
  if (!check_length("ngb_dpi_frequency_bin", "signature", signature, NGB_SIGNATURE_LENGTH)) {
    return -2;
  }
  for (i = 0; i < NGB_SIGNATURE_LENGTH; i++) {
    values[i] = *(const uint32_t *)open_element(signature, i);
  }
  return ngb_frequency_bin(values);
}

NGB_DPI void ngb_dpi_fill_in(const svOpenArrayHandle foreground, const svOpenArrayHandle measured,
                             int bw, int bh, unsigned int default_frequency,
                             const svOpenArrayHandle frequency) {
  uint8_t mask[NGB_MAX_BLOCKS];
  int8_t bins[NGB_MAX_BLOCKS];
  uint8_t out[NGB_MAX_BLOCKS];
  int i;
  if (bw <= 0 || bh <= 0 || bw * bh > NGB_MAX_BLOCKS ||
      !check_length("ngb_dpi_fill_in", "foreground", foreground, bw * bh) ||
      !check_length("ngb_dpi_fill_in", "measured", measured, bw * bh) ||
      !check_length("ngb_dpi_fill_in", "frequency", frequency, bw * bh)) {
    return;
  }
  for (i = 0; i < bw * bh; i++) {
    mask[i] = (uint8_t)(*(const uint8_t *)open_element(foreground, i) != 0);
    bins[i] = *(const int8_t *)open_element(measured, i);
  }
  ngb_fill_in(mask, bins, bw, bh, default_frequency, out);
  for (i = 0; i < bw * bh; i++) {
    *(uint8_t *)open_element(frequency, i) = out[i];
  }
}

static int read_kernels(const char *function, const svOpenArrayHandle kernels, uint8_t *bytes) {
  if (!check_length(function, "kernels", kernels, NGB_KERNEL_BYTES)) {
    return 0;
  }
  copy_bytes_in(kernels, bytes, NGB_KERNEL_BYTES);
  return 1;
}

NGB_DPI void ngb_dpi_coefficient_file(const svOpenArrayHandle kernels, int q, int t,
                                      const svOpenArrayHandle file) {
  uint8_t bytes[NGB_KERNEL_BYTES];
  int16_t values[NGB_COEFFICIENTS];
  int i;
  if (q < 0 || q >= NGB_KERNEL_COUNT || !read_kernels("ngb_dpi_coefficient_file", kernels, bytes) ||
      !check_length("ngb_dpi_coefficient_file", "file", file, NGB_COEFFICIENTS)) {
    return;
  }
  ngb_coefficient_file(bytes, q, t, values);
  for (i = 0; i < NGB_COEFFICIENTS; i++) {
    *(int16_t *)open_element(file, i) = values[i];
  }
}

NGB_DPI void ngb_dpi_block_kernel(const svOpenArrayHandle kernels, int orientation_bin,
                                  int frequency_bin, const svOpenArrayHandle coefficients) {
  uint8_t bytes[NGB_KERNEL_BYTES];
  int16_t values[NGB_KERNEL_WINDOW];
  int i;
  if (!read_kernels("ngb_dpi_block_kernel", kernels, bytes) ||
      !check_length("ngb_dpi_block_kernel", "coefficients", coefficients, NGB_KERNEL_WINDOW)) {
    return;
  }
  ngb_block_kernel(bytes, orientation_bin, frequency_bin, values);
  for (i = 0; i < NGB_KERNEL_WINDOW; i++) {
    *(int16_t *)open_element(coefficients, i) = values[i];
  }
}

NGB_DPI int ngb_dpi_normalize(unsigned int pixel, unsigned int mean, unsigned int gain) {
  return ngb_normalize(pixel, mean, gain);
}

NGB_DPI unsigned int ngb_dpi_output_pixel(long long acc, unsigned int output_shift,
                                          unsigned int output_offset) {
  return ngb_output_pixel(acc, output_shift & 0x1F, output_offset & 0xFF);
}

NGB_DPI void ngb_dpi_blend_weights(int y, int x, int *own, int *horizontal, int *vertical,
                                   int *diagonal) {
  int32_t weights[NGB_BLEND_TERMS];
  ngb_blend_weights(y, x, weights);
  *own = weights[NGB_BLEND_OWN];
  *horizontal = weights[NGB_BLEND_HORIZONTAL];
  *vertical = weights[NGB_BLEND_VERTICAL];
  *diagonal = weights[NGB_BLEND_DIAGONAL];
}

NGB_DPI unsigned int ngb_dpi_blend_output_pixel(long long sum, unsigned int output_shift,
                                                unsigned int output_offset) {
  return ngb_blend_output_pixel(sum, output_shift & 0x1F, output_offset & 0xFF);
}

NGB_DPI unsigned int ngb_dpi_record(int orientation_bin, int frequency_bin, int foreground,
                                    unsigned int coherence, unsigned int mean, unsigned int gain) {
  return ngb_record(orientation_bin, frequency_bin, foreground, coherence, mean, gain);
}

/* Element-wise job interface, for testbenches that keep their data in dynamic arrays */
static uint8_t staged_frame[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
static uint8_t staged_kernels[NGB_KERNEL_BYTES];
static uint8_t staged_image[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
static uint32_t staged_records[NGB_MAX_BLOCKS];

NGB_DPI void ngb_dpi_set_frame_byte(unsigned int index, unsigned char value) {
  if (index < sizeof(staged_frame)) {
    staged_frame[index] = value;
  } else {
    fprintf(stderr, "ngb_dpi_set_frame_byte: index %u out of range\n", index);
  }
}

NGB_DPI void ngb_dpi_set_kernel_byte(unsigned int index, unsigned char value) {
  if (index < sizeof(staged_kernels)) {
    staged_kernels[index] = value;
  } else {
    fprintf(stderr, "ngb_dpi_set_kernel_byte: index %u out of range\n", index);
  }
}

NGB_DPI void ngb_dpi_set_odd_kernel_byte(unsigned int index, unsigned char value) {
  if (index < sizeof(staged_odd_kernels)) {
    staged_odd_kernels[index] = value;
  } else {
    fprintf(stderr, "ngb_dpi_set_odd_kernel_byte: index %u out of range\n", index);
  }
}

NGB_DPI int ngb_dpi_run_set_job(unsigned int width, unsigned int height,
                                unsigned int variance_threshold, unsigned int coherence_threshold,
                                unsigned int target_deviation, unsigned int default_frequency,
                                unsigned int output_shift, unsigned int output_offset,
                                unsigned int fill_value, unsigned int blend, unsigned int quad,
                                unsigned int odd_shift, unsigned int thin,
                                unsigned int thin_threshold, unsigned int thin_polarity,
                                unsigned int thin_max_iterations) {
  ngb_config_t config =
      make_config(width, height, variance_threshold, coherence_threshold, target_deviation,
                  default_frequency, output_shift, output_offset, fill_value, blend, quad,
                  odd_shift, thin, thin_threshold, thin_polarity, thin_max_iterations);
  if (!last_trace) {
    last_trace = (ngb_trace_t *)calloc(1, sizeof(ngb_trace_t));
    if (!last_trace) {
      return -1;
    }
  }
  return run_staged_job(&config, staged_frame, staged_kernels, staged_odd_kernels,
                        staged_records, staged_image, staged_odd_image, staged_odd_sums);
}

NGB_DPI unsigned char ngb_dpi_get_image_byte(unsigned int index) {
  return index < sizeof(staged_image) ? staged_image[index] : 0;
}

NGB_DPI unsigned int ngb_dpi_get_record(unsigned int index) {
  return index < NGB_MAX_BLOCKS ? staged_records[index] : 0;
}

/* Odd byte and odd sum of one pixel of the last job of any of the three job calls */
NGB_DPI unsigned char ngb_dpi_get_odd_byte(unsigned int index) {
  return index < sizeof(staged_odd_image) ? staged_odd_image[index] : 0;
}

NGB_DPI long long ngb_dpi_trace_odd_sum(unsigned int index) {
  return index < NGB_MAX_WIDTH * NGB_MAX_HEIGHT ? staged_odd_sums[index] : 0;
}

/* Record of one block of the last job and the job's size in blocks. Returns 0 with no job. */
NGB_DPI unsigned int ngb_dpi_trace_record(int block, int *block_width, int *block_height) {
  const ngb_trace_t *trace = last_trace;
  if (!trace || block < 0 || block >= trace->block_width * trace->block_height) {
    *block_width = 0;
    *block_height = 0;
    return 0;
  }
  *block_width = trace->block_width;
  *block_height = trace->block_height;
  return trace->records[block];
}

/* Where the frequency bin of one block of the last job came from: -1 background, 0 the pass 2
 * search, 1 to 4 the fill-in iteration that set it, 5 the default bin. The fill-in is replayed
 * from the traced mask and measured bins, and -2 is returned when the replay does not give the
 * traced bin, or when no job was run. */
NGB_DPI int ngb_dpi_trace_fill_round(int block) {
  const ngb_trace_t *trace = last_trace;
  uint8_t frequency[NGB_MAX_BLOCKS];
  int8_t source[NGB_MAX_BLOCKS];
  if (!trace || block < 0 || block >= trace->block_width * trace->block_height) {
    return -2;
  }

  /* Replay the fill-in and check it against the traced bin. The default bin is not compared,
   * so the replay passes 0 for it. */
  ngb_fill_in_source(trace->final_mask, trace->measured_frequency, trace->block_width,
                     trace->block_height, 0, frequency, source);
  if (source[block] >= 0 && source[block] <= NGB_FILL_IN_ITERATIONS &&
      frequency[block] != trace->frequency[block]) {
    return -2;
  }
  return source[block];
}

/* Thin mode results of the last job of any of the three job calls. A byte index counts from
 * BIN_BASE or SKEL_BASE in the memory layout, and bytes past the image, or of a job with THIN
 * clear, are 0. */
NGB_DPI unsigned char ngb_dpi_get_binary_byte(unsigned int index) {
  return (int)index < staged_bit_bytes ? staged_binary[index] : 0;
}

NGB_DPI unsigned char ngb_dpi_get_skeleton_byte(unsigned int index) {
  return (int)index < staged_bit_bytes ? staged_skeleton[index] : 0;
}

/* Bytes of each bit image of the last job, 0 when THIN was clear */
NGB_DPI int ngb_dpi_get_bit_image_bytes(void) {
  return staged_bit_bytes;
}

/* Both bit images of the last job as arrays. Returns the bytes of each, or -1 for an array
 * that is too short. */
NGB_DPI int ngb_dpi_get_bit_images(const svOpenArrayHandle binary,
                                   const svOpenArrayHandle skeleton) {
  int i;
  if (!check_length("ngb_dpi_get_bit_images", "binary", binary, staged_bit_bytes) ||
      !check_length("ngb_dpi_get_bit_images", "skeleton", skeleton, staged_bit_bytes)) {
    return -1;
  }
  for (i = 0; i < open_length(binary); i++) {
    *(uint8_t *)open_element(binary, i) = i < staged_bit_bytes ? staged_binary[i] : 0;
  }
  for (i = 0; i < open_length(skeleton); i++) {
    *(uint8_t *)open_element(skeleton, i) = i < staged_bit_bytes ? staged_skeleton[i] : 0;
  }
  return staged_bit_bytes;
}

/* THIN_STATUS of the last job as the register reads: 3:0 ITERATIONS, 8 CONVERGED */
NGB_DPI unsigned int ngb_dpi_get_thin_status(void) {
  return (staged_thin_status.iterations & 15) |
         ((staged_thin_status.converged & 1) << NGB_THIN_STATUS_CONVERGED_SHIFT);
}

/* Passes of pass 4 in the last job, 0 when THIN was clear */
NGB_DPI unsigned int ngb_dpi_get_thin_passes(void) {
  return staged_thin_status.passes;
}

NGB_DPI int ngb_dpi_bit_row_bytes(int width) {
  return ngb_bit_row_bytes(width);
}

NGB_DPI unsigned int ngb_dpi_thin_pass_bound(int width, int height) {
  return ngb_thin_pass_bound(width, height);
}
