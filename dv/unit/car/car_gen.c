#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GEN_MAX_CH 32
#define GEN_TAPS 33
#define GEN_RING 64
#define GEN_DELAY 16

typedef struct {
  int mod;
  double amp;
  double phase;
  double freq;
  double sigma;
  uint32_t sync;
  int sync_period;
  int sync_shift;
  /* data before each word repeating its first 31 symbols, and one stray copy */
  int lead;
  int lead_rot;
  long stray_at;
  int stray_rot;
  /* points turned off their place from skew_at on, by the pattern of gen_skew_deg */
  long skew_at;
  double skew_small, skew_large;
  /* sent symbols whose words are replaced by data */
  long gap_from[2], gap_to[2];
  /* transmit filter and coarse derotator in front of the matched filter */
  double tx_i[GEN_TAPS], tx_q[GEN_TAPS];
  double mf_i[GEN_TAPS], mf_q[GEN_TAPS];
  uint32_t word, acc;
  long sent_count;
  int sent[GEN_RING];
  int sent_mod[GEN_RING];
  long out_count;
  long base;
  long next_base;
  /* physical check */
  int ambiguity_known;
  int ambiguity;
  long measured, wrong;
  double err_sq;
  /* sector and frame position of the last symbol checked, -1 when unknown */
  int last_amb;
  int last_pos;
  /* phase of the output against the sent points, unwrapped, with the turns of the
     correlator taken out, and the sector jumps it has made */
  int residual_on;
  double last_ang;
  double residual;
  int sector;
  int jumps;
} gen_ch_t;

static gen_ch_t gen_ch[GEN_MAX_CH];
static double gen_h[GEN_TAPS];
static uint64_t gen_state = 88172645463325252ULL;

static uint64_t gen_next(void) {
  gen_state ^= gen_state << 13;
  gen_state ^= gen_state >> 7;
  gen_state ^= gen_state << 17;
  return gen_state;
}

static double gen_uniform(void) { return ((gen_next() >> 11) + 0.5) / 9007199254740992.0; }

static double gen_gauss(void) {
  return sqrt(-2.0 * log(gen_uniform())) * cos(2.0 * M_PI * gen_uniform());
}

static int gen_order(int mod) { return mod == 0 ? 2 : mod == 1 ? 4 : 8; }

static double gen_point_angle(int mod, int k) {
  if (mod == 1) return M_PI / 4 + k * M_PI / 2;
  return 2.0 * M_PI * k / gen_order(mod);
}

static int gen_clip(double v) {
  long r = lround(v);
  if (r > 131071) r = 131071;
  if (r < -131072) r = -131072;
  return (int)r;
}

/* root-raised-cosine pulse at 2 samples per symbol, roll-off 0.2, unit energy */
static void gen_pulse(void) {
  double beta = 0.2, sum = 0.0;
  for (int k = 0; k < GEN_TAPS; k++) {
    double t = (k - 16) / 2.0, g;
    if (fabs(t) < 1e-9) g = 1.0 - beta + 4.0 * beta / M_PI;
    else if (fabs(fabs(t) - 1.0 / (4.0 * beta)) < 1e-9)
      g = beta / sqrt(2.0) * ((1 + 2 / M_PI) * sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * cos(M_PI / (4 * beta)));
    else
      g = (sin(M_PI * t * (1 - beta)) + 4 * beta * t * cos(M_PI * t * (1 + beta))) /
          (M_PI * t * (1 - (4 * beta * t) * (4 * beta * t)));
    gen_h[k] = g;
    sum += g * g;
  }
  for (int k = 0; k < GEN_TAPS; k++) gen_h[k] /= sqrt(sum);
}

void gen_seed(int seed) {
  gen_state = 88172645463325252ULL ^ ((uint64_t)(unsigned)seed * 0x9E3779B97F4A7C15ULL);
  for (int i = 0; i < 10; i++) gen_next();
  memset(gen_ch, 0, sizeof(gen_ch));
  gen_pulse();
}

int gen_rand(int bound) { return (int)(gen_next() % (uint64_t)bound); }

void gen_config(int ch, int mod, double esn0_db, double phase_deg, double freq_cps) {
  gen_ch_t *g = &gen_ch[ch];
  memset(g, 0, sizeof(*g));
  g->mod = mod;
  g->amp = 8192.0;
  g->phase = phase_deg * M_PI / 180.0;
  g->freq = freq_cps;
  g->sigma = g->amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
}

void gen_set_esn0(int ch, double esn0_db) {
  gen_ch[ch].sigma = gen_ch[ch].amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
}

