#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "mcd_chain.h"
#include "mcd_model.h"
#include "../../sw/mcd_regs.h"
#include "mcd_rng.h"

typedef struct {
  const char *name;
  int mod;
  int cic_r;
  int hb;
  double sps;
  int rolloff;
  uint32_t freq;
  double cfo;
  double ppm;
  double esn0;
  int64_t samples;
  double min_mer;
  int freeze;
} case_t;

static int hard_label(int mod, double yr, double yi) {
  int best = 0;
  double bd = 1e300;
  for (int l = 0; l < (1 << mcd_bits_per_symbol(mod)); l++) {
    double pr, pi;
    mcd_label_point(mod, l, &pr, &pi);
    double d = (yr / 8192.0 - pr) * (yr / 8192.0 - pr) + (yi / 8192.0 - pi) * (yi / 8192.0 - pi);
    if (d < bd) {
      bd = d;
      best = l;
    }
  }
  return best;
}

/* symbol errors after the best lag and constellation rotation over the tracked tail */
static int count_errors(mcd_gen_t *gen, int mod, const mcd_sym_t *out, int n, int first, int *lag_out) {
  int order = 1 << mcd_bits_per_symbol(mod);
  int best_err = 1 << 30, best_lag = -1;
  for (int lag = 0; lag < 64; lag++) {
    for (int rot = 0; rot < order; rot++) {
      double a = 2.0 * M_PI * rot / order;
      int err = 0, tested = 0;
      for (int j = first; j < n; j++) {
        int64_t k = j - lag;
        int tx = mcd_gen_label(gen, 0, k);
        if (tx < 0) continue;
        double yr = out[j].yi * cos(a) - out[j].yq * sin(a);
        double yi = out[j].yi * sin(a) + out[j].yq * cos(a);
        err += hard_label(mod, yr, yi) != tx;
        tested++;
      }
      if (tested > 0 && err < best_err) {
        best_err = err;
        best_lag = lag;
      }
    }
  }
  *lag_out = best_lag;
  return best_err;
}

/* carrier at the channel's tuned frequency */
static void tuned_carrier(const mcd_cfg_t *cfg, mcd_gen_ch_t *ch) {
  memset(ch, 0, sizeof(*ch));
  ch->mod = cfg->mod;
  ch->symrate = mcd_cfg_symrate(cfg, MCD_M_FS);
  ch->rolloff = cfg->rolloff / 100.0;
  ch->fc = cfg->freq / 4294967296.0 * MCD_M_FS;
  if (ch->fc >= MCD_M_FS / 2) ch->fc -= MCD_M_FS;
}

static int run_case(const case_t *tc, uint64_t seed) {
  mcd_regs_t regs;
  mcd_regs_reset(&regs);
  regs.freq = tc->freq;
  regs.decim = MCD_DECIM_VAL(tc->cic_r, tc->hb, MCD_SPS_Q16(tc->sps));
  regs.mode = MCD_MODE_VAL(tc->mod, tc->rolloff, 0, 0, 0);
  if (tc->freeze) regs.eq = MCD_EQ_VAL(10, 10, 1);
  mcd_cfg_t cfg;
  mcd_cfg_decode(&regs, &cfg);

  mcd_gen_t *gen = mcd_gen_new(MCD_M_FS, 300.0, seed);
  mcd_gen_ch_t ch;
  tuned_carrier(&cfg, &ch);
  ch.cfo = tc->cfo;
  ch.ppm = tc->ppm;
  ch.power_db = -12.0;
  ch.esn0_db = tc->esn0;
  ch.delay = 37.3;
  ch.phase0 = 0.7;
  ch.seed = seed * 7919 + 1;
  mcd_gen_add(gen, &ch);

  mcd_chain_t *fixed = mcd_chain_new(MCD_M_KIND_FIXED);
  mcd_chain_t *ideal = mcd_chain_new(MCD_M_KIND_DOUBLE);
  mcd_chain_token(fixed, 1, 0, 1, &cfg, 1);
  mcd_chain_token(ideal, 1, 0, 1, &cfg, 1);
  mcd_chain_gate(fixed, 0);
  mcd_chain_gate(ideal, 0);

  int cap = (int)(tc->samples / (cfg.cic_r * (1 << cfg.hb) * mcd_cfg_sps(&cfg) * 0.9)) + 16;
  mcd_sym_t *out_f = (mcd_sym_t *)calloc((size_t)cap, sizeof(mcd_sym_t));
  mcd_sym_t *out_d = (mcd_sym_t *)calloc((size_t)cap, sizeof(mcd_sym_t));
  int nf = 0, nd = 0, first_lock = -1;
  mcd_ic_t ic = {0, 0, 0x4000, 0};
  for (int64_t n = 0; n < tc->samples; n++) {
    int16_t i, q;
    int ovr;
    mcd_gen_next(gen, &i, &q, &ovr);
    int32_t ci, cq;
    mcd_ic_apply(&ic, i, q, &ci, &cq);
    if (nf < cap) nf += mcd_chain_sample(fixed, ci, cq, &out_f[nf], 1);
    if (nd < cap) nd += mcd_chain_sample(ideal, ci, cq, &out_d[nd], 1);
    if (first_lock < 0 && nf > 0 && out_f[nf - 1].lock) first_lock = nf - 1;
  }
  int lag_f = -1, lag_d = -1;
  int first = nd / 2;
  int err_f = count_errors(gen, tc->mod, out_f, nf, first, &lag_f);
  int err_d = count_errors(gen, tc->mod, out_d, nd, first, &lag_d);
  double mer_f = mcd_chain_mer_db(fixed), mer_d = mcd_chain_mer_db(ideal);
  /* the first lock check of the acquisition sequence falls at symbol 2052, or 4100 for 8PSK */
  int lock_due = nf > (tc->mod == MCD_MOD_8PSK ? 4200 : 2200);
  int ok = nf == nd && err_d == 0 && err_f == 0 && (!lock_due || (out_d[nd - 1].lock && out_f[nf - 1].lock));
  if (tc->esn0 < 100.0) ok = ok && fabs(mer_f - mer_d) <= 0.3 && mer_d >= tc->min_mer;
  printf("%-22s seed=%llu symbols=%d/%d lock_at=%d errors fixed=%d double=%d lag=%d/%d "
         "mer fixed=%.2f double=%.2f dB clips=%d %s\n",
         tc->name, (unsigned long long)seed, nf, nd, first_lock, err_f, err_d, lag_f, lag_d, mer_f,
         mer_d, mcd_gen_clip_count(gen), ok ? "ok" : "FAIL");
  free(out_f);
  free(out_d);
  mcd_chain_free(fixed);
  mcd_chain_free(ideal);
  mcd_gen_free(gen);
  return ok;
}


/* the top-level plans run against the model alone: the model stands in for the block */

int mcd_dpi_setup(const char *test, int seed, int num_channels, int num_lanes);
int mcd_dpi_num_ops(void);
void mcd_dpi_op(int k, int *kind, int *addr, int *data, int *mask);
void mcd_dpi_next_sample(int *tdata, int *tuser);
void mcd_dpi_accept(long long cycle, int tdata, int tuser);
void mcd_dpi_apb_write(long long cycle, int addr, int data, int strb);
void mcd_dpi_cmt_idx(int ch, long long idx);
void mcd_dpi_beat(long long cycle, int tdest, int tdata, int tuser);
void mcd_dpi_mer_read(int ch, int value);
void mcd_dpi_report(int ch, int status, int errs, int drops, int event_bits, long long rst_idx);
void mcd_dpi_not_busy(int ch, int status, int polls);
void mcd_dpi_reset(void);
int mcd_dpi_check(const char **msg);
int mcd_dpi_event(int ch, int k, long long *idx, int *kind, int *epoch, mcd_cfg_t *cfg);
int mcd_dpi_restart_epoch(int ch);
double car_ser_theory(int mod, double esn0_db);

#define BENCH_CH 8
#define FIFO_DEPTH 16
#define MAX_STALLS 4
#define MAX_CMT 32

static struct {
  int16_t *si, *sq;
  long long *cycle;
  long long n, cap;
  long long now;
  long long stall_from[MAX_STALLS], stall_to[MAX_STALLS];
  int stalls;
  long long cmt_cycle[BENCH_CH][MAX_CMT];
  int cmt_w[BENCH_CH], cmt_r[BENCH_CH];
} bench;

