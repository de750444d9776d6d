#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TABLE_SIZE 128
#define AMPLITUDE 32766
#define CIC_STAGES 10
#define CIC_INTEGRATORS 5
#define MAX_CHANNELS 32

static const int prune[CIC_STAGES] = {0, 6, 12, 16, 21, 23, 24, 25, 26, 26};
static int table[TABLE_SIZE];
static int table_ready;

static int64_t asr(int64_t v, int s) { return v >> s; }

static void build_table(void) {
  if (table_ready) return;
  for (int k = 0; k < TABLE_SIZE; k++)
    table[k] = (int)floor(AMPLITUDE * sin(M_PI * (2 * k + 1) / 512.0) + 0.5);
  table_ready = 1;
}

/* nco */

void ddc_ref_nco(unsigned theta, int *c, int *s) {
  build_table();
  uint32_t t = theta;
  int q = (t >> 30) & 3;
  int a = (t >> 23) & 127;
  int f = (t >> 15) & 255;
  int64_t u = 2 * f + 1 - 256;
  int64_t g = asr(u * 804, 10);
  int64_t sa = table[a];
  int64_t sb = table[127 - a];
  int64_t xs = sa + asr(g * (sb >> 7) + (1 << 7), 8);
  int64_t xc = sb - asr(g * (sa >> 7) + (1 << 7), 8);
  switch (q) {
    case 0: *c = (int)xc; *s = (int)xs; break;
    case 1: *c = (int)-xs; *s = (int)xc; break;
    case 2: *c = (int)-xc; *s = (int)-xs; break;
    default: *c = (int)xs; *s = (int)-xc; break;
  }
}

/* cic gain normalization */

static int growth(int r) {
  uint64_t r5 = (uint64_t)r * r * r * r * r;
  int g = 0;
  while ((1ull << g) < r5) g++;
  return g;
}

int ddc_ref_shift(int r) { return 30 - growth(r); }

int ddc_ref_gain_k(int r) {
  uint64_t r5 = (uint64_t)r * r * r * r * r;
  /* floor(2^17 2^G / R^5 + 1/2) in integers */
  uint64_t num = (1ull << (17 + growth(r))) * 2 + r5;
  return (int)(num / (2 * r5));
}

/* tuner */

typedef struct {
  uint32_t acc, freq;
  int r, shift, epoch, dphase, pend;
  uint64_t integ[2][CIC_INTEGRATORS];
  uint64_t delay[2][CIC_STAGES - CIC_INTEGRATORS];
} tuner_t;

static tuner_t tuner;
static const uint64_t MASK47 = (1ull << 47) - 1;

static uint64_t clear_low(uint64_t v, int b) { return v & MASK47 & ~((1ull << b) - 1); }

void ddc_ref_reset(void) {
  memset(&tuner, 0, sizeof tuner);
  tuner.r = 2;
}

static int cic_sample(int part, int m, int flush, int dec) {
  tuner_t *t = &tuner;
  uint64_t v = ((uint64_t)(int64_t)m << t->shift) & MASK47;
  for (int j = 0; j < CIC_INTEGRATORS; j++) {
    uint64_t in = clear_low(v, prune[j]);
    uint64_t prev = flush ? 0 : t->integ[part][j];
    t->integ[part][j] = (prev + in) & MASK47;
    v = t->integ[part][j];
  }
  if (!dec) return 0;
  for (int j = CIC_INTEGRATORS; j < CIC_STAGES; j++) {
    int k = j - CIC_INTEGRATORS;
    uint64_t in = clear_low(v, prune[j]);
    uint64_t prev = flush ? 0 : t->delay[part][k];
    v = (in - prev) & MASK47;
    t->delay[part][k] = in;
  }
  int64_t w = (int64_t)(v << 17) >> 17;
  return (int)asr(w + (1ll << 28), 29);
}

/* one cycle of the tuner input; returns 1 with the output item when the
   cycle's sample is a decimation sample */