/* signal and noise scaled to the power that the mcd_eq AGC holds */
void gen_set_agc(int ch) {
  gen_ch_t *g = &gen_ch[ch];
  double scale = 8192.0 / sqrt(g->amp * g->amp + 2.0 * g->sigma * g->sigma);
  g->amp *= scale;
  g->sigma *= scale;
}

void gen_set_sync(int ch, int word, int period) {
  gen_ch[ch].sync = (uint32_t)word;
  gen_ch[ch].sync_period = period;
}

/* moves the frames later by shift symbols */
void gen_set_sync_shift(int ch, int shift) { gen_ch[ch].sync_shift = shift; }

void gen_set_lead(int ch, int rot) {
  gen_ch[ch].lead = 1;
  gen_ch[ch].lead_rot = rot;
}

void gen_set_stray(int ch, int at, int rot) {
  gen_ch[ch].stray_at = at;
  gen_ch[ch].stray_rot = rot;
}

/* no word in the sent symbols from..to-1, two such spans per channel */
void gen_set_gap(int ch, int span, int from, int to) {
  gen_ch[ch].gap_from[span] = from;
  gen_ch[ch].gap_to[span] = to;
}

/* the modulation of the symbols sent from the next one on */
void gen_set_skew(int ch, int at, double small_deg, double large_deg) {
  gen_ch[ch].skew_at = at;
  gen_ch[ch].skew_small = small_deg;
  gen_ch[ch].skew_large = large_deg;
}

/* Of every 32 points, 20 are turned by the small angle, 2 by the large angle and 10 by minus the large angle.
   With 20 sin(small) = 8 sin(large) the phase errors cancel, so the loop holds the pattern in place. */
static double gen_skew_deg(const gen_ch_t *g) {
  if (g->skew_at <= 0 || g->sent_count < g->skew_at) return 0.0;
  long k = g->sent_count % 32;
  return k < 20 ? g->skew_small : k < 22 ? g->skew_large : -g->skew_large;
}

void gen_set_mod(int ch, int mod) { gen_ch[ch].mod = mod; }

void gen_phase_step(int ch, double deg) { gen_ch[ch].phase += deg * M_PI / 180.0; }
void gen_freq_step(int ch, double dcps) { gen_ch[ch].freq += dcps; }

/* matched-filter state cleared and coarse word zeroed, as a flush does in mcd_mf */
void gen_flush(int ch) {
  gen_ch_t *g = &gen_ch[ch];
  memset(g->mf_i, 0, sizeof(g->mf_i));
  memset(g->mf_q, 0, sizeof(g->mf_q));
  g->word = 0;
  g->acc = 0;
  g->next_base = g->sent_count;
}

void gen_add_word(int ch, int word) { gen_ch[ch].word += (uint32_t)word; }

/* next 2-sps item of a channel after the coarse derotator and the matched filter */
void gen_item(int ch, int ontime, int *xi, int *xq) {
  gen_ch_t *g = &gen_ch[ch];
  double si = 0.0, sq = 0.0;
  if (ontime) {
    int m = gen_order(g->mod);
    int k = gen_rand(m);
    if (g->sync_period > 0) {
      long pos = (g->sent_count + g->sync_shift) % g->sync_period;
      long lead_pos = pos - (g->sync_period - 31);
      long stray_pos = g->sent_count - g->stray_at;
      int gap = 0;
      for (int s = 0; s < 2; s++) gap |= g->sent_count >= g->gap_from[s] && g->sent_count < g->gap_to[s];
      if (pos < 32 && !gap) k = ((g->sync >> (31 - pos)) & 1) ? m / 2 : 0;
      else if (g->lead && lead_pos >= 0)
        k = ((((g->sync >> (31 - lead_pos)) & 1) ? m / 2 : 0) + g->lead_rot) % m;
      else if (g->stray_at > 0 && stray_pos >= 0 && stray_pos < 32)
        k = ((((g->sync >> (31 - stray_pos)) & 1) ? m / 2 : 0) + g->stray_rot) % m;
    }
    g->sent[g->sent_count % GEN_RING] = k;
    g->sent_mod[g->sent_count % GEN_RING] = g->mod;
    g->sent_count++;
    double angle = gen_point_angle(g->mod, k) + gen_skew_deg(g) * M_PI / 180.0;
    si = g->amp * cos(angle);
    sq = g->amp * sin(angle);
  }
  memmove(&g->tx_i[1], &g->tx_i[0], (GEN_TAPS - 1) * sizeof(double));
  memmove(&g->tx_q[1], &g->tx_q[0], (GEN_TAPS - 1) * sizeof(double));
  g->tx_i[0] = si;
  g->tx_q[0] = sq;
  double ti = 0.0, tq = 0.0;
  for (int k = 0; k < GEN_TAPS; k++) {
    ti += gen_h[k] * g->tx_i[k];
    tq += gen_h[k] * g->tx_q[k];
  }
  /* carrier, noise, then the coarse derotator */
  double c = cos(g->phase), s = sin(g->phase);
  double ri = ti * c - tq * s + g->sigma * gen_gauss();
  double rq = ti * s + tq * c + g->sigma * gen_gauss();
  g->phase = fmod(g->phase + M_PI * g->freq, 2.0 * M_PI);
  double d = 2.0 * M_PI * g->acc / 4294967296.0;
  double di = ri * cos(d) - rq * sin(d), dq = ri * sin(d) + rq * cos(d);
  g->acc += g->word;
  memmove(&g->mf_i[1], &g->mf_i[0], (GEN_TAPS - 1) * sizeof(double));
  memmove(&g->mf_q[1], &g->mf_q[0], (GEN_TAPS - 1) * sizeof(double));
  g->mf_i[0] = di;
  g->mf_q[0] = dq;
  double yi = 0.0, yq = 0.0;
  for (int k = 0; k < GEN_TAPS; k++) {
    yi += gen_h[k] * g->mf_i[k];
    yq += gen_h[k] * g->mf_q[k];
  }
  *xi = gen_clip(yi);
  *xq = gen_clip(yq);
}

