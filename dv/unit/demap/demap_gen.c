#include <math.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint64_t dg_state = 0x2545F4914F6CDD1DULL;

static uint64_t dg_next(void) {
  dg_state ^= dg_state << 13;
  dg_state ^= dg_state >> 7;
  dg_state ^= dg_state << 17;
  return dg_state;
}

static double dg_uniform(void) { return ((dg_next() >> 11) + 0.5) / 9007199254740992.0; }

static double dg_gauss(void) {
  return sqrt(-2.0 * log(dg_uniform())) * cos(2.0 * M_PI * dg_uniform());
}

static int dg_clip(double v) {
  long r = lround(v);
  if (r > 131071) r = 131071;
  if (r < -131072) r = -131072;
  return (int)r;
}

void dg_seed(int seed) {
  dg_state = 0x2545F4914F6CDD1DULL ^ ((uint64_t)(unsigned)seed * 0x9E3779B97F4A7C15ULL);
  for (int i = 0; i < 10; i++) dg_next();
}

int dg_rand(int bound) { return (int)(dg_next() % (uint64_t)bound); }

/* a received symbol of the modulation at amplitude amp and the given Es/N0 */
void dg_symbol(int mod, double amp, double esn0_db, int *yi, int *yq) {
  int m = mod == 0 ? 2 : mod == 1 ? 4 : 8;
  double ang = (mod == 1 ? M_PI / 4 : 0.0) + 2.0 * M_PI * dg_rand(m) / m;
  double sigma = amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
  *yi = dg_clip(amp * cos(ang) + sigma * dg_gauss());
  *yq = dg_clip(amp * sin(ang) + sigma * dg_gauss());
}

/* a received symbol of the label given, with the gray map of the interface specification */
void dg_symbol_label(int mod, double amp, double esn0_db, int label, int *yi, int *yq) {
  static const int psk8_k[8] = {0, 1, 3, 2, 7, 6, 4, 5};
  double pi_part, pq_part;
  if (mod == 0) {
    pi_part = (label & 1) ? -1.0 : 1.0;
    pq_part = 0.0;
  } else if (mod == 1) {
    pi_part = ((label & 1) ? -1.0 : 1.0) / sqrt(2.0);
    pq_part = ((label & 2) ? -1.0 : 1.0) / sqrt(2.0);
  } else {
    double ang = psk8_k[label & 7] * M_PI / 4.0;
    pi_part = cos(ang);
    pq_part = sin(ang);
  }
  double sigma = amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
  *yi = dg_clip(amp * pi_part + sigma * dg_gauss());
  *yq = dg_clip(amp * pq_part + sigma * dg_gauss());
}

#ifdef __cplusplus
}
#endif
