#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define DM_MAX_CH 32
#define DM_BLOCK 1024
#define HDR_TOK 0x1
#define HDR_FLUSH 0x2

typedef struct {
  int mod;
  int epoch;
  uint64_t sp;
  uint64_t sr;
  int count;
  int valid;
  int sm, se;
  /* double-precision estimate of the same block */
  double dsp, dsr;
  int dcount;
  double dmer;
} dm_ctx_t;

static dm_ctx_t dm_ctx[DM_MAX_CH];
static int dm_log[64], dm_recip[64];

static int64_t dm_rnd14(int64_t v) { return (v + 8192) >> 14; }

/* symbol rounded to 14 bits */
static int64_t dm_z(int64_t y) {
  int64_t z = (y + 8) >> 4;
  return z > 8191 ? 8191 : z < -8192 ? -8192 : z;
}

void demap_model_reset(void) {
  memset(dm_ctx, 0, sizeof(dm_ctx));
  for (int f = 0; f < 64; f++) {
    dm_log[f] = (int)floor(1024.0 * log2(1.0 + (f + 0.5) / 64.0) + 0.5);
    dm_recip[f] = (int)floor(65536.0 / (64.0 + f + 0.5) + 0.5);
  }
}

static int dm_lzc(uint64_t v, int bits) {
  for (int b = bits - 1; b >= 0; b--)
    if ((v >> b) & 1) return bits - 1 - b;
  return bits;
}

static int dm_llr(int64_t d, int sm, int se) {
  int64_t w = d * sm;
  int64_t r = se == 0 ? w : (w + ((int64_t)1 << (se - 1))) >> se;
  if (r > 31) r = 31;
  if (r < -31) r = -31;
  return (int)r & 63;
}

/* one symbol item; returns the packed llrs, and the mer when a block ends */
int demap_model_item(int hdr, int yi_in, int yq_in, int ctl_mod, int *mer_vld, int *mer,
                     double *dmer) {
  int ch = (hdr >> 8) & 31;
  dm_ctx_t *c = &dm_ctx[ch];
  if (hdr & HDR_TOK) {
    c->mod = ctl_mod & 3;
    c->epoch = (hdr >> 4) & 15;
  }
  if (hdr & HDR_FLUSH) {
    c->sp = c->sr = 0;
    c->count = 0;
    c->valid = 0;
    c->dsp = c->dsr = 0;
    c->dcount = 0;
  }
  int64_t y_i = ((yi_in & 0x3FFFF) ^ 0x20000) - 0x20000;
  int64_t y_q = ((yq_in & 0x3FFFF) ^ 0x20000) - 0x20000;
  int64_t yi = dm_z(y_i), yq = dm_z(y_q);
  int mod = c->mod;

  /* decision and projection */
  int64_t ai = yi < 0 ? -yi : yi, aq = yq < 0 ? -yq : yq;
  int near_i = (aq << 7) <= 53 * ai, near_q = (ai << 7) <= 53 * aq;
  int64_t diag = ((ai + aq) * 11585 + 8192) >> 14;
  int64_t r;
  if (mod == 0) r = ai;
  else if (mod == 1) r = diag;
  else if (near_i) r = ai;
  else if (near_q) r = aq;
  else r = diag;

  /* scale of this symbol */
  int sm = c->valid ? c->sm : 512, se = c->valid ? c->se : 14;

  /* distance differences */
  int64_t d0, d1 = 0, d2 = 0;
  if (mod == 0) {
    d0 = dm_rnd14(32768 * yi);
  } else if (mod == 1) {
    d0 = dm_rnd14(23170 * yi);
    d1 = dm_rnd14(23170 * yq);
  } else {
    int64_t ui = (15137 * yi - 6270 * yq + 8192) >> 14;
    int64_t uq = (6270 * yi + 15137 * yq + 8192) >> 14;
    int64_t aui = ui < 0 ? -ui : ui, auq = uq < 0 ? -uq : uq;
    d0 = dm_rnd14(8867 * (aui - auq));
    d1 = dm_rnd14(auq >= aui ? 12540 * ui : 21407 * ui - (ui >= 0 ? 1 : -1) * 8867 * auq);
    d2 = dm_rnd14(aui >= auq ? 12540 * uq : 21407 * uq - (uq >= 0 ? 1 : -1) * 8867 * aui);
  }
  int l0 = dm_llr(d0, sm, se);
  int l1 = mod == 0 ? 0 : dm_llr(d1, sm, se);
  int l2 = mod <= 1 ? 0 : dm_llr(d2, sm, se);

  /* double-precision estimate with exact decisions */
  {
    int m = mod == 0 ? 2 : mod == 1 ? 4 : 8;
    double off = mod == 1 ? M_PI / 4 : 0.0;
    double ang = atan2((double)y_q, (double)y_i) - off;
    double k = floor(ang / (2 * M_PI / m) + 0.5);
    double pa = off + k * 2 * M_PI / m;
    c->dsr += y_i * cos(pa) + y_q * sin(pa);
    c->dsp += (double)y_i * y_i + (double)y_q * y_q;
    c->dcount++;
  }

  /* block sums */
  *mer_vld = 0;
  c->sp += (uint64_t)(yi * yi + yq * yq);
  c->sr += (uint64_t)r;
  if (c->count == DM_BLOCK - 1) {
    uint64_t sr = c->sr & ((1u << 24) - 1);
    uint64_t sp = c->sp & (((uint64_t)1 << 38) - 1);
    uint64_t psig = (uint64_t)(((unsigned __int128)sr * sr) >> 10);
    int64_t perr_raw = (int64_t)sp - (int64_t)psig;
    uint64_t perr = perr_raw < 1 ? 1 : (uint64_t)perr_raw;
    int ze = dm_lzc(perr, 38), zs = dm_lzc(psig, 38), zr = dm_lzc(sr, 24);
    int fe = (int)(((perr << ze) >> 31) & 63);
    int fs = (int)(((psig << zs) >> 31) & 63);
    int q = (int)(((sr << zr) >> 14) & 1023);
    /* mer */
    int lsig = 1024 * (37 - zs) + dm_log[fs];
    int lerr = 1024 * (37 - ze) + dm_log[fe];
    int64_t merv = ((int64_t)(lsig - lerr) * 3083 + 2048) >> 12;
    if (psig == 0 || merv < 0) merv = 0;
    if (merv > 65535) merv = 65535;
    *mer_vld = 1;
    *mer = (int)merv;
    /* scale */
    int p = q * dm_recip[fe];
    int nsm, nse;
    if (p >> 19) {
      nsm = (p >> 10) & 1023;
      nse = 22 - ze + zr;
    } else {
      nsm = (p >> 9) & 1023;
      nse = 23 - ze + zr;
    }
    if (sr == 0) {
      nsm = 0;
      nse = 0;
    } else if (nse < 0) {
      nsm = 1023;
      nse = 0;
    } else if (nse > 63) {
      nse = 63;
    }
    c->sm = nsm;
    c->se = nse;
    c->valid = 1;
    c->sp = c->sr = 0;
    c->count = 0;
    double dp = c->dsr * c->dsr / c->dcount;
    *dmer = 10.0 * log10(dp / (c->dsp - dp));
    c->dsp = c->dsr = 0;
    c->dcount = 0;
  } else {
    c->count++;
  }
  return l0 | (l1 << 6) | (l2 << 12);
}

#ifdef __cplusplus
}
#endif
