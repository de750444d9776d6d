#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mcd_chain.h"
#include "mcd_eq_seed.h"

static int32_t sin_table[128];
static int sin_table_ready;

static const int cic_prune[10] = {0, 6, 12, 16, 21, 23, 24, 25, 26, 26};

static void sin_table_init(void) {
  if (sin_table_ready) return;
  for (int k = 0; k < 128; k++) {
    sin_table[k] = (int32_t)floor(32766.0 * sin(M_PI * (2.0 * k + 1.0) / 512.0) + 0.5);
  }
  sin_table_ready = 1;
}

static int64_t wrap48(int64_t v) { return (int64_t)((uint64_t)v << 16) >> 16; }

static int64_t wrap47(int64_t v) { return (int64_t)((uint64_t)v << 17) >> 17; }

static int64_t prune(int64_t v, int j) { return v & ~(((int64_t)1 << cic_prune[j]) - 1); }

static int cic_gshift(int r) {
  double p = pow((double)r, 5.0);
  int g = 0;
  while (ldexp(1.0, g) < p) g++;
  return g;
}

static int64_t cic_residual(int r) {
  int64_t r5 = (int64_t)r * r * r * r * r;
  int g = cic_gshift(r);
  /* floor(2^17 2^G / R^5 + 1/2) in integers */
  __int128 num = ((__int128)1 << (17 + g + 1)) + r5;
  return (int64_t)(num / (2 * (__int128)r5));
}

static int32_t sat18(int64_t v) { return v > 131071 ? 131071 : v < -131072 ? -131072 : (int32_t)v; }

static void nco_fixed(uint32_t theta, int64_t *c, int64_t *s) {
  int q = theta >> 30;
  int a = (theta >> 23) & 0x7F;
  int f = (theta >> 15) & 0xFF;
  int64_t u = 2 * (int64_t)f + 1 - 256;
  int64_t g = (u * 804) >> 10;
  int64_t sa = sin_table[a];
  int64_t sb = sin_table[127 - a];
  int64_t xs = sa + ((g * (sb >> 7) + (1 << 7)) >> 8);
  int64_t xc = sb - ((g * (sa >> 7) + (1 << 7)) >> 8);
  switch (q) {
    case 0: *c = xc; *s = xs; break;
    case 1: *c = -xs; *s = xc; break;
    case 2: *c = -xc; *s = -xs; break;
    default: *c = xs; *s = -xc; break;
  }
}

mcd_chain_t *mcd_chain_new(int kind) {
  sin_table_init();
  mcd_chain_t *c = (mcd_chain_t *)calloc(1, sizeof(*c));
  c->kind = kind;
  c->gated = 1;
  c->gain_r = 2;
  c->eq.seed_bin = -1;
  return c;
}

void mcd_chain_free(mcd_chain_t *c) { free(c); }

/* delay G from the mixer to mcd_mf in 2-sps items */
int mcd_chain_gdelay(const mcd_cfg_t *cfg) {
  static const int gd2[5] = {35, 96, 202, 410, 826};
  int64_t p = (int64_t)cfg->cic_r * (1 << cfg->hb) * cfg->sps_q16;
  int hb = cfg->hb > 4 ? 4 : cfg->hb;
  int64_t d2 = 5 * (cfg->cic_r - 1) + (int64_t)cfg->cic_r * gd2[hb];
  return p ? (int)(((d2 << 17) + p) / (2 * p)) : 0;
}

/* hitless step of the coarse derotator and its delay G, as mcd_ctl derives them */
static void mf_token_step(mcd_chain_t *c, const mcd_cfg_t *cfg, int flush) {
  int64_t p = (int64_t)cfg->cic_r * (1 << cfg->hb) * cfg->sps_q16;
  c->ctl_mf_gdelay = mcd_chain_gdelay(cfg);
  c->ctl_mf_fstep = 0;
  if (!flush) {
    int64_t df = (int32_t)(cfg->freq - c->committed.freq);
    int64_t mag = (df < 0 ? -df : df) * p;
    int64_t step = (mag + (1 << 16)) >> 17;
    c->ctl_mf_fstep = df < 0 ? -step : step;
  }
}

void mcd_chain_token(mcd_chain_t *c, int flush, int restart, int tok, const mcd_cfg_t *cfg, int epoch) {
  c->tok_valid = 1;
  c->tok_flush = flush;
  c->tok_restart = restart;
  c->tok_tok = tok;
  c->tok_epoch = epoch;
  if (!tok) return;
  mf_token_step(c, cfg, flush);
  c->committed = *cfg;
}

void mcd_chain_gate(mcd_chain_t *c, int gated) { c->gated = gated; }

/* tuner */

static int ddc_take(mcd_chain_t *c, int32_t in_i, int32_t in_q, mcd_item_t *out) {
  ddc_state_t *d = &c->ddc;
  int tok = 0, flush = 0, restart = 0;
  if (c->tok_valid) {
    c->tok_valid = 0;
    flush = c->tok_flush || c->tok_restart;
    restart = c->tok_restart;
    tok = c->tok_tok;
    if (tok) {
      d->step = c->committed.freq;
      d->cic_r = c->committed.cic_r;
      d->epoch = c->tok_epoch;
    }
  } else if (c->gated) {
    return 0;
  }

  uint32_t theta = flush ? 0u : d->acc;
  d->acc = theta + d->step;

  if (flush) {
    memset(d->integ_i, 0, sizeof(d->integ_i));
    memset(d->integ_q, 0, sizeof(d->integ_q));
    memset(d->comb_i, 0, sizeof(d->comb_i));
    memset(d->comb_q, 0, sizeof(d->comb_q));
    memset(d->hist_re, 0, sizeof(d->hist_re));
    memset(d->hist_im, 0, sizeof(d->hist_im));
    d->phase = 0;
    d->pend_tok = 0;
  } else {
    d->phase = (d->phase + 1) % d->cic_r;
  }
  d->pend_tok |= tok;

  int r = d->cic_r;
  int emit = d->phase == 0;
  double out_re = 0.0, out_im = 0.0;

  if (c->kind == MCD_M_KIND_FIXED) {
    int64_t cs, sn;
    nco_fixed(theta, &cs, &sn);
    int64_t re = (int64_t)in_i * cs + (int64_t)in_q * sn;
    int64_t im = (int64_t)in_q * cs - (int64_t)in_i * sn;
    int64_t mi = (re + (1 << 14)) >> 15;
    int64_t mq = (im + (1 << 14)) >> 15;
    int shift = 30 - cic_gshift(r);
    int64_t vi = wrap47(mi * ((int64_t)1 << shift));
    int64_t vq = wrap47(mq * ((int64_t)1 << shift));
    for (int j = 0; j < 5; j++) {
      int64_t ti = prune(vi, j), tq = prune(vq, j);
      d->integ_i[j] = wrap47(flush ? ti : d->integ_i[j] + ti);
      d->integ_q[j] = wrap47(flush ? tq : d->integ_q[j] + tq);
      vi = d->integ_i[j];
      vq = d->integ_q[j];
    }
    if (emit) {
      for (int j = 0; j < 5; j++) {
        int64_t ti = prune(vi, 5 + j), tq = prune(vq, 5 + j);
        vi = wrap47(ti - d->comb_i[j]);
        vq = wrap47(tq - d->comb_q[j]);
        d->comb_i[j] = ti;
        d->comb_q[j] = tq;
      }
      out_re = (double)((vi + ((int64_t)1 << 28)) >> 29);
      out_im = (double)((vq + ((int64_t)1 << 28)) >> 29);
    }
  } else {
    double ph = 2.0 * M_PI * (double)theta / 4294967296.0;
    double cr = cos(ph), sr = sin(ph);
    d->hist_pos = (d->hist_pos + 1) % DDC_HIST;
    d->hist_re[d->hist_pos] = 2.0 * (in_i * cr + in_q * sr);
    d->hist_im[d->hist_pos] = 2.0 * (in_q * cr - in_i * sr);
    if (emit) {
      /* boxcar of length R convolved five times, as the direct filter */
      int len = 5 * (r - 1) + 1;
      static double h[DDC_HIST];
      static int h_r = 0;
      if (h_r != r) {
        double a[DDC_HIST], b[DDC_HIST];
        memset(a, 0, sizeof(a));
        a[0] = 1.0;
        int la = 1;
        for (int s = 0; s < 5; s++) {
          memset(b, 0, sizeof(b));
          for (int i = 0; i < la; i++)
            for (int k = 0; k < r; k++) b[i + k] += a[i];
          la += r - 1;
          memcpy(a, b, sizeof(a));
        }
        double norm = pow((double)r, 5.0);
        for (int i = 0; i < len; i++) h[i] = a[i] / norm;
        h_r = r;
      }
      double sr2 = 0.0, si2 = 0.0;
      for (int k = 0; k < len; k++) {
        int p = (d->hist_pos - k + DDC_HIST) % DDC_HIST;
        sr2 += h[k] * d->hist_re[p];
        si2 += h[k] * d->hist_im[p];
      }
      out_re = sr2;
      out_im = si2;
    }
  }

  if (!emit) return 0;
  out->tok = d->pend_tok;
  out->flush = flush;
  out->restart = restart;
  out->ontime = 0;
  out->epoch = d->epoch;
  out->re = out_re;
  out->im = out_im;
  d->pend_tok = 0;
  return 1;
}

static void gain_stage(mcd_chain_t *c, mcd_item_t *it) {
  if (it->tok) c->gain_r = c->committed.cic_r;
  if (c->kind != MCD_M_KIND_FIXED) return;
  int64_t k = cic_residual(c->gain_r);
  it->re = sat18(((int64_t)it->re * k + (1 << 16)) >> 17);
  it->im = sat18(((int64_t)it->im * k + (1 << 16)) >> 17);
}


/* arithmetic shared by both chains: a fixed chain rounds and saturates, a double chain does not */

#define FX(c) ((c)->kind == MCD_M_KIND_FIXED)