static void bench_cycles(long long k, int input) {
  for (long long j = 0; j < k; j++) {
    if (input) {
      int tdata, tuser;
      mcd_dpi_next_sample(&tdata, &tuser);
      mcd_dpi_accept(bench.now, tdata, tuser);
      if (bench.n == bench.cap) {
        bench.cap = bench.cap ? 2 * bench.cap : 1 << 16;
        bench.si = realloc(bench.si, (size_t)bench.cap * sizeof(int16_t));
        bench.sq = realloc(bench.sq, (size_t)bench.cap * sizeof(int16_t));
        bench.cycle = realloc(bench.cycle, (size_t)bench.cap * sizeof(long long));
      }
      bench.si[bench.n] = (int16_t)(tdata & 0xFFFF);
      bench.sq[bench.n] = (int16_t)((uint32_t)tdata >> 16);
      bench.cycle[bench.n] = bench.now;
      bench.n++;
    }
    bench.now++;
  }
}

static int stalled(long long cycle) {
  for (int k = 0; k < bench.stalls; k++)
    if (cycle >= bench.stall_from[k] && cycle < bench.stall_to[k]) return 1;
  return 0;
}

/* one channel through the model with an output fifo of the stated depth and the restart rule */
static void bench_channel(int ch, int *mer, int *slips, int *drops, long long *rst_idx) {
  mcd_chain_t *m = mcd_chain_new(MCD_M_KIND_FIXED);
  int ev = 0, fill = 0, gated = 0, waiting = 0;
  long long idx, last = -1, restart_at = -1;
  int kind, epoch;
  mcd_cfg_t cfg;
  *slips = *drops = 0;
  *rst_idx = 0;
  for (long long n = 0; n < bench.n; n++) {
    long long cyc = bench.cycle[n];
    for (long long t = last + 1; t <= cyc; t++)
      if (fill > 0 && !stalled(t)) fill--;
    last = cyc;
    while (mcd_dpi_event(ch, ev, &idx, &kind, &epoch, &cfg) && idx == n) {
      mcd_chain_gate(m, kind == MCD_M_COMMIT_OFF);
      if (kind != MCD_M_COMMIT_OFF) mcd_chain_token(m, kind != MCD_M_COMMIT_HITLESS, 0, 1, &cfg, epoch);
      ev++;
    }
    if (waiting && fill <= FIFO_DEPTH / 2 && restart_at < 0) restart_at = cyc + 64;
    if (restart_at >= 0 && cyc >= restart_at) {
      mcd_chain_gate(m, 0);
      mcd_chain_token(m, 1, 1, 0, NULL, mcd_dpi_restart_epoch(ch));
      *rst_idx = n;
      gated = waiting = 0;
      restart_at = -1;
    }
    int32_t ci, cq;
    mcd_ic_t ic = {0, 0, 0x4000, 0};
    mcd_ic_apply(&ic, bench.si[n], bench.sq[n], &ci, &cq);
    mcd_sym_t sym;
    if (!mcd_chain_sample(m, ci, cq, &sym, 1)) continue;
    if (gated) continue;
    if (fill == FIFO_DEPTH) {
      (*drops)++;
      gated = waiting = 1;
      mcd_chain_gate(m, 1);
      continue;
    }
    fill++;
    *slips += (sym.tuser >> 6) & 1;
    mcd_dpi_beat(cyc, ch, (int)sym.tdata, (int)sym.tuser);
  }
  *mer = mcd_chain_mer_reg(m);
  mcd_chain_free(m);
}

/* the channels of a session through the model, then the MER reads and reports the plan asked for in it */
static void bench_session(const int *mer_ch, int nmer, const int *report_ch, int nreport) {
  int mer[BENCH_CH], slips[BENCH_CH], drops[BENCH_CH];
  long long rst[BENCH_CH];
  for (int ch = 0; ch < BENCH_CH; ch++) bench_channel(ch, &mer[ch], &slips[ch], &drops[ch], &rst[ch]);
  for (int k = 0; k < nmer; k++) mcd_dpi_mer_read(mer_ch[k], mer[mer_ch[k]]);
  for (int k = 0; k < nreport; k++) {
    int ch = report_ch[k];
    uint32_t event = (drops[ch] ? MCD_EVENT_DROP : 0u) | (slips[ch] ? MCD_EVENT_SLIP : 0u);
    mcd_dpi_report(ch, 0, slips[ch], drops[ch], (int)event, rst[ch]);
  }
}

static int run_plan(const char *test, uint64_t seed) {
  memset(&bench, 0, sizeof(bench));
  if (!mcd_dpi_setup(test, (int)seed, BENCH_CH, 1)) {
    printf("%s: no such plan\n", test);
    return 0;
  }
  int mer_ch[BENCH_CH], report_ch[BENCH_CH], nmer = 0, nreport = 0;
  int input = 1;
  for (int k = 0; k < mcd_dpi_num_ops(); k++) {
    int kind, addr, data, mask;
    mcd_dpi_op(k, &kind, &addr, &data, &mask);
    switch (kind) {
      case 0: /* write */
        bench_cycles(2, input);
        mcd_dpi_apb_write(bench.now, addr, data, 0xF);
        if ((uint32_t)addr == MCD_COMMIT)
          for (int ch = 0; ch < BENCH_CH; ch++)
            if (((uint32_t)data >> ch) & 1) bench.cmt_cycle[ch][bench.cmt_w[ch]++ % MAX_CMT] = bench.now;
        bench_cycles(1, input);
        break;
      case 1: /* wait */
      case 5:
        bench_cycles(data, input);
        break;
      case 4: /* reset ends the session, whose samples start again from index 0 */
        bench_session(mer_ch, nmer, report_ch, nreport);
        nmer = nreport = 0;
        mcd_dpi_reset();
        bench.n = bench.stalls = 0;
        memset(bench.cmt_w, 0, sizeof(bench.cmt_w));
        memset(bench.cmt_r, 0, sizeof(bench.cmt_r));
        bench_cycles(data, 0);
        input = 1;
        break;
      case 2: { /* commit point, the first sample from cycle t + 64 */
        bench_cycles(6, input);
        long long t = bench.cmt_cycle[addr][bench.cmt_r[addr]++ % MAX_CMT], idx = -1;
        for (long long n = 0; n < bench.n; n++)
          if (bench.cycle[n] >= t + 64) {
            idx = n;
            break;
          }
        mcd_dpi_cmt_idx(addr, idx);
        break;
      }
      case 6: /* drain */
        input = 0;
        bench_cycles(data, 0);
        break;
      case 7:
        mer_ch[nmer++] = addr;
        break;
      case 9:
        while (bench.n < data) bench_cycles(1, input);
        break;
      case 13:
        report_ch[nreport++] = addr;
        break;
      case 22: /* lock poll, run to its limit */
        while (bench.n < data) bench_cycles(1, input);
        break;
      case 20: /* busy poll, the model's commit has settled by the next symbol */
        bench_cycles(3, input);
        mcd_dpi_not_busy(addr, 0, 1);
        break;
      case 17:
        if (bench.stalls < MAX_STALLS) {
          bench.stall_from[bench.stalls] = bench.now;
          bench.stall_to[bench.stalls++] = bench.now + data;
        }
        bench_cycles(data, input);
        break;
      default:
        bench_cycles(3, input);
        break;
    }
  }
  bench_session(mer_ch, nmer, report_ch, nreport);
  const char *msg;
  int ok = mcd_dpi_check(&msg);
  printf("plan %s seed=%llu on the model: %s%s\n", test, (unsigned long long)seed, ok ? "ok" : "FAIL: ", ok ? "" : msg);
  free(bench.si);
  free(bench.sq);
  free(bench.cycle);
  return ok;
}

/* lock sweeps: many acquisitions of one carrier, judged after LOCK */

typedef struct {
  const char *name;
  int mod;
  double esn0;
  double offset;
  int carlock_limit;
  int lock_limit;
  int seeds;
  int kind;
  int frame;
  int sync_t;
  int rolloff;
  double sps;
  int cic_r;
} lock_sweep_t;

#define LOCK_KINDS 48

typedef struct {
  int acquisitions;
  int locked;
  int latest;
  int carlocked;
  int latest_carlock;
  int latest_wait;
  int wrong_rotation;
  int false_locks;
  int turning;
  int dropped;
  int slips;
  int failed;
  int late;
  int est_right;
  int est_wrong;
  int est_zero;
  double est_error_sq;
  double est_error_max;
  int lock_symbol[LOCK_KINDS];
  int lock_count[LOCK_KINDS];
  int lock_kinds;
  int lock_other;
} lock_tally_t;

#define SWEEP_POINTS 5
#define SWEEP_AFTER 4000
#define SWEEP_BLOCK 500
#define SWEEP_LAG_LO 48
#define SWEEP_LAG_HI 8

/* 20 Msym/s at R 4 and 5 samples per symbol, as the top-level carrier plans, or at the R that keeps
   20 Msym/s for a sweep with its own samples per symbol, unless the sweep gives its own R */
