#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/mcd_eq_seed.h"

/* built as c++ by the simulator, exported to the testbench with c linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CH 32
#define TAPS 11
#define LINE 18
#define REF_TAP 4
#define FB_DELAY 4
#define LATENCY 13
#define HOLD_MAX 1024
#define REF_AMP 8192.0
#define PULSE_HALF 8
#define PULSE_LEN (4 * PULSE_HALF + 1)
#define MP_MAX 7
#define RESP_MAX (PULSE_LEN + MP_MAX)
#define HIST 64
#define WIN_MAX 4

/* header fields */
#define HDR_TOK 0x1
#define HDR_FLUSH 0x2
#define HDR_RESTART 0x4
#define HDR_ONTIME 0x8
#define HDR_EPOCH_LSB 4
#define HDR_CH_LSB 8

/* channel class that selects the start taps */
#define MOD_QPSK 1
#define MOD_8PSK 2
#define SPS_ONE (1 << 16)

enum {
  T_BITEXACT, T_CMA, T_LMS, T_AGC, T_FLUSH, T_FBTAG, T_CORNER, T_FULL, T_RESET, T_MER, T_FLUSHRND,
  T_SEED, T_COUNT
};
static const char *test_names[T_COUNT] = {
    "eq_bitexact",   "eq_cma_converge", "eq_lms_track",  "eq_agc_levels",  "eq_flush_midrun",
    "eq_fb_tag",     "eq_corners",      "eq_full_load",  "eq_reset_midrun", "eq_mer_20db",
    "eq_flush_random", "eq_seed"};

/* random */

static uint64_t rng_state;

static uint64_t rng_next(void) {
  uint64_t x = rng_state;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  rng_state = x;
  return x;
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) / 9007199254740992.0; }

static int rng_range(int lo, int hi) { return lo + (int)(rng_next() % (uint64_t)(hi - lo + 1)); }