static double shr(const mcd_chain_t *c, double v, int s) {
  return FX(c) ? floor(ldexp(v, -s)) : ldexp(v, -s);
}

static double rnd(const mcd_chain_t *c, double v, int s) {
  return FX(c) ? floor(ldexp(v + ldexp(1.0, s - 1), -s)) : ldexp(v, -s);
}

static double sat(const mcd_chain_t *c, double v, int bits) {
  if (!FX(c)) return v;
  double hi = ldexp(1.0, bits - 1) - 1.0, lo = -ldexp(1.0, bits - 1);
  return v > hi ? hi : v < lo ? lo : v;
}

static double clampd(double v, double lo, double hi) { return v < lo ? lo : v > hi ? hi : v; }

/* channel filter */

static const int hb_taps[4] = {7, 7, 11, 27};
static const int hb_frac[4] = {9, 9, 10, 14};
static const int hb_half[4][14] = {
    {-16, 0, 144, 256},
    {-17, 0, 145, 256},
    {9, 0, -58, 0, 305, 512},
    {30, 0, -86, 0, 198, 0, -400, 0, 766, 0, -1559, 0, 5153, 8192},
};

/* centre tap first */
static const int aa_half[7][17] = {
    {8192, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {5816, 2029, -1232, 341, 269, -436, 261, 13, -175, 164, -49, -51, 81, -40, 0, 33, -20},
    {4756, 2492, -630, -579, 504, 117, -340, 66, 183, -114, -67, 95, 3, -53, 21, 29, -9},
    {4146, 2602, -31, -821, 28, 441, -24, -265, 19, 162, -13, -96, 8, 53, -5, -32, -3},
    {3726, 2556, 339, -747, -301, 339, 245, -151, -182, 53, 121, -5, -70, -11, 37, 19, -9},
    {3452, 2506, 585, -614, -480, 159, 340, 31, -199, -94, 87, 91, -19, -57, -13, 31, 16},
    {3316, 2481, 730, -501, -553, 20, 330, 144, -135, -153, 10, 95, 37, -39, -41, -3, 16},
};

static const uint32_t aa_threshold[6] = {160563, 201851, 239862, 271319, 294257, 315228};

static double hb_coef(int stage, int k) {
  int taps = hb_taps[stage];
  int j = k < taps - 1 - k ? k : taps - 1 - k;
  return hb_half[stage][j];
}

static double aa_coef(int set, int k) {
  int j = k <= 16 ? k : 32 - k;
  return aa_half[set][16 - j];
}

/* The fixed-point rows keep their bits from weight 2^(frac - 3) up, and the
   constant of each filter adds back the mean of what every row drops. */
#define CHFLT_GUARD 3

/* booth width of the pair of a[k], a[0] first */
static const int aa_booth_bits[17] = {6, 7, 7, 7, 8, 8, 8, 9, 9, 10, 10, 10, 11, 11, 12, 13, 15};

/* mean dropped minus dropped, for a row of multiplier m at weight 2^place */
static long long pruned_row(long long m, int place, int drop, long long mean) {
  if (place >= drop) return 0;
  return mean - ((m * (1LL << place)) & ((1LL << drop) - 1));
}

static double hb_pruned(int s, const double *x) {
  int centre = (hb_taps[s] - 1) / 2, drop = hb_frac[s] - CHFLT_GUARD;
  long long fix = 0;
  for (int j = 0; j <= centre; j++) {
    if (hb_half[s][j] == 0) continue;
    long long pre = (long long)x[j] + (j == centre ? 0 : (long long)x[hb_taps[s] - 1 - j]);
    long long rest = hb_half[s][j];
    for (int place = 0; rest != 0; place++) {
      long long digit = (rest & 1) ? 2 - (rest & 3) : 0;
      rest = (rest - digit) / 2;
      if (digit != 0) {
        long long mean = ((1LL << drop) - (1LL << place)) / 2;
        fix += pruned_row(digit > 0 ? pre : -pre - 1, place, drop, mean);
      }
    }
  }
  return (double)fix;
}

static double aa_pruned(int set, const double *x) {
  int drop = 13 - CHFLT_GUARD;
  long long fix = 0;
  for (int j = 0; j <= 16; j++) {
    long long pre = (long long)x[j] + (j == 16 ? 0 : (long long)x[32 - j]);
    long long coef = aa_half[set][16 - j];
    int bits = aa_booth_bits[j];
    for (int place = 0; place < 2 * ((bits + 1) / 2); place += 2) {
      int lo = place - 1, mid = place, hi = place + 1;
      if (mid > bits - 1) mid = bits - 1;
      if (hi > bits - 1) hi = bits - 1;
      int digit = (lo < 0 ? 0 : (int)((coef >> lo) & 1)) + (int)((coef >> mid) & 1) -
                  2 * (int)((coef >> hi) & 1);
      long long m = (digit == 2 || digit == -2) ? 2 * pre : pre;
      long long mean = digit == 2 ? (1LL << (drop - 1)) - (1LL << place)
                       : digit == -2 ? (1LL << (drop - 1))
                                     : ((1LL << drop) - (1LL << place)) / 2;
      if (digit != 0) fix += pruned_row(digit > 0 ? m : -m - 1, place, drop, mean);
    }
  }
  return (double)fix;
}

static void line_push(double *re, double *im, int len, double vr, double vi) {
  memmove(re + 1, re, (size_t)(len - 1) * sizeof(double));
  memmove(im + 1, im, (size_t)(len - 1) * sizeof(double));
  re[0] = vr;
  im[0] = vi;
}

static int chflt_stage(mcd_chain_t *c, mcd_item_t *it) {
  chflt_state_t *f = &c->chflt;
  if (it->tok) {
    f->hb = c->committed.hb > 4 ? 4 : c->committed.hb;
    f->aa_set = 0;
    for (int s = 0; s < 6; s++) f->aa_set += aa_threshold[s] <= c->committed.sps_q16;
  }
  for (int s = 4 - f->hb; s < 4; s++) {
    if (it->flush) {
      memset(f->line_re[s], 0, sizeof(f->line_re[s]));
      memset(f->line_im[s], 0, sizeof(f->line_im[s]));
      f->count[s] = 0;
      f->pend_tok[s] = f->pend_flush[s] = f->pend_restart[s] = 0;
    }
    line_push(f->line_re[s], f->line_im[s], hb_taps[s], it->re, it->im);
    if (f->count[s]++ & 1) {
      f->pend_tok[s] |= it->tok;
      f->pend_flush[s] |= it->flush;
      f->pend_restart[s] |= it->restart;
      return 0;
    }
    double ar = 0.0, ai = 0.0;
    for (int k = 0; k < hb_taps[s]; k++) {
      ar += hb_coef(s, k) * f->line_re[s][k];
      ai += hb_coef(s, k) * f->line_im[s][k];
    }
    if (FX(c)) {
      ar += hb_pruned(s, f->line_re[s]);
      ai += hb_pruned(s, f->line_im[s]);
    }
    it->re = sat(c, rnd(c, ar, hb_frac[s]), 18);
    it->im = sat(c, rnd(c, ai, hb_frac[s]), 18);
    it->tok |= f->pend_tok[s];
    it->flush |= f->pend_flush[s];
    it->restart |= f->pend_restart[s];
    f->pend_tok[s] = f->pend_flush[s] = f->pend_restart[s] = 0;
  }
  if (it->flush) {
    memset(f->aa_re, 0, sizeof(f->aa_re));
    memset(f->aa_im, 0, sizeof(f->aa_im));
  }
  line_push(f->aa_re, f->aa_im, AA_TAPS, it->re, it->im);
  double ar = 0.0, ai = 0.0;
  for (int k = 0; k < AA_TAPS; k++) {
    ar += aa_coef(f->aa_set, k) * f->aa_re[k];
    ai += aa_coef(f->aa_set, k) * f->aa_im[k];
  }
  if (FX(c)) {
    ar += aa_pruned(f->aa_set, f->aa_re);
    ai += aa_pruned(f->aa_set, f->aa_im);
  }
  it->re = sat(c, rnd(c, ar, 13), 18);
  it->im = sat(c, rnd(c, ai, 13), 18);
  return 1;
}

/* timing recovery */

static const int tim_recip[16] = {27776, 26240, 24832, 23552, 22400, 21376, 20352, 19584,
                                  18688, 18048, 17280, 16640, 16128, 15488, 15104, 14592};

#define TIM_ONE 16777216.0
#define TIM_LOW_SPS 163840u
#define TIM_NARROW_BELOW 20
#define TIM_FINE_SYMBOLS 2560
#define TIM_MEAN_LOG 11
#define TIM_COUNT_MAX 4095

static int tim_stage(mcd_chain_t *c, mcd_item_t *it) {
  tim_state_t *t = &c->tim;
  int fx = FX(c);
  if (it->tok) {
    t->sps = c->committed.sps_q16;
    t->code_acq = c->committed.tim_acq;
    t->code_trk = c->committed.tim_trk;
    t->narrow = c->committed.rolloff < TIM_NARROW_BELOW && c->committed.mod == MCD_M_MOD_8PSK;
    t->n30 = ldexp((double)t->sps, 13);
    t->l30 = t->n30 - floor(t->n30 / 32.0);
    t->h30 = t->n30 + floor(t->n30 / 32.0);
    t->n24 = ldexp((double)t->sps, 7);
  }
  if (it->tok && !it->flush) t->pend_tok = 1;

  double pos_rel;
  if (it->flush) {
    memset(t->x_re, 0, sizeof(t->x_re));
    memset(t->x_im, 0, sizeof(t->x_im));
    pos_rel = 0.0;
    t->next_ontime = 1;
    t->integ = t->n30;
    t->step = t->n24;
    t->power = 0.0;
    t->count = 0;
    memset(t->y_re, 0, sizeof(t->y_re));
    memset(t->y_im, 0, sizeof(t->y_im));
    memset(t->m_re, 0, sizeof(t->m_re));
    memset(t->m_im, 0, sizeof(t->m_im));
    t->edge_re = t->edge_im = t->medge_re = t->medge_im = t->n_re = t->n_im = 0.0;
  } else {
    pos_rel = t->pos - TIM_ONE;
  }
  double x0r = t->x_re[0], x1r = t->x_re[1], x2r = t->x_re[2], x3r = it->re;
  double x0i = t->x_im[0], x1i = t->x_im[1], x2i = t->x_im[2], x3i = it->im;
  t->x_re[0] = x1r;
  t->x_re[1] = x2r;
  t->x_re[2] = x3r;
  t->x_im[0] = x1i;
  t->x_im[1] = x2i;
  t->x_im[2] = x3i;

  if (!(pos_rel >= 0.0 && pos_rel < TIM_ONE)) {
    t->pos = pos_rel;
    return 0;
  }

  double mu = fx ? floor(pos_rel / 16384.0) : pos_rel / 16384.0;
  double mu2 = shr(c, mu * mu, 10);
  double mu3 = shr(c, mu2 * mu, 10);
  double c1r = x2r - x0r, c1i = x2i - x0i;
  double c2r = 2 * x0r - 5 * x1r + 4 * x2r - x3r, c2i = 2 * x0i - 5 * x1i + 4 * x2i - x3i;
  double c3r = 3 * (x1r - x2r) + x3r - x0r, c3i = 3 * (x1i - x2i) + x3i - x0i;
  double tr = shr(c, c1r * mu, 4) + shr(c, c2r * mu2, 4) + shr(c, c3r * mu3, 4);
  double ti = shr(c, c1i * mu, 4) + shr(c, c2i * mu2, 4) + shr(c, c3i * mu3, 4);
  double yur = shr(c, x1r * 128.0 + (fx ? 64.0 : 0.0) + tr, 7);
  double yui = shr(c, x1i * 128.0 + (fx ? 64.0 : 0.0) + ti, 7);
  double yr = sat(c, yur, 18), yi = sat(c, yui, 18);

  /* difference against the stored edge value of the strobe's own kind, which gives the Gardner pair of
     the prefiltered stream */
  int ontime = t->next_ontime;
  t->next_ontime = !ontime;
  double pr = ontime ? t->edge_re : t->medge_re, pi = ontime ? t->edge_im : t->medge_im;
  double dr = pr - yur, di = pi - yui;
  if (ontime) {
    int k = t->count;
    int code = k < 512 ? t->code_acq : t->code_trk;
    if (t->narrow && k >= TIM_FINE_SYMBOLS) code = t->code_trk + 2 > 15 ? 15 : t->code_trk + 2;

    /* the third gear starts from the mean of the integrator over the strobes before it */
    int sum_from = TIM_FINE_SYMBOLS - (1 << TIM_MEAN_LOG);
    if (k >= sum_from && k < TIM_FINE_SYMBOLS)
      t->integ_sum = (k == sum_from ? 0.0 : t->integ_sum) + (t->integ - t->n30);
    if (t->narrow && k == TIM_FINE_SYMBOLS) t->integ = t->n30 + shr(c, t->integ_sum, TIM_MEAN_LOG);

    int low = t->sps < TIM_LOW_SPS;
    double ep = 0.0, ei = 0.0;
    if (k >= 16) {
      double wc = t->power < 1024.0 ? 1024.0 : t->power;
      if (fx) {
        int e = 63 - __builtin_clzll((uint64_t)wc);
        int j = (int)(((uint64_t)wc >> (e - 4)) & 15);
        double msr = sat(c, floor(ldexp(-t->n_re * tim_recip[j], -(e - 5 + code + low))), 20);
        double msi = sat(c, floor(ldexp(-t->n_im * tim_recip[j], -(e - 5 + code + low))), 20);
        ep = sat(c, msr * dr + msi * di, 31);
        ei = floor(ldexp(ep, -code));
      } else {
        ep = 0.875 * ldexp(-(t->n_re * dr + t->n_im * di), 20 - code - low) / wc;
        ei = ldexp(ep, -code);
      }
    }
    double integ_bound = floor(t->n30 / 2048.0) + floor(t->n30 / 4096.0);
    double integ = clampd(t->integ + ei, t->n30 - integ_bound, t->n30 + integ_bound);
    double u = clampd(t->integ + ep + ei, t->l30, t->h30);
    /* power of the low-passed stream at the last on-time strobe, which a neighbour near the top of the
       band barely reaches */
    double vr = t->m_re[1] + 2.0 * t->y_re[0] + t->m_re[0], vi = t->m_im[1] + 2.0 * t->y_im[0] + t->m_im[0];
    double q;
    if (fx) {
      double a = floor(vr / 64.0) * floor(vr / 64.0), b = floor(vi / 64.0) * floor(vi / 64.0);
      q = a + b + floor(a / 2.0) + floor(b / 2.0);
    } else {
      q = 1.5 * (vr * vr + vi * vi) / 4096.0;
    }
    t->power += shr(c, q - t->power, k < 16 ? 2 : 7);
    t->count = k < TIM_COUNT_MAX ? k + 1 : TIM_COUNT_MAX;
    t->integ = integ;
    t->edge_re = 3.0 * yr - 4.0 * t->y_re[0] + 3.0 * t->y_re[1] - t->y_re[2];
    t->edge_im = 3.0 * yi - 4.0 * t->y_im[0] + 3.0 * t->y_im[1] - t->y_im[2];
    t->y_re[2] = t->y_re[1];
    t->y_im[2] = t->y_im[1];
    t->y_re[1] = t->y_re[0];
    t->y_im[1] = t->y_im[0];
    t->y_re[0] = yr;
    t->y_im[0] = yi;
    t->pos = pos_rel + t->step;
    t->step = shr(c, u, 6);
  } else {
    t->medge_re = 2.0 * yr - 2.0 * t->m_re[0] + t->m_re[1];
    t->medge_im = 2.0 * yi - 2.0 * t->m_im[0] + t->m_im[1];
    t->m_re[1] = t->m_re[0];
    t->m_im[1] = t->m_im[0];
    t->m_re[0] = yr;
    t->m_im[0] = yi;
    t->n_re = dr;
    t->n_im = di;
    t->pos = pos_rel + t->step;
  }

  it->re = yr;
  it->im = yi;
  it->ontime = ontime;
  if (it->flush) {
    it->tok |= t->pend_tok;
    t->pend_tok = 0;
    t->epoch_out = it->epoch;
  } else if (ontime && t->pend_tok) {
    it->tok = 1;
    t->pend_tok = 0;
    t->epoch_out = it->epoch;
  } else {
    it->tok = 0;
  }
  it->epoch = t->epoch_out;
  return 1;
}

double mcd_chain_tim_offset_ppm(const mcd_chain_t *c) {
  return c->tim.n30 > 0.0 ? (c->tim.integ / c->tim.n30 - 1.0) * 1e6 : 0.0;
}

/* matched filter */

static double rrc_pulse(double t, double beta) {
  if (t == 0.0) return 1.0 - beta + 4.0 * beta / M_PI;
  if (fabs(fabs(t) - 1.0 / (4.0 * beta)) < 1e-12) {
    return beta / M_SQRT2 *
           ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * beta)) + (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * beta)));
  }
  return (sin(M_PI * t * (1.0 - beta)) + 4.0 * beta * t * cos(M_PI * t * (1.0 + beta))) /
         (M_PI * t * (1.0 - 16.0 * beta * beta * t * t));
}

