#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* the runner may build this file as c++, so keep c linkage for the dpi */
#ifdef __cplusplus
extern "C" {
#endif

#define TIM_MAX_CH 32
#define ONE24 (1LL << 24)
#define COUNT_MAX 4095
#define NARROW_BELOW 20
#define FINE_FROM 2560
#define MEAN_LOG 11
#define MOD_8PSK 2

/* lane header fields */
#define HDR_TOK 0
#define HDR_FLUSH 1
#define HDR_RESTART 2
#define HDR_ONTIME 3
#define HDR_EPOCH_LSB 4
#define HDR_CH_LSB 8

static const int64_t recip_table[16] = {27776, 26240, 24832, 23552, 22400, 21376,
                                        20352, 19584, 18688, 18048, 17280, 16640,
                                        16128, 15488, 15104, 14592};

typedef struct {
  int64_t sps;
  int acq;
  int trk;
  int narrow;
  int narrow_pend;
  int64_t pos;
  int ontime_next;
  int64_t step;
  int64_t integ;
  int64_t integ_sum;
  int64_t power;
  int count;
  int64_t ontime_hist[3][2];
  int64_t edge[2];
  int64_t mid_hist[3][2];
  int64_t mid_diff[2];
  int64_t line[3][2];
  int epoch_in;
  int epoch_out;
  int pend_tok;
  int64_t inputs;
  double tau;
} tim_ctx_t;

static tim_ctx_t model[TIM_MAX_CH];

static int64_t sat(int64_t v, int bits) {
  int64_t hi = (1LL << (bits - 1)) - 1;
  int64_t lo = -(1LL << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

static int64_t clamp(int64_t v, int64_t lo, int64_t hi) {
  return v < lo ? lo : (v > hi ? hi : v);
}

/* floor shift of a signed value */
static int64_t asr(int64_t v, int sh) {
  if (sh >= 63) return v < 0 ? -1 : 0;
  return v >> sh;
}

void tim_model_reset(void) { memset(model, 0, sizeof(model)); }

/* matched-filter bank load of the channel's next commit */
void tim_model_load(int ch, int rolloff) { model[ch & 31].narrow_pend = rolloff < NARROW_BELOW; }

/* one input item; returns 1 and fills the output item when a strobe is emitted */
int tim_model_item(int hdr, int xi, int xq, int sps, int loop, int mod, int *out_hdr,
                   int *out_i, int *out_q) {
  int ch = (hdr >> HDR_CH_LSB) & 31;
  int tok = (hdr >> HDR_TOK) & 1;
  int flush = (hdr >> HDR_FLUSH) & 1;
  int restart = (hdr >> HDR_RESTART) & 1;
  int epoch = (hdr >> HDR_EPOCH_LSB) & 15;
  tim_ctx_t *c = &model[ch];
  int64_t x3[2] = {xi, xq};

  if (tok) {
    c->sps = sps;
    c->acq = (loop >> 8) & 15;
    c->trk = (loop >> 12) & 15;
    c->narrow = c->narrow_pend && mod == MOD_8PSK;
    c->epoch_in = epoch;
  }
  int64_t nom30 = c->sps << 13;
  int64_t lo30 = nom30 - (nom30 >> 5);
  int64_t hi30 = nom30 + (nom30 >> 5);
  int64_t int_lo30 = nom30 - ((nom30 >> 11) + (nom30 >> 12));
  int64_t int_hi30 = nom30 + ((nom30 >> 11) + (nom30 >> 12));
  int64_t nom24 = c->sps << 7;

  int64_t rel;
  int ontime;
  if (flush) {
    memset(c->line, 0, sizeof(c->line));
    memset(c->ontime_hist, 0, sizeof(c->ontime_hist));
    memset(c->edge, 0, sizeof(c->edge));
    memset(c->mid_hist, 0, sizeof(c->mid_hist));
    memset(c->mid_diff, 0, sizeof(c->mid_diff));
    rel = 0;
    ontime = 1;
    c->step = nom24;
    c->integ = nom30;
    c->power = 0;
    c->count = 0;
    c->inputs = 0;
  } else {
    rel = c->pos - ONE24;
    ontime = c->ontime_next;
    c->inputs++;
  }
  int emit = rel >= 0 && rel < ONE24;

  int64_t y[2] = {0, 0};
  int64_t d[2] = {0, 0};
  if (emit) {
    int64_t mu = (rel >> 14) & 1023;
    int64_t mu2 = (mu * mu) >> 10;
    int64_t mu3 = (mu2 * mu) >> 10;
    for (int k = 0; k < 2; k++) {
      int64_t x0 = c->line[0][k], x1 = c->line[1][k], x2 = c->line[2][k], xn = x3[k];
      int64_t c1 = x2 - x0;
      int64_t c2 = 2 * x0 - 5 * x1 + 4 * x2 - xn;
      int64_t c3 = 3 * (x1 - x2) + xn - x0;
      int64_t t = asr(c1 * mu, 4) + asr(c2 * mu2, 4) + asr(c3 * mu3, 4);
      int64_t yu = asr(x1 * 128 + 64 + t, 7);
      /* difference against the edge value of the strobe's own kind */
      int64_t mid_edge = 2 * c->mid_hist[0][k] - 2 * c->mid_hist[1][k] + c->mid_hist[2][k];
      int64_t p = ontime ? c->edge[k] : mid_edge;
      y[k] = sat(yu, 18);
      d[k] = sat(asr((p - x1) * 128 + 63 - t, 7), 22);
    }
  }
  c->line[0][0] = c->line[1][0];
  c->line[0][1] = c->line[1][1];
  c->line[1][0] = c->line[2][0];
  c->line[1][1] = c->line[2][1];
  c->line[2][0] = x3[0];
  c->line[2][1] = x3[1];

  if (tok && !flush) c->pend_tok = 1;

  int ohdr = ch << HDR_CH_LSB;
  if (emit) {
    if (ontime) {
      int gear = c->count < 512 ? c->acq : c->trk;
      if (c->narrow && c->count >= FINE_FROM) gear = c->trk + 2 > 15 ? 15 : c->trk + 2;
      int sum_from = FINE_FROM - (1 << MEAN_LOG);
      if (c->count >= sum_from && c->count < FINE_FROM)
        c->integ_sum = (c->count == sum_from ? 0 : c->integ_sum) + (c->integ - nom30);
      if (c->narrow && c->count == FINE_FROM) c->integ = nom30 + asr(c->integ_sum, MEAN_LOG);
      int low = c->sps < 163840;
      int64_t ep = 0, ei = 0;
      if (c->count >= 16) {
        int64_t wc = c->power < 1024 ? 1024 : c->power;
        int e = 63 - __builtin_clzll((uint64_t)wc);
        int j = (int)((wc >> (e - 4)) & 15);
        int64_t ms[2];
        for (int k = 0; k < 2; k++) ms[k] = sat(asr(-c->mid_diff[k] * recip_table[j], e - 5 + gear + low), 20);
        ep = sat(ms[0] * d[0] + ms[1] * d[1], 31);
        ei = asr(ep, gear);
      }
      int64_t u = clamp(c->integ + ep + ei, lo30, hi30);
      c->integ = clamp(c->integ + ei, int_lo30, int_hi30);
      int64_t q = 0;
      for (int k = 0; k < 2; k++) {
        int64_t v = asr(c->mid_hist[1][k] + 2 * c->ontime_hist[0][k] + c->mid_hist[0][k], 6);
        q += v * v + ((v * v) >> 1);
      }
      int h = c->count < 16 ? 2 : 7;
      c->power = c->power + asr(q - c->power, h);
      if (c->count < COUNT_MAX) c->count++;
      c->pos = rel + c->step;
      c->step = u >> 6;
      for (int k = 0; k < 2; k++) {
        c->edge[k] = 3 * y[k] - 4 * c->ontime_hist[0][k] + 3 * c->ontime_hist[1][k] - c->ontime_hist[2][k];
        c->ontime_hist[2][k] = c->ontime_hist[1][k];
        c->ontime_hist[1][k] = c->ontime_hist[0][k];
        c->ontime_hist[0][k] = y[k];
      }
      c->tau = (double)(c->inputs - 2) + (double)rel / (double)ONE24;
    } else {
      for (int k = 0; k < 2; k++) {
        c->mid_diff[k] = d[k];
        c->mid_hist[2][k] = c->mid_hist[1][k];
        c->mid_hist[1][k] = c->mid_hist[0][k];
        c->mid_hist[0][k] = y[k];
      }
      c->pos = rel + c->step;
    }
    c->ontime_next = !ontime;

    int otok = 0, oflush = 0, orestart = 0, oepoch;
    if (flush) {
      otok = tok | c->pend_tok;
      oflush = 1;
      orestart = restart;
      c->epoch_out = epoch;
      c->pend_tok = 0;
    } else if (ontime && c->pend_tok) {
      otok = 1;
      c->epoch_out = c->epoch_in;
      c->pend_tok = 0;
    }
    oepoch = c->epoch_out;
    ohdr |= otok << HDR_TOK | oflush << HDR_FLUSH | orestart << HDR_RESTART |
            ontime << HDR_ONTIME | oepoch << HDR_EPOCH_LSB;
    *out_hdr = ohdr;
    *out_i = (int)y[0];
    *out_q = (int)y[1];
  } else {
    c->pos = rel;
  }
  return emit;
}

/* position of the last on-time strobe in input samples from the last flush item */
double tim_model_tau(int ch) { return model[ch].tau; }

/* integrator of a channel in input samples per output */
double tim_model_step(int ch) { return (double)model[ch].integ / (double)(1LL << 30); }

/* stimulus: rrc-shaped random qpsk or 8psk with a symbol clock offset */

#define GEN_SPAN 8
#define GEN_HIST (2 * GEN_SPAN + 4)

typedef struct {
  double period;
  double t0;
  double amp;
  double rolloff;
  int psk8;
  int64_t next_sample;
  int64_t first_sym;
  double sym[GEN_HIST][2];
  uint64_t rng;
} tim_gen_t;

static tim_gen_t gen[TIM_MAX_CH];

static uint64_t gen_rand(uint64_t *s) {
  *s ^= *s << 13;
  *s ^= *s >> 7;
  *s ^= *s << 17;
  return *s;
}

static double rrc(double t, double a) {
  const double pi = 3.14159265358979323846;
  double at = fabs(t);
  if (at < 1e-9) return 1.0 - a + 4.0 * a / pi;
  if (a > 0 && fabs(at - 1.0 / (4.0 * a)) < 1e-9)
    return a / sqrt(2.0) *
           ((1.0 + 2.0 / pi) * sin(pi / (4.0 * a)) + (1.0 - 2.0 / pi) * cos(pi / (4.0 * a)));
  double num = sin(pi * t * (1.0 - a)) + 4.0 * a * t * cos(pi * t * (1.0 + a));
  double den = pi * t * (1.0 - 16.0 * a * a * t * t);
  return num / den;
}

static void gen_draw(tim_gen_t *g, int slot) {
  uint64_t r = gen_rand(&g->rng);
  if (g->psk8) {
    double angle = (double)(r & 7) * 0.78539816339744831;
    g->sym[slot][0] = cos(angle);
    g->sym[slot][1] = sin(angle);
    return;
  }
  g->sym[slot][0] = (r & 1) ? 0.70710678 : -0.70710678;
  g->sym[slot][1] = (r & 2) ? 0.70710678 : -0.70710678;
}

/* period in samples per symbol including the offset, t0 the instant of symbol 0 */
void tim_gen_init(int ch, double sps, double ppm, double amp, double rolloff, double t0, int mod,
                  int seed) {
  tim_gen_t *g = &gen[ch];
  memset(g, 0, sizeof(*g));
  g->period = sps / (1.0 + ppm * 1e-6);
  g->t0 = t0;
  g->amp = amp;
  g->rolloff = rolloff;
  g->psk8 = mod == MOD_8PSK;
  g->rng = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(seed + 1) * 0x100000001B3ULL);
  if (!g->rng) g->rng = 1;
  g->first_sym = -GEN_SPAN - 2;
  for (int k = 0; k < GEN_HIST; k++) gen_draw(g, k);
}

/* next sample of a channel, rounded to 18 bits */
void tim_gen_next(int ch, int *xi, int *xq) {
  tim_gen_t *g = &gen[ch];
  double t = (double)g->next_sample;
  double centre = (t - g->t0) / g->period;
  int64_t lowest = (int64_t)floor(centre) - GEN_SPAN;
  while (g->first_sym < lowest) {
    memmove(g->sym[0], g->sym[1], sizeof(g->sym[0]) * (GEN_HIST - 1));
    gen_draw(g, GEN_HIST - 1);
    g->first_sym++;
  }
  double acc[2] = {0.0, 0.0};
  for (int k = 0; k < GEN_HIST; k++) {
    double dt = centre - (double)(g->first_sym + k);
    if (fabs(dt) > GEN_SPAN) continue;
    double h = rrc(dt, g->rolloff);
    acc[0] += h * g->sym[k][0];
    acc[1] += h * g->sym[k][1];
  }
  *xi = (int)sat(llround(acc[0] * g->amp), 18);
  *xq = (int)sat(llround(acc[1] * g->amp), 18);
  g->next_sample++;
}

/* timing error of an instant in symbols, wrapped to [-0.5, 0.5) */
double tim_gen_error(int ch, double tau) {
  tim_gen_t *g = &gen[ch];
  double v = (tau - g->t0) / g->period;
  return v - floor(v + 0.5);
}

#ifdef __cplusplus
}
#endif
