#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CH 32
#define MAX_LANES 2
#define TAPS 33
#define FRAC 9
#define EST_DELAY 8
#define SIN_SIZE 128
#define ACQ_ROLLOFF 35
#define ACQ_BELOW 20
#define DROOP_BINS 16
#define DROOP_R 5
#define DROOP_POINTS 2000
#define DROOP_SPAN 0.7

typedef struct {
  int written;
  int rolloff;
  int64_t h[TAPS];
  double g[TAPS];
} bank_t;

typedef struct {
  uint32_t phase;
  uint32_t word;
  int sym;
  int rcnt;
  int armed;
  int count;
  uint32_t step;
  int pending;
  int load_sym;
  int load_rcnt;
  int crossed;
  int step_seen;
  uint32_t load_value;
  int load_acq;
  int acquiring;
  int returned;
} crot_t;

typedef struct {
  bank_t bank[2];
  int sel;
  int droop;
  int bin;
  int64_t line[2][TAPS];
  double dline[2][TAPS];
  crot_t rot;
} lane_chan_t;

static lane_chan_t state[MAX_LANES][MAX_CH];
static bank_t acquisition;
static bank_t droop_design[DROOP_BINS];
static int sine[SIN_SIZE];
static int saturations;
static int loads_applied[MAX_LANES];
static int drops[MAX_LANES];
static int discards[MAX_LANES];
static int steps_applied[MAX_LANES];
static int steps_replaced[MAX_LANES];
static int steps_flushed[MAX_LANES];
static int both[MAX_LANES];
static int carried[MAX_LANES];
static int carried_pending[MAX_LANES];
static int carried_applied[MAX_LANES];
static int acq_outputs[MAX_LANES];
static int acq_ends[MAX_LANES];
static int acq_drops[MAX_LANES];
static int droop_outputs[MAX_LANES][DROOP_BINS];
static int droop_ends[MAX_LANES];
static int acq_kept[MAX_LANES];
static int acq_resumed_ends[MAX_LANES];
static double last_double[2];

/* root-raised-cosine pulse, t in symbols */
static double rrc(double t, double beta) {
  if (fabs(t) < 1e-12) return 1.0 - beta + 4.0 * beta / M_PI;
  if (fabs(fabs(t) - 1.0 / (4.0 * beta)) < 1e-9) {
    return beta / sqrt(2.0) *
           ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * beta)) +
            (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * beta)));
  }
  double num = sin(M_PI * t * (1.0 - beta)) + 4.0 * beta * t * cos(M_PI * t * (1.0 + beta));
  return num / (M_PI * t * (1.0 - (4.0 * beta * t) * (4.0 * beta * t)));
}

static double rrc_spectrum(double nu, double beta) {
  double a = fabs(nu);
  if (a <= (1.0 - beta) / 2.0) return 1.0;
  if (a >= (1.0 + beta) / 2.0) return 0.0;
  return sqrt(0.5 * (1.0 + cos(M_PI / beta * (a - (1.0 - beta) / 2.0))));
}

/* five-stage CIC at R = 5, nu in symbol rates, sps samples per symbol at its output */
static double cic_response(double nu, double sps) {
  if (fabs(nu) < 1e-9) return 1.0;
  double x = M_PI * nu / sps;
  return pow(sin(x) / (DROOP_R * sin(x / DROOP_R)), 5);
}

/* unity DC gain, rounded half up, the residue in the centre tap */
static void quantize(int64_t *h, double *g) {
  double total = 0.0;
  for (int k = 0; k < TAPS; k++) total += g[k];
  int64_t others = 0;
  for (int k = 0; k < TAPS; k++) {
    g[k] /= total;
    h[k] = (int64_t)floor(g[k] * (double)(1 << FRAC) + 0.5);
    if (k != TAPS / 2) others += h[k];
  }
  h[TAPS / 2] = (1 << FRAC) - others;
}