static double rng_gauss(void) {
  double u1 = rng_uniform(), u2 = rng_uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* unit model */

/* seed_bin is derived at the token */
typedef struct {
  int target, rate, cma, lms, freeze;
  int mod, hb, sps;
  int seed_bin;
} eq_cfg_t;

/* the epoch is that of the symbol in mcd_car and is not sent, only counted */
typedef struct {
  int tag, epoch, rcnt, track;
  int64_t err_i, err_q;
} fb_slot_t;

typedef struct {
  eq_cfg_t act;
  int64_t gain;
  int sym;
  int age;
  int rcnt;
  int64_t agc_err;
  int64_t line_i[LINE], line_q[LINE];
  int64_t w_i[TAPS], w_q[TAPS];
  int64_t cma_i[4], cma_q[4];
  fb_slot_t fb[4];
  long seeded_flushes;
} eq_state_t;

/* how often each limit was reached, by width of the saturated value */
static long sat_hits[40];
static long gain_low_hits, gain_high_hits;

static int64_t sat(int64_t v, int bits) {
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1, lo = -((int64_t)1 << (bits - 1));
  if (v > hi || v < lo) sat_hits[bits]++;
  return v > hi ? hi : v < lo ? lo : v;
}

/* floor(v / 2^s) */
static int64_t fshift(int64_t v, int s) { return v >> s; }

static void eq_flush(eq_state_t *st) {
  st->rcnt = (st->rcnt + 1) & 3;
  st->gain = 0x20000;
  st->sym = 0;
  st->age = 0;
  memset(st->line_i, 0, sizeof st->line_i);
  memset(st->line_q, 0, sizeof st->line_q);
  memset(st->w_i, 0, sizeof st->w_i);
  memset(st->w_q, 0, sizeof st->w_q);
  st->w_i[REF_TAP] = (int64_t)1 << 18;
  if (st->act.seed_bin >= 0) {
    for (int k = 0; k < TAPS; k++) st->w_i[k] = eq_seed_taps[st->act.seed_bin][k];
    st->seeded_flushes++;
  }
}

static int seed_bin(const eq_cfg_t *c) {
  int droop = c->hb == 0 && (c->sps >> 17) == 1;
  return droop && c->mod == MOD_8PSK ? (c->sps >> 13) & 15 : -1;
}

/* error part rounded to a power of two in the log domain */
static int64_t quant(int64_t v) {
  static const int64_t thresh[7] = {48, 96, 192, 384, 768, 1536, 3072};
  int64_t a = v < 0 ? -v : v;
  int level = 0;
  for (int k = 0; k < 7; k++)
    if (a >= thresh[k]) level = k + 1;
  if (level == 0) return 0;
  int64_t m = (int64_t)1 << (level + 5);
  return v < 0 ? -m : m;
}

static long fb_drops;
static long fb_carried;

static void eq_cma_error(int64_t y_i, int64_t y_q, int64_t *e_i, int64_t *e_q) {
  int64_t t_i = fshift(y_i, 6), t_q = fshift(y_q, 6);
  int64_t c = sat(2048 - fshift(t_i * t_i + t_q * t_q, 3), 13);
  *e_i = sat(fshift(t_i * c + 16, 5), 16);
  *e_q = sat(fshift(t_q * c + 16, 5), 16);
}

/* one item; returns y and x, and the symbol index of an on-time item */
static void eq_step(eq_state_t *st, int hdr, const eq_cfg_t *committed, int64_t mf_i, int64_t mf_q,
                    int64_t *y_i, int64_t *y_q, int64_t *x_i, int64_t *x_q, int *sym,
                    int *tag_fault) {
  int ontime = (hdr & HDR_ONTIME) != 0;
  if (hdr & HDR_TOK) {
    st->act = *committed;
    st->act.seed_bin = seed_bin(committed);
  }
  if (hdr & HDR_FLUSH) eq_flush(st);
  *tag_fault = 0;

  /* agc */
  if (ontime && st->age >= 1) {
    int64_t g = st->gain + fshift(st->agc_err, st->act.rate);
    gain_low_hits += g < 0;
    gain_high_hits += g > 0x7FFFF;
    st->gain = g < 0 ? 0 : g > 0x7FFFF ? 0x7FFFF : g;
  }
  int e = (int)(st->gain >> 15);
  int64_t m = 32768 + (st->gain & 0x7F80);
  *x_i = sat(fshift(mf_i * m * ((int64_t)1 << e) + (1 << 18), 19), 16);
  *x_q = sat(fshift(mf_q * m * ((int64_t)1 << e) + (1 << 18), 19), 16);
  int64_t v_i = sat(fshift(*x_i + 64, 7), 9), v_q = sat(fshift(*x_q + 64, 7), 9);

  /* window and regressor */
  int64_t u_i[TAPS], u_q[TAPS], r_i[TAPS], r_q[TAPS];
  u_i[0] = v_i;
  u_q[0] = v_q;
  for (int k = 1; k < TAPS; k++) {
    u_i[k] = st->line_i[k - 1];
    u_q[k] = st->line_q[k - 1];
  }
  for (int k = 0; k < TAPS; k++) {
    r_i[k] = st->line_i[7 + k];
    r_q[k] = st->line_q[7 + k];
  }

  /* filter on-time items with the taps before this item's update */
  *y_i = *y_q = 0;
  if (ontime) {
    int64_t acc_i = 0, acc_q = 0;
    for (int k = 0; k < TAPS; k++) {
      int64_t w_i = fshift(st->w_i[k], 10), w_q = fshift(st->w_q[k], 10);
      acc_i += w_i * u_i[k] - w_q * u_q[k];
      acc_q += w_i * u_q[k] + w_q * u_i[k];
    }
    *y_i = sat(fshift(acc_i + 1, 1), 18);
    *y_q = sat(fshift(acc_q + 1, 1), 18);
  }

  *sym = -1;
  if (ontime) {
    int64_t a_i = *x_i < 0 ? -*x_i : *x_i, a_q = *x_q < 0 ? -*x_q : *x_q;
    int64_t mx = a_i > a_q ? a_i : a_q, mn = a_i > a_q ? a_q : a_i;
    st->agc_err = st->act.target - (mx + (mn >> 1));

    int slot = st->sym & 3;
    /* adaptation starts after about one agc time constant */
    int hold = 1 << (st->act.rate + 2 < 10 ? st->act.rate + 2 : 10);
    if (st->age >= FB_DELAY) {
      fb_slot_t *fb = &st->fb[slot];
      if (fb->rcnt != st->rcnt) {
        fb_drops++;
      } else if (fb->tag != ((st->sym - FB_DELAY) & 255)) {
        *tag_fault = 1;
      } else if (!st->act.freeze && st->age >= hold) {
        int64_t e_i, e_q;
        int s;
        if (fb->epoch != ((hdr >> HDR_EPOCH_LSB) & 15)) fb_carried++;
        if (fb->track) {
          e_i = quant(fb->err_i);
          e_q = quant(fb->err_q);
          s = st->act.lms + 1;
        } else {
          e_i = quant(st->cma_i[slot]);
          e_q = quant(st->cma_q[slot]);
          s = st->act.cma + 1;
        }
        for (int k = 0; k < TAPS; k++) {
          int64_t g_i = e_i * r_i[k] + e_q * r_q[k];
          int64_t g_q = e_q * r_i[k] - e_i * r_q[k];
          int64_t half = (int64_t)1 << (s - 1);
          st->w_i[k] = sat(st->w_i[k] + fshift(g_i + half, s), 20);
          st->w_q[k] = sat(st->w_q[k] + fshift(g_q + half, s), 20);
        }
      }
    }
    eq_cma_error(*y_i, *y_q, &st->cma_i[slot], &st->cma_q[slot]);
    *sym = st->sym;
    st->sym = (st->sym + 1) & 255;
    if (st->age < HOLD_MAX) st->age++;
  }

  for (int k = LINE - 1; k > 0; k--) {
    st->line_i[k] = st->line_i[k - 1];
    st->line_q[k] = st->line_q[k - 1];
  }
  st->line_i[0] = v_i;
  st->line_q[0] = v_q;
}

/* double-precision equalizer with the same structure and unquantized errors */

typedef struct {
  double glog;
  int sym, age;
  double agc_err;
  double line_i[LINE], line_q[LINE];
  double w_i[TAPS], w_q[TAPS];
  double cma_i[4], cma_q[4];
  double fb_i[4], fb_q[4];
  int fb_track[4];
} deq_t;

static void deq_flush(deq_t *d) {
  memset(d, 0, sizeof *d);
  d->glog = 4.0;
  d->w_i[REF_TAP] = 1.0;
}

static void deq_step(deq_t *d, int hdr, const eq_cfg_t *act, double mf_i, double mf_q, double *y_i,
                     double *y_q, int *sym) {
  int ontime = (hdr & HDR_ONTIME) != 0;
  if (hdr & HDR_FLUSH) deq_flush(d);
  if (ontime && d->age >= 1) d->glog += d->agc_err / pow(2.0, act->rate + 15);
  double g = pow(2.0, d->glog - 4.0);
  double x_i = mf_i * g, x_q = mf_q * g;
  double u_i[TAPS], u_q[TAPS];
  u_i[0] = x_i;
  u_q[0] = x_q;
  for (int k = 1; k < TAPS; k++) {
    u_i[k] = d->line_i[k - 1];
    u_q[k] = d->line_q[k - 1];
  }
  *y_i = *y_q = 0;
  *sym = -1;
  if (ontime) {
    for (int k = 0; k < TAPS; k++) {
      *y_i += d->w_i[k] * u_i[k] - d->w_q[k] * u_q[k];
      *y_q += d->w_i[k] * u_q[k] + d->w_q[k] * u_i[k];
    }
    double a_i = fabs(x_i), a_q = fabs(x_q);
    d->agc_err = act->target - (fmax(a_i, a_q) + fmin(a_i, a_q) / 2);
    int slot = d->sym & 3;
    int hold = 1 << (act->rate + 2 < 10 ? act->rate + 2 : 10);
    if (d->age >= FB_DELAY && d->age >= hold && !act->freeze) {
      double e_i = d->fb_track[slot] ? d->fb_i[slot] : d->cma_i[slot];
      double e_q = d->fb_track[slot] ? d->fb_q[slot] : d->cma_q[slot];
      double mu = pow(2.0, -(d->fb_track[slot] ? act->lms : act->cma)) / (REF_AMP * REF_AMP);
      for (int k = 0; k < TAPS; k++) {
        double r_i = d->line_i[7 + k], r_q = d->line_q[7 + k];
        d->w_i[k] += mu * (e_i * r_i + e_q * r_q);
        d->w_q[k] += mu * (e_q * r_i - e_i * r_q);
      }
    }
    double c = REF_AMP - (*y_i * *y_i + *y_q * *y_q) / REF_AMP;
    d->cma_i[slot] = *y_i * c / REF_AMP;
    d->cma_q[slot] = *y_q * c / REF_AMP;
    *sym = d->sym;
    d->sym = (d->sym + 1) & 255;
    d->age += d->age < HOLD_MAX;
  }
  memmove(d->line_i + 1, d->line_i, (LINE - 1) * sizeof d->line_i[0]);
  memmove(d->line_q + 1, d->line_q, (LINE - 1) * sizeof d->line_q[0]);
  d->line_i[0] = x_i;
  d->line_q[0] = x_q;
}

/* signal generator */

typedef struct {
  int order;
  double amp;
  double sigma;
  double resp_i[RESP_MAX], resp_q[RESP_MAX];
  int resp_len;
  double sym_i[HIST], sym_q[HIST];
  long n;
  long step_sym;
  double step_gain;
  double level;
  uint64_t rng;
} gen_t;

static void gen_point(int order, double *i, double *q) {
  int k = (int)(rng_next() % (uint64_t)order);
  double ph = order == 4 ? M_PI / 4 + k * M_PI / 2 : 2 * M_PI * k / order;
  *i = cos(ph);
  *q = sin(ph);
}

static double raised_cosine(double t, double beta) {
  if (fabs(t) < 1e-12) return 1.0;
  double den = 1.0 - 4.0 * beta * beta * t * t;
  double s = sin(M_PI * t) / (M_PI * t);
  if (fabs(den) < 1e-9) return M_PI / 4 * s;
  return s * cos(M_PI * beta * t) / den;
}

static void gen_setup(gen_t *g, int order, double amp, double snr_db, const double *mp_i,
                      const double *mp_q, int mp_len, double beta) {
  memset(g, 0, sizeof *g);
  g->order = order;
  g->amp = amp;
  g->level = 1.0;
  g->step_sym = -1;
  g->sigma = amp * pow(10.0, -snr_db / 20.0) / sqrt(2.0);
  g->rng = rng_next() | 1;
  double p[PULSE_LEN];
  for (int k = 0; k < PULSE_LEN; k++) p[k] = raised_cosine((k - 2 * PULSE_HALF) / 2.0, beta);
  g->resp_len = PULSE_LEN + mp_len - 1;
  for (int k = 0; k < g->resp_len; k++) {
    double si = 0, sq = 0;
    for (int j = 0; j < mp_len; j++) {
      int t = k - j;
      if (t < 0 || t >= PULSE_LEN) continue;
      si += p[t] * mp_i[j];
      sq += p[t] * mp_q[j];
    }
    g->resp_i[k] = si;
    g->resp_q[k] = sq;
  }
}

/* item n of the stream, on time when n is even */
static void gen_sample(gen_t *g, int64_t *out_i, int64_t *out_q) {
  uint64_t keep = rng_state;
  rng_state = g->rng;
  long n = g->n++;
  if ((n & 1) == 0) {
    long m = n / 2;
    gen_point(g->order, &g->sym_i[m % HIST], &g->sym_q[m % HIST]);
    if (g->step_sym >= 0 && m == g->step_sym) g->level *= g->step_gain;
  }
  double s_i = 0, s_q = 0;
  for (int k = 0; k < g->resp_len; k++) {
    long t = n - k;
    if (t < 0 || (t & 1)) continue;
    long m = t / 2;
    double a_i = g->sym_i[m % HIST], a_q = g->sym_q[m % HIST];
    s_i += a_i * g->resp_i[k] - a_q * g->resp_q[k];
    s_q += a_i * g->resp_q[k] + a_q * g->resp_i[k];
  }
  double v_i = g->amp * g->level * s_i + g->sigma * g->level * rng_gauss();
  double v_q = g->amp * g->level * s_q + g->sigma * g->level * rng_gauss();
  *out_i = sat((int64_t)llround(v_i), 18);
  *out_q = sat((int64_t)llround(v_q), 18);
  g->rng = rng_state;
  rng_state = keep;
}

/* carrier unit stand-in */

typedef struct {
  double phase;
  int order;
  long track_from;
  int rcnt;
} car_t;

static void car_decide(int order, double z_i, double z_q, double *d_i, double *d_q) {
  double ang = atan2(z_q, z_i), ph;
  if (order == 2) {
    ph = z_i >= 0 ? 0 : M_PI;
  } else if (order == 4) {
    ph = M_PI / 4 + M_PI / 2 * floor((ang - M_PI / 4) / (M_PI / 2) + 0.5);
  } else {
    ph = 2 * M_PI / 8 * floor(ang / (2 * M_PI / 8) + 0.5);
  }
  *d_i = REF_AMP * cos(ph);
  *d_q = REF_AMP * sin(ph);
}

/* decision error in the frame of y and the squared error in the decided frame */
static void car_feedback(car_t *c, long k, int64_t y_i, int64_t y_q, int64_t *e_i, int64_t *e_q,
                         int *track, double *err2) {
  double cs = cos(c->phase), sn = sin(c->phase);
  double z_i = y_i * cs + y_q * sn, z_q = y_q * cs - y_i * sn;
  double d_i, d_q;
  car_decide(c->order, z_i, z_q, &d_i, &d_q);
  double ez_i = d_i - z_i, ez_q = d_q - z_q;
  *e_i = sat((int64_t)llround(ez_i * cs - ez_q * sn), 18);
  *e_q = sat((int64_t)llround(ez_i * sn + ez_q * cs), 18);
  *track = k >= c->track_from;
  *err2 = (ez_i * ez_i + ez_q * ez_q) / (REF_AMP * REF_AMP);
  double perr = (z_q * d_i - z_i * d_q) / (REF_AMP * REF_AMP);
  c->phase += 0.02 * perr;
}

/* scenarios */

typedef struct {
  int active;
  eq_state_t st;
  eq_state_t fresh;
  int fresh_on;
  gen_t gen;
  car_t car;
  eq_cfg_t committed;
  int epoch;
  long items;
  long syms;
  long sym_total;
  /* events at symbol counts of the generator */
  long flush_at, restart_at, hitless_at, drop_at, badtag_at, stale_rcnt_at;
  eq_cfg_t flush_cfg, hitless_cfg;
  int pending_hdr;
  long seeded_planned;
  /* statistics */
  double mer_num[WIN_MAX], mer_den[WIN_MAX];
  long win_from[WIN_MAX], win_to[WIN_MAX];
  double disp[WIN_MAX];
  long disp_n[WIN_MAX];
  double det_sum[WIN_MAX];
  long det_n[WIN_MAX];
  long settle_bad_last;
  long tag_faults;
  long fresh_mismatch;
  long twin_of;
  int id;
  /* fixed symbol period, with flushing commits at chosen moments */
  double period;
  double clock;
  long next_at;
  long commit_at;
  long commit_syms;
  long since_flush;
  int commit_next;
  int commits;
  int commits_done;
  /* double-precision reference run */
  deq_t ref;
  car_t ref_car;
  double ref_num, ref_den;
} chan_t;

static chan_t chans[MAX_CH];
static int num_ch;
static int sched_busy = -1;
static int sched_gap = -1;
static long reset_cycle = -1;
static int fb_delay_max = -1;
static int test_id;
static long tag_faults_planned;
static long drops_planned;
static char fail_msg[512];

static void cfg_random(eq_cfg_t *c) {
  c->target = rng_range(6500, 9500);
  c->rate = rng_range(2, 8);
  c->cma = rng_range(6, 12);
  c->lms = rng_range(5, 11);
  c->freeze = 0;
}

/* half of the draws are seeded classes */
static void class_random(eq_cfg_t *c) {
  if (rng_range(0, 1)) {
    c->mod = MOD_8PSK;
    c->hb = 0;
    c->sps = rng_range(2 * SPS_ONE, 4 * SPS_ONE - 1);
  } else {
    c->mod = rng_range(0, 2);
    c->hb = rng_range(0, 1);
    c->sps = rng_range(2 * SPS_ONE, 5 * SPS_ONE);
  }
}

static void mp_random(double *mi, double *mq, int *len, double strength) {
  *len = rng_range(1, 5);
  for (int k = 0; k < *len; k++) {
    double a = k == 0 ? 1.0 : strength * rng_uniform() / k;
    double ph = k == 0 ? 0 : 2 * M_PI * rng_uniform();
    mi[k] = a * cos(ph);
    mq[k] = a * sin(ph);
  }
}

static void chan_window(chan_t *c, int w, long from, long to) {
  c->win_from[w] = from;
  c->win_to[w] = to;
}

static void chan_init(chan_t *c, int order, double amp, double snr, const double *mi,
                      const double *mq, int mp_len, const eq_cfg_t *cfg, long track_from,
                      long syms) {
  memset(c, 0, sizeof *c);
  c->active = 1;
  gen_setup(&c->gen, order, amp, snr, mi, mq, mp_len, 0.25);
  c->car.order = order;
  c->car.track_from = track_from;
  c->committed = *cfg;
  c->epoch = rng_range(0, 15);
  c->sym_total = syms;
  c->flush_at = c->restart_at = c->hitless_at = c->drop_at = c->badtag_at = -1;
  c->stale_rcnt_at = -1;
  c->twin_of = -1;
  for (int w = 0; w < WIN_MAX; w++) c->win_from[w] = c->win_to[w] = -1;
  c->settle_bad_last = -1;
  /* first item is the enabling commit, always a flush with tok */
  c->pending_hdr = HDR_TOK | HDR_FLUSH;
}

int eqm_init(const char *name, int seed, int channels) {
  test_id = -1;
  for (int t = 0; t < T_COUNT; t++)
    if (!strcmp(name, test_names[t])) test_id = t;
  if (test_id < 0) return -1;
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(seed + 1) * 0xD1B54A32D192ED03ull);
  memset(chans, 0, sizeof chans);
  tag_faults_planned = 0;
  drops_planned = 0;
  fb_drops = 0;
  fb_carried = 0;
  fail_msg[0] = 0;
  memset(sat_hits, 0, sizeof sat_hits);
  gain_low_hits = gain_high_hits = 0;

  double mi[MP_MAX], mq[MP_MAX];
  int len;
  eq_cfg_t cfg = {0};
  static const int orders[4] = {4, 8, 2, 4};
  /* blind cma leaves quadrature interference on bpsk, so it is measured on qpsk and 8psk */
  static const int cma_orders[4] = {4, 8, 4, 8};

  sched_busy = -1;
  sched_gap = -1;
  reset_cycle = -1;
  fb_delay_max = -1;

  switch (test_id) {
    case T_BITEXACT:
      num_ch = channels < 6 ? channels : 6;
      for (int k = 0; k < num_ch; k++) {
        static const int ord[3] = {2, 4, 8};
        cfg_random(&cfg);
        class_random(&cfg);
        mp_random(mi, mq, &len, 0.5);
        double amp = pow(2.0, 9.0 + 7.0 * rng_uniform());
        chan_init(&chans[k], ord[rng_range(0, 2)], amp, rng_range(15, 30), mi, mq, len, &cfg,
                  rng_range(200, 1200), 2500);
        chans[k].hitless_at = rng_range(300, 2000);
        chans[k].hitless_cfg = cfg;
        chans[k].hitless_cfg.freeze = rng_range(0, 1);
        chans[k].hitless_cfg.lms = rng_range(5, 11);
      }
      chans[1].flush_at = 1200;
      cfg_random(&chans[1].flush_cfg);
      class_random(&chans[1].flush_cfg);
      if (num_ch > 2) chans[2].restart_at = 900;
      /* channel 5 repeats channel 4's stimulus under a different schedule */
      if (num_ch > 5) {
        uint64_t keep = rng_state;
        chans[5] = chans[4];
        chans[5].twin_of = 4;
        rng_state = keep;
      }
      break;
    case T_CMA:
    case T_LMS:
      num_ch = channels < 4 ? channels : 4;
      for (int k = 0; k < num_ch; k++) {
        static const double h_i[4][3] = {
            {1.0, 0.0, 0.30}, {1.0, 0.25, 0.0}, {1.0, 0.0, -0.25}, {1.0, 0.2, 0.2}};
        static const double h_q[4][3] = {
            {0.0, 0.0, 0.25}, {0.0, -0.2, 0.15}, {0.0, 0.0, 0.3}, {0.0, 0.15, -0.1}};
        cfg.target = 8192;
        cfg.rate = 4;
        cfg.cma = 8;
        cfg.lms = 7;
        cfg.freeze = 0;
        chan_init(&chans[k], test_id == T_CMA ? cma_orders[k] : orders[k], 3000.0 * (k + 1), 30.0,
                  h_i[k], h_q[k], 3, &cfg,
                  test_id == T_LMS ? 1500 : 1000000, test_id == T_LMS ? 4000 : 3000);
        chan_window(&chans[k], 0, 100, 300);
        chan_window(&chans[k], 1, test_id == T_LMS ? 1300 : 2600,
                    test_id == T_LMS ? 1500 : 3000);
        chan_window(&chans[k], 2, 3500, 4000);
      }
      break;
    case T_AGC:
      num_ch = channels < 4 ? channels : 4;
      for (int k = 0; k < num_ch; k++) {
        double one = 1.0, zero = 0.0;
        cfg.target = 8192;
        cfg.rate = 4;
        cfg.cma = 10;
        cfg.lms = 10;
        cfg.freeze = 1;
        /* levels 26 dB apart, channels 0 and 1 step between them */
        double amp = (k & 1) ? 400.0 : 400.0 * pow(10.0, 26.0 / 20.0);
        chan_init(&chans[k], orders[k], amp, 30.0, &one, &zero, 1, &cfg, 1000000, 3000);
        chan_window(&chans[k], 0, 1000, 1500);
        chan_window(&chans[k], 1, 2500, 3000);
      }
      chans[0].gen.step_sym = 1500;
      chans[0].gen.step_gain = pow(10.0, -26.0 / 20.0);
      if (num_ch > 1) {
        chans[1].gen.step_sym = 1500;
        chans[1].gen.step_gain = pow(10.0, 26.0 / 20.0);
      }
      break;
    case T_FLUSH:
      num_ch = channels < 4 ? channels : 4;
      for (int k = 0; k < num_ch; k++) {
        cfg_random(&cfg);
        mp_random(mi, mq, &len, 0.4);
        chan_init(&chans[k], orders[k], 4000.0 + 2000.0 * k, 25.0, mi, mq, len, &cfg, 600,
                  2500);
      }
      chans[1].flush_at = 1400;
      cfg_random(&chans[1].flush_cfg);
      class_random(&chans[1].flush_cfg);
      chans[1].flush_cfg.target = 7000;
      if (num_ch > 2) chans[2].restart_at = 1000;
      break;
    case T_CORNER:
      num_ch = channels < 6 ? channels : 6;
      for (int k = 0; k < num_ch; k++) {
        double one = 1.0, zero = 0.0;
        cfg_random(&cfg);
        double amp = 4000.0;
        long track_from = 1000000;
        switch (k) {
          case 0: /* clipped input, gain and x at their upper limits */
            amp = 131071.0;
            cfg.target = 65535;
            cfg.rate = 0;
            break;
          case 1: /* gain at its lower limit */
            amp = 131071.0;
            cfg.target = 0;
            cfg.rate = 0;
            break;
          case 2: /* input of a few lsbs */
            amp = 3.0;
            cfg.rate = 1;
            break;
          case 3: /* unstable lms saturates the taps and y */
            cfg.lms = 0;
            cfg.cma = 2;
            track_from = 50;
            break;
          case 4: /* unstable cma */
            cfg.cma = 0;
            break;
          default: /* slowest settings */
            cfg.rate = 15;
            cfg.cma = 15;
            cfg.lms = 15;
            track_from = 300;
            break;
        }
        mp_random(mi, mq, &len, 0.6);
        chan_init(&chans[k], orders[k & 3], amp, 20.0, k == 2 ? &one : mi, k == 2 ? &zero : mq,
                  k == 2 ? 1 : len, &cfg, track_from, 1500);
        chans[k].hitless_at = 700;
        chans[k].hitless_cfg = cfg;
        chans[k].hitless_cfg.freeze = k < 4;
      }
      break;
    case T_FULL:
      num_ch = channels;
      sched_busy = 100;
      sched_gap = 2;
      for (int k = 0; k < num_ch; k++) {
        cfg_random(&cfg);
        class_random(&cfg);
        mp_random(mi, mq, &len, 0.5);
        chan_init(&chans[k], orders[k & 3], pow(2.0, 10.0 + 5.0 * rng_uniform()), 25.0, mi, mq,
                  len, &cfg, rng_range(100, 600), 1200);
      }
      break;
    case T_RESET:
      num_ch = channels < 4 ? channels : 4;
      reset_cycle = 6000 + rng_range(0, 400);
      for (int k = 0; k < num_ch; k++) {
        cfg_random(&cfg);
        mp_random(mi, mq, &len, 0.5);
        chan_init(&chans[k], orders[k], 5000.0, 25.0, mi, mq, len, &cfg, 300, 2000);
      }
      break;
    case T_MER:
      num_ch = channels < 4 ? channels : 4;
      for (int k = 0; k < num_ch; k++) {
        static const double h_i[4][3] = {
            {1.0, 0.0, 0.25}, {1.0, 0.2, 0.0}, {1.0, 0.0, -0.2}, {1.0, 0.15, 0.15}};
        static const double h_q[4][3] = {
            {0.0, 0.0, 0.2}, {0.0, -0.15, 0.1}, {0.0, 0.0, 0.25}, {0.0, 0.1, -0.1}};
        static const int mer_orders[4] = {8, 4, 8, 2};
        cfg.target = 8192;
        cfg.rate = 4;
        cfg.cma = 8;
        cfg.lms = 9;
        cfg.freeze = 0;
        chan_init(&chans[k], mer_orders[k], 4000.0 * (k + 1), 20.0, h_i[k], h_q[k], 3, &cfg, 1500,
                  6000);
        chan_window(&chans[k], 0, 3000, 6000);
        chans[k].ref_car = chans[k].car;
      }
      break;
    case T_FLUSHRND:
      /* QPSK at 2.25 samples per symbol after a CIC ratio of 5, 11.25 cycles a symbol */
      num_ch = 1;
      sched_busy = 100;
      sched_gap = 2;
      fb_delay_max = 20;
      cfg.target = 8192;
      cfg.rate = 2;
      cfg.cma = 8;
      cfg.lms = 8;
      cfg.freeze = 0;
      mp_random(mi, mq, &len, 0.3);
      chan_init(&chans[0], 4, 5000.0, 25.0, mi, mq, len, &cfg, rng_range(8, 40), 1000000);
      chans[0].period = 11.25;
      chans[0].next_at = 10;
      chans[0].commits = 80;
      chans[0].commit_syms = 4 * rng_range(1, 12) + 1;
      break;
    case T_SEED:
      num_ch = channels < 6 ? channels : 6;
      for (int k = 0; k < num_ch; k++) {
        /* seeded at bins 0 and 15, then hb = 2, QPSK, hb = 1 and 4 samples per symbol */
        static const int mods[6] = {MOD_8PSK, MOD_8PSK, MOD_8PSK, MOD_QPSK, MOD_8PSK, MOD_8PSK};
        static const int hbs[6] = {0, 0, 2, 0, 1, 0};
        static const int spss[6] = {137626, 262143, 163840, 137626, 137626, 4 * SPS_ONE};
        static const long seeded[6] = {2, 1, 1, 0, 0, 0};
        cfg_random(&cfg);
        cfg.mod = mods[k];
        cfg.hb = hbs[k];
        cfg.sps = spss[k];
        cfg.freeze = k != 1;
        mp_random(mi, mq, &len, 0.3);
        chan_init(&chans[k], mods[k] == MOD_8PSK ? 8 : 4, 6000.0, 25.0, mi, mq, len, &cfg, 300, 1500);
        chans[k].seeded_planned = seeded[k];
      }
      /* a restart keeps the seed, a flushing commit takes the class of its own set */
      chans[0].restart_at = 600;
      if (num_ch > 2) {
        chans[1].flush_at = 700;
        chans[1].flush_cfg = chans[1].committed;
        chans[1].flush_cfg.mod = MOD_QPSK;
        chans[2].flush_at = 800;
        chans[2].flush_cfg = chans[2].committed;
        chans[2].flush_cfg.hb = 0;
        chans[2].flush_cfg.sps = 167936;
      }
      break;
    case T_FBTAG:
      num_ch = channels < 2 ? channels : 2;
      for (int k = 0; k < num_ch; k++) {
        double one = 1.0, zero = 0.0;
        cfg.target = 8192;
        cfg.rate = 4;
        cfg.cma = 9;
        cfg.lms = 8;
        cfg.freeze = 0;
        chan_init(&chans[k], 4, 5000.0, 30.0, &one, &zero, 1, &cfg, 100, 800);
      }
      /* the words of symbols 396 to 399 are applied in the epoch after the hitless commit */
      chans[0].badtag_at = 300;
      chans[0].hitless_cfg = cfg;
      chans[0].hitless_at = 400;
      chans[0].stale_rcnt_at = 450;
      tag_faults_planned++;
      drops_planned++;
      if (num_ch > 1) {
        chans[1].drop_at = 500;
        chans[1].stale_rcnt_at = 600;
        tag_faults_planned++;
        drops_planned++;
      }
      break;
  }
  /* channel numbers spread over the build, the highest one included */
  for (int k = 0; k < num_ch; k++) chans[k].id = channels > 8 ? channels - 1 - (k * 3) % channels : k;
  if (test_id == T_FULL)
    for (int k = 0; k < num_ch; k++) chans[k].id = k;
  return num_ch;
}

