#ifndef MCD_MODEL_H
#define MCD_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MCD_M_FS 400e6
#define MCD_M_MAX_CH 32
#define MCD_M_MAX_STEPS 8

#define MCD_M_MOD_BPSK 0
#define MCD_M_MOD_QPSK 1
#define MCD_M_MOD_8PSK 2

/* register values of one channel, as written over apb */
typedef struct {
  uint32_t freq;
  uint32_t decim;
  uint32_t mode;
  uint32_t loop;
  uint32_t sync;
  uint32_t eq;
  uint32_t agc;
} mcd_regs_t;

/* decoded fields */
typedef struct {
  uint32_t freq;
  int cic_r;
  int hb;
  uint32_t sps_q16;
  int mod;
  int rolloff;
  int lane;
  int sync_en;
  int sync_t;
  int off;
  int car_acq;
  int car_trk;
  int tim_acq;
  int tim_trk;
  int gear;
  uint32_t sync;
  int cma_mu;
  int lms_mu;
  int freeze;
  int agc_target;
  int agc_rate;
} mcd_cfg_t;

void mcd_cfg_decode(const mcd_regs_t *regs, mcd_cfg_t *cfg);
void mcd_regs_reset(mcd_regs_t *regs);
int mcd_bits_per_symbol(int mod);
double mcd_cfg_sps(const mcd_cfg_t *cfg);
double mcd_cfg_symrate(const mcd_cfg_t *cfg, double fs);

/* admission, as in the interface specification */
typedef struct {
  int num_channels;
  int num_lanes;
  int enabled[MCD_M_MAX_CH];
  int lane[MCD_M_MAX_CH];
  int cic_r[MCD_M_MAX_CH];
  mcd_cfg_t committed[MCD_M_MAX_CH];
} mcd_adm_t;

#define MCD_M_REFUSE_NONE 0
#define MCD_M_REFUSE_LOAD 1
#define MCD_M_REFUSE_SPACING 2
#define MCD_M_REFUSE_RANGE 3
#define MCD_M_REFUSE_BUSY 4
#define MCD_M_REFUSE_OVERLAP 5

#define MCD_M_COMMIT_REFUSED 0
#define MCD_M_COMMIT_FLUSH 1
#define MCD_M_COMMIT_HITLESS 2
#define MCD_M_COMMIT_OFF 3
#define MCD_M_COMMIT_MOVE 4

void mcd_adm_init(mcd_adm_t *adm, int num_channels, int num_lanes);
int mcd_adm_commit(mcd_adm_t *adm, int ch, const mcd_regs_t *shadow, int busy, int *reason);
uint32_t mcd_adm_load(const mcd_adm_t *adm, int lane);
int mcd_hitless(const mcd_cfg_t *old_cfg, const mcd_cfg_t *new_cfg);
int mcd_sync_overlap(uint32_t sync);

/* band generator */
typedef struct {
  int mod;
  double symrate;
  double rolloff;
  double fc;
  double cfo;
  double ppm;
  double phase0;
  double delay;
  double power_db;
  double esn0_db;
  double pn_std;
  int num_steps;
  int64_t step_idx[MCD_M_MAX_STEPS];
  double step_hz[MCD_M_MAX_STEPS];
  int sync_en;
  uint32_t sync;
  int frame;
  int plant_pos;
  int64_t plant_from;
  int64_t plant_to;
  uint64_t seed;
  int num_jumps;
  int64_t jump_idx[MCD_M_MAX_STEPS];
  double jump_rad[MCD_M_MAX_STEPS];
  int num_gates;
  int64_t gate_idx[MCD_M_MAX_STEPS];
  int num_omits;
  int64_t omit_from[MCD_M_MAX_STEPS];
  int64_t omit_to[MCD_M_MAX_STEPS];
  int span; /* half-length of the pulse in symbols, 10 when 0 */
} mcd_gen_ch_t;

typedef struct mcd_gen mcd_gen_t;

mcd_gen_t *mcd_gen_new(double fs, double floor_db, uint64_t seed);
void mcd_gen_free(mcd_gen_t *gen);
int mcd_gen_add(mcd_gen_t *gen, const mcd_gen_ch_t *ch);
int mcd_gen_layout(mcd_gen_t *gen, int ch, const mcd_gen_ch_t *layout);
void mcd_gen_next(mcd_gen_t *gen, int16_t *i, int16_t *q, int *ovr);
int mcd_gen_label(mcd_gen_t *gen, int ch, int64_t k);
int mcd_gen_clip_count(mcd_gen_t *gen);
double mcd_gen_isi_db(double rolloff, int span);
void mcd_label_point(int mod, int label, double *re, double *im);

/* one output symbol of a channel */
typedef struct {
  int epoch;
  int lock;
  int carlock;
  int restart;
  int track;
  int llr[3];
  uint32_t tdata;
  uint32_t tuser;
  double yi;
  double yq;
} mcd_sym_t;

/* per-channel demodulator, fixed-point or double precision */
typedef struct mcd_chain mcd_chain_t;

#define MCD_M_KIND_FIXED 0
#define MCD_M_KIND_DOUBLE 1

mcd_chain_t *mcd_chain_new(int kind);
void mcd_chain_free(mcd_chain_t *chain);
void mcd_chain_token(mcd_chain_t *chain, int flush, int restart, int tok, const mcd_cfg_t *cfg,
                     int epoch);
void mcd_chain_gate(mcd_chain_t *chain, int gated);
int mcd_chain_sample(mcd_chain_t *chain, int32_t i, int32_t q, mcd_sym_t *out, int max_out);
double mcd_chain_mer_db(const mcd_chain_t *chain);
int mcd_chain_mer_reg(const mcd_chain_t *chain);
double mcd_chain_tim_offset_ppm(const mcd_chain_t *chain);
void mcd_chain_trace(FILE *fd);

/* acquisition record of a chain since its creation */
typedef struct {
  int est_dropped;
  int est_discarded;
  double first_freq;
  int slips;
} mcd_acq_t;

void mcd_chain_acq(const mcd_chain_t *chain, mcd_acq_t *acq);
int mcd_chain_est_symbol(const mcd_cfg_t *cfg);
int mcd_chain_gdelay(const mcd_cfg_t *cfg);

#define MCD_M_STAGE_CHFLT 0
#define MCD_M_STAGE_TIM 1
#define MCD_M_STAGE_MF 2
#define MCD_M_STAGE_EQ 3
#define MCD_M_STAGE_CAR 4
#define MCD_M_STAGE_AGC 5

int mcd_chain_stage(mcd_chain_t *chain, int stage, int hdr, double re, double im, int *out_hdr,
                    double *out_re, double *out_im);

/* input correction */
typedef struct {
  int16_t dc_i;
  int16_t dc_q;
  int16_t gain;
  int16_t phase;
} mcd_ic_t;

void mcd_ic_apply(const mcd_ic_t *ic, int16_t i, int16_t q, int32_t *oi, int32_t *oq);

#ifdef __cplusplus
}
#endif

#endif