static void design(int rolloff, int64_t *h, double *g) {
  if (rolloff < 5 || rolloff > 35) {
    memset(h, 0, sizeof(int64_t) * TAPS);
    memset(g, 0, sizeof(double) * TAPS);
    return;
  }
  double beta = rolloff / 100.0;
  for (int k = 0; k < TAPS; k++) g[k] = rrc((k - TAPS / 2) / 2.0, beta);
  quantize(h, g);
}

/* acquisition design of an hb = 0 channel in SPS bin b, compensated for the CIC droop */
static void compensated(int b, int64_t *h, double *g) {
  double beta = ACQ_ROLLOFF / 100.0, sps = 2.0 + (2.0 * b + 1.0) / 16.0;
  double weight[2 * DROOP_POINTS + 1];
  for (int i = -DROOP_POINTS; i <= DROOP_POINTS; i++) {
    double nu = DROOP_SPAN * i / DROOP_POINTS;
    weight[i + DROOP_POINTS] = rrc_spectrum(nu, beta) / cic_response(nu, sps);
  }
  for (int k = 0; k < TAPS; k++) {
    double t = (k - TAPS / 2) / 2.0;
    g[k] = 0.0;
    for (int i = -DROOP_POINTS; i <= DROOP_POINTS; i++) {
      g[k] += weight[i + DROOP_POINTS] * cos(2.0 * M_PI * (DROOP_SPAN * i / DROOP_POINTS) * t);
    }
  }
  quantize(h, g);
}

static int64_t sat18(int64_t v) {
  if (v > 131071 || v < -131072) saturations++;
  if (v > 131071) return 131071;
  if (v < -131072) return -131072;
  return v;
}

/* arithmetic shift right, whatever the compiler does with signed shifts */
static int64_t asr(int64_t v, int n) { return v >= 0 ? v >> n : -((-v - 1) >> n) - 1; }

void mf_model_reset(void) {
  memset(state, 0, sizeof(state));
  memset(loads_applied, 0, sizeof(loads_applied));
  memset(drops, 0, sizeof(drops));
  memset(discards, 0, sizeof(discards));
  memset(steps_applied, 0, sizeof(steps_applied));
  memset(steps_replaced, 0, sizeof(steps_replaced));
  memset(steps_flushed, 0, sizeof(steps_flushed));
  memset(both, 0, sizeof(both));
  memset(carried, 0, sizeof(carried));
  memset(carried_pending, 0, sizeof(carried_pending));
  memset(carried_applied, 0, sizeof(carried_applied));
  memset(acq_outputs, 0, sizeof(acq_outputs));
  memset(acq_ends, 0, sizeof(acq_ends));
  memset(acq_drops, 0, sizeof(acq_drops));
  memset(droop_outputs, 0, sizeof(droop_outputs));
  memset(droop_ends, 0, sizeof(droop_ends));
  memset(acq_kept, 0, sizeof(acq_kept));
  memset(acq_resumed_ends, 0, sizeof(acq_resumed_ends));
  design(ACQ_ROLLOFF, acquisition.h, acquisition.g);
  static int compensated_ready;
  if (!compensated_ready) {
    for (int b = 0; b < DROOP_BINS; b++) compensated(b, droop_design[b].h, droop_design[b].g);
    compensated_ready = 1;
  }
  saturations = 0;
  for (int i = 0; i < SIN_SIZE; i++) {
    sine[i] = (int)floor(1023.0 * sin(M_PI * (2 * i + 1) / (4.0 * SIN_SIZE)) + 0.5);
  }
}

