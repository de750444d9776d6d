#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GEN_MAX_CH 32
#define GEN_FIFO 64

typedef struct {
  int mod;
  double amp;
  double phase;
  double freq;
  double sigma;
  int fifo[GEN_FIFO];
  int head, tail;
  double last_i, last_q;
  /* physical check */
  int ambiguity_known;
  int ambiguity;
  long measured, wrong;
  double err_sq;
} gen_ch_t;

static gen_ch_t gen_ch[GEN_MAX_CH];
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

void gen_seed(int seed) {
  gen_state = 88172645463325252ULL ^ ((uint64_t)(unsigned)seed * 0x9E3779B97F4A7C15ULL);
  for (int i = 0; i < 10; i++) gen_next();
  memset(gen_ch, 0, sizeof(gen_ch));
}

int gen_rand(int bound) { return (int)(gen_next() % (uint64_t)bound); }

void gen_config(int ch, int mod, double esn0_db, double phase_deg, double freq_cps) {
  gen_ch_t *g = &gen_ch[ch];
  g->mod = mod;
  g->amp = 8192.0;
  g->phase = phase_deg * M_PI / 180.0;
  g->freq = freq_cps;
  g->sigma = g->amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
  g->head = g->tail = 0;
  g->ambiguity_known = 0;
  g->measured = g->wrong = 0;
  g->err_sq = 0;
}

void gen_set_esn0(int ch, double esn0_db) {
  gen_ch[ch].sigma = gen_ch[ch].amp * sqrt(0.5 * pow(10.0, -esn0_db / 10.0));
}

void gen_phase_step(int ch, double deg) { gen_ch[ch].phase += deg * M_PI / 180.0; }
void gen_freq_step(int ch, double dcps) { gen_ch[ch].freq += dcps; }

/* next item of a channel at 2 sps */
void gen_item(int ch, int ontime, int *xi, int *xq) {
  gen_ch_t *g = &gen_ch[ch];
  double i, q;
  if (ontime) {
    int k = gen_rand(gen_order(g->mod));
    double ang = gen_point_angle(g->mod, k) + g->phase;
    i = g->amp * cos(ang);
    q = g->amp * sin(ang);
    g->fifo[g->tail] = k;
    g->tail = (g->tail + 1) % GEN_FIFO;
    g->phase = fmod(g->phase + 2.0 * M_PI * g->freq, 2.0 * M_PI);
    g->last_i = i;
    g->last_q = q;
  } else {
    i = 0.5 * g->last_i;
    q = 0.5 * g->last_q;
  }
  *xi = gen_clip(i + g->sigma * gen_gauss());
  *xq = gen_clip(q + g->sigma * gen_gauss());
}

/* takes the derotated output symbol of a channel and compares it with the sent point */
void gen_check(int ch, int yi, int yq, int measure) {
  gen_ch_t *g = &gen_ch[ch];
  int k = g->fifo[g->head];
  g->head = (g->head + 1) % GEN_FIFO;
  if (!measure) {
    g->ambiguity_known = 0;
    return;
  }
  int m = gen_order(g->mod);
  double ang = atan2((double)yq, (double)yi) - gen_point_angle(g->mod, k);
  double step = 2.0 * M_PI / m;
  int amb = (int)lround(ang / step);
  amb = ((amb % m) + m) % m;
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

#ifdef __cplusplus
}
#endif