#define SWEEP_CIC_R 4
#define SWEEP_SPS 5.0
#define SWEEP_FREQ_HZ (-120e6)

static double sweep_sps(const lock_sweep_t *sw) { return sw->sps > 0.0 ? sw->sps : SWEEP_SPS; }

static int sweep_cic_r(const lock_sweep_t *sw) {
  return sw->cic_r ? sw->cic_r : (int)lround(SWEEP_CIC_R * SWEEP_SPS / sweep_sps(sw));
}

typedef struct {
  int lock_at;
  int carlock_at;
  int held;
  int slips;
  int false_lock;
  int turning;
  double ser;
  double first_ser;
  double worst_block;
  double block[SWEEP_AFTER / SWEEP_BLOCK];
  int blocks;
  int rotation;
  int wrong_rotation;
  int done;
  int n;
  int cap;
  uint8_t *point;
  uint8_t *lock;
  uint8_t *slip;
  int32_t *period;
  int64_t commit;
} acq_t;

static int point_of(int mod, double re, double im) {
  int order = 1 << mcd_bits_per_symbol(mod);
  double turn = atan2(im, re) / (2.0 * M_PI) * order - (mod == MCD_M_MOD_QPSK ? 0.5 : 0.0);
  int k = (int)floor(turn + 0.5) % order;
  return k < 0 ? k + order : k;
}

static double lock_sweep_ser_limit(int mod, double esn0_db) { return 2.0 * car_ser_theory(mod, esn0_db) + 0.01; }

/* rotation histogram of sent against decided points over [from, to) at one lag */
static void rotations(mcd_gen_t *gen, int mod, const acq_t *a, int64_t lag, int from, int to, int *hist,
                      int *tested) {
  int label_point[8];
  int order = 1 << mcd_bits_per_symbol(mod);
  for (int l = 0; l < order; l++) {
    double re, im;
    mcd_label_point(mod, l, &re, &im);
    label_point[l] = point_of(mod, re, im);
  }
  memset(hist, 0, (size_t)order * sizeof(int));
  *tested = 0;
  for (int j = from; j < to; j++) {
    int tx = mcd_gen_label(gen, 0, j + lag);
    if (tx < 0) continue;
    hist[(a->point[j] - label_point[tx] + order) % order]++;
    (*tested)++;
  }
}

static int best_of(const int *hist, int order) {
  int best = 0;
  for (int r = 1; r < order; r++)
    if (hist[r] > hist[best]) best = r;
  return best;
}

/* lag and rotation of the sent labels that the decisions over [from, to) match best */
static int64_t fit_lag(mcd_gen_t *gen, int mod, const acq_t *a, double sps_in, double delay, int from, int to,
                       int *rotation, double *ser) {
  int order = 1 << mcd_bits_per_symbol(mod);
  double u = ((double)a->commit - delay) / sps_in;
  int hist[8], tested, best_hits = -1, best_tested = 1;
  int64_t lag = 0;
  for (int64_t l = (int64_t)floor(u) - SWEEP_LAG_LO; l <= (int64_t)floor(u) + SWEEP_LAG_HI; l++) {
    rotations(gen, mod, a, l, from, to, hist, &tested);
    int r = best_of(hist, order);
    if (tested > 0 && hist[r] > best_hits) {
      best_hits = hist[r];
      best_tested = tested;
      lag = l;
      *rotation = r;
    }
  }
  *ser = 1.0 - (double)best_hits / best_tested;
  return lag;
}

static void judge(mcd_gen_t *gen, const lock_sweep_t *sw, acq_t *a, double sps_in, double delay) {
  int order = 1 << mcd_bits_per_symbol(sw->mod);
  double limit = lock_sweep_ser_limit(sw->mod, sw->esn0);
  a->held = 1;
  if (a->lock_at < 0) return;
  int from = a->lock_at, to = a->lock_at + SWEEP_AFTER < a->n ? a->lock_at + SWEEP_AFTER : a->n;
  for (int j = from; j < to; j++) {
    a->held &= a->lock[j];
    a->slips += a->slip[j];
  }

  int hist[8], tested;
  int64_t lag = fit_lag(gen, sw->mod, a, sps_in, delay, from, to, &a->rotation, &a->ser);

  /* first block with its own rotation, then every block with the window's rotation */
  int first_end = from + SWEEP_BLOCK < to ? from + SWEEP_BLOCK : to;
  rotations(gen, sw->mod, a, lag, from, first_end, hist, &tested);
  a->first_ser = tested ? 1.0 - (double)hist[best_of(hist, order)] / tested : 1.0;
  a->worst_block = 0.0;
  for (int b = from; b < to; b += SWEEP_BLOCK) {
    int end = b + SWEEP_BLOCK < to ? b + SWEEP_BLOCK : to;
    rotations(gen, sw->mod, a, lag, b, end, hist, &tested);
    double s = tested ? 1.0 - (double)hist[a->rotation] / tested : 1.0;
    if (s > a->worst_block) a->worst_block = s;
    a->block[a->blocks++] = s;
  }
  a->false_lock = a->first_ser > limit;
  a->turning = !a->false_lock && (a->slips > 0 || a->ser > limit || a->worst_block > limit);

  /* the word resolves the phase, so the sent points come out unturned */
  a->wrong_rotation = sw->frame && a->rotation != 0;
}

typedef struct {
  mcd_gen_t *gen;
  double sps_in;
  double delay;
  mcd_chain_t *chain[SWEEP_POINTS];
  acq_t acq[SWEEP_POINTS];
} sweep_band_t;

/* one band, one carrier, and a chain started at each commit point, each run to after symbols past LOCK */
static void sweep_band(const lock_sweep_t *sw, uint64_t seed, double sign, int after, sweep_band_t *b) {
  mcd_regs_t regs;
  mcd_regs_reset(&regs);
  regs.freq = (uint32_t)(int64_t)floor(SWEEP_FREQ_HZ / MCD_M_FS * 4294967296.0 + 0.5);
  regs.decim = MCD_DECIM_VAL(sweep_cic_r(sw), 0, MCD_SPS_Q16(sweep_sps(sw)));
  regs.mode = MCD_MODE_VAL_T(sw->mod, sw->rolloff, 0, sw->frame != 0, sw->sync_t, 0);
  mcd_cfg_t cfg;
  mcd_cfg_decode(&regs, &cfg);

  b->gen = mcd_gen_new(MCD_M_FS, 300.0, seed);
  mcd_gen_ch_t ch;
  tuned_carrier(&cfg, &ch);
  ch.sync_en = sw->frame != 0;
  ch.sync = regs.sync;
  ch.frame = sw->frame;
  ch.cfo = sign * sw->offset * ch.symrate;
  ch.power_db = -14.0;
  ch.esn0_db = sw->esn0;
  ch.seed = seed * 1000003u + (sign > 0 ? 29u : 31u);
  mcd_rng_t rng;
  mcd_rng_seed(&rng, ch.seed ^ 0x5357454550ull);
  ch.phase0 = mcd_rng_uniform(&rng) * 2.0 * M_PI;
  ch.delay = 20.0 + mcd_rng_uniform(&rng) * 60.0;
  mcd_gen_add(b->gen, &ch);
  b->sps_in = MCD_M_FS / ch.symrate;
  b->delay = ch.delay;

  /* commit points spread over the symbol period and the timing phases */
  int limit = sw->lock_limit + after;
  for (int p = 0; p < SWEEP_POINTS; p++) {
    acq_t *a = &b->acq[p];
    memset(a, 0, sizeof(*a));
    a->commit = 2000 + 1009 * p + (int64_t)(mcd_rng_uniform(&rng) * 20.0);
    a->lock_at = -1;
    a->carlock_at = -1;
    a->cap = limit;
    a->point = (uint8_t *)malloc((size_t)limit);
    a->lock = (uint8_t *)malloc((size_t)limit);
    a->slip = (uint8_t *)malloc((size_t)limit);
    if (sw->frame) a->period = (int32_t *)malloc((size_t)limit * sizeof(int32_t));
    b->chain[p] = mcd_chain_new(sw->kind);
  }

  int running = SWEEP_POINTS;
  for (int64_t n = 0; running > 0; n++) {
    int16_t si, sq;
    int ovr;
    mcd_gen_next(b->gen, &si, &sq, &ovr);
    for (int p = 0; p < SWEEP_POINTS; p++) {
      acq_t *a = &b->acq[p];
      if (a->done || n < a->commit) continue;
      if (n == a->commit) {
        mcd_chain_token(b->chain[p], 1, 0, 1, &cfg, 1);
        mcd_chain_gate(b->chain[p], 0);
      }
      mcd_sym_t s;
      if (!mcd_chain_sample(b->chain[p], si, sq, &s, 1)) continue;
      a->point[a->n] = (uint8_t)point_of(sw->mod, s.yi, s.yq);
      a->lock[a->n] = (uint8_t)s.lock;
      a->slip[a->n] = (uint8_t)((s.tuser >> 6) & 1);
      if (a->period) a->period[a->n] = b->chain[p]->car.frame ? b->chain[p]->car.period : 0;
      if (s.lock && a->lock_at < 0) a->lock_at = a->n;
      if (s.carlock && a->carlock_at < 0) a->carlock_at = a->n;
      a->n++;
      /* an acquisition without LOCK runs on to the cap, so a late LOCK is still reported */
      int over = a->lock_at >= 0 && a->n >= a->lock_at + after;
      if (over || a->n >= a->cap) {
        a->done = 1;
        running--;
      }
    }
  }
}