/* busy percentage and smallest item gap the testbench should use, or -1 */
int eqm_sched_busy(void) { return sched_busy; }
int eqm_sched_gap(void) { return sched_gap; }
int eqm_reset_cycle(void) { return (int)reset_cycle; }
int eqm_fb_delay_max(void) { return fb_delay_max; }
int eqm_id(int ch) { return chans[ch].id; }
int eqm_symbols(int ch) { return (int)chans[ch].syms; }

/* a reset of the unit: every channel comes back with an enabling commit */
void eqm_reset(void) {
  for (int k = 0; k < num_ch; k++) {
    chan_t *c = &chans[k];
    if (c->gen.n & 1) {
      int64_t a, b;
      gen_sample(&c->gen, &a, &b);
    }
    c->items = 0;
    c->pending_hdr = HDR_TOK | HDR_FLUSH;
    c->epoch = (c->epoch + 1) & 15;
    cfg_random(&c->committed);
    class_random(&c->committed);
    c->car.phase = 0;
    c->car.track_from = c->syms + 300;
    c->car.rcnt = 0;
    c->st.rcnt = 0;
  }
}

/* committed sets as seen by the unit */
void eqm_ctl(int ch, int *eq, int *agc, int *hb, int *sps, int *mod) {
  const eq_cfg_t *c = &chans[ch].committed;
  *eq = (c->cma & 15) | ((c->lms & 15) << 4) | ((c->freeze & 1) << 8);
  *agc = (c->target & 0xFFFF) | ((c->rate & 15) << 16);
  *hb = c->hb;
  *sps = c->sps;
  *mod = c->mod;
}


