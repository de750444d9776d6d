#ifndef MCD_CHAIN_H
#define MCD_CHAIN_H

#include <stdint.h>

#include "mcd_model.h"

/* lane item; a fixed-point chain keeps exact integers in re and im */
typedef struct {
  int tok;
  int flush;
  int restart;
  int ontime;
  int epoch;
  double re;
  double im;
  double mf_re;
  double mf_im;
} mcd_item_t;

#define DDC_HIST 320

typedef struct {
  uint32_t acc;
  uint32_t step;
  int cic_r;
  int phase;
  int epoch;
  int pend_tok;
  int64_t integ_i[5];
  int64_t integ_q[5];
  int64_t comb_i[5];
  int64_t comb_q[5];
  double hist_re[DDC_HIST];
  double hist_im[DDC_HIST];
  int hist_pos;
} ddc_state_t;

#define HB_LINE 27
#define AA_TAPS 33

typedef struct {
  int hb;
  int aa_set;
  double line_re[4][HB_LINE];
  double line_im[4][HB_LINE];
  double aa_re[AA_TAPS];
  double aa_im[AA_TAPS];
  int64_t count[4];
  int pend_tok[4];
  int pend_flush[4];
  int pend_restart[4];
} chflt_state_t;

typedef struct {
  uint32_t sps;
  int code_acq;
  int code_trk;
  int narrow;
  double n30, l30, h30, n24;
  double pos;
  double x_re[3];
  double x_im[3];
  int next_ontime;
  double step;
  double integ;
  double integ_sum;
  double power;
  int count;
  double y_re[3], y_im[3];
  double edge_re, edge_im;
  double m_re[2], m_im[2];
  double medge_re, medge_im;
  double n_re, n_im;
  int epoch_out;
  int pend_tok;
} tim_state_t;

typedef struct {
  double coef[33];
  double acq_coef[33];
  int wide;
  int acquiring;
  double line_re[33];
  double line_im[33];
  uint32_t phase;
  uint32_t word;
  double dphase;
  double dword;
  int sym;
  int rcnt;
  int step_armed;
  int step_count;
  double step_value;
  int load_pending;
  int load_sym;
  int load_rcnt;
  double load_value;
  int load_acq;
  int dropped;
  int discarded;
} mf_state_t;

#define CAR_LAGS 5

#define EQ_TAPS 11
#define EQ_WIN 9

typedef struct {
  int target;
  int rate;
  int cma;
  int lms;
  int freeze;
  int seed_bin;
  double gain;
  double agc_err;
  int64_t sym;
  double line_re[EQ_TAPS + EQ_WIN];
  double line_im[EQ_TAPS + EQ_WIN];
  double w_re[EQ_TAPS];
  double w_im[EQ_TAPS];
  double cma_re[4], cma_im[4];
  double fb_re[4], fb_im[4];
  int fb_track[4];
  int fb_tag[4];
  int fb_rcnt[4];
  int rcnt;
} eq_state_t;

typedef struct {
  int mod;
  uint32_t loop;
  int sync_en;
  int sync_t;
  uint32_t sync;
  int pend_tok, pend_flush, pend_restart;
  int epoch;
  int rcnt;
  int droop_gain;
  int droop_term;

  /* loop */
  uint32_t phase;
  int64_t freq;
  double dphase;
  double dfreq;
  int64_t sym;

  /* gear shift */
  int code;
  int track;
  int ref_valid;
  double ref_freq;

  /* acquisition, lock, estimate */
  int count;
  int run;
  int carlock;
  int agree;
  int miss;
  int coh;
  int low;
  double copy;
  double est;
  int reject;
  int incoherent;

  /* coherent sums over the long and short windows */
  int sum_c, sum_s;
  int short_c, short_s;

  /* correlator and frame flywheel */
  int trusted;
  int fill;
  int seen;
  int aged;
  int prev;
  int prev_rot;
  int frame;
  int period;
  int since;
  int misses;
  int hist[32];

  /* slip detector */
  int octant;
  int octant_valid;
  int turn;
  int slip_run;
  int slip_sign;
  int windows;
  int owed, owed_up, owed_down;

  /* estimator */
  double last_angle;
  double ontime_angle[16];
  double lag_re, lag_im;
  double pow_re[CAR_LAGS], pow_im[CAR_LAGS];
  double angle_lag;
  double angle_pow[CAR_LAGS];

  /* record */
  int est_sent;
  double first_word;
  int slips;
} car_state_t;

typedef struct {
  int mod;
  int64_t sr;
  int64_t sp;
  double dsr, dsp;
  int count;
  int sm, se;
  double dscale;
  int mer_valid;
  int mer_reg;
  double mer_db;
} demap_state_t;

struct mcd_chain {
  int kind;
  int gated;
  int epoch;
  mcd_cfg_t committed;
  int tok_valid, tok_flush, tok_restart, tok_tok, tok_epoch;
  int64_t ctl_mf_fstep;
  int ctl_mf_gdelay;
  ddc_state_t ddc;
  int gain_r;
  chflt_state_t chflt;
  tim_state_t tim;
  mf_state_t mf;
  eq_state_t eq;
  car_state_t car;
  demap_state_t demap;
};

#endif
