/* Frequency expectations from the project model */
#include <string.h>

#include "../../model/ngb_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_BLOCKS_X (NGB_MAX_WIDTH / NGB_BLOCK_SIZE)
#define FILLED_BY_DEFAULT (NGB_FILL_IN_ITERATIONS + 1)

static int width;
static int height;
static uint8_t frame[NGB_MAX_WIDTH * NGB_MAX_HEIGHT];
static uint8_t foreground[NGB_MAX_BLOCKS];
static int orientation[NGB_MAX_BLOCKS];
static int8_t measured[NGB_MAX_BLOCKS];
static uint8_t frequency[NGB_MAX_BLOCKS];
static int peak_count[NGB_MAX_BLOCKS];
static int filled_at[NGB_MAX_BLOCKS];
static int clamped_samples;

static const int bin_cosine[16] = {256, 251, 237, 213, 181, 142, 98, 50,
                                   0, -50, -98, -142, -181, -213, -237, -251};
static const int bin_sine[16] = {0, 50, 98, 142, 181, 213, 237, 251,
                                 256, 251, 237, 213, 181, 142, 98, 50};

void freq_reference_size(int frame_width, int frame_height) {
  width = frame_width;
  height = frame_height;
  memset(foreground, 0, sizeof foreground);
  memset(orientation, 0, sizeof orientation);
}

void freq_reference_pixel(int y, int x, int value) { frame[y * width + x] = (uint8_t)value; }

void freq_reference_block(int block_row, int block_col, int is_foreground, int bin) {
  int block = block_row * (width / NGB_BLOCK_SIZE) + block_col;
  foreground[block] = (uint8_t)is_foreground;
  orientation[block] = bin;
}

/* Count the peaks of a signature, for coverage only */
static int count_peaks(const uint32_t signature[NGB_SIGNATURE_LENGTH]) {
  int64_t smooth[NGB_SIGNATURE_LENGTH];
  int count = 0;
  for (int i = 1; i < NGB_SIGNATURE_LENGTH - 1; i++) {
    smooth[i] = (int64_t)signature[i - 1] + 2 * (int64_t)signature[i] + signature[i + 1];
  }
  for (int i = 2; i < NGB_SIGNATURE_LENGTH - 2; i++) {
    if (smooth[i] > smooth[i - 1] && smooth[i] >= smooth[i + 1]) {
      count++;
    }
  }
  return count;
}

/* Count samples outside the frame before clamping, for coverage only */
static int count_clamped(int block_row, int block_col, int bin) {
  int count = 0;
  int cx = 16 * block_col + 8;
  int cy = 16 * block_row + 8;
  for (int i = 0; i < NGB_SIGNATURE_LENGTH; i++) {
    for (int j = 0; j < NGB_SIGNATURE_SAMPLES; j++) {
      int u = i - 16;
      int v = j - 8;
      int64_t x = ngb_shift_right(256 * cx + u * bin_sine[bin] + v * bin_cosine[bin] + 128, 8);
      int64_t y = ngb_shift_right(256 * cy - u * bin_cosine[bin] + v * bin_sine[bin] + 128, 8);
      if (x < 0 || x >= width || y < 0 || y >= height) {
        count++;
      }
    }
  }
  return count;
}

/* Find the fill-in iteration of each block, for coverage only */
static void find_fill_iterations(int block_cols, int block_rows) {
  int valid[NGB_MAX_BLOCKS];
  int next_valid[NGB_MAX_BLOCKS];
  int blocks = block_cols * block_rows;
  for (int b = 0; b < blocks; b++) {
    valid[b] = foreground[b] && measured[b] >= 0;
    filled_at[b] = 0;
  }
  for (int iteration = 1; iteration <= NGB_FILL_IN_ITERATIONS; iteration++) {
    memcpy(next_valid, valid, sizeof valid);
    for (int b = 0; b < blocks; b++) {
      int row = b / block_cols;
      int col = b % block_cols;
      if (!foreground[b] || valid[b]) {
        continue;
      }
      for (int dr = -1; dr <= 1; dr++) {
        for (int dc = -1; dc <= 1; dc++) {
          int r = row + dr;
          int c = col + dc;
          if ((dr != 0 || dc != 0) && r >= 0 && r < block_rows && c >= 0 && c < block_cols &&
              valid[r * block_cols + c]) {
            next_valid[b] = 1;
            filled_at[b] = iteration;
          }
        }
      }
    }
    memcpy(valid, next_valid, sizeof valid);
  }
  for (int b = 0; b < blocks; b++) {
    if (foreground[b] && !valid[b]) {
      filled_at[b] = FILLED_BY_DEFAULT;
    }
  }
}

/* Run pass 2 and the fill-in with the model */
void freq_reference_run(int default_bin) {
  int block_cols = width / NGB_BLOCK_SIZE;
  int block_rows = height / NGB_BLOCK_SIZE;
  clamped_samples = 0;
  for (int b = 0; b < block_cols * block_rows; b++) {
    uint32_t signature[NGB_SIGNATURE_LENGTH];
    measured[b] = NGB_FREQUENCY_NOT_VISITED;
    peak_count[b] = 0;
    if (foreground[b]) {
      ngb_frequency_signature(frame, width, height, b / block_cols, b % block_cols,
                              orientation[b], signature);
      measured[b] = (int8_t)ngb_frequency_bin(signature);
      peak_count[b] = count_peaks(signature);
      clamped_samples += count_clamped(b / block_cols, b % block_cols, orientation[b]);
    }
  }
  ngb_fill_in(foreground, measured, block_cols, block_rows, (uint32_t)default_bin, frequency);
  find_fill_iterations(block_cols, block_rows);
}

static int block_of(int block_row, int block_col) {
  return block_row * (width / NGB_BLOCK_SIZE) + block_col;
}

int freq_reference_pass2_valid(int block_row, int block_col) {
  return measured[block_of(block_row, block_col)] >= 0;
}

int freq_reference_pass2_bin(int block_row, int block_col) {
  int bin = measured[block_of(block_row, block_col)];
  return bin >= 0 ? bin : 0;
}

int freq_reference_peaks(int block_row, int block_col) {
  return peak_count[block_of(block_row, block_col)];
}

int freq_reference_final(int block_row, int block_col) {
  return frequency[block_of(block_row, block_col)];
}

/* Samples of the last run that were clamped to the frame */
int freq_reference_clamped(void) { return clamped_samples; }

/* Iteration that filled a block, 0 for pass 2, 5 for the default bin */
int freq_reference_filled_at(int block_row, int block_col) {
  return filled_at[block_of(block_row, block_col)];
}

#ifdef __cplusplus
}
#endif
