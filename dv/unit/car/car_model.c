#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CAR_MAX_CH 32
#define HDR_TOK 0x1
#define HDR_FLUSH 0x2
#define HDR_RESTART 0x4
#define HDR_ONTIME 0x8
#define FRAME_MISSES 4
#define OWED_WINDOWS 31
#define FRAME_MAX 65535

typedef struct {
  /* active set */
  int mod;
  uint32_t loop;
  uint32_t sync;
  int sync_en;
  int sync_t;
  uint32_t fstep;
  int gain, term;
  int pend;
  int rcnt;
  /* loop */
  uint32_t phase;
  int64_t freq;
  /* status */
  int track, sym, count, run, carlock, agree, miss, trusted, fill, seen, aged, prev, prev_rot;
  int frame, period, dist, misses;
  uint32_t copy;
  int32_t fine;
  int reject, incoh;
  int code, valid, lc, ls, coh, low;
  int32_t fref;
  /* sync and slip detector */
  int hist[32];
  int sc, ss, oct, ovalid, turnpos, runc, rsign, since;
  int owed, owed_up, owed_down;
  /* estimator */
  int h, g[16];
  int64_t sum[12];
  int angle[6];
} car_ctx_t;

static car_ctx_t car_ctx[CAR_MAX_CH];
static int16_t car_tab[256];
static int est_tab[64];
static const int cordic_step[10] = {512, 302, 160, 81, 41, 20, 10, 5, 3, 1};

static int64_t wrapn(int64_t v, int bits) {
  uint64_t m = ((uint64_t)1 << bits) - 1;
  uint64_t u = (uint64_t)v & m;
  if (u >> (bits - 1)) return (int64_t)(u | ~m);
  return (int64_t)u;
}

static int sat18(int64_t v) {
  if (v > 131071) return 131071;
  if (v < -131072) return -131072;
  return (int)v;
}

static int sext(int v, int bits) { return (int)wrapn(v, bits); }

/* angle of (x, y) in 2^-12 cycles after scaling to 12 bits */
static int car_angle(int64_t x, int64_t y, int w) {
  int s = 0;
  while (s < w - 12 && !((x >> s) >= -2048 && (x >> s) <= 2047 && (y >> s) >= -2048 &&
                         (y >> s) <= 2047))
    s++;
  int64_t u = x >> s, v = y >> s, xx, yy, z;
  if (u < 0) {
    xx = -u;
    yy = -v;
    z = 2048;
  } else {
    xx = u;
    yy = v;
    z = 0;
  }
  for (int i = 0; i < 10; i++) {
    int64_t nx, ny;
    if (yy >= 0) {
      nx = xx + (yy >> i);
      ny = yy - (xx >> i);
      z += cordic_step[i];
    } else {
      nx = xx - (yy >> i);
      ny = yy + (xx >> i);
      z -= cordic_step[i];
    }
    xx = wrapn(nx, 14);
    yy = wrapn(ny, 14);
  }
  return (int)wrapn(z, 12);
}

static void car_phasor(int t, int *c, int *s) {
  t &= 4095;
  int q = t >> 10, i = (t >> 4) & 63;
  int a = est_tab[i], b = est_tab[63 - i];
  switch (q) {
    case 0: *s = a; *c = b; break;
    case 1: *s = b; *c = -a; break;
    case 2: *s = -a; *c = -b; break;
    default: *s = -b; *c = a; break;
  }
}

static int car_m(int mod) { return mod == 0 ? 1 : mod == 1 ? 2 : 3; }
static int car_close(int mod) { return (mod == 0 || mod == 1) ? 1536 : 2048; }
static int car_block_mask(int mod) { return (mod == 0 || mod == 1) ? 1023 : 2047; }

/* droop gain and term of the committed DECIM, from the table of the specification */
static void car_droop(int mod, int hb, int sps, int *gain, int *term) {
  static const double kappa[3] = {5.8, 4.3, 3.8};
  *gain = 64;
  *term = 0;
  if (hb != 0 || (sps >> 17) != 1) return;
  int bin = (sps >> 13) & 15, m = car_m(mod);
  double q = 2.0 + (2.0 * bin + 1.0) / 16.0;
  double pull = m == 3 ? 2.3 / (q * q) - 0.104 : 0.0;
  *gain = (int)floor(64.0 / (1.0 - pull) + 0.5);
  *term = (int)floor(2.0 * *gain * kappa[m - 1] / (q * q) + 0.5);
}

