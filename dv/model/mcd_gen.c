#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mcd_model.h"
#include "mcd_rng.h"

#define GEN_SPAN 10
#define GEN_SPAN_MAX 120
#define GEN_OVERSAMPLE 512
#define GEN_RING 256

typedef struct {
  mcd_gen_ch_t par;
  mcd_rng_t rng;
  int span;
  int table_len;
  double *table;
  double samples_per_symbol;
  double amplitude;
  double noise_std;
  double phase;
  double freq;
  int next_step;
  int next_jump;
  int next_gate;
  int carrier_on;
  int64_t next_symbol;
  double ring_re[GEN_RING];
  double ring_im[GEN_RING];
  double noise_re[GEN_RING];
  double noise_im[GEN_RING];
  uint8_t *labels;
  int64_t labels_cap;
} gen_ch_t;

struct mcd_gen {
  double fs;
  double floor_std;
  mcd_rng_t rng;
  int num_ch;
  gen_ch_t *ch[MCD_M_MAX_CH];
  int64_t n;
  int clips;
};

static const int psk8_k_of_label[8] = {0, 1, 3, 2, 7, 6, 4, 5};

void mcd_label_point(int mod, int label, double *re, double *im) {
  if (mod == MCD_M_MOD_BPSK) {
    *re = (label & 1) ? -1.0 : 1.0;
    *im = 0.0;
  } else if (mod == MCD_M_MOD_QPSK) {
    *re = ((label & 1) ? -1.0 : 1.0) * M_SQRT1_2;
    *im = ((label & 2) ? -1.0 : 1.0) * M_SQRT1_2;
  } else {
    double a = psk8_k_of_label[label & 7] * M_PI / 4.0;
    *re = cos(a);
    *im = sin(a);
  }
}

static double rrc(double t, double alpha) {
  if (fabs(t) < 1e-9) return 1.0 - alpha + 4.0 * alpha / M_PI;
  if (fabs(fabs(t) - 1.0 / (4.0 * alpha)) < 1e-9) {
    return alpha / M_SQRT2 *
           ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * alpha)) +
            (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * alpha)));
  }
  double num = sin(M_PI * t * (1.0 - alpha)) + 4.0 * alpha * t * cos(M_PI * t * (1.0 + alpha));
  double den = M_PI * t * (1.0 - 16.0 * alpha * alpha * t * t);
  return num / den;
}

mcd_gen_t *mcd_gen_new(double fs, double floor_db, uint64_t seed) {
  mcd_gen_t *gen = (mcd_gen_t *)calloc(1, sizeof(*gen));
  gen->fs = fs;
  gen->floor_std = (floor_db < 0.0 && floor_db > -250.0) ? 32767.0 * pow(10.0, floor_db / 20.0) / M_SQRT2 : 0.0;
  mcd_rng_seed(&gen->rng, seed ^ 0x6D63645F67656E00ull);
  return gen;
}

void mcd_gen_free(mcd_gen_t *gen) {
  if (!gen) return;
  for (int c = 0; c < gen->num_ch; c++) {
    free(gen->ch[c]->labels);
    free(gen->ch[c]->table);
    free(gen->ch[c]);
  }
  free(gen);
}

int mcd_gen_add(mcd_gen_t *gen, const mcd_gen_ch_t *par) {
  if (gen->num_ch >= MCD_M_MAX_CH || par->span > GEN_SPAN_MAX) return -1;
  gen_ch_t *c = (gen_ch_t *)calloc(1, sizeof(*c));
  c->par = *par;
  mcd_rng_seed(&c->rng, par->seed);
  c->span = par->span > 0 ? par->span : GEN_SPAN;
  c->table_len = 2 * c->span * GEN_OVERSAMPLE + 2;
  c->table = (double *)malloc((size_t)c->table_len * sizeof(double));
  for (int i = 0; i < c->table_len; i++) {
    c->table[i] = rrc((double)(i - c->span * GEN_OVERSAMPLE) / GEN_OVERSAMPLE, par->rolloff);
  }
  c->samples_per_symbol = gen->fs / par->symrate;
  c->amplitude = 32767.0 * pow(10.0, par->power_db / 20.0);
  c->noise_std = par->esn0_db < 200.0 ? sqrt(0.5 * pow(10.0, -par->esn0_db / 10.0)) : 0.0;
  c->phase = par->phase0;
  c->freq = par->fc + par->cfo;
  c->next_symbol = 0;
  c->carrier_on = 1;
  c->labels_cap = 4096;
  c->labels = (uint8_t *)calloc((size_t)c->labels_cap, 1);
  gen->ch[gen->num_ch] = c;
  return gen->num_ch++;
}