static double rrc_spectrum(double nu, double beta) {
  double a = fabs(nu);
  if (a <= (1.0 - beta) / 2.0) return 1.0;
  if (a >= (1.0 + beta) / 2.0) return 0.0;
  return sqrt(0.5 * (1.0 + cos(M_PI / beta * (a - (1.0 - beta) / 2.0))));
}

/* unity DC gain, rounded half up in the fixed-point model with the residue in the centre tap */
static void mf_quantize(mcd_chain_t *c, const double *g, double *h) {
  double sum = 0.0, rest = 0.0;
  for (int k = 0; k < 33; k++) sum += g[k];
  for (int k = 0; k < 33; k++) {
    if (k == 16) continue;
    h[k] = FX(c) ? floor(512.0 * g[k] / sum + 0.5) : 512.0 * g[k] / sum;
    rest += h[k];
  }
  h[16] = 512.0 - rest;
}

static void mf_design(mcd_chain_t *c, int rolloff, double *h) {
  if (rolloff < 5 || rolloff > 35) {
    memset(h, 0, 33 * sizeof(double));
    return;
  }
  double beta = rolloff / 100.0, g[33];
  for (int k = 0; k < 33; k++) g[k] = rrc_pulse((k - 16) / 2.0, beta);
  mf_quantize(c, g, h);
}

/* channels below roll-off 0.20 acquire with the 0.35 design until the estimate is applied */
#define MF_ACQ_ROLLOFF 35
#define MF_ACQ_BELOW 20

/* an hb = 0 channel below 4 samples per symbol acquires at every roll-off with the 0.35 design
   divided by the five-stage CIC response at R = 5 and the centre of its SPS bin */
#define MF_DROOP_BINS 16
#define MF_DROOP_POINTS 2000
#define MF_DROOP_SPAN 0.7

static double mf_droop_pulse[MF_DROOP_BINS][33];
static int mf_droop_ready;

static void mf_droop_design(mcd_chain_t *c, int bin, double *h) {
  if (!mf_droop_ready) {
    double beta = MF_ACQ_ROLLOFF / 100.0;
    for (int b = 0; b < MF_DROOP_BINS; b++) {
      double sps = 2.0 + (2.0 * b + 1.0) / 16.0, weight[2 * MF_DROOP_POINTS + 1];
      for (int i = -MF_DROOP_POINTS; i <= MF_DROOP_POINTS; i++) {
        double nu = MF_DROOP_SPAN * i / MF_DROOP_POINTS, x = M_PI * nu / sps;
        double cic = fabs(nu) < 1e-9 ? 1.0 : pow(sin(x) / (5.0 * sin(x / 5.0)), 5);
        weight[i + MF_DROOP_POINTS] = rrc_spectrum(nu, beta) / cic;
      }
      for (int k = 0; k < 33; k++) {
        double t = (k - 16) / 2.0, acc = 0.0;
        for (int i = -MF_DROOP_POINTS; i <= MF_DROOP_POINTS; i++) {
          acc += weight[i + MF_DROOP_POINTS] * cos(2.0 * M_PI * (MF_DROOP_SPAN * i / MF_DROOP_POINTS) * t);
        }
        mf_droop_pulse[b][k] = acc;
      }
    }
    mf_droop_ready = 1;
  }
  mf_quantize(c, mf_droop_pulse[bin], h);
}

