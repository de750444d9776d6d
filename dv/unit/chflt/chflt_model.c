#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_CH 32
#define NUM_HB 4
#define MAX_TAPS 33
#define AA_TAPS 33
#define AA_CENTRE 16
#define AA_FRAC 13
#define NUM_SETS 7
#define HB_RESP_LEN 640

/* halfband stages, c[0] to the centre tap in 2^-frac */
static const int hb_taps[NUM_HB] = {7, 7, 11, 27};
static const int hb_frac[NUM_HB] = {9, 9, 10, 14};
static const int64_t hb_half[NUM_HB][14] = {
    {-16, 0, 144, 256},
    {-17, 0, 145, 256},
    {9, 0, -58, 0, 305, 512},
    {30, 0, -86, 0, 198, 0, -400, 0, 766, 0, -1559, 0, 5153, 8192},
};

/* anti-alias sets, a[16] (centre) down to a[0] in 2^-13 */
static const int64_t aa_half[NUM_SETS][17] = {
    {8192, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {5816, 2029, -1232, 341, 269, -436, 261, 13, -175, 164, -49, -51, 81, -40, 0, 33, -20},
    {4756, 2492, -630, -579, 504, 117, -340, 66, 183, -114, -67, 95, 3, -53, 21, 29, -9},
    {4146, 2602, -31, -821, 28, 441, -24, -265, 19, 162, -13, -96, 8, 53, -5, -32, -3},
    {3726, 2556, 339, -747, -301, 339, 245, -151, -182, 53, 121, -5, -70, -11, 37, 19, -9},
    {3452, 2506, 585, -614, -480, 159, 340, 31, -199, -94, 87, 91, -19, -57, -13, 31, 16},
    {3316, 2481, 730, -501, -553, 20, 330, 144, -135, -153, 10, 95, 37, -39, -41, -3, 16},
};
/* booth multiplier width of each anti-alias pair, a[0] first */
static const int aa_bits[AA_CENTRE + 1] = {6, 7, 7, 7, 8, 8, 8, 9, 9, 10, 10, 10, 11, 11, 12, 13, 15};

/* bits kept below the output lsb in every row */
#define GUARD 3

static const uint32_t aa_threshold[NUM_SETS - 1] = {160563, 201851, 239862,
                                                    271319, 294257, 315228};
static const double aa_sps_edge[NUM_SETS + 1] = {0.0, 2.45, 3.08, 3.66, 4.14, 4.49, 4.81, 5.0};

/* band edges in symbol rates and the lowest admitted sps */
static const double pass_rs = 0.775;
static const double stop_rs = 1.225;
static const double sps_min = 135301.0 / 65536.0;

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

/* pruning correction of every output, in output lsb, per filter (HB0 to HB3,
   then the anti-alias filter), for the noise and offset check */
static double pruned_sum[NUM_HB + 1];
static double pruned_squares[NUM_HB + 1];
static long pruned_count[NUM_HB + 1];

static void pruned_note(int filter, int64_t correction, int frac) {
  double lsb = ldexp((double)correction, -frac);
  pruned_sum[filter] += lsb;
  pruned_squares[filter] += lsb * lsb;
  pruned_count[filter]++;
}

/* returns 0 when the pruning of every filter stays within the mean offset and
   the noise power that the spec gives, both in output lsb */
int chflt_model_pruning_check(double max_offset, double max_power) {
  int result = 0;
  for (int filter = 0; filter <= NUM_HB; filter++) {
    if (pruned_count[filter] == 0) continue;
    double mean = pruned_sum[filter] / pruned_count[filter];
    double power = pruned_squares[filter] / pruned_count[filter] - mean * mean;
    printf("%s%d pruning over %ld outputs: offset %.4f lsb, noise %.4f lsb^2\n",
           filter < NUM_HB ? "hb" : "aa", filter < NUM_HB ? filter : 0, pruned_count[filter], mean,
           power);
    if (fabs(mean) > max_offset || power > max_power) result = 1;
  }
  return result;
}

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
  int index = k <= AA_CENTRE ? k : AA_TAPS - 1 - k;
  return aa_half[set][AA_CENTRE - index];
}

