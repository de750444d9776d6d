#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CH 32
#define NUM_HB 4
#define MAX_TAPS 23
#define AA_TAPS 23

/* halfband stages, c[0] to the centre tap in 2^-18 */
static const int hb_taps[NUM_HB] = {7, 7, 11, 19};
static const int64_t hb_half[NUM_HB][10] = {
    {-8295, 0, 73830, 131072},
    {-8612, 0, 74134, 131072},
    {2150, 0, -14399, 0, 77799, 131072},
    {891, 0, -3344, 0, 9081, 0, -22517, 0, 81538, 131072},
};

/* anti-alias sets, a[11] (centre) down to a[0] in 2^-16 */
static const int64_t aa_half[8][12] = {
    {65536, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {46376, 16184, -9117, 2086, 1775, -2184, 942, 118, -382, 197, -22, -17},
    {42154, 18357, -7474, -1235, 3521, -1466, -634, 901, -225, -170, 122, -6},
    {38442, 19725, -4978, -4016, 3354, 553, -1666, 325, 548, -282, -98, 82},
    {34904, 20411, -1922, -5637, 1487, 2296, -947, -889, 472, 288, -166, -77},
    {31886, 20450, 750, -5921, -618, 2648, 440, -1172, -256, 450, 139, -85},
    {28904, 20148, 3455, -5194, -2709, 1745, 1765, -379, -908, -79, 350, 122},
    {26754, 19812, 5561, -3899, -3915, 242, 2047, 724, -706, -648, -15, 188},
};
static const uint32_t aa_threshold[7] = {173670, 190054, 208404, 228065, 249692, 273285, 299500};
static const double aa_sps_edge[9] = {0.0, 2.65, 2.90, 3.18, 3.48, 3.81, 4.17, 4.57, 5.0};

typedef struct {
  int64_t line[2][MAX_TAPS]; /* line[part][k] = x[n - k] */
  int count;
  int pend;
} stage_t;

typedef struct {
  int hb;
  int set;
  stage_t hb_stage[NUM_HB];
  stage_t aa;
} chan_t;

static chan_t chans[MAX_CH];

static int saturations;

static int64_t sat18(int64_t v) {
  if (v > 131071 || v < -131072) saturations++;
  if (v > 131071) return 131071;
  if (v < -131072) return -131072;
  return v;
}

int chflt_model_saturations(void) { return saturations; }

static int64_t round_sat(int64_t acc, int frac) {
  /* arithmetic shift of the rounded sum, floor division */
  int64_t r = acc + ((int64_t)1 << (frac - 1));
  return sat18(r >> frac);
}

static int64_t hb_coef(int stage, int k) {
  int taps = hb_taps[stage];
  int centre = (taps - 1) / 2;
  int index = k <= centre ? k : taps - 1 - k;
  return hb_half[stage][index];
}

static int64_t aa_coef(int set, int k) {
  int index = k <= 11 ? k : 22 - k;
  return aa_half[set][11 - index];
}

static void shift_in(stage_t *s, int taps, int flush, int64_t i, int64_t q) {
  if (flush) memset(s->line, 0, sizeof(s->line));
  for (int part = 0; part < 2; part++) {
    for (int k = taps - 1; k > 0; k--) s->line[part][k] = s->line[part][k - 1];
  }
  s->line[0][0] = i;
  s->line[1][0] = q;
}

void chflt_model_reset(void) {
  memset(chans, 0, sizeof(chans));
  saturations = 0;
}

int chflt_model_set_of(int sps) {
  int set = 0;
  for (int k = 0; k < 7; k++) {
    if ((uint32_t)sps >= aa_threshold[k]) set++;
  }
  return set;
}

/* one input item; returns 1 and the output item when the unit produces one */
int chflt_model_item(int hdr, int ctl_hb, int ctl_sps, int in_i, int in_q, int *out_hdr,
                     int *out_i, int *out_q) {
  int ch = (hdr >> 8) & 31;
  chan_t *c = &chans[ch];
  int64_t i = in_i, q = in_q;
  if (hdr & 1) {
    c->hb = ctl_hb > NUM_HB ? NUM_HB : ctl_hb;
    c->set = chflt_model_set_of(ctl_sps);
  }

  for (int stage = NUM_HB - c->hb; stage < NUM_HB; stage++) {
    stage_t *s = &c->hb_stage[stage];
    int flush = (hdr >> 1) & 1;
    int taps = hb_taps[stage];
    if (flush) s->count = 0;
    shift_in(s, taps, flush, i, q);
    int emit = (s->count & 1) == 0;
    s->count++;
    if (!emit) {
      s->pend |= hdr & 7;
      return 0;
    }
    hdr |= s->pend;
    s->pend = 0;
    int64_t acc_i = 0, acc_q = 0;
    for (int k = 0; k < taps; k++) {
      acc_i += hb_coef(stage, k) * s->line[0][k];
      acc_q += hb_coef(stage, k) * s->line[1][k];
    }
    i = round_sat(acc_i, 18);
    q = round_sat(acc_q, 18);
  }

  stage_t *a = &c->aa;
  shift_in(a, AA_TAPS, (hdr >> 1) & 1, i, q);
  int64_t acc_i = 0, acc_q = 0;
  for (int k = 0; k < AA_TAPS; k++) {
    acc_i += aa_coef(c->set, k) * a->line[0][k];
    acc_q += aa_coef(c->set, k) * a->line[1][k];
  }
  *out_hdr = hdr;
  *out_i = (int)round_sat(acc_i, 16);
  *out_q = (int)round_sat(acc_q, 16);
  return 1;
}

/* frequency response check of a measured anti-alias impulse response */
static double measured[AA_TAPS];

void chflt_resp_tap(int k, double value) {
  if (k >= 0 && k < AA_TAPS) measured[k] = value;
}

static double response(double f) {
  double re = 0.0, im = 0.0;
  for (int k = 0; k < AA_TAPS; k++) {
    re += measured[k] * cos(2.0 * M_PI * f * k);
    im -= measured[k] * sin(2.0 * M_PI * f * k);
  }
  return sqrt(re * re + im * im);
}

/* returns 0 when set meets its pass and stop bands, prints the figures */
int chflt_resp_check(int set, double max_ripple, double min_stop_db) {
  double lo = aa_sps_edge[set], hi = aa_sps_edge[set + 1];
  double pass = set == 0 ? 0.5 : 0.675 / lo;
  double stop = set == 0 ? 0.5 : 1.325 / hi;
  double ripple = 0.0, worst = 0.0;
  for (int n = 0; n <= 1000; n++) {
    double f = pass * n / 1000.0;
    double d = fabs(response(f) - 1.0);
    if (d > ripple) ripple = d;
  }
  if (set != 0) {
    for (int n = 0; n <= 1000; n++) {
      double f = stop + (0.5 - stop) * n / 1000.0;
      double r = response(f);
      if (r > worst) worst = r;
    }
  }
  double stop_db = set == 0 ? -999.0 : 20.0 * log10(worst + 1e-12);
  printf("set %d sps %.2f-%.2f pass to %.4f ripple %.5f stop from %.4f peak %.1f dB\n", set, lo,
         hi, pass, ripple, stop, stop_db);
  if (ripple > max_ripple) return 1;
  if (set != 0 && stop_db > -min_stop_db) return 2;
  return 0;
}

#ifdef __cplusplus
}
#endif