static int mf_droop_channel(const mcd_cfg_t *cfg) { return cfg->hb == 0 && (cfg->sps_q16 >> 17) == 1; }

static int32_t mf_table[128];
static int mf_table_ready;

static void mf_rotate(mcd_chain_t *c, uint32_t theta, double dtheta, double *re, double *im) {
  double a = *re, b = *im, cs, sn;
  if (!FX(c)) {
    double ph = 2.0 * M_PI * dtheta / 4294967296.0;
    *re = a * cos(ph) - b * sin(ph);
    *im = a * sin(ph) + b * cos(ph);
    return;
  }
  if (!mf_table_ready) {
    for (int i = 0; i < 128; i++) mf_table[i] = (int32_t)floor(1023.0 * sin(M_PI * (2.0 * i + 1.0) / 512.0) + 0.5);
    mf_table_ready = 1;
  }
  int q = theta >> 30, i = (theta >> 23) & 127;
  double ta = mf_table[i], tb = mf_table[127 - i];
  switch (q) {
    case 0: cs = tb; sn = ta; break;
    case 1: cs = -ta; sn = tb; break;
    case 2: cs = -tb; sn = -ta; break;
    default: cs = ta; sn = -tb; break;
  }
  double k1 = cs * (a + b), k2 = a * (sn - cs), k3 = b * (cs + sn);
  *re = sat(c, floor((k1 - k3 + 512.0) / 1024.0), 18);
  *im = sat(c, floor((k1 + k2 + 512.0) / 1024.0), 18);
}

/* estimate of symbol sym from mcd_car, loaded at symbol sym + MCD_EST_DELAY; a returned estimate
   (acq set) keeps the acquisition design */
static void mf_estimate(mcd_chain_t *c, int sym, int rcnt, double value, int acq) {
  mf_state_t *f = &c->mf;
  f->load_pending = 1;
  f->load_sym = (sym + 8) & 255;
  f->load_rcnt = rcnt;
  f->load_value = value;
  f->load_acq = acq;
}

static void mf_stage(mcd_chain_t *c, mcd_item_t *it) {
  mf_state_t *f = &c->mf;
  int fx = FX(c);
  if (it->tok) {
    int rolloff = c->committed.rolloff;
    mf_design(c, rolloff, f->coef);
    f->wide = rolloff >= 5 && rolloff < MF_ACQ_BELOW;
    if (mf_droop_channel(&c->committed)) {
      mf_droop_design(c, (int)((c->committed.sps_q16 >> 13) & 15), f->acq_coef);
      f->wide = 1;
    } else {
      mf_design(c, MF_ACQ_ROLLOFF, f->acq_coef);
    }
  }
  if (it->flush) {
    memset(f->line_re, 0, sizeof(f->line_re));
    memset(f->line_im, 0, sizeof(f->line_im));
    f->phase = f->word = 0;
    f->dphase = f->dword = 0.0;
    f->sym = 0;
    f->rcnt = (f->rcnt + 1) & 3;
    f->step_armed = 0;
    f->discarded += f->load_pending;
    f->load_pending = 0;
    f->acquiring = 1;
  }

  /* coarse derotator */
  uint32_t theta = f->phase;
  double dtheta = f->dphase, step = 0.0;
  if (it->tok && !it->flush) {
    f->step_armed = 1;
    f->step_count = c->ctl_mf_gdelay;
    f->step_value = (double)c->ctl_mf_fstep;
  }
  if (f->step_armed) {
    if (f->step_count == 0) {
      step += f->step_value;
      f->step_armed = 0;
    } else {
      f->step_count--;
    }
  }
  if (it->ontime) {
    if (f->load_pending && f->load_sym == f->sym) {
      if (f->load_rcnt == f->rcnt) {
        step += f->load_value;
        if (!f->load_acq) f->acquiring = 0;
      } else {
        f->dropped++;
      }
      f->load_pending = 0;
    }
    f->sym = (f->sym + 1) & 255;
  }
  if (fx) {
    f->word += (uint32_t)(int64_t)step;
    f->phase += f->word;
  } else {
    f->dword += step;
    f->dphase = fmod(f->dphase + f->dword, 4294967296.0);
  }
  mf_rotate(c, theta, dtheta, &it->re, &it->im);

  /* matched filter */
  line_push(f->line_re, f->line_im, 33, it->re, it->im);
  const double *h = f->acquiring && f->wide ? f->acq_coef : f->coef;
  double ar = 0.0, ai = 0.0;
  for (int k = 0; k < 33; k++) {
    ar += h[k] * f->line_re[k];
    ai += h[k] * f->line_im[k];
  }
  it->re = sat(c, rnd(c, ar, 9), 18);
  it->im = sat(c, rnd(c, ai, 9), 18);
}

/* agc and equalizer */

#define EQ_LINE (EQ_TAPS + EQ_WIN)

/* error part to the nearest power of two in the log domain, zero below 48, clamped from 3072 */
static double eq_quantize(double v) {
  double a = fabs(v);
  int level = 0;
  for (int t = 48; t <= 3072 && a >= t; t *= 2) level++;
  return level ? (v < 0.0 ? -1.0 : 1.0) * ldexp(1.0, level + 5) : 0.0;
}

static void eq_stage(mcd_chain_t *c, mcd_item_t *it) {
  eq_state_t *e = &c->eq;
  int fx = FX(c);
  if (it->tok) {
    e->target = c->committed.agc_target;
    e->rate = c->committed.agc_rate;
    e->cma = c->committed.cma_mu;
    e->lms = c->committed.lms_mu;
    e->freeze = c->committed.freeze;
    const mcd_cfg_t *cfg = &c->committed;
    int seeded = mf_droop_channel(cfg) && cfg->mod == MCD_M_MOD_8PSK;
    e->seed_bin = seeded ? (int)((cfg->sps_q16 >> 13) & 15) : -1;
  }
  if (it->flush) {
    e->rcnt = (e->rcnt + 1) & 3;
    e->gain = 131072.0;
    e->agc_err = 0.0;
    e->sym = 0;
    memset(e->line_re, 0, sizeof(e->line_re));
    memset(e->line_im, 0, sizeof(e->line_im));
    memset(e->w_re, 0, sizeof(e->w_re));
    memset(e->w_im, 0, sizeof(e->w_im));
    e->w_re[4] = 262144.0;

    /* LMS takes tens of thousands of symbols to learn the droop at the band edge, so start from its inverse */
    if (e->seed_bin >= 0) {
      for (int m = 0; m < EQ_TAPS; m++) e->w_re[m] = eq_seed_taps[e->seed_bin][m];
    }
  }
  int64_t k = e->sym;
  if (it->ontime && k >= 1) {
    e->gain = clampd(e->gain + shr(c, e->agc_err, e->rate), 0.0, 524287.0);
  }
  double ex = floor(e->gain / 32768.0);
  double frac = e->gain - ex * 32768.0;
  double mant = 32768.0 + (fx ? 128.0 * floor(frac / 128.0) : frac);
  double xr = sat(c, rnd(c, it->re * mant * ldexp(1.0, (int)ex), 19), 16);
  double xi = sat(c, rnd(c, it->im * mant * ldexp(1.0, (int)ex), 19), 16);
  line_push(e->line_re, e->line_im, EQ_LINE, sat(c, rnd(c, xr, 7), 9), sat(c, rnd(c, xi, 7), 9));
  if (it->ontime) {
    double ax = fabs(xr), ay = fabs(xi);
    double det = fmax(ax, ay) + shr(c, fmin(ax, ay), 1);
    e->agc_err = e->target - det;
  }

  /* filter on on-time items only, with the taps before this item's own update */
  double yr = 0.0, yi = 0.0;
  if (it->ontime) {
    for (int m = 0; m < EQ_TAPS; m++) {
      double wr = shr(c, e->w_re[m], 10), wi = shr(c, e->w_im[m], 10);
      yr += wr * e->line_re[m] - wi * e->line_im[m];
      yi += wr * e->line_im[m] + wi * e->line_re[m];
    }
    yr = sat(c, rnd(c, yr, 1), 18);
    yi = sat(c, rnd(c, yi, 1), 18);
  }

  if (it->ontime) {
    int hold = 1 << (e->rate + 2 < 10 ? e->rate + 2 : 10);
    int slot = (int)(k % 4);
    int tag_ok = e->fb_rcnt[slot] == e->rcnt && e->fb_tag[slot] == (int)((k - 4) & 255);
    if (k >= 4 && k >= hold && !e->freeze && tag_ok) {
      int track = e->fb_track[slot];
      double er = track ? e->fb_re[slot] : e->cma_re[slot];
      double ei = track ? e->fb_im[slot] : e->cma_im[slot];
      if (fx) {
        er = eq_quantize(er);
        ei = eq_quantize(ei);
      }
      int s = (track ? e->lms : e->cma) + 1;
      for (int m = 0; m < EQ_TAPS; m++) {
        double ur = e->line_re[8 + m], ui = e->line_im[8 + m];
        double gr = er * ur + ei * ui;
        double gi = ei * ur - er * ui;
        e->w_re[m] = sat(c, e->w_re[m] + rnd(c, gr, s), 20);
        e->w_im[m] = sat(c, e->w_im[m] + rnd(c, gi, s), 20);
      }
    }
    double tr = shr(c, yr, 6), ti = shr(c, yi, 6);
    double cm = sat(c, 2048.0 - shr(c, tr * tr + ti * ti, 3), 13);
    e->cma_re[slot] = sat(c, rnd(c, tr * cm, 5), 16);
    e->cma_im[slot] = sat(c, rnd(c, ti * cm, 5), 16);
    /* the word mcd_car returns for this symbol carries this restart count */
    e->fb_rcnt[slot] = e->rcnt;
    e->sym = k + 1;
  }
  it->mf_re = xr;
  it->mf_im = xi;
  it->re = yr;
  it->im = yi;
}