static uint32_t coarse_word(int32_t fine, int m) {
  return (uint32_t)(-(int64_t)((uint64_t)(int64_t)fine << (15 - m)));
}

void car_model_reset(void) {
  memset(car_ctx, 0, sizeof(car_ctx));
  for (int i = 0; i < 256; i++)
    car_tab[i] = (int16_t)floor(2047.0 * sin(M_PI * (2 * i + 1) / 1024.0) + 0.5);
  for (int i = 0; i < 64; i++) est_tab[i] = (int)floor(511.0 * sin(M_PI * (2 * i + 1) / 256.0) + 0.5);
}

/* per-item part of the estimator; count and run are those of the on-time item */
static void car_estimate(car_ctx_t *c, int hdr, int mfi, int mfq, int count, int run, int track) {
  int ontime = (hdr & HDR_ONTIME) != 0;
  if (hdr & HDR_FLUSH) {
    c->h = 0;
    memset(c->g, 0, sizeof(c->g));
    memset(c->sum, 0, sizeof(c->sum));
  }
  int phi = car_angle(sext(mfi, 18), sext(mfq, 18), 18);
  int m = car_m(c->mod), e = car_close(c->mod);
  int64_t next[12], term[12];
  int tc, ts;
  car_phasor(phi - c->h, &tc, &ts);
  term[0] = tc;
  term[1] = ts;
  for (int d = 0; d < 5; d++) {
    car_phasor((phi - c->g[(1 << d) - 1]) << m, &tc, &ts);
    term[2 + 2 * d] = tc;
    term[3 + 2 * d] = ts;
  }

  /* lag 1 closes at E - 1, lags 2 to 16 at E + 1 to E + 4, and on the centred stream all of them at
     E + 551 to E + 555 */
  int rel = (count - e) & 4095;
  int acq = ontime && !run;
  int recheck = ontime && run && !track && m == 2;
  int clear_l = acq && count == 0;
  int block_zero = (count & car_block_mask(c->mod)) == 0;
  int close_l = ontime && !clear_l && (run ? block_zero : rel == 0);
  int add_q = (acq && rel >= 3072) || (recheck && rel >= 39 && rel <= 550);
  int clear_q = acq && rel == 3071;
  int close_p[5];
  for (int d = 0; d < 5; d++) close_p[d] = (acq && rel == (d == 0 ? 4095 : d)) || (recheck && rel == 551 + d);
  for (int p = 0; p < 12; p++) {
    next[p] = c->sum[p];
    if (p < 2 || add_q) next[p] = wrapn(c->sum[p] + term[p], 22);
  }
  if (close_l) {
    int scaled = ((run ? c->gain : 64) * car_angle(next[0], next[1], 22) + 32) >> 6;
    c->angle[0] = scaled > 2047 ? 2047 : scaled < -2048 ? -2048 : scaled;
  }
  for (int d = 0; d < 5; d++)
    if (close_p[d]) c->angle[1 + d] = car_angle(next[2 + 2 * d], next[3 + 2 * d], 22);
  for (int p = 0; p < 12; p++) c->sum[p] = next[p];
  if (clear_l || close_l) c->sum[0] = c->sum[1] = 0;
  for (int d = 0; d < 5; d++)
    if (clear_q || close_p[d]) c->sum[2 + 2 * d] = c->sum[3 + 2 * d] = 0;
  c->h = phi & 4095;
  if (ontime) {
    for (int i = 15; i > 0; i--) c->g[i] = c->g[i - 1];
    c->g[0] = phi & 4095;
  }
}