/* frame length, planted copy and omitted words of a channel that has not drawn a symbol yet */
int mcd_gen_layout(mcd_gen_t *gen, int ch, const mcd_gen_ch_t *layout) {
  if (ch < 0 || ch >= gen->num_ch || gen->ch[ch]->next_symbol > 0) return -1;
  mcd_gen_ch_t *par = &gen->ch[ch]->par;
  par->frame = layout->frame;
  par->plant_pos = layout->plant_pos;
  par->plant_from = layout->plant_from;
  par->plant_to = layout->plant_to;
  par->num_omits = layout->num_omits;
  memcpy(par->omit_from, layout->omit_from, sizeof(par->omit_from));
  memcpy(par->omit_to, layout->omit_to, sizeof(par->omit_to));
  return 0;
}

static int gen_sync_label(int mod, int bit) {
  if (!bit) return 0;
  return mod == MCD_M_MOD_BPSK ? 1 : mod == MCD_M_MOD_QPSK ? 3 : 6;
}

/* a frame that starts inside an omitted range carries random data in place of the word */
static int gen_omitted(const gen_ch_t *c, int64_t start) {
  for (int k = 0; k < c->par.num_omits; k++)
    if (start >= c->par.omit_from[k] && start < c->par.omit_to[k]) return 1;
  return 0;
}

/* a planted copy is the word under the rotation pi, which is the word with every bit inverted */
static int gen_draw_label(gen_ch_t *c, int64_t k) {
  int bits = mcd_bits_per_symbol(c->par.mod);
  if (c->par.sync_en && c->par.frame > 32) {
    int64_t pos = k % c->par.frame;
    int64_t planted = pos - c->par.plant_pos;
    if (pos < 32 && !gen_omitted(c, k - pos)) return gen_sync_label(c->par.mod, (c->par.sync >> (31 - pos)) & 1);
    if (c->par.plant_pos >= 32 && planted >= 0 && planted < 32 && k >= c->par.plant_from && k < c->par.plant_to)
      return gen_sync_label(c->par.mod, !((c->par.sync >> (31 - planted)) & 1));
  }
  return (int)mcd_rng_below(&c->rng, 1u << bits);
}

/* draw symbols up to index k; noise rides each symbol before shaping, so it is white
   inside the channel band and leaves the neighbours untouched */
static void gen_fill(gen_ch_t *c, int64_t k) {
  while (c->next_symbol <= k) {
    int64_t s = c->next_symbol++;
    int label = gen_draw_label(c, s);
    if (s >= c->labels_cap) {
      c->labels_cap *= 2;
      c->labels = (uint8_t *)realloc(c->labels, (size_t)c->labels_cap);
    }
    c->labels[s] = (uint8_t)label;
    double re, im;
    mcd_label_point(c->par.mod, label, &re, &im);
    double nr = 0.0, ni = 0.0;
    if (c->noise_std > 0.0) {
      nr = c->noise_std * mcd_rng_gauss(&c->rng);
      ni = c->noise_std * mcd_rng_gauss(&c->rng);
    }
    /* a gated carrier shapes its noise apart, so the noise goes on while the carrier is off */
    if (c->par.num_gates > 0) {
      c->noise_re[s % GEN_RING] = nr;
      c->noise_im[s % GEN_RING] = ni;
    } else {
      re += nr;
      im += ni;
    }
    c->ring_re[s % GEN_RING] = re;
    c->ring_im[s % GEN_RING] = im;
  }
}