/* carrier recovery */

static int32_t car_table[256];
static int car_table_ready;

static void car_table_init(void) {
  if (car_table_ready) return;
  for (int i = 0; i < 256; i++) car_table[i] = (int32_t)lround(2047.0 * sin(M_PI * (2.0 * i + 1.0) / 1024.0));
  car_table_ready = 1;
}

static double sgn(double v) { return v >= 0.0 ? 1.0 : -1.0; }

/* larger part plus half the smaller, as the agc detector forms it */
static int car_magnitude(int c, int s) {
  int a = abs(c), b = abs(s);
  return a > b ? a + (b >> 1) : b + (a >> 1);
}

/* decision at radius 8192 and phase error, as the carrier loop and the demapper make it */
static void car_decide(int fx, int mod, double yr, double yi, double *pr, double *pi, double *err, int *sector) {
  double ax = fabs(yr), ay = fabs(yi);
  double v = sgn(yr) * yi - sgn(yi) * yr;
  double tan_num = fx ? 53.0 : 128.0 * tan(M_PI / 8.0);
  double diag = fx ? 5793.0 : 8192.0 * M_SQRT1_2;
  double qerr = fx ? floor(45.0 * v / 64.0) : v * M_SQRT1_2;
  if (mod == MCD_M_MOD_BPSK || (mod == MCD_M_MOD_8PSK && 128.0 * ay <= tan_num * ax)) {
    *pr = 8192.0 * sgn(yr);
    *pi = 0.0;
    *err = sgn(yr) * yi;
    *sector = 0;
  } else if (mod == MCD_M_MOD_8PSK && 128.0 * ax <= tan_num * ay) {
    *pr = 0.0;
    *pi = 8192.0 * sgn(yi);
    *err = -sgn(yi) * yr;
    *sector = 1;
  } else {
    *pr = diag * sgn(yr);
    *pi = diag * sgn(yi);
    *err = qerr;
    *sector = 2;
  }
}

static double car_wrap(const mcd_chain_t *c, double v, int bits) {
  if (!FX(c)) return v;
  double span = ldexp(1.0, bits);
  return v - span * floor((v + span / 2.0) / span);
}

/* counts after E of the estimate's send and of the last symbol with run clear */
#define CAR_SEND 9
#define CAR_START 38

/* second estimate on the centred stream: length of its sums, incoherent threshold and bound of the load */
#define CAR_CHECK_LEN 512
#define CAR_CHECK_COH 48
#define CAR_CHECK_DEV (3.0 * 4194304.0)

/* misses in a row that end the frame lock, and the longest distance between finds */
#define CAR_FRAME_MISSES 4
#define CAR_FRAME_MAX 65535
#define CAR_OWED_WINDOWS 31

static double car_phase_mod(double v) {
  v = fmod(v, 4294967296.0);
  return v < 0.0 ? v + 4294967296.0 : v;
}

static const int car_cordic_step[10] = {512, 302, 160, 81, 41, 20, 10, 5, 3, 1};

/* angle in 2^-12 cycles, from -2048 to 2047 */
static double car_angle(const mcd_chain_t *c, double x, double y, int width) {
  if (!FX(c)) {
    if (x == 0.0 && y == 0.0) return 0.0;
    return atan2(y, x) / (2.0 * M_PI) * 4096.0;
  }
  int64_t xi = (int64_t)x, yi = (int64_t)y;
  int s = 0;
  while (s < width - 12 && ((xi >> s) < -2048 || (xi >> s) > 2047 || (yi >> s) < -2048 || (yi >> s) > 2047)) s++;
  int64_t u = xi >> s, v = yi >> s, z = 0;
  if (u < 0) {
    u = -u;
    v = -v;
    z = 2048;
  }
  for (int i = 0; i < 10; i++) {
    int64_t nu = v >= 0 ? u + (v >> i) : u - (v >> i);
    int64_t nv = v >= 0 ? v - (u >> i) : v + (u >> i);
    z += v >= 0 ? car_cordic_step[i] : -car_cordic_step[i];
    u = nu;
    v = nv;
  }
  z &= 4095;
  return (double)(z >= 2048 ? z - 4096 : z);
}

static int32_t car_unit[64];
static int car_unit_ready;

/* unit phasor of an angle in 2^-12 cycles, 511 at full scale in the fixed chain */
static void car_phasor(const mcd_chain_t *c, double t, double *re, double *im) {
  if (!FX(c)) {
    *re = cos(2.0 * M_PI * t / 4096.0);
    *im = sin(2.0 * M_PI * t / 4096.0);
    return;
  }
  if (!car_unit_ready) {
    for (int i = 0; i < 64; i++) car_unit[i] = (int32_t)floor(511.0 * sin(M_PI * (2.0 * i + 1.0) / 256.0) + 0.5);
    car_unit_ready = 1;
  }
  int ti = (int)((int64_t)t & 4095), q = ti >> 10, i = (ti >> 4) & 63;
  double ua = car_unit[i], ub = car_unit[63 - i];
  switch (q) {
    case 0: *im = ua; *re = ub; break;
    case 1: *im = ub; *re = -ua; break;
    case 2: *im = -ua; *re = -ub; break;
    default: *im = -ub; *re = ua; break;
  }
}

typedef struct {
  int lock;
  int carlock;
  int track;
  int slip;
} car_flags_t;

/* droop correction of the lag-one angle for a channel whose CIC output has fewer than 4 samples per symbol */
static void car_droop(int mod, const mcd_cfg_t *cfg, int *gain, int *term) {
  static const double kappa[3] = {5.8, 4.3, 3.8};
  *gain = 64;
  *term = 0;
  if (cfg->hb != 0 || (cfg->sps_q16 >> 17) != 1) return;
  int bin = (int)((cfg->sps_q16 >> 13) & 15), m = mod == MCD_M_MOD_BPSK ? 1 : mod == MCD_M_MOD_QPSK ? 2 : 3;
  double q = 2.0 + (2.0 * bin + 1.0) / 16.0;
  double pull = m == 3 ? 2.3 / (q * q) - 0.104 : 0.0;
  *gain = (int)floor(64.0 / (1.0 - pull) + 0.5);
  *term = (int)floor(2.0 * *gain * kappa[m - 1] / (q * q) + 0.5);
}

/* Notes that keep one carrier jump to one slip. seen: the detector counted it
   and the next turn counts nothing. owed: a turn counted it, and the detector's
   next slip in that direction within 31 short windows counts nothing. */
static void slip_note(car_state_t *p, int owned, int counted, int slip_sync, int turn, int zero_hit,
                      int close_short, int rot, int order) {
  if (counted && !slip_sync) {
    p->seen = 1;
    p->aged = 0;
  } else if (turn) {
    p->seen = p->aged = 0;
  } else if (zero_hit && p->seen) {
    p->seen = !p->aged;
    p->aged = !p->aged;
  }

  if (slip_sync && !counted) {
    p->owed = CAR_OWED_WINDOWS;
    p->owed_up = rot <= order / 2;
    p->owed_down = rot >= order / 2;
  } else if (slip_sync || owned) {
    p->owed = 0;
  } else if (close_short && p->owed) {
    p->owed--;
  }
  if (!p->owed) p->owed_up = p->owed_down = 0;
}

