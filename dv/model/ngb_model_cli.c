/* Ningbo-GFB model command line */
#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "ngb_model.h"

typedef struct {
  const char *name;
  uint32_t *value;
  uint32_t limit;
} number_option_t;

static void usage(FILE *out) {
  fprintf(out,
          "usage: ngb_model --width W --height H --frame F.frame.hex --kernels K.hex\n"
          "                 [--map-out MAP.hex] [--image-out IMAGE.hex] [--trace-out TRACE.txt]\n"
          "                 [--var-threshold N] [--coh-threshold N] [--target-dev N]\n"
          "                 [--default-freq N] [--out-shift N] [--out-offset N] [--fill-value N]\n"
          "                 [--blend 0|1] [--quad 0|1] [--odd-shift N]\n"
          "                 [--odd-kernels ODD.hex] [--odd-image-out ODD_IMAGE.hex]\n"
          "                 [--thin 0|1] [--thin-threshold N] [--thin-polarity 0|1]\n"
          "                 [--thin-max-iter N] [--binary-out BINARY.hex]\n"
          "                 [--skeleton-out SKELETON.hex]\n"
          "Register values default to their reset value, 0. Frames, kernels and images are\n"
          "$readmemh text of 64-bit little-endian words, the map one 32-bit record a line.\n"
          "--quad 1 needs --odd-kernels. The odd image holds each odd byte as its unsigned\n"
          "8-bit pattern. The bit images of --thin 1 are in their memory layout, and the\n"
          "status line gives THIN_STATUS and the passes of pass 4.\n");
}

/* Read 64-bit hex words into bytes, little endian */
static int read_hex64(const char *path, uint8_t *bytes, size_t word_count) {
  FILE *file = fopen(path, "r");
  char line[256];
  size_t words = 0;
  int number = 0;

  if (!file) {
    fprintf(stderr, "ngb_model: cannot open %s: %s\n", path, strerror(errno));
    return -1;
  }
  while (fgets(line, sizeof(line), file)) {
    char *comment = strstr(line, "//");
    char *text = line;
    char *end;
    unsigned long long word;
    int byte;

    number++;
    if (comment) {
      *comment = '\0';
    }
    while (*text == ' ' || *text == '\t') {
      text++;
    }
    if (*text == '\0' || *text == '\n' || *text == '\r') {
      continue;
    }
    if (*text == '@') {
      fprintf(stderr, "ngb_model: %s:%d: address records are not supported\n", path, number);
      fclose(file);
      return -1;
    }
    errno = 0;
    word = strtoull(text, &end, 16);
    while (*end == ' ' || *end == '\t' || *end == '\n' || *end == '\r') {
      end++;
    }
    if (end == text || *end != '\0' || errno) {
      fprintf(stderr, "ngb_model: %s:%d: not a hex word\n", path, number);
      fclose(file);
      return -1;
    }
    if (words == word_count) {
      fprintf(stderr, "ngb_model: %s holds more than %zu words\n", path, word_count);
      fclose(file);
      return -1;
    }
    for (byte = 0; byte < 8; byte++) {
      bytes[8 * words + (size_t)byte] = (uint8_t)(word >> (8 * byte));
    }
    words++;
  }
  fclose(file);
  if (words != word_count) {
    fprintf(stderr, "ngb_model: %s holds %zu words, expected %zu\n", path, words, word_count);
    return -1;
  }
  return 0;
}

static int write_hex64(const char *path, const uint8_t *bytes, size_t word_count) {
  FILE *file = fopen(path, "w");
  size_t w;

  if (!file) {
    fprintf(stderr, "ngb_model: cannot write %s: %s\n", path, strerror(errno));
    return -1;
  }
  for (w = 0; w < word_count; w++) {
    unsigned long long word = 0;
    int byte;
    for (byte = 7; byte >= 0; byte--) {
      word = (word << 8) | bytes[8 * w + (size_t)byte];
    }
    fprintf(file, "%016llx\n", word);
  }
  return fclose(file) == 0 ? 0 : -1;
}

static int write_map(const char *path, const uint32_t *records, int count) {
  FILE *file = fopen(path, "w");
  int b;

  if (!file) {
    fprintf(stderr, "ngb_model: cannot write %s: %s\n", path, strerror(errno));
    return -1;
  }
  for (b = 0; b < count; b++) {
    fprintf(file, "%08lx\n", (unsigned long)records[b]);
  }
  return fclose(file) == 0 ? 0 : -1;
}