/* Rows lose their bits below drop, and a constant gives back their mean.
   value is the row multiplier after the sign (x, or -x - 1 for a negative
   digit) and mean the expected dropped value, both at the row's weight. */
static int64_t row_loss(int64_t value, int place, int drop, int64_t mean) {
  int64_t low = (value * ((int64_t)1 << place)) & (((int64_t)1 << drop) - 1);
  return mean - low;
}

/* halfband rows: one per canonical signed digit of each pair */
static int64_t hb_pruning(int stage, const int64_t *x) {
  int taps = hb_taps[stage];
  int centre = (taps - 1) / 2;
  int drop = hb_frac[stage] - GUARD;
  int64_t total = 0;
  for (int pair = 0; pair <= (centre + 1) / 2; pair++) {
    int k = pair < (centre + 1) / 2 ? 2 * pair : centre;
    int64_t coef = hb_half[stage][k];
    int64_t pre = k == centre ? x[k] : x[k] + x[taps - 1 - k];
    for (int place = 0; coef != 0; place++) {
      int digit = (coef & 1) ? 2 - (int)(coef & 3) : 0;
      coef = (coef - digit) >> 1;
      if (digit == 0 || place >= drop) continue;
      int64_t mean = (((int64_t)1 << drop) - ((int64_t)1 << place)) >> 1;
      total += row_loss(digit > 0 ? pre : -pre - 1, place, drop, mean);
    }
  }
  return total;
}

/* anti-alias rows: radix-4 booth digits of each pair's coefficient */
static int64_t aa_pruning(int set, const int64_t *x) {
  int drop = AA_FRAC - GUARD;
  int64_t total = 0;
  for (int k = 0; k <= AA_CENTRE; k++) {
    int64_t coef = aa_half[set][AA_CENTRE - k];
    int64_t pre = k == AA_CENTRE ? x[k] : x[k] + x[AA_TAPS - 1 - k];
    int bits = aa_bits[k];
    for (int row = 0; row < (bits + 1) / 2; row++) {
      int b[3];
      for (int j = 0; j < 3; j++) {
        int index = 2 * row - 1 + j;
        if (index >= bits) index = bits - 1;
        b[j] = index < 0 ? 0 : (int)((coef >> index) & 1);
      }
      int digit = b[0] + b[1] - 2 * b[2];
      int place = 2 * row;
      if (digit == 0 || place >= drop) continue;
      int64_t magnitude = (digit == 2 || digit == -2) ? 2 * pre : pre;
      int64_t half = (int64_t)1 << (drop - 1);
      int64_t mean = digit == 2    ? half - ((int64_t)1 << place)
                     : digit == -2 ? half
                                   : (((int64_t)1 << drop) - ((int64_t)1 << place)) >> 1;
      total += row_loss(digit > 0 ? magnitude : -magnitude - 1, place, drop, mean);
    }
  }
  return total;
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
  memset(pruned_sum, 0, sizeof(pruned_sum));
  memset(pruned_squares, 0, sizeof(pruned_squares));
  memset(pruned_count, 0, sizeof(pruned_count));
}

int chflt_model_set_of(int sps) {
  int set = 0;
  for (int k = 0; k < NUM_SETS - 1; k++) {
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
    int64_t pruned_i = hb_pruning(stage, s->line[0]);
    int64_t pruned_q = hb_pruning(stage, s->line[1]);
    pruned_note(stage, pruned_i, hb_frac[stage]);
    pruned_note(stage, pruned_q, hb_frac[stage]);
    acc_i += pruned_i;
    acc_q += pruned_q;
    i = round_sat(acc_i, hb_frac[stage]);
    q = round_sat(acc_q, hb_frac[stage]);
  }

  stage_t *a = &c->aa;
  shift_in(a, AA_TAPS, (hdr >> 1) & 1, i, q);
  int64_t acc_i = 0, acc_q = 0;
  for (int k = 0; k < AA_TAPS; k++) {
    acc_i += aa_coef(c->set, k) * a->line[0][k];
    acc_q += aa_coef(c->set, k) * a->line[1][k];
  }
  int64_t pruned_i = aa_pruning(c->set, a->line[0]);
  int64_t pruned_q = aa_pruning(c->set, a->line[1]);
  pruned_note(NUM_HB, pruned_i, AA_FRAC);
  pruned_note(NUM_HB, pruned_q, AA_FRAC);
  acc_i += pruned_i;
  acc_q += pruned_q;
  *out_hdr = hdr;
  *out_i = (int)round_sat(acc_i, AA_FRAC);
  *out_q = (int)round_sat(acc_q, AA_FRAC);
  return 1;
}