static int car_stage(mcd_chain_t *c, mcd_item_t *it, car_flags_t *flags) {
  car_state_t *p = &c->car;
  int fx = FX(c);
  if (it->tok) {
    p->mod = c->committed.mod;
    p->loop = (uint32_t)c->committed.car_acq | ((uint32_t)c->committed.car_trk << 4) |
              ((uint32_t)c->committed.gear << 16);
    p->sync_en = c->committed.sync_en;
    p->sync_t = c->committed.sync_t;
    p->sync = c->committed.sync;
    p->epoch = it->epoch;
    car_droop(p->mod, &c->committed, &p->droop_gain, &p->droop_term);
  }
  if (it->flush) p->rcnt = (p->rcnt + 1) & 3;

  /* estimator, every item with its own flags */
  if (it->flush) {
    p->last_angle = 0.0;
    memset(p->ontime_angle, 0, sizeof(p->ontime_angle));
    p->lag_re = p->lag_im = 0.0;
    memset(p->pow_re, 0, sizeof(p->pow_re));
    memset(p->pow_im, 0, sizeof(p->pow_im));
  }
  double phi = car_angle(c, it->mf_re, it->mf_im, 18);
  double lr, li;
  car_phasor(c, phi - p->last_angle, &lr, &li);
  p->lag_re = car_wrap(c, p->lag_re + lr, 22);
  p->lag_im = car_wrap(c, p->lag_im + li, 22);
  p->last_angle = phi;

  if (!it->ontime) {
    p->pend_tok |= it->tok;
    p->pend_flush |= it->flush;
    p->pend_restart |= it->restart;
    return 0;
  }
  it->tok |= p->pend_tok;
  it->flush |= p->pend_flush;
  it->restart |= p->pend_restart;
  p->pend_tok = p->pend_flush = p->pend_restart = 0;
  if (it->flush) {
    p->phase = 0;
    p->freq = 0;
    p->dphase = p->dfreq = 0.0;
    p->sym = 0;
    p->code = p->track = p->ref_valid = 0;
    p->ref_freq = 0.0;
    p->count = p->run = p->carlock = p->agree = p->miss = p->coh = p->low = p->reject = 0;
    p->incoherent = 0;
    p->copy = p->est = 0.0;
    p->sum_c = p->sum_s = p->short_c = p->short_s = 0;
    p->trusted = p->fill = p->seen = p->aged = p->prev = p->prev_rot = 0;
    p->frame = p->period = p->since = p->misses = 0;
    memset(p->hist, 0, sizeof(p->hist));
    p->octant = p->octant_valid = p->turn = p->slip_run = p->slip_sign = p->windows = 0;
    p->owed = p->owed_up = p->owed_down = 0;
    p->angle_lag = 0.0;
    memset(p->angle_pow, 0, sizeof(p->angle_pow));
  }

  int m = p->mod == MCD_M_MOD_BPSK ? 1 : p->mod == MCD_M_MOD_QPSK ? 2 : 3;
  int order = 1 << m;
  int est_end = m == 3 ? 2048 : 1536, block = m == 3 ? 2048 : 1024;
  int hitless = it->tok && !it->flush;
  int a = p->count, run = p->run;
  double range = 15.0 * ldexp(1.0, 25);
  double droop = shr(c, p->copy * p->droop_term, 6);

  /* power sums of the on-time items and the events on the sums, again on the centred stream while a QPSK loop
     pulls in. An 8PSK loop would take the residual modulo Rs/8 and could hold a wrong candidate still, and a
     BPSK loop loaded far from the coarse word fails rule 2, so both do without. */
  int recheck = run && !p->track && m == 2;
  int check_first = est_end + CAR_START + 1, check_close = check_first + CAR_CHECK_LEN;
  if ((!run && a >= est_end - 1024 && a <= est_end - 1) || (recheck && a >= check_first && a < check_close)) {
    for (int d = 0; d < CAR_LAGS; d++) {
      double pr, pi;
      car_phasor(c, order * (phi - p->ontime_angle[(1 << d) - 1]), &pr, &pi);
      p->pow_re[d] = car_wrap(c, p->pow_re[d] + pr, 22);
      p->pow_im[d] = car_wrap(c, p->pow_im[d] + pi, 22);
    }
  }
  memmove(p->ontime_angle + 1, p->ontime_angle, 15 * sizeof(double));
  p->ontime_angle[0] = phi;
  if (!run && a == 0) {
    p->lag_re = p->lag_im = 0.0;
  } else if ((!run && a == est_end) || (run && a % block == 0)) {
    /* the first estimate is taken behind the droop-compensated design of mcd_mf */
    double gain = run ? p->droop_gain : 64.0;
    p->angle_lag = sat(c, rnd(c, gain * car_angle(c, p->lag_re, p->lag_im, 22), 6), 12);
    p->lag_re = p->lag_im = 0.0;
  }
  if (!run && a == est_end - 1025) {
    memset(p->pow_re, 0, sizeof(p->pow_re));
    memset(p->pow_im, 0, sizeof(p->pow_im));
  }

  /* lag 1 closes at E - 1, lags 2 to 16 from E + 1 on, after the lag-one sum */
  for (int d = 0; d < CAR_LAGS; d++) {
    if (!run && a == est_end + (d == 0 ? -1 : d)) {
      p->angle_pow[d] = car_angle(c, p->pow_re[d], p->pow_im[d], 22);
      p->pow_re[d] = p->pow_im[d] = 0.0;
    }
  }

  /* residual after the coarse word, refined from zero by the same steps */
  if (recheck && a == check_close) {
    p->est = 0.0;
    for (int d = 0; d < CAR_LAGS; d++) {
      double angle = car_angle(c, p->pow_re[d], p->pow_im[d], 22);
      int s = 4 - d;
      double k = floor((shr(c, p->est, s) - angle + 2048.0) / 4096.0);
      p->est = car_wrap(c, (angle + k * 4096.0) * ldexp(1.0, s), 22);
      p->pow_re[d] = p->pow_im[d] = 0.0;
    }
  }

  /* lag-one angle (zero for BPSK) refined by the nearest candidates of lags 1 to 16 */
  if (!run && a == est_end + 4)
    p->est = car_wrap(c, (m == 1 ? 0.0 : p->angle_lag * ldexp(1.0, m + 6)) - shr(c, droop, 16 - m), 22);
  for (int d = 0; d < CAR_LAGS; d++) {
    if (!run && a == est_end + 5 + d) {
      int s = 4 - d;
      double k = floor((shr(c, p->est, s) - p->angle_pow[d] + 2048.0) / 4096.0);
      p->est = car_wrap(c, (p->angle_pow[d] + k * 4096.0) * ldexp(1.0, s), 22);
    }
  }
  double word = car_wrap(c, -p->est * ldexp(1.0, 15 - m), 32);

  /* an estimate that would leave the range returns the coarse word to zero instead */
  if (hitless) p->copy = car_wrap(c, p->copy + (double)c->ctl_mf_fstep, 32);
  if (!run && a == est_end + CAR_SEND) {
    if (fabs(2.0 * (p->copy + word)) > range) {
      p->est = shr(c, p->copy, 15 - m);
      word = car_wrap(c, -p->est * ldexp(1.0, 15 - m), 32);
      p->reject = 1;
    }
    mf_estimate(c, (int)(p->sym & 255), p->rcnt, word, p->reject);
    if (!p->est_sent) p->first_word = word;
    p->est_sent++;
  }
  if (!run && a == est_end + CAR_SEND + 8) p->copy = car_wrap(c, p->copy + word, 32);

  /* carrier derotator */
  double cs, sn;
  if (fx) {
    car_table_init();
    int q = p->phase >> 30, i = (p->phase >> 22) & 0xFF;
    double ti = car_table[i], tj = car_table[255 - i];
    switch (q) {
      case 0: sn = ti; cs = tj; break;
      case 1: sn = tj; cs = -ti; break;
      case 2: sn = -ti; cs = -tj; break;
      default: sn = -tj; cs = ti; break;
    }
  } else {
    double ang = 2.0 * M_PI * p->dphase / 4294967296.0;
    cs = 2048.0 * cos(ang);
    sn = 2048.0 * sin(ang);
  }
  double xa = it->re, xb = it->im;
  double k1 = cs * (xa + xb), k2 = xa * (sn - cs), k3 = xb * (cs + sn);
  double yr = sat(c, shr(c, k1 - k3, 11), 18);
  double yi = sat(c, shr(c, k1 + k2, 11), 18);

  double pr, pi, e;
  int sector;
  car_decide(fx, p->mod, yr, yi, &pr, &pi, &e, &sector);
  int quad = yr >= 0.0 ? (yi >= 0.0 ? 0 : 3) : (yi >= 0.0 ? 1 : 2);
  int dec = m == 1 ? (yr >= 0.0 ? 0 : 1) : m == 2 ? quad
            : sector == 0 ? (yr >= 0.0 ? 0 : 4) : sector == 1 ? (yi >= 0.0 ? 2 : 6) : 2 * quad + 1;

  /* sync-word correlator, counts of a full window */
  int sync_on = run && p->sync_en, full = 0, best = 0, best_count = -1;
  memmove(p->hist + 1, p->hist, 31 * sizeof(int));
  p->hist[0] = dec;
  if (sync_on) {
    full = p->fill == 31;
    if (full) {
      for (int r = 0; r < order; r++) {
        int count = 0;
        for (int j = 0; j < 32; j++) count += p->hist[j] == (r + (int)((p->sync >> j) & 1) * order / 2) % order;
        if (count > best_count) {
          best = r;
          best_count = count;
        }
      }
    }
  }

  /* agree and range terms, with the integrator before this symbol's update */
  double f32 = fx ? (double)(p->freq >> 16) : p->dfreq / 65536.0;
  int check = run && a % block == 4, hold = 1;
  if (check) {
    double resid = car_wrap(c, f32 + p->angle_lag * ldexp(1.0, 22) - droop, 34);
    double bound = ldexp(1.0, m == 3 ? 28 : 29);
    p->agree = fabs(resid) < bound;
    hold = fabs(resid) < 1.25 * bound;
  }
  double total = car_wrap(c, 2.0 * p->copy + f32, 34);
  int in_range = fabs(total) <= range;

  /* loop update */
  int acq = p->loop & 0xF, trk = (p->loop >> 4) & 0xF, gear = (p->loop >> 16) & 0xFF;
  int n = p->code;
  if (!run) {
    p->phase = 0;
    p->freq = 0;
    p->dphase = p->dfreq = 0.0;
  } else if (fx) {
    int64_t ei = (int64_t)e;
    p->phase = p->phase + (uint32_t)(p->freq >> 16) - (uint32_t)(ei * ((int64_t)1 << (16 - n)));
    p->freq = wrap48(p->freq - ei * ((int64_t)1 << (30 - 2 * n)));
  } else {
    p->dphase = car_phase_mod(p->dphase + p->dfreq / 65536.0 - e * ldexp(1.0, 16 - n));
    p->dfreq = p->dfreq - e * ldexp(1.0, 30 - 2 * n);
  }

  /* a loop that stays incoherent and disagrees with the residual takes the residual as its integrator */
  int preload = 0;
  if (recheck && p->incoherent && a == check_close + CAR_SEND) {
    double residual = p->est * ldexp(1.0, 16 - m);
    if (fabs(f32 + residual) > CAR_CHECK_DEV) {
      preload = 1;
      p->freq = -(int64_t)residual * 65536;
      p->dfreq = -residual * 65536.0;
      p->low = 0;
    }
  }

  /* hard-limited m-th power of the derotated symbol, summed over both windows */
  int close_long = run && a % 256 == 255, close_short = run && a % 64 == 63;
  int sum_c = 0, sum_s = 0, short_c = 0, short_s = 0;
  if (run) {
    double ax = fabs(yr), ay = fabs(yi);
    double rad = sector == 0 ? ax : sector == 1 ? ay : fx ? floor(45.0 * (ax + ay) / 64.0) : (ax + ay) * M_SQRT1_2;
    static const int tan_k[3] = {256, 106, 51};
    int along = fx ? 256.0 * fabs(e) < tan_k[m - 1] * rad : fabs(e) < tan(M_PI / (2 * order)) * rad;
    int across = e >= 0.0;
    sum_c = p->sum_c + (along ? 1 : -1);
    sum_s = p->sum_s + (across ? 1 : -1);
    short_c = p->short_c + (along ? 1 : -1);
    short_s = p->short_s + (across ? 1 : -1);
  }

  /* gear shift and coherent flag at the long window close */
  int track_before = p->track, lock_before = p->carlock, low_before = p->low;
  double freq_new = fx ? (double)(p->freq >> 16) : p->dfreq / 65536.0;
  int low_restart = 0;
  if (!run) {
    p->code = acq;
    p->track = p->ref_valid = p->coh = p->low = p->incoherent = 0;
    p->ref_freq = 0.0;
  } else if (close_long) {
    if (!p->track) {
      int next = n < trk ? n + 1 : n > trk ? n - 1 : n;
      double tol = ldexp((double)gear, 23 - m - next);
      int settle = p->ref_valid && sum_c >= 64 && fabs(freq_new - p->ref_freq) < tol;
      if (settle) p->code = next;
      p->track = settle && next == trk;
    }
    /* a loop that takes the tracking code with its integrator off holds the constellation up to about 16
       degrees off its decisions for 1,000 symbols or more, so a still phasor off the decisions passes as well */
    p->coh = track_before && (sum_c >= 80 || (sum_c >= 48 && car_magnitude(sum_c, sum_s) >= 96));
    p->incoherent = sum_c < CAR_CHECK_COH;
    p->low = p->ref_valid && abs(sum_c) + abs(sum_s) < 64 ? p->low + 1 : 0;
    low_restart = p->low == 2;
    p->ref_freq = freq_new;
    p->ref_valid = 1;
  }
  if (preload) p->ref_freq = freq_new;
  p->sum_c = close_long ? 0 : sum_c;
  p->sum_s = close_long ? 0 : sum_s;
  p->short_c = close_short ? 0 : short_c;
  p->short_s = close_short ? 0 : short_s;

  /* slip detector on the turn of the short-window phasor */
  int slip_det = 0, slip_restart = 0;
  if (!lock_before) {
    p->octant_valid = p->turn = p->slip_run = 0;
    p->windows = 31;
  } else if (close_short) {
    int ac = abs(short_c), as = abs(short_s), o;
    int axis_c = fx ? 128 * as <= 53 * ac : as <= tan(M_PI / 8.0) * ac;
    int axis_s = fx ? 128 * ac <= 53 * as : ac <= tan(M_PI / 8.0) * as;
    if (axis_c) o = short_c >= 0 ? 0 : 4;
    else if (axis_s) o = short_s >= 0 ? 2 : 6;
    else o = short_c >= 0 ? (short_s >= 0 ? 1 : 7) : (short_s >= 0 ? 3 : 5);
    if (ac + as >= 24 && !low_before) {
      if (!p->octant_valid) {
        p->octant = o;
        p->octant_valid = 1;
        p->turn = o >= 4 ? o - 8 : o;
      } else {
        int d = ((o - p->octant) & 7) >= 4 ? ((o - p->octant) & 7) - 8 : (o - p->octant) & 7;
        if (d != -4) {
          p->turn += d;
          p->octant = o;
        }
      }
    }
    slip_det = p->turn >= 6 ? 1 : p->turn <= -6 ? -1 : 0;
    p->turn -= 8 * slip_det;
    if (slip_det) {
      int same = p->slip_run > 0 && p->slip_sign == slip_det && p->windows < 31;
      p->slip_run = same ? p->slip_run + 1 : 1;
      p->slip_sign = slip_det;
      p->windows = 0;
      slip_restart = p->slip_run == 4;
    } else if (p->windows < 31) {
      p->windows++;
    }
  }

  /* carrier lock; the word plays no part */
  int lock_new = lock_before || (run && p->track && p->coh && p->agree && in_range);

  /* restarts: two low windows, a run of slips of one sign, the third failed lock check, in carrier lock the
     fourth check in a row past the hold bound, or a returned estimate once its word is in the copy */
  int hold_restart = lock_before && check && !hold && p->miss == 3;
  int reject_restart = !run && a == est_end + CAR_SEND + 8 && p->reject;
  int restart =
      low_restart || slip_restart || hold_restart || reject_restart || (check && !lock_new && p->miss == 2);

  /* frame flywheel; the rising symbol of the carrier lock reads it clear */
  int rise = !lock_before && lock_new && !restart;
  int frame = run && p->frame && !rise, prev = run && p->prev && !rise, trusted = p->trusted && !rise;
  int dist = p->since;
  int expected = frame && dist == p->period;
  int find = full && best_count >= p->sync_t && (!frame || expected);
  int hit = find && expected;
  int establish = find && !frame && prev && p->prev_rot == best;
  int turn = find && best != 0 && (frame || (establish && trusted && dist == p->period));
  int slip_sync = turn && !p->seen && lock_before && trusted;
  int lose = expected && !find && p->misses == CAR_FRAME_MISSES - 1;

  /* a jump seen by the detector and by the word counts once */
  int owned = slip_det != 0 && p->owed && (slip_det < 0 ? p->owed_down : p->owed_up);
  int counted = slip_det != 0 && !owned;
  if (turn && fx) p->phase -= (uint32_t)best << (32 - m);
  if (turn && !fx) p->dphase = car_phase_mod(p->dphase - (double)best * ldexp(1.0, 32 - m));

  if (restart) {
    p->count = 0;
    p->run = p->carlock = p->agree = p->miss = p->trusted = p->fill = p->seen = p->aged = p->prev = p->frame = 0;
    p->reject = p->incoherent = 0;
    p->owed = p->owed_up = p->owed_down = 0;
    p->code = acq;
    p->track = p->ref_valid = p->coh = p->low = 0;
    p->ref_freq = 0.0;
    p->sum_c = p->sum_s = 0;
    lock_new = 0;
  } else {
    if (check || rise) p->miss = (lock_before ? hold : lock_new) ? 0 : p->miss + 1;
    p->count = (a + 1) & 4095;
    p->run = run || a == est_end + CAR_START;
    p->carlock = lock_new;
    p->fill = !sync_on || find ? 0 : p->fill < 31 ? p->fill + 1 : 31;
    p->trusted = trusted || hit;
    slip_note(p, owned, counted, slip_sync, turn, hit && best == 0, close_short, best, order);
    if (establish) {
      p->frame = 1;
      p->period = dist;
      p->since = 1;
      p->misses = 0;
      p->prev = 0;
    } else if (frame) {
      p->frame = !lose;
      p->prev = 0;
      p->since = expected ? 1 : dist + 1;
      if (expected) p->misses = find ? 0 : p->misses + 1;
    } else {
      p->frame = 0;
      p->prev = find || (prev && dist != CAR_FRAME_MAX);
      if (find) p->prev_rot = best;
      p->since = find ? 1 : (dist + 1) & CAR_FRAME_MAX;
    }
  }
  int slipped = counted || slip_sync;
  p->slips += slipped;

  /* decided point turned back, minus the input */
  double tc = 4.0 * cs, ts = 4.0 * sn;
  double tp = fx ? shr(c, 5793.0 * (cs + sn), 11) : M_SQRT1_2 * (cs + sn) * 4.0;
  double tm = fx ? shr(c, 5793.0 * (sn - cs), 11) : M_SQRT1_2 * (sn - cs) * 4.0;
  double qr, qi;
  if (sector == 0) {
    qr = sgn(yr) * tc;
    qi = -sgn(yr) * ts;
  } else if (sector == 1) {
    qr = sgn(yi) * ts;
    qi = sgn(yi) * tc;
  } else if (yr >= 0.0) {
    qr = yi >= 0.0 ? tp : -tm;
    qi = yi >= 0.0 ? -tm : -tp;
  } else {
    qr = yi >= 0.0 ? tm : -tp;
    qi = yi >= 0.0 ? tp : tm;
  }
  eq_state_t *eq = &c->eq;
  int slot = (int)(p->sym % 4);
  eq->fb_re[slot] = sat(c, qr - xa, 18);
  eq->fb_im[slot] = sat(c, qi - xb, 18);
  eq->fb_track[slot] = p->track;
  eq->fb_tag[slot] = (int)(p->sym & 255);
  eq->fb_rcnt[slot] = p->rcnt;
  p->sym++;

  it->re = yr;
  it->im = yi;
  flags->carlock = lock_new;
  flags->lock = lock_new && (!p->sync_en || trusted);
  flags->track = p->track;
  flags->slip = slipped;
  return 1;
}