static void sweep_band_free(sweep_band_t *b) {
  for (int p = 0; p < SWEEP_POINTS; p++) {
    free(b->acq[p].point);
    free(b->acq[p].lock);
    free(b->acq[p].slip);
    free(b->acq[p].period);
    mcd_chain_free(b->chain[p]);
  }
  mcd_gen_free(b->gen);
}

static void sweep_group(const lock_sweep_t *sw, uint64_t seed, double sign, lock_tally_t *t) {
  sweep_band_t band;
  sweep_band(sw, seed, sign, SWEEP_AFTER, &band);

  for (int p = 0; p < SWEEP_POINTS; p++) {
    acq_t *a = &band.acq[p];
    judge(band.gen, sw, a, band.sps_in, band.delay);
    t->acquisitions++;
    int locked = a->lock_at >= 0 && a->lock_at < sw->lock_limit;
    int carlocked = a->carlock_at >= 0 && a->carlock_at < sw->carlock_limit;
    t->locked += locked;
    t->carlocked += carlocked;
    if (locked && a->lock_at > t->latest) t->latest = a->lock_at;
    if (a->carlock_at > t->latest_carlock) t->latest_carlock = a->carlock_at;
    if (locked && a->carlock_at >= 0 && a->lock_at - a->carlock_at > t->latest_wait)
      t->latest_wait = a->lock_at - a->carlock_at;
    t->false_locks += a->false_lock;
    t->turning += a->turning;
    t->wrong_rotation += a->wrong_rotation;
    t->dropped += locked && !a->held;
    t->slips += a->slips;
    t->late += a->lock_at >= sw->lock_limit;
    int kind = 0;
    while (kind < t->lock_kinds && t->lock_symbol[kind] != a->lock_at) kind++;
    if (kind == t->lock_kinds && kind < LOCK_KINDS) t->lock_symbol[t->lock_kinds++] = a->lock_at;
    if (kind < LOCK_KINDS)
      t->lock_count[kind]++;
    else
      t->lock_other++;

    /* a first estimate near zero was put there by the range clamp, not picked as a candidate */
    mcd_acq_t record;
    mcd_chain_acq(band.chain[p], &record);
    double error = fabs(record.first_freq - sign * sw->offset);
    if (error < 1.0 / 16.0) {
      t->est_right++;
      t->est_error_sq += error * error;
      if (error > t->est_error_max) t->est_error_max = error;
    } else if (fabs(record.first_freq) < 1.0 / 1024.0) {
      t->est_zero++;
    } else {
      t->est_wrong++;
    }
    int ok = locked && carlocked && !a->false_lock && !a->turning && !a->wrong_rotation && a->held;
    t->failed += !ok;
    if (!ok) {
      const char *why = !carlocked         ? (a->carlock_at < 0 ? "no carrier lock" : "carrier lock late")
                        : !locked          ? (a->lock_at < 0 ? "no lock" : "LOCK late")
                        : a->false_lock    ? "false lock"
                        : a->turning       ? "turning"
                        : a->wrong_rotation ? "turned by the word"
                                           : "LOCK dropped";
      printf("seed %llu offset %+.2f%% commit %lld: %s, carrier lock at %d, LOCK at %d, %s, %d slips, rotation %d, "
             "symbol error rate %.4f, by block",
             (unsigned long long)seed, 100.0 * sign * sw->offset, (long long)a->commit, why, a->carlock_at,
             a->lock_at, a->held ? "held" : "dropped", a->slips, a->rotation, a->ser);
      for (int b = 0; b < a->blocks; b++) printf(" %.3f", a->block[b]);
      printf("\n");
    }
  }
  sweep_band_free(&band);
}

static void lock_sweep_run(const lock_sweep_t *sw, uint64_t first_seed, lock_tally_t *t) {
  memset(t, 0, sizeof(*t));
  t->latest = t->latest_carlock = -1;
  for (int k = 0; k < sw->seeds; k++) {
    sweep_group(sw, first_seed + (uint64_t)k, 1.0, t);
    sweep_group(sw, first_seed + (uint64_t)k, -1.0, t);
  }
}

/* the bound of LOCK with the word on is the carrier lock bound plus 19 frames of 256 symbols */
static const lock_sweep_t sweeps[] = {
    {"lock_sweep_qpsk_6db", MCD_M_MOD_QPSK, 6.0, 0.10, 4000, 4000, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 20},
    {"lock_sweep_qpsk_6db_sync", MCD_M_MOD_QPSK, 6.0, 0.10, 4000, 8864, 16, MCD_M_KIND_FIXED, 256, 30, 20},
    {"lock_sweep_bpsk", MCD_M_MOD_BPSK, 1.0, 0.10, 4000, 4000, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 20},
    {"lock_sweep_8psk_12db", MCD_M_MOD_8PSK, 12.0, 0.08, 4700, 4700, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 20},
    {"lock_sweep_qpsk_6db_ro05", MCD_M_MOD_QPSK, 6.0, 0.10, 4000, 4000, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 5},
    {"lock_sweep_8psk_12db_9p5", MCD_M_MOD_8PSK, 12.0, 0.095, 4700, 4700, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 20},
    {"lock_sweep_8psk_12db_10", MCD_M_MOD_8PSK, 12.0, 0.10, 4700, 4700, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 20},
    {"lock_sweep_8psk_12db_9p5_sps2p5", MCD_M_MOD_8PSK, 12.0, 0.095, 4700, 4700, 16, MCD_M_KIND_FIXED, 0,
     MCD_SYNC_T_RESET, 20, 2.5},
    {"lock_sweep_8psk_12db_10_sps2p5", MCD_M_MOD_8PSK, 12.0, 0.10, 4700, 4700, 16, MCD_M_KIND_FIXED, 0,
     MCD_SYNC_T_RESET, 20, 2.5},
    {"lock_sweep_8psk_12db_10_sps2p25", MCD_M_MOD_8PSK, 12.0, 0.10, 4700, 4700, 16, MCD_M_KIND_FIXED, 0,
     MCD_SYNC_T_RESET, 20, 2.25, 5},
    /* the lowest admitted SPS field, because 64/31 itself rounds below it */
    {"lock_sweep_8psk_12db_10_sps2p06", MCD_M_MOD_8PSK, 12.0, 0.10, 4700, 4700, 16, MCD_M_KIND_FIXED, 0,
     MCD_SYNC_T_RESET, 20, 135301.0 / 65536.0, 6},
    {"lock_sweep_8psk_12db_10_sps3", MCD_M_MOD_8PSK, 12.0, 0.10, 4700, 4700, 16, MCD_M_KIND_FIXED, 0,
     MCD_SYNC_T_RESET, 20, 3.0, 5},
    {"lock_sweep_qpsk_6db_sps2p5", MCD_M_MOD_QPSK, 6.0, 0.10, 4000, 4000, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET,
     20, 2.5},
    {"lock_sweep_qpsk_6db_sps2p25", MCD_M_MOD_QPSK, 6.0, 0.10, 4000, 4000, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET,
     20, 2.25, 5},
    {"lock_sweep_sync_8psk_12db_10_sps2p5", MCD_M_MOD_8PSK, 12.0, 0.10, 30000, 30000, 16, MCD_M_KIND_FIXED, 256, 30, 20,
     2.5},
    {"lock_sweep_bpsk_sps2p5", MCD_M_MOD_BPSK, 1.0, 0.10, 4000, 4000, 16, MCD_M_KIND_FIXED, 0, MCD_SYNC_T_RESET, 20,
     2.5},
};

