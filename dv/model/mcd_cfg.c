#include <stdlib.h>
#include <string.h>

#include "mcd_model.h"
#include "../../sw/mcd_regs.h"

void mcd_regs_reset(mcd_regs_t *regs) {
  regs->freq = 0;
  regs->decim = 0x40000108u;
  regs->mode = 0x1E001401u;
  regs->loop = 0x00408784u;
  regs->sync = 0x1ACFFC1Du;
  regs->eq = 0x000000AAu;
  regs->agc = 0x00062000u;
}

void mcd_cfg_decode(const mcd_regs_t *regs, mcd_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->freq = regs->freq;
  cfg->cic_r = regs->decim & 0x7F;
  cfg->hb = (regs->decim >> 8) & 0x7;
  cfg->sps_q16 = (regs->decim >> 12) & 0xFFFFF;
  cfg->mod = regs->mode & 0x3;
  cfg->rolloff = (regs->mode >> 8) & 0x3F;
  cfg->lane = (regs->mode >> 16) & 1;
  cfg->sync_en = (regs->mode >> 17) & 1;
  cfg->sync_t = (regs->mode >> 24) & 0x3F;
  cfg->off = (regs->mode >> 31) & 1;
  cfg->car_acq = regs->loop & 0xF;
  cfg->car_trk = (regs->loop >> 4) & 0xF;
  cfg->tim_acq = (regs->loop >> 8) & 0xF;
  cfg->tim_trk = (regs->loop >> 12) & 0xF;
  cfg->gear = (regs->loop >> 16) & 0xFF;
  cfg->sync = regs->sync;
  cfg->cma_mu = regs->eq & 0xF;
  cfg->lms_mu = (regs->eq >> 4) & 0xF;
  cfg->freeze = (regs->eq >> 8) & 1;
  cfg->agc_target = regs->agc & 0xFFFF;
  cfg->agc_rate = (regs->agc >> 16) & 0xF;
}

int mcd_bits_per_symbol(int mod) { return mod == MCD_M_MOD_BPSK ? 1 : mod == MCD_M_MOD_QPSK ? 2 : 3; }

double mcd_cfg_sps(const mcd_cfg_t *cfg) { return cfg->sps_q16 / 65536.0; }

double mcd_cfg_symrate(const mcd_cfg_t *cfg, double fs) {
  return fs / (cfg->cic_r * (double)(1 << cfg->hb) * mcd_cfg_sps(cfg));
}

void mcd_adm_init(mcd_adm_t *adm, int num_channels, int num_lanes) {
  memset(adm, 0, sizeof(*adm));
  adm->num_channels = num_channels;
  adm->num_lanes = num_lanes;
}

static uint32_t load_of(int cic_r) { return (4096u + (uint32_t)cic_r - 1u) / (uint32_t)cic_r; }

uint32_t mcd_adm_load(const mcd_adm_t *adm, int lane) {
  uint32_t sum = 0;
  for (int c = 0; c < adm->num_channels; c++) {
    if (adm->enabled[c] && adm->lane[c] == lane) sum += load_of(adm->cic_r[c]);
  }
  return sum;
}

static int field_out_of_range(const mcd_cfg_t *cfg, int num_lanes) {
  if (cfg->sync_en && (cfg->sync_t < (int)MCD_SYNC_T_MIN || cfg->sync_t > (int)MCD_SYNC_T_MAX)) return 1;
  if (cfg->cic_r < 2 || cfg->cic_r > 64) return 1;
  if (cfg->hb > 4) return 1;
  if (cfg->sps_q16 < 135301u || cfg->sps_q16 > 327680u) return 1;
  if (cfg->rolloff < 5 || cfg->rolloff > 35) return 1;
  if (cfg->mod == 3) return 1;
  if (cfg->lane >= num_lanes) return 1;
  uint64_t prod = (uint64_t)cfg->cic_r * ((uint64_t)1 << cfg->hb) * cfg->sps_q16;
  if (prod < 10ull * 65536ull || prod > 4000ull * 65536ull) return 1;
  return 0;
}

