#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GENS 2
#define TX_HALF 64
#define TX_TAPS (2 * TX_HALF + 1)
#define MF_DELAY 16
#define MAX_SYMS 20000

/* QPSK through a root-raised-cosine transmit filter at 2 sps, AWGN and a
   carrier offset, and the MER of the fixed-point and double outputs */
typedef struct {
  uint64_t rng;
  double tx[TX_TAPS];
  double sym_i[MAX_SYMS];
  double sym_q[MAX_SYMS];
  double sigma;
  double scale;
  double offset;
  long n;
  int count;
  int first;
  double fixed_i[MAX_SYMS], fixed_q[MAX_SYMS];
  double dbl_i[MAX_SYMS], dbl_q[MAX_SYMS];
  int have[MAX_SYMS];
} gen_t;

static gen_t gens[GENS];

static double uniform(gen_t *g) {
  g->rng ^= g->rng << 13;
  g->rng ^= g->rng >> 7;
  g->rng ^= g->rng << 17;
  return ((g->rng >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(gen_t *g) {
  return sqrt(-2.0 * log(uniform(g))) * cos(2.0 * M_PI * uniform(g));
}

static double pulse(double t, double beta) {
  if (fabs(t) < 1e-12) return 1.0 - beta + 4.0 * beta / M_PI;
  if (fabs(fabs(t) - 1.0 / (4.0 * beta)) < 1e-9) {
    return beta / sqrt(2.0) *
           ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * beta)) +
            (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * beta)));
  }
  double num = sin(M_PI * t * (1.0 - beta)) + 4.0 * beta * t * cos(M_PI * t * (1.0 + beta));
  return num / (M_PI * t * (1.0 - (4.0 * beta * t) * (4.0 * beta * t)));
}

/* offset in cycles per item, rms amplitude of a complex sample in LSB */
void mf_gen_init(int id, int seed, int rolloff, double esn0_db, double offset, double rms) {
  gen_t *g = &gens[id];
  memset(g, 0, sizeof(*g));
  g->rng = 0x9e3779b97f4a7c15ull ^ (uint64_t)(seed * 7919 + id * 104729 + 1);
  double energy = 0.0, beta = rolloff / 100.0;
  for (int k = 0; k < TX_TAPS; k++) {
    g->tx[k] = pulse((k - TX_HALF) / 2.0, beta);
    energy += g->tx[k] * g->tx[k];
  }
  for (int k = 0; k < TX_TAPS; k++) g->tx[k] /= sqrt(energy);
  for (int m = 0; m < MAX_SYMS; m++) {
    g->sym_i[m] = (uniform(g) < 0.5 ? -1.0 : 1.0) / sqrt(2.0);
    g->sym_q[m] = (uniform(g) < 0.5 ? -1.0 : 1.0) / sqrt(2.0);
  }
  /* unit symbol energy over 2 samples, noise variance N0 per complex sample */
  double n0 = pow(10.0, -esn0_db / 10.0);
  g->sigma = sqrt(n0 / 2.0);
  g->scale = rms / sqrt(0.5 + n0);
  g->offset = offset;
  g->first = 100;
}

static int clamp18(double v) {
  long r = lround(v);
  if (r > 131071) r = 131071;
  if (r < -131072) r = -131072;
  return (int)r;
}

void mf_gen_next(int id, int *out_i, int *out_q) {
  gen_t *g = &gens[id];
  double xi = 0.0, xq = 0.0;
  for (int k = 0; k < TX_TAPS; k++) {
    long j = g->n - k;
    if (j < 0 || (j & 1) || j / 2 >= MAX_SYMS) continue;
    xi += g->tx[k] * g->sym_i[j / 2];
    xq += g->tx[k] * g->sym_q[j / 2];
  }
  xi += g->sigma * gauss(g);
  xq += g->sigma * gauss(g);
  double angle = 2.0 * M_PI * g->offset * (double)g->n;
  double ri = xi * cos(angle) - xq * sin(angle);
  double rq = xi * sin(angle) + xq * cos(angle);
  *out_i = clamp18(ri * g->scale);
  *out_q = clamp18(rq * g->scale);
  g->n++;
}

/* output of the item with index n since the flush */
void mf_gen_output(int id, int n, int fixed_i, int fixed_q, double dbl_i, double dbl_q) {
  gen_t *g = &gens[id];
  int d = n - TX_HALF - MF_DELAY;
  if (d < 0 || (d & 1) || d / 2 >= MAX_SYMS) return;
  int m = d / 2;
  g->fixed_i[m] = fixed_i;
  g->fixed_q[m] = fixed_q;
  g->dbl_i[m] = dbl_i;
  g->dbl_q[m] = dbl_q;
  g->have[m] = 1;
  g->count++;
}

/* MER in dB after a least-squares complex gain, over symbols from first on */
static double mer(gen_t *g, const double *yi, const double *yq) {
  double ci = 0.0, cq = 0.0, ref = 0.0;
  for (int m = g->first; m < MAX_SYMS; m++) {
    if (!g->have[m]) continue;
    ci += yi[m] * g->sym_i[m] + yq[m] * g->sym_q[m];
    cq += yq[m] * g->sym_i[m] - yi[m] * g->sym_q[m];
    ref += g->sym_i[m] * g->sym_i[m] + g->sym_q[m] * g->sym_q[m];
  }
  double gi = ci / ref, gq = cq / ref, err = 0.0, sig = 0.0;
  for (int m = g->first; m < MAX_SYMS; m++) {
    if (!g->have[m]) continue;
    double ei = yi[m] - (gi * g->sym_i[m] - gq * g->sym_q[m]);
    double eq = yq[m] - (gi * g->sym_q[m] + gq * g->sym_i[m]);
    err += ei * ei + eq * eq;
    sig += (gi * gi + gq * gq) * (g->sym_i[m] * g->sym_i[m] + g->sym_q[m] * g->sym_q[m]);
  }
  return 10.0 * log10(sig / err);
}

double mf_gen_mer_fixed(int id) { return mer(&gens[id], gens[id].fixed_i, gens[id].fixed_q); }
double mf_gen_mer_double(int id) { return mer(&gens[id], gens[id].dbl_i, gens[id].dbl_q); }
int mf_gen_count(int id) { return gens[id].count; }

#ifdef __cplusplus
}
#endif
