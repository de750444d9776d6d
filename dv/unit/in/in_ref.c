#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static int64_t sat16(int64_t v) {
  if (v > 32767) return 32767;
  if (v < -32768) return -32768;
  return v;
}

/* input correction of one sample, all arguments 16-bit two's complement */
void in_ref(int in_i, int in_q, int dc_i, int dc_q, int gain, int phase, int *out_i,
            int *out_q) {
  int64_t i = (int16_t)in_i, q = (int16_t)in_q;
  int64_t di = i - (int16_t)dc_i;
  int64_t dq = q - (int16_t)dc_q;
  int64_t sum = 2 * dq * (int16_t)gain + di * (int16_t)phase + (1 << 14);
  /* floor division by 2^15 */
  int64_t scaled = sum >= 0 ? sum / 32768 : -((-sum + 32767) / 32768);
  *out_i = (int)sat16(di);
  *out_q = (int)sat16(scaled);
}

#ifdef __cplusplus
}
#endif