/* demapper */

static int lzc(uint64_t x, int width) {
  int z = 0;
  for (int b = width - 1; b >= 0 && !((x >> b) & 1); b--) z++;
  return z;
}

static int64_t demap_log(uint64_t x) {
  int z = lzc(x, 38);
  uint64_t n = x << z;
  int f = (int)((n >> 31) & 63);
  int64_t lt = (int64_t)floor(1024.0 * log2(1.0 + (f + 0.5) / 64.0) + 0.5);
  return 1024 * (37 - z) + lt;
}

static int64_t asr_round(int64_t w, int se) { return se == 0 ? w : (w + ((int64_t)1 << (se - 1))) >> se; }

static int llr_clamp(double v) { return v > 31 ? 31 : v < -31 ? -31 : (int)v; }

static void demap_llr_fixed(const demap_state_t *d, double yr, double yi, int *llr) {
  int64_t y_i = (int64_t)yr, y_q = (int64_t)yi;
  int64_t dq[3] = {0, 0, 0};
  int bits = mcd_bits_per_symbol(d->mod);
  if (d->mod == MCD_M_MOD_BPSK) {
    dq[0] = 32768 * y_i;
  } else if (d->mod == MCD_M_MOD_QPSK) {
    dq[0] = 23170 * y_i;
    dq[1] = 23170 * y_q;
  } else {
    int64_t ui = (15137 * y_i - 6270 * y_q + 8192) >> 14;
    int64_t uq = (6270 * y_i + 15137 * y_q + 8192) >> 14;
    int64_t ai = ui < 0 ? -ui : ui, aq = uq < 0 ? -uq : uq;
    int64_t si = ui >= 0 ? 1 : -1, sq = uq >= 0 ? 1 : -1;
    dq[0] = 8867 * (ai - aq);
    dq[1] = aq >= ai ? 12540 * ui : 21407 * ui - si * 8867 * aq;
    dq[2] = ai >= aq ? 12540 * uq : 21407 * uq - sq * 8867 * ai;
  }
  for (int b = 0; b < 3; b++) {
    if (b >= bits) {
      llr[b] = 0;
      continue;
    }
    int64_t dd = (dq[b] + 8192) >> 14;
    int64_t w = dd * d->sm;
    llr[b] = llr_clamp((double)asr_round(w, d->se));
  }
}