/* frequency response checks of measured impulse responses */
static double measured[AA_TAPS];
static double hb_measured[HB_RESP_LEN];

void chflt_resp_tap(int k, double value) {
  if (k >= 0 && k < AA_TAPS) measured[k] = value;
}

void chflt_hb_resp_tap(int k, double value) {
  if (k >= 0 && k < HB_RESP_LEN) hb_measured[k] = value;
}

static double response(const double *h, int len, double f) {
  double re = 0.0, im = 0.0;
  for (int k = 0; k < len; k++) {
    re += h[k] * cos(2.0 * M_PI * f * k);
    im -= h[k] * sin(2.0 * M_PI * f * k);
  }
  return sqrt(re * re + im * im);
}

static double peak_ripple(const double *h, int len, double pass) {
  double ripple = 0.0;
  for (int n = 0; n <= 1000; n++) {
    double d = fabs(response(h, len, pass * n / 1000.0) - 1.0);
    if (d > ripple) ripple = d;
  }
  return ripple;
}

static double peak_db(const double *h, int len, double lo, double hi) {
  double worst = 0.0;
  for (int n = 0; n <= 1000; n++) {
    double r = response(h, len, lo + (hi - lo) * n / 1000.0);
    if (r > worst) worst = r;
  }
  return 20.0 * log10(worst + 1e-12);
}

/* returns 0 when an anti-alias set meets its pass and stop bands */
int chflt_resp_check(int set, double max_ripple, double min_stop_db) {
  double lo = aa_sps_edge[set], hi = aa_sps_edge[set + 1];
  double pass = set == 0 ? 0.5 : pass_rs / lo;
  double stop = set == 0 ? 0.5 : stop_rs / hi;
  double ripple = peak_ripple(measured, AA_TAPS, pass);
  double stop_db = set == 0 ? -999.0 : peak_db(measured, AA_TAPS, stop, 0.5);
  printf("set %d sps %.2f-%.2f pass to %.4f ripple %.5f stop from %.4f peak %.1f dB\n", set, lo,
         hi, pass, ripple, stop, stop_db);
  if (ripple > max_ripple) return 1;
  if (set != 0 && stop_db > -min_stop_db) return 2;
  return 0;
}

/* returns 0 when the cascade of hb halfbands, measured at its input rate,
   meets the pass band of HB3 and rejects every band that folds onto it */
int chflt_hb_resp_check(int hb, double max_ripple, double min_stop_db) {
  int ratio = 1 << hb;
  double pass = pass_rs / sps_min / ratio;
  double ripple = peak_ripple(hb_measured, HB_RESP_LEN, pass);
  double worst = -999.0;
  for (int k = 1; k <= ratio / 2; k++) {
    double lo = (double)k / ratio - pass;
    double hi = (double)k / ratio + pass;
    if (hi > 0.5) hi = 0.5;
    double db = peak_db(hb_measured, HB_RESP_LEN, lo, hi);
    if (db > worst) worst = db;
  }
  printf("hb %d pass to %.5f ripple %.5f alias peak %.1f dB\n", hb, pass, ripple, worst);
  if (ripple > max_ripple) return 1;
  if (worst > -min_stop_db) return 2;
  return 0;
}

#ifdef __cplusplus
}
#endif
