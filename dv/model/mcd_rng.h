#ifndef MCD_RNG_H
#define MCD_RNG_H

#include <math.h>
#include <stdint.h>

typedef struct {
  uint64_t s[4];
  int have_spare;
  double spare;
} mcd_rng_t;

static inline uint64_t mcd_rng_splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static inline void mcd_rng_seed(mcd_rng_t *r, uint64_t seed) {
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) r->s[i] = mcd_rng_splitmix(&x);
  r->have_spare = 0;
  r->spare = 0.0;
}

/* xoshiro256** */
static inline uint64_t mcd_rng_u64(mcd_rng_t *r) {
  uint64_t *s = r->s;
  uint64_t x = s[1] * 5;
  uint64_t result = ((x << 7) | (x >> 57)) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = (s[3] << 45) | (s[3] >> 19);
  return result;
}

static inline uint32_t mcd_rng_below(mcd_rng_t *r, uint32_t n) {
  return n ? (uint32_t)(((mcd_rng_u64(r) >> 32) * (uint64_t)n) >> 32) : 0;
}

static inline double mcd_rng_uniform(mcd_rng_t *r) {
  return (double)(mcd_rng_u64(r) >> 11) * (1.0 / 9007199254740992.0);
}

static inline double mcd_rng_gauss(mcd_rng_t *r) {
  if (r->have_spare) {
    r->have_spare = 0;
    return r->spare;
  }
  double u, v, s;
  do {
    u = 2.0 * mcd_rng_uniform(r) - 1.0;
    v = 2.0 * mcd_rng_uniform(r) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  s = sqrt(-2.0 * log(s) / s);
  r->spare = v * s;
  r->have_spare = 1;
  return u * s;
}

#endif