static int lock_sweep_test(const char *name, uint64_t seed, int seeds, double offset) {
  for (size_t k = 0; k < sizeof(sweeps) / sizeof(sweeps[0]); k++) {
    lock_sweep_t sw = sweeps[k];
    if (strcmp(name, sw.name)) continue;
    if (seeds > 0) sw.seeds = seeds;
    if (offset > 0.0) sw.offset = offset / 100.0;
    lock_tally_t t;
    clock_t start = clock();
    lock_sweep_run(&sw, seed, &t);
    double cpu = (double)(clock() - start) / CLOCKS_PER_SEC;
    printf("%s: %d acquisitions at Es/N0 %.1f dB from +%g%% and -%g%% of Rs, seeds %llu to %llu, "
           "%d commit points, roll-off 0.%02d, sync word %s, %g samples per symbol at R %d\n",
           sw.name, t.acquisitions, sw.esn0, 100.0 * sw.offset, 100.0 * sw.offset, (unsigned long long)seed,
           (unsigned long long)(seed + (uint64_t)sw.seeds - 1), SWEEP_POINTS, sw.rolloff, sw.frame ? "on" : "off",
           sweep_sps(&sw), sweep_cic_r(&sw));
    if (sw.frame)
      printf("%s: frame of %d symbols, T = %d, carrier lock by symbol %d %d, latest carrier lock symbol %d, "
             "longest wait for the word %d symbols, turned by the word after LOCK %d\n",
             sw.name, sw.frame, sw.sync_t, sw.carlock_limit, t.carlocked, t.latest_carlock, t.latest_wait,
             t.wrong_rotation);
    printf("%s: locked by symbol %d %d, latest lock symbol %d, false locks %d, turning after lock %d, "
           "LOCK dropped %d, slips %d, symbol error rate limit %.4f, %.1f s of CPU\n",
           sw.name, sw.lock_limit, t.locked, t.latest, t.false_locks, t.turning, t.dropped, t.slips,
           lock_sweep_ser_limit(sw.mod, sw.esn0), cpu);
    printf("%s: first estimate on the carrier's candidate %d, on another candidate %d, returned to zero by the "
           "range %d; LOCK after symbol %d %d, never %d\n",
           sw.name, t.est_right, t.est_wrong, t.est_zero, sw.lock_limit, t.late, t.acquisitions - t.locked - t.late);
    /* ascending, with none (-1) last as an unsigned value */
    for (int k = 1; k < t.lock_kinds; k++) {
      for (int j = k; j > 0 && (unsigned)t.lock_symbol[j] < (unsigned)t.lock_symbol[j - 1]; j--) {
        int symbol = t.lock_symbol[j], count = t.lock_count[j];
        t.lock_symbol[j] = t.lock_symbol[j - 1];
        t.lock_count[j] = t.lock_count[j - 1];
        t.lock_symbol[j - 1] = symbol;
        t.lock_count[j - 1] = count;
      }
    }
    printf("%s: LOCK at symbol (acquisitions)", sw.name);
    for (int k = 0; k < t.lock_kinds; k++) {
      if (t.lock_symbol[k] < 0)
        printf(" none (%d)", t.lock_count[k]);
      else
        printf(" %d (%d)", t.lock_symbol[k], t.lock_count[k]);
    }
    if (t.lock_other) printf(" at other symbols (%d)", t.lock_other);
    printf("\n");
    if (t.est_right)
      printf("%s: error of the first estimates on the carrier's candidate %.3f%% of Rs rms, %.3f%% largest\n",
             sw.name, 100.0 * sqrt(t.est_error_sq / t.est_right), 100.0 * t.est_error_max);
    return t.failed == 0;
  }
  return -1;
}

/* lowest es/n0 at which every acquisition of a short sweep sets and holds LOCK, in 0.5 dB steps down */
static const lock_sweep_t floors[] = {
    {"lock_floor_bpsk", MCD_M_MOD_BPSK, 4.0, 0.10, 16000, 16000, 8, MCD_M_KIND_DOUBLE, 0, MCD_SYNC_T_RESET, 20},
    {"lock_floor_qpsk", MCD_M_MOD_QPSK, 8.0, 0.10, 16000, 16000, 8, MCD_M_KIND_DOUBLE, 0, MCD_SYNC_T_RESET, 20},
    {"lock_floor_8psk", MCD_M_MOD_8PSK, 14.0, 0.08, 16000, 16000, 8, MCD_M_KIND_DOUBLE, 0, MCD_SYNC_T_RESET, 20},
};

static int lock_floor_test(const char *name, uint64_t seed) {
  for (size_t k = 0; k < sizeof(floors) / sizeof(floors[0]); k++) {
    if (strcmp(name, floors[k].name)) continue;
    lock_sweep_t sw = floors[k];
    int target = sw.mod == MCD_M_MOD_8PSK ? 4700 : 4000;
    double lowest = NAN, lowest_on_time = NAN;
    int on_time = 1;
    for (int step = 0; step < 24; step++, sw.esn0 -= 0.5) {
      lock_tally_t t;
      lock_sweep_run(&sw, seed, &t);
      printf("%s: Es/N0 %.1f dB, %d acquisitions, locked %d, latest lock symbol %d, false locks %d, turning %d, "
             "LOCK dropped %d\n",
             name, sw.esn0, t.acquisitions, t.locked, t.latest, t.false_locks, t.turning, t.dropped);
      if (t.failed) break;
      lowest = sw.esn0;
      on_time = on_time && t.latest < target;
      if (on_time) lowest_on_time = sw.esn0;
    }
    if (isnan(lowest) || lowest == sw.esn0) {
      printf("%s: no step above the first failure passed\n", name);
      return 0;
    }
    printf("%s: lowest Es/N0 with LOCK set and held in every acquisition %.1f dB, and with LOCK by symbol %d "
           "%.1f dB (double precision, +%.1f%% and -%.1f%% of Rs, %d acquisitions per step, LOCK within %d symbols "
           "and held for %d after it)\n",
           name, lowest, target, lowest_on_time, 100.0 * sw.offset, 100.0 * sw.offset,
           2 * sw.seeds * SWEEP_POINTS, sw.lock_limit, SWEEP_AFTER);
    return 1;
  }
  return -1;
}

/* double-precision MER of 8PSK at Es/N0 20 dB, roll-off 0.20, at both ends of every anti-alias set of mcd_chflt,
   each with hb = 0 and hb = 1 at the lowest R that admission accepts and with R = 8, hb = 1 */
#define MER_SWEEP_BLOCKS 8
#define MER_SWEEP_BLOCK 1024

static const uint32_t mer_sweep_sps[] = {135301, 160562, 160563, 201850, 201851, 239861, 239862,
                                         271318, 271319, 294256, 294257, 315227, 315228, 327680};

static double mer_sweep_run(int cic_r, int hb, uint32_t sps_q16, uint64_t seed) {
  mcd_regs_t regs;
  mcd_regs_reset(&regs);
  regs.freq = 0x0F000000u;
  regs.decim = MCD_DECIM_VAL(cic_r, hb, sps_q16);
  regs.mode = MCD_MODE_VAL(MCD_MOD_8PSK, 20, 0, 0, 0);
  mcd_cfg_t cfg;
  mcd_cfg_decode(&regs, &cfg);

  mcd_gen_t *gen = mcd_gen_new(MCD_M_FS, 300.0, seed);
  mcd_gen_ch_t ch;
  tuned_carrier(&cfg, &ch);
  ch.power_db = -12.0;
  ch.esn0_db = 20.0;
  ch.delay = 37.3;
  ch.phase0 = 0.7;
  ch.seed = seed * 7919 + 1;
  mcd_gen_add(gen, &ch);

  mcd_chain_t *ideal = mcd_chain_new(MCD_M_KIND_DOUBLE);
  mcd_chain_token(ideal, 1, 0, 1, &cfg, 1);
  mcd_chain_gate(ideal, 0);
  int symbols = 0;
  mcd_ic_t ic = {0, 0, 0x4000, 0};
  mcd_sym_t out;
  while (symbols < MER_SWEEP_BLOCKS * MER_SWEEP_BLOCK + 8) {
    int16_t i, q;
    int ovr;
    int32_t ci, cq;
    mcd_gen_next(gen, &i, &q, &ovr);
    mcd_ic_apply(&ic, i, q, &ci, &cq);
    symbols += mcd_chain_sample(ideal, ci, cq, &out, 1);
  }
  double mer = mcd_chain_mer_db(ideal);
  mcd_chain_free(ideal);
  mcd_gen_free(gen);
  return mer;
}