static void gen_channel(gen_ch_t *c, int64_t n, double fs, double *out_re, double *out_im) {
  double u = ((double)n - c->par.delay) * (1.0 + c->par.ppm * 1e-6) / c->samples_per_symbol;
  int64_t k_hi = (int64_t)floor(u + c->span);
  int64_t k_lo = (int64_t)ceil(u - c->span);
  if (k_hi < 0) {
    *out_re = *out_im = 0.0;
    return;
  }
  if (k_lo < 0) k_lo = 0;
  gen_fill(c, k_hi);
  double sr = 0.0, si = 0.0, wr = 0.0, wi = 0.0;
  for (int64_t k = k_lo; k <= k_hi; k++) {
    double x = (u - (double)k + c->span) * GEN_OVERSAMPLE;
    int idx = (int)floor(x);
    if (idx < 0 || idx >= c->table_len - 1) continue;
    double f = x - idx;
    double h = c->table[idx] + f * (c->table[idx + 1] - c->table[idx]);
    sr += h * c->ring_re[k % GEN_RING];
    si += h * c->ring_im[k % GEN_RING];
    wr += h * c->noise_re[k % GEN_RING];
    wi += h * c->noise_im[k % GEN_RING];
  }

  /* carrier switched off and on at the gate indices */
  while (c->next_gate < c->par.num_gates && c->par.gate_idx[c->next_gate] <= n) {
    c->carrier_on = !c->carrier_on;
    c->next_gate++;
  }
  if (c->par.num_gates > 0) {
    if (!c->carrier_on) sr = si = 0.0;
    sr += wr;
    si += wi;
  }

  while (c->next_step < c->par.num_steps && c->par.step_idx[c->next_step] <= n) {
    c->freq += c->par.step_hz[c->next_step];
    c->next_step++;
  }
  while (c->next_jump < c->par.num_jumps && c->par.jump_idx[c->next_jump] <= n) {
    c->phase += c->par.jump_rad[c->next_jump];
    c->next_jump++;
  }
  double cr = cos(c->phase), ci = sin(c->phase);
  *out_re = c->amplitude * (sr * cr - si * ci);
  *out_im = c->amplitude * (sr * ci + si * cr);
  c->phase += 2.0 * M_PI * c->freq / fs;
  if (c->par.pn_std > 0.0) c->phase += c->par.pn_std * mcd_rng_gauss(&c->rng);
  c->phase = fmod(c->phase, 2.0 * M_PI);
}

static int16_t gen_quantize(double x, int *clip) {
  double r = floor(x + 0.5);
  if (r > 32767.0) {
    *clip = 1;
    return 32767;
  }
  if (r < -32768.0) {
    *clip = 1;
    return -32768;
  }
  return (int16_t)r;
}

void mcd_gen_next(mcd_gen_t *gen, int16_t *i, int16_t *q, int *ovr) {
  double re = 0.0, im = 0.0;
  for (int c = 0; c < gen->num_ch; c++) {
    double cr, ci;
    gen_channel(gen->ch[c], gen->n, gen->fs, &cr, &ci);
    re += cr;
    im += ci;
  }
  if (gen->floor_std > 0.0) {
    re += gen->floor_std * mcd_rng_gauss(&gen->rng);
    im += gen->floor_std * mcd_rng_gauss(&gen->rng);
  }
  int clip = 0;
  *i = gen_quantize(re, &clip);
  *q = gen_quantize(im, &clip);
  *ovr = clip;
  gen->clips += clip;
  gen->n++;
}

int mcd_gen_label(mcd_gen_t *gen, int ch, int64_t k) {
  if (ch < 0 || ch >= gen->num_ch || k < 0) return -1;
  gen_ch_t *c = gen->ch[ch];
  if (k >= c->next_symbol) return -1;
  return c->labels[k];
}

int mcd_gen_clip_count(mcd_gen_t *gen) { return gen->clips; }

/* isi of a pulse cut at span symbols against the ideal matched filter, in dB of the main tap */
double mcd_gen_isi_db(double rolloff, int span) {
  const int steps = 64, reach = 400;
  double main = 0.0, isi = 0.0;
  for (int k = -(span + reach); k <= span + reach; k++) {
    double g = 0.0;
    for (int i = -span * steps; i <= span * steps; i++) {
      double t = (double)i / steps;
      double w = i == -span * steps || i == span * steps ? 0.5 : 1.0;
      g += w * rrc(t, rolloff) * rrc(t - k, rolloff);
    }
    g /= steps;
    if (k == 0)
      main = g * g;
    else
      isi += g * g;
  }
  return 10.0 * log10(isi / main);
}
