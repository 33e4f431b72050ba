/* Ningbo-GFB reference model */
#ifndef NGB_MODEL_H
#define NGB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Geometry */
#define NGB_BLOCK_SIZE 16
#define NGB_MIN_WIDTH 64
#define NGB_MAX_WIDTH 256
#define NGB_MIN_HEIGHT 64
#define NGB_MAX_HEIGHT 400
#define NGB_MAX_BLOCKS ((NGB_MAX_WIDTH / NGB_BLOCK_SIZE) * (NGB_MAX_HEIGHT / NGB_BLOCK_SIZE))

/* Kernels */
#define NGB_KERNEL_COUNT 40
#define NGB_KERNEL_WORDS 10
#define NGB_KERNEL_BYTES (NGB_KERNEL_COUNT * NGB_KERNEL_WORDS * 16)
#define NGB_COEFFICIENTS 113
/* Largest odd coefficient magnitude, -512 is read as -511 */
#define NGB_ODD_COEFFICIENT_MAX 511
#define NGB_KERNEL_RADIUS 7
#define NGB_KERNEL_TAPS 15
#define NGB_KERNEL_WINDOW (NGB_KERNEL_TAPS * NGB_KERNEL_TAPS)

/* Frequency */
#define NGB_SIGNATURE_LENGTH 32
#define NGB_SIGNATURE_SAMPLES 16
#define NGB_FILL_IN_ITERATIONS 4
#define NGB_FREQUENCY_FAILED (-1)
#define NGB_FREQUENCY_NOT_VISITED (-2)

/* Blend mode: terms of a blended pixel and their weights in 1024ths */
#define NGB_BLEND_TERMS 4
#define NGB_BLEND_OWN 0
#define NGB_BLEND_HORIZONTAL 1
#define NGB_BLEND_VERTICAL 2
#define NGB_BLEND_DIAGONAL 3
#define NGB_BLEND_WEIGHT_SHIFT 10

/* Quad mode: odd coefficients 0 to 111 are stored, the centre is 0 */
#define NGB_ODD_COEFFICIENTS 112
#define NGB_ODD_MIN (-128)
#define NGB_ODD_MAX 127

/* Thin mode: bit images of 64-pixel words, at most 15 iterations */
#define NGB_THIN_WORD_PIXELS 64
#define NGB_THIN_MAX_ITERATIONS 15
#define NGB_THIN_PASS_OVERHEAD 32
#define NGB_THIN_STATUS_CONVERGED_SHIFT 8

/* Record fields */
#define NGB_RECORD_ORIENTATION_SHIFT 0
#define NGB_RECORD_FREQUENCY_SHIFT 4
#define NGB_RECORD_FOREGROUND_SHIFT 7
#define NGB_RECORD_COHERENCE_SHIFT 8
#define NGB_RECORD_MEAN_SHIFT 16
#define NGB_RECORD_GAIN_SHIFT 24

/* Results of ngb_run_job, numbered like the error causes */
#define NGB_OK 0
#define NGB_ERROR_SIZE 1

/* THIN_STATUS of a job and the passes of its pass 4 */
typedef struct {
  uint32_t iterations;
  uint32_t converged;
  uint32_t passes;
} ngb_thin_status_t;

typedef struct {
  uint32_t gxx;
  uint32_t gyy;
  int32_t gxy;
  uint32_t pixel_sum;
  uint32_t square_sum;
} ngb_sums_t;

/* Shadowed job registers. ngb_run_job uses only the bits of each register field. */
typedef struct {
  uint32_t width;
  uint32_t height;
  uint32_t variance_threshold;
  uint32_t coherence_threshold;
  uint32_t target_deviation;
  uint32_t default_frequency;
  uint32_t output_shift;
  uint32_t output_offset;
  uint32_t fill_value;
  /* MODE.BLEND */
  uint32_t blend;
  /* MODE.QUAD and ODD_SHIFT */
  uint32_t quad;
  uint32_t odd_shift;
  /* MODE.THIN and THIN_CTRL */
  uint32_t thin;
  uint32_t thin_threshold;
  uint32_t thin_polarity;
  uint32_t thin_max_iterations;
} ngb_config_t;

/* Intermediate values of every block, in raster block order */
typedef struct {
  int block_width;
  int block_height;
  ngb_sums_t sums[NGB_MAX_BLOCKS];
  int32_t vx[NGB_MAX_BLOCKS];
  int32_t vy[NGB_MAX_BLOCKS];
  uint32_t t[NGB_MAX_BLOCKS];
  uint32_t coherence[NGB_MAX_BLOCKS];
  int64_t sx[NGB_MAX_BLOCKS];
  int64_t sy[NGB_MAX_BLOCKS];
  uint8_t orientation[NGB_MAX_BLOCKS];
  uint32_t mean[NGB_MAX_BLOCKS];
  uint32_t variance[NGB_MAX_BLOCKS];
  uint32_t gain[NGB_MAX_BLOCKS];
  uint8_t raw_mask[NGB_MAX_BLOCKS];
  uint8_t final_mask[NGB_MAX_BLOCKS];
  /* Signature of each visited block, zero for background blocks */
  uint32_t signature[NGB_MAX_BLOCKS][NGB_SIGNATURE_LENGTH];
  /* Bin of pass 2, NGB_FREQUENCY_FAILED or NGB_FREQUENCY_NOT_VISITED */
  int8_t measured_frequency[NGB_MAX_BLOCKS];
  uint8_t frequency[NGB_MAX_BLOCKS];
  uint32_t records[NGB_MAX_BLOCKS];
} ngb_trace_t;