static int mer_sweep_test(const char *name, uint64_t seed, int seeds) {
  if (strcmp(name, "mer_sps_8psk_20db")) return -1;
  if (seeds <= 0) seeds = 4;
  double lowest = 1e9, lowest_mean = 1e9;
  for (size_t k = 0; k < sizeof(mer_sweep_sps) / sizeof(mer_sweep_sps[0]); k++) {
    double sps = mer_sweep_sps[k] / 65536.0;
    int decim[3][2] = {{(int)ceil(10.0 / sps), 0}, {(int)ceil(5.0 / sps), 1}, {8, 1}};
    if (decim[1][0] < 2) decim[1][0] = 2;
    for (int c = 0; c < 3; c++) {
      double low = 1e9, sum = 0.0;
      for (int n = 0; n < seeds; n++) {
        double mer = mer_sweep_run(decim[c][0], decim[c][1], mer_sweep_sps[k], seed + (uint64_t)n);
        sum += mer;
        if (mer < low) low = mer;
      }
      if (low < lowest) lowest = low;
      if (sum / seeds < lowest_mean) lowest_mean = sum / seeds;
      printf("%s: sps %.5f R %d hb %d, %.2f Msym/s, MER of block %d lowest %.2f dB, mean %.2f dB over %d seeds\n",
             name, sps, decim[c][0], decim[c][1], MCD_M_FS / (decim[c][0] * (1 << decim[c][1]) * sps) / 1e6,
             MER_SWEEP_BLOCKS, low, sum / seeds, seeds);
    }
  }
  /* as in mer_8psk_20db, the algorithm may lose 1 dB of Es/N0 */
  printf("%s: lowest block %.2f dB, lowest mean %.2f dB\n", name, lowest, lowest_mean);
  return lowest_mean >= 19.0;
}

/* lock sweeps with the sync word on, at every T that admission accepts for the reset word */

#define SYNC_BLOCK 32
#define SYNC_WORD_END 31
#define SYNC_TAIL 1e-4
#define SYNC_FRAMES_AFTER 8
#define SYNC_T_MIN 17
#define SYNC_MISSES 4
#define SYNC_DIST_MAX 65535
#define SYNC_CHAIN_WORDS 2000

/* LOCK bound of lock_sweep_qpsk_6db_sync, which the unit specification gives for QPSK at 6 dB, T = 30, L = 256 */
#define SYNC_SPEC_BOUND 8864

typedef struct {
  const char *name;
  int mod;
  double esn0;
  double offset;
  int frame;
  int t_first;
  int t_last;
  int seeds;
} sync_sweep_t;

/* BPSK is split where the mcd_car specification puts its false turns per search below 1e-4. A first T of 0 is
   the lowest that admission accepts for the word */
static const sync_sweep_t sync_sweeps[] = {
    {"lock_sweep_sync_bpsk_256", MCD_M_MOD_BPSK, 1.0, 0.10, 256, 28, 32, 2},
    {"lock_sweep_sync_bpsk_256_low", MCD_M_MOD_BPSK, 1.0, 0.10, 256, 0, 27, 2},
    {"lock_sweep_sync_bpsk_4096", MCD_M_MOD_BPSK, 1.0, 0.10, 4096, 29, 32, 1},
    {"lock_sweep_sync_bpsk_4096_low", MCD_M_MOD_BPSK, 1.0, 0.10, 4096, 0, 28, 1},
    {"lock_sweep_sync_qpsk_256", MCD_M_MOD_QPSK, 6.0, 0.10, 256, 0, 32, 2},
    {"lock_sweep_sync_qpsk_4096", MCD_M_MOD_QPSK, 6.0, 0.10, 4096, 0, 32, 1},
    {"lock_sweep_sync_8psk_256", MCD_M_MOD_8PSK, 12.0, 0.08, 256, 0, 32, 2},
    {"lock_sweep_sync_8psk_4096", MCD_M_MOD_8PSK, 12.0, 0.08, 4096, 0, 32, 1},
};

typedef struct {
  int acquisitions;
  int passed;
  int late;
  int never;
  int latest;
  int longest_wait;
  int turned;
  long turned_symbols;
  int slips;
  int dropped;
  int off_word;
  int wrong_period;
  int false_lock;
  int searches;
  long words;
  long words_found;
  long windows;
  long own_windows;
  long wrong_windows;
  double ser;
} sync_tally_t;

/* expected values of the rates below are worked out here from the binomial law, apart from the model */

static double binomial_tail(int n, double p, int k) {
  double sum = 0.0;
  for (int i = k; i <= n; i++)
    sum += exp(lgamma(n + 1.0) - lgamma(i + 1.0) - lgamma(n - i + 1.0) + i * log(p) + (n - i) * log1p(-p));
  return sum;
}

/* symbol error rate of coherent M-PSK in AWGN, from the integral of Craig's form */
static double psk_ser(int order, double esn0_db) {
  double g = pow(10.0, esn0_db / 10.0), s = sin(M_PI / order), top = M_PI * (order - 1) / order, sum = 0.0;
  int steps = 20000;
  for (int k = 0; k < steps; k++) {
    double v = sin((k + 0.5) * top / steps);
    sum += exp(-g * s * s / (v * v));
  }
  return sum * top / steps / M_PI;
}

static int sync_bit(uint32_t word, int j) { return (int)((word >> j) & 1u); }

/* a_s and n_s of the interface specification, and their largest value over the shifts */
static int word_overlap(uint32_t word, int *agree, int *differ) {
  int most = 0;
  for (int s = 1; s < 32; s++) {
    agree[s] = 0;
    for (int j = 0; j + s < 32; j++) agree[s] += sync_bit(word, j + s) == sync_bit(word, j);
    differ[s] = 32 - s - agree[s];
    if (agree[s] > most) most = agree[s];
    if (differ[s] > most) most = differ[s];
  }
  return most;
}

/* windows ending 1 to 31 symbols before the word end, free of decision errors, summed over the shifts */
static void early_finds(uint32_t word, int order, int t, double *own, double *other) {
  int agree[32], differ[32];
  word_overlap(word, agree, differ);
  *own = *other = 0.0;
  for (int s = 1; s < 32; s++) {
    double p = 1.0 / order;
    *own += binomial_tail(s, p, t - agree[s]);
    *other += binomial_tail(s, p, t - differ[s]);
    if (order > 2) *other += (order - 2) * binomial_tail(s, p, t);
  }
}

/* words after the rising symbol by which LOCK has risen with a probability of at least 1 - SYNC_TAIL, with every
   word found with probability found and no other find. The states are search without a previous find, search
   g words after one (cleared once d passes 65,535) and a tentative frame lock of period p words with m misses
   whose expected word is k words ahead; its first hit sets LOCK. late is the probability of no LOCK by word
   words */
static int lock_words(double found, int frame, int words, double *late) {
  int most = SYNC_DIST_MAX / frame, n, bound = 0;
  size_t side = (size_t)most + 2, size = side * SYNC_MISSES * side;
  double none = 1.0, *prev = calloc(side, sizeof(double)), *next_prev = calloc(side, sizeof(double));
  double *tent = calloc(size, sizeof(double)), *next_tent = calloc(size, sizeof(double));
#define TENT(p, m, k) (((size_t)(p) * SYNC_MISSES + (size_t)(m)) * side + (size_t)(k))
  for (n = 1; n <= SYNC_CHAIN_WORDS; n++) {
    double next_none = none * (1.0 - found), left = 0.0;
    memset(next_prev, 0, side * sizeof(double));
    memset(next_tent, 0, size * sizeof(double));
    next_prev[1] = none * found;
    for (int g = 1; g <= most && g < n; g++) {
      if (g < most) next_prev[g + 1] += prev[g] * (1.0 - found);
      else next_none += prev[g] * (1.0 - found);
      next_tent[TENT(g, 0, g)] += prev[g] * found;
    }
    for (int p = 1; p <= most && p < n; p++)
      for (int m = 0; m < SYNC_MISSES; m++)
        for (int k = 1; k <= p; k++) {
          double mass = tent[TENT(p, m, k)];
          if (k > 1) next_tent[TENT(p, m, k - 1)] += mass;
          else if (m + 1 == SYNC_MISSES) next_none += mass * (1.0 - found);
          else next_tent[TENT(p, m + 1, p)] += mass * (1.0 - found);
        }
#undef TENT
    double *swap = prev;
    prev = next_prev;
    next_prev = swap;
    swap = tent;
    tent = next_tent;
    next_tent = swap;
    none = next_none;
    left = none;
    for (size_t k = 0; k < side; k++) left += prev[k];
    for (size_t k = 0; k < size; k++) left += tent[k];
    if (n == words) *late = left;
    if (!bound && left < SYNC_TAIL) bound = n;
    if (bound && n >= words) break;
  }
  free(prev);
  free(next_prev);
  free(tent);
  free(next_tent);
  return bound ? bound : n;
}

