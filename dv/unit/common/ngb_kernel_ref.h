/* Kernel file reference from the specification */
#ifndef NGB_KERNEL_REF_H
#define NGB_KERNEL_REF_H

#define REF_KERNEL_WORDS 400
#define REF_LANES 4
#define REF_RADIUS 7
#define REF_TAPS 15
#define REF_LAST 112

#ifdef __cplusplus
extern "C" {
#endif

void ref_set_kernel_lane(int word, int lane, int value);
int ref_get_kernel_lane(int word, int lane);
int ref_tap_source(int t, int dr, int dc);
int ref_kernel_tap(int q, int t, int dr, int dc);
int ref_coefficient(int q, int t, int i);

#ifdef __cplusplus
}
#endif

#endif