int eqm_active(int ch) { return ch < num_ch && chans[ch].active && chans[ch].syms < chans[ch].sym_total; }

int eqm_next_ontime(int ch) { return (chans[ch].items & 1) == 0; }

/* cycle in which the next item of a paced channel enters, or -1 */
int eqm_next_cycle(int ch) { return chans[ch].period > 0 ? (int)chans[ch].next_at : -1; }

int eqm_tag_faults_planned(void) { return (int)tag_faults_planned; }

static void stats_symbol(chan_t *c, long k, int64_t x_i, int64_t x_q, int64_t y_i, int64_t y_q,
                         double err2) {
  (void)k;
  long s = c->syms;
  double a_i = x_i < 0 ? -x_i : x_i, a_q = x_q < 0 ? -x_q : x_q;
  double det = (a_i > a_q ? a_i : a_q) + floor((a_i > a_q ? a_q : a_i) / 2);
  double p = ((double)y_i * y_i + (double)y_q * y_q) / (REF_AMP * REF_AMP) - 1.0;
  for (int w = 0; w < WIN_MAX; w++) {
    if (s < c->win_from[w] || s >= c->win_to[w]) continue;
    c->mer_num[w] += 1.0;
    c->mer_den[w] += err2;
    c->disp[w] += p * p;
    c->disp_n[w]++;
    c->det_sum[w] += det;
    c->det_n[w]++;
  }
}