typedef struct {
  double ser;
  double find;
  int frames;
  int bound;
  double window;
  double early_own;
  double early_other;
  double wrong_lock;
  double false_lock;
  double false_turn;
} sync_theory_t;

static void sync_theory(int mod, double esn0, int frame, int t, sync_theory_t *th) {
  int order = 1 << mcd_bits_per_symbol(mod);
  th->ser = psk_ser(order, esn0);
  th->find = 1.0 - binomial_tail(32, th->ser, 33 - t);
  double late;
  th->frames = lock_words(th->find, frame, 0, &late);
  th->bound = (mod == MCD_M_MOD_8PSK ? 4700 : 4000) + th->frames * frame;
  th->window = binomial_tail(32, 1.0 / order, t);
  early_finds(MCD_RST_SYNC, order, t, &th->early_own, &th->early_other);

  /* first-order bounds per search, which say little once the wrong tentative frame locks near 1 */
  double wrong = 2.0 * frame * order * th->window + 2.0 * (th->early_own + th->early_other);
  double hit = (order - 1) * th->window + th->early_other;
  th->wrong_lock = fmin(1.0, wrong);
  th->false_lock = fmin(1.0, 4.0 * wrong * hit);
  th->false_turn = fmin(1.0, (2.0 * frame * (order - 1) * th->window + 2.0 * th->early_other) *
                                     (th->window + th->early_other) + 4.0 * wrong * hit);
}

/* rotation of decision j against the label sent at j + lag, or -1 */
static int sent_rotation(mcd_gen_t *gen, int mod, const acq_t *a, int64_t lag, int j) {
  int order = 1 << mcd_bits_per_symbol(mod);
  int tx = mcd_gen_label(gen, 0, j + lag);
  if (tx < 0) return -1;
  double re, im;
  mcd_label_point(mod, tx, &re, &im);
  return (a->point[j] - point_of(mod, re, im) + order) % order;
}

/* first symbol of a turn by r that shows in the block from j: the split of the block and the one before
   that fits the decisions best */
static int first_turned(mcd_gen_t *gen, int mod, const acq_t *a, int64_t lag, int from, int j, int end, int r) {
  int lo = j - SYNC_BLOCK > from ? j - SYNC_BLOCK : from, best = lo, score = 0;
  for (int k = lo; k < end; k++) score += sent_rotation(gen, mod, a, lag, k) == r;
  int most = score;
  for (int s = lo; s < end; s++) {
    int rot = sent_rotation(gen, mod, a, lag, s);
    score += (rot == 0) - (rot == r);
    if (score > most) {
      most = score;
      best = s + 1;
    }
  }
  return best;
}

/* counts of the window ending at j under every rotation, as the correlator forms them */
static int window_best(const acq_t *a, int order, int j, int *count) {
  int c[8] = {0}, best = 0;
  for (int e = 0; e < 32; e++) c[(a->point[j - e] - sync_bit(MCD_RST_SYNC, e) * order / 2 + order) % order]++;
  for (int r = 1; r < order; r++)
    if (c[r] > c[best]) best = r;
  *count = c[best];
  return best;
}

static void sync_judge(const sync_sweep_t *sw, int t, const sync_theory_t *th, sweep_band_t *b, int p,
                       uint64_t seed, double sign, int after, sync_tally_t *tally) {
  acq_t *a = &b->acq[p];
  int order = 1 << mcd_bits_per_symbol(sw->mod), frame = sw->frame;
  int slips = 0, held = 1, turned = 0, first = -1, first_rot = 0;
  for (int j = 0; j < a->n; j++) slips += a->slip[j];
  tally->acquisitions++;
  tally->slips += slips;
  if (a->lock_at >= 0 && a->lock_at > tally->latest) tally->latest = a->lock_at;

  if (a->lock_at >= 0) {
    int from = a->lock_at, to = a->lock_at + after < a->n ? a->lock_at + after : a->n;
    for (int j = from; j < to; j++) held &= a->lock[j];
    int rotation;
    double ser;
    int64_t lag = fit_lag(b->gen, sw->mod, a, b->sps_in, b->delay, from, to, &rotation, &ser);
    tally->ser += ser;

    /* every block after LOCK on the sent labels */
    for (int j = from; j < to; j += SYNC_BLOCK) {
      int end = j + SYNC_BLOCK < to ? j + SYNC_BLOCK : to, hist[8], tested;
      rotations(b->gen, sw->mod, a, lag, j, end, hist, &tested);
      int r = best_of(hist, order);
      if (!tested || r == 0) continue;
      turned += end - j;
      if (first < 0) {
        first = first_turned(b->gen, sw->mod, a, lag, from, j, end, r);
        first_rot = r;
        tally->false_lock += j == from;
      }
    }

    /* where the frame lock that set LOCK was found, and what the correlator saw after it */
    int wait = a->carlock_at >= 0 ? (a->lock_at - a->carlock_at + frame - 1) / frame : 0;
    if (wait > tally->longest_wait) tally->longest_wait = wait;
    tally->off_word += ((a->lock_at - 1 + lag) % frame + frame) % frame != SYNC_WORD_END;
    tally->wrong_period += a->lock_at < 1 || a->period[a->lock_at - 1] % frame != 0;
    for (int j = from + SYNC_WORD_END; j < to; j++) {
      int pos = (int)(((j + lag) % frame + frame) % frame), count;
      tally->searches += a->period[j - 1] != 0 && a->period[j] == 0;
      if (pos == SYNC_WORD_END) {
        window_best(a, order, j, &count);
        tally->words++;
        tally->words_found += count >= t;
      } else if (pos >= 2 * SYNC_WORD_END + 1) {
        int r = window_best(a, order, j, &count);
        tally->windows++;
        if (count >= t) {
          tally->own_windows += r == 0;
          tally->wrong_windows += r != 0;
        }
      }
    }
  }

  int in_time = a->lock_at >= 0 && a->lock_at < th->bound;
  tally->late += a->lock_at >= th->bound;
  tally->never += a->lock_at < 0;
  tally->turned += turned > 0;
  tally->turned_symbols += turned;
  tally->dropped += a->lock_at >= 0 && !held;
  int ok = in_time && !turned && !slips && held;
  tally->passed += ok;
  if (!ok) {
    printf("%s T %d seed %llu offset %+.1f%% commit %lld:%s%s%s%s carrier lock at %d, LOCK at %d (bound %d), "
           "%d symbols turned after LOCK, the first at %d by %d, %d slips\n",
           sw->name, t, (unsigned long long)seed, 100.0 * sign * sw->offset, (long long)a->commit,
           in_time ? "" : a->lock_at < 0 ? " no LOCK," : " LOCK late,", turned ? " turned," : "",
           slips ? " slip," : "", held ? "" : " LOCK dropped,", a->carlock_at, a->lock_at, th->bound, turned, first,
           first_rot, slips);
  }
}

/* a count against its expected value, with room for the correlation of neighbouring windows */
static int rate_agrees(long seen, double expected) { return fabs(seen - expected) <= 5.0 * sqrt(2.0 * expected) + 3.0; }