int mcd_sync_overlap(uint32_t sync) {
  int most = 0;
  for (int s = 1; s < 32; s++) {
    int span = 32 - s;
    int differ = __builtin_popcount(((sync >> s) ^ sync) & ((1u << span) - 1u));
    int agree = span - differ;
    if (agree > most) most = agree;
    if (differ > most) most = differ;
  }
  return most;
}

int mcd_hitless(const mcd_cfg_t *old_cfg, const mcd_cfg_t *new_cfg) {
  mcd_cfg_t a = *old_cfg, b = *new_cfg;
  a.freq = b.freq = 0;
  if (memcmp(&a, &b, sizeof(a)) != 0) return 0;
  int32_t df = (int32_t)(new_cfg->freq - old_cfg->freq);
  unsigned __int128 mag = (unsigned __int128)(df < 0 ? -(int64_t)df : (int64_t)df);
  unsigned __int128 lhs = mag * 100u * (unsigned)new_cfg->cic_r * (1u << new_cfg->hb) * new_cfg->sps_q16;
  unsigned __int128 rhs = (unsigned __int128)1 << 48;
  return lhs <= rhs;
}

/* returns the commit kind, reason in *reason */
int mcd_adm_commit(mcd_adm_t *adm, int ch, const mcd_regs_t *shadow, int busy, int *reason) {
  mcd_cfg_t cfg;
  mcd_cfg_decode(shadow, &cfg);
  *reason = MCD_M_REFUSE_NONE;
  if (busy) {
    *reason = MCD_M_REFUSE_BUSY;
    return MCD_M_COMMIT_REFUSED;
  }
  if (cfg.off) {
    adm->enabled[ch] = 0;
    adm->committed[ch] = cfg;
    return MCD_M_COMMIT_OFF;
  }
  if (field_out_of_range(&cfg, adm->num_lanes)) {
    *reason = MCD_M_REFUSE_RANGE;
    return MCD_M_COMMIT_REFUSED;
  }
  if (cfg.sync_en && mcd_sync_overlap(cfg.sync) >= cfg.sync_t) {
    *reason = MCD_M_REFUSE_OVERLAP;
    return MCD_M_COMMIT_REFUSED;
  }
  uint32_t w = (1u << cfg.hb) * ((cfg.sps_q16 * 31u) >> 21);
  if ((uint32_t)cfg.cic_r * w < 8u) {
    *reason = MCD_M_REFUSE_SPACING;
    return MCD_M_COMMIT_REFUSED;
  }
  uint32_t load = 0;
  for (int c = 0; c < adm->num_channels; c++) {
    if (c != ch && adm->enabled[c] && adm->lane[c] == cfg.lane) load += load_of(adm->cic_r[c]);
  }
  load += load_of(cfg.cic_r);
  if (load > 3686u) {
    *reason = MCD_M_REFUSE_LOAD;
    return MCD_M_COMMIT_REFUSED;
  }
  int kind;
  if (!adm->enabled[ch]) {
    kind = MCD_M_COMMIT_FLUSH;
  } else if (adm->lane[ch] != cfg.lane) {
    kind = MCD_M_COMMIT_MOVE;
  } else if (mcd_hitless(&adm->committed[ch], &cfg)) {
    kind = MCD_M_COMMIT_HITLESS;
  } else {
    kind = MCD_M_COMMIT_FLUSH;
  }
  adm->enabled[ch] = 1;
  adm->lane[ch] = cfg.lane;
  adm->cic_r[ch] = cfg.cic_r;
  adm->committed[ch] = cfg;
  return kind;
}

static int32_t sat16(int64_t x) { return x > 32767 ? 32767 : x < -32768 ? -32768 : (int32_t)x; }

void mcd_ic_apply(const mcd_ic_t *ic, int16_t i, int16_t q, int32_t *oi, int32_t *oq) {
  int64_t di = (int64_t)i - ic->dc_i;
  int64_t dq = (int64_t)q - ic->dc_q;
  int64_t num = 2 * dq * ic->gain + di * ic->phase + (1 << 14);
  *oi = sat16(di);
  *oq = sat16(num >> 15);
}