/*
 * entry cycle of the next item of a paced channel. Even commits come 14 to 21
 * cycles after a last symbol whose index is a multiple of 4, so the flushing
 * item addresses that symbol's slot, odd ones 2 to 45 cycles after a random
 * symbol. A flushing item too close to the half item takes its place.
 */
static void pace(chan_t *c, int hdr) {
  long now = c->next_at;
  if (!(hdr & HDR_ONTIME)) {
    if (c->commit_next) {
      c->next_at = c->commit_at;
    } else {
      c->clock += c->period;
      c->next_at = (long)floor(c->clock);
    }
    return;
  }
  if (hdr & HDR_FLUSH) {
    c->clock = (double)now;
    c->since_flush = 0;
  }
  c->since_flush++;
  long half_at = (long)floor(c->clock + c->period / 2);
  if (c->commits_done == c->commits || c->since_flush != c->commit_syms) {
    c->next_at = half_at;
    return;
  }

  int k = c->commits_done++;
  int gap = (k & 1) ? rng_range(2, 45) : 14 + (k >> 1) % 8;
  c->committed.freeze = (k >> 4) & 1;
  c->commit_syms = ((k + 1) & 1) ? rng_range(1, 60) : 4 * rng_range(1, 12) + 1;
  c->commit_at = now + gap;
  c->commit_next = 1;
  if (c->commits_done == c->commits) c->sym_total = c->syms + 41;
  if (half_at + 2 <= c->commit_at) {
    c->next_at = half_at;
  } else {
    int64_t a, b;
    gen_sample(&c->gen, &a, &b);
    c->items++;
    c->next_at = c->commit_at;
  }
}