/* compares a derotated output symbol with the point sent GEN_DELAY symbols earlier */
void gen_check(int ch, int yi, int yq, int measure, int flush) {
  gen_ch_t *g = &gen_ch[ch];

  /* the symbols ahead of a flush can leave the unit after it was issued, so the count
     restarts at the output of the flushing symbol */
  if (flush) {
    g->out_count = 0;
    g->base = g->next_base;
    g->ambiguity_known = 0;
  }
  long src = g->base + g->out_count - (long)GEN_DELAY;
  g->out_count++;
  g->last_amb = -1;
  g->last_pos = -1;
  if (src < g->base || src >= g->sent_count) {
    g->ambiguity_known = 0;
    return;
  }
  int k = g->sent[src % GEN_RING];
  int mod = g->sent_mod[src % GEN_RING];
  int m = gen_order(mod);
  double ang = atan2((double)yq, (double)yi) - gen_point_angle(mod, k);
  double step = 2.0 * M_PI / m;
  int amb = (int)lround(remainder(ang, 2.0 * M_PI) / step);
  amb = ((amb % m) + m) % m;
  g->last_amb = amb;
  if (g->residual_on) {
    /* a correlator turn moves the phase by whole sectors from one symbol to the next, a
       slip moves it slowly, so a step above half a sector is a turn */
    double d = remainder(ang - g->last_ang, 2.0 * M_PI);
    if (g->residual_on == 2 && fabs(d) < 0.5 * step) g->residual += d;
    g->residual_on = 2;
    g->last_ang = ang;
    if (g->residual > (g->sector + 0.75) * step) {
      g->sector++;
      g->jumps++;
    } else if (g->residual < (g->sector - 0.75) * step) {
      g->sector--;
      g->jumps++;
    }
  }
  if (g->sync_period > 0) g->last_pos = (int)((src + g->sync_shift) % g->sync_period);
  if (!measure) {
    g->ambiguity_known = 0;
    return;
  }
  if (!g->ambiguity_known) {
    g->ambiguity_known = 1;
    g->ambiguity = amb;
  }
  double err = remainder(ang - g->ambiguity * step, 2.0 * M_PI);
  g->measured++;
  if (amb != g->ambiguity) g->wrong++;
  g->err_sq += err * err;
}

double gen_rms_deg(int ch) {
  gen_ch_t *g = &gen_ch[ch];
  return g->measured ? sqrt(g->err_sq / g->measured) * 180.0 / M_PI : 1e9;
}
int gen_wrong(int ch) { return (int)gen_ch[ch].wrong; }
int gen_measured(int ch) { return (int)gen_ch[ch].measured; }
/* starts the count of sector jumps at the next symbol checked */
void gen_track_jumps(int ch) {
  gen_ch_t *g = &gen_ch[ch];
  g->residual_on = 1;
  g->residual = 0.0;
  g->sector = 0;
  g->jumps = 0;
}
int gen_jumps(int ch) { return gen_ch[ch].jumps; }
int gen_word(int ch) { return (int)gen_ch[ch].word; }
int gen_last_amb(int ch) { return gen_ch[ch].last_amb; }
int gen_last_pos(int ch) { return gen_ch[ch].last_pos; }
int gen_frame(int ch) { return gen_ch[ch].sync_period; }
int gen_ambiguity(int ch) { return gen_ch[ch].ambiguity_known ? gen_ch[ch].ambiguity : -1; }

#ifdef __cplusplus
}
#endif