/* Arithmetic helpers */
int64_t ngb_shift_right(int64_t value, int amount);
int64_t ngb_clamp(int64_t value, int64_t low, int64_t high);

/* CORDIC, magnitude and 16-bit angle */
void ngb_cordic(int64_t x, int64_t y, int64_t *magnitude, uint32_t *angle);

/* Pass 1 */
void ngb_block_sums(const uint8_t *frame, int width, int height, int br, int bc, ngb_sums_t *sums);
void ngb_block_vector(const ngb_sums_t *sums, int32_t *vx, int32_t *vy, uint32_t *t);
uint32_t ngb_coherence_of_vector(int32_t vx, int32_t vy, uint32_t t);
uint32_t ngb_coherence(const ngb_sums_t *sums);

/* Smoothing and orientation */
void ngb_smooth(const int32_t *vx, const int32_t *vy, int bw, int bh, int br, int bc, int64_t *sx,
                int64_t *sy);
int ngb_angle_bin(uint32_t angle);
int ngb_orientation_bin(int64_t sx, int64_t sy);

/* Segmentation and gain */
uint32_t ngb_mean(uint32_t pixel_sum);
uint32_t ngb_variance(uint32_t pixel_sum, uint32_t square_sum);
int ngb_raw_foreground(uint32_t variance, uint32_t coherence, uint32_t variance_threshold,
                       uint32_t coherence_threshold);
void ngb_dilate(const uint8_t *in, int bw, int bh, uint8_t *out);
void ngb_erode(const uint8_t *in, int bw, int bh, uint8_t *out);
void ngb_morphology(const uint8_t *raw, int bw, int bh, uint8_t *final_mask);
uint32_t ngb_gain(uint32_t variance, uint32_t target_deviation);

/* Frequency */
void ngb_frequency_signature(const uint8_t *frame, int width, int height, int br, int bc,
                             int orientation_bin, uint32_t signature[NGB_SIGNATURE_LENGTH]);
int ngb_frequency_bin(const uint32_t signature[NGB_SIGNATURE_LENGTH]);
void ngb_fill_in(const uint8_t *foreground, const int8_t *measured, int bw, int bh,
                 uint32_t default_frequency, uint8_t *frequency);
/* Fill-in as above, also giving each block's source: -1 background, 0 the search, 1 to 4 the
 * iteration that set it, 5 the default bin. source may be NULL. */
void ngb_fill_in_source(const uint8_t *foreground, const int8_t *measured, int bw, int bh,
                        uint32_t default_frequency, uint8_t *frequency, int8_t *source);

/* Kernels */
void ngb_kernel_select(int orientation_bin, int *canonical_orientation, int *transform);
void ngb_canonical_coefficients(const uint8_t *kernel_bytes, int q,
                                int16_t coefficients[NGB_COEFFICIENTS]);
void ngb_transformed_kernel(const uint8_t *kernel_bytes, int q, int t,
                            int16_t coefficients[NGB_KERNEL_WINDOW]);
void ngb_block_kernel(const uint8_t *kernel_bytes, int orientation_bin, int frequency_bin,
                      int16_t coefficients[NGB_KERNEL_WINDOW]);
void ngb_coefficient_file(const uint8_t *kernel_bytes, int q, int t,
                          int16_t file[NGB_COEFFICIENTS]);

/* Pass 3 */
int32_t ngb_normalize(uint32_t pixel, uint32_t mean, uint32_t gain);
int64_t ngb_correlate(const int8_t *normalized, int width, int height, int y, int x,
                      const int16_t coefficients[NGB_KERNEL_WINDOW]);
uint32_t ngb_output_pixel(int64_t acc, uint32_t output_shift, uint32_t output_offset);

/* Blend mode. Terms are in the order own, horizontal, vertical, diagonal. ngb_blend_blocks gives
 * the block index whose kernel each term takes, the own block's for a neighbour outside the
 * frame or in the background. */
void ngb_blend_weights(int y, int x, int32_t weights[NGB_BLEND_TERMS]);
void ngb_blend_blocks(const uint8_t *foreground, int bw, int bh, int y, int x,
                      int blocks[NGB_BLEND_TERMS]);
int64_t ngb_blend_sum(const int64_t acc[NGB_BLEND_TERMS],
                      const int32_t weights[NGB_BLEND_TERMS]);