static int write_trace(const char *path, const ngb_trace_t *trace) {
  FILE *file = fopen(path, "w");
  int blocks = trace->block_width * trace->block_height;
  int b;
  int i;

  if (!file) {
    fprintf(stderr, "ngb_model: cannot write %s: %s\n", path, strerror(errno));
    return -1;
  }
  fprintf(file, "# block row col gxx gyy gxy s1 s2 vx vy t coh sx sy orient mean var gain raw final "
                "measured freq record signature\n");
  for (b = 0; b < blocks; b++) {
    const ngb_sums_t *sums = &trace->sums[b];
    fprintf(file, "%d %d %d %lu %lu %ld %lu %lu %ld %ld %lu %lu %lld %lld %d %lu %lu %lu %d %d %d %d %08lx",
            b, b / trace->block_width, b % trace->block_width, (unsigned long)sums->gxx,
            (unsigned long)sums->gyy, (long)sums->gxy, (unsigned long)sums->pixel_sum,
            (unsigned long)sums->square_sum, (long)trace->vx[b], (long)trace->vy[b],
            (unsigned long)trace->t[b], (unsigned long)trace->coherence[b],
            (long long)trace->sx[b], (long long)trace->sy[b], trace->orientation[b],
            (unsigned long)trace->mean[b], (unsigned long)trace->variance[b],
            (unsigned long)trace->gain[b], trace->raw_mask[b], trace->final_mask[b],
            trace->measured_frequency[b], trace->frequency[b], (unsigned long)trace->records[b]);
    for (i = 0; i < NGB_SIGNATURE_LENGTH; i++) {
      fprintf(file, " %lu", (unsigned long)trace->signature[b][i]);
    }
    fprintf(file, "\n");
  }
  return fclose(file) == 0 ? 0 : -1;
}