int mf_model_saturations(void) { return saturations; }
int mf_model_loads(int lane) { return loads_applied[lane]; }
int mf_model_drops(int lane) { return drops[lane]; }
int mf_model_discards(int lane) { return discards[lane]; }
int mf_model_steps(int lane) { return steps_applied[lane]; }
int mf_model_replaced(int lane) { return steps_replaced[lane]; }
int mf_model_step_flushes(int lane) { return steps_flushed[lane]; }
int mf_model_both(int lane) { return both[lane]; }
int mf_model_carried(int lane) { return carried[lane]; }
int mf_model_carried_pending(int lane) { return carried_pending[lane]; }
int mf_model_carried_applied(int lane) { return carried_applied[lane]; }
int mf_model_acq_outputs(int lane) { return acq_outputs[lane]; }
int mf_model_acq_ends(int lane) { return acq_ends[lane]; }
int mf_model_acq_drops(int lane) { return acq_drops[lane]; }
int mf_model_droop_outputs(int lane, int bin) { return droop_outputs[lane][bin]; }
int mf_model_droop_ends(int lane) { return droop_ends[lane]; }
int mf_model_acq_kept(int lane) { return acq_kept[lane]; }
int mf_model_acq_resumed_ends(int lane) { return acq_resumed_ends[lane]; }
int mf_model_armed(int lane, int ch) { return state[lane][ch].rot.armed; }
int mf_model_symbol(int lane, int ch) { return state[lane][ch].rot.sym; }
int mf_model_word(int lane, int ch) { return (int)state[lane][ch].rot.word; }
double mf_model_double_i(void) { return last_double[0]; }
double mf_model_double_q(void) { return last_double[1]; }

/* load request for the idle bank of ch on lane */
void mf_model_load(int lane, int ch, int rolloff) {
  lane_chan_t *s = &state[lane][ch];
  bank_t *b = &s->bank[!s->sel];
  b->written = 1;
  b->rolloff = rolloff;
  design(rolloff, b->h, b->g);
}

/* estimate presented in this cycle, taken before the item of the cycle */
void mf_model_est(int lane, int ch, int rcnt, int sym, int freq, int acq) {
  crot_t *r = &state[lane][ch].rot;
  r->pending = 1;
  r->load_sym = (sym + EST_DELAY) & 255;
  r->load_rcnt = rcnt;
  r->crossed = 0;
  r->step_seen = 0;
  r->load_value = (uint32_t)freq;
  r->load_acq = acq;
}

static void rotate(uint32_t theta, int64_t a, int64_t b, int64_t *yi, int64_t *yq) {
  int q = theta >> 30;
  int i = (theta >> 23) & (SIN_SIZE - 1);
  int64_t ta = sine[i], tb = sine[SIN_SIZE - 1 - i], c, s;
  switch (q) {
    case 0: c = tb; s = ta; break;
    case 1: c = -ta; s = tb; break;
    case 2: c = -tb; s = -ta; break;
    default: c = ta; s = -tb; break;
  }
  int64_t k1 = c * (a + b), k2 = a * (s - c), k3 = b * (c + s);
  *yi = sat18(asr(k1 - k3 + (1 << 9), 10));
  *yq = sat18(asr(k1 + k2 + (1 << 9), 10));
}

/* while acquiring, an hb = 0 channel below 4 samples per symbol uses the compensated design
   and a channel below roll-off 0.20 the 0.35 design */
static int wide(const lane_chan_t *s) {
  int rolloff = s->bank[s->sel].rolloff;
  return s->droop || (rolloff >= 5 && rolloff < ACQ_BELOW);
}