/* one lane item; returns 1 when an output symbol is produced */
int car_model_item(int hdr, int xi_in, int xq_in, int mfi, int mfq, int ctl_mod, int ctl_loop,
                   int ctl_sync, int ctl_sync_en, int ctl_sync_t, int ctl_fstep, int ctl_hb,
                   int ctl_sps, int *out_hdr,
                   int *out_i, int *out_q, int *out_lock, int *out_carlock, int *out_track,
                   int *out_slip, int *fb_sym,
                   int *fb_err_i, int *fb_err_q, int *fb_track, int *fb_rcnt,
                   int *est_vld, int *est_freq, int *est_acq) {
  int ch = (hdr >> 8) & 31;
  car_ctx_t *c = &car_ctx[ch];
  *est_vld = 0;
  *est_acq = 0;
  if (hdr & HDR_TOK) {
    c->mod = ctl_mod & 3;
    c->loop = (uint32_t)ctl_loop;
    c->sync = (uint32_t)ctl_sync;
    c->sync_en = ctl_sync_en & 1;
    c->sync_t = ctl_sync_t & 63;
    c->fstep = (uint32_t)ctl_fstep;
    car_droop(c->mod, ctl_hb & 7, ctl_sps & 0xFFFFF, &c->gain, &c->term);
  }
  if (hdr & HDR_FLUSH) c->rcnt = (c->rcnt + 1) & 3;
  if (!(hdr & HDR_ONTIME)) {
    c->pend |= hdr & (HDR_TOK | HDR_FLUSH | HDR_RESTART);
    car_estimate(c, hdr, mfi, mfq, 0, 0, 0);
    return 0;
  }
  int eff = hdr | c->pend;
  c->pend = 0;
  int flush = (eff & HDR_FLUSH) != 0;
  int tok = (eff & HDR_TOK) != 0;
  if (flush) {
    c->phase = 0;
    c->freq = 0;
    c->track = c->sym = c->count = c->run = 0;
    c->carlock = c->agree = c->miss = c->trusted = c->fill = c->seen = c->aged = 0;
    c->prev = c->prev_rot = 0;
    c->frame = c->period = c->dist = c->misses = 0;
    c->copy = 0;
    c->fine = 0;
    c->reject = c->incoh = 0;
    c->code = c->valid = c->lc = c->ls = c->coh = c->low = 0;
    c->fref = 0;
    memset(c->hist, 0, sizeof(c->hist));
    c->sc = c->ss = c->oct = c->ovalid = c->turnpos = c->runc = c->rsign = c->since = 0;
    c->owed = c->owed_up = c->owed_down = 0;
  }
  int mod = c->mod, m = car_m(mod), big = mod >= 2;
  int e_close = car_close(mod);

  /* acquisition count */
  int count = c->count;
  int rel = (count - e_close) & 4095;
  int run = c->run;
  int step = !run && rel >= 4 && rel <= 9;
  int check = run && (count & car_block_mask(mod)) == 4;
  int track_before = c->track;
  int recheck = run && !c->track && m == 2;
  int recheck_step = recheck && rel >= 553 && rel <= 557;
  int angle = 0;
  if (step || check || recheck_step) angle = sext(c->angle[check ? 0 : step ? rel - 4 : rel - 552], 12);

  int64_t a = sext(xi_in, 18), b = sext(xq_in, 18);

  /* sine and cosine */
  int q = c->phase >> 30, i = (c->phase >> 22) & 255;
  int64_t ts = car_tab[i], tc = car_tab[255 - i], s, co;
  switch (q) {
    case 0: s = ts; co = tc; break;
    case 1: s = tc; co = -ts; break;
    case 2: s = -ts; co = -tc; break;
    default: s = -tc; co = ts; break;
  }
  int64_t smc = s - co, cps = co + s;

  /* derotator */
  int64_t k1 = co * (a + b), k2 = a * smc, k3 = b * cps;
  int64_t yi = sat18((k1 - k3) >> 11), yq = sat18((k1 + k2) >> 11);

  /* decision and phase error */
  int pi = yi >= 0, pq = yq >= 0;
  int64_t ai = pi ? yi : -yi, aq = pq ? yq : -yq;
  int64_t e_axis_i = pi ? yq : -yq, e_axis_q = pq ? -yi : yi;
  int64_t v = e_axis_i + e_axis_q;
  int64_t e_diag = (45 * v) >> 6;
  int dec; /* 0 axis i, 1 axis q, 2 diagonal */
  if (mod == 0) dec = 0;
  else if (mod == 1) dec = 2;
  else if ((aq << 7) <= 53 * ai) dec = 0;
  else if ((ai << 7) <= 53 * aq) dec = 1;
  else dec = 2;
  int64_t e = dec == 0 ? e_axis_i : dec == 1 ? e_axis_q : e_diag;

  /* decision index */
  int index;
  if (mod == 0) index = pi ? 0 : 1;
  else if (mod == 1) index = pi && pq ? 0 : !pi && pq ? 1 : !pi && !pq ? 2 : 3;
  else if (dec == 0) index = pi ? 0 : 4;
  else if (dec == 1) index = pq ? 2 : 6;
  else index = pi && pq ? 1 : !pi && pq ? 3 : !pi && !pq ? 5 : 7;

  /* sync-word correlator, counts of a full window */
  int sync_on = run && c->sync_en;
  int full = sync_on && c->fill == 31, rot = 0, best = -1;
  if (full) {
    int mm = 1 << m, half = mm / 2;
    for (int r = 0; r < mm; r++) {
      int hits = index == ((r + ((c->sync & 1) ? half : 0)) & (mm - 1));
      for (int j = 1; j < 32; j++)
        hits += c->hist[j - 1] == ((r + (((c->sync >> j) & 1) ? half : 0)) & (mm - 1));
      if (hits > best) {
        best = hits;
        rot = r;
      }
    }
  }

  /* loop filter */
  int acq = c->loop & 15, trk = (c->loop >> 4) & 15, gear = (c->loop >> 16) & 255;
  int n = run ? c->code : acq;
  int64_t freq_hi = wrapn(c->freq, 48) >> 16;
  int64_t freq_w = run ? wrapn(c->freq - (int64_t)((uint64_t)e << (30 - 2 * n)), 48) : 0;

  /* an incoherent loop far from the second estimate takes it as its integrator */
  int64_t resid = (int64_t)c->fine * ((int64_t)1 << (16 - m));
  int64_t dev = freq_hi + resid;
  int preload = recheck && c->incoh && rel == 560 && (dev > (3 << 22) || dev < -(3 << 22));
  if (preload) freq_w = wrapn(-resid * 65536, 48);

  /* decided point turned back into the equalizer frame */
  int64_t t_c = co * 4, t_s = s * 4;
  int64_t t_cps = (cps * 5793) >> 11, t_smc = (smc * 5793) >> 11;
  int64_t p_i, p_q;
  if (dec == 0) {
    p_i = pi ? t_c : -t_c;
    p_q = pi ? -t_s : t_s;
  } else if (dec == 1) {
    p_i = pq ? t_s : -t_s;
    p_q = pq ? t_c : -t_c;
  } else if (pi && pq) {
    p_i = t_cps;
    p_q = -t_smc;
  } else if (pi) {
    p_i = -t_smc;
    p_q = -t_cps;
  } else if (pq) {
    p_i = t_smc;
    p_q = t_cps;
  } else {
    p_i = -t_cps;
    p_q = t_smc;
  }

  /* hard-limited M-th power and the window sums */
  int64_t ae = e < 0 ? -e : e;
  int64_t rad = dec == 0 ? ai : dec == 1 ? aq : (45 * (ai + aq)) >> 6;
  int64_t kk = mod == 0 ? 256 : mod == 1 ? 106 : 51;
  int cq = (ae << 8) < kk * rad ? 1 : -1, sq = e >= 0 ? 1 : -1;
  int lclose = run && (count & 255) == 255, sclose = run && (count & 63) == 63;
  int lc = c->lc + cq, ls = c->ls + sq, sc = c->sc + cq, ss = c->ss + sq;

  /* gear shift */
  int code = n;
  int nn = code < trk ? code + 1 : code > trk ? code - 1 : code;
  int64_t fnew = wrapn(freq_w, 48) >> 16;
  int64_t drift = fnew - c->fref;
  if (drift < 0) drift = -drift;
  int settle = lclose && !c->track && c->valid && drift < ((int64_t)gear << (23 - m - nn)) && lc >= 64;
  int code_run = settle ? nn : code;
  int track_run = c->track || (settle && nn == trk);
  int alc = lc < 0 ? -lc : lc, als = ls < 0 ? -ls : ls;
  int phasor = alc > als ? alc + (als >> 1) : als + (alc >> 1);
  int coh_run = lclose ? (c->track && (lc >= 80 || (lc >= 48 && phasor >= 96))) : c->coh;
  int mag = alc + als;
  int low_run = !lclose ? c->low : (c->valid && mag < 64) ? c->low + 1 : 0;
  int low_drop = run && low_run == 2;

  /* slip detector */
  int oct = c->oct, ovalid = c->ovalid, tp = c->turnpos, runc = c->runc, rsign = c->rsign, since = c->since;
  int turn_slip = 0, turn_drop = 0;
  if (!c->carlock) {
    oct = ovalid = tp = runc = rsign = 0;
    since = 31;
  } else if (sclose) {
    int ax = sc < 0 ? -sc : sc, ay = ss < 0 ? -ss : ss, o;
    if (128 * ay <= 53 * ax) o = sc < 0 ? 4 : 0;
    else if (128 * ax <= 53 * ay) o = ss < 0 ? 6 : 2;
    else o = sc >= 0 ? (ss >= 0 ? 1 : 7) : (ss >= 0 ? 3 : 5);
    if (ax + ay >= 24 && c->low == 0) {
      if (!ovalid) {
        oct = o;
        ovalid = 1;
        tp = o >= 4 ? o - 8 : o;
      } else {
        int d = (o - oct) & 7;
        if (d != 4) {
          tp += d >= 4 ? d - 8 : d;
          oct = o;
        }
      }
    }
    int up = tp >= 6, down = tp <= -6;
    if (up || down) {
      turn_slip = 1;
      tp += up ? -8 : 8;
      runc = (runc && rsign == down && since != 31) ? runc + 1 : 1;
      rsign = down;
      since = 0;
      turn_drop = runc == 4;
    } else if (since != 31) {
      since++;
    }
  }

  /* estimate refinement and coarse copy */
  int32_t fine = c->fine;
  int64_t droop = ((int64_t)(int32_t)c->copy * c->term) >> 6;
  if (recheck_step) {
    int sh = 557 - rel;
    int64_t from = rel == 553 ? 0 : fine;
    int64_t k = ((from >> sh) - angle + 2048) >> 12;
    fine = (int32_t)wrapn((int64_t)((uint64_t)(angle + (k << 12)) << sh), 22);
  }
  if (step) {
    if (rel == 4) {
      fine = (int32_t)wrapn((m == 1 ? 0 : (int64_t)angle << (m + 6)) - (droop >> (16 - m)), 22);
    } else {
      int sh = 9 - rel;
      int64_t k = (((int64_t)fine >> sh) - angle + 2048) >> 12;
      fine = (int32_t)wrapn((int64_t)((uint64_t)(angle + (k << 12)) << sh), 22);
    }
  }
  uint32_t copy = c->copy;
  if (tok && !flush) copy += c->fstep;
  if (!run && rel == 17) copy += coarse_word(c->fine, m);
  int64_t range = (int64_t)15 << 25;
  int reject = c->reject;
  if (!run && rel == 9) {
    int64_t st = 2 * ((int64_t)(int32_t)copy + (int64_t)(int32_t)coarse_word(fine, m));
    if (st < 0) st = -st;
    if (st > range) {
      fine = (int32_t)wrapn((int64_t)(int32_t)copy >> (15 - m), 22);
      reject = 1;
    }
    *est_vld = 1;
    *est_freq = (int)coarse_word(fine, m);
    *est_acq = reject;
  }

  /* lock detector */
  int agree = c->agree, hold = 1;
  if (check) {
    int64_t sa = wrapn(freq_hi + ((int64_t)angle << 22) - droop, 34);
    int64_t bound = big ? ((int64_t)1 << 28) : ((int64_t)1 << 29);
    if (sa < 0) sa = -sa;
    agree = sa < bound;
    hold = sa < bound + (bound >> 2);
  }
  int64_t total = 2 * (int64_t)(int32_t)copy + freq_hi;
  if (total < 0) total = -total;
  int in_range = total <= range;
  int carlock_set = run && track_run && coh_run && agree && in_range;
  int hold_drop = check && !hold && c->miss == 3;
  int check_pass = c->carlock ? hold : carlock_set;
  int drop = low_drop || (c->carlock && (turn_drop || hold_drop));
  int carlock_new = c->carlock ? !drop : carlock_set;
  int reject_drop = !run && rel == 17 && c->reject;
  int restart = drop || reject_drop || (check && !carlock_new && c->miss == 2);
  int keep = run && !restart;
  int track_new = keep && track_run;
  int loop_slip = run && turn_slip;

  /* frame flywheel; the rising symbol of the carrier lock reads it clear */
  int rise = !c->carlock && carlock_new;
  int frame = c->frame && !rise, prev = c->prev && !rise, trusted = c->trusted && !rise;
  int expected = frame && c->dist == c->period;
  int find = full && best >= c->sync_t && (!frame || expected);
  int hit = find && expected;
  int establish = find && !frame && prev && c->prev_rot == rot;
  int sync_turn = find && rot != 0 && (frame || (establish && trusted && c->dist == c->period));
  uint32_t turn = sync_turn ? (uint32_t)(-(int64_t)((uint64_t)rot << (32 - m))) : 0;
  int sync_slip = sync_turn && !c->seen && c->carlock && trusted;
  int lose = expected && !find && c->misses == FRAME_MISSES - 1;

  /* one slip per carrier jump, whichever of the detector and the word sees it first */
  int owned = loop_slip && c->owed && (rsign ? c->owed_down : c->owed_up);
  int counted = loop_slip && !owned;
  int fill = (!sync_on || find) ? 0 : (c->fill == 31 ? 31 : c->fill + 1);
  int frame_new = establish || (frame && !lose);
  int prev_new = !frame && !establish && (find || (prev && c->dist != FRAME_MAX));
  int dist_new = (establish || expected || (find && !frame)) ? 1 : (c->dist + 1) & FRAME_MAX;
  int misses_new = establish ? 0 : !expected ? c->misses : find ? 0 : c->misses + 1;
  uint32_t phase_w = run ? c->phase + (uint32_t)freq_hi - (uint32_t)((uint64_t)e << (16 - n)) + turn : 0;

  /* outputs */
  *fb_err_i = sat18(p_i - a);
  *fb_err_q = sat18(p_q - b);
  *fb_sym = c->sym & 255;
  *fb_track = track_new;
  *fb_rcnt = c->rcnt;
  *out_hdr = (hdr & ~7) | (eff & 7);
  *out_i = (int)yi;
  *out_q = (int)yq;
  *out_lock = carlock_new && (!c->sync_en || trusted);
  *out_carlock = carlock_new;
  *out_track = track_new;
  *out_slip = counted || sync_slip;

  /* state update */
  c->phase = phase_w;
  c->freq = freq_w;
  c->track = track_new;
  c->sym = (c->sym + 1) & 255;
  c->count = restart ? 0 : (count + 1) & 4095;
  c->run = !restart && (run || (!run && rel == 38));
  c->carlock = carlock_new;
  c->agree = !restart && agree;
  c->miss = (restart || rise || (check && check_pass)) ? 0 : check ? c->miss + 1 : c->miss;
  c->trusted = !restart && (trusted || hit);
  int zero_hit = hit && rot == 0;
  int seen = (counted && !sync_slip) || (!sync_turn && c->seen && !(zero_hit && c->aged));
  int aged = !(counted && !sync_slip) && !sync_turn && (zero_hit && c->seen ? !c->aged : c->aged);
  c->seen = !restart && seen;
  c->aged = !restart && aged;
  if (restart || (sync_slip && counted) || (!sync_slip && owned)) {
    c->owed = 0;
  } else if (sync_slip) {
    c->owed = OWED_WINDOWS;
    c->owed_up = rot <= (1 << m) / 2;
    c->owed_down = rot >= (1 << m) / 2;
  } else if (sclose && c->owed) {
    c->owed--;
  }
  if (!c->owed) c->owed_up = c->owed_down = 0;
  c->prev = keep && prev_new;
  if (find) c->prev_rot = rot;
  c->frame = keep && frame_new;
  if (establish) c->period = c->dist;
  c->dist = dist_new;
  c->misses = misses_new;
  c->fill = restart ? 0 : fill;
  c->copy = copy;
  c->fine = fine;
  c->reject = !restart && reject;
  c->code = keep ? code_run : acq;
  c->fref = keep ? (int32_t)(lclose || preload ? fnew : c->fref) : 0;
  c->valid = keep && (c->valid || lclose);
  c->lc = keep && !lclose ? lc : 0;
  c->ls = keep && !lclose ? ls : 0;
  c->coh = keep && coh_run;
  c->low = keep && !preload ? low_run : 0;
  c->incoh = keep && (lclose ? lc < 48 : c->incoh);
  c->sc = run && !sclose ? sc : 0;
  c->ss = run && !sclose ? ss : 0;
  c->oct = oct;
  c->ovalid = ovalid;
  c->turnpos = tp;
  c->runc = runc;
  c->rsign = rsign;
  c->since = since;
  for (int j = 31; j > 0; j--) c->hist[j] = c->hist[j - 1];
  c->hist[0] = index;

  car_estimate(c, hdr, mfi, mfq, count, run, track_before);
  return 1;
}


#ifdef __cplusplus
}
#endif