int ddc_ref_step(int vld, int in_i, int in_q, int stb, int flush, int restart, int epoch,
                 int gate, unsigned freq, int r, int ch, int *hdr, int *out_i, int *out_q) {
  tuner_t *t = &tuner;
  int take = vld && (!gate || stb);
  if (!take) return 0;
  int tok_stb = stb;
  int is_flush = tok_stb && flush;
  int tok = tok_stb && (!restart || epoch != t->epoch);
  if (tok) {
    t->freq = freq;
    t->r = r;
    t->shift = ddc_ref_shift(r);
    t->epoch = epoch;
  }
  uint32_t theta = is_flush ? 0 : t->acc;
  t->acc = theta + t->freq;
  int p = is_flush ? 0 : t->dphase;
  int dec = (p == 0);
  t->dphase = (p + 1) % t->r;
  int tok_out = tok || t->pend;
  t->pend = dec ? 0 : (t->pend || tok);

  int c, s;
  ddc_ref_nco(theta, &c, &s);
  int64_t i16 = (int16_t)in_i, q16 = (int16_t)in_q;
  int64_t re = i16 * c + q16 * s;
  int64_t im = q16 * c - i16 * s;
  int mi = (int)asr(re + (1 << 14), 15);
  int mq = (int)asr(im + (1 << 14), 15);
  int yi = cic_sample(0, mi, is_flush, dec);
  int yq = cic_sample(1, mq, is_flush, dec);
  if (!dec) return 0;
  *hdr = (ch << 8) | (t->epoch << 4) | ((tok_stb && restart) << 2) | (is_flush << 1) | tok_out;
  *out_i = yi;
  *out_q = yq;
  return 1;
}

/* residual gain */

static int gain_r[MAX_CHANNELS];

void ddc_ref_gain_reset(void) {
  for (int n = 0; n < MAX_CHANNELS; n++) gain_r[n] = 2;
}

static int sat18(int64_t v) {
  if (v > 131071) return 131071;
  if (v < -131072) return -131072;
  return (int)v;
}

void ddc_ref_gain_item(int ch, int tok, int ctl_r, int in_i, int in_q, int *out_i, int *out_q) {
  if (tok) gain_r[ch] = ctl_r;
  int64_t k = ddc_ref_gain_k(gain_r[ch]);
  *out_i = sat18(asr((int64_t)in_i * k + (1 << 16), 17));
  *out_q = sat18(asr((int64_t)in_q * k + (1 << 16), 17));
}

/* spur measurement of a complex tone over n coherent samples */

static double *spur_re, *spur_im;
static int spur_n, spur_cap;

void ddc_spur_clear(void) { spur_n = 0; }

void ddc_spur_push(int re, int im) {
  if (spur_n == spur_cap) {
    spur_cap = spur_cap ? 2 * spur_cap : 4096;
    spur_re = (double *)realloc(spur_re, spur_cap * sizeof *spur_re);
    spur_im = (double *)realloc(spur_im, spur_cap * sizeof *spur_im);
  }
  spur_re[spur_n] = re;
  spur_im[spur_n] = im;
  spur_n++;
}

static void fft(double *re, double *im, int n) {
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      double tr = re[i], ti = im[i];
      re[i] = re[j]; im[i] = im[j];
      re[j] = tr; im[j] = ti;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    double ang = -2 * M_PI / len;
    for (int i = 0; i < n; i += len) {
      for (int k = 0; k < len / 2; k++) {
        double wr = cos(ang * k), wi = sin(ang * k);
        double ur = re[i + k], ui = im[i + k];
        double xr = re[i + k + len / 2], xi = im[i + k + len / 2];
        double vr = xr * wr - xi * wi, vi = xr * wi + xi * wr;
        re[i + k] = ur + vr; im[i + k] = ui + vi;
        re[i + k + len / 2] = ur - vr; im[i + k + len / 2] = ui - vi;
      }
    }
  }
}

/* largest bin other than the expected carrier bin, in dB below the carrier;
   returns +999 when the carrier is not the largest bin or n is not a power of two */
double ddc_spur_dbc(int carrier_bin) {
  int n = spur_n;
  if (n < 2 || (n & (n - 1))) return 999.0;
  fft(spur_re, spur_im, n);
  double carrier = 0, spur = 0;
  for (int k = 0; k < n; k++) {
    double p = spur_re[k] * spur_re[k] + spur_im[k] * spur_im[k];
    if (k == carrier_bin) carrier = p;
    else if (p > spur) spur = p;
  }
  if (carrier <= spur) return 999.0;
  if (spur == 0) return -400.0;
  return 10 * log10(spur / carrier);
}

#ifdef __cplusplus
}
#endif