/* one item on lane; returns -1 when it would read a bank never loaded */
int mf_model_item(int lane, int hdr, int in_i, int in_q, int fstep, int gdelay, int hb, int sps,
                  int *out_i, int *out_q) {
  int ch = (hdr >> 8) & 31;
  int tok = hdr & 1, flush = (hdr >> 1) & 1, ontime = (hdr >> 3) & 1;
  lane_chan_t *s = &state[lane][ch];
  crot_t *r = &s->rot;
  if (tok) {
    s->sel = !s->sel;
    s->droop = hb == 0 && sps >= 2 * 65536 && sps < 4 * 65536;
    s->bin = (sps >> 13) & (DROOP_BINS - 1);
  }

  /* coarse derotator */
  if (flush) {
    if (r->pending) discards[lane]++;
    if (r->armed) steps_flushed[lane]++;
    r->phase = 0;
    r->word = 0;
    r->sym = 0;
    r->rcnt = (r->rcnt + 1) & 3;
    r->armed = 0;
    r->pending = 0;
    r->acquiring = 1;
    r->returned = 0;
  }
  uint32_t theta = r->phase, delta = 0;
  int stepped = 0;
  if (tok && !flush) {
    if (r->armed) steps_replaced[lane]++;
    if (r->pending) r->crossed = 1;
    r->armed = 1;
    r->count = gdelay & 255;
    r->step = (uint32_t)fstep;
  }
  if (r->armed) {
    if (r->count == 0) {
      delta += r->step;
      stepped = 1;
      if (r->pending) r->step_seen = 1;
      r->armed = 0;
      steps_applied[lane]++;
    } else {
      r->count--;
    }
  }
  if (ontime) {
    if (r->pending && r->load_sym == r->sym) {
      if (r->load_rcnt == r->rcnt) {
        delta += r->load_value;
        loads_applied[lane]++;
        /* an estimate returned by the range rule keeps the acquisition design */
        if (r->load_acq) {
          if (r->acquiring && wide(s)) acq_kept[lane]++;
          r->returned = r->acquiring;
        } else {
          if (r->acquiring && wide(s)) acq_ends[lane]++;
          if (r->acquiring && wide(s) && r->returned) acq_resumed_ends[lane]++;
          if (r->acquiring && s->droop) droop_ends[lane]++;
          r->acquiring = 0;
        }
        if (stepped) both[lane]++;
        /* a hitless token passed while the estimate was in flight */
        if (r->crossed) {
          carried[lane]++;
          if (r->armed) carried_pending[lane]++;
          if (r->step_seen) carried_applied[lane]++;
        }
      } else {
        drops[lane]++;
        if (r->acquiring && wide(s)) acq_drops[lane]++;
      }
      r->pending = 0;
    }
    r->sym = (r->sym + 1) & 255;
  }
  r->word += delta;
  r->phase += r->word;

  int64_t yi, yq;
  rotate(theta, in_i, in_q, &yi, &yq);

  /* matched filter */
  if (flush) {
    memset(s->line, 0, sizeof(s->line));
    memset(s->dline, 0, sizeof(s->dline));
  }
  for (int k = TAPS - 1; k > 0; k--) {
    s->line[0][k] = s->line[0][k - 1];
    s->line[1][k] = s->line[1][k - 1];
    s->dline[0][k] = s->dline[0][k - 1];
    s->dline[1][k] = s->dline[1][k - 1];
  }
  s->line[0][0] = yi;
  s->line[1][0] = yq;

  /* double-precision derotator and filter on the same input and phase */
  double angle = 2.0 * M_PI * (double)theta / 4294967296.0;
  s->dline[0][0] = in_i * cos(angle) - in_q * sin(angle);
  s->dline[1][0] = in_i * sin(angle) + in_q * cos(angle);

  bank_t *b = &s->bank[s->sel];
  if (!b->written) return -1;
  int rolloff = b->rolloff;
  if (r->acquiring && wide(s)) {
    b = s->droop ? &droop_design[s->bin] : &acquisition;
    acq_outputs[lane]++;
    if (s->droop) droop_outputs[lane][s->bin]++;
  }
  int64_t acc_i = 1 << (FRAC - 1), acc_q = 1 << (FRAC - 1);
  last_double[0] = 0.0;
  last_double[1] = 0.0;
  for (int k = 0; k < TAPS; k++) {
    acc_i += b->h[k] * s->line[0][k];
    acc_q += b->h[k] * s->line[1][k];
    last_double[0] += b->g[k] * s->dline[0][k];
    last_double[1] += b->g[k] * s->dline[1][k];
  }
  *out_i = (int)sat18(asr(acc_i, FRAC));
  *out_q = (int)sat18(asr(acc_q, FRAC));
  return rolloff;
}

#ifdef __cplusplus
}
#endif