/*
 * next item of a channel: header, matched-filter sample, expected outputs and
 * the feedback that the carrier stand-in returns for an on-time item
 */
void eqm_item(int ch, int *hdr, int *mf_i, int *mf_q, int *exp_i, int *exp_q, int *exp_mf_i,
              int *exp_mf_q, int *fb_valid, int *fb_sym, int *fb_err_i, int *fb_err_q,
              int *fb_track, int *fb_rcnt, int *fb_send) {
  chan_t *c = &chans[ch];
  int ontime = (c->items & 1) == 0;
  int h = 0;
  if (ontime) {
    long s = c->syms;
    /* the committed set changes a few items ahead of its token */
    if (s + 2 == c->flush_at) c->committed = c->flush_cfg;
    if (s + 2 == c->hitless_at) c->committed = c->hitless_cfg;
    if (c->commit_next) {
      c->pending_hdr = HDR_TOK | HDR_FLUSH;
      c->commit_next = 0;
    }
    if (s == c->flush_at) {
      c->pending_hdr = HDR_TOK | HDR_FLUSH;
    } else if (s == c->restart_at) {
      c->pending_hdr = HDR_FLUSH | HDR_RESTART;
    } else if (s == c->hitless_at) {
      c->pending_hdr = HDR_TOK;
    }
    h = c->pending_hdr | HDR_ONTIME;
    c->pending_hdr = 0;
    if (h & HDR_TOK) c->epoch = (c->epoch + 1) & 15;
  }
  h |= (c->epoch << HDR_EPOCH_LSB) | (c->id << HDR_CH_LSB);
  if (h & HDR_FLUSH) c->car.rcnt = (c->car.rcnt + 1) & 3;
  if ((h & HDR_FLUSH) && c->period > 0) c->car.track_from = c->syms + rng_range(8, 40);

  int64_t s_i, s_q;
  gen_sample(&c->gen, &s_i, &s_q);

  int64_t y_i, y_q, x_i, x_q;
  int sym, fault;
  eq_step(&c->st, h, &c->committed, s_i, s_q, &y_i, &y_q, &x_i, &x_q, &sym, &fault);
  c->tag_faults += fault;

  if (test_id == T_MER) {
    double ry_i, ry_q;
    int rsym;
    deq_step(&c->ref, h, &c->st.act, (double)s_i, (double)s_q, &ry_i, &ry_q, &rsym);
    if (rsym >= 0) {
      double rerr2;
      int rtrack;
      int64_t re_i, re_q;
      /* its own carrier stand-in, whose error is rounded to one lsb of y */
      car_feedback(&c->ref_car, c->syms, (int64_t)llround(ry_i), (int64_t)llround(ry_q), &re_i,
                   &re_q, &rtrack, &rerr2);
      c->ref.fb_i[rsym & 3] = (double)re_i;
      c->ref.fb_q[rsym & 3] = (double)re_q;
      c->ref.fb_track[rsym & 3] = rtrack;
      if (c->syms >= c->win_from[0] && c->syms < c->win_to[0]) {
        c->ref_num += 1.0;
        c->ref_den += rerr2;
      }
    }
  }

  /* a second model that starts from reset at the flush must agree with the first */
  if (test_id == T_FLUSH && (h & HDR_FLUSH) && c->items > 0) {
    memset(&c->fresh, 0x5A, sizeof c->fresh);
    c->fresh.act = c->st.act;
    /* the restart count is the one state that a flush advances instead of clearing */
    c->fresh.rcnt = (c->st.rcnt + 3) & 3;
    c->fresh_on = 1;
  }
  if (c->fresh_on) {
    int64_t fy_i, fy_q, fx_i, fx_q;
    int fsym, ffault;
    long keep_drops = fb_drops, keep_carried = fb_carried;
    eq_step(&c->fresh, h, &c->committed, s_i, s_q, &fy_i, &fy_q, &fx_i, &fx_q, &fsym, &ffault);
    fb_drops = keep_drops;
    fb_carried = keep_carried;
    if (fy_i != y_i || fy_q != y_q || fx_i != x_i || fx_q != x_q) c->fresh_mismatch++;
  }

  *hdr = h;
  *mf_i = (int)s_i;
  *mf_q = (int)s_q;
  *exp_i = (int)y_i;
  *exp_q = (int)y_q;
  *exp_mf_i = (int)x_i;
  *exp_mf_q = (int)x_q;
  *fb_valid = 0;
  *fb_send = 0;
  if (ontime) {
    int64_t e_i, e_q;
    int track;
    double err2;
    car_feedback(&c->car, c->syms, y_i, y_q, &e_i, &e_q, &track, &err2);
    int tag = sym;
    int epoch = (h >> HDR_EPOCH_LSB) & 15;
    int rcnt = c->car.rcnt;
    int send = 1;
    if (c->syms == c->badtag_at) tag = (sym + 128) & 255;
    if (c->syms == c->drop_at) send = 0;
    if (c->syms == c->stale_rcnt_at) rcnt = (rcnt + 3) & 3;
    if (send) {
      fb_slot_t *f = &c->st.fb[sym & 3];
      f->tag = tag;
      f->epoch = epoch;
      f->rcnt = rcnt;
      f->track = track;
      f->err_i = e_i;
      f->err_q = e_q;
      if (c->fresh_on) c->fresh.fb[sym & 3] = *f;
    }
    *fb_valid = 1;
    *fb_send = send;
    *fb_sym = tag;
    *fb_err_i = (int)e_i;
    *fb_err_q = (int)e_q;
    *fb_track = track;
    *fb_rcnt = rcnt;
    stats_symbol(c, sym, x_i, x_q, y_i, y_q, err2);
    c->syms++;
  }
  c->items++;
  if (c->period > 0) pace(c, h);
}