static void demap_llr_double(const demap_state_t *d, double yr, double yi, int *llr) {
  double dq[3] = {0, 0, 0};
  int bits = mcd_bits_per_symbol(d->mod);
  if (d->mod == MCD_M_MOD_BPSK) {
    dq[0] = 2.0 * yr;
  } else if (d->mod == MCD_M_MOD_QPSK) {
    dq[0] = M_SQRT2 * yr;
    dq[1] = M_SQRT2 * yi;
  } else {
    double cp = cos(M_PI / 8.0), sp = sin(M_PI / 8.0);
    double ui = cp * yr - sp * yi, uq = sp * yr + cp * yi;
    double ai = fabs(ui), aq = fabs(uq);
    dq[0] = 2.0 * sp * (ai - aq);
    dq[1] = aq >= ai ? M_SQRT2 * ui : (cp + sp) * ui - sgn(ui) * 2.0 * sp * aq;
    dq[2] = ai >= aq ? M_SQRT2 * uq : (cp + sp) * uq - sgn(uq) * 2.0 * sp * ai;
    (void)0;
  }
  for (int b = 0; b < 3; b++) llr[b] = b < bits ? llr_clamp(floor(dq[b] * d->dscale + 0.5)) : 0;
}

static void demap_stage(mcd_chain_t *c, mcd_item_t *it, int *llr) {
  demap_state_t *d = &c->demap;
  int fx = FX(c);
  if (it->tok) d->mod = c->committed.mod;
  if (it->flush) {
    d->sr = d->sp = 0;
    d->dsr = d->dsp = 0.0;
    d->count = 0;
    d->sm = 512;
    d->se = 14;
    d->dscale = ldexp(1.0, -9);
  }
  /* the fixed chain works on the symbol rounded to 14 bits, the double chain on y itself */
  double zi = fx ? sat(c, rnd(c, it->re, 4), 14) : it->re;
  double zq = fx ? sat(c, rnd(c, it->im, 4), 14) : it->im;
  double pr, pi, e;
  int sector;
  car_decide(fx, d->mod, zi, zq, &pr, &pi, &e, &sector);
  double ax = fabs(zi), ay = fabs(zq);
  double r;
  if (sector == 0) r = ax;
  else if (sector == 1) r = ay;
  else r = fx ? floor(((ax + ay) * 11585.0 + 8192.0) / 16384.0) : (ax + ay) * M_SQRT1_2;

  if (fx) demap_llr_fixed(d, zi, zq, llr);
  else demap_llr_double(d, zi, zq, llr);

  if (fx) {
    d->sr += (int64_t)r;
    d->sp += (int64_t)(zi * zi + zq * zq);
  } else {
    d->dsr += r;
    d->dsp += zi * zi + zq * zq;
  }
  if (++d->count < 1024) return;
  d->count = 0;
  if (fx) {
    uint64_t sr = (uint64_t)d->sr & ((1ull << 24) - 1);
    uint64_t sp = (uint64_t)d->sp & ((1ull << 38) - 1);
    uint64_t psig = (uint64_t)(((unsigned __int128)sr * sr) >> 10);
    int64_t perr = (int64_t)sp - (int64_t)psig;
    if (perr < 1) perr = 1;
    if (psig == 0) {
      d->mer_reg = 0;
    } else {
      int64_t delta = demap_log(psig) - demap_log((uint64_t)perr);
      int64_t mer = (delta * 3083 + 2048) >> 12;
      d->mer_reg = (int)(mer < 0 ? 0 : mer > 65535 ? 65535 : mer);
    }
    d->mer_db = d->mer_reg / 256.0;
    if (sr == 0) {
      d->sm = 0;
      d->se = 0;
    } else {
      int zr = lzc(sr, 24);
      uint64_t q = ((sr << zr) >> 14) & 1023;
      int ze = lzc((uint64_t)perr, 38);
      int fe = (int)((((uint64_t)perr << ze) >> 31) & 63);
      uint64_t rt = (uint64_t)floor(65536.0 / (64.0 + fe + 0.5) + 0.5);
      uint64_t p = q * rt;
      int sm, se;
      if ((p >> 19) & 1) {
        sm = (int)((p >> 10) & 1023);
        se = 22 - ze + zr;
      } else {
        sm = (int)((p >> 9) & 1023);
        se = 23 - ze + zr;
      }
      if (se < 0) {
        sm = 1023;
        se = 0;
      } else if (se > 63) {
        se = 63;
      }
      d->sm = sm;
      d->se = se;
    }
    d->sr = d->sp = 0;
  } else {
    double psig = d->dsr * d->dsr / 1024.0;
    double perr = fmax(d->dsp - psig, 1e-9);
    d->mer_db = psig > 0.0 ? 10.0 * log10(psig / perr) : 0.0;
    d->mer_reg = (int)clampd(floor(d->mer_db * 256.0 + 0.5), 0.0, 65535.0);
    d->dscale = 2.0 * d->dsr / perr;
    d->dsr = d->dsp = 0.0;
  }
  d->mer_valid = 1;
}

/* one input sample of the channel, at most one symbol out */

static FILE *trace_file;

void mcd_chain_trace(FILE *fd) { trace_file = fd; }

static void trace(const mcd_chain_t *c, const char *stage, const mcd_item_t *it) {
  if (!trace_file || !FX(c)) return;
  int hdr = it->tok | (it->flush << 1) | (it->restart << 2) | (it->ontime << 3) | (it->epoch << 4);
  fprintf(trace_file, "%s %d %.0f %.0f\n", stage, hdr, it->re, it->im);
}

int mcd_chain_sample(mcd_chain_t *c, int32_t in_i, int32_t in_q, mcd_sym_t *out, int max_out) {
  mcd_item_t it;
  if (max_out < 1) return 0;
  if (!ddc_take(c, in_i, in_q, &it)) return 0;
  gain_stage(c, &it);
  trace(c, "gain", &it);
  if (!chflt_stage(c, &it)) return 0;
  trace(c, "chflt", &it);
  if (!tim_stage(c, &it)) return 0;
  trace(c, "tim", &it);
  mf_stage(c, &it);
  trace(c, "mf", &it);
  eq_stage(c, &it);
  trace(c, "eq", &it);
  car_flags_t flags;
  if (!car_stage(c, &it, &flags)) return 0;
  trace(c, "car", &it);
  mcd_sym_t *s = &out[0];
  memset(s, 0, sizeof(*s));
  demap_stage(c, &it, s->llr);
  s->epoch = it.epoch;
  s->lock = flags.lock;
  s->carlock = flags.carlock;
  s->track = flags.track;
  s->restart = it.restart;
  s->yi = it.re;
  s->yq = it.im;
  s->tdata = 0;
  for (int b = 0; b < 3; b++) s->tdata |= ((uint32_t)s->llr[b] & 0xFFu) << (8 * b);
  s->tuser = (uint32_t)(s->epoch & 0xF) | ((uint32_t)s->lock << 4) | ((uint32_t)s->restart << 5) |
             ((uint32_t)flags.slip << 6);
  return 1;
}

double mcd_chain_mer_db(const mcd_chain_t *c) { return c->demap.mer_db; }

int mcd_chain_mer_reg(const mcd_chain_t *c) { return c->demap.mer_valid ? c->demap.mer_reg : -1; }

/* one stage alone, fed with items taken from the block, for locating a departure */
int mcd_chain_stage(mcd_chain_t *c, int stage, int hdr, double re, double im, int *out_hdr, double *out_re,
                    double *out_im) {
  mcd_item_t it;
  memset(&it, 0, sizeof(it));
  it.tok = hdr & 1;
  it.flush = (hdr >> 1) & 1;
  it.restart = (hdr >> 2) & 1;
  it.ontime = (hdr >> 3) & 1;
  it.epoch = (hdr >> 4) & 15;
  it.re = re;
  it.im = im;
  car_flags_t flags;
  int emit = 1;
  switch (stage) {
    case MCD_M_STAGE_CHFLT: emit = chflt_stage(c, &it); break;
    case MCD_M_STAGE_TIM: emit = tim_stage(c, &it); break;
    case MCD_M_STAGE_MF: mf_stage(c, &it); break;
    case MCD_M_STAGE_EQ:
    case MCD_M_STAGE_AGC: {
      eq_stage(c, &it);
      mcd_item_t fb = it;
      car_stage(c, &fb, &flags);
      if (stage == MCD_M_STAGE_AGC) {
        it.re = it.mf_re;
        it.im = it.mf_im;
      }
      break;
    }
    default:
      emit = car_stage(c, &it, &flags);
      break;
  }
  if (!emit) return 0;
  *out_hdr = it.tok | (it.flush << 1) | (it.restart << 2) | (it.ontime << 3) | (it.epoch << 4);
  *out_re = it.re;
  *out_im = it.im;
  return 1;
}

void mcd_chain_acq(const mcd_chain_t *c, mcd_acq_t *a) {
  const car_state_t *p = &c->car;
  memset(a, 0, sizeof(*a));
  a->est_dropped = c->mf.dropped;
  a->est_discarded = c->mf.discarded;
  a->slips = p->slips;
  a->first_freq = -2.0 * p->first_word / 4294967296.0;
}

int mcd_chain_est_symbol(const mcd_cfg_t *cfg) { return (cfg->mod == MCD_M_MOD_8PSK ? 2048 : 1536) + CAR_SEND; }
