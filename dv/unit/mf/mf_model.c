#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CH 32
#define MAX_LANES 2
#define TAPS 33
#define FRAC 17

typedef struct {
  int written;
  int rolloff;
  int64_t h[TAPS];
} bank_t;

typedef struct {
  bank_t bank[2];
  int sel;
  int64_t line[2][TAPS];
} lane_chan_t;

static lane_chan_t state[MAX_LANES][MAX_CH];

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

static void design(int rolloff, int64_t *h) {
  if (rolloff < 5 || rolloff > 35) {
    memset(h, 0, sizeof(int64_t) * TAPS);
    return;
  }
  double beta = rolloff / 100.0, g[TAPS], total = 0.0;
  for (int k = 0; k < TAPS; k++) {
    g[k] = rrc((k - TAPS / 2) / 2.0, beta);
    total += g[k];
  }
  int64_t others = 0;
  for (int k = 0; k < TAPS; k++) {
    h[k] = (int64_t)floor(g[k] / total * (double)(1 << FRAC) + 0.5);
    if (k != TAPS / 2) others += h[k];
  }
  h[TAPS / 2] = (1 << FRAC) - others;
}

static int saturations;

static int64_t sat18(int64_t v) {
  if (v > 131071 || v < -131072) saturations++;
  if (v > 131071) return 131071;
  if (v < -131072) return -131072;
  return v;
}

void mf_model_reset(void) {
  memset(state, 0, sizeof(state));
  saturations = 0;
}

int mf_model_saturations(void) { return saturations; }

/* load request for the idle bank of ch on lane */
void mf_model_load(int lane, int ch, int rolloff) {
  lane_chan_t *s = &state[lane][ch];
  bank_t *b = &s->bank[!s->sel];
  b->written = 1;
  b->rolloff = rolloff;
  design(rolloff, b->h);
}

/* one item on lane; returns -1 when it would read a bank never loaded */
int mf_model_item(int lane, int hdr, int in_i, int in_q, int *out_i, int *out_q) {
  int ch = (hdr >> 8) & 31;
  lane_chan_t *s = &state[lane][ch];
  if (hdr & 1) s->sel = !s->sel;
  if (hdr & 2) memset(s->line, 0, sizeof(s->line));
  for (int k = TAPS - 1; k > 0; k--) {
    s->line[0][k] = s->line[0][k - 1];
    s->line[1][k] = s->line[1][k - 1];
  }
  s->line[0][0] = in_i;
  s->line[1][0] = in_q;
  bank_t *b = &s->bank[s->sel];
  if (!b->written) return -1;
  int64_t acc_i = 0, acc_q = 0;
  for (int k = 0; k < TAPS; k++) {
    acc_i += b->h[k] * s->line[0][k];
    acc_q += b->h[k] * s->line[1][k];
  }
  *out_i = (int)sat18((acc_i + (1 << (FRAC - 1))) >> FRAC);
  *out_q = (int)sat18((acc_q + (1 << (FRAC - 1))) >> FRAC);
  return b->rolloff;
}

#ifdef __cplusplus
}
#endif