uint32_t ngb_blend_output_pixel(int64_t sum, uint32_t output_shift, uint32_t output_offset);
/* Quad mode. The odd kernel functions take the 6,400 bytes of the odd kernel set.
 * ngb_odd_transformed_kernel and ngb_odd_coefficient_file leave out the bin sign, and
 * ngb_odd_block_kernel applies it. The odd bytes are two's complement values, -128 to 127. */
int ngb_odd_sign(int orientation_bin);
void ngb_odd_canonical_coefficients(const uint8_t *odd_kernel_bytes, int q,
                                    int16_t coefficients[NGB_COEFFICIENTS]);
void ngb_odd_transformed_kernel(const uint8_t *odd_kernel_bytes, int q, int t,
                                int16_t coefficients[NGB_KERNEL_WINDOW]);
void ngb_odd_block_kernel(const uint8_t *odd_kernel_bytes, int orientation_bin,
                          int frequency_bin, int16_t coefficients[NGB_KERNEL_WINDOW]);
void ngb_odd_coefficient_file(const uint8_t *odd_kernel_bytes, int q, int t,
                              int16_t file[NGB_COEFFICIENTS]);
int32_t ngb_odd_pixel(int64_t acc, uint32_t odd_shift);
int32_t ngb_blend_odd_sign(int term_bin, int own_bin);
int64_t ngb_blend_odd_sum(const int64_t acc[NGB_BLEND_TERMS],
                          const int32_t weights[NGB_BLEND_TERMS],
                          const int32_t signs[NGB_BLEND_TERMS]);
int32_t ngb_blend_odd_pixel(int64_t sum, uint32_t odd_shift);

uint32_t ngb_record(int orientation_bin, int frequency_bin, int foreground, uint32_t coherence,
                    uint32_t mean, uint32_t gain);

/* Whole job. Returns NGB_OK, or NGB_ERROR_SIZE with nothing written. ngb_run_job ignores
 * MODE.QUAD and writes no odd image. */
int ngb_run_job(const ngb_config_t *config, const uint8_t *frame, const uint8_t *kernel_bytes,
                uint32_t *records, uint8_t *image, ngb_trace_t *trace);

/* Whole job with the odd image. With MODE.QUAD set it writes the odd byte of every pixel to
 * odd_image and, when odd_sums is not NULL, the odd sum of every pixel (acc_o in plain mode,
 * S_o in blend mode, 0 in a background block). With MODE.QUAD clear both are filled with 0.
 * Returns -1 when MODE.QUAD is set and odd_kernel_bytes or odd_image is NULL. */
int ngb_run_quad_job(const ngb_config_t *config, const uint8_t *frame,
                     const uint8_t *kernel_bytes, const uint8_t *odd_kernel_bytes,
                     uint32_t *records, uint8_t *image, uint8_t *odd_image, int64_t *odd_sums,
                     ngb_trace_t *trace);

/* Binarization and thinning. Pixel images hold one byte per pixel, 0 or 1, in raster order.
 * ngb_binarize takes the enhanced image and the final mask of (W / 16) x (H / 16) blocks, rounded
 * up for a size that is not a multiple of 16, and the bits of THRESHOLD and POLARITY. */
void ngb_binarize(const uint8_t *image, const uint8_t *final_mask, int width, int height,
                  uint32_t threshold, uint32_t polarity, uint8_t *binary);
/* One subiteration in place, 0 the first and 1 the second. Returns the pixels removed. */
int ngb_thin_subiteration(uint8_t *pixels, int width, int height, int subiteration);
/* Iterations in place up to MAX_ITER (its 4 field bits), with THIN_STATUS and the pass count */
ngb_thin_status_t ngb_thin(uint8_t *pixels, int width, int height, uint32_t max_iterations);
/* Bytes per bit-image row, 8 * ceil(W / 64) */
int ngb_bit_row_bytes(int width);
/* Pack a pixel image into the memory layout, height * ngb_bit_row_bytes(width) bytes */
void ngb_pack_bits(const uint8_t *pixels, int width, int height, uint8_t *bytes);
/* Cycle bound of one pass over the store, H * (ceil(W / 64) + 1) + 32 */
uint32_t ngb_thin_pass_bound(int width, int height);

/* Whole job as ngb_run_quad_job and, with MODE.THIN set, the binary image and the skeleton in
 * the memory layout, height * ngb_bit_row_bytes(width) bytes each, and the status. With THIN
 * clear both images are filled with 0 and the status is 0. binary_bytes, skeleton_bytes,
 * status and trace may be NULL. */
int ngb_run_thin_job(const ngb_config_t *config, const uint8_t *frame, const uint8_t *kernel_bytes,
                     const uint8_t *odd_kernel_bytes, uint32_t *records, uint8_t *image,
                     uint8_t *odd_image, int64_t *odd_sums, uint8_t *binary_bytes,
                     uint8_t *skeleton_bytes, ngb_thin_status_t *status, ngb_trace_t *trace);

#ifdef __cplusplus
}
#endif

#endif