static int sync_sweep_test(const char *name, uint64_t seed, int seeds, double offset, int only_t) {
  for (size_t k = 0; k < sizeof(sync_sweeps) / sizeof(sync_sweeps[0]); k++) {
    sync_sweep_t sw = sync_sweeps[k];
    if (strcmp(name, sw.name)) continue;
    if (seeds > 0) sw.seeds = seeds;
    if (offset > 0.0) sw.offset = offset / 100.0;
    int order = 1 << mcd_bits_per_symbol(sw.mod), agree[32], differ[32];
    int overlap = word_overlap(MCD_RST_SYNC, agree, differ), lowest = overlap + 1 > SYNC_T_MIN ? overlap + 1 : SYNC_T_MIN;
    if (sw.t_first) lowest = sw.t_first;
    int after = SWEEP_AFTER > SYNC_FRAMES_AFTER * sw.frame ? SWEEP_AFTER : SYNC_FRAMES_AFTER * sw.frame;
    sync_theory_t spec;
    sync_theory(MCD_M_MOD_QPSK, 6.0, 256, 30, &spec);
    int ok = overlap == mcd_sync_overlap(MCD_RST_SYNC) && spec.bound == SYNC_SPEC_BOUND;
    printf("%s: LOCK bound at QPSK 6 dB, T = 30, frame 256 from the chain %d, in the unit specification %d\n", sw.name,
           spec.bound, SYNC_SPEC_BOUND);
    printf("%s: Es/N0 %.1f dB from +%g%% and -%g%% of Rs, frame of %d symbols, word 0x%08X (overlap %d, the model "
           "gives %d), T from %d to %d, seeds %llu to %llu, %d commit points, judged over %d symbols after LOCK\n",
           sw.name, sw.esn0, 100.0 * sw.offset, 100.0 * sw.offset, sw.frame, MCD_RST_SYNC, overlap,
           mcd_sync_overlap(MCD_RST_SYNC), lowest, sw.t_last, (unsigned long long)seed,
           (unsigned long long)(seed + (uint64_t)sw.seeds - 1), SWEEP_POINTS, after);
    clock_t start = clock();
    for (int t = lowest; t <= sw.t_last; t++) {
      if (only_t && t != only_t) continue;
      sync_theory_t th;
      sync_theory(sw.mod, sw.esn0, sw.frame, t, &th);
      lock_sweep_t run = {sw.name, sw.mod, sw.esn0, sw.offset, 0, th.bound, sw.seeds, MCD_M_KIND_FIXED,
                          sw.frame, t, 20};
      sync_tally_t tally;
      memset(&tally, 0, sizeof(tally));
      tally.latest = -1;
      for (int s = 0; s < sw.seeds; s++) {
        for (int side = 0; side < 2; side++) {
          double sign = side ? -1.0 : 1.0;
          sweep_band_t band;
          sweep_band(&run, seed + (uint64_t)s, sign, after, &band);
          for (int p = 0; p < SWEEP_POINTS; p++)
            sync_judge(&sw, t, &th, &band, p, seed + (uint64_t)s, sign, after, &tally);
          sweep_band_free(&band);
        }
      }
      double frames = (double)tally.windows / (sw.frame - 2 * SYNC_WORD_END - 1);
      double wrong = tally.windows * (order - 1) * th.window, own = tally.windows * th.window;
      int rates = rate_agrees(tally.wrong_windows, wrong) && rate_agrees(tally.own_windows, own);
      ok &= tally.passed == tally.acquisitions && rates;
      printf("%s T %d: %d acquisitions, %d pass; LOCK by symbol %d (%d frames) %d, late %d, never %d, latest %d, "
             "longest wait %d frames; turned after LOCK %d (%ld symbols), slips %d, LOCK dropped %d\n",
             sw.name, t, tally.acquisitions, tally.passed, th.bound, th.frames,
             tally.acquisitions - tally.late - tally.never, tally.late, tally.never, tally.latest, tally.longest_wait,
             tally.turned, tally.turned_symbols, tally.slips, tally.dropped);
      double found = tally.words ? (double)tally.words_found / tally.words : 0.0, late = 0.0;
      int locked = tally.acquisitions - tally.never;
      lock_words(found, sw.frame, th.frames, &late);
      printf("%s T %d: symbol error rate after LOCK %.4f (theory %.4f), word found in %.4f of the frames (%.4f at "
             "the theoretical rate), no LOCK in %d frames with %.2g at that rate; windows of random data at T per "
             "frame %.3g under another rotation (%.3g expected) and %.3g under the word's (%.3g)%s\n",
             sw.name, t, locked ? tally.ser / locked : 0.0, th.ser, found, th.find, th.frames, late,
             frames > 0 ? tally.wrong_windows / frames : 0.0, frames > 0 ? wrong / frames : 0.0,
             frames > 0 ? tally.own_windows / frames : 0.0, frames > 0 ? own / frames : 0.0,
             rates ? "" : ", OFF the binomial law");
      printf("%s T %d: per search at most %.2g wrong tentative frame locks, %.2g false LOCK and %.2g false turns "
             "(early finds %.2g and %.2g per frame); LOCK with a wrong period %d, off the word %d, on turned "
             "decisions %d, turned later %d, searches after LOCK %d\n",
             sw.name, t, th.wrong_lock, th.false_lock, th.false_turn, th.early_own, th.early_other,
             tally.wrong_period, tally.off_word, tally.false_lock, tally.turned - tally.false_lock, tally.searches);
    }
    printf("%s: %.1f s of CPU\n", sw.name, (double)(clock() - start) / CLOCKS_PER_SEC);
    return ok;
  }
  return -1;
}

int main(int argc, char **argv) {
  uint64_t seed = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;
  static const case_t cases[] = {
      {"bringup_8psk_clean", MCD_MOD_8PSK, 8, 1, 4.0, 20, 0x0F000000u, 0.0, 0.0, 300.0, 400000, 25.0, 0},
      {"qpsk_40m_r2_hb1", MCD_MOD_QPSK, 2, 1, 2.5, 20, 0xF0000000u, 0.0, 0.0, 300.0, 200000, 25.0, 0},
      {"bpsk_40m_r4", MCD_MOD_BPSK, 4, 0, 2.5, 35, 0x10000000u, 0.0, 0.0, 300.0, 200000, 25.0, 0},
      {"8psk_40m_r2_sps5", MCD_MOD_8PSK, 2, 0, 5.0, 20, 0x20000000u, 0.0, 0.0, 300.0, 200000, 25.0, 0},
      {"8psk_6m25_20db", MCD_MOD_8PSK, 8, 1, 4.0, 20, 0x0F000000u, 0.0, 0.0, 20.0, 1200000, 19.0, 0},
      {"8psk_6m25_20db_cfo", MCD_MOD_8PSK, 8, 1, 4.0, 20, 0x0F000000u, 5000.0, 0.0, 20.0, 1200000, 19.0, 0},
      {"8psk_6m25_20db_offsets", MCD_MOD_8PSK, 8, 1, 4.0, 20, 0x0F000000u, -5187.4, 40.9, 20.0, 8 * 1024 * 64 + 4000, 19.0, 0},
      {"8psk_6m25_20db_ppm", MCD_MOD_8PSK, 8, 1, 4.0, 20, 0x0F000000u, 0.0, 40.0, 20.0, 1200000, 19.0, 0},
      {"8psk_6m25_20db_frozen", MCD_MOD_8PSK, 8, 1, 4.0, 20, 0x0F000000u, 0.0, 0.0, 20.0, 1200000, 19.0, 1},
      {"qpsk_40m_r2_frozen", MCD_MOD_QPSK, 2, 1, 2.5, 20, 0xF0000000u, 0.0, 0.0, 300.0, 200000, 25.0, 1},
      {"qpsk_6m25_offsets_frozen", MCD_MOD_QPSK, 8, 1, 4.0, 35, 0x9F000000u, 3000.0, 80.0, 300.0, 800000, 25.0, 1},
      {"bpsk_0m1_frozen", MCD_MOD_BPSK, 64, 4, 3.90625, 20, 0x10000000u, 0.0, 0.0, 300.0, 1600000, 25.0, 1},
  };
  static const char *const plans[] = {"lock_qpsk_6db", "ber_8psk", "lock_bpsk", "lock_8psk", "no_false_lock_8psk",
                                      "commit_while_acquiring", "hitless_steps", "slips", "slip_detect",
                                      "carrier_off", "phase_noise_8psk", "hitless_during_estimate",
                                      "band_edge_offset", "band_edge_sps4", "mer_8psk_20db",
                                      "band_edge_neighbour"};
  int fails = 0;
  const char *only = argc > 2 ? argv[2] : NULL;
  /* a sweep takes its seed count and its offset in percent of Rs as optional arguments, a sync sweep also one T */
  int sweep = only ? lock_sweep_test(only, seed, argc > 3 ? atoi(argv[3]) : 0, argc > 4 ? atof(argv[4]) : 0.0) : -1;
  if (sweep < 0 && only)
    sweep = sync_sweep_test(only, seed, argc > 3 ? atoi(argv[3]) : 0, argc > 4 ? atof(argv[4]) : 0.0,
                            argc > 5 ? atoi(argv[5]) : 0);
  if (sweep < 0 && only) sweep = lock_floor_test(only, seed);
  if (sweep < 0 && only) sweep = mer_sweep_test(only, seed, argc > 3 ? atoi(argv[3]) : 0);
  if (sweep >= 0) {
    printf(sweep ? "MODEL TEST PASSED\n" : "MODEL TEST FAILED\n");
    return sweep ? 0 : 1;
  }
  int ran = 0;
  for (size_t k = 0; k < sizeof(cases) / sizeof(cases[0]); k++) {
    if (only && strcmp(only, cases[k].name)) continue;
    fails += !run_case(&cases[k], seed);
    ran++;
  }
  for (size_t k = 0; k < sizeof(plans) / sizeof(plans[0]); k++) {
    if (only && strcmp(only, plans[k])) continue;
    fails += !run_plan(plans[k], seed);
    ran++;
  }

  /* any other top-level plan runs when named, such as pullin_8psk_9p5 */
  if (!ran) fails += !run_plan(only, seed);
  printf(fails ? "MODEL TEST FAILED: %d case(s)\n" : "MODEL TEST PASSED\n", fails);
  return fails ? 1 : 0;
}