int main(int argc, char **argv) {
  ngb_config_t config;
  const char *frame_path = NULL;
  const char *kernel_path = NULL;
  const char *map_path = NULL;
  const char *image_path = NULL;
  const char *trace_path = NULL;
  const char *odd_kernel_path = NULL;
  const char *odd_image_path = NULL;
  const char *binary_path = NULL;
  const char *skeleton_path = NULL;
  number_option_t numbers[16];
  uint8_t *binary;
  uint8_t *skeleton;
  ngb_thin_status_t thin_status;
  size_t bit_bytes;
  uint8_t *frame;
  uint8_t *image;
  uint8_t *odd_image;
  uint8_t kernels[NGB_KERNEL_BYTES];
  uint8_t odd_kernels[NGB_KERNEL_BYTES];
  uint32_t records[NGB_MAX_BLOCKS];
  ngb_trace_t *trace = NULL;
  size_t pixels;
  clock_t start;
  int status;
  int a;

  memset(&config, 0, sizeof(config));
  numbers[0] = (number_option_t){"--width", &config.width, 511};
  numbers[1] = (number_option_t){"--height", &config.height, 511};
  numbers[2] = (number_option_t){"--var-threshold", &config.variance_threshold, 65535};
  numbers[3] = (number_option_t){"--coh-threshold", &config.coherence_threshold, 255};
  numbers[4] = (number_option_t){"--target-dev", &config.target_deviation, 255};
  numbers[5] = (number_option_t){"--default-freq", &config.default_frequency, 7};
  numbers[6] = (number_option_t){"--out-shift", &config.output_shift, 31};
  numbers[7] = (number_option_t){"--out-offset", &config.output_offset, 255};
  numbers[8] = (number_option_t){"--fill-value", &config.fill_value, 255};
  numbers[9] = (number_option_t){"--blend", &config.blend, 1};
  numbers[10] = (number_option_t){"--quad", &config.quad, 1};
  numbers[11] = (number_option_t){"--odd-shift", &config.odd_shift, 31};
  numbers[12] = (number_option_t){"--thin", &config.thin, 1};
  numbers[13] = (number_option_t){"--thin-threshold", &config.thin_threshold, 255};
  numbers[14] = (number_option_t){"--thin-polarity", &config.thin_polarity, 1};
  numbers[15] = (number_option_t){"--thin-max-iter", &config.thin_max_iterations,
                                  NGB_THIN_MAX_ITERATIONS};

  /* Parse options */
  for (a = 1; a < argc; a++) {
    const char *option = argv[a];
    const char *value = a + 1 < argc ? argv[a + 1] : NULL;
    int n;
    int matched = 0;

    if (!strcmp(option, "--help") || !strcmp(option, "-h")) {
      usage(stdout);
      return 0;
    }
    if (!value) {
      fprintf(stderr, "ngb_model: %s needs a value\n", option);
      usage(stderr);
      return 2;
    }
    for (n = 0; n < 16; n++) {
      if (!strcmp(option, numbers[n].name)) {
        char *end;
        unsigned long parsed;
        errno = 0;
        parsed = strtoul(value, &end, 0);
        if (*value == '\0' || *end != '\0' || errno || parsed > numbers[n].limit) {
          fprintf(stderr, "ngb_model: %s %s is not a number from 0 to %lu\n", option, value,
                  (unsigned long)numbers[n].limit);
          return 2;
        }
        *numbers[n].value = (uint32_t)parsed;
        matched = 1;
      }
    }
    if (!strcmp(option, "--frame")) {
      frame_path = value;
    } else if (!strcmp(option, "--kernels")) {
      kernel_path = value;
    } else if (!strcmp(option, "--map-out")) {
      map_path = value;
    } else if (!strcmp(option, "--image-out")) {
      image_path = value;
    } else if (!strcmp(option, "--trace-out")) {
      trace_path = value;
    } else if (!strcmp(option, "--odd-kernels")) {
      odd_kernel_path = value;
    } else if (!strcmp(option, "--odd-image-out")) {
      odd_image_path = value;
    } else if (!strcmp(option, "--binary-out")) {
      binary_path = value;
    } else if (!strcmp(option, "--skeleton-out")) {
      skeleton_path = value;
    } else if (!matched) {
      fprintf(stderr, "ngb_model: unknown option %s\n", option);
      usage(stderr);
      return 2;
    }
    a++;
  }
  if (!frame_path || !kernel_path || config.width == 0 || config.height == 0) {
    fprintf(stderr, "ngb_model: --width, --height, --frame and --kernels are required\n");
    usage(stderr);
    return 2;
  }
  if (config.quad && !odd_kernel_path) {
    fprintf(stderr, "ngb_model: --quad 1 needs --odd-kernels\n");
    return 2;
  }
  if (config.width % 8 != 0) {
    fprintf(stderr, "ngb_model: width %lu is not a multiple of 8\n", (unsigned long)config.width);
    return 2;
  }

  /* Read the inputs */
  pixels = (size_t)config.width * config.height;
  frame = (uint8_t *)malloc(pixels);
  image = (uint8_t *)malloc(pixels);
  odd_image = (uint8_t *)malloc(pixels);
  bit_bytes = (size_t)ngb_bit_row_bytes((int)config.width) * config.height;
  binary = (uint8_t *)malloc(bit_bytes);
  skeleton = (uint8_t *)malloc(bit_bytes);
  if (!frame || !image || !odd_image || !binary || !skeleton) {
    fprintf(stderr, "ngb_model: out of memory\n");
    return 1;
  }
  if (read_hex64(frame_path, frame, pixels / 8) || read_hex64(kernel_path, kernels, NGB_KERNEL_BYTES / 8)) {
    return 1;
  }
  memset(odd_kernels, 0, sizeof(odd_kernels));
  if (odd_kernel_path && read_hex64(odd_kernel_path, odd_kernels, NGB_KERNEL_BYTES / 8)) {
    return 1;
  }
  if (trace_path) {
    trace = (ngb_trace_t *)malloc(sizeof(ngb_trace_t));
    if (!trace) {
      fprintf(stderr, "ngb_model: out of memory\n");
      return 1;
    }
  }

  /* Run the job */
  printf("ngb_model: running %lux%lu%s%s%s\n", (unsigned long)config.width,
         (unsigned long)config.height, config.blend ? " in blend mode" : "",
         config.quad ? " with the odd image" : "", config.thin ? " with the bit images" : "");
  start = clock();
  status = ngb_run_thin_job(&config, frame, kernels, odd_kernels, records, image, odd_image, NULL,
                            binary, skeleton, &thin_status, trace);
  if (status != NGB_OK) {
    fprintf(stderr, "ngb_model: the job ends with error cause %d (size out of range)\n", status);
    return 1;
  }
  printf("ngb_model: job done in %.3f s\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  if (config.thin) {
    printf("ngb_model: THIN_STATUS 0x%03lx, %lu iterations, converged %lu, %lu passes\n",
           (unsigned long)(thin_status.iterations |
                           (thin_status.converged << NGB_THIN_STATUS_CONVERGED_SHIFT)),
           (unsigned long)thin_status.iterations, (unsigned long)thin_status.converged,
           (unsigned long)thin_status.passes);
  }

  /* Write the outputs */
  if (map_path &&
      write_map(map_path, records, (int)((config.width / 16) * (config.height / 16)))) {
    return 1;
  }
  if (image_path && write_hex64(image_path, image, pixels / 8)) {
    return 1;
  }
  if (odd_image_path && write_hex64(odd_image_path, odd_image, pixels / 8)) {
    return 1;
  }
  if (binary_path && write_hex64(binary_path, binary, bit_bytes / 8)) {
    return 1;
  }
  if (skeleton_path && write_hex64(skeleton_path, skeleton, bit_bytes / 8)) {
    return 1;
  }
  if (trace && write_trace(trace_path, trace)) {
    return 1;
  }
  free(trace);
  free(frame);
  free(image);
  free(odd_image);
  free(binary);
  free(skeleton);
  return 0;
}