static double mer_db(chan_t *c, int w) {
  if (c->mer_den[w] <= 0) return 99.0;
  return 10.0 * log10(c->mer_num[w] / c->mer_den[w]);
}

/* pass criteria of each scenario; returns 1 on pass and fills the message */
int eqm_final(int observed_tag_faults, int observed_drops) {
  char *m = fail_msg;
  int ok = 1;
  m[0] = 0;
  for (int k = 0; k < num_ch; k++) {
    chan_t *c = &chans[k];
    if (c->syms < c->sym_total) {
      snprintf(m, 512, "channel %d ran %ld of %ld symbols", k, c->syms, c->sym_total);
      return 0;
    }
    switch (test_id) {
      case T_CMA: {
        double d0 = c->disp[0] / c->disp_n[0], d1 = c->disp[1] / c->disp_n[1];
        double mer = mer_db(c, 1);
        printf("channel %d: dispersion %.4f -> %.4f, mer %.1f dB\n", k, d0, d1, mer);
        if (!(d1 < 0.3 * d0) || !(mer > 18.0)) {
          snprintf(m, 512, "channel %d: cma did not converge (dispersion %.4f -> %.4f, mer %.1f dB)",
                   k, d0, d1, mer);
          ok = 0;
        }
        break;
      }
      case T_LMS: {
        double m1 = mer_db(c, 1), m2 = mer_db(c, 2);
        printf("channel %d: mer at the switch %.1f dB, after lms %.1f dB\n", k, m1, m2);
        printf("channel %d: order %d\n", k, c->gen.order);
        /* cma leaves the bpsk channel with quadrature interference that lms removes */
        if (!(m2 > 25.0) || !(m2 > m1 - 0.5) || (c->gen.order == 2 && !(m2 > m1 + 10.0))) {
          snprintf(m, 512, "channel %d: lms mer %.1f dB after %.1f dB with cma", k, m2, m1);
          ok = 0;
        }
        break;
      }
      case T_MER: {
        double mer = mer_db(c, 0), ref = 10.0 * log10(c->ref_num / c->ref_den);
        printf("channel %d: order %d, mer %.2f dB, double precision %.2f dB, loss %.2f dB\n", k,
               c->gen.order, mer, ref, ref - mer);
        if (!(mer > ref - 0.3)) {
          snprintf(m, 512, "channel %d: mer %.2f dB, more than 0.3 dB below %.2f dB", k, mer, ref);
          ok = 0;
        }
        break;
      }
      case T_AGC: {
        for (int w = 0; w < 2; w++) {
          double mean = c->det_sum[w] / c->det_n[w];
          double rel = mean / c->committed.target;
          printf("channel %d window %d: detector mean %.1f (%.3f of target)\n", k, w, mean, rel);
          if (fabs(rel - 1.0) > 0.03) {
            snprintf(m, 512, "channel %d: detector mean %.3f of target after settling", k, rel);
            ok = 0;
          }
        }
        break;
      }
      case T_FLUSH:
        if (c->fresh_mismatch) {
          snprintf(m, 512, "channel %d: %ld items after the flush differ from a fresh start", k,
                   c->fresh_mismatch);
          ok = 0;
        }
        break;
      case T_SEED:
        printf("channel %d: %ld flushes from the seed taps\n", k, c->st.seeded_flushes);
        if (c->st.seeded_flushes != c->seeded_planned) {
          snprintf(m, 512, "channel %d: %ld seeded flushes, %ld planned", k, c->st.seeded_flushes,
                   c->seeded_planned);
          ok = 0;
        }
        break;
      case T_FLUSHRND:
        printf("channel %d: %d flushing commits\n", k, c->commits_done);
        if (c->commits_done != c->commits) {
          snprintf(m, 512, "channel %d made %d of %d commits", k, c->commits_done, c->commits);
          ok = 0;
        }
        break;
      default:
        break;
    }
    if (!ok) return 0;
  }
  if (test_id == T_FLUSH && !(chans[1].fresh_on && (num_ch < 3 || chans[2].fresh_on))) {
    snprintf(m, 512, "flush or restart was not exercised");
    return 0;
  }
  if (test_id == T_CORNER) {
    printf("limits reached: gain low %ld high %ld, x %ld, v %ld, y %ld, taps %ld\n",
           gain_low_hits, gain_high_hits, sat_hits[16], sat_hits[9], sat_hits[18], sat_hits[20]);
    if (!gain_low_hits || !gain_high_hits || !sat_hits[16] || !sat_hits[9] || !sat_hits[18] ||
        !sat_hits[20]) {
      snprintf(m, 512, "a saturation limit was not reached");
      return 0;
    }
  }
  long seeded = 0;
  for (int k = 0; k < num_ch; k++) seeded += chans[k].st.seeded_flushes;
  printf("flushes from the seed taps: %ld\n", seeded);
  printf("feedback words dropped: model %ld, checker %d\n", fb_drops, observed_drops);
  printf("feedback words applied in the epoch after their symbol's: %ld\n", fb_carried);
  if (test_id == T_FBTAG && fb_carried != 4) {
    snprintf(m, 512, "%ld feedback words applied across the hitless commit, 4 expected", fb_carried);
    return 0;
  }
  if (fb_drops != observed_drops || (test_id == T_FBTAG && fb_drops != drops_planned) ||
      (drops_planned > 0 && fb_drops < drops_planned)) {
    snprintf(m, 512, "feedback drops: planned %ld, model %ld, checker %d", drops_planned, fb_drops,
             observed_drops);
    return 0;
  }
  long model_faults = 0;
  for (int k = 0; k < num_ch; k++) model_faults += chans[k].tag_faults;
  if (model_faults != tag_faults_planned || observed_tag_faults != tag_faults_planned) {
    snprintf(m, 512, "feedback tag faults: planned %ld, model %ld, checker %d",
             tag_faults_planned, model_faults, observed_tag_faults);
    return 0;
  }
  return 1;
}

const char *eqm_message(void) { return fail_msg; }

int eqm_twin(int ch) { return chans[ch].twin_of; }

int eqm_latency(void) { return LATENCY; }

#ifdef __cplusplus
}
#endif
