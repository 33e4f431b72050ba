/* Kernel file reference from the specification */
#include <stdint.h>

#include "ngb_kernel_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t ref_kernels[REF_KERNEL_WORDS][REF_LANES];

void ref_set_kernel_lane(int word, int lane, int value) {
  ref_kernels[word][lane] = (uint32_t)value;
}

int ref_get_kernel_lane(int word, int lane) { return (int)ref_kernels[word][lane]; }

/* Canonical coefficient i of kernel q, 10 bits two's complement */
static int canonical(int q, int i) {
  int word = 10 * q + i / 12;
  int bit = 10 * (i % 12);
  int field = 0;
  int k;
  for (k = 0; k < 10; k++) {
    int b = bit + k;
    field |= (int)((ref_kernels[word][b / 32] >> (b % 32)) & 1u) << k;
  }
  return field >= 512 ? field - 1024 : field;
}

/* Window tap read for offset (dr, dc) under transform t, before the mirror */
int ref_tap_source(int t, int dr, int dc) {
  int sr;
  int sc;
  switch (t & 7) {
    case 0: sr = dr; sc = dc; break;
    case 1: sr = dc; sc = dr; break;
    case 2: sr = dc; sc = -dr; break;
    case 3: sr = -dr; sc = dc; break;
    case 4: sr = -dr; sc = -dc; break;
    case 5: sr = -dc; sc = -dr; break;
    case 6: sr = -dc; sc = dr; break;
    default: sr = dr; sc = -dc; break;
  }
  return REF_TAPS * (sr + REF_RADIUS) + (sc + REF_RADIUS);
}

/* Kernel coefficient at offset (dr, dc) under transform t */
int ref_kernel_tap(int q, int t, int dr, int dc) {
  int s = ref_tap_source(t, dr, dc);
  if (s > REF_LAST) {
    s = 2 * REF_LAST - s;
  }
  return canonical(q, s);
}

/* Coefficient i of the file loaded for kernel q and transform t */
int ref_coefficient(int q, int t, int i) {
  return ref_kernel_tap(q, t, i / REF_TAPS - REF_RADIUS, i % REF_TAPS - REF_RADIUS);
}

#ifdef __cplusplus
}
#endif
