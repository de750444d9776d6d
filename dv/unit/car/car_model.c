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

typedef struct {
  int mod;
  uint32_t loop;
  int32_t fstep;
  int gdelay;
  int epoch;
  int pend;
  uint32_t phase;
  int64_t freq;
  int metric;
  int track;
  int sym;
  int armed;
  int count;
} car_ctx_t;

static car_ctx_t car_ctx[CAR_MAX_CH];
static int16_t car_tab[256];

static int64_t wrap48(int64_t v) {
  v &= ((int64_t)1 << 48) - 1;
  if (v & ((int64_t)1 << 47)) v -= (int64_t)1 << 48;
  return v;
}

static int sat18(int64_t v) {
  if (v > 131071) return 131071;
  if (v < -131072) return -131072;
  return (int)v;
}

static int64_t asr(int64_t v, int s) { return v >> s; }

static int sext(int v, int bits) {
  int m = 1 << (bits - 1);
  v &= (1 << bits) - 1;
  return (v ^ m) - m;
}

void car_model_reset(void) {
  memset(car_ctx, 0, sizeof(car_ctx));
  for (int i = 0; i < 256; i++) {
    car_tab[i] = (int16_t)floor(32767.0 * sin(M_PI * (2 * i + 1) / 1024.0) + 0.5);
  }
}

/* one lane item; returns 1 when an output symbol is produced */
int car_model_item(int hdr, int xi_in, int xq_in, int ctl_mod, int ctl_loop, int ctl_fstep,
                   int ctl_gdelay, int *out_hdr, int *out_i, int *out_q, int *out_lock,
                   int *out_track, int *out_slip, int *fb_sym, int *fb_err_i, int *fb_err_q,
                   int *fb_track) {
  int ch = (hdr >> 8) & 31;
  car_ctx_t *c = &car_ctx[ch];
  if (hdr & HDR_TOK) {
    c->mod = ctl_mod & 3;
    c->loop = (uint32_t)ctl_loop;
    c->fstep = ctl_fstep;
    c->gdelay = ctl_gdelay & 255;
    c->epoch = (hdr >> 4) & 15;
  }
  if (!(hdr & HDR_ONTIME)) {
    c->pend |= hdr & (HDR_TOK | HDR_FLUSH | HDR_RESTART);
    return 0;
  }
  int eff = hdr | c->pend;
  c->pend = 0;
  int flush = (eff & HDR_FLUSH) != 0;
  int tok = (eff & HDR_TOK) != 0;
  if (flush) {
    c->phase = 0;
    c->freq = 0;
    c->metric = 0;
    c->track = 0;
    c->sym = 0;
    c->armed = 0;
    c->count = 0;
  }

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
  int64_t yi = sat18(asr(k1 - k3, 15)), yq = sat18(asr(k1 + k2, 15));

  /* decision and phase error */
  int pi = yi >= 0, pq = yq >= 0;
  int64_t ai = pi ? yi : -yi, aq = pq ? yq : -yq;
  int64_t e_axis_i = pi ? yq : -yq, e_axis_q = pq ? -yi : yi;
  int64_t v = e_axis_i + e_axis_q;
  int64_t e_diag = asr(45 * v, 6);
  int dec; /* 0 axis i, 1 axis q, 2 diagonal */
  if (c->mod == 0) dec = 0;
  else if (c->mod == 1) dec = 2;
  else if ((aq << 7) <= 53 * ai) dec = 0;
  else if ((ai << 7) <= 53 * aq) dec = 1;
  else dec = 2;
  int64_t e = dec == 0 ? e_axis_i : dec == 1 ? e_axis_q : e_diag;

  /* hitless step */
  int arm = tok && !flush;
  int armed = arm || c->armed;
  int count = arm ? c->gdelay : c->count;
  int step_now = armed && count == 0;
  int armed_next = armed && count != 0;
  int count_next = armed_next ? count - 1 : 0;
  int64_t step = step_now ? ((int64_t)c->fstep << 16) : 0;

  /* loop filter */
  int n = c->track ? (c->loop >> 4) & 15 : c->loop & 15;
  uint32_t phase_next = c->phase + (uint32_t)(wrap48(c->freq) >> 16);
  uint32_t phase_new = phase_next - (uint32_t)((uint64_t)e << (16 - n));
  int64_t freq_new = wrap48(wrap48(c->freq + step) - (int64_t)((uint64_t)e << (30 - 2 * n)));

  /* decided point turned back into the equalizer frame */
  int64_t t_c = co >> 2, t_s = s >> 2;
  int64_t t_cps = (cps * 5793) >> 15, t_smc = (smc * 5793) >> 15;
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

  /* lock metric and gear */
  int64_t ae = e < 0 ? -e : e;
  int limit = c->mod == 0 ? 5793 : c->mod == 1 ? 3135 : 1598;
  int hit = ae < limit;
  int m = c->metric;
  int m_new = m - (m >> 8) + (hit ? 64 : -64);
  int gear = (c->loop >> 16) & 255;
  int track_new = c->track ? (m_new >= 32 * gear) : (m_new >= 64 * gear);

  /* tracking error for the equalizer */
  *fb_err_i = sat18(p_i - a);
  *fb_err_q = sat18(p_q - b);
  *fb_sym = c->sym & 255;
  *fb_track = track_new;

  *out_hdr = (hdr & ~7) | (eff & 7);
  *out_i = (int)yi;
  *out_q = (int)yq;
  *out_lock = track_new;
  *out_track = track_new;
  *out_slip = 0;

  c->phase = phase_new;
  c->freq = freq_new;
  c->metric = m_new;
  c->track = track_new;
  c->sym = (c->sym + 1) & 255;
  c->armed = armed_next;
  c->count = count_next;
  return 1;
}

#ifdef __cplusplus
}
#endif
