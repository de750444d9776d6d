#include <limits.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mcd_chain.h"
#include "mcd_model.h"
#include "../../sw/mcd_regs.h"
#include "mcd_rng.h"

/* bench operations, run in order by the apb sequencer */
#define OP_WRITE 0
#define OP_WAIT 1
#define OP_READ_CMT 2
#define OP_CHECK 3
#define OP_RESET 4
#define OP_RUN 5
#define OP_DRAIN 6
#define OP_READ_MER 7
#define OP_READ_ZERO 8
#define OP_RUN_TO 9
#define OP_WRITE_STRB 10
#define OP_READ_ERR 11
#define OP_WRITE_ERR 12
#define OP_REPORT 13
#define OP_READ_OVR 14
#define OP_CHECK_ADM 15
#define OP_CHECK_LOAD 16
#define OP_STALL 17
#define OP_READ_IC 18
#define OP_CHECK_IRQ 19
#define OP_POLL_BUSY 20
#define OP_COMMIT_BURST 21
#define OP_POLL_LOCK 22
#define OP_COMMIT_STEP 23
#define OP_POLL_CARLOCK 24
#define OP_HOLD_OUTPUT 25
#define OP_READ_TIMED 26
#define OP_CHURN 27

#define MAX_OPS 2048
#define MAX_EVENTS 96
#define MAX_REQUESTS 256
#define MAX_SESSIONS 10
#define POLL_LIMIT 200000
#define LANE_MOVE_GATE 256

typedef struct {
  int kind;
  uint32_t addr;
  uint32_t data;
  uint32_t mask;
} op_t;

typedef struct {
  int64_t idx;
  int64_t gate_idx;
  int commit_kind;
  int epoch;
  mcd_cfg_t cfg;
} event_t;

/* a read of CHn_STATUS, with what the ports had seen by then */
typedef struct {
  int64_t cycle;
  int64_t samples;
  int beats;
  uint32_t value;
} status_read_t;

/* a COMMIT bit as admission took it: write cycle t, evaluation start s (-1 for a busy refusal) */
typedef struct {
  int64_t cycle;
  int64_t start;
  int reason;
  int kind;
  int pend;
} request_t;

typedef struct {
  int num_events;
  event_t ev[MAX_EVENTS];
  int commits_pending;
  int64_t commit_cycle[MAX_EVENTS];
  int epoch;
  int enabled;
  int kind_pending[MAX_EVENTS];
  mcd_cfg_t cfg_pending[MAX_EVENTS];
  int epoch_pending[MAX_EVENTS];
  int npend;
  int nread;
  uint32_t *beat_data;
  uint32_t *beat_user;
  int64_t *beat_cycle;
  int nbeats, cap;
  int mer_reg;
  int expect_symbols;
  int64_t rst_idx;
  int in_flight;
  int64_t busy_until;
  int64_t *emit;
  int *emit_epoch;
  unsigned char *emit_lock;
  int nemit, emit_cap;
  status_read_t *reads;
  int nreads, reads_cap;
  request_t req[MAX_REQUESTS];
  int nreq;
  int reason;
  int drops;
  int mark;
  int split;
  int64_t clear_cycle[6];
  int64_t report_clear[6];
  int64_t refused_clears[MAX_EVENTS];
  int nrefused_clears;
  int reported;
  uint32_t report_event;
  int64_t report_cycle;
  int overflows;
  int format_bad;
  int64_t *drops_cycle;
  uint32_t *drops_value;
  int ndrops_reads, drops_cap;
  int64_t drops_clear[MAX_EVENTS];
  int ndrops_clears;
} chan_t;

typedef struct {
  int16_t *si;
  int16_t *sq;
  int64_t *cycle;
  int64_t n, cap;
  int64_t gen_first;
  chan_t ch[MCD_M_MAX_CH];
  mcd_adm_t adm;
  int64_t adm_start;
  mcd_regs_t shadow[MCD_M_MAX_CH];
  mcd_ic_t ic;
  int final;
  uint32_t ovr;
  unsigned char *ovr_flag;
  int64_t ovr_clear[MAX_EVENTS];
  int novr_clears;
  int64_t ovr_read_cycle[MAX_OPS];
  uint32_t ovr_read_value[MAX_OPS];
  int novr_reads;
  uint32_t ic_dc, ic_iq;
  int ic_pending;
  int64_t ic_cycle;
  mcd_ic_t ic_new;
  int nloads;
  int64_t load_from[MAX_REQUESTS];
  uint32_t load_value[MAX_REQUESTS][2];
  int ic_switches;
  int64_t ic_switch_idx[MAX_EVENTS];
  mcd_ic_t ic_switch_set[MAX_EVENTS];
} session_t;

static struct {
  char test[64];
  uint64_t seed;
  int num_channels;
  int num_lanes;
  op_t ops[MAX_OPS];
  int num_ops;
  mcd_gen_t *gen;
  mcd_rng_t rng;
  int64_t input_limit;
  int64_t generated;
  double gap;
  double ready;
  int mer_test;
  double esn0;
  int expect_restart;
  uint32_t restart_mask;
  uint32_t merge_mask;
  int merge_commit;
  int latency_test;
  double latency_max;
  int mer_neighbour;
  int replay;
  int replay_ch;
  int all_final;
  int churn_ch;
  double churn_ns;
  int clear_ch;
  int clear_met;
  session_t sess[MAX_SESSIONS];
  int cur;
  char fail[512];
} tb;

static void op(int kind, uint32_t addr, uint32_t data, uint32_t mask) {
  if (tb.num_ops >= MAX_OPS) return;
  op_t *o = &tb.ops[tb.num_ops++];
  o->kind = kind;
  o->addr = addr;
  o->data = data;
  o->mask = mask;
}

static void session_init(session_t *s) {
  memset(s, 0, sizeof(*s));
  mcd_adm_init(&s->adm, tb.num_channels, tb.num_lanes);
  for (int c = 0; c < MCD_M_MAX_CH; c++) mcd_regs_reset(&s->shadow[c]);
  s->ic.dc_i = 0;
  s->ic.dc_q = 0;
  s->ic.gain = 0x4000;
  s->ic.phase = 0;
  s->ic_dc = 0;
  s->ic_iq = 0x4000;
}

/* input-correction set in force at sample n */
static const mcd_ic_t *ic_at(const session_t *s, int64_t n) {
  const mcd_ic_t *set = &s->ic;
  for (int k = 0; k < s->ic_switches; k++)
    if (n >= s->ic_switch_idx[k]) set = &s->ic_switch_set[k];
  return set;
}

static void set_fail(const char *msg) {
  printf("check failed: %s\n", msg);
  if (!tb.fail[0]) snprintf(tb.fail, sizeof(tb.fail), "%s", msg);
}

/* channel plan */
typedef struct {
  int ch;
  int mod;
  int cic_r;
  int hb;
  uint32_t sps_q16;
  int rolloff;
  int lane;
  int sync_en;
  uint32_t freq;
  double power_db;
  double esn0;
} plan_t;

static void add_signal(const plan_t *p);
static int build_commit_test(const char *name);
static int build_gap_test(const char *name);
static int gap_figures(void);
static void commit_and_poll(uint32_t mask, uint32_t wait);

static void write_plan(const plan_t *p) {
  op(OP_WRITE, MCD_CH_FREQ(p->ch), p->freq, 0);
  op(OP_WRITE, MCD_CH_DECIM(p->ch), MCD_DECIM_VAL(p->cic_r, p->hb, p->sps_q16), 0);
  op(OP_WRITE, MCD_CH_MODE(p->ch), MCD_MODE_VAL(p->mod, p->rolloff, p->lane, p->sync_en, 0), 0);
  op(OP_WRITE, MCD_CH_LOOP(p->ch), MCD_RST_LOOP, 0);
}

static void add_channel(const plan_t *p) {
  add_signal(p);
  write_plan(p);
}

static void add_signal(const plan_t *p) {
  mcd_gen_ch_t g;
  memset(&g, 0, sizeof(g));
  g.mod = p->mod;
  g.symrate = MCD_M_FS / (p->cic_r * (double)(1 << p->hb) * (p->sps_q16 / 65536.0));
  g.rolloff = p->rolloff / 100.0;
  g.fc = p->freq / 4294967296.0 * MCD_M_FS;
  if (g.fc >= MCD_M_FS / 2) g.fc -= MCD_M_FS;
  g.cfo = (mcd_rng_uniform(&tb.rng) - 0.5) * 0.002 * g.symrate;
  g.ppm = (mcd_rng_uniform(&tb.rng) - 0.5) * 100.0;
  g.phase0 = mcd_rng_uniform(&tb.rng) * 2.0 * M_PI;
  g.delay = mcd_rng_uniform(&tb.rng) * 100.0;
  g.power_db = p->power_db;
  g.esn0_db = p->esn0;
  g.sync_en = p->sync_en;
  g.sync = MCD_RST_SYNC;
  g.frame = 256;
  g.seed = tb.seed * 1000003u + (uint64_t)p->ch * 7777u + 11u;
  mcd_gen_add(tb.gen, &g);
  printf("carrier of channel %d: %.6g Msym/s at %.6g MHz, offset %.1f Hz, clock %.1f ppm, %.1f dBFS, Es/N0 %.1f dB\n",
         p->ch, g.symrate * 1e-6, g.fc * 1e-6, g.cfo, g.ppm, g.power_db, g.esn0_db);
}

static void check_reg(uint32_t addr, uint32_t value) { op(OP_CHECK, addr, value, 0xFFFFFFFFu); }

static void check_channel_reset(int ch) {
  check_reg(MCD_CH_FREQ(ch), 0);
  check_reg(MCD_CH_DECIM(ch), MCD_RST_DECIM);
  check_reg(MCD_CH_MODE(ch), MCD_RST_MODE);
  check_reg(MCD_CH_LOOP(ch), MCD_RST_LOOP);
  check_reg(MCD_CH_SYNC(ch), MCD_RST_SYNC);
  check_reg(MCD_CH_EQ(ch), MCD_RST_EQ);
  check_reg(MCD_CH_AGC(ch), MCD_RST_AGC);
  for (uint32_t off = 0x1C; off <= 0x3C; off += 4) check_reg(MCD_CH(ch) + off, 0);
}

/* events of the channels set, irq raised through IRQ_ENABLE, then cleared by W1C */
static void channel_events(const int *chans, int n, uint32_t expect_event) {
  uint32_t mask = 0;
  for (int k = 0; k < n; k++) {
    mask |= 1u << chans[k];
    op(OP_CHECK, MCD_CH_EVENT(chans[k]), expect_event, expect_event);
  }
  op(OP_CHECK_IRQ, 0, 0, 0);
  op(OP_WRITE, MCD_IRQ_ENABLE, mask, 0);
  op(OP_CHECK, MCD_IRQ_STATUS, mask, mask);
  op(OP_CHECK_IRQ, 0, 1, 0);
  for (int k = 0; k < n; k++) {
    op(OP_WRITE, MCD_CH_EVENT(chans[k]), 0x3Fu, 0);
    op(OP_CHECK, MCD_CH_EVENT(chans[k]), 0, 0x3Fu);
  }
  op(OP_CHECK, MCD_IRQ_STATUS, 0, mask);
  op(OP_CHECK_IRQ, 0, 0, 0);
  op(OP_WRITE, MCD_IRQ_ENABLE, 0, 0);
}

/* one COMMIT write that enables the channels of plans, whose registers are written */
static void bringup_commit(const plan_t *plans, int n, int64_t run_samples) {
  uint32_t mask = 0;
  for (int k = 0; k < n; k++) {
    mask |= 1u << plans[k].ch;
    tb.sess[tb.cur].ch[plans[k].ch].expect_symbols = 1;
  }
  op(OP_WRITE, MCD_COMMIT, mask, 0);
  op(OP_WAIT, 0, 120, 0);
  for (int k = 0; k < n; k++) {
    op(OP_READ_CMT, (uint32_t)plans[k].ch, 0, 0);
    op(OP_POLL_BUSY, (uint32_t)plans[k].ch, POLL_LIMIT, 0);
    op(OP_CHECK, MCD_CH_STATUS(plans[k].ch), MCD_STATUS_ENABLED, MCD_STATUS_ENABLED | (7u << 8));
  }
  op(OP_RUN_TO, 0, (uint32_t)run_samples, 0);
}

static void bringup_ops(const plan_t *plans, int n, int64_t run_samples) {
  for (int k = 0; k < n; k++) add_channel(&plans[k]);
  bringup_commit(plans, n, run_samples);
}

static int plan_mod(const char *name) {
  if (strstr(name, "bpsk")) return MCD_M_MOD_BPSK;
  if (strstr(name, "qpsk")) return MCD_M_MOD_QPSK;
  return MCD_M_MOD_8PSK;
}

/* carrier recovery tests */

#define CAR_BER_TARGET 1e-3
#define CAR_BER_MARGIN_DB 0.5
#define CAR_LOCK_SYMBOLS 4000
#define CAR_LOCK_SYMBOLS_SYNC 8864
#define CAR_ACQ_SYNC 9000
#define CAR_PIPE_SYMBOLS 64
#define CAR_PLAN_SAMPLES 2000
#define BAND_EDGE_SLIP_SYMBOLS 20000
#define SYNC_FRAME 256
#define SYNC_PLANT_FRAME 20
#define SYNC_JUMP_FRAME 112
#define SYNC_T_RANDOM 27
#define SYNC_OVERLAP_WORD 0x0F0F0F0Fu
#define CAR_LOCK_SYMBOLS_8PSK 6148
#define CAR_MAX_SEG 16
#define CAR_PULLIN_8PSK 0.078
#define CAR_SYM40 10
#define CAR_OFF_AT 4500
#define CAR_OFF_SPAN 2000
#define CAR_SLIP_STEP 0.0005
#define CAR_SLIP_TRK 9
#define CAR_SLIP_SPAN 3000
#define CAR_PN_STD 0.004
#define CAR_PN_SPAN 12000
#define CAR_EST_MID 4
#define CAR_TURN_WINDOW 64
#define CAR_TURN_LATE 1024
#define CAR_EST_LOAD 8
#define CAR_OFF_DROP 767
#define CAR_ONE_SIGN 4
#define CAR_SLIP_LOCK_DELAY 0
#define CAR_ONE_SIGN_SPAN 1984

/* hb 0 band outside pull-in, its stimulus pinned at a draw that sets LOCK */
#define FALSE_LOCK_HB0_SEED 143
#define FALSE_LOCK_HB0_15_SEED 413
#define FALSE_LOCK_HB0_RETURN_SEED 329
#define FALSE_LOCK_HB0_OFFSET 0.125
#define FALSE_LOCK_HB0_15_OFFSET 0.15
#define FALSE_LOCK_HB0_SYMBOLS 11730
#define FALSE_LOCK_HB0_FLOOR_DB (-22.0)
#define FALSE_LOCK_HB0_POLL 1000

/* stimulus seeds at which seed 1 shows a case that only some draws give */
#define NEIGHBOUR_SLIP_SEED 38
#define SPS2P25_SEED 10
#define BER_RO05_SEED 3
#define LOCK_BAND_SEED 189
#define LOCK_WHITE_SEED 2993
#define LOCK_WHITE_LATE_SEED 1547

#define NEIGHBOUR_SLIP_SYMBOLS 40000
#define SPS2P25_ACQ 16
#define SPS2P25_SPAN 4400
#define BER_RO05_PULSE 64
#define BER_RO05_ISI_DB (-59.0)
#define BER_RO05_SYMBOLS 22000
#define LOCK_BAND_ACQ 8
#define LOCK_BAND_SPAN 4400
#define LOCK_BAND_FLOOR_DB (-16.0)
#define LOCK_WHITE_SPAN 8000
#define BER_SYNC_PULSE 40
#define BER_SYNC_SYMBOLS 60000
#define BER_LOCK_SEED 20
#define BER_LOCK_BAND_SEED 16
#define BER_LOCK_SYMBOLS 20000
#define BER_LOCK_HEAD 4000
#define BER_LOCK_RUN 40000
/* LOCK bound with the word at T = 22, three frames of 256 symbols past the 8PSK carrier lock bound */
#define BER_LOCK_CARLOCK 4700
#define BER_LOCK_BOUND (BER_LOCK_CARLOCK + 3 * 256)
#define BER_ROLLOFF_POWER_DB (-17.0)
#define BER_ROLLOFF_SYMBOLS 20000

typedef struct {
  int used;
  int gen;
  int mod;
  int sync_en;
  double symrate;
  double sps_in;
  double delay;
  double ppm;
  int lock_limit;
  int never_lock;
  int never_carlock;
  int least_symbols;
  int hold_lock;
  int slips;
  int ber_from;
  int wrong_candidate;
  int est_events;
  double cfo;
  double esn0;
  int drop_window;
  int ser_windows;
  int64_t off_sample;
  int64_t on_sample;
  int64_t step_sample;
  int phase_noise;
  int count_turns;
  int est_window;
  int move_window;
  int lock_rule;
  int carlock_limit;
  int sync_check;
  int sync_t;
  uint32_t sync;
  int plant_pos;
  int64_t plant_from;
  int64_t plant_to;
  int64_t jump_sample;
  int ber_span;
  int sent_check;
} car_ch_t;

static struct {
  int active;
  car_ch_t ch[MCD_M_MAX_CH];
  double ber_esn0;
  double pullin_8psk;
  int min_slips;
  int slips_seen;
} car;

typedef struct {
  int ch;
  int mod;
  int cic_r;
  int hb;
  double sps;
  int rolloff;
  int sync_en;
  double freq_hz;
  double cfo;
  double ppm;
  double phase0;
  double esn0;
  double power_db;
  int salt;
  uint32_t sync;
  int sync_t;
  int pinned;
  int white;
  int span;
} car_plan_t;

static uint32_t car_freq_word(double hz) {
  double w = floor(hz / MCD_M_FS * 4294967296.0 + 0.5);
  return (uint32_t)(int64_t)w;
}

static double car_symrate(const car_plan_t *p) { return MCD_M_FS / (p->cic_r * (double)(1 << p->hb) * p->sps); }

/* carrier at the tuned frequency plus cfo, a fraction of the symbol rate, as are the frequency steps of
   disturb */
static void car_signal(const car_plan_t *p, const mcd_gen_ch_t *disturb) {
  mcd_gen_ch_t g;
  memset(&g, 0, sizeof(g));
  g.mod = p->mod;
  g.symrate = car_symrate(p);
  g.rolloff = p->rolloff / 100.0;
  g.fc = (int32_t)car_freq_word(p->freq_hz) / 4294967296.0 * MCD_M_FS;
  g.cfo = p->cfo * g.symrate;
  g.ppm = p->ppm;
  g.phase0 = p->phase0;
  double delay = 20.0 + mcd_rng_uniform(&tb.rng) * 60.0;
  g.delay = p->pinned ? 60.0 : delay;
  g.power_db = p->power_db;
  g.esn0_db = p->white ? 300.0 : p->esn0;
  g.span = p->span;
  g.sync_en = p->sync_en;
  g.sync = p->sync ? p->sync : MCD_RST_SYNC;
  g.frame = 256;
  g.span = p->span;
  /* a pinned carrier sends the same symbols, noise and delay at every seed, because the case it stands for
     holds only for that draw; the delay is drawn all the same, so that the other carriers keep theirs */
  g.seed = (p->pinned ? 1u : tb.seed) * 1000003u + (uint64_t)p->ch * 7777u + 29u + (uint64_t)p->salt;
  if (disturb) {
    g.pn_std = disturb->pn_std;
    g.num_steps = disturb->num_steps;
    g.num_jumps = disturb->num_jumps;
    g.num_gates = disturb->num_gates;
    g.plant_pos = disturb->plant_pos;
    g.plant_from = disturb->plant_from;
    g.plant_to = disturb->plant_to;
    for (int k = 0; k < MCD_M_MAX_STEPS; k++) {
      g.step_idx[k] = disturb->step_idx[k];
      g.step_hz[k] = disturb->step_hz[k] * g.symrate;
      g.jump_idx[k] = disturb->jump_idx[k];
      g.jump_rad[k] = disturb->jump_rad[k];
      g.gate_idx[k] = disturb->gate_idx[k];
    }
  }
  car_ch_t *c = &car.ch[p->ch];
  memset(c, 0, sizeof(*c));
  c->used = 1;
  c->gen = mcd_gen_add(tb.gen, &g);
  c->mod = p->mod;
  c->sync_en = p->sync_en;
  c->symrate = g.symrate;
  c->sps_in = MCD_M_FS / g.symrate;
  c->delay = g.delay;
  c->ppm = g.ppm;
  c->slips = 0;
  c->cfo = p->cfo;
  c->esn0 = p->esn0;
  c->lock_limit = p->mod == MCD_M_MOD_8PSK ? CAR_LOCK_SYMBOLS_8PSK : CAR_LOCK_SYMBOLS;
  printf("carrier of channel %d: %.6g Msym/s at %.6g MHz, offset %.2f%% of Rs, clock %.0f ppm, roll-off %.2f, "
         "%.1f dBFS, Es/N0 %.2f dB%s, sync word %s\n",
         p->ch, g.symrate * 1e-6, g.fc * 1e-6, 100.0 * p->cfo, g.ppm, g.rolloff, g.power_db, p->esn0,
         p->white ? " from the band floor" : "", p->sync_en ? "on" : "off");
}

/* a carrier in the band that no channel is tuned to */
static void car_neighbour_mod(int mod, double fc, double symrate, double rolloff, double power_db, uint64_t seed,
                              int pinned) {
  mcd_gen_ch_t g;
  memset(&g, 0, sizeof(g));
  g.mod = mod;
  g.symrate = symrate;
  g.rolloff = rolloff;
  g.fc = fc;
  g.power_db = power_db;
  g.esn0_db = 300.0;
  g.delay = 11.0;
  g.seed = (pinned ? 1u : tb.seed) * 31u + seed;
  mcd_gen_add(tb.gen, &g);
  printf("neighbour: %.6g Msym/s at %.6g MHz, %.1f dBFS\n", symrate * 1e-6, fc * 1e-6, power_db);
}

static void car_neighbour(int mod, double fc, double symrate, double rolloff, double power_db, uint64_t seed) {
  car_neighbour_mod(mod, fc, symrate, rolloff, power_db, seed, 0);
}

/* draws of the plan from stimulus seed seed + first - 1, the bench keeping its own seed */
static uint64_t car_saved_seed;
static mcd_rng_t car_saved_rng;

static void car_stimulus_begin(uint64_t first) {
  car_saved_seed = tb.seed;
  car_saved_rng = tb.rng;
  tb.seed += first - 1;
  mcd_rng_seed(&tb.rng, tb.seed * 0x2545F4914F6CDD1Dull + 1);
  printf("stimulus seed %llu\n", (unsigned long long)tb.seed);
}

static void car_stimulus_end(void) {
  tb.seed = car_saved_seed;
  tb.rng = car_saved_rng;
}

static void car_regs(const car_plan_t *p, uint32_t freq, int rolloff) {
  op(OP_WRITE, MCD_CH_FREQ(p->ch), freq, 0);
  op(OP_WRITE, MCD_CH_DECIM(p->ch), MCD_DECIM_VAL(p->cic_r, p->hb, MCD_SPS_Q16(p->sps)), 0);
  op(OP_WRITE, MCD_CH_MODE(p->ch),
     MCD_MODE_VAL_T(p->mod, rolloff, 0, p->sync_en, p->sync_t ? (uint32_t)p->sync_t : MCD_SYNC_T_RESET, 0), 0);
  if (p->sync) op(OP_WRITE, MCD_CH_SYNC(p->ch), p->sync, 0);
}

/* one COMMIT write per channel, so every request meets an idle admission and its commit point is t + 64,
   then STATUS.BUSY polled as firmware does before the channel's next commit */
static void car_commit(const int *chans, int n) {
  for (int k = 0; k < n; k++) op(OP_WRITE, MCD_COMMIT, 1u << chans[k], 0);
  op(OP_WAIT, 0, 120, 0);
  for (int k = 0; k < n; k++) {
    op(OP_READ_CMT, (uint32_t)chans[k], 0, 0);
    op(OP_POLL_BUSY, (uint32_t)chans[k], POLL_LIMIT, 0);
  }
}

static void car_bringup(const car_plan_t *p, int n) {
  int chans[MCD_M_MAX_CH];
  for (int k = 0; k < n; k++) {
    car_regs(&p[k], car_freq_word(p[k].freq_hz), p[k].rolloff);
    chans[k] = p[k].ch;
    tb.sess[tb.cur].ch[p[k].ch].expect_symbols = 1;
  }
  car_commit(chans, n);
}

/* es/n0 in dB at which the theory reaches the target ber, from scipy */
static double car_theory_esn0(int order, double ber) {
  char cmd[256], line[64];
  snprintf(cmd, sizeof(cmd), "python3 dv/model/ber_theory.py %d %.6g", order, ber);
  FILE *fd = popen(cmd, "r");
  double v = NAN;
  if (fd) {
    if (fgets(line, sizeof(line), fd)) v = strtod(line, NULL);
    if (pclose(fd) != 0) v = NAN;
  }
  /* stop without a verdict, so that a listed test cannot count this as its known failure */
  if (!isfinite(v)) {
    printf("theoretical BER not available (%s failed, scipy is needed), run stopped\n", cmd);
    fflush(stdout);
    exit(2);
  }
  return v;
}

/* white noise over the band at floor_db in place of the noise of each carrier */
static void car_band_floor(double floor_db) {
  mcd_gen_free(tb.gen);
  tb.gen = mcd_gen_new(MCD_M_FS, floor_db, tb.seed);
  printf("white noise floor %.2f dBFS over the band\n", floor_db);
}

/* carrier power that gives the plan's Es/N0 against the floor, so amplitude goes with the root of Rs */
static void car_white(car_plan_t *p, double floor_db) {
  p->white = 1;
  p->power_db = floor_db + p->esn0 + 10.0 * log10(car_symrate(p) / MCD_M_FS);
}

/* isi of a transmit pulse against the ideal matched filter, which must stay below BER_RO05_ISI_DB */
static void car_pulse_isi(double rolloff, int span) {
  char msg[160];
  double isi = mcd_gen_isi_db(rolloff, span);
  printf("transmit pulse of %d symbols each side at roll-off %.2f, isi %.1f dB against the ideal matched filter\n",
         span, rolloff, isi);
  if (!(isi < BER_RO05_ISI_DB)) {
    snprintf(msg, sizeof(msg), "isi of the transmit pulse %.1f dB at roll-off %.2f, it must stay below %.0f dB", isi,
             rolloff, BER_RO05_ISI_DB);
    set_fail(msg);
  }
}

static car_plan_t car_plan(int ch, int mod, double freq_hz, double cfo, double esn0) {
  car_plan_t p = {ch, mod, 4, 0, 5.0, 20, 0, freq_hz, cfo, 0.0, 0.3, esn0, -14.0, 0, 0, 0};
  return p;
}

/* an output stall with STATUS read throughout, then through the drain and the restart */
static void stall_ops(const int *chans, int n, uint32_t cycles) {
  uint32_t mask = 0;
  for (int k = 0; k < n; k++) mask |= 1u << chans[k];
  op(OP_STALL, 0, cycles, mask);
  for (int round = 0; round < 48; round++)
    for (int k = 0; k < n; k++) op(OP_CHECK, MCD_CH_STATUS(chans[k]), 0, 0);
}

static int car_run(int64_t samples) {
  op(OP_RUN_TO, 0, (uint32_t)samples, 0);
  op(OP_DRAIN, 0, 4000, 0);
  return 1;
}

/* 8PSK at roll-off 0.05, 0.5 dB above the theoretical Es/N0 for BER 1e-3 against one white floor, reset word at
   T = 22. The run goes on far past the LOCK bound, so that a late LOCK still has its BER counted. */
static int ber_lock_run(car_plan_t *p, int n, double power_db, uint64_t seed) {
  double esn0 = car_theory_esn0(8, CAR_BER_TARGET);
  car.ber_esn0 = esn0 + CAR_BER_MARGIN_DB;
  car_pulse_isi(0.05, BER_SYNC_PULSE);
  double slowest = 0.0;
  for (int k = 0; k < n; k++) {
    p[k].esn0 = isfinite(esn0) ? car.ber_esn0 : 20.0;
    p[k].rolloff = 5;
    p[k].sync_en = 1;
    p[k].sync_t = 22;
    p[k].span = BER_SYNC_PULSE;
    if (MCD_M_FS / car_symrate(&p[k]) > slowest) slowest = MCD_M_FS / car_symrate(&p[k]);
  }

  car_stimulus_begin(seed);
  double floor_db = power_db + 10.0 * log10(MCD_M_FS / car_symrate(&p[0])) - p[0].esn0;
  car_band_floor(floor_db);
  for (int k = 0; k < n; k++) {
    car_white(&p[k], floor_db);
    car_signal(&p[k], NULL);
    car_ch_t *c = &car.ch[p[k].ch];
    c->ber_span = BER_LOCK_SYMBOLS;
    c->carlock_limit = BER_LOCK_CARLOCK;
    c->lock_limit = BER_LOCK_BOUND;
  }
  car_stimulus_end();

  car_bringup(p, n);
  return car_run((int64_t)ceil(BER_LOCK_RUN * slowest));
}

/* input sample at which the model delivers symbol j of an acquisition started at sample 0 */
static int64_t car_symbol_time(const car_plan_t *p, int j) {
  mcd_regs_t regs;
  mcd_regs_reset(&regs);
  regs.freq = car_freq_word(p->freq_hz);
  regs.decim = MCD_DECIM_VAL(p->cic_r, p->hb, MCD_SPS_Q16(p->sps));
  regs.mode = MCD_MODE_VAL(p->mod, p->rolloff, 0, p->sync_en, 0);
  mcd_cfg_t cfg;
  mcd_cfg_decode(&regs, &cfg);
  mcd_gen_t *gen = mcd_gen_new(MCD_M_FS, -300.0, 1);
  mcd_gen_ch_t g;
  memset(&g, 0, sizeof(g));
  g.mod = p->mod;
  g.symrate = car_symrate(p);
  g.rolloff = p->rolloff / 100.0;
  g.fc = (int32_t)regs.freq / 4294967296.0 * MCD_M_FS;
  g.cfo = p->cfo * g.symrate;
  g.power_db = p->power_db;
  g.esn0_db = 300.0;
  g.seed = 5;
  mcd_gen_add(gen, &g);
  mcd_chain_t *m = mcd_chain_new(MCD_M_KIND_FIXED);
  mcd_chain_token(m, 1, 0, 1, &cfg, 1);
  mcd_chain_gate(m, 0);
  int64_t n = 0, got = 0, limit = (int64_t)((j + 100) * 2.0 * MCD_M_FS / g.symrate);
  for (; n < limit && got <= j; n++) {
    int16_t si, sq;
    int ovr;
    mcd_gen_next(gen, &si, &sq, &ovr);
    mcd_sym_t s;
    got += mcd_chain_sample(m, si, sq, &s, 1);
  }
  mcd_chain_free(m);
  mcd_gen_free(gen);
  return n - 1;
}

/* symbol of an acquisition at which mcd_car sends its estimate */
static int car_est_symbol(const car_plan_t *p) {
  mcd_regs_t regs;
  mcd_regs_reset(&regs);
  regs.decim = MCD_DECIM_VAL(p->cic_r, p->hb, MCD_SPS_Q16(p->sps));
  regs.mode = MCD_MODE_VAL(p->mod, p->rolloff, 0, p->sync_en, 0);
  mcd_cfg_t cfg;
  mcd_cfg_decode(&regs, &cfg);
  return mcd_chain_est_symbol(&cfg);
}

/* commits and a restart while one QPSK channel acquires at 12.5 Msym/s */
static int build_commit_acq(void) {
  car_plan_t p = {0, MCD_M_MOD_QPSK, 8, 0, 4.0, 20, 0, 30e6, 0.08, 0.0, 0.3, 10.0, -14.0, 0, 0, 0};
  const int sps = 32;
  int ksend = car_est_symbol(&p);
  car_signal(&p, NULL);
  car_ch_t *c = &car.ch[0];
  c->est_events = 1;
  c->drop_window = ksend;
  tb.expect_restart = 1;
  car_bringup(&p, 1);
  int chans[1] = {0};
  uint32_t f = car_freq_word(p.freq_hz);
  uint32_t half = (uint32_t)floor(0.005 * 4294967296.0 / sps);
  uint32_t two = (uint32_t)floor(0.02 * 4294967296.0 / sps);

  /* hitless step of 0.5% whose token reaches mcd_car four symbols after the estimate's send */
  uint32_t w = 12 + (uint32_t)(ksend + 4) * sps;
  op(OP_RUN_TO, 0, w, 0);
  f += half;
  op(OP_WRITE, MCD_CH_FREQ(0), f, 0);
  car_commit(chans, 1);

  /* flushing retune by 2% after lock, and a second one 100 symbols later */
  w = 4700 * sps;
  op(OP_RUN_TO, 0, w, 0);
  f += two;
  op(OP_WRITE, MCD_CH_FREQ(0), f, 0);
  car_commit(chans, 1);
  w += 100 * sps;
  op(OP_RUN_TO, 0, w, 0);
  f -= two;
  op(OP_WRITE, MCD_CH_FREQ(0), f, 0);
  car_commit(chans, 1);

  /* a flush that reaches mcd_mf between the estimate's send and its load */
  w += (uint32_t)(ksend + 4) * sps;
  op(OP_RUN_TO, 0, w, 0);
  op(OP_WRITE, MCD_CH_MODE(0), MCD_MODE_VAL(p.mod, 25, 0, p.sync_en, 0), 0);
  car_commit(chans, 1);

  /* an output stall whose first drop falls two symbols after the estimate's send */
  int64_t stall = (int64_t)w + 66 + car_symbol_time(&p, ksend - 14) - sps / 2;
  op(OP_RUN_TO, 0, (uint32_t)stall, 0);
  stall_ops(chans, 1, 1500);
  car_run(stall + 4600 * sps);
  op(OP_CHECK_ADM, 0, 0, 0);
  return 1;
}

/* channels 0 and 1 beside their neighbours at Es/N0 20 dB, MER read at the end */
static int car_band_edge_run(const car_plan_t *p, int64_t samples) {
  tb.mer_test = 1;
  tb.mer_neighbour = 1;
  tb.esn0 = 20.0;
  car_bringup(p, 2);
  op(OP_RUN_TO, 0, (uint32_t)samples, 0);
  op(OP_DRAIN, 0, 4000, 0);
  op(OP_READ_MER, 0, 0, 0);
  op(OP_READ_MER, 1, 0, 0);
  return 1;
}

static int build_car_test(const char *name) {
  memset(&car, 0, sizeof(car));
  car.active = 1;
  car.pullin_8psk = CAR_PULLIN_8PSK;
  /* 20 Msym/s at R 4 and 5 samples per symbol, a symbol every 20 cycles */
  const double rs = 20e6;
  const int sym = 20;
  if (!strcmp(name, "lock_qpsk_6db")) {
    /* three carriers at +10% and -10% of Rs, each acquired twice, the second time with FREQ moved by 20%,
       LOOP at its reset value, the sync word at T = 30 on channel 2; STATUS polled for CARLOCK up to
       4,000 symbols after each commit point */
    car_plan_t p[3];
    for (int k = 0; k < 3; k++) {
      p[k] = car_plan(k, MCD_M_MOD_QPSK, -120e6 + 110e6 * k, k == 1 ? -0.10 : 0.10, 6.0);
      p[k].sync_en = k == 2;
      car_signal(&p[k], NULL);
      car.ch[k].ser_windows = 1;
      car.ch[k].carlock_limit = CAR_LOCK_SYMBOLS;
    }
    car.ch[2].lock_limit = CAR_LOCK_SYMBOLS_SYNC;
    int chans[3] = {0, 1, 2};
    for (int a = 0; a < 2; a++) {
      uint32_t start = (uint32_t)(a * CAR_ACQ_SYNC * sym);
      if (a == 0) {
        car_bringup(p, 3);
      } else {
        op(OP_RUN_TO, 0, start, 0);
        for (int k = 0; k < 3; k++) {
          double flip = p[k].cfo > 0 ? 0.2 : -0.2;
          op(OP_WRITE, MCD_CH_FREQ(k), car_freq_word(p[k].freq_hz + flip * rs), 0);
        }
        car_commit(chans, 3);
      }
      op(OP_POLL_CARLOCK, 0x7, start + (uint32_t)((CAR_LOCK_SYMBOLS + CAR_PIPE_SYMBOLS) * sym), 0);
    }
    return car_run(2 * CAR_ACQ_SYNC * sym);
  }
  if (!strcmp(name, "ber_8psk")) {
    /* 8PSK at 0.5 dB above the theoretical Es/N0 for BER 1e-3, 5% offset, 200 ppm, roll-off 0.20 and 0.05 */
    double esn0 = car_theory_esn0(8, CAR_BER_TARGET);
    car.ber_esn0 = esn0 + CAR_BER_MARGIN_DB;
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, k ? 90e6 : -90e6, k ? -0.05 : 0.05, isfinite(esn0) ? car.ber_esn0 : 20.0);
      p[k].rolloff = k ? 5 : 20;
      p[k].ppm = k ? -200.0 : 200.0;
      p[k].sync_en = 1;
      car_signal(&p[k], NULL);
      car.ch[k].ber_from = 8000;
    }
    car_bringup(p, 2);
    /* 30,000 symbols, 22,000 of them counted */
    return car_run(30000 * sym);
  }
  if (!strcmp(name, "ber_8psk_white")) {
    /* the roll-off 0.05 channel of ber_8psk at 40 Msym/s (R 2, 5 samples per symbol), with white noise over
       the band in place of noise shaped with the pulse, and a pulse of +-64 symbols (ISI -69.6 dB) */
    double esn0 = car_theory_esn0(8, CAR_BER_TARGET);
    car.ber_esn0 = esn0 + CAR_BER_MARGIN_DB;
    car_plan_t p = car_plan(0, MCD_M_MOD_8PSK, 90e6, -0.05, isfinite(esn0) ? car.ber_esn0 : 20.0);
    p.cic_r = 2;
    p.rolloff = 5;
    p.ppm = -200.0;
    p.sync_en = 1;
    p.sync_t = 22;
    p.white = 1;
    p.span = 64;

    /* the floor is set so that the noise density gives the same Es/N0 in the channel */
    mcd_gen_free(tb.gen);
    tb.gen = mcd_gen_new(MCD_M_FS, p.power_db + 10.0 * log10(MCD_M_FS / car_symrate(&p)) - p.esn0, tb.seed);
    car_signal(&p, NULL);
    car.ch[0].ber_from = 8000;
    car_bringup(&p, 1);
    return car_run(30000 * 10);
  }
  if (!strcmp(name, "lock_bpsk") || !strcmp(name, "lock_8psk")) {
    int mod = plan_mod(name);
    int order = mod == MCD_M_MOD_BPSK ? 2 : 8;
    double edge = mod == MCD_M_MOD_BPSK ? 0.098 : car.pullin_8psk;
    /* channel 0 at the tuned frequency with a phase jump of 2 pi / M before every acquisition, channels 1
       and 2 at the edges of the pull-in range with the sign of the offset swapped by FREQ every time */
    int acq = 8;
    int64_t span = (mod == MCD_M_MOD_8PSK ? 7000 : 5000) * sym;
    mcd_gen_ch_t jumps;
    memset(&jumps, 0, sizeof(jumps));
    jumps.num_jumps = acq - 1;
    for (int a = 1; a < acq; a++) {
      jumps.jump_idx[a - 1] = a * span;
      jumps.jump_rad[a - 1] = 2.0 * M_PI / order;
    }
    car_plan_t p[3];
    for (int k = 0; k < 3; k++) {
      p[k] = car_plan(k, mod, k == 0 ? 0.0 : k == 1 ? -110e6 : 110e6, k == 0 ? 0.0 : k == 1 ? edge : -edge, 14.0);
      p[k].sync_en = k != 1;
      car_signal(&p[k], k == 0 ? &jumps : NULL);
    }
    car_bringup(p, 3);
    int chans[3] = {0, 1, 2};
    for (int a = 1; a < acq; a++) {
      op(OP_RUN_TO, 0, (uint32_t)(a * span + 100), 0);
      op(OP_WRITE, MCD_CH_MODE(0), MCD_MODE_VAL(mod, (a & 1) ? 21 : 20, 0, 1, 0), 0);
      for (int k = 1; k < 3; k++) {
        double f = p[k].freq_hz + ((a & 1) ? 2.0 * p[k].cfo * rs : 0.0);
        op(OP_WRITE, MCD_CH_FREQ(k), car_freq_word(f), 0);
      }
      car_commit(chans, 3);
    }
    return car_run(acq * span);
  }
  if (!strcmp(name, "pullin_8psk_9p5")) {
    /* +9.5% and -9.5% of Rs, inside the required pull-in range, at 12 and 20 dB, with R 4 at 5 and R 8 at
       2.5 samples per symbol (20 Msym/s both), sync word off and on */
    static const double cfo[4] = {0.095, -0.095, -0.095, 0.095};
    car_plan_t p[4];
    for (int k = 0; k < 4; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, -120e6 + 80e6 * k, cfo[k], k < 2 ? 12.0 : 20.0);
      p[k].cic_r = k & 1 ? 8 : 4;
      p[k].sps = k & 1 ? 2.5 : 5.0;
      p[k].sync_en = k == 1 || k == 2;
      car_signal(&p[k], NULL);
      car.ch[k].hold_lock = 1;
      car.ch[k].ser_windows = 1;
    }
    car_bringup(p, 4);
    return car_run(7000 * sym);
  }
  if (!strcmp(name, "no_false_lock_8psk")) {
    /* 15% and 20% of Rs with the sync word off and on at 10 Msym/s, and a 20 Msym/s carrier at +7.5%
       and 5 dB whose first 8PSK estimate lands on the next candidate, 10,000 symbols */
    static const double cfo[5] = {0.15, -0.15, 0.20, -0.20, 0.075};
    car_plan_t p[5];
    for (int k = 0; k < 5; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, -150e6 + 70e6 * k, cfo[k], k == 4 ? 5.0 : 20.0);
      p[k].salt = k == 4 ? 9 : 0;
      p[k].pinned = k == 4;
      p[k].cic_r = k == 4 ? 4 : 8;
      p[k].sync_en = k == 1 || k == 2;
      car_signal(&p[k], NULL);
      car.ch[k].never_lock = 1;
      car.ch[k].slips = -1;
      car.ch[k].lock_limit = 0;
      car.ch[k].wrong_candidate = k == 4;
    }
    car_bringup(p, 5);
    return car_run(10000 * 40);
  }
  if (!strcmp(name, "no_false_lock_8psk_hb0") || !strcmp(name, "no_false_lock_8psk_hb0_15") ||
      !strcmp(name, "no_false_lock_8psk_hb0_return")) {
    /* 8PSK at 12 dB against one white floor, roll-off 0.20, hb 0: 2.06 samples per symbol (R 6, the lowest admitted
       SPS field) at -120 MHz, 2.25 (R 5) at -40 MHz, 2.5 (R 8) at +40 MHz and 3.0 (R 5) at +120 MHz, each at +12.5%
       or -12.5% of its Rs as drawn (15% for the _15 plan), committed in one write. The lane load is 2,835 of
       3,686. */
    static const int cic_r[4] = {6, 5, 8, 5};
    static const double sps[4] = {135301.0 / 65536.0, 2.25, 2.5, 3.0};
    int wide = strstr(name, "_15") != NULL;
    double offset = wide ? FALSE_LOCK_HB0_15_OFFSET : FALSE_LOCK_HB0_OFFSET;
    car_plan_t p[4];
    double slowest = 0.0;
    /* in the draw of FALSE_LOCK_HB0_RETURN_SEED the range rule returns the first estimate of channel 3 (3.0
       samples per symbol, +12.5% of Rs) to zero, and the estimate of a later acquisition lands a multiple of Rs/8
       from the carrier */
    car_stimulus_begin(wide                                      ? FALSE_LOCK_HB0_15_SEED
                       : !strcmp(name, "no_false_lock_8psk_hb0_return") ? FALSE_LOCK_HB0_RETURN_SEED
                                                                        : FALSE_LOCK_HB0_SEED);
    car_band_floor(FALSE_LOCK_HB0_FLOOR_DB);
    for (int k = 0; k < 4; k++) {
      double sign = mcd_rng_uniform(&tb.rng) < 0.5 ? -1.0 : 1.0;
      p[k] = car_plan(k, MCD_M_MOD_8PSK, -120e6 + 80e6 * k, sign * offset, 12.0);
      p[k].cic_r = cic_r[k];
      p[k].sps = sps[k];
      car_white(&p[k], FALSE_LOCK_HB0_FLOOR_DB);
      car_signal(&p[k], NULL);
      car_regs(&p[k], car_freq_word(p[k].freq_hz), p[k].rolloff);
      car_ch_t *c = &car.ch[k];
      c->never_lock = 1;
      c->never_carlock = 1;
      c->least_symbols = FALSE_LOCK_HB0_SYMBOLS;
      c->lock_limit = 0;
      c->slips = -1;
      tb.sess[tb.cur].ch[k].expect_symbols = 1;
      if (MCD_M_FS / car_symrate(&p[k]) > slowest) slowest = MCD_M_FS / car_symrate(&p[k]);
    }
    car_stimulus_end();

    /* all four accepted */
    op(OP_WRITE, MCD_COMMIT, 0xFu, 0);
    op(OP_WAIT, 0, 120, 0);
    for (int k = 0; k < 4; k++) {
      op(OP_READ_CMT, (uint32_t)k, 0, 0);
      op(OP_POLL_BUSY, (uint32_t)k, POLL_LIMIT, 0);
      op(OP_CHECK_ADM, (uint32_t)k, 0, 0);
      op(OP_CHECK, MCD_CH_STATUS(k), MCD_STATUS_ENABLED, MCD_STATUS_ENABLED | (7u << 8));
    }
    op(OP_CHECK_LOAD, 0, 0, 0);

    /* neither LOCK nor CARLOCK on any STATUS read */
    int64_t run = (int64_t)ceil((FALSE_LOCK_HB0_SYMBOLS + CAR_PIPE_SYMBOLS) * slowest) + CAR_PLAN_SAMPLES;
    for (int64_t at = FALSE_LOCK_HB0_POLL; at < run; at += FALSE_LOCK_HB0_POLL) {
      op(OP_RUN_TO, 0, (uint32_t)at, 0);
      for (int k = 0; k < 4; k++) op(OP_CHECK, MCD_CH_STATUS(k), 0, MCD_STATUS_LOCK | MCD_STATUS_CARLOCK);
    }
    return car_run(run);
  }
  if (!strcmp(name, "commit_while_acquiring")) {
    return build_commit_acq();
  }
  if (!strcmp(name, "hitless_steps")) {
    /* locked 8PSK at 20 dB: +1% then -1% at roll-off 0.20, five +1% steps at roll-off 0.05; QPSK at +9.5%
       taken to +12.5% by three 1% steps, past the pull-in range and the range that gates LOCK */
    uint32_t step = (uint32_t)floor(0.01 * 4294967296.0 / sym);
    car_plan_t p[3];
    for (int k = 0; k < 3; k++) {
      p[k] = car_plan(k, k == 2 ? MCD_M_MOD_QPSK : MCD_M_MOD_8PSK, k == 2 ? 0.0 : k ? 80e6 : -80e6,
                      k == 2 ? 0.095 : k ? 0.025 : 0.03, 20.0);
      p[k].rolloff = k == 1 ? 5 : 20;
      p[k].sync_en = !k;
      car_signal(&p[k], NULL);
      car.ch[k].hold_lock = 1;
    }
    car_bringup(p, 3);
    uint32_t f[3];
    for (int k = 0; k < 3; k++) f[k] = car_freq_word(p[k].freq_hz);
    for (int s = 0; s < 5; s++) {
      op(OP_RUN_TO, 0, (uint32_t)((5000 + 2000 * s) * sym), 0);
      int chans[3], n = 0;
      if (s < 2) {
        f[0] = s == 0 ? f[0] + step : f[0] - step;
        chans[n++] = 0;
      }
      f[1] += step;
      chans[n++] = 1;
      if (s < 3) {
        f[2] -= step;
        chans[n++] = 2;
      }
      for (int k = 0; k < n; k++) op(OP_WRITE, MCD_CH_FREQ(chans[k]), f[chans[k]], 0);
      car_commit(chans, n);
    }
    return car_run(15000 * sym);
  }
  if (!strcmp(name, "slips")) {
    /* a phase jump just past one rotation after lock, sync word on */
    static const double jump[3] = {170.0, -80.0, 40.0};
    car_plan_t p[3];
    for (int k = 0; k < 3; k++) {
      p[k] = car_plan(k, k, -110e6 + 110e6 * k, 0.02, 20.0);
      p[k].sync_en = 1;
      mcd_gen_ch_t d;
      memset(&d, 0, sizeof(d));
      d.num_jumps = 1;
      d.jump_idx[0] = (6000 + 100 * k) * sym;
      d.jump_rad[0] = jump[k] * M_PI / 180.0;
      car_signal(&p[k], &d);
      car.ch[k].slips = 1;
    }
    car_bringup(p, 3);
    return car_run(10000 * sym);
  }
  if (!strcmp(name, "sync_false_find")) {
    /* BPSK at 40 Msym/s and 20 dB with the word every 256 symbols: channel 0 at T = 30 with the inverted
       word planted at symbol 128 of every frame from frame 20 until the jump, channel 1 at T = 27 on
       random data; a carrier phase jump of pi in frame 112 on both, 119 frames. The first planted copy
       comes after LOCK, when the flywheel compares only the expected windows. */
    car_plan_t p[2];
    int64_t jump = ((int64_t)SYNC_JUMP_FRAME * SYNC_FRAME + 128) * CAR_SYM40 + 50;
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_BPSK, k ? 80e6 : -80e6, k ? -0.02 : 0.02, 20.0);
      p[k].cic_r = k ? 4 : 2;
      p[k].sps = k ? 2.5 : 5.0;
      p[k].sync_en = 1;
      p[k].sync_t = k ? SYNC_T_RANDOM : (int)MCD_SYNC_T_RESET;
      mcd_gen_ch_t d;
      memset(&d, 0, sizeof(d));
      d.num_jumps = 1;
      d.jump_idx[0] = jump;
      d.jump_rad[0] = M_PI;
      if (!k) {
        d.plant_pos = 128;
        d.plant_from = SYNC_PLANT_FRAME * SYNC_FRAME;
        d.plant_to = SYNC_JUMP_FRAME * SYNC_FRAME;
      }
      car_signal(&p[k], &d);
      car_ch_t *c = &car.ch[k];
      c->slips = 1;
      c->hold_lock = 1;
      c->sync_check = 1;
      c->sync_t = p[k].sync_t;
      c->sync = MCD_RST_SYNC;
      c->plant_pos = d.plant_pos;
      c->plant_from = d.plant_from;
      c->plant_to = d.plant_to;
      c->jump_sample = jump;
    }
    car_bringup(p, 2);
    return car_run((SYNC_JUMP_FRAME + 7) * SYNC_FRAME * CAR_SYM40);
  }
  if (!strcmp(name, "sync_overlap")) {
    /* 0x0F0F0F0F overlaps itself in 28 entries at a shift of 4, so with the word on it is refused at
       T = 28 and taken at T = 32; T = 33 is refused with the word on and taken with it off, T = 16 is
       refused. Both carriers are QPSK at 40 Msym/s and 20 dB */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_QPSK, k ? 60e6 : -60e6, k ? -0.04 : 0.04, 20.0);
      p[k].cic_r = k ? 4 : 2;
      p[k].sps = k ? 2.5 : 5.0;
      p[k].sync_en = !k;
      p[k].sync = k ? 0 : SYNC_OVERLAP_WORD;
      car_signal(&p[k], NULL);
      tb.sess[tb.cur].ch[k].expect_symbols = 1;
    }
    car.ch[0].lock_limit = CAR_LOCK_SYMBOLS_SYNC;
    p[0].sync_t = 28;
    p[1].sync_t = 33;
    p[1].sync_en = 1;
    car_regs(&p[0], car_freq_word(p[0].freq_hz), p[0].rolloff);
    car_regs(&p[1], car_freq_word(p[1].freq_hz), p[1].rolloff);
    op(OP_WRITE, MCD_CH_MODE(2), MCD_MODE_VAL_T(MCD_MOD_QPSK, 20, 0, 1, 16, 0), 0);
    op(OP_WRITE, MCD_COMMIT, 0x7, 0);
    op(OP_WAIT, 0, 120, 0);
    for (int ch = 0; ch < 3; ch++) op(OP_CHECK_ADM, (uint32_t)ch, 0, 0);
    int refused[3] = {0, 1, 2};
    channel_events(refused, 3, MCD_EVENT_REFUSED);

    /* the MODE write right after the COMMIT of channel 1 belongs to its next request only */
    p[0].sync_t = 32;
    p[1].sync_en = 0;
    for (int k = 0; k < 2; k++) car_regs(&p[k], car_freq_word(p[k].freq_hz), p[k].rolloff);
    op(OP_WRITE, MCD_COMMIT, 0x1, 0);
    op(OP_WRITE, MCD_COMMIT, 0x2, 0);
    op(OP_WRITE, MCD_CH_MODE(1), MCD_MODE_VAL_T(MCD_MOD_QPSK, 20, 0, 1, 33, 0), 0);
    op(OP_WAIT, 0, 120, 0);
    for (int ch = 0; ch < 2; ch++) {
      op(OP_READ_CMT, (uint32_t)ch, 0, 0);
      op(OP_POLL_BUSY, (uint32_t)ch, POLL_LIMIT, 0);
    }
    for (int ch = 0; ch < 3; ch++) op(OP_CHECK_ADM, (uint32_t)ch, 0, 0);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_POLL_LOCK, 0, (CAR_LOCK_SYMBOLS_SYNC + CAR_PIPE_SYMBOLS) * CAR_SYM40 + CAR_PLAN_SAMPLES, 0);
    op(OP_POLL_LOCK, 1, (CAR_LOCK_SYMBOLS + CAR_PIPE_SYMBOLS) * CAR_SYM40 + CAR_PLAN_SAMPLES, 0);

    /* that request is refused, and the running channel goes on untouched */
    op(OP_WRITE, MCD_COMMIT, 0x2, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_CHECK_ADM, 1, 0, 0);
    return car_run(6000 * CAR_SYM40);
  }
  if (!strcmp(name, "carrier_off")) {
    /* QPSK at 10 dB and 40 Msym/s, the carrier switched off after lock and on again, noise throughout */
    car_plan_t p = car_plan(0, MCD_M_MOD_QPSK, 50e6, 0.05, 10.0);
    p.cic_r = 2;
    mcd_gen_ch_t d;
    memset(&d, 0, sizeof(d));
    d.num_gates = 2;
    d.gate_idx[0] = CAR_OFF_AT * CAR_SYM40;
    d.gate_idx[1] = (CAR_OFF_AT + CAR_OFF_SPAN) * CAR_SYM40;
    car_signal(&p, &d);
    car_ch_t *c = &car.ch[0];
    c->off_sample = d.gate_idx[0];
    c->on_sample = d.gate_idx[1];
    c->slips = -1;
    c->ser_windows = 1;
    car_bringup(&p, 1);
    car_run(d.gate_idx[1] + (CAR_LOCK_SYMBOLS + 1100) * CAR_SYM40);
    int chans[1] = {0};
    channel_events(chans, 1, MCD_EVENT_LOCK);
    return 1;
  }
  if (!strcmp(name, "slip_detect")) {
    /* QPSK at 20 dB and 40 Msym/s, sync word off, tracking gain code 9; after lock a carrier step past
       the hold-in range of that code turns the constellation sector by sector while the loop pulls in */
    car_plan_t p = car_plan(0, MCD_M_MOD_QPSK, -50e6, 0.03, 20.0);
    p.cic_r = 2;
    mcd_gen_ch_t d;
    memset(&d, 0, sizeof(d));
    d.num_steps = 1;
    d.step_idx[0] = CAR_OFF_AT * CAR_SYM40;
    d.step_hz[0] = CAR_SLIP_STEP;
    car_signal(&p, &d);
    car_ch_t *c = &car.ch[0];
    c->step_sample = d.step_idx[0];
    c->slips = -1;
    c->ser_windows = 1;
    op(OP_WRITE, MCD_CH_LOOP(0), MCD_LOOP_VAL(4, CAR_SLIP_TRK, 6, 8, 0x40), 0);
    car_bringup(&p, 1);
    car_run(d.step_idx[0] + (CAR_SLIP_SPAN + CAR_LOCK_SYMBOLS + 1100) * CAR_SYM40);
    int chans[1] = {0};
    channel_events(chans, 1, MCD_EVENT_LOCK | MCD_EVENT_SLIP);
    return 1;
  }
  if (!strcmp(name, "phase_noise_8psk")) {
    /* 8PSK at 20 dB and 40 Msym/s with phase noise, sync word off at 5 and on at 2.5 samples per symbol */
    car_plan_t p[2];
    mcd_gen_ch_t d;
    memset(&d, 0, sizeof(d));
    d.pn_std = CAR_PN_STD;
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, k ? 60e6 : -60e6, k ? -0.02 : 0.02, 20.0);
      p[k].cic_r = k ? 4 : 2;
      p[k].sps = k ? 2.5 : 5.0;
      p[k].sync_en = k;
      car_signal(&p[k], &d);
      car.ch[k].hold_lock = 1;
      car.ch[k].slips = -1;
      car.ch[k].phase_noise = 1;
      car.ch[k].count_turns = !k;
    }
    car.min_slips = 1;
    car_bringup(p, 2);
    return car_run((CAR_LOCK_SYMBOLS_8PSK + CAR_PN_SPAN) * CAR_SYM40);
  }
  if (!strcmp(name, "hitless_during_estimate")) {
    /* QPSK at 10 dB, +8% and 40 Msym/s, a hitless step of 1% whose token reaches mcd_mf between the
       estimate's send and its load */
    car_plan_t p = car_plan(0, MCD_M_MOD_QPSK, 30e6, 0.08, 10.0);
    p.cic_r = 2;
    int ksend = car_est_symbol(&p);
    car_signal(&p, NULL);
    car_ch_t *c = &car.ch[0];
    c->est_window = ksend;
    c->ser_windows = 1;
    car_bringup(&p, 1);
    op(OP_RUN_TO, 0, (uint32_t)(12 + (ksend + CAR_EST_MID) * CAR_SYM40), 0);
    op(OP_WRITE, MCD_CH_FREQ(0), car_freq_word(p.freq_hz) + (uint32_t)floor(0.01 * 4294967296.0 / CAR_SYM40), 0);
    int chans[1] = {0};
    car_commit(chans, 1);
    return car_run((CAR_LOCK_SYMBOLS + 1100) * CAR_SYM40);
  }
  if (!strcmp(name, "band_edge_offset")) {
    /* +10% at roll-off 0.35 beside a neighbour 10 dB stronger 1.4 Rs above the carrier, at 2.5 and 5
       samples per symbol, 8 MER blocks of the slower channel */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_QPSK, k ? 60e6 : -100e6, 0.10, 20.0);
      p[k].rolloff = 35;
      p[k].cic_r = k ? 8 : 4;
      p[k].sps = k ? 5.0 : 2.5;
      p[k].power_db = -16.0;
      p[k].sync_en = 1;
      car_signal(&p[k], NULL);
      car.ch[k].lock_limit = 0;
      car.ch[k].hold_lock = 1;
      double rs = car_symrate(&p[k]);
      double fc = (int32_t)car_freq_word(p[k].freq_hz) / 4294967296.0 * MCD_M_FS;
      car_neighbour(MCD_M_MOD_QPSK, fc + (p[k].cfo + 1.4) * rs, rs, 0.35, -6.0, 101u + (uint64_t)k);
    }
    return car_band_edge_run(p, 8 * 1024 * 40 + 6000);
  }
  if (!strcmp(name, "band_edge_sps4")) {
    /* 25 Msym/s at 4 samples per symbol: the case of band_edge_offset through R 4, and 8PSK through R 2 and one
       halfband beside a neighbour of equal power 1.6 Rs above, which folds into band at the interpolator unless
       the anti-alias filter stops it; 8 MER blocks */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, k ? MCD_M_MOD_8PSK : MCD_M_MOD_QPSK, k ? 60e6 : -100e6, k ? 0.02 : 0.10, 20.0);
      p[k].rolloff = k ? 20 : 35;
      p[k].cic_r = k ? 2 : 4;
      p[k].hb = k;
      p[k].sps = 4.0;
      p[k].power_db = -16.0;
      p[k].sync_en = 1;
      car_signal(&p[k], NULL);
      car.ch[k].hold_lock = 1;
      double rs = car_symrate(&p[k]);
      double fc = (int32_t)car_freq_word(p[k].freq_hz) / 4294967296.0 * MCD_M_FS;
      if (k)
        car_neighbour(MCD_M_MOD_QPSK, fc + 1.6 * rs, rs, 0.20, -16.0, 103u);
      else
        car_neighbour(MCD_M_MOD_QPSK, fc + (p[k].cfo + 1.4) * rs, rs, 0.35, -6.0, 101u);
    }
    return car_band_edge_run(p, 8 * 1024 * 16 + 6000);
  }
  if (!strcmp(name, "band_edge_slip")) {
    /* QPSK at 40 Msym/s and 5 samples per symbol at +175 MHz, +2% of Rs, Es/N0 20 dB, sync word off, beside an
       8PSK carrier 20 dB stronger 1.25 Rs towards the centre. Every window of locked symbols must carry the sent
       labels at the lag of the first lock. Both carriers are pinned to one draw, because a slip within 20,000
       symbols is rare, and on this draw a loop that the neighbour can pull does slip. */
    car_plan_t p = car_plan(0, MCD_M_MOD_QPSK, 175e6, 0.02, 20.0);
    p.cic_r = 2;
    p.sps = 5.0;
    p.power_db = -30.0;
    p.pinned = 1;
    p.salt = 11;
    car_signal(&p, NULL);
    car.ch[0].lock_limit = 0;
    car.ch[0].hold_lock = 1;
    car.ch[0].ser_windows = 1;
    double rs = car_symrate(&p);
    double fc = (int32_t)car_freq_word(p.freq_hz) / 4294967296.0 * MCD_M_FS;
    car_neighbour_mod(MCD_M_MOD_8PSK, fc - 1.25 * rs, rs, 0.20, -10.0, 107u + (uint64_t)p.salt, 1);
    car_bringup(&p, 1);
    return car_run(BAND_EDGE_SLIP_SYMBOLS * 10);
  }
  if (!strcmp(name, "lane_move_estimate")) {
    /* QPSK at 40 Msym/s, 10 dB and +8% on channel 0, moved to lane 1 and back, each move gating it after the
       estimate's send and before its load; QPSK at 40 Msym/s on lane 1 throughout */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_QPSK, k ? -60e6 : 30e6, k ? 0.02 : 0.08, k ? 20.0 : 10.0);
      p[k].cic_r = k ? 4 : 2;
      p[k].sps = k ? 2.5 : 5.0;
      car_signal(&p[k], NULL);
      tb.sess[tb.cur].ch[k].expect_symbols = 1;
    }
    car.ch[1].hold_lock = 1;
    car_ch_t *c = &car.ch[0];
    c->move_window = car_est_symbol(&p[0]);
    c->ser_windows = 1;

    /* the enable and both moves write MODE and COMMIT right after their RUN_TO, so every commit point falls the
       same few samples after its target. Targets spaced by the delivery of symbol k + 4 less half a symbol, plus
       the 256-sample gate after a move, gate the channel just before that symbol. */
    int64_t wait = car_symbol_time(&p[0], c->move_window + CAR_EST_MID) - CAR_SYM40 / 2;
    int chans[1] = {1};
    car_regs(&p[1], car_freq_word(p[1].freq_hz), p[1].rolloff);
    op(OP_WRITE, MCD_CH_MODE(1), MCD_MODE_VAL(p[1].mod, p[1].rolloff, 1, 0, 0), 0);
    car_commit(chans, 1);
    car_regs(&p[0], car_freq_word(p[0].freq_hz), p[0].rolloff);
    int64_t w = 2000;
    for (int pass = 0; pass < 3; pass++) {
      op(OP_RUN_TO, 0, (uint32_t)w, 0);
      op(OP_WRITE, MCD_CH_MODE(0), MCD_MODE_VAL(p[0].mod, p[0].rolloff, pass & 1, 0, 0), 0);
      op(OP_WRITE, MCD_COMMIT, 1, 0);
      op(OP_WAIT, 0, pass ? 400 : 120, 0);
      op(OP_READ_CMT, 0, 0, 0);
      op(OP_POLL_BUSY, 0, POLL_LIMIT, 0);
      op(OP_CHECK_ADM, 0, 0, 0);
      op(OP_CHECK_LOAD, 0, 0, 0);
      op(OP_CHECK_LOAD, 1, 0, 0);
      if (pass < 2) w += wait + (pass ? LANE_MOVE_GATE : 0);
    }
    return car_run(w + LANE_MOVE_GATE + (CAR_LOCK_SYMBOLS + 1100) * CAR_SYM40);
  }
  if (!strcmp(name, "neighbour_slip")) {
    /* QPSK at 40 Msym/s (R 2, 5 samples per symbol) at +175 MHz, +2% of Rs and 20 dB, beside 8PSK 20 dB
       stronger 1.25 Rs towards the centre, sync word off */
    car_plan_t p = car_plan(0, MCD_M_MOD_QPSK, 175e6, 0.02, 20.0);
    p.cic_r = 2;
    p.power_db = -30.0;
    car_stimulus_begin(NEIGHBOUR_SLIP_SEED);
    car_signal(&p, NULL);
    car_neighbour(MCD_M_MOD_8PSK, 125e6, 40e6, 0.20, -10.0, 105u);
    car_stimulus_end();
    car.ch[0].sent_check = 1;
    car.ch[0].lock_limit = 0;
    car_bringup(&p, 1);
    return car_run((int64_t)NEIGHBOUR_SLIP_SYMBOLS * CAR_SYM40);
  }
  if (!strcmp(name, "lock_qpsk_sps2p25")) {
    /* QPSK at 6 dB, committed in one write: 20 Msym/s (R 4, 5 samples per symbol) at -10% and +10% of Rs,
       35.6 Msym/s (R 5, 2.25 samples per symbol) at -10%, and at +10% on channel 3, which is refused for
       lane load and leaves its carrier in the band. Every acquisition after the first flips the sign of
       the offsets with FREQ and restarts the three channels in one write. */
    static const double cfo[4] = {-0.10, 0.10, -0.10, 0.10};
    car_plan_t p[4];
    car_stimulus_begin(SPS2P25_SEED);
    for (int k = 0; k < 4; k++) {
      p[k] = car_plan(k, MCD_M_MOD_QPSK, -120e6 + 80e6 * k, cfo[k], 6.0);
      p[k].cic_r = k < 2 ? 4 : 5;
      p[k].sps = k < 2 ? 5.0 : 2.25;
      car_signal(&p[k], NULL);
      car.ch[k].ser_windows = 1;
      car_regs(&p[k], car_freq_word(p[k].freq_hz), p[k].rolloff);
    }
    car_stimulus_end();
    car.ch[3].used = 0;
    for (int k = 0; k < 3; k++) tb.sess[tb.cur].ch[k].expect_symbols = 1;

    int64_t span = (int64_t)SPS2P25_SPAN * sym;
    for (int a = 0; a < SPS2P25_ACQ; a++) {
      if (a > 0) {
        op(OP_RUN_TO, 0, (uint32_t)(a * span), 0);
        for (int k = 0; k < 3; k++) {
          double f = p[k].freq_hz + ((a & 1) ? 2.0 * p[k].cfo * car_symrate(&p[k]) : 0.0);
          op(OP_WRITE, MCD_CH_FREQ(k), car_freq_word(f), 0);
        }
      }
      op(OP_WRITE, MCD_COMMIT, a ? 0x7u : 0xFu, 0);
      op(OP_WAIT, 0, 120, 0);
      for (int k = 0; k < 3; k++) {
        op(OP_READ_CMT, (uint32_t)k, 0, 0);
        op(OP_POLL_BUSY, (uint32_t)k, POLL_LIMIT, 0);
      }
      if (a == 0) {
        for (int k = 0; k < 4; k++) op(OP_CHECK_ADM, (uint32_t)k, 0, 0);
        op(OP_CHECK, MCD_CH_STATUS(3), MCD_REFUSE_LOAD << 8, 7u << 8);
      }
    }
    return car_run(SPS2P25_ACQ * span);
  }
  if (!strcmp(name, "ber_8psk_ro05")) {
    /* 8PSK at roll-off 0.05, 0.5 dB above the theoretical Es/N0 for BER 1e-3, sync word at T = 22: 40 Msym/s
       (R 2) at +5% and +200 ppm, 20 Msym/s (R 4) at -5% and -200 ppm */
    char msg[160];
    double esn0 = car_theory_esn0(8, CAR_BER_TARGET);
    double isi = mcd_gen_isi_db(0.05, BER_RO05_PULSE);
    car.ber_esn0 = esn0 + CAR_BER_MARGIN_DB;
    printf("transmit pulse of %d symbols each side, isi %.1f dB against the ideal matched filter\n", BER_RO05_PULSE,
           isi);
    if (!(isi < BER_RO05_ISI_DB)) {
      snprintf(msg, sizeof(msg), "isi of the transmit pulse %.1f dB, it must stay below %.0f dB", isi,
               BER_RO05_ISI_DB);
      set_fail(msg);
    }
    car_plan_t p[2];
    car_stimulus_begin(BER_RO05_SEED);
    for (int k = 0; k < 2; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, k ? 90e6 : -90e6, k ? -0.05 : 0.05, isfinite(esn0) ? car.ber_esn0 : 20.0);
      p[k].cic_r = k ? 4 : 2;
      p[k].rolloff = 5;
      p[k].ppm = k ? -200.0 : 200.0;
      p[k].sync_en = 1;
      p[k].sync_t = 22;
      p[k].span = BER_RO05_PULSE;
      car_signal(&p[k], NULL);
      car.ch[k].ber_span = BER_RO05_SYMBOLS;
    }
    car_stimulus_end();
    car_bringup(p, 2);
    return car_run((CAR_LOCK_SYMBOLS_8PSK + BER_RO05_SYMBOLS + 1000) * sym);
  }
  if (!strcmp(name, "lock_qpsk_band")) {
    /* QPSK at 6 dB against one white floor, pulse of +-8 symbols, committed in one write: R 4 at 5 samples per
       symbol on channels 0 (hb 0, -10% of Rs) and 2 (hb 1, +10%), R 5 at 2.25 on channels 4 (hb 0, -10%) and
       6 (hb 1, +10%). Channel 6 is refused for lane load and leaves its carrier in the band. Every acquisition
       after the first flips the sign of the offsets with FREQ and restarts the three channels in one write. */
    static const int chans[4] = {0, 2, 4, 6};
    static const double cfo[4] = {-0.10, 0.10, -0.10, 0.10};
    car_plan_t p[4];
    car_stimulus_begin(LOCK_BAND_SEED);
    car_band_floor(LOCK_BAND_FLOOR_DB);
    for (int k = 0; k < 4; k++) {
      p[k] = car_plan(chans[k], MCD_M_MOD_QPSK, -120e6 + 80e6 * k, cfo[k], 6.0);
      p[k].cic_r = k < 2 ? 4 : 5;
      p[k].hb = k & 1;
      p[k].sps = k < 2 ? 5.0 : 2.25;
      p[k].span = 8;
      car_white(&p[k], LOCK_BAND_FLOOR_DB);
      car_signal(&p[k], NULL);
      car_regs(&p[k], car_freq_word(p[k].freq_hz), p[k].rolloff);
    }
    car_stimulus_end();
    car.ch[6].used = 0;
    for (int k = 0; k < 3; k++) tb.sess[tb.cur].ch[chans[k]].expect_symbols = 1;

    /* each acquisition runs 4,400 symbols of the slowest channel */
    int64_t span = (int64_t)LOCK_BAND_SPAN * (int64_t)llround(MCD_M_FS / car_symrate(&p[1]));
    for (int a = 0; a < LOCK_BAND_ACQ; a++) {
      if (a > 0) {
        op(OP_RUN_TO, 0, (uint32_t)(a * span), 0);
        for (int k = 0; k < 3; k++) {
          double f = p[k].freq_hz + ((a & 1) ? 2.0 * p[k].cfo * car_symrate(&p[k]) : 0.0);
          op(OP_WRITE, MCD_CH_FREQ(chans[k]), car_freq_word(f), 0);
        }
      }
      op(OP_WRITE, MCD_COMMIT, a ? 0x15u : 0x55u, 0);
      op(OP_WAIT, 0, 120, 0);
      for (int k = 0; k < 3; k++) {
        op(OP_READ_CMT, (uint32_t)chans[k], 0, 0);
        op(OP_POLL_BUSY, (uint32_t)chans[k], POLL_LIMIT, 0);
      }
      if (a == 0) {
        for (int k = 0; k < 4; k++) op(OP_CHECK_ADM, (uint32_t)chans[k], 0, 0);
        op(OP_CHECK, MCD_CH_STATUS(6), MCD_REFUSE_LOAD << 8, 7u << 8);
      }
    }
    return car_run(LOCK_BAND_ACQ * span);
  }
  if (!strcmp(name, "lock_qpsk_band_white") || !strcmp(name, "lock_qpsk_band_white_late")) {
    /* QPSK at 6 dB against one white floor, pulse of +-8 symbols, no clock offset, each carrier at +10% or -10%
       of its Rs and at roll-off 0.20 or 0.35 as drawn: R 4 with hb 1 at 5 samples per symbol on channels 0 and 2,
       R 5 at 2.25 on channel 4 and R 8 at 2.5 on channel 6, all four accepted from one COMMIT write */
    static const int chans[4] = {0, 2, 4, 6};
    static const int cic_r[4] = {4, 4, 5, 8};
    static const double sps[4] = {5.0, 5.0, 2.25, 2.5};
    car_plan_t p[4];

    /* in the draw of LOCK_WHITE_SEED the range rule returns the first estimate of channel 2 to zero, and in that
       of LOCK_WHITE_LATE_SEED the estimate is right but the loop stays below the coherent threshold until symbol
       4,095 */
    car_stimulus_begin(strcmp(name, "lock_qpsk_band_white") ? LOCK_WHITE_LATE_SEED : LOCK_WHITE_SEED);
    car_band_floor(LOCK_BAND_FLOOR_DB);
    for (int k = 0; k < 4; k++) {
      double cfo = mcd_rng_uniform(&tb.rng) < 0.5 ? -0.10 : 0.10;
      p[k] = car_plan(chans[k], MCD_M_MOD_QPSK, -120e6 + 80e6 * k, cfo, 6.0);
      p[k].cic_r = cic_r[k];
      p[k].hb = k < 2;
      p[k].sps = sps[k];
      p[k].rolloff = mcd_rng_uniform(&tb.rng) < 0.5 ? 20 : 35;
      p[k].span = 8;
      car_white(&p[k], LOCK_BAND_FLOOR_DB);
      car_signal(&p[k], NULL);
      car.ch[chans[k]].hold_lock = 1;
      car.ch[chans[k]].count_turns = 1;
      car_regs(&p[k], car_freq_word(p[k].freq_hz), p[k].rolloff);
      tb.sess[tb.cur].ch[chans[k]].expect_symbols = 1;
    }
    car_stimulus_end();

    op(OP_WRITE, MCD_COMMIT, 0x55u, 0);
    op(OP_WAIT, 0, 120, 0);
    for (int k = 0; k < 4; k++) {
      op(OP_READ_CMT, (uint32_t)chans[k], 0, 0);
      op(OP_POLL_BUSY, (uint32_t)chans[k], POLL_LIMIT, 0);
      op(OP_CHECK_ADM, (uint32_t)chans[k], 0, 0);
      op(OP_CHECK, MCD_CH_STATUS(chans[k]), MCD_STATUS_ENABLED, MCD_STATUS_ENABLED | (7u << 8));
    }

    /* one acquisition of 8,000 symbols of the 10 Msym/s channels, because the turn check keeps the lag of the
       first acquisition */
    return car_run((int64_t)LOCK_WHITE_SPAN * llround(MCD_M_FS / car_symrate(&p[0])));
  }
  if (!strcmp(name, "ber_8psk_white_sync")) {
    /* 8PSK at 40 Msym/s (R 2, 5 samples per symbol) at +49.2 MHz, roll-off 0.05, +5% of Rs, +200 ppm, white
       noise over the band, sync word at T = 22 with frames of 256 symbols, BER over 60,000 symbols from LOCK */
    double esn0 = car_theory_esn0(8, CAR_BER_TARGET);
    car.ber_esn0 = esn0 + CAR_BER_MARGIN_DB;
    car_pulse_isi(0.05, BER_SYNC_PULSE);
    car_plan_t p = car_plan(0, MCD_M_MOD_8PSK, 49.2e6, 0.05, isfinite(esn0) ? car.ber_esn0 : 20.0);
    p.cic_r = 2;
    p.rolloff = 5;
    p.ppm = 200.0;
    p.sync_en = 1;
    p.sync_t = 22;
    p.span = BER_SYNC_PULSE;
    double floor_db = p.power_db + 10.0 * log10(MCD_M_FS / car_symrate(&p)) - p.esn0;
    car_band_floor(floor_db);
    car_white(&p, floor_db);
    car_signal(&p, NULL);
    car.ch[0].ber_span = BER_SYNC_SYMBOLS;
    car_bringup(&p, 1);
    return car_run((int64_t)(CAR_LOCK_SYMBOLS_8PSK + BER_SYNC_SYMBOLS + 1000) * CAR_SYM40);
  }
  if (!strcmp(name, "ber_8psk_sync_from_lock")) {
    /* the carrier of ber_8psk_white_sync */
    car_plan_t p = car_plan(0, MCD_M_MOD_8PSK, 49.2e6, 0.05, 0.0);
    p.cic_r = 2;
    p.ppm = 200.0;
    return ber_lock_run(&p, 1, p.power_db, BER_LOCK_SEED);
  }
  if (!strcmp(name, "ber_8psk_band_from_lock")) {
    /* two carriers at 2.1 samples per symbol (R 5, 38.1 Msym/s) and two at 2.5 (R 8, 20 Msym/s), every pair of
       signs of the carrier and clock offsets once */
    static const double cfo[4] = {0.05, -0.05, -0.05, 0.05};
    static const double ppm[4] = {200.0, -200.0, 200.0, -200.0};
    car_plan_t p[4];
    for (int k = 0; k < 4; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, 49.2e6 + 90e6 * (k - 2), cfo[k], 0.0);
      p[k].cic_r = k < 2 ? 5 : 8;
      p[k].sps = k < 2 ? 2.1 : 2.5;
      p[k].ppm = ppm[k];
    }
    return ber_lock_run(p, 4, BER_ROLLOFF_POWER_DB, BER_LOCK_BAND_SEED);
  }
  if (!strcmp(name, "ber_8psk_white_rolloff")) {
    /* 8PSK at roll-off 0.05 and 0.10 (20 Msym/s, R 4) and 0.20 and 0.35 (10 Msym/s, R 8), 5 samples per
       symbol, +-5% of Rs and +-200 ppm in mixed signs, each at the same Es/N0 against one white floor, sync
       word at T = 22, BER over 20,000 symbols from LOCK on every channel */
    static const int rolloffs[4] = {5, 10, 20, 35};
    static const double cfo[4] = {0.05, -0.05, 0.05, -0.05};
    static const double ppm[4] = {200.0, -200.0, -200.0, 200.0};
    double esn0 = car_theory_esn0(8, CAR_BER_TARGET);
    car.ber_esn0 = esn0 + CAR_BER_MARGIN_DB;
    car_pulse_isi(0.05, BER_SYNC_PULSE);
    car_plan_t p[4];
    for (int k = 0; k < 4; k++) {
      p[k] = car_plan(k, MCD_M_MOD_8PSK, -120e6 + 80e6 * k, cfo[k], isfinite(esn0) ? car.ber_esn0 : 20.0);
      p[k].cic_r = k < 2 ? 4 : 8;
      p[k].rolloff = rolloffs[k];
      p[k].ppm = ppm[k];
      p[k].sync_en = 1;
      p[k].sync_t = 22;
      p[k].span = BER_SYNC_PULSE;
    }
    double floor_db = BER_ROLLOFF_POWER_DB + 10.0 * log10(MCD_M_FS / car_symrate(&p[0])) - p[0].esn0;
    car_band_floor(floor_db);
    for (int k = 0; k < 4; k++) {
      car_white(&p[k], floor_db);
      car_signal(&p[k], NULL);
      car.ch[k].ber_span = BER_ROLLOFF_SYMBOLS;
    }
    car_bringup(p, 4);
    return car_run((int64_t)(CAR_LOCK_SYMBOLS_8PSK + BER_ROLLOFF_SYMBOLS + 1000) * 2 * sym);
  }
  car.active = 0;
  return 0;
}

/* figures of the carrier tests, measured on the delivered symbols */

static const int car_k_of_label[3][8] = {{0, 1}, {0, 1, 3, 2}, {0, 1, 3, 2, 7, 6, 4, 5}};

static int car_rotate(int mod, int label, int r) {
  int order = 1 << mcd_bits_per_symbol(mod);
  int k = (car_k_of_label[mod][label] + r) % order;
  for (int l = 0; l < order; l++)
    if (car_k_of_label[mod][l] == k) return l;
  return 0;
}

static int car_decided(uint32_t tdata, int mod) {
  int label = 0;
  for (int b = 0; b < mcd_bits_per_symbol(mod); b++)
    if ((int8_t)((tdata >> (8 * b)) & 0xFF) < 0) label |= 1 << b;
  return label;
}

/* best lag and rotation of the delivered symbols from..to against the sent labels */
static int car_fit(const chan_t *c, const car_ch_t *cc, int from, int to, int64_t lag_lo, int64_t lag_hi,
                   int64_t *lag, int *rot, double *ser) {
  int order = 1 << mcd_bits_per_symbol(cc->mod);
  int best = -1, tested_best = 0;
  for (int64_t l = lag_lo; l <= lag_hi; l++) {
    for (int r = 0; r < order; r++) {
      int err = 0, tested = 0;
      for (int j = from; j < to && (best < 0 || err < best); j++) {
        int tx = mcd_gen_label(tb.gen, cc->gen, j + l);
        if (tx < 0) continue;
        err += car_decided(c->beat_data[j], cc->mod) != car_rotate(cc->mod, tx, r);
        tested++;
      }
      if (tested > 0 && (best < 0 || err < best)) {
        best = err;
        tested_best = tested;
        *lag = l;
        *rot = r;
      }
    }
  }
  *ser = tested_best ? (double)best / tested_best : 1.0;
  return best >= 0;
}

static int car_bit_errors(const chan_t *c, const car_ch_t *cc, int from, int to, int64_t lag, int rot,
                          int64_t *bits) {
  int err = 0;
  *bits = 0;
  for (int j = from; j < to; j++) {
    int tx = mcd_gen_label(tb.gen, cc->gen, j + lag);
    if (tx < 0) continue;
    err += __builtin_popcount((unsigned)(car_decided(c->beat_data[j], cc->mod) ^ car_rotate(cc->mod, tx, rot)));
    *bits += mcd_bits_per_symbol(cc->mod);
  }
  return err;
}

/* symbol error rate of M-PSK on AWGN, for judging the decisions after lock */
double car_ser_theory(int mod, double esn0_db) {
  double g = pow(10.0, esn0_db / 10.0);
  double q1 = 0.5 * erfc(sqrt(g) / M_SQRT2);
  if (mod == MCD_M_MOD_BPSK) return 0.5 * erfc(sqrt(2.0 * g) / M_SQRT2);
  if (mod == MCD_M_MOD_QPSK) return 2.0 * q1 - q1 * q1;
  return erfc(sqrt(2.0 * g) * sin(M_PI / 8.0) / M_SQRT2);
}

#define CAR_LOCKED(c, j) (((c)->beat_user[j] >> 4) & 1)
#define CAR_SLIPPED(c, j) (((c)->beat_user[j] >> 6) & 1)

static int car_fail(const char *msg) {
  set_fail(msg);
  return 0;
}

/* delivered symbol that carries the transmitted symbol at input sample n */
static int car_symbol_of(const car_ch_t *cc, int64_t lag, int64_t n) {
  double u = ((double)n - cc->delay) * (1.0 + cc->ppm * 1e-6) / cc->sps_in;
  return (int)((int64_t)ceil(u) - lag);
}

static int car_next_lock(const chan_t *c, int from, int state) {
  for (int j = from < 0 ? 0 : from; j < c->nbeats; j++)
    if (CAR_LOCKED(c, j) == state) return j;
  return -1;
}

/* the rule that cleared LOCK at symbol j: a run of slips ending on it, or else the coherent measure */
static const char *car_drop_rule(const chan_t *c, int j) {
  int run = 0, last = j;
  for (int k = j; k >= 0 && k > last - CAR_ONE_SIGN_SPAN && run < CAR_ONE_SIGN; k--)
    if (CAR_SLIPPED(c, k) && (run > 0 || k == j)) {
      run++;
      last = k;
    }
  return run >= CAR_ONE_SIGN ? "a run of slips" : "the coherent lock measure";
}

/* symbol error rate over every window of 800 locked symbols from 200 after LOCK, at the lag of the
   acquisition and the best rotation of each window; skip_from to skip_to is the disturbance */
static int car_ser_windows(int ch, const chan_t *c, const car_ch_t *cc, int from, int to, int64_t lag, int skip_from,
                           int skip_to) {
  char msg[256];
  double limit = 2.0 * car_ser_theory(cc->mod, cc->esn0) + 0.01, worst = 0.0;
  int ok = 1, windows = 0;
  for (int a = from; a < to;) {
    if (!CAR_LOCKED(c, a) || (a >= skip_from && a < skip_to)) {
      a++;
      continue;
    }
    int b = a;
    while (b < to && CAR_LOCKED(c, b) && !(b >= skip_from && b < skip_to)) b++;
    for (int w = a + 200; w + 200 <= b; w += 800) {
      int end = w + 800 < b ? w + 800 : b;
      int64_t l;
      int r;
      double ser;
      if (!car_fit(c, cc, w, end, lag, lag, &l, &r, &ser)) ser = 1.0;
      windows++;
      if (ser > worst) worst = ser;
      if (ser > limit) {
        snprintf(msg, sizeof(msg), "channel %d: symbol error rate %.3f over locked symbols %d to %d, at most %.3f", ch,
                 ser, w, end, limit);
        ok = car_fail(msg);
      }
    }
    a = b;
  }
  printf("channel %d: %d windows of locked symbols checked, worst symbol error rate %.4f (at most %.4f)\n", ch,
         windows, worst, limit);
  if (!windows) {
    snprintf(msg, sizeof(msg), "channel %d: no window of locked symbols to check the symbol error rate on", ch);
    ok = car_fail(msg);
  }
  return ok;
}

/* slips read from the rotation of the decisions against the sent labels, window by window. A turn
   and its reverse with no flag between them never reached three quarters of a sector and are dropped.
   Every other turn must meet its own slip flag from two windows before it to CAR_TURN_LATE after it,
   and every flag a turn. */
static int car_count_turns(int ch, const chan_t *c, const car_ch_t *cc, int from, int64_t lag) {
  char msg[256];
  int order = 1 << mcd_bits_per_symbol(cc->mod), w = CAR_TURN_WINDOW;
  int prev = -1, turns = 0, matched = 0, flags = 0, ok = 1;
  int *pos = (int *)malloc(sizeof(int) * ((size_t)c->nbeats / (size_t)w + 1) * (size_t)order);
  int *sign = (int *)malloc(sizeof(int) * ((size_t)c->nbeats / (size_t)w + 1) * (size_t)order);
  unsigned char *used = (unsigned char *)calloc((size_t)c->nbeats + 1, 1);
  for (int j = from; j < c->nbeats; j++) flags += CAR_SLIPPED(c, j) && CAR_LOCKED(c, j > 0 ? j - 1 : 0);

  /* turns, one per sector, judged while the channel is locked */
  for (int j = from; j + w <= c->nbeats; j += w) {
    int64_t l;
    int r;
    double ser;
    int locked = 1;
    for (int k = j; k < j + w; k++) locked &= CAR_LOCKED(c, k);
    if (!locked) {
      prev = -1;
      continue;
    }
    if (!car_fit(c, cc, j, j + w, lag, lag, &l, &r, &ser)) continue;
    if (prev >= 0 && r != prev) {
      int delta = (r - prev + order) % order;
      if (delta > order / 2) delta -= order;
      for (int t = 0; t < (delta < 0 ? -delta : delta); t++) {
        pos[turns] = j;
        sign[turns++] = delta < 0 ? -1 : 1;
      }
    }
    prev = r;
  }

  /* turns and their reverse without a flag */
  for (int i = 0; i + 1 < turns;) {
    int flagged = 0;
    for (int k = pos[i]; k < pos[i + 1] + w && k < c->nbeats; k++) flagged |= CAR_SLIPPED(c, k);
    if (sign[i] + sign[i + 1] == 0 && !flagged) {
      printf("channel %d: decisions turn near symbol %d and back near %d, no slip\n", ch, pos[i], pos[i + 1]);
      memmove(pos + i, pos + i + 2, sizeof(int) * (size_t)(turns - i - 2));
      memmove(sign + i, sign + i + 2, sizeof(int) * (size_t)(turns - i - 2));
      turns -= 2;
      if (i > 0) i--;
    } else {
      i++;
    }
  }

  int late = 0;
  for (int i = 0; i < turns; i++) {
    int hit = -1;
    for (int k = pos[i] - 2 * w; k < pos[i] + CAR_TURN_LATE && hit < 0; k++)
      if (k >= from && k < c->nbeats && CAR_SLIPPED(c, k) && !used[k]) hit = k;
    if (hit >= 0) {
      used[hit] = 1;
      matched++;
    } else if (pos[i] + CAR_TURN_LATE > c->nbeats) {
      late++;
    }
    printf("channel %d: decisions turn by %d sector near symbol %d, slip flag at %d%s\n", ch, sign[i], pos[i], hit,
           hit < 0 && pos[i] + CAR_TURN_LATE > c->nbeats ? ", too close to the end to be judged" : "");
  }
  free(pos);
  free(sign);
  free(used);
  printf("channel %d: %d turns of the decisions after LOCK, %d symbols with the slip flag, %d of them at a turn\n", ch,
         turns, flags, matched);
  if (matched + late < turns) {
    snprintf(msg, sizeof(msg), "channel %d: %d of %d turns of the decisions not counted as slips", ch,
             turns - late - matched, turns - late);
    ok = car_fail(msg);
  }
  if (flags > matched) {
    snprintf(msg, sizeof(msg), "channel %d: %d slips flagged without a turn of the decisions", ch, flags - matched);
    ok = car_fail(msg);
  }
  return ok;
}

/* sync-word rules of mcd_car run on the delivered decisions from the last rising symbol of the carrier lock
   before LOCK, with the fill count at that symbol taken from the finds of the symbols just before it. The frame
   flywheel gives the symbol at which LOCK rises and the symbols at which the channel turns and counts a slip.
   The decisions are then held against the sent labels, which turn at the carrier phase jump and back at each
   predicted turn. Every window that reaches T is sorted into the true word, a planted copy of the inverted word
   and random data. */
#define SYNC_SETTLE 8
#define SYNC_LEAD 64
#define SYNC_MISSES 4
#define SYNC_DIST_MAX 65535

static int sync_position(int64_t lag, int j) { return (int)(((j + lag) % SYNC_FRAME + SYNC_FRAME) % SYNC_FRAME); }

static int sync_planted(const car_ch_t *cc, int64_t lag, int j) {
  int64_t sent = j + lag;
  return cc->plant_pos && sync_position(lag, j) == cc->plant_pos + 31 && sent - 31 >= cc->plant_from &&
         sent - 31 < cc->plant_to;
}

/* rotation with the most matching entries of the window ending at symbol j, and its count */
static int sync_best(const chan_t *c, const car_ch_t *cc, int j, int *count) {
  int order = 1 << mcd_bits_per_symbol(cc->mod), best = 0;
  *count = -1;
  for (int r = 0; r < order; r++) {
    int match = 0;
    for (int e = 0; e < 32; e++) {
      int k = car_k_of_label[cc->mod][car_decided(c->beat_data[j - e], cc->mod)];
      match += k == (r + (int)((cc->sync >> e) & 1) * order / 2) % order;
    }
    if (match > *count) {
      *count = match;
      best = r;
    }
  }
  return best;
}

static int car_check_sync(int ch, const chan_t *c, const car_ch_t *cc, int lock_at, int64_t lag,
                          const unsigned char *carlock) {
  char msg[256];
  int ok = 1, order = 1 << mcd_bits_per_symbol(cc->mod);
  int j_jump = cc->jump_sample ? car_symbol_of(cc, lag, cc->jump_sample) : c->nbeats;

  int rise = -1;
  for (int j = 1; j <= lock_at && j < c->nbeats; j++)
    if (carlock[j] && !carlock[j - 1]) rise = j;
  if (rise < SYNC_LEAD + 31) {
    snprintf(msg, sizeof(msg), "channel %d: no rising symbol of the carrier lock %d symbols into the run before LOCK",
             ch, SYNC_LEAD + 31);
    return car_fail(msg);
  }

  /* the rules, on the delivered decisions */
  int fill = 31, frame = 0, prev = 0, prev_rot = 0, period = 0, dist = 0, misses = 0, word = 0, lock_rule = -1;
  int finds[3][8] = {{0}}, turns = 0, turn_at[MAX_EVENTS], turn_r[MAX_EVENTS], slip_at[MAX_EVENTS], slips = 0;
  for (int j = rise - SYNC_LEAD; j < c->nbeats; j++) {
    int count = -1, r = 0, full = fill == 31;
    if (full) r = sync_best(c, cc, j, &count);
    int reach = full && count >= cc->sync_t;
    if (j < rise) {
      fill = reach ? 0 : fill < 31 ? fill + 1 : 31;
      continue;
    }
    if (!carlock[j]) {
      snprintf(msg, sizeof(msg), "channel %d: carrier lock lost at symbol %d, the rules stop there", ch, j);
      ok = car_fail(msg);
      break;
    }
    int expected = frame && dist == period;
    int find = reach && (!frame || expected);
    int hit = find && expected;
    int establish = find && !frame && prev && prev_rot == r;
    int turn = find && r != 0 && (frame || (establish && word && dist == period));
    if (find) {
      int kind = sync_position(lag, j) == 31 ? 0 : sync_planted(cc, lag, j) ? 1 : 2;
      finds[kind][r]++;
      if (kind) printf("channel %d: find off the word under rotation %d at symbol %d, %d of 32 entries\n", ch, r, j,
                       count);
    }
    if (turn && turns < MAX_EVENTS) {
      turn_at[turns] = j;
      turn_r[turns++] = r;
    }
    if (turn && j > rise && carlock[j - 1] && word && slips < MAX_EVENTS) slip_at[slips++] = j;
    if (hit && !word) lock_rule = j + 1;
    word |= hit;
    fill = find ? 0 : fill < 31 ? fill + 1 : 31;
    if (establish) {
      frame = 1;
      period = dist;
      dist = 1;
      misses = 0;
      prev = 0;
    } else if (frame) {
      misses = !expected ? misses : find ? 0 : misses + 1;
      frame = misses < SYNC_MISSES;
      dist = expected ? 1 : dist + 1;
    } else {
      prev = find || (prev && dist != SYNC_DIST_MAX);
      if (find) prev_rot = r;
      dist = find ? 1 : (dist + 1) & SYNC_DIST_MAX;
    }
  }
  printf("channel %d: carrier lock from symbol %d, LOCK at %d by the rules and %d delivered, finds at T = %d of "
         "the true word %d and %d under rotation 0 and pi, of the planted word %d and %d, off the word %d and %d; "
         "%d turns predicted\n",
         ch, rise, lock_rule, lock_at, cc->sync_t, finds[0][0], finds[0][order / 2], finds[1][0],
         finds[1][order / 2], finds[2][0], finds[2][order / 2], turns);
  if (lock_rule != lock_at) {
    snprintf(msg, sizeof(msg), "channel %d: LOCK at symbol %d, the rules set it at %d", ch, lock_at, lock_rule);
    ok = car_fail(msg);
  }

  /* the planted inverted words must reach T, though the flywheel does not compare them */
  int planted = 0, reached = 0;
  for (int64_t f = cc->plant_from; cc->plant_pos && f < cc->plant_to; f += SYNC_FRAME) {
    int end = (int)(f + cc->plant_pos + 31 - lag), count;
    if (end <= lock_at || end >= j_jump) continue;
    planted++;
    reached += sync_best(c, cc, end, &count) == order / 2 && count >= cc->sync_t;
  }
  printf("channel %d: %d of %d planted inverted words reach T\n", ch, reached, planted);
  if (reached < planted) {
    snprintf(msg, sizeof(msg), "channel %d: %d of %d planted inverted words reach T", ch, reached, planted);
    ok = car_fail(msg);
  }

  /* one turn after LOCK, at the first word after the jump */
  int after = 0, first_after = -1;
  for (int t = 0; t < turns; t++) {
    if (turn_at[t] < lock_at) continue;
    if (!after++) first_after = turn_at[t];
  }
  if (after != 1 || first_after < j_jump || first_after - j_jump > SYNC_FRAME) {
    snprintf(msg, sizeof(msg), "channel %d: %d turns after LOCK predicted by the rules, the first at symbol %d, "
             "expected one within a frame of the jump at symbol %d", ch, after, first_after, j_jump);
    ok = car_fail(msg);
  }

  /* decisions against the sent labels, turned by pi from the jump to the turn */
  int wrong = 0, first_wrong = -1;
  for (int j = lock_at; j < c->nbeats; j++) {
    int rot = j >= j_jump ? order / 2 : 0;
    int near = abs(j - j_jump) <= SYNC_SETTLE;
    for (int t = 0; t < turns; t++)
      if (turn_at[t] >= lock_at && j > turn_at[t]) rot = (rot - turn_r[t] + order) % order;
    int tx = mcd_gen_label(tb.gen, cc->gen, j + lag);
    if (near || tx < 0) continue;
    if (car_decided(c->beat_data[j], cc->mod) != car_rotate(cc->mod, tx, rot)) {
      wrong++;
      if (first_wrong < 0) first_wrong = j;
    }
  }
  printf("channel %d: carrier phase jump at symbol %d, turn back at %d, %d decisions off the sent labels\n", ch,
         j_jump, first_after, wrong);
  if (wrong) {
    snprintf(msg, sizeof(msg), "channel %d: %d decisions from symbol %d on against the rotation the rules allow, "
             "the first at symbol %d", ch, wrong, lock_at, first_wrong);
    ok = car_fail(msg);
  }

  /* the slip flag on exactly the counted slips */
  int flagged = 0, matched = 0;
  for (int j = lock_at; j < c->nbeats; j++) {
    if (!CAR_SLIPPED(c, j)) continue;
    flagged++;
    for (int t = 0; t < slips; t++) matched += j == slip_at[t];
    printf("channel %d: slip flag at symbol %d\n", ch, j);
  }
  if (flagged != slips || matched != slips) {
    snprintf(msg, sizeof(msg), "channel %d: %d symbols with the slip flag after LOCK, %d at the %d slips the rules count",
             ch, flagged, matched, slips);
    ok = car_fail(msg);
  }
  return ok;
}

/* loss of LOCK with the carrier switched off, or by slips of one sign after a carrier step, and the relock */
static int car_check_loss(int ch, const chan_t *c, const car_ch_t *cc, int64_t lag) {
  char msg[256];
  int ok = 1;
  int64_t at = cc->off_sample ? cc->off_sample : cc->step_sample;
  int j_at = car_symbol_of(cc, lag, at);
  int first = car_next_lock(c, 0, 1);
  if (first < 0 || first >= j_at) {
    snprintf(msg, sizeof(msg), "channel %d: not locked at symbol %d, where the carrier is disturbed", ch, j_at);
    return car_fail(msg);
  }
  int drop = car_next_lock(c, first, 0);
  if (drop >= 0 && drop < j_at) {
    snprintf(msg, sizeof(msg), "channel %d: LOCK dropped at symbol %d, before the carrier was disturbed at %d", ch,
             drop, j_at);
    ok = car_fail(msg);
    drop = car_next_lock(c, j_at, 0);
  }
  int back = cc->off_sample ? car_symbol_of(cc, lag, cc->on_sample) : drop;
  int relock = car_next_lock(c, back < 0 ? c->nbeats : back, 1);
  printf("channel %d: LOCK at symbol %d, carrier %s at %d, LOCK low at %d, carrier back at %d, LOCK again at %d\n", ch,
         first, cc->off_sample ? "off" : "stepped", j_at, drop, back, relock);
  if (drop < 0) {
    snprintf(msg, sizeof(msg), "channel %d: LOCK never dropped after the carrier was disturbed at symbol %d", ch, j_at);
    return car_fail(msg);
  }

  if (cc->off_sample) {
    if (drop - j_at > CAR_OFF_DROP) {
      snprintf(msg, sizeof(msg), "channel %d: LOCK dropped %d symbols after the carrier went off, the bound is %d", ch,
               drop - j_at, CAR_OFF_DROP);
      ok = car_fail(msg);
    }
    int stray = car_next_lock(c, drop, 1);
    if (stray >= 0 && stray < back) {
      snprintf(msg, sizeof(msg), "channel %d: LOCK set at symbol %d with the carrier off", ch, stray);
      ok = car_fail(msg);
    }
  } else {
    int run = 0, last = -1;
    for (int j = j_at; j <= drop; j++)
      if (CAR_SLIPPED(c, j)) {
        printf("channel %d: slip flag at symbol %d\n", ch, j);
        run++;
        last = j;
      }
    printf("channel %d: %d slips flagged from the step to the loss of LOCK, the last at symbol %d\n", ch, run, last);
    if (run != CAR_ONE_SIGN || drop - last > CAR_SLIP_LOCK_DELAY) {
      snprintf(msg, sizeof(msg),
               "channel %d: LOCK dropped at symbol %d after %d slips of one sign (the last at %d), the rule is %d "
               "slips and LOCK low within %d symbols of the last",
               ch, drop, run, last, CAR_ONE_SIGN, CAR_SLIP_LOCK_DELAY);
      ok = car_fail(msg);
    }
  }

  int outside = 0;
  for (int j = 0; j < c->nbeats; j++) outside += CAR_SLIPPED(c, j) && (j < j_at || (relock >= 0 && j > relock));
  if (outside) {
    snprintf(msg, sizeof(msg), "channel %d: %d slips flagged outside the disturbance", ch, outside);
    ok = car_fail(msg);
  }
  if (relock < 0 || relock - back > CAR_LOCK_SYMBOLS) {
    snprintf(msg, sizeof(msg), "channel %d: LOCK again at symbol %d, more than %d symbols after %d", ch, relock,
             CAR_LOCK_SYMBOLS, back);
    ok = car_fail(msg);
  } else if (car_next_lock(c, relock, 0) >= 0) {
    snprintf(msg, sizeof(msg), "channel %d: LOCK dropped again at symbol %d after the relock", ch,
             car_next_lock(c, relock, 0));
    ok = car_fail(msg);
  }
  ok &= car_ser_windows(ch, c, cc, first, c->nbeats, lag, j_at, relock < 0 ? c->nbeats : relock);
  return ok;
}

/* the hitless token reached mcd_mf between the estimate's send and its load, and the estimate landed */
static int car_check_estimate(int ch, const chan_t *c, const car_ch_t *cc, const mcd_acq_t *acq) {
  char msg[256];
  int ok = 1, tok = -1;
  for (int j = 1; j < c->nbeats && tok < 0; j++)
    if ((c->beat_user[j] & 15) != (c->beat_user[0] & 15)) tok = j;
  printf("channel %d: first symbol of the hitless epoch %d, estimate sent at symbol %d and loaded at %d; model: %d "
         "estimates dropped, %d discarded\n",
         ch, tok, cc->est_window, cc->est_window + CAR_EST_LOAD, acq->est_dropped, acq->est_discarded);
  if (tok <= cc->est_window || tok > cc->est_window + CAR_EST_LOAD) {
    snprintf(msg, sizeof(msg), "channel %d: the hitless token reached mcd_mf at symbol %d, outside %d to %d", ch, tok,
             cc->est_window + 1, cc->est_window + CAR_EST_LOAD);
    ok = car_fail(msg);
  }
  if (acq->est_dropped || acq->est_discarded) {
    snprintf(msg, sizeof(msg), "channel %d: the estimate in flight across the hitless commit did not land", ch);
    ok = car_fail(msg);
  }
  return ok;
}

/* every lane move cut its acquisition after the estimate's send and before its load, so the last symbol on the
   old lane lies between them */
static int car_check_move(int ch, const chan_t *c, const car_ch_t *cc, const int *seg_start, int nseg,
                          const mcd_acq_t *acq) {
  char msg[256];
  int ok = 1, moves = 0;
  for (int g = 0; g + 1 < nseg; g++) {
    int epoch = (int)(c->beat_user[seg_start[g + 1]] & 15), move = 0;
    for (int e = 0; e < c->num_events; e++)
      move |= c->ev[e].epoch == epoch && c->ev[e].commit_kind == MCD_M_COMMIT_MOVE;
    if (!move) continue;
    moves++;
    int last = seg_start[g + 1] - seg_start[g] - 1;
    printf("channel %d acquisition %d: last symbol on the old lane %d, estimate sent at symbol %d and loaded at %d\n",
           ch, g, last, cc->move_window, cc->move_window + CAR_EST_LOAD);
    if (last < cc->move_window || last >= cc->move_window + CAR_EST_LOAD) {
      snprintf(msg, sizeof(msg), "channel %d acquisition %d: the lane move cut it at symbol %d, outside %d to %d", ch,
               g, last, cc->move_window, cc->move_window + CAR_EST_LOAD - 1);
      ok = car_fail(msg);
    }
  }
  printf("channel %d: %d lane moves, model: %d estimates dropped, %d discarded\n", ch, moves, acq->est_dropped,
         acq->est_discarded);
  if (moves == 0) ok = car_fail("no lane move between the estimate's send and its load");
  if (acq->est_discarded < moves) {
    snprintf(msg, sizeof(msg), "channel %d: %d estimates discarded in the model for %d lane moves", ch,
             acq->est_discarded, moves);
    ok = car_fail(msg);
  }
  return ok;
}

/* wrong decisions allowed among n at the theoretical symbol error rate, exceeded with a probability below 1e-3 */
static int car_poisson_limit(double mean) {
  double term = exp(-mean), sum = term;
  int k = 0;
  while (1.0 - sum >= 1e-3 && k < 1000000) {
    k++;
    term *= mean / k;
    sum += term;
  }
  return k;
}

/* every decision with LOCK set against the sent symbol. Each run of LOCK takes the lag that its first
   window fits best, and every window of the run is held at that lag with its own best rotation, so a carrier
   slip costs only the window it falls in. A window that fits another lag better is a timing slip. */
static int car_check_sent(int ch, const chan_t *c, const car_ch_t *cc, int from, int to, int64_t lag) {
  char msg[320];
  const int w = CAR_TURN_WINDOW;
  int checked = 0, wrong = 0, first = -1, slips = 0, ok = 1;
  for (int a = from; a < to;) {
    if (!CAR_LOCKED(c, a)) {
      a++;
      continue;
    }
    int b = a;
    while (b < to && CAR_LOCKED(c, b)) b++;
    int64_t held = lag, l;
    int r;
    double ser;
    if (car_fit(c, cc, a, a + 4 * w < b ? a + 4 * w : b, lag - 8, lag + 8, &l, &r, &ser)) held = l;
    for (int j = a; j < b; j += w) {
      int end = j + w < b ? j + w : b;
      if (!car_fit(c, cc, j, end, held, held, &l, &r, &ser)) continue;
      for (int k = j; k < end; k++) {
        int tx = mcd_gen_label(tb.gen, cc->gen, k + held);
        if (tx < 0) continue;
        checked++;
        if (car_decided(c->beat_data[k], cc->mod) == car_rotate(cc->mod, tx, r)) continue;
        wrong++;
        if (first < 0) first = k;
      }
      int64_t moved;
      double moved_ser;
      if (ser > 0.25 && car_fit(c, cc, j, end, held - 4, held + 4, &moved, &r, &moved_ser) && moved != held &&
          moved_ser < ser / 2) {
        printf("channel %d: symbols %d to %d with LOCK set fit the sent ones at lag %+lld from the lag of the run "
               "(symbol error rate %.3f there, %.3f at the lag of the run), cycle %lld\n",
               ch, j, end, (long long)(moved - held), moved_ser, ser, (long long)c->beat_cycle[j]);
        slips++;
        held = moved;
      }
    }
    a = b;
  }
  int limit = car_poisson_limit(checked * car_ser_theory(cc->mod, cc->esn0));
  printf("channel %d: %d of %d decisions with LOCK set differ from the sent symbols (at most %d at Es/N0 %.1f dB), "
         "first at symbol %d, %d timing slips\n",
         ch, wrong, checked, limit, cc->esn0, first, slips);
  if (wrong > limit) {
    snprintf(msg, sizeof(msg),
             "channel %d: %d of %d decisions with LOCK set differ from the sent symbols, the first at symbol %d "
             "(cycle %lld), at most %d at Es/N0 %.1f dB; %d timing slips with LOCK set",
             ch, wrong, checked, first, (long long)c->beat_cycle[first], limit, cc->esn0, slips);
    ok = car_fail(msg);
  }
  return ok;
}

static int frame_check(int ch, const chan_t *c, const car_ch_t *cc, int lock_at, int64_t lag,
                       const unsigned char *carlock);

static int car_check_channel(int ch) {
  session_t *s = &tb.sess[tb.cur];
  chan_t *c = &s->ch[ch];
  car_ch_t *cc = &car.ch[ch];
  char msg[512];
  int ok = 1;

  /* model record of the same run, with the carrier lock of every symbol */
  mcd_chain_t *m = mcd_chain_new(MCD_M_KIND_FIXED);
  unsigned char *carlock = (unsigned char *)calloc((size_t)c->nbeats + 1, 1);
  int next_ev = 0, made = 0;
  for (int64_t n = 0; n < s->n; n++) {
    for (int e = next_ev; e < c->num_events; e++)
      if (c->ev[e].gate_idx == n) mcd_chain_gate(m, 1);
    while (next_ev < c->num_events && c->ev[next_ev].idx == n) {
      event_t *e = &c->ev[next_ev++];
      mcd_chain_gate(m, 0);
      mcd_chain_token(m, e->commit_kind != MCD_M_COMMIT_HITLESS, 0, 1, &e->cfg, e->epoch);
    }
    if (c->rst_idx > 0 && n == c->rst_idx) mcd_chain_token(m, 1, 1, 0, NULL, c->epoch);
    int32_t ci, cq;
    mcd_ic_apply(&s->ic, s->si[n], s->sq[n], &ci, &cq);
    mcd_sym_t sym;
    if (mcd_chain_sample(m, ci, cq, &sym, 1) && made < c->nbeats) carlock[made++] = (unsigned char)sym.carlock;
  }
  mcd_acq_t acq;
  mcd_chain_acq(m, &acq);
  mcd_chain_free(m);

  /* acquisitions: the first symbol, every flushing epoch and the restart mark */
  int seg_start[CAR_MAX_SEG + 1], nseg = 0;
  int64_t seg_sample[CAR_MAX_SEG];
  int prev_epoch = -1;
  for (int j = 0; j < c->nbeats && nseg < CAR_MAX_SEG; j++) {
    int epoch = (int)(c->beat_user[j] & 15);
    int start = j == 0 || ((c->beat_user[j] >> 5) & 1);
    int64_t at = (c->beat_user[j] >> 5) & 1 ? c->rst_idx : -1;
    if (epoch != prev_epoch) {
      for (int e = 0; e < c->num_events; e++) {
        if (c->ev[e].epoch == epoch && c->ev[e].commit_kind != MCD_M_COMMIT_HITLESS) {
          start = 1;
          if (at < 0) at = c->ev[e].idx;
        }
      }
    }
    prev_epoch = epoch;
    if (!start) continue;
    seg_start[nseg] = j;
    seg_sample[nseg] = at < 0 ? 0 : at;
    nseg++;
  }
  seg_start[nseg] = c->nbeats;

  int slips = 0;
  for (int j = 0; j < c->nbeats; j++) slips += (c->beat_user[j] >> 6) & 1;
  int order = 1 << mcd_bits_per_symbol(cc->mod);
  int64_t first_lag = 0;
  int first_lock = -1;

  for (int g = 0; g < nseg; g++) {
    int from = seg_start[g], to = seg_start[g + 1];
    int lock_at = -1, drops = 0, carlock_at = -1;
    for (int j = from; j < to; j++) {
      int lock = (c->beat_user[j] >> 4) & 1;
      if (lock && lock_at < 0) lock_at = j - from;
      if (!lock && lock_at >= 0) drops++;
      if (carlock[j] && carlock_at < 0) carlock_at = j - from;
    }
    if (cc->carlock_limit) {
      printf("channel %d acquisition %d: carrier lock at symbol %d (model), the target is within %d\n", ch, g,
             carlock_at, cc->carlock_limit);
      if ((to - from > cc->carlock_limit || g == nseg - 1) && (carlock_at < 0 || carlock_at >= cc->carlock_limit)) {
        snprintf(msg, sizeof(msg), "channel %d acquisition %d: carrier lock at symbol %d, the target is within %d", ch,
                 g, carlock_at, cc->carlock_limit);
        ok = car_fail(msg);
      }
    }
    /* the first symbol delivered after a commit point was sent a few dozen symbols before it */
    double u = ((double)seg_sample[g] - cc->delay) * (1.0 + cc->ppm * 1e-6) / cc->sps_in;
    int64_t lag_lo = (int64_t)floor(u) - from - 48, lag_hi = lag_lo + 56;
    int64_t lag = 0;
    int rot = 0;
    double ser = 1.0;
    int fit_from = lock_at >= 0 ? from + lock_at + 200 : to - 1000;
    if (fit_from < from) fit_from = from;
    int fit_to = fit_from + 800 < to ? fit_from + 800 : to;
    int fitted = fit_to > fit_from && car_fit(c, cc, fit_from, fit_to, lag_lo, lag_hi, &lag, &rot, &ser);
    printf("channel %d acquisition %d: %d symbols, LOCK at symbol %d, %d unlocked symbols after it, "
           "rotation %d of %d, symbol error rate %.4f at lag %lld\n",
           ch, g, to - from, lock_at, drops, rot, order, ser, (long long)lag);
    if (!cc->lock_limit && !cc->never_lock)
      printf("channel %d acquisition %d: lock time %d symbols, a figure without a target\n", ch, g, lock_at);
    if (cc->never_lock && lock_at >= 0) {
      snprintf(msg, sizeof(msg), "channel %d: LOCK set at symbol %d of acquisition %d, which must never lock", ch,
               lock_at, g);
      set_fail(msg);
      ok = 0;
    }
    if (cc->never_carlock) {
      printf("channel %d acquisition %d: carrier lock at symbol %d (model), none allowed\n", ch, g, carlock_at);
      if (carlock_at >= 0) {
        snprintf(msg, sizeof(msg), "channel %d: carrier lock set at symbol %d of acquisition %d, which must never lock",
                 ch, carlock_at, g);
        ok = car_fail(msg);
      }
    }
    if (cc->least_symbols && to - from < cc->least_symbols) {
      snprintf(msg, sizeof(msg), "channel %d acquisition %d: %d symbols delivered, at least %d must be judged", ch, g,
               to - from, cc->least_symbols);
      ok = car_fail(msg);
    }
    int long_enough = to - from > cc->lock_limit || g == nseg - 1;
    if (cc->lock_limit && long_enough && (lock_at < 0 || lock_at >= cc->lock_limit)) {
      snprintf(msg, sizeof(msg), "channel %d acquisition %d: LOCK at symbol %d, the target is within %d", ch, g,
               lock_at, cc->lock_limit);
      set_fail(msg);
      ok = 0;
    }
    if (cc->hold_lock && drops) {
      int drop = car_next_lock(c, from + lock_at, 0);
      snprintf(msg, sizeof(msg), "channel %d: LOCK dropped on %d symbols after it was set, first at symbol %d by %s", ch,
               drops, drop - from, car_drop_rule(c, drop));
      set_fail(msg);
      ok = 0;
    }
    if (g == 0 && fitted) first_lag = lag;
    if (g == 0 && lock_at >= 0 && fitted) first_lock = from + lock_at;
    if (cc->ser_windows && lock_at >= 0 && !fitted) {
      snprintf(msg, sizeof(msg), "channel %d acquisition %d: too few symbols after LOCK to check them", ch, g);
      ok = car_fail(msg);
    }
    if (cc->ser_windows && lock_at >= 0 && fitted && !cc->off_sample && !cc->step_sample)
      ok &= car_ser_windows(ch, c, cc, from + lock_at, to, lag, -1, -1);
    if (cc->sent_check && lock_at >= 0 && fitted) ok &= car_check_sent(ch, c, cc, from + lock_at, to, lag);
    double ser_limit = 2.0 * car_ser_theory(cc->mod, cc->esn0) + 0.01;
    if (lock_at >= 0 && fitted && ser > ser_limit && !cc->phase_noise) {
      snprintf(msg, sizeof(msg), "channel %d acquisition %d: symbol error rate %.3f after LOCK, at most %.3f expected",
               ch, g, ser, ser_limit);
      set_fail(msg);
      ok = 0;
    }
    if (lock_at >= 0 && cc->sync_en && fitted && rot != 0) {
      snprintf(msg, sizeof(msg), "channel %d acquisition %d: rotation %d of %d with the sync word on", ch, g,
               rot, order);
      set_fail(msg);
      ok = 0;
    }
    if ((cc->slips > 0 || cc->phase_noise) && cc->sync_en && lock_at >= 0 && to - from > 2000) {
      int64_t l2 = lag;
      int r2 = 0;
      double s2 = 1.0;
      car_fit(c, cc, to - 800, to, lag, lag, &l2, &r2, &s2);
      printf("channel %d: rotation %d at the end, symbol error rate %.4f\n", ch, r2, s2);
      if (r2 != 0) {
        snprintf(msg, sizeof(msg), "channel %d: rotation %d after the slip, the sync word did not restore it", ch,
                 r2);
        set_fail(msg);
        ok = 0;
      }
    }
    if ((cc->ber_from || cc->ber_span) && g == nseg - 1) {
      /* from a fixed symbol, or over a fixed count from LOCK */
      int ber_at = cc->ber_span ? (lock_at < 0 ? to : from + lock_at) : from + cc->ber_from;
      int ber_to = cc->ber_span && ber_at + cc->ber_span < to ? ber_at + cc->ber_span : to;
      int least = cc->ber_span ? cc->ber_span : 20000;
      int64_t bits;
      int err = car_bit_errors(c, cc, ber_at, ber_to, lag, rot, &bits);
      double ber = bits ? (double)err / bits : 1.0;
      printf("ber channel %d: %d errors in %lld bits over %d symbols, BER %.3g at Es/N0 %.2f dB, target %.0e "
             "(0.5 dB above the theoretical %.2f dB)\n",
             ch, err, (long long)bits, ber_to - ber_at, ber, car.ber_esn0, CAR_BER_TARGET,
             car.ber_esn0 - CAR_BER_MARGIN_DB);
      if (cc->ber_span) {
        int head_to = ber_at + BER_LOCK_HEAD < ber_to ? ber_at + BER_LOCK_HEAD : ber_to;
        int64_t head_bits;
        int head = car_bit_errors(c, cc, ber_at, head_to, lag, rot, &head_bits);
        printf("ber channel %d: %d errors in %lld bits over the first %d symbols from LOCK, BER %.3g\n", ch, head,
               (long long)head_bits, head_to - ber_at, head_bits ? (double)head / head_bits : 1.0);
      }
      if (err > 0) {
        double at = car_theory_esn0(8, ber);
        printf("ber channel %d: implementation loss %.2f dB at BER %.3g\n", ch, car.ber_esn0 - at, ber);
      }
      if (ber_to - ber_at < least || ber > CAR_BER_TARGET) {
        snprintf(msg, sizeof(msg), "channel %d: BER %.3g over %d symbols, target %.0e over at least %d", ch, ber,
                 ber_to - ber_at, CAR_BER_TARGET, least);
        set_fail(msg);
        ok = 0;
      }
    }
  }

  if (cc->slips >= 0 && slips != cc->slips) {
    snprintf(msg, sizeof(msg), "channel %d: %d symbols with the slip flag, expected %d", ch, slips, cc->slips);
    set_fail(msg);
    ok = 0;
  }
  if (acq.slips != slips) {
    snprintf(msg, sizeof(msg), "channel %d: model counted %d slips, the block flagged %d", ch, acq.slips, slips);
    set_fail(msg);
    ok = 0;
  }
  int rules = cc->count_turns || cc->off_sample || cc->step_sample || cc->sync_check;
  if (rules && first_lock < 0) {
    snprintf(msg, sizeof(msg), "channel %d: no LOCK in the first acquisition, so its rules cannot be checked", ch);
    ok = car_fail(msg);
  } else {
    if (cc->sync_check) ok &= car_check_sync(ch, c, cc, first_lock, first_lag, carlock);
    if (cc->count_turns) ok &= car_count_turns(ch, c, cc, first_lock, first_lag);
    if (cc->off_sample || cc->step_sample) ok &= car_check_loss(ch, c, cc, first_lag);
  }
  ok &= frame_check(ch, c, cc, first_lock, first_lag, carlock);
  car.slips_seen += slips;
  if (cc->est_window) ok &= car_check_estimate(ch, c, cc, &acq);
  if (cc->move_window) ok &= car_check_move(ch, c, cc, seg_start, nseg, &acq);
  if (cc->est_events && acq.est_dropped + acq.est_discarded < cc->est_events) {
    snprintf(msg, sizeof(msg), "channel %d: no estimate was dropped or discarded, the flush missed the window", ch);
    set_fail(msg);
    ok = 0;
  }
  if (cc->drop_window && c->rst_idx > 0) {
    int first_drop = -1;
    for (int j = 0; j < c->nbeats; j++) {
      if ((c->beat_user[j] >> 5) & 1) {
        for (int g = nseg - 1; g >= 0; g--)
          if (seg_start[g] < j) {
            first_drop = j - seg_start[g];
            break;
          }
        break;
      }
    }
    printf("channel %d: first symbol dropped at the stall is symbol %d, estimate sent at symbol %d\n", ch,
           first_drop, cc->drop_window);
    if (first_drop < cc->drop_window || first_drop > cc->drop_window + 5) {
      snprintf(msg, sizeof(msg), "channel %d: the restart did not fall between the estimate's send and load", ch);
      set_fail(msg);
      ok = 0;
    }
  }
  free(carlock);
  if (cc->wrong_candidate || cc->never_carlock)
    printf("channel %d: first estimate of the model %.4f of Rs, carrier at %.4f\n", ch, acq.first_freq, cc->cfo);
  if (cc->wrong_candidate) {
    double miss = fabs(acq.first_freq - cc->cfo);
    if (miss < 1.0 / 16.0) {
      snprintf(msg, sizeof(msg), "channel %d: the model picked the right 8PSK candidate, the case is not covered",
               ch);
      set_fail(msg);
      ok = 0;
    }
  }
  return ok;
}

static int car_figures(void) {
  if (!car.active) return 1;
  int ok = 1;
  for (int ch = 0; ch < tb.num_channels; ch++)
    if (car.ch[ch].used) ok &= car_check_channel(ch);
  if (car.slips_seen < car.min_slips) {
    char msg[128];
    snprintf(msg, sizeof(msg), "%d slips in the test, at least %d expected", car.slips_seen, car.min_slips);
    ok = car_fail(msg);
  }
  return ok;
}

static int car_report(int ch, uint32_t errs) {
  char msg[256];
  if (!car.active || car.ch[ch].slips <= 0) return 1;
  if ((errs & 0xFFFFu) != (uint32_t)car.ch[ch].slips) {
    snprintf(msg, sizeof(msg), "channel %d: ERRS counts %u slips, expected %d", ch, (unsigned)(errs & 0xFFFFu),
             car.ch[ch].slips);
    set_fail(msg);
    return 0;
  }
  return 1;
}

/* commit events of a channel, for running the model without the block */
int mcd_dpi_event(int ch, int k, long long *idx, int *kind, int *epoch, mcd_cfg_t *cfg) {
  chan_t *c = &tb.sess[tb.cur].ch[ch];
  if (k >= c->num_events) return 0;
  *idx = c->ev[k].idx;
  *kind = c->ev[k].commit_kind;
  *epoch = c->ev[k].epoch;
  *cfg = c->ev[k].cfg;
  return 1;
}

int mcd_dpi_restart_epoch(int ch) { return tb.sess[tb.cur].ch[ch].epoch; }

/* the commit point of the accepted channel, then STATUS and EVENT of channels first to last - 1 */
static void admission_settled(int accepted, int first, int last) {
  op(OP_WAIT, 0, 120, 0);
  op(OP_READ_CMT, (uint32_t)accepted, 0, 0);
  op(OP_POLL_BUSY, (uint32_t)accepted, POLL_LIMIT, 0);
  for (int ch = first; ch < last; ch++) op(OP_CHECK_ADM, (uint32_t)ch, 0, 0);
  op(OP_CHECK_LOAD, 0, 0, 0);
}

/* modulation, roll-off, lane, sync enable, T and off */
#define MODE_FIELDS 0xBF033F03u

static int build_test(const char *name) {
  plan_t bring = {5, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 1, 1, 0x0F000000u, -12.0, 300.0};
  if (!strcmp(name, "bringup_8psk_lane1") || !strcmp(name, "bringup_8psk_lane0")) {
    bring.lane = strstr(name, "lane1") ? 1 : 0;
    /* STATUS polled until LOCK, at most until the second 8PSK lock check of mcd_car (symbol 6,148 at
       64 samples per symbol) */
    bringup_ops(&bring, 1, 0);
    op(OP_POLL_LOCK, 5, CAR_LOCK_SYMBOLS_8PSK * 64 + 4000, 0);
    op(OP_RUN, 0, 2000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    op(OP_CHECK, MCD_CH_STATUS(5), 1u | MCD_STATUS_LOCK | MCD_STATUS_ENABLED | ((uint32_t)bring.lane << 12),
       0xDFu | (7u << 8) | (1u << 12));
    op(OP_READ_ZERO, MCD_CH_DROPS(5), 0, 0);
    return 1;
  }
  if (!strncmp(name, "rates_", 6)) {
    int mod = plan_mod(name);
    if (strstr(name, "_mix")) {
      /* 0.1, 6.25 and two 40 Msym/s decimations on one lane, 300,000 samples:
         75, 4,700, 30,000 and 30,000 symbols */
      plan_t p[4] = {
          {0, mod, 2, 0, 0x50000, 20, 0, 0, 0x0C000000u, -16.0, 300.0},
          {1, mod, 4, 0, 0x28000, 35, 0, 0, 0x30000000u, -16.0, 300.0},
          {2, mod, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -16.0, 300.0},
          {3, mod, 64, 4, 256000, 5, 0, 0, 0x9F000000u, -16.0, 300.0},
      };
      bringup_ops(p, 4, 300000);
    } else {
      /* R = 2 with one halfband at 2.5 sps, 20,000 symbols */
      plan_t p = {6, mod, 2, 1, 0x28000, 25, 0, 0, 0xE0000000u, -12.0, 300.0};
      bringup_ops(&p, 1, 200000);
    }
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "mer_8psk_20db")) {
    /* eight 1,024-symbol blocks at 64 samples per symbol, the last one measured */
    bring.lane = 0;
    bring.esn0 = 20.0;
    tb.mer_test = 1;
    tb.esn0 = 20.0;
    bringup_ops(&bring, 1, 8 * 1024 * 64 + 4000);
    op(OP_DRAIN, 0, 4000, 0);
    op(OP_READ_MER, 5, 0, 0);
    return 1;
  }
  if (!strcmp(name, "reset_mid_traffic")) {
    bring.lane = 0;
    bringup_ops(&bring, 1, 40000);
    /* the write in flight at the reset is lost */
    op(OP_RESET, MCD_CH_FREQ(5), 7, 1);
    op(OP_CHECK, MCD_CH_STATUS(5), 0, 0xFFFFFFFFu);
    check_reg(MCD_CH_FREQ(5), 0);
    bringup_ops(&bring, 1, 40000);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "backpressure")) {
    /* tready high 60% of cycles, tvalid gaps 10%, 150,000 samples */
    tb.ready = 0.6;
    tb.gap = 0.1;
    plan_t p[3] = {
        {1, MCD_M_MOD_QPSK, 4, 0, 0x28000, 35, 0, 0, 0x30000000u, -16.0, 300.0},
        {2, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -16.0, 300.0},
        {4, MCD_M_MOD_BPSK, 16, 0, 0x40000, 30, 0, 0, 0x60000000u, -16.0, 300.0},
    };
    bringup_ops(p, 3, 150000);
    op(OP_DRAIN, 0, 6000, 0);
    for (int k = 0; k < 3; k++) op(OP_READ_ZERO, MCD_CH_DROPS(p[k].ch), 0, 0);
    return 1;
  }
  if (!strcmp(name, "regs_access")) {
    int n = tb.num_channels;
    plan_t loud = {0, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0x20000000u, -1.0, 300.0};
    add_signal(&loud);
    int chans[2] = {0, n - 1};
    for (int k = 0; k < 2; k++) check_channel_reset(chans[k]);
    uint32_t glob[] = {MCD_COMMIT, MCD_IRQ_STATUS, MCD_IRQ_ENABLE, MCD_IC_COMMIT, MCD_IC_DC, MCD_GLB_EVENT,
                       MCD_GLB_ENABLE, MCD_IC_IDX_LO, MCD_IC_IDX_HI, MCD_LANE0_LOAD};
    for (size_t k = 0; k < sizeof(glob) / sizeof(glob[0]); k++) check_reg(glob[k], 0);
    check_reg(MCD_IC_IQ, 0x4000);
    if (tb.num_lanes > 1) check_reg(MCD_LANE1_LOAD, 0);
    else op(OP_READ_ERR, MCD_LANE1_LOAD, 0, 0);
    op(OP_READ_ERR, 0x02C, 0, 0);
    op(OP_READ_ERR, 0x048, 0, 0);
    op(OP_READ_ERR, 0x0FC, 0, 0);
    if (n < MCD_M_MAX_CH) {
      op(OP_READ_ERR, MCD_CH_FREQ(n), 0, 0);
      op(OP_WRITE_ERR, MCD_CH_FREQ(n), 0x12345678u, 0);
    }
    op(OP_WRITE_ERR, 0x048, 0xFFFFFFFFu, 0);
    op(OP_WRITE, MCD_ID, 0, 0);
    check_reg(MCD_ID, MCD_ID_VALUE);
    op(OP_WRITE_STRB, MCD_CH_FREQ(0), 0xAABBCCDDu, 0x5);
    check_reg(MCD_CH_FREQ(0), 0x00BB00DDu);
    op(OP_WRITE_STRB, MCD_CH_FREQ(0), 0x11223344u, 0xA);
    check_reg(MCD_CH_FREQ(0), 0x11BB33DDu);
    op(OP_WRITE, MCD_CH_SYNC(n - 1), 0xCAFEF00Du, 0);
    check_reg(MCD_CH_SYNC(n - 1), 0xCAFEF00Du);
    op(OP_WRITE, MCD_CH_MODE(n - 1), 0xFFFFFFFFu, 0);
    check_reg(MCD_CH_MODE(n - 1), MODE_FIELDS);
    op(OP_WRITE_STRB, MCD_CH_MODE(n - 1), 0x11000000u, 0x8);
    check_reg(MCD_CH_MODE(n - 1), (MODE_FIELDS & 0x00FFFFFFu) | 0x11000000u);
    op(OP_WRITE, MCD_CH_MODE(n - 1), MCD_RST_MODE, 0);
    op(OP_WRITE, MCD_IRQ_ENABLE, 0xFFFFFFFFu, 0);
    op(OP_CHECK, MCD_IRQ_ENABLE, n == 32 ? 0xFFFFFFFFu : (1u << n) - 1u, 0xFFFFFFFFu);
    op(OP_WRITE, MCD_COMMIT, 0, 0);
    check_reg(MCD_COMMIT, 0);
    /* a loud carrier clips at the input, 20,000 samples */
    op(OP_RUN_TO, 0, 20000, 0);
    op(OP_DRAIN, 0, 64, 0);
    op(OP_READ_OVR, 0, 0, 0);
    op(OP_WRITE, MCD_OVR_COUNT, 0, 0);
    check_reg(MCD_OVR_COUNT, 0);
    return 1;
  }
  if (!strcmp(name, "admission")) {
    plan_t ok5 = {5, MCD_M_MOD_QPSK, 2, 0, 0x50000, 25, 0, 0, 0x20000000u, -14.0, 300.0};
    plan_t ok6 = {6, MCD_M_MOD_8PSK, 2, 0, 0x50000, 25, 0, 0, 0x60000000u, -14.0, 300.0};
    add_signal(&ok5);
    add_signal(&ok6);
    /* field out of range, one channel each */
    op(OP_WRITE, MCD_CH_DECIM(0), MCD_DECIM_VAL(1, 0, 0x40000), 0);
    op(OP_WRITE, MCD_CH_DECIM(1), MCD_DECIM_VAL(8, 5, 0x40000), 0);
    op(OP_WRITE, MCD_CH_DECIM(2), MCD_DECIM_VAL(8, 1, 0x58000), 0);
    op(OP_WRITE, MCD_CH_MODE(3), MCD_MODE_VAL(1, 40, 0, 0, 0), 0);
    op(OP_WRITE, MCD_CH_MODE(4), MCD_MODE_VAL(3, 20, 0, 0, 0), 0);
    op(OP_WRITE, MCD_CH_DECIM(7), MCD_DECIM_VAL(64, 4, 0x50000), 0);
    if (tb.num_lanes == 1) op(OP_WRITE, MCD_CH_MODE(7), MCD_MODE_VAL(1, 20, 1, 0, 0), 0);
    op(OP_WRITE, MCD_COMMIT, 0x9F, 0);
    /* two channels racing for the last capacity of lane 0 */
    op(OP_WRITE, MCD_CH_FREQ(5), ok5.freq, 0);
    op(OP_WRITE, MCD_CH_DECIM(5), MCD_DECIM_VAL(ok5.cic_r, ok5.hb, ok5.sps_q16), 0);
    op(OP_WRITE, MCD_CH_MODE(5), MCD_MODE_VAL(ok5.mod, ok5.rolloff, 0, 0, 0), 0);
    op(OP_WRITE, MCD_CH_FREQ(6), ok6.freq, 0);
    op(OP_WRITE, MCD_CH_DECIM(6), MCD_DECIM_VAL(ok6.cic_r, ok6.hb, ok6.sps_q16), 0);
    op(OP_WRITE, MCD_CH_MODE(6), MCD_MODE_VAL(ok6.mod, ok6.rolloff, 0, 0, 0), 0);
    op(OP_WRITE, MCD_COMMIT, 0x60, 0);
    /* busy: the same channel again at once */
    op(OP_WRITE, MCD_COMMIT, 0x20, 0);
    admission_settled(5, 0, 8);
    /* channel 6 fits at R = 4 */
    op(OP_WRITE, MCD_CH_DECIM(6), MCD_DECIM_VAL(4, 0, 0x28000), 0);
    op(OP_WRITE, MCD_COMMIT, 0x40, 0);
    admission_settled(6, 6, 7);

    /* T and the overlap of the word, in one write: overlap at T = 28, range before overlap, T ignored
       with the word off (the channel takes the last 512 of lane 0), overlap before load, and load; then
       channel 0 again while its refusal is pending, which ends as busy */
    static const uint32_t word_and_t[5][3] = {
        {SYNC_OVERLAP_WORD, 1, 28}, {SYNC_OVERLAP_WORD, 1, 16}, {MCD_RST_SYNC, 0, 40},
        {SYNC_OVERLAP_WORD, 1, 28}, {MCD_RST_SYNC, 1, MCD_SYNC_T_RESET},
    };
    for (int ch = 0; ch < 5; ch++) {
      op(OP_WRITE, MCD_CH_DECIM(ch), MCD_DECIM_VAL(8, 1, 0x40000), 0);
      op(OP_WRITE, MCD_CH_SYNC(ch), word_and_t[ch][0], 0);
      op(OP_WRITE, MCD_CH_MODE(ch), MCD_MODE_VAL_T(MCD_MOD_QPSK, 20, 0, word_and_t[ch][1], word_and_t[ch][2], 0), 0);
    }
    op(OP_WRITE, MCD_COMMIT, 0x1F, 0);
    op(OP_WRITE, MCD_COMMIT, 0x01, 0);
    admission_settled(2, 0, 5);
    tb.sess[tb.cur].ch[5].expect_symbols = 1;
    op(OP_RUN_TO, 0, 50000, 0);

    /* a MODE.OFF commit is refused only when busy, whatever its T and word */
    op(OP_WRITE, MCD_CH_SYNC(2), SYNC_OVERLAP_WORD, 0);
    op(OP_WRITE, MCD_CH_MODE(2), MCD_MODE_VAL_T(MCD_MOD_QPSK, 20, 0, 1, 16, 1), 0);
    commit_and_poll(0x4, 120);
    op(OP_CHECK_ADM, 2, 0, 0);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_RUN_TO, 0, 60000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "drop_restart")) {
    /* tready held low for 3,000 cycles after 30,000 samples, every FIFO fills, 120,000 samples */
    plan_t p[2] = {
        {1, MCD_M_MOD_QPSK, 4, 0, 0x28000, 35, 0, 0, 0x30000000u, -16.0, 300.0},
        {2, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -16.0, 300.0},
    };
    int chans[2] = {p[0].ch, p[1].ch};
    tb.expect_restart = 1;
    bringup_ops(p, 2, 30000);
    stall_ops(chans, 2, 3000);
    op(OP_RUN_TO, 0, 120000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "input_correction")) {
    /* a new dc and iq set after 30,000 samples, 90,000 samples */
    plan_t p = {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -14.0, 300.0};
    bringup_ops(&p, 1, 30000);
    op(OP_WRITE, MCD_GLB_ENABLE, 1, 0);
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(120, -75), 0);
    op(OP_WRITE, MCD_IC_IQ, MCD_IC_IQ_VAL(0x4180, -0x0400), 0);
    op(OP_CHECK_IRQ, 0, 0, 0);
    op(OP_WRITE, MCD_IC_COMMIT, 1, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_IC, 0, 0, 0);
    check_reg(MCD_GLB_EVENT, 1);
    op(OP_CHECK_IRQ, 0, 1, 0);
    op(OP_WRITE, MCD_GLB_EVENT, 1, 0);
    check_reg(MCD_GLB_EVENT, 0);
    op(OP_CHECK_IRQ, 0, 0, 0);
    check_reg(MCD_IC_DC, MCD_IC_DC_VAL(120, -75));
    op(OP_RUN_TO, 0, 90000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "retune_under_load")) {
    plan_t p[2] = {
        {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -14.0, 300.0},
        {3, MCD_M_MOD_8PSK, 16, 0, 0x40000, 25, 0, 0, 0x30000000u, -14.0, 300.0},
    };
    /* new mode on channel 2 after 40,000 samples, its neighbour untouched, 100,000 samples */
    bringup_ops(p, 2, 40000);
    op(OP_WRITE, MCD_CH_MODE(2), MCD_MODE_VAL(MCD_M_MOD_8PSK, 30, 0, 0, 0), 0);
    op(OP_WRITE, MCD_CH_AGC(2), MCD_AGC_VAL(0x2000, 4), 0);
    op(OP_WRITE, MCD_COMMIT, 0x4, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_CMT, 2, 0, 0);
    op(OP_RUN_TO, 0, 100000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    op(OP_CHECK_ADM, 2, 0, 0);
    op(OP_CHECK_ADM, 3, 0, 0);
    return 1;
  }
  if (!strcmp(name, "hitless_step")) {
    bring.lane = 0;
    /* +0.5% of the symbol rate after 40,000 samples, 2,000 symbols in all */
    bringup_ops(&bring, 1, 40000);
    op(OP_WRITE, MCD_CH_FREQ(5), bring.freq + 335544u, 0);
    op(OP_WRITE, MCD_COMMIT, 0x20, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_CMT, 5, 0, 0);
    /* a second commit while the step is still pending is refused as busy */
    op(OP_COMMIT_STEP, 5, 2, 20000);
    op(OP_RUN_TO, 0, 128000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    op(OP_CHECK_ADM, 5, 0, 0);
    return 1;
  }
  if (build_car_test(name)) return 1;
  return build_commit_test(name);
}


/* commit path tests */

#define KEPT_PLANS 32

static plan_t kept[KEPT_PLANS];
static int num_kept;

static uint32_t freq_word(double mhz) { return (uint32_t)(int64_t)llround(mhz / 400.0 * 4294967296.0); }

static double plan_ns(const plan_t *p) { return p->cic_r * (double)(1 << p->hb) * (p->sps_q16 / 65536.0); }

/* frequency step of a fraction of the symbol rate, in FREQ units */
static uint32_t plan_step(const plan_t *p, double fraction) {
  return (uint32_t)(int64_t)llround(fraction * 4294967296.0 / plan_ns(p));
}

static void keep_plans(const plan_t *p, int n) {
  for (int k = 0; k < n && num_kept < KEPT_PLANS; k++) kept[num_kept++] = p[k];
}

static void write_mode(const plan_t *p, int lane, int off) {
  op(OP_WRITE, MCD_CH_MODE(p->ch), MCD_MODE_VAL(p->mod, p->rolloff, lane, p->sync_en, off), 0);
}

/* commit, read the recorded point once placed and poll until the token has left the demapper */
static void commit_and_poll(uint32_t mask, uint32_t wait) {
  op(OP_WRITE, MCD_COMMIT, mask, 0);
  op(OP_WAIT, 0, wait, 0);
  for (int ch = 0; ch < tb.num_channels; ch++) {
    if (!((mask >> ch) & 1)) continue;
    op(OP_READ_CMT, (uint32_t)ch, 0, 0);
    op(OP_POLL_BUSY, (uint32_t)ch, POLL_LIMIT, 0);
  }
}

/* the same registers read by the first session, so that both sessions place their commits alike */
static void session_preamble(void) {
  op(OP_CHECK, MCD_ID, MCD_ID_VALUE, 0xFFFFFFFFu);
  op(OP_CHECK, MCD_BUILD, (uint32_t)tb.num_channels | ((uint32_t)tb.num_lanes << 8), 0x33Fu);
}

/* the second session of untouched_identical sees the same band from its first sample */
static void replay_band(void) {
  mcd_gen_free(tb.gen);
  mcd_rng_seed(&tb.rng, tb.seed * 0x2545F4914F6CDD1Dull + 1);
  tb.gen = mcd_gen_new(MCD_M_FS, -300.0, tb.seed);
  for (int k = 0; k < num_kept; k++) add_signal(&kept[k]);
}

#define EMIT_LOCK 1
#define EMIT_CARLOCK 2
#define EMIT_TRACK 4
#define EMIT_START 8

/* m is the chain that made sym, whose acquisition count has just been advanced past it */
static void record_emit(chan_t *c, const mcd_chain_t *m, int64_t n, const mcd_sym_t *sym) {
  if (c->nemit == c->emit_cap) {
    c->emit_cap = c->emit_cap ? 2 * c->emit_cap : 4096;
    c->emit = (int64_t *)realloc(c->emit, (size_t)c->emit_cap * sizeof(int64_t));
    c->emit_epoch = (int *)realloc(c->emit_epoch, (size_t)c->emit_cap * sizeof(int));
    c->emit_lock = (unsigned char *)realloc(c->emit_lock, (size_t)c->emit_cap);
  }
  c->emit[c->nemit] = n;
  c->emit_epoch[c->nemit] = sym->epoch;
  c->emit_lock[c->nemit] =
      (unsigned char)((sym->lock ? EMIT_LOCK : 0) | (sym->carlock ? EMIT_CARLOCK : 0) | (sym->track ? EMIT_TRACK : 0) |
                      (m->car.count == 1 && !m->car.run ? EMIT_START : 0));
  c->nemit++;
}

static int cmp_i64(const void *a, const void *b) {
  int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;
  return x < y ? -1 : x > y;
}

/* symbols from the commit point to the first symbol of the new epoch. The port figure takes the
   beat of that symbol, less the channel's own latency from sample to beat (the median over the
   next 64 symbols of the epoch), against the cycle the commit point was accepted in. */
static int measure_latency(session_t *s, int ch) {
  static const char *const kind_name[5] = {"refused", "flushing", "hitless", "off", "lane move"};
  chan_t *c = &s->ch[ch];
  char msg[256];
  int ok = 1;
  for (int e = 0; e < c->num_events; e++) {
    event_t *ev = &c->ev[e];
    if (ev->commit_kind == MCD_M_COMMIT_OFF) continue;
    int first = -1;
    for (int k = 0; k < c->nemit && k < c->nbeats; k++) {
      if (c->emit_epoch[k] == ev->epoch && c->emit[k] >= ev->idx) {
        first = k;
        break;
      }
    }
    int64_t lat[64];
    int nlat = 0;
    for (int k = first + 1; first >= 0 && k < c->nemit && k < c->nbeats && nlat < 64; k++) {
      if (c->emit_epoch[k] != ev->epoch) break;
      lat[nlat++] = c->beat_cycle[k] - s->cycle[c->emit[k]];
    }
    if (first < 0 || nlat < 16) {
      snprintf(msg, sizeof(msg), "channel %d epoch %d: too few symbols of the new epoch to measure the commit", ch,
               ev->epoch);
      set_fail(msg);
      ok = 0;
      continue;
    }
    qsort(lat, (size_t)nlat, sizeof(lat[0]), cmp_i64);
    double ns = ev->cfg.cic_r * (double)(1 << ev->cfg.hb) * (ev->cfg.sps_q16 / 65536.0);
    double model = (double)(c->emit[first] - ev->idx) / ns;
    double port = (double)(c->beat_cycle[first] - lat[nlat / 2] - s->cycle[ev->idx]) / ns;
    printf("commit latency channel %d epoch %d (%s): first symbol %.2f symbols after the commit point at the "
           "port, %.2f in the model\n",
           ch, ev->epoch, kind_name[ev->commit_kind], port, model);
    if (port > tb.latency_max) tb.latency_max = port;
    if (port > 2.0 || model > 2.0) {
      snprintf(msg, sizeof(msg), "channel %d epoch %d: first symbol of the new epoch %.2f symbols after the commit "
               "point (model %.2f), more than 2", ch, ev->epoch, port, model);
      set_fail(msg);
      ok = 0;
    }
  }
  return ok;
}

/* every channel but the committed one leaves both sessions beat for beat alike */
static int check_untouched(void) {
  char msg[256];
  int ok = 1;
  if (tb.cur != 1) {
    set_fail("untouched_identical: the second session did not run");
    return 0;
  }
  for (int ch = 0; ch < tb.num_channels; ch++) {
    chan_t *a = &tb.sess[0].ch[ch], *b = &tb.sess[1].ch[ch];
    if (ch == tb.replay_ch || (a->num_events == 0 && b->num_events == 0)) continue;
    int same = a->nbeats == b->nbeats && a->nbeats > 0 && a->num_events == b->num_events;
    for (int e = 0; same && e < a->num_events; e++) same = a->ev[e].idx == b->ev[e].idx;
    for (int k = 0; same && k < a->nbeats; k++)
      same = a->beat_data[k] == b->beat_data[k] && a->beat_user[k] == b->beat_user[k];
    printf("channel %d: %d symbols with the commit on channel %d, %d without, %s\n", ch, a->nbeats, tb.replay_ch,
           b->nbeats, same ? "identical" : "different");
    if (!same) {
      snprintf(msg, sizeof(msg), "channel %d: output differs between the runs with and without the commit on "
               "channel %d", ch, tb.replay_ch);
      set_fail(msg);
      ok = 0;
    }
  }
  return ok;
}

static void events_and_irq(const plan_t *p, int n, uint32_t expect_event) {
  int chans[MCD_M_MAX_CH];
  for (int k = 0; k < n; k++) chans[k] = p[k].ch;
  channel_events(chans, n, expect_event);
}

/* the winner of a race placed and complete, the loser refused with its interrupt, which is then cleared */
static void race_outcome(int winner, int loser) {
  op(OP_WAIT, 0, 120, 0);
  op(OP_READ_CMT, (uint32_t)winner, 0, 0);
  op(OP_POLL_BUSY, (uint32_t)winner, POLL_LIMIT, 0);
  op(OP_CHECK_ADM, (uint32_t)winner, 0, 0);
  op(OP_CHECK_ADM, (uint32_t)loser, 0, 0);
  op(OP_CHECK_LOAD, 0, 0, 0);
  op(OP_CHECK, MCD_IRQ_STATUS, 1u << loser, 1u << loser);
  op(OP_CHECK_IRQ, 0, 1, 0);
  op(OP_WRITE, MCD_CH_EVENT(loser), MCD_EVENT_REFUSED, 0);
  op(OP_CHECK, MCD_CH_EVENT(loser), 0, 0x3Fu);
  op(OP_CHECK_IRQ, 0, 0, 0);
}

static int build_commit_test(const char *name) {
  if (!strcmp(name, "commit_latency")) {
    /* 40 and 6.25 Msym/s: enable, hitless step of 0.5% of Rs, AGC change with FREQ back, and on the large
       build a lane move and back, 30,000 samples apart */
    plan_t p[2] = {
        {1, MCD_M_MOD_QPSK, 4, 0, 0x28000, 25, 0, 0, freq_word(-101.0), -14.0, 300.0},
        {2, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 0, freq_word(37.5), -14.0, 300.0},
    };
    tb.latency_test = 1;
    bringup_ops(p, 2, 30000);
    for (int k = 0; k < 2; k++) op(OP_WRITE, MCD_CH_FREQ(p[k].ch), p[k].freq + plan_step(&p[k], 0.005), 0);
    commit_and_poll(0x6, 120);
    op(OP_RUN_TO, 0, 60000, 0);
    for (int k = 0; k < 2; k++) {
      op(OP_WRITE, MCD_CH_FREQ(p[k].ch), p[k].freq, 0);
      op(OP_WRITE, MCD_CH_AGC(p[k].ch), MCD_AGC_VAL(0x1C00, 5), 0);
    }
    commit_and_poll(0x6, 120);
    int64_t end = 90000;
    if (tb.num_lanes > 1) {
      op(OP_RUN_TO, 0, 90000, 0);
      for (int k = 0; k < 2; k++) write_mode(&p[k], 1, 0);
      commit_and_poll(0x6, 400);
      op(OP_RUN_TO, 0, 120000, 0);
      for (int k = 0; k < 2; k++) write_mode(&p[k], 0, 0);
      commit_and_poll(0x6, 400);
      end = 150000;
    }
    op(OP_RUN_TO, 0, (uint32_t)end, 0);
    op(OP_DRAIN, 0, 4000, 0);

    /* the 8PSK channel cannot lock before symbol 4100 of an acquisition, past the end of this run */
    op(OP_CHECK, MCD_CH_EVENT(p[0].ch), MCD_EVENT_LOCK, MCD_EVENT_LOCK);
    op(OP_CHECK, MCD_CH_EVENT(p[1].ch), 0, MCD_EVENT_LOCK);
    events_and_irq(p, 2, MCD_EVENT_EPOCH);
    return 1;
  }
  if (!strcmp(name, "untouched_identical")) {
    /* four channels, a flushing commit on channel 3 after 30,000 samples, then the same band and
       seed again from reset without it, 80,000 samples each */
    plan_t p[4] = {
        {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-62.5), -16.0, 300.0},
        {3, MCD_M_MOD_8PSK, 16, 0, 0x40000, 25, 0, 0, freq_word(75.0), -16.0, 300.0},
        {5, MCD_M_MOD_BPSK, 4, 0, 0x28000, 30, 0, 0, freq_word(150.0), -16.0, 300.0},
        {6, MCD_M_MOD_QPSK, 32, 1, 0x32000, 20, 0, 0, freq_word(-130.0), -16.0, 300.0},
    };
    tb.replay = 1;
    tb.replay_ch = 3;
    tb.all_final = 1;
    keep_plans(p, 4);
    bringup_ops(p, 4, 30000);
    op(OP_WRITE, MCD_CH_MODE(3), MCD_MODE_VAL(MCD_M_MOD_QPSK, 35, 0, 0, 0), 0);
    commit_and_poll(0x8, 120);
    op(OP_RUN_TO, 0, 80000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    for (int k = 0; k < 4; k++) op(OP_REPORT, (uint32_t)p[k].ch, 0, 0);
    op(OP_RESET, 0, 7, 0);
    session_preamble();
    for (int k = 0; k < 4; k++) {
      op(OP_WRITE, MCD_CH_FREQ(p[k].ch), p[k].freq, 0);
      op(OP_WRITE, MCD_CH_DECIM(p[k].ch), MCD_DECIM_VAL(p[k].cic_r, p[k].hb, p[k].sps_q16), 0);
      op(OP_WRITE, MCD_CH_MODE(p[k].ch), MCD_MODE_VAL(p[k].mod, p[k].rolloff, p[k].lane, p[k].sync_en, 0), 0);
      op(OP_WRITE, MCD_CH_LOOP(p[k].ch), MCD_RST_LOOP, 0);
    }
    op(OP_WRITE, MCD_COMMIT, 0x6C, 0);
    op(OP_WAIT, 0, 120, 0);
    for (int k = 0; k < 4; k++) {
      op(OP_READ_CMT, (uint32_t)p[k].ch, 0, 0);
      op(OP_POLL_BUSY, (uint32_t)p[k].ch, POLL_LIMIT, 0);
      op(OP_CHECK, MCD_CH_STATUS(p[k].ch), MCD_STATUS_ENABLED, MCD_STATUS_ENABLED | (7u << 8));
    }
    op(OP_RUN_TO, 0, 80000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "commit_race")) {
    /* lane 0 holds 2048 + 1024 of 3686, so one more R = 8 channel (512) fits and a second does not */
    plan_t base[2] = {
        {0, MCD_M_MOD_QPSK, 2, 0, 0x50000, 25, 0, 0, freq_word(-150.0), -16.0, 300.0},
        {1, MCD_M_MOD_8PSK, 4, 0, 0x28000, 25, 0, 0, freq_word(-90.0), -16.0, 300.0},
    };
    plan_t c2 = {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-20.0), -16.0, 300.0};
    plan_t c3 = {3, MCD_M_MOD_BPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(30.0), -16.0, 300.0};
    plan_t c4 = {4, MCD_M_MOD_QPSK, 8, 0, 0x50000, 30, 0, 0, freq_word(90.0), -16.0, 300.0};
    bringup_ops(base, 2, 20000);
    op(OP_CHECK_LOAD, 0, 0, 0);

    /* one write, the lower channel takes the capacity */
    add_channel(&c2);
    add_channel(&c3);
    op(OP_WRITE, MCD_IRQ_ENABLE, 1u << 3, 0);
    op(OP_CHECK_IRQ, 0, 0, 0);
    op(OP_WRITE, MCD_COMMIT, 0x0C, 0);
    op(OP_CHECK, MCD_CH_STATUS(2), MCD_STATUS_BUSY, MCD_STATUS_BUSY);
    op(OP_WRITE, MCD_COMMIT, 0x04, 0);
    op(OP_CHECK, MCD_CH_STATUS(2), MCD_STATUS_BUSY | (MCD_REFUSE_BUSY << 8), MCD_STATUS_BUSY | (7u << 8));
    race_outcome(2, 3);
    op(OP_RUN_TO, 0, 40000, 0);

    /* channel 2 off, then two writes two cycles apart: the earlier one, for channel 4, wins */
    write_mode(&c2, 0, 1);
    commit_and_poll(0x04, 120);
    op(OP_CHECK_ADM, 2, 0, 0);
    op(OP_CHECK_LOAD, 0, 0, 0);
    add_channel(&c4);
    op(OP_COMMIT_BURST, 0x10, 0x08, 0);
    op(OP_CHECK, MCD_CH_STATUS(4), MCD_STATUS_BUSY, MCD_STATUS_BUSY);
    race_outcome(4, 3);
    op(OP_RUN_TO, 0, 70000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "commit_race_queued")) {
    /* channels 5 to 7 out of range keep admission busy while the writes for channels 4 and 3 wait
       behind them; the earlier write, for channel 4, takes the last capacity */
    plan_t base[2] = {
        {0, MCD_M_MOD_QPSK, 2, 0, 0x50000, 25, 0, 0, freq_word(-150.0), -16.0, 300.0},
        {1, MCD_M_MOD_8PSK, 4, 0, 0x28000, 25, 0, 0, freq_word(-90.0), -16.0, 300.0},
    };
    plan_t c3 = {3, MCD_M_MOD_BPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(30.0), -16.0, 300.0};
    plan_t c4 = {4, MCD_M_MOD_QPSK, 8, 0, 0x50000, 30, 0, 0, freq_word(90.0), -16.0, 300.0};
    bringup_ops(base, 2, 20000);
    add_channel(&c3);
    add_channel(&c4);
    for (int ch = 5; ch < 8; ch++) op(OP_WRITE, MCD_CH_DECIM(ch), MCD_DECIM_VAL(1, 0, 0x40000), 0);
    op(OP_COMMIT_BURST, 0xE0, 0x10, 0x08);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_CMT, 4, 0, 0);
    op(OP_POLL_BUSY, 4, POLL_LIMIT, 0);
    for (int ch = 3; ch < 8; ch++) op(OP_CHECK_ADM, (uint32_t)ch, 0, 0);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_RUN_TO, 0, 50000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "mix_40m_16x100k")) {
    /* sixteen 0.1 Msym/s channels on the lowest numbers with aligned decimators, one 40 Msym/s R = 2
       channel on channel 16, all on lane 0, 200,000 samples (50 and 20,000 symbols) */
    plan_t p[17];
    for (int k = 0; k < 16; k++) {
      plan_t slow = {k, k % 3, 64, 4, 256000, 20 + k % 3 * 5, 0, 0, freq_word(-190.0 + 11.5 * k), -30.0, 300.0};
      p[k] = slow;
    }
    plan_t fast = {16, MCD_M_MOD_8PSK, 2, 0, 0x50000, 20, 0, 0, freq_word(100.0), -14.0, 300.0};
    p[16] = fast;
    bringup_ops(p, 17, 200000);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_DRAIN, 0, 6000, 0);
    return 1;
  }
  if (!strcmp(name, "band_edge_neighbour") || !strcmp(name, "band_edge_neighbour_wide")) {
    /* 40 Msym/s carriers at both band edges at Es/N0 20 dB, 2.5 and 5 samples per symbol, each with
       a neighbour 20 dB stronger 1.25 Rs (wide: 1.5 Rs) towards the centre; eight 1,024-symbol
       blocks */
    int wide = strstr(name, "wide") != NULL;
    plan_t p[2] = {
        {1, MCD_M_MOD_8PSK, 4, 0, 0x28000, 20, 0, 0, freq_word(175.0), -30.0, 20.0},
        {2, MCD_M_MOD_QPSK, 2, 0, 0x50000, 20, 0, 0, freq_word(-175.0), -30.0, 20.0},
    };
    plan_t loud[2] = {
        {9, MCD_M_MOD_QPSK, 4, 0, 0x28000, 20, 0, 0, freq_word(wide ? 115.0 : 125.0), -10.0, 300.0},
        {10, MCD_M_MOD_8PSK, 4, 0, 0x28000, 20, 0, 0, freq_word(wide ? -115.0 : -125.0), -10.0, 300.0},
    };
    add_signal(&loud[0]);
    add_signal(&loud[1]);
    tb.mer_test = 1;
    tb.mer_neighbour = !wide;
    tb.esn0 = 20.0;
    bringup_ops(p, 2, 8 * 1024 * 10 + 4000);
    op(OP_DRAIN, 0, 4000, 0);
    op(OP_READ_MER, 1, 0, 0);
    op(OP_READ_MER, 2, 0, 0);
    return 1;
  }
  if (!strcmp(name, "lane_move")) {
    /* channel 3 moved from lane 0 to lane 1 and back while three neighbours run, 120,000 samples */
    plan_t p[4] = {
        {3, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-62.5), -16.0, 300.0},
        {7, MCD_M_MOD_8PSK, 4, 0, 0x28000, 25, 0, 0, freq_word(40.0), -16.0, 300.0},
        {20, MCD_M_MOD_BPSK, 16, 0, 0x40000, 30, 1, 0, freq_word(-140.0), -16.0, 300.0},
        {9, MCD_M_MOD_QPSK, 2, 0, 0x50000, 20, 1, 0, freq_word(130.0), -16.0, 300.0},
    };
    bringup_ops(p, 4, 40000);
    for (int pass = 0; pass < 2; pass++) {
      write_mode(&p[0], 1 - pass, 0);
      op(OP_WRITE, MCD_COMMIT, 1u << 3, 0);
      op(OP_WAIT, 0, 90, 0);
      op(OP_CHECK, MCD_CH_STATUS(3), MCD_STATUS_GATED | MCD_STATUS_BUSY, MCD_STATUS_GATED | MCD_STATUS_BUSY);
      op(OP_WAIT, 0, 300, 0);
      op(OP_READ_CMT, 3, 0, 0);
      op(OP_POLL_BUSY, 3, POLL_LIMIT, 0);
      op(OP_CHECK_ADM, 3, 0, 0);
      op(OP_CHECK, MCD_CH_STATUS(3), 0, MCD_STATUS_GATED);
      op(OP_CHECK_LOAD, 0, 0, 0);
      op(OP_CHECK_LOAD, 1, 0, 0);
      op(OP_RUN_TO, 0, 80000 + 40000 * (uint32_t)pass, 0);
    }
    op(OP_DRAIN, 0, 4000, 0);
    for (int k = 0; k < 4; k++) op(OP_CHECK_ADM, (uint32_t)p[k].ch, 0, 0);
    return 1;
  }
  if (!strcmp(name, "mode_off")) {
    /* channel 2 off after 40,000 samples and on again after 70,000, its neighbour running, 110,000 samples */
    plan_t p[2] = {
        {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-62.5), -16.0, 300.0},
        {4, MCD_M_MOD_8PSK, 16, 0, 0x40000, 25, 0, 0, freq_word(75.0), -16.0, 300.0},
    };
    bringup_ops(p, 2, 40000);
    write_mode(&p[0], 0, 1);
    commit_and_poll(0x4, 120);
    op(OP_CHECK_ADM, 2, 0, 0);
    op(OP_CHECK, MCD_CH_STATUS(2), 0, MCD_STATUS_ENABLED | MCD_STATUS_LOCK | MCD_STATUS_TRACK);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_RUN_TO, 0, 70000, 0);
    write_mode(&p[0], 0, 0);
    commit_and_poll(0x4, 120);
    op(OP_CHECK_ADM, 2, 0, 0);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_RUN_TO, 0, 110000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    op(OP_CHECK_ADM, 4, 0, 0);
    return 1;
  }
  if (!strcmp(name, "commit_acquiring")) {
    /* two channels still acquiring: a hitless step of 0.1% of Rs 40 symbols after enable, then
       40 symbols later a flushing AGC change that also takes FREQ back; STATUS is then polled for
       LOCK up to the lock bound of each modulation, 6,148 8PSK symbols at 64 samples per symbol and
       4,000 QPSK symbols at 10 */
    plan_t p[2] = {
        {2, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-62.5), -16.0, 300.0},
        {5, MCD_M_MOD_QPSK, 4, 0, 0x28000, 25, 0, 0, freq_word(120.0), -16.0, 300.0},
    };
    tb.latency_test = 1;
    bringup_ops(p, 2, 2560);
    op(OP_CHECK, MCD_CH_STATUS(2), 0, MCD_STATUS_LOCK | MCD_STATUS_TRACK);
    for (int k = 0; k < 2; k++) op(OP_WRITE, MCD_CH_FREQ(p[k].ch), p[k].freq - plan_step(&p[k], 0.001), 0);
    commit_and_poll(0x24, 120);
    op(OP_RUN_TO, 0, 5120, 0);
    op(OP_CHECK, MCD_CH_STATUS(2), 0, MCD_STATUS_LOCK | MCD_STATUS_TRACK);
    for (int k = 0; k < 2; k++) {
      op(OP_WRITE, MCD_CH_FREQ(p[k].ch), p[k].freq, 0);
      op(OP_WRITE, MCD_CH_AGC(p[k].ch), MCD_AGC_VAL(0x2400, 5), 0);
    }
    commit_and_poll(0x24, 120);
    op(OP_RUN_TO, 0, 60000, 0);
    op(OP_POLL_LOCK, 5, 5120 + CAR_LOCK_SYMBOLS * 10 + 4000, 0);
    op(OP_POLL_LOCK, 2, 5120 + CAR_LOCK_SYMBOLS_8PSK * 64 + 4000, 0);
    op(OP_RUN, 0, 2000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    for (int k = 0; k < 2; k++) op(OP_CHECK_ADM, (uint32_t)p[k].ch, 0, 0);
    for (int k = 0; k < 2; k++) op(OP_CHECK, MCD_CH_STATUS(p[k].ch), MCD_STATUS_LOCK, MCD_STATUS_LOCK);
    return 1;
  }
  if (!strcmp(name, "shadow_in_flight")) {
    /* a flushing commit of channel 2 after 40,000 samples, every shadow register of the channel
       rewritten from t + 2 until its token has left the demapper, and that set committed at 70,000 */
    plan_t p[2] = {
        {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-62.5), -16.0, 300.0},
        {4, MCD_M_MOD_8PSK, 16, 0, 0x40000, 25, 0, 0, freq_word(75.0), -16.0, 300.0},
    };
    const uint32_t later[7][2] = {
        {0x00, freq_word(-62.5) + plan_step(&p[0], 0.003)},
        {0x04, MCD_DECIM_VAL(4, 2, 0x40000)},
        {0x08, MCD_MODE_VAL(MCD_M_MOD_QPSK, 25, 0, 1, 0)},
        {0x0C, MCD_LOOP_VAL(7, 9, 5, 9, 0x50)},
        {0x10, 0x0F0F3C3Cu},
        {0x14, MCD_EQ_VAL(11, 9, 0)},
        {0x18, MCD_AGC_VAL(0x1C00, 5)},
    };
    bringup_ops(p, 2, 40000);
    op(OP_WRITE, MCD_CH_MODE(2), MCD_MODE_VAL(MCD_M_MOD_QPSK, 30, 0, 0, 0), 0);
    op(OP_WRITE, MCD_CH_LOOP(2), MCD_LOOP_VAL(6, 8, 6, 8, 0x40), 0);
    op(OP_WRITE, MCD_COMMIT, 0x4, 0);
    op(OP_CHECK, MCD_CH_STATUS(2), MCD_STATUS_BUSY, MCD_STATUS_BUSY);
    /* before the commit point, around it, and with the token in the lane */
    for (int k = 0; k < 7; k++) {
      if (k == 3) op(OP_WAIT, 0, 50, 0);
      if (k == 5) op(OP_WAIT, 0, 60, 0);
      op(OP_WRITE, MCD_CH(2) + later[k][0], later[k][1] ^ (k == 0 ? 0x100u : 0u), 0);
    }
    op(OP_WRITE, MCD_CH_FREQ(2), later[0][1], 0);
    op(OP_CHECK, MCD_CH_STATUS(2), MCD_STATUS_BUSY, MCD_STATUS_BUSY);
    op(OP_READ_CMT, 2, 0, 0);
    op(OP_POLL_BUSY, 2, POLL_LIMIT, 0);
    op(OP_CHECK_ADM, 2, 0, 0);
    for (int k = 0; k < 7; k++) check_reg(MCD_CH(2) + later[k][0], later[k][1]);
    op(OP_RUN_TO, 0, 70000, 0);
    commit_and_poll(0x4, 120);
    op(OP_CHECK_ADM, 2, 0, 0);
    op(OP_RUN_TO, 0, 100000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "drop_commit_merge") || !strcmp(name, "drop_commit_merge_off")) {
    /* tready held low until the channels are gated, then one COMMIT write: a retune of channel 1 and a hitless
       step of channel 2 beside them in drop_commit_merge, MODE.OFF of channel 3 alone in drop_commit_merge_off;
       tready released 1,000 cycles later */
    plan_t all[3] = {
        {1, MCD_M_MOD_QPSK, 4, 0, 0x28000, 35, 0, 0, 0x30000000u, -16.0, 300.0},
        {2, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -16.0, 300.0},
        {3, MCD_M_MOD_BPSK, 16, 0, 0x40000, 30, 0, 0, 0x60000000u, -16.0, 300.0},
    };
    int off = strstr(name, "_off") != NULL, n = off ? 1 : 2;
    const plan_t *p = off ? &all[2] : all;
    tb.expect_restart = 1;
    tb.merge_mask = off ? 0x8 : 0x6;
    tb.merge_commit = 1;
    bringup_ops(p, n, 30000);

    /* the 6.25 Msym/s channels fill their 16 entries in about 1,100 cycles */
    for (int k = 0; k < n; k++) op(OP_WRITE, MCD_CH_EVENT(p[k].ch), 0x3Fu, 0);
    op(OP_HOLD_OUTPUT, 0, 1, 0);
    op(OP_RUN, 0, 2000, 0);
    if (off) {
      write_mode(&p[0], 0, 1);
    } else {
      op(OP_WRITE, MCD_CH_FREQ(1), p[0].freq + plan_step(&p[0], 0.03), 0);
      op(OP_WRITE, MCD_CH_MODE(1), MCD_MODE_VAL(p[0].mod, 25, 0, 0, 0), 0);
      op(OP_WRITE, MCD_CH_FREQ(2), p[1].freq + plan_step(&p[1], 0.005), 0);
    }
    op(OP_WRITE, MCD_COMMIT, tb.merge_mask, 0);
    op(OP_WAIT, 0, 120, 0);
    for (int k = 0; k < n; k++)
      op(OP_CHECK, MCD_CH_STATUS(p[k].ch), 1u | MCD_STATUS_BUSY | MCD_STATUS_GATED,
         0xFu | MCD_STATUS_BUSY | MCD_STATUS_GATED);
    op(OP_RUN, 0, 1000, 0);
    op(OP_HOLD_OUTPUT, 0, 0, 0);

    /* CMT_IDX holds the restart point once BUSY has cleared */
    for (int k = 0; k < n; k++) {
      op(OP_POLL_BUSY, (uint32_t)p[k].ch, POLL_LIMIT, 0);
      op(OP_READ_CMT, (uint32_t)p[k].ch, 0, 0);
      op(OP_CHECK_ADM, (uint32_t)p[k].ch, 0, 0);
      op(OP_CHECK, MCD_CH_EVENT(p[k].ch), MCD_EVENT_DROP | MCD_EVENT_EPOCH, MCD_EVENT_DROP | MCD_EVENT_EPOCH);
    }
    op(OP_RUN_TO, 0, off ? 40000 : 120000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  return build_gap_test(name);
}

/* interface rules without a test of their own */

#define GAP_WORD_OVERLAP_16 0xE1EA24C4u
#define GAP_SPS_MIN 135301u
#define GAP_HITLESS_MAX 1073741u
#define GAP_FULL_SAMPLES 9590u
#define GAP_FULL_MARGIN 128
#define GAP_CIC_SAMPLES 9875u
#define GAP_CIC_MARGIN 8
#define GAP_AFTER_WAIT 66u
#define DROPS_LATENCY 2000
#define DROPS_HELD 24
#define DROPS_PAST 100
#define DROPS_QUIET 160u
#define DROPS_LIMIT 360u
#define DROPS_RELEASE 12u
#define DROPS_PERIODS 6075u
#define DROPS_AFTER_CLEAR 20u
#define DROPS_FIT_MAX 2000
#define CLEAR_ROUNDS 6
#define CLEAR_WRITES 20
#define CLEAR_READS 4
#define CLEAR_LEAD 140u

static struct {
  mcd_adm_t adm;
  mcd_regs_t regs[MCD_M_MAX_CH];
  int race_ch;
  int kinds[MAX_EVENTS];
  int nkinds;
  int ic_saturate;
  int full_ch;
  int full_hitless;
  int full_cic;
  int after_ch;
  int slip_ch;
} gap;

static void gap_init(void) {
  memset(&gap, 0, sizeof(gap));
  mcd_adm_init(&gap.adm, tb.num_channels, tb.num_lanes);
  for (int ch = 0; ch < MCD_M_MAX_CH; ch++) mcd_regs_reset(&gap.regs[ch]);
  gap.race_ch = -1;
  gap.full_ch = -1;
  gap.after_ch = -1;
  gap.slip_ch = -1;
}

static void gap_decim(int ch, int cic_r, int hb, uint32_t sps_q16) {
  gap.regs[ch].decim = MCD_DECIM_VAL(cic_r, hb, sps_q16);
  op(OP_WRITE, MCD_CH_DECIM(ch), gap.regs[ch].decim, 0);
}

static void gap_mode(int ch, int mod, int rolloff, int sync_en, int sync_t, int off) {
  gap.regs[ch].mode = MCD_MODE_VAL_T(mod, rolloff, 0, sync_en, sync_t, off);
  op(OP_WRITE, MCD_CH_MODE(ch), gap.regs[ch].mode, 0);
}

static void gap_sync(int ch, uint32_t word) {
  gap.regs[ch].sync = word;
  op(OP_WRITE, MCD_CH_SYNC(ch), word, 0);
}

static void gap_freq(int ch, uint32_t freq) {
  gap.regs[ch].freq = freq;
  op(OP_WRITE, MCD_CH_FREQ(ch), freq, 0);
}

/* one COMMIT write whose outcome per channel is the reason the specification gives; the admission model
   must agree, or the plan no longer tests what it names */
static void gap_commit(uint32_t mask, const int *reason, int watch) {
  char msg[192];
  uint32_t accepted = 0;
  for (int ch = 0; ch < tb.num_channels; ch++) {
    if (!((mask >> ch) & 1)) continue;
    int got, kind = mcd_adm_commit(&gap.adm, ch, &gap.regs[ch], 0, &got);
    if (got != reason[ch]) {
      snprintf(msg, sizeof(msg), "plan %s: channel %d is refused with reason %d in the model, the specification "
               "gives %d", tb.test, ch, got, reason[ch]);
      set_fail(msg);
    }
    if (kind != MCD_M_COMMIT_REFUSED) {
      accepted |= 1u << ch;
      if (gap.nkinds < MAX_EVENTS) gap.kinds[gap.nkinds++] = kind;
    }
  }
  op(OP_WRITE, MCD_COMMIT, mask, 0);
  if (watch >= 0) {
    for (int k = 0; k < 28; k++) op(OP_CHECK, MCD_CH_STATUS(watch), 0, 0);
    for (int k = 0; k < 14; k++) op(OP_READ_TIMED, MCD_LANE0_LOAD, (uint32_t)(tb.num_channels - 1), 0);
  }
  op(OP_WAIT, 0, 120, 0);
  for (int ch = 0; ch < tb.num_channels; ch++) {
    if (!((accepted >> ch) & 1)) continue;
    op(OP_READ_CMT, (uint32_t)ch, 0, 0);
    op(OP_POLL_BUSY, (uint32_t)ch, POLL_LIMIT, 0);
  }
  for (int ch = 0; ch < tb.num_channels; ch++)
    if ((mask >> ch) & 1) op(OP_CHECK_ADM, (uint32_t)ch, 0, 0);
  for (int lane = 0; lane < tb.num_lanes; lane++) op(OP_CHECK_LOAD, (uint32_t)lane, 0, 0);
}

/* reset values of the global registers and of one channel */
static void gap_reset_values(int ch) {
  static const uint32_t zero[] = {MCD_COMMIT, MCD_IRQ_STATUS, MCD_IRQ_ENABLE, MCD_IC_COMMIT, MCD_IC_DC, MCD_GLB_EVENT,
                                  MCD_GLB_ENABLE, MCD_IC_IDX_LO, MCD_IC_IDX_HI, MCD_LANE0_LOAD};
  for (size_t k = 0; k < sizeof(zero) / sizeof(zero[0]); k++) check_reg(zero[k], 0);
  check_reg(MCD_IC_IQ, MCD_RST_IC_IQ);
  if (tb.num_lanes > 1) check_reg(MCD_LANE1_LOAD, 0);
  check_channel_reset(ch);
}

/* run to a sample count, report the channel, reset and read every register back */
static void gap_report_and_reset(int ch, uint32_t samples) {
  op(OP_RUN_TO, 0, samples, 0);
  op(OP_DRAIN, 0, 4000, 0);
  op(OP_REPORT, (uint32_t)ch, 0, 0);
  op(OP_RESET, 0, 7, 0);
  session_preamble();
  gap_reset_values(ch);
  op(OP_RUN, 0, 2000, 0);

  /* the channel was reported before the reset, and the second session has none to report */
  tb.sess[tb.cur].ch[ch].expect_symbols = 0;
}

static int build_gap_test(const char *name) {
  int n = tb.num_channels;
  if (!strcmp(name, "regs_rules")) {
    /* the bring-up of the register map from the value macros of the header */
    if (MCD_DECIM_VAL(8, 1, 0x40000) != 0x40000108u || MCD_MODE_VAL(MCD_M_MOD_8PSK, 20, 1, 1, 0) != 0x1E031402u) {
      set_fail("regs_rules: the value macros of sw/mcd_regs.h do not give the bring-up values of the register map");
      return 0;
    }
    op(OP_WRITE, MCD_CH_MODE(5), MCD_MODE_VAL(MCD_M_MOD_8PSK, 20, 1, 1, 0), 0);
    check_reg(MCD_CH_MODE(5), 0x1E031402u);
    op(OP_WRITE, MCD_CH_MODE(5), MCD_RST_MODE, 0);

    /* full-width fields and reserved bits */
    static const uint32_t widths[][2] = {{0x04, 0xFFFFF77Fu}, {0x0C, 0x00FFFFFFu}, {0x14, 0x000001FFu},
                                         {0x18, 0x000FFFFFu}};
    for (int k = 0; k < 4; k++) {
      op(OP_WRITE, MCD_CH(1) + widths[k][0], 0xFFFFFFFFu, 0);
      check_reg(MCD_CH(1) + widths[k][0], widths[k][1]);
    }
    op(OP_WRITE, MCD_GLB_ENABLE, 0xFFFFFFFFu, 0);
    check_reg(MCD_GLB_ENABLE, 1);
    op(OP_CHECK_IRQ, 0, 0, 0);
    op(OP_WRITE, MCD_GLB_ENABLE, 0, 0);
    op(OP_WRITE, MCD_IC_IQ, 0xFFFFFFFFu, 0);
    check_reg(MCD_IC_IQ, 0xFFFFFFFFu);
    op(OP_WRITE, MCD_IC_IQ, MCD_RST_IC_IQ, 0);

    /* byte strobes on the global registers */
    op(OP_WRITE_STRB, MCD_IRQ_ENABLE, 0xFFFFFFFFu, 0x1);
    check_reg(MCD_IRQ_ENABLE, 0xFFu);
    op(OP_WRITE_STRB, MCD_IRQ_ENABLE, 0, 0xE);
    check_reg(MCD_IRQ_ENABLE, 0xFFu);
    op(OP_WRITE, MCD_IRQ_ENABLE, 0, 0);
    op(OP_WRITE_STRB, MCD_IC_DC, 0x12345678u, 0x6);
    check_reg(MCD_IC_DC, 0x00345600u);
    op(OP_WRITE_STRB, MCD_IC_DC, 0xFFFFFFFFu, 0x9);
    check_reg(MCD_IC_DC, 0xFF3456FFu);
    op(OP_WRITE, MCD_IC_DC, 0, 0);

    /* writes to read-only registers are ignored without an error */
    static const uint32_t ro[] = {MCD_BUILD, MCD_IRQ_STATUS, MCD_IC_IDX_LO, MCD_IC_IDX_HI, MCD_SAMPLE_IDX_LO,
                                  MCD_SAMPLE_IDX_HI, MCD_LANE0_LOAD};
    for (size_t k = 0; k < sizeof(ro) / sizeof(ro[0]); k++) op(OP_WRITE, ro[k], 0xFFFFFFFFu, 0);
    if (tb.num_lanes > 1) op(OP_WRITE, MCD_LANE1_LOAD, 0xFFFFFFFFu, 0);
    for (uint32_t off = 0x1C; off <= 0x30; off += 4) op(OP_WRITE, MCD_CH(2) + off, 0xFFFFFFFFu, 0);
    check_reg(MCD_BUILD, (uint32_t)n | ((uint32_t)tb.num_lanes << 8));
    for (size_t k = 1; k < 4; k++) check_reg(ro[k], 0);
    check_reg(MCD_LANE0_LOAD, 0);
    if (tb.num_lanes > 1) check_reg(MCD_LANE1_LOAD, 0);
    for (uint32_t off = 0x1C; off <= 0x30; off += 4) check_reg(MCD_CH(2) + off, 0);

    /* unmapped windows above the build, with no alias onto channel 0 */
    op(OP_READ_ERR, MCD_CH(32), 0, 0);
    op(OP_READ_ERR, 0xFFCu, 0, 0);
    op(OP_WRITE_ERR, MCD_CH_FREQ(n), 0x12345678u, 0);
    op(OP_WRITE_ERR, MCD_CH_FREQ(32), 0x12345678u, 0);
    op(OP_WRITE_ERR, 0xFFCu, 0xFFFFFFFFu, 0);
    if (tb.num_lanes == 1) op(OP_WRITE_ERR, MCD_LANE1_LOAD, 0xFFFFFFFFu, 0);
    check_reg(MCD_CH_FREQ(0), 0);

    /* COMMIT bits above the channels and bits under a low strobe make no request */
    if (n < 32) op(OP_WRITE, MCD_COMMIT, ~((1u << n) - 1u), 0);
    op(OP_WRITE_STRB, MCD_COMMIT, 0x0000000Fu, 0xE);
    op(OP_WRITE_STRB, MCD_COMMIT, 0x00000F00u, 0x1);
    op(OP_WAIT, 0, 20, 0);
    for (int ch = 0; ch < 4; ch++) op(OP_CHECK_ADM, (uint32_t)ch, 0, 0);
    op(OP_CHECK_LOAD, 0, 0, 0);

    /* EVENT.REFUSED under low strobes, then cleared */
    int reason[MCD_M_MAX_CH] = {0};
    reason[3] = MCD_M_REFUSE_RANGE;
    gap_decim(3, 1, 0, 0x40000);
    gap_commit(1u << 3, reason, -1);
    op(OP_WRITE_STRB, MCD_CH_EVENT(3), 0x3Fu, 0xE);
    op(OP_CHECK_ADM, 3, 0, 0);
    op(OP_WRITE, MCD_CH_EVENT(3), 0xFFFFFFC0u, 0);
    op(OP_CHECK_ADM, 3, 0, 0);
    op(OP_WRITE_STRB, MCD_CH_EVENT(3), MCD_EVENT_REFUSED, 0x1);
    op(OP_CHECK_ADM, 3, 0, 0);
    op(OP_RUN_TO, 0, 4000, 0);
    return 1;
  }
  if (!strcmp(name, "epoch_wrap")) {
    /* 19 commits of one channel, flushing and hitless in turn, so the epoch wraps from 15 to 0 */
    plan_t p = {3, MCD_M_MOD_QPSK, 4, 0, 0x50000, 20, 0, 0, freq_word(-80.0), -14.0, 300.0};
    int reason[MCD_M_MAX_CH] = {0};
    add_signal(&p);
    tb.sess[tb.cur].ch[3].expect_symbols = 1;
    gap_freq(3, p.freq);
    gap_decim(3, p.cic_r, p.hb, p.sps_q16);
    for (int k = 0; k < 19; k++) {
      if (k & 1)
        gap_freq(3, gap.regs[3].freq + 1000u);
      else
        gap_mode(3, MCD_M_MOD_QPSK, k & 2 ? 25 : 20, 0, MCD_SYNC_T_RESET, 0);
      gap_commit(1u << 3, reason, -1);
      if (gap.kinds[k] != (k & 1 ? MCD_M_COMMIT_HITLESS : MCD_M_COMMIT_FLUSH)) {
        char msg[128];
        snprintf(msg, sizeof(msg), "plan epoch_wrap: commit %d is of kind %d in the model", k, gap.kinds[k]);
        set_fail(msg);
      }
      op(OP_RUN_TO, 0, 2000 * (uint32_t)(k + 1), 0);
    }
    return car_run(44000);
  }
  if (!strcmp(name, "ic_saturate")) {
    /* a carrier near full scale under offsets and gains that saturate I' and Q', and a phase term taken from
       I - DC_I beyond 16 bits */
    plan_t p = {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -3.0, 300.0};
    gap.ic_saturate = 1;
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(12000, -12000), 0);
    op(OP_WRITE, MCD_IC_IQ, MCD_IC_IQ_VAL(0x6000, 0x4000), 0);
    op(OP_WRITE, MCD_IC_COMMIT, 1, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_IC, 0, 0, 0);
    bringup_ops(&p, 1, 30000);
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(-20000, 20000), 0);
    op(OP_WRITE, MCD_IC_IQ, MCD_IC_IQ_VAL(0x7FFF, -0x8000), 0);
    op(OP_WRITE, MCD_IC_COMMIT, 1, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_IC, 0, 0, 0);
    return car_run(60000);
  }
  if (!strcmp(name, "drop_merge_off_enable")) {
    /* a MODE.OFF commit merged into the restart of a drop, then a commit that enables the channel again, whose
       first symbol carries the restart mark and whose commit point is also the restart point */
    plan_t p = {3, MCD_M_MOD_BPSK, 16, 0, 0x40000, 30, 0, 0, 0x60000000u, -16.0, 300.0};
    tb.expect_restart = 1;
    tb.merge_mask = 1u << 3;
    tb.merge_commit = 1;
    bringup_ops(&p, 1, 30000);
    op(OP_WRITE, MCD_CH_EVENT(3), 0x3Fu, 0);
    op(OP_HOLD_OUTPUT, 0, 1, 0);
    op(OP_RUN, 0, 2000, 0);
    write_mode(&p, 0, 1);
    op(OP_WRITE, MCD_COMMIT, 1u << 3, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_RUN, 0, 1000, 0);
    op(OP_HOLD_OUTPUT, 0, 0, 0);
    op(OP_POLL_BUSY, 3, POLL_LIMIT, 0);
    op(OP_READ_CMT, 3, 0, 0);
    op(OP_CHECK_ADM, 3, 0, 0);
    op(OP_RUN_TO, 0, 45000, 0);
    write_mode(&p, 0, 0);
    commit_and_poll(1u << 3, 120);
    op(OP_CHECK_ADM, 3, 0, 0);
    return car_run(90000);
  }
  if (!strcmp(name, "commit_fifo_full") || !strcmp(name, "hitless_fifo_full") ||
      !strcmp(name, "drop_token_in_cic")) {
    /* the output held until the FIFO of a 0.78 Msym/s channel at R 64 is full, then a commit one symbol before
       the first drop, which is placed at its own commit point and not merged into the restart. The hitless
       step of hitless_fifo_full has its token symbol dropped and fewer than H symbols behind it before the
       gate, so its BUSY ends at the restart point. drop_token_in_cic commits after the next symbol, which the
       FIFO drops, was made and less than one CIC output before that symbol reaches the FIFO, so the channel
       is gated while the token can still be in the CIC, and the token must still complete the commit. */
    plan_t p = {2, MCD_M_MOD_QPSK, 64, 1, 0x40000, 20, 0, 0, freq_word(-40.0), -16.0, 300.0};
    tb.expect_restart = 1;
    gap.full_ch = 2;
    gap.full_hitless = name[0] == 'h';
    gap.full_cic = name[0] == 'd';
    bringup_ops(&p, 1, 40000);
    op(OP_HOLD_OUTPUT, 0, 1, 0);
    op(OP_RUN_TO, 0, 40000 + (gap.full_cic ? GAP_CIC_SAMPLES : GAP_FULL_SAMPLES), 0);
    if (gap.full_hitless)
      op(OP_WRITE, MCD_CH_FREQ(2), p.freq + plan_step(&p, 0.005), 0);
    else
      op(OP_WRITE, MCD_CH_AGC(2), MCD_AGC_VAL(0x2400, 5), 0);
    op(OP_WRITE, MCD_COMMIT, 1u << 2, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_CMT, 2, 0, 0);
    op(OP_RUN, 0, 3000, 0);
    op(OP_HOLD_OUTPUT, 0, 0, 0);
    op(OP_POLL_BUSY, 2, POLL_LIMIT, 0);
    for (int k = 0; k < 48; k++) op(OP_CHECK, MCD_CH_STATUS(2), 0, 0);
    return car_run(160000);
  }
  if (!strcmp(name, "reset_counters")) {
    /* DROPS, RST_IDX, CMT_IDX and EVENT of a channel that dropped and restarted, read as zero after a reset */
    plan_t p = {1, MCD_M_MOD_QPSK, 2, 0, 0x50000, 20, 0, 0, freq_word(-100.0), -16.0, 300.0};
    int chans[1] = {1};
    tb.expect_restart = 1;
    tb.all_final = 1;
    bringup_ops(&p, 1, 20000);
    stall_ops(chans, 1, 600);
    gap_report_and_reset(1, 40000);
    return 1;
  }
  if (!strcmp(name, "reset_slips")) {
    /* a locked BPSK channel turned by a carrier phase jump of 170 degrees, which the sync word corrects
       with one slip, then ERRS read as zero after a reset */
    car_plan_t p = car_plan(0, MCD_M_MOD_BPSK, -110e6, 0.02, 20.0);
    mcd_gen_ch_t jump;
    memset(&jump, 0, sizeof(jump));
    p.sync_en = 1;
    jump.num_jumps = 1;
    jump.jump_idx[0] = 6000 * 20;
    jump.jump_rad[0] = 170.0 * M_PI / 180.0;
    car_signal(&p, &jump);
    gap.slip_ch = 0;
    tb.all_final = 1;
    car_bringup(&p, 1);
    gap_report_and_reset(0, 8000 * 20);
    return 1;
  }
  if (!strcmp(name, "lane_move_merged")) {
    /* a lane move written while the channel is gated for a drop, merged into the restart, which then gates
       the channel for 256 samples and restarts it on lane 1; its neighbour on lane 1 drops and restarts
       as well, because the whole output is held */
    if (tb.num_lanes < 2) return 0;
    plan_t p[2] = {
        {3, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(-62.5), -16.0, 300.0},
        {9, MCD_M_MOD_QPSK, 2, 0, 0x50000, 20, 1, 0, freq_word(130.0), -16.0, 300.0},
    };
    tb.expect_restart = 1;
    tb.restart_mask = (1u << 3) | (1u << 9);
    tb.merge_mask = 1u << 3;
    tb.merge_commit = 1;
    bringup_ops(p, 2, 30000);
    op(OP_WRITE, MCD_CH_EVENT(3), 0x3Fu, 0);
    op(OP_HOLD_OUTPUT, 0, 1, 0);
    op(OP_RUN, 0, 2000, 0);
    write_mode(&p[0], 1, 0);
    op(OP_WRITE, MCD_COMMIT, 1u << 3, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_CHECK, MCD_CH_STATUS(3), 1u | MCD_STATUS_BUSY | MCD_STATUS_GATED, 0xFu | MCD_STATUS_BUSY | MCD_STATUS_GATED);
    op(OP_RUN, 0, 1000, 0);
    op(OP_HOLD_OUTPUT, 0, 0, 0);
    for (int k = 0; k < 48; k++) op(OP_CHECK, MCD_CH_STATUS(3), 0, 0);
    op(OP_POLL_BUSY, 3, POLL_LIMIT, 0);
    op(OP_READ_CMT, 3, 0, 0);
    op(OP_CHECK_ADM, 3, 0, 0);
    op(OP_CHECK, MCD_CH_STATUS(3), 1u << 12, (1u << 12) | MCD_STATUS_GATED);
    op(OP_CHECK_LOAD, 0, 0, 0);
    op(OP_CHECK_LOAD, 1, 0, 0);
    return car_run(80000);
  }
  if (!strcmp(name, "commit_after_restart")) {
    /* a COMMIT written in the last 12 cycles before the restart point of a drop, so that its request starts
       after a - 12 and the commit is placed at its own commit point after the restart */
    plan_t p = {2, MCD_M_MOD_QPSK, 64, 1, 0x40000, 20, 0, 0, freq_word(-40.0), -16.0, 300.0};
    tb.expect_restart = 1;
    gap.after_ch = 2;
    bringup_ops(&p, 1, 40000);
    op(OP_HOLD_OUTPUT, 0, 1, 0);
    op(OP_RUN, 0, 15000, 0);
    op(OP_WRITE, MCD_CH_AGC(2), MCD_AGC_VAL(0x2400, 5), 0);
    op(OP_HOLD_OUTPUT, 0, 0, 0);
    op(OP_WAIT, 0, GAP_AFTER_WAIT, 0);
    op(OP_WRITE, MCD_COMMIT, 1u << 2, 0);
    for (int k = 0; k < 48; k++) op(OP_CHECK, MCD_CH_STATUS(2), 0, 0);
    op(OP_READ_CMT, 2, 0, 0);
    op(OP_POLL_BUSY, 2, POLL_LIMIT, 0);
    return car_run(160000);
  }
  if (!strcmp(name, "ovr_gaps")) {
    /* a clipping carrier with tvalid low in 30% of cycles, where the last sample's overrange flag stays
       on the port */
    plan_t loud = {0, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0x20000000u, -1.0, 300.0};
    add_signal(&loud);
    tb.gap = 0.3;
    op(OP_RUN_TO, 0, 2000, 0);
    for (int k = 0; k < 40; k++) {
      op(OP_CHECK, MCD_SAMPLE_IDX_LO, 0, 0);
      op(OP_CHECK, MCD_OVR_COUNT, 0, 0);
      if (k % 4 == 3) op(OP_WRITE, MCD_OVR_COUNT, (uint32_t)k, 0);
      op(OP_WAIT, 0, (uint32_t)(k % 7), 0);
    }
    op(OP_WRITE, MCD_OVR_COUNT, 0, 0);
    op(OP_RUN_TO, 0, 20000, 0);
    op(OP_DRAIN, 0, 64, 0);
    op(OP_CHECK, MCD_OVR_COUNT, 0, 0);
    op(OP_WRITE, MCD_OVR_COUNT, 0xFFFFFFFFu, 0);
    check_reg(MCD_OVR_COUNT, 0);
    return 1;
  }
  if (!strcmp(name, "event_timing")) {
    /* a refusal meets an idle admission, so its outcome shows from t + 6, and after a wait of w cycles the
       next access has its access phase in t + w + 2. EVENT.REFUSED and IRQ_STATUS are read from t + 4 to
       t + 7, then a clearing write falls in the cycles around the one that sets the bit. */
    gap_decim(3, 1, 0, 0x40000);
    for (int wait = 2; wait <= 5; wait++) {
      for (int k = 0; k < 2; k++) {
        op(OP_WRITE, MCD_COMMIT, 1u << 3, 0);
        op(OP_WAIT, 0, (uint32_t)wait, 0);
        op(OP_READ_TIMED, k ? MCD_IRQ_STATUS : MCD_CH_EVENT(3), 3, 0);
        op(OP_WAIT, 0, 20, 0);
        op(OP_WRITE, MCD_CH_EVENT(3), MCD_EVENT_REFUSED, 0);
      }
    }
    gap.race_ch = 3;
    for (int wait = 1; wait <= 5; wait++) {
      op(OP_WRITE, MCD_COMMIT, 1u << 3, 0);
      op(OP_WAIT, 0, (uint32_t)wait, 0);
      op(OP_WRITE, MCD_CH_EVENT(3), MCD_EVENT_REFUSED, 0);
      op(OP_WAIT, 0, 20, 0);
      op(OP_CHECK_ADM, 3, 0, 0);
      op(OP_WRITE, MCD_CH_EVENT(3), MCD_EVENT_REFUSED, 0);
    }

    /* the load of an accepted request from t + 6 */
    for (int wait = 2; wait <= 5; wait++) {
      gap_decim(4, wait & 1 ? 4 : 8, 1, 0x40000);
      op(OP_WRITE, MCD_COMMIT, 1u << 4, 0);
      op(OP_WAIT, 0, (uint32_t)wait, 0);
      op(OP_READ_TIMED, MCD_LANE0_LOAD, 4, 0);
      op(OP_WAIT, 0, 120, 0);
      op(OP_READ_CMT, 4, 0, 0);
      op(OP_POLL_BUSY, 4, POLL_LIMIT, 0);
    }

    /* a busy refusal shows from t + 2 */
    gap_decim(4, 8, 1, 0x40000);
    op(OP_WRITE, MCD_COMMIT, 1u << 4, 0);
    op(OP_WRITE, MCD_COMMIT, 1u << 4, 0);
    for (int k = 0; k < 3; k++) op(OP_READ_TIMED, MCD_CH_EVENT(4), 4, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_TIMED, MCD_CH_EVENT(4), 4, 0);
    op(OP_READ_CMT, 4, 0, 0);
    op(OP_POLL_BUSY, 4, POLL_LIMIT, 0);
    return car_run(8000);
  }
  if (!strcmp(name, "admission_bounds")) {
    /* each field at its limits, odd CIC ratios whose load rounds up, and a lane filled to exactly 3686 */
    plan_t carriers[3] = {
        {0, MCD_M_MOD_QPSK, 2, 0, 0x50000, 20, 0, 0, freq_word(-150.0), -16.0, 300.0},
        {1, MCD_M_MOD_8PSK, 3, 0, 0x40000, 20, 0, 0, freq_word(-60.0), -16.0, 300.0},
        {2, MCD_M_MOD_BPSK, 25, 0, 0x40000, 20, 0, 0, freq_word(40.0), -16.0, 300.0},
    };
    for (int k = 0; k < 3; k++) {
      add_signal(&carriers[k]);
      gap_freq(k, carriers[k].freq);
      tb.sess[tb.cur].ch[k].expect_symbols = 1;
    }
    int reason[MCD_M_MAX_CH];

    /* 2048 + 1366 + 164 + 108 = 3686 */
    int first[8] = {0, 0, 0, 0, MCD_M_REFUSE_LOAD, MCD_M_REFUSE_RANGE, MCD_M_REFUSE_RANGE, MCD_M_REFUSE_LOAD};
    gap_decim(0, 2, 0, 0x50000);
    gap_decim(1, 3, 0, 0x40000);
    gap_mode(1, MCD_M_MOD_8PSK, 20, 0, MCD_SYNC_T_RESET, 0);
    gap_decim(2, 25, 0, 0x40000);
    gap_mode(2, MCD_M_MOD_BPSK, 20, 0, MCD_SYNC_T_RESET, 0);
    gap_decim(3, 38, 0, 0x50000);
    gap_decim(4, 64, 4, 256000);
    gap_decim(5, 65, 0, 0x40000);
    gap_decim(6, 8, 1, GAP_SPS_MIN - 1);
    gap_decim(7, 8, 1, 0x40000);
    gap_sync(7, SYNC_OVERLAP_WORD);
    gap_mode(7, MCD_M_MOD_QPSK, 20, 1, 29, 0);
    memcpy(reason, first, sizeof(first));
    gap_commit(0xFF, reason, -1);
    op(OP_RUN_TO, 0, 12000, 0);

    /* channels 0 and 3 off, 1530 left */
    gap_mode(0, MCD_M_MOD_QPSK, 20, 0, MCD_SYNC_T_RESET, 1);
    gap_mode(3, MCD_M_MOD_QPSK, 20, 0, MCD_SYNC_T_RESET, 1);
    memset(reason, 0, sizeof(reason));
    gap_commit(0x09, reason, -1);

    /* the smallest samples per symbol, T = 17, roll-off and symbol rate just outside */
    reason[5] = reason[6] = reason[7] = MCD_M_REFUSE_RANGE;
    gap_decim(0, 64, 0, 0x40000);
    gap_sync(0, GAP_WORD_OVERLAP_16);
    gap_mode(0, MCD_M_MOD_QPSK, 20, 1, 17, 0);
    gap_decim(3, 16, 0, 0x40000);
    gap_sync(3, SYNC_OVERLAP_WORD);
    gap_mode(3, MCD_M_MOD_QPSK, 20, 1, 29, 0);
    gap_decim(4, 8, 1, GAP_SPS_MIN);
    gap_decim(5, 8, 1, 0x40000);
    gap_mode(5, MCD_M_MOD_QPSK, 36, 0, MCD_SYNC_T_RESET, 0);
    gap_decim(6, 8, 1, 0x40000);
    gap_mode(6, MCD_M_MOD_QPSK, 4, 0, MCD_SYNC_T_RESET, 0);
    gap_decim(7, 2, 0, 0x4FFFF);
    gap_mode(7, MCD_M_MOD_QPSK, 20, 0, MCD_SYNC_T_RESET, 0);
    gap_commit(0xF9, reason, -1);
    op(OP_RUN_TO, 0, 30000, 0);

    /* a request refused for overlap adds no load, so channel 6 fits; T = 16 and samples per symbol or
       symbol rate just outside */
    memset(reason, 0, sizeof(reason));
    reason[5] = MCD_M_REFUSE_OVERLAP;
    reason[7] = MCD_M_REFUSE_RANGE;
    reason[0] = MCD_M_REFUSE_RANGE;
    reason[2] = MCD_M_REFUSE_RANGE;
    gap_decim(5, 2, 0, 0x50000);
    gap_sync(5, SYNC_OVERLAP_WORD);
    gap_mode(5, MCD_M_MOD_QPSK, 20, 1, 28, 0);
    gap_decim(6, 4, 0, 0x40000);
    gap_mode(6, MCD_M_MOD_QPSK, 20, 0, MCD_SYNC_T_RESET, 0);
    gap_decim(7, 2, 0, 0x50001);
    gap_decim(2, 64, 4, 256001);
    gap_mode(0, MCD_M_MOD_QPSK, 20, 1, 16, 0);
    gap_commit(0xE5, reason, -1);
    return car_run(50000);
  }
  if (!strcmp(name, "hitless_bounds")) {
    /* 10 Msym/s at R 8 and 5 samples per symbol, P = 5 x 2^19, so a step of 1,073,741 is the largest
       hitless one; 2^29 and 2^31 give products that are multiples of 2^48 */
    plan_t p = {2, MCD_M_MOD_QPSK, 8, 0, 0x50000, 20, 0, 0, freq_word(50.0), -14.0, 300.0};
    static const struct {
      int64_t step;
      int kind;
    } steps[] = {
        {0, MCD_M_COMMIT_FLUSH},
        {GAP_HITLESS_MAX, MCD_M_COMMIT_HITLESS},
        {-(int64_t)GAP_HITLESS_MAX, MCD_M_COMMIT_HITLESS},
        {GAP_HITLESS_MAX + 1, MCD_M_COMMIT_FLUSH},
        {0, MCD_M_COMMIT_HITLESS},
        {1 << 29, MCD_M_COMMIT_FLUSH},
        {INT64_C(1) << 31, MCD_M_COMMIT_FLUSH},
        {-(int64_t)GAP_HITLESS_MAX - 1, MCD_M_COMMIT_FLUSH},
        {0, MCD_M_COMMIT_FLUSH},
        {0x1800, MCD_M_COMMIT_HITLESS},
    };
    add_signal(&p);
    tb.sess[tb.cur].ch[2].expect_symbols = 1;
    gap_decim(2, p.cic_r, p.hb, p.sps_q16);
    uint32_t freq = p.freq;
    int reason[MCD_M_MAX_CH] = {0};
    for (size_t k = 0; k < sizeof(steps) / sizeof(steps[0]); k++) {
      /* a retune to just below the wrap of FREQ, and a hitless step across it */
      if (k == sizeof(steps) / sizeof(steps[0]) - 2) freq = 0xFFFFF800u;
      freq += (uint32_t)steps[k].step;
      gap_freq(2, freq);
      gap_commit(1u << 2, reason, -1);
      if (gap.kinds[k] != steps[k].kind) {
        char msg[160];
        snprintf(msg, sizeof(msg), "plan hitless_bounds: commit %d is of kind %d in the model, the specification "
                 "gives %d", (int)k, gap.kinds[k], steps[k].kind);
        set_fail(msg);
      }
      op(OP_RUN_TO, 0, 4000 * (uint32_t)(k + 1), 0);
    }
    return car_run(48000);
  }
  if (!strcmp(name, "drop_isolated")) {
    /* a 600-cycle stall fills the FIFO of the 40 Msym/s channel only; its 6.25 Msym/s neighbour makes
       about ten symbols meanwhile and must neither drop nor restart */
    plan_t p[2] = {
        {1, MCD_M_MOD_QPSK, 2, 0, 0x50000, 20, 0, 0, freq_word(-100.0), -16.0, 300.0},
        {2, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 0, freq_word(60.0), -16.0, 300.0},
    };
    int chans[2] = {1, 2};
    tb.expect_restart = 1;
    tb.restart_mask = 1u << 1;
    bringup_ops(p, 2, 30000);
    stall_ops(chans, 2, 600);
    return car_run(70000);
  }
  if (!strcmp(name, "drops_saturate")) {
    /* the output held in every period until the 40 Msym/s channel drops the symbols in flight, then let go
       until it restarts, over about 6,000 restarts to saturation and past it. Its neighbours at 0.78 and
       0.1 Msym/s never fill their FIFOs. A write then clears the saturated counter, which counts again from
       zero. */
    plan_t p[3] = {
        {3, MCD_M_MOD_QPSK, 4, 0, 0x28000, 20, 0, 0, freq_word(-100.0), -16.0, 300.0},
        {2, MCD_M_MOD_8PSK, 64, 1, 0x40000, 20, 0, 0, freq_word(60.0), -16.0, 300.0},
        {4, MCD_M_MOD_BPSK, 64, 4, 256000, 20, 0, 0, freq_word(150.0), -16.0, 300.0},
    };
    uint32_t shape = DROPS_QUIET | DROPS_LIMIT << 12 | DROPS_RELEASE << 24;
    tb.expect_restart = 1;
    tb.restart_mask = 1u << 3;
    tb.churn_ch = 3;
    tb.churn_ns = plan_ns(&p[0]);
    bringup_ops(p, 3, 20000);
    op(OP_CHURN, 3, DROPS_PERIODS, shape);
    op(OP_RUN, 0, 4000, 0);
    check_reg(MCD_CH_DROPS(3), 0xFFFFu);
    op(OP_WRITE_STRB, MCD_CH_DROPS(3), 0xFFFFFFFFu, 0);
    check_reg(MCD_CH_DROPS(3), 0);
    op(OP_CHURN, 3, DROPS_AFTER_CLEAR, shape);
    op(OP_RUN, 0, 20000, 0);
    op(OP_DRAIN, 0, 4000, 0);
    tb.input_limit = 20000 + (int64_t)(DROPS_PERIODS + DROPS_AFTER_CLEAR) * (DROPS_LIMIT + DROPS_RELEASE + 8) + 30000;
    return 1;
  }
  if (!strcmp(name, "drops_clear_race")) {
    /* the output held until a 40 Msym/s channel drops the symbols in flight, with a clearing write of DROPS
       every 8 to 11 cycles and reads every 2 cycles between them over the drops, in rounds that each end
       with a reset */
    plan_t p = {1, MCD_M_MOD_QPSK, 4, 0, 0x28000, 20, 0, 0, freq_word(-70.0), -16.0, 300.0};
    add_signal(&p);
    tb.expect_restart = 1;
    tb.all_final = 1;
    tb.clear_ch = 1;
    for (int round = 0; round < CLEAR_ROUNDS; round++) {
      if (round) {
        op(OP_RESET, 0, 7, 0);
        session_preamble();
      }
      write_plan(&p);
      bringup_commit(&p, 1, 12000 + 37 * (uint32_t)round);
      op(OP_HOLD_OUTPUT, 0, 1, 0);
      op(OP_WAIT, 0, CLEAR_LEAD, 0);
      for (int k = 0; k < CLEAR_WRITES; k++) {
        op(OP_WRITE, MCD_CH_DROPS(1), (uint32_t)mcd_rng_u64(&tb.rng), 0);
        for (int j = 0; j < CLEAR_READS; j++) op(OP_CHECK, MCD_CH_DROPS(1), 0, 0);
        op(OP_WAIT, 0, (uint32_t)((k + round) % 4), 0);
      }
      op(OP_HOLD_OUTPUT, 0, 0, 0);
      op(OP_RUN, 0, 6000, 0);
      op(OP_DRAIN, 0, 4000, 0);
      if (round + 1 < CLEAR_ROUNDS) op(OP_REPORT, 1, 0, 0);
    }
    tb.input_limit = CLEAR_ROUNDS * 30000;
    return 1;
  }
  if (!strcmp(name, "admission_queue")) {
    /* one write of all 32 bits: 26 refusals for range ahead of six requests that are admitted, so the
       last six start after t + 52 and are placed at s + 12. STATUS of channel 25 is read every other
       cycle to t + 56, where its refusal shows, and LANE0_LOAD from t + 58, where the load of channel 26
       shows, to past t + 68, where that of channel 31 shows. */
    if (n < 32) return 0;
    int reason[MCD_M_MAX_CH];
    for (int ch = 0; ch < 32; ch++) {
      reason[ch] = ch < 26 ? MCD_M_REFUSE_RANGE : 0;
      if (ch < 26) gap_decim(ch, 1, 0, 0x40000);
    }
    plan_t carrier = {31, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, freq_word(80.0), -16.0, 300.0};
    add_signal(&carrier);
    gap_freq(31, carrier.freq);
    for (int ch = 26; ch < 32; ch++) tb.sess[tb.cur].ch[ch].expect_symbols = 1;
    gap_commit(0xFFFFFFFFu, reason, 25);
    return car_run(40000);
  }
  if (!strcmp(name, "ic_pending")) {
    /* a set written after IC_COMMIT waits for the next IC_COMMIT, and a second IC_COMMIT within 64 cycles
       replaces the pending set and restarts the delay */
    plan_t p = {2, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0xD8000000u, -14.0, 300.0};
    bringup_ops(&p, 1, 20000);
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(100, -50), 0);
    op(OP_WRITE, MCD_IC_IQ, MCD_IC_IQ_VAL(0x4100, 0x0200), 0);
    op(OP_WRITE, MCD_IC_COMMIT, 1, 0);
    op(OP_WAIT, 0, 10, 0);
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(-300, 200), 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_IC, 0, 0, 0);
    check_reg(MCD_GLB_EVENT, 1);
    op(OP_WRITE, MCD_GLB_EVENT, 1, 0);
    op(OP_RUN_TO, 0, 40000, 0);

    op(OP_WRITE, MCD_IC_COMMIT, 1, 0);
    op(OP_WAIT, 0, 20, 0);
    op(OP_WRITE, MCD_IC_IQ, MCD_IC_IQ_VAL(0x3F00, -0x0300), 0);
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(40, 60), 0);
    op(OP_WRITE, MCD_IC_COMMIT, 1, 0);
    op(OP_WAIT, 0, 120, 0);
    op(OP_READ_IC, 0, 0, 0);
    check_reg(MCD_GLB_EVENT, 1);
    op(OP_WRITE, MCD_GLB_EVENT, 1, 0);
    check_reg(MCD_GLB_EVENT, 0);
    return car_run(60000);
  }
  if (!strcmp(name, "reset_registers")) {
    /* registers away from their reset values, overrange samples counted from a clipping carrier and a
       refusal pending, then a reset in mid-traffic and every register read back */
    plan_t bring = {5, MCD_M_MOD_8PSK, 8, 1, 0x40000, 20, 0, 1, 0x0F000000u, -12.0, 300.0};
    plan_t loud = {1, MCD_M_MOD_QPSK, 8, 1, 0x40000, 20, 0, 0, 0xC0000000u, -1.0, 300.0};
    add_signal(&loud);
    bringup_ops(&bring, 1, 30000);
    op(OP_CHECK, MCD_OVR_COUNT, 0, 0);
    op(OP_WRITE, MCD_IRQ_ENABLE, 1u << 5, 0);
    op(OP_WRITE, MCD_GLB_ENABLE, 1, 0);
    op(OP_WRITE, MCD_IC_DC, MCD_IC_DC_VAL(10, 20), 0);
    op(OP_WRITE, MCD_IC_IQ, MCD_IC_IQ_VAL(0x3000, 0x100), 0);
    op(OP_WRITE, MCD_CH_LOOP(5), MCD_LOOP_VAL(5, 7, 6, 8, 0x20), 0);
    op(OP_WRITE, MCD_CH_EQ(5), MCD_EQ_VAL(3, 4, 1), 0);
    op(OP_WRITE, MCD_CH_AGC(5), MCD_AGC_VAL(0x1000, 3), 0);
    op(OP_WRITE, MCD_CH_SYNC(n - 1), 0xCAFEF00Du, 0);
    op(OP_WRITE, MCD_CH_DECIM(0), MCD_DECIM_VAL(1, 0, 0x40000), 0);
    op(OP_WRITE, MCD_COMMIT, 1, 0);
    op(OP_RESET, MCD_CH_FREQ(n - 1), 7, 1);
    for (int k = 0; k < 3; k++) gap_reset_values(k == 0 ? 0 : k == 1 ? 5 : n - 1);
    op(OP_CHECK, MCD_OVR_COUNT, 0, 0);
    bringup_ops(&bring, 1, 30000);
    op(OP_DRAIN, 0, 4000, 0);
    return 1;
  }
  return 0;
}

/* samples whose corrected I, corrected Q, or phase term from I - DC_I left 16 bits */
static int gap_ic_figures(void) {
  const session_t *s = &tb.sess[tb.cur];
  int64_t sat_i = 0, sat_q = 0, wide_phase = 0;
  for (int64_t n = 0; n < s->n; n++) {
    const mcd_ic_t *ic = ic_at(s, n);
    int64_t di = (int64_t)s->si[n] - ic->dc_i, dq = (int64_t)s->sq[n] - ic->dc_q;
    int64_t q = (2 * dq * ic->gain + di * ic->phase + (1 << 14)) >> 15;
    sat_i += di < -32768 || di > 32767;
    sat_q += q < -32768 || q > 32767;
    wide_phase += (di < -32768 || di > 32767) && ic->phase != 0;
  }
  printf("input correction: I' saturated on %lld samples, Q' on %lld, a phase term beyond 16 bits on %lld\n",
         (long long)sat_i, (long long)sat_q, (long long)wide_phase);
  if (sat_i && sat_q && wide_phase) return 1;
  set_fail("ic_saturate: the band did not drive every saturation of the input correction");
  return 0;
}

/* the token of drop_token_in_cic was placed after the first dropped symbol was made and less than one CIC output
   before that symbol reached the FIFO, taken as the cycle it was made plus the median latency of the first symbols */
static int gap_cic_figures(const chan_t *c, int64_t t, int64_t dropped) {
  const session_t *s = &tb.sess[tb.cur];
  char msg[256];
  int64_t lat[64];
  int n = 0;
  for (int k = 0; k < c->mark && k < 64; k++) lat[n++] = c->beat_cycle[k] - s->cycle[c->emit[k]];
  if (n < 16) {
    set_fail("drop_token_in_cic: too few symbols before the hold to measure the latency");
    return 0;
  }
  for (int a = 1; a < n; a++)
    for (int b = a; b > 0 && lat[b - 1] > lat[b]; b--) {
      int64_t x = lat[b];
      lat[b] = lat[b - 1];
      lat[b - 1] = x;
    }
  int64_t placed = t + 64, full = dropped + lat[n / 2];
  printf("channel %d: first dropped symbol made in cycle %lld and at the FIFO in about cycle %lld, COMMIT in cycle "
         "%lld, token placed from cycle %lld\n",
         gap.full_ch, (long long)dropped, (long long)full, (long long)t, (long long)placed);
  if (placed > dropped && placed + GAP_CIC_MARGIN < full && placed + 64 > full) return 1;
  int64_t from = dropped > full - 64 ? dropped + 1 : full - 63;
  snprintf(msg, sizeof(msg), "drop_token_in_cic: token placed from cycle %lld, outside cycles %lld to %lld",
           (long long)placed, (long long)from, (long long)(full - GAP_CIC_MARGIN - 1));
  set_fail(msg);
  return 0;
}

/* the commit of commit_fifo_full fell after the last symbol that the FIFO took and before the first dropped one */
static int gap_full_figures(void) {
  const session_t *s = &tb.sess[tb.cur];
  const chan_t *c = &s->ch[gap.full_ch];
  char msg[256];
  if (c->mark == INT_MAX || c->mark < 1 || c->mark >= c->nemit || c->nreq < 2) {
    set_fail("commit_fifo_full: no restart after the held output");
    return 0;
  }
  int64_t stored = s->cycle[c->emit[c->mark - 1]], dropped = s->cycle[c->emit[c->mark]];
  int64_t t = c->req[1].cycle;
  if (gap.full_cic) return gap_cic_figures(c, t, dropped);
  printf("channel %d: COMMIT in cycle %lld, the last symbol taken made in cycle %lld, the first dropped in %lld\n",
         gap.full_ch, (long long)t, (long long)stored, (long long)dropped);
  if (t >= stored + GAP_FULL_MARGIN && t < dropped) {
    if (!gap.full_hitless) return 1;
    const event_t *e = &c->ev[1];
    int first = c->mark;
    while (first < c->split && c->emit_epoch[first] != e->epoch) first++;
    int h = first + mcd_chain_gdelay(&e->cfg) / 2 + 2;
    printf("channel %d: hitless commit of kind %d, first symbol of its epoch %d, H-th %d, restart after symbol %d\n",
           gap.full_ch, e->commit_kind, first, h, c->split);
    if (e->commit_kind == MCD_M_COMMIT_HITLESS && c->split < h) return 1;
    set_fail("hitless_fifo_full: the hitless commit completed before the restart point");
    return 0;
  }
  snprintf(msg, sizeof(msg), "commit_fifo_full: COMMIT in cycle %lld, outside cycles %lld to %lld between the last "
           "symbol taken and the first dropped", (long long)t, (long long)(stored + GAP_FULL_MARGIN),
           (long long)dropped);
  set_fail(msg);
  return 0;
}

/* the COMMIT of commit_after_restart fell within the 12 cycles before the restart point */
static int gap_after_figures(void) {
  const session_t *s = &tb.sess[tb.cur];
  const chan_t *c = &s->ch[gap.after_ch];
  char msg[192];
  if (c->rst_idx <= 0 || c->rst_idx >= s->n || c->nreq < 2) {
    set_fail("commit_after_restart: no restart after the held output");
    return 0;
  }
  int64_t a = s->cycle[c->rst_idx], t = c->req[1].cycle;
  printf("channel %d: COMMIT in cycle %lld, restart point accepted in cycle %lld\n", gap.after_ch, (long long)t,
         (long long)a);
  if (t > a - 13 && t < a) return 1;
  snprintf(msg, sizeof(msg), "commit_after_restart: COMMIT in cycle %lld, outside cycles %lld to %lld", (long long)t,
           (long long)(a - 12), (long long)(a - 1));
  set_fail(msg);
  return 0;
}

/* reset_slips had a slip to clear */
static int gap_slip_figures(void) {
  const chan_t *c = &tb.sess[0].ch[gap.slip_ch];
  int flagged = 0;
  for (int k = 0; k < c->nbeats; k++) flagged += (c->beat_user[k] >> 6) & 1;
  printf("channel %d: %d symbols with the slip flag before the reset\n", gap.slip_ch, flagged);
  if (flagged) return 1;
  set_fail("reset_slips: no slip counted before the reset");
  return 0;
}

/* what a plan had to provoke, judged once the run is over */
static int gap_figures(void) {
  char msg[192];
  if (gap.ic_saturate) return gap_ic_figures();
  if (gap.full_ch >= 0) return gap_full_figures();
  if (gap.after_ch >= 0) return gap_after_figures();
  if (gap.slip_ch >= 0) return gap_slip_figures();
  if (gap.race_ch < 0) return 1;
  const chan_t *c = &tb.sess[tb.cur].ch[gap.race_ch];
  int before = 0, same = 0, after = 0;
  for (int k = 0; k < c->nreq && k < MAX_REQUESTS; k++) {
    const request_t *q = &c->req[k];
    if (q->kind != MCD_M_COMMIT_REFUSED || q->start < 0) continue;
    for (int w = 0; w < c->nrefused_clears; w++) {
      int64_t d = c->refused_clears[w] - (q->start + 4);
      before += d == -1;
      same += d == 0;
      after += d == 1;
    }
  }
  printf("channel %d: clearing writes of EVENT.REFUSED one cycle before (%d), in (%d) and after (%d) the cycle of "
         "the refusal\n", gap.race_ch, before, same, after);
  if (!before || !same || !after) {
    snprintf(msg, sizeof(msg), "channel %d: the clearing writes missed the cycle of the refusal (%d before, %d in, "
             "%d after)", gap.race_ch, before, same, after);
    set_fail(msg);
    return 0;
  }
  return 1;
}

#ifdef __cplusplus
extern "C" {
#endif

static int build_frame_test(const char *name);
static int build_race_test(const char *name);
static int race_figures(void);
static int build_reacq_test(const char *name);
static int reacq_figures(void);

/* end of run: status and counters of every channel that was brought up */
static void report_ops(void) {
  for (int ch = 0; ch < tb.num_channels; ch++)
    if (tb.sess[tb.cur].ch[ch].expect_symbols) op(OP_REPORT, (uint32_t)ch, 0, 0);
}

int mcd_dpi_setup(const char *test, int seed, int num_channels, int num_lanes) {
  memset(&tb, 0, sizeof(tb));
  tb.churn_ch = -1;
  tb.clear_ch = -1;
  snprintf(tb.test, sizeof(tb.test), "%s", test);
  tb.seed = (uint64_t)(uint32_t)seed;
  tb.num_channels = num_channels;
  tb.num_lanes = num_lanes;
  tb.ready = 1.0;
  mcd_rng_seed(&tb.rng, tb.seed * 0x2545F4914F6CDD1Dull + 1);
  tb.gen = mcd_gen_new(MCD_M_FS, -300.0, tb.seed);
  tb.cur = 0;
  session_init(&tb.sess[0]);
  gap_init();
  op(OP_CHECK, MCD_ID, MCD_ID_VALUE, 0xFFFFFFFFu);
  op(OP_CHECK, MCD_BUILD, (uint32_t)num_channels | ((uint32_t)num_lanes << 8), 0x33Fu);
  if (!build_test(test) && !build_car_test(test) && !build_frame_test(test) && !build_race_test(test) &&
      !build_reacq_test(test))
    return 0;
  report_ops();
  for (int k = 0; k < tb.num_ops; k++)
    if ((tb.ops[k].kind == OP_RUN_TO || tb.ops[k].kind == OP_POLL_LOCK) && tb.ops[k].data > tb.input_limit)
      tb.input_limit = tb.ops[k].data;
  return 1;
}

int mcd_dpi_num_ops(void) { return tb.num_ops; }

void mcd_dpi_op(int k, int *kind, int *addr, int *data, int *mask) {
  *kind = tb.ops[k].kind;
  *addr = (int)tb.ops[k].addr;
  *data = (int)tb.ops[k].data;
  *mask = (int)tb.ops[k].mask;
}

int mcd_dpi_rand_valid(void) { return tb.gap <= 0.0 || mcd_rng_uniform(&tb.rng) >= tb.gap; }

int mcd_dpi_rand_ready(void) { return tb.ready >= 1.0 || mcd_rng_uniform(&tb.rng) < tb.ready; }

/* next generator sample, tdata and overrange */
void mcd_dpi_next_sample(int *tdata, int *tuser) {
  int16_t i, q;
  int ovr;
  mcd_gen_next(tb.gen, &i, &q, &ovr);
  tb.generated++;
  *tdata = (int)(((uint32_t)(uint16_t)q << 16) | (uint16_t)i);
  *tuser = ovr;
}

long long mcd_dpi_accepted(void) { return tb.sess[tb.cur].n; }

void mcd_dpi_accept(long long cycle, int tdata, int tuser) {
  session_t *s = &tb.sess[tb.cur];
  if (s->n == s->cap) {
    s->cap = s->cap ? 2 * s->cap : 65536;
    s->si = (int16_t *)realloc(s->si, (size_t)s->cap * sizeof(int16_t));
    s->sq = (int16_t *)realloc(s->sq, (size_t)s->cap * sizeof(int16_t));
    s->cycle = (int64_t *)realloc(s->cycle, (size_t)s->cap * sizeof(int64_t));
    s->ovr_flag = (unsigned char *)realloc(s->ovr_flag, (size_t)s->cap);
  }
  if (s->n == 0) s->gen_first = tb.generated - 1;
  s->ovr_flag[s->n] = (unsigned char)(tuser & 1);
  s->si[s->n] = (int16_t)(tdata & 0xFFFF);
  s->sq[s->n] = (int16_t)((uint32_t)tdata >> 16);
  s->cycle[s->n] = cycle;
  s->n++;
  if ((tuser & 1) && s->ovr != 0xFFFFFFFFu) s->ovr++;
}

/* apb write seen at the port, cycle of the access phase */
void mcd_dpi_apb_write(long long cycle, int addr, int data, int strb) {
  session_t *s = &tb.sess[tb.cur];
  uint32_t a = (uint32_t)addr & 0xFFCu, d = (uint32_t)data;
  uint32_t bytes = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) bytes |= 0xFFu << (8 * b);
  if (a >= 0x100u) {
    int ch = (int)((a - 0x100u) >> 6);
    if (ch >= tb.num_channels) return;
    uint32_t off = (a - 0x100u) & 0x3Fu;
    mcd_regs_t *r = &s->shadow[ch];
    uint32_t *reg = NULL;
    switch (off) {
      case 0x00: reg = &r->freq; break;
      case 0x04: reg = &r->decim; break;
      case 0x08: reg = &r->mode; break;
      case 0x0C: reg = &r->loop; break;
      case 0x10: reg = &r->sync; break;
      case 0x14: reg = &r->eq; break;
      case 0x18: reg = &r->agc; break;
      default: break;
    }
    if (reg) *reg = (*reg & ~bytes) | (d & bytes);
    chan_t *c = &s->ch[ch];
    if (off == 0x3C)
      for (int b = 0; b < 6; b++)
        if ((d & bytes) >> b & 1) c->clear_cycle[b] = cycle;
    if (off == 0x3C && (d & bytes & MCD_EVENT_REFUSED) && c->nrefused_clears < MAX_EVENTS)
      c->refused_clears[c->nrefused_clears++] = cycle;
    if (off == 0x34 && c->ndrops_clears < MAX_EVENTS) c->drops_clear[c->ndrops_clears++] = cycle;
    return;
  }
  if (a == MCD_OVR_COUNT && s->novr_clears < MAX_EVENTS) s->ovr_clear[s->novr_clears++] = cycle;
  if (a == MCD_IC_DC) s->ic_dc = (s->ic_dc & ~bytes) | (d & bytes);
  if (a == MCD_IC_IQ) s->ic_iq = (s->ic_iq & ~bytes) | (d & bytes);
  if (a == MCD_IC_COMMIT && (d & bytes & 1u)) {
    s->ic_pending = 1;
    s->ic_cycle = cycle;
    s->ic_new.dc_i = (int16_t)(s->ic_dc & 0xFFFF);
    s->ic_new.dc_q = (int16_t)(s->ic_dc >> 16);
    s->ic_new.gain = (int16_t)(s->ic_iq & 0xFFFF);
    s->ic_new.phase = (int16_t)(s->ic_iq >> 16);
  }
  if (a != MCD_COMMIT) return;
  d &= bytes;
  for (int ch = 0; ch < tb.num_channels; ch++) {
    if (!((d >> ch) & 1)) continue;
    chan_t *c = &s->ch[ch];
    int reason;
    /* an accepted commit is busy until a poll of STATUS.BUSY has seen it complete, as firmware
       knows it, and a refused request until its decision in s + 4 */
    int busy = c->in_flight || cycle < c->busy_until;
    int64_t start = 0;
    if (!busy) {
      start = cycle + 1 > s->adm_start + 2 ? cycle + 1 : s->adm_start + 2;
      s->adm_start = start;
    }
    int kind = mcd_adm_commit(&s->adm, ch, &s->shadow[ch], busy, &reason);
    c->reason = reason;
    if (!busy && s->nloads < MAX_REQUESTS) {
      s->load_from[s->nloads] = start + 5;
      for (int lane = 0; lane < 2; lane++) s->load_value[s->nloads][lane] = mcd_adm_load(&s->adm, lane);
      s->nloads++;
    }
    if (c->nreq < MAX_REQUESTS) {
      request_t *q = &c->req[c->nreq];
      q->cycle = cycle;
      q->start = busy ? -1 : start;
      q->reason = reason;
      q->kind = kind;
      q->pend = kind != MCD_M_COMMIT_REFUSED && c->npend < MAX_EVENTS ? c->npend : -1;
    }
    c->nreq++;
    if (kind == MCD_M_COMMIT_REFUSED) {
      if (!busy) c->busy_until = start + 5;
      continue;
    }
    c->in_flight = 1;
    c->epoch = (c->epoch + 1) & 15;
    if (c->npend < MAX_EVENTS) {
      mcd_cfg_decode(&s->shadow[ch], &c->cfg_pending[c->npend]);
      c->kind_pending[c->npend] = kind;
      c->epoch_pending[c->npend] = c->epoch;
      c->commit_cycle[c->npend] = cycle + 64 > start + 12 ? cycle + 64 : start + 12;
      c->npend++;
    }
  }
}

/* recorded input-correction point, checked against the t + 64 rule */
void mcd_dpi_ic_idx(long long idx) {
  session_t *s = &tb.sess[tb.cur];
  char msg[256];
  if (!s->ic_pending) {
    set_fail("IC_IDX read with no input-correction commit");
    return;
  }
  int64_t expect = -1;
  for (int64_t n = 0; n < s->n; n++) {
    if (s->cycle[n] >= s->ic_cycle + 64) {
      expect = n;
      break;
    }
  }
  if (expect != idx) {
    snprintf(msg, sizeof(msg), "IC_IDX %lld, expected %lld (first sample from cycle t + 64)", idx, (long long)expect);
    set_fail(msg);
  }
  s->ic_pending = 0;
  if (s->ic_switches < MAX_EVENTS) {
    s->ic_switch_idx[s->ic_switches] = idx;
    s->ic_switch_set[s->ic_switches++] = s->ic_new;
  }
}

/* recorded commit point of the oldest unread commit: the first sample accepted in cycle
   max(t + 64, s + 12) or later, s being the cycle its evaluation started */
void mcd_dpi_cmt_idx(int ch, long long idx) {
  session_t *s = &tb.sess[tb.cur];
  chan_t *c = &s->ch[ch];
  char msg[256];
  if (c->nread >= c->npend) {
    snprintf(msg, sizeof(msg), "channel %d: CMT_IDX read with no accepted commit", ch);
    set_fail(msg);
    return;
  }
  int k = c->nread++;
  int64_t expect = -1;
  for (int64_t n = 0; n < s->n; n++) {
    if (s->cycle[n] >= c->commit_cycle[k]) {
      expect = n;
      break;
    }
  }
  /* a lane move records the first sample after its 256-sample gate */
  int move = c->kind_pending[k] == MCD_M_COMMIT_MOVE;
  if (move && expect >= 0) expect += LANE_MOVE_GATE;
  int merged = ((tb.merge_mask >> ch) & 1) && k == tb.merge_commit;
  if (merged) printf("channel %d: CMT_IDX %lld, the point at t + 64 was %lld\n", ch, idx, (long long)expect);
  if (merged && idx <= expect) {
    snprintf(msg, sizeof(msg), "channel %d: CMT_IDX %lld, expected the restart point after sample %lld, because the "
             "commit was accepted while the channel was gated", ch, idx, (long long)expect);
    set_fail(msg);
  } else if (!merged && expect != idx) {
    snprintf(msg, sizeof(msg), "channel %d: CMT_IDX %lld, expected %lld (first sample from cycle max(t + 64, s + 12)%s)",
             ch, idx, (long long)expect, move ? ", then the 256-sample gate" : "");
    set_fail(msg);
  }
  if (c->num_events < MAX_EVENTS) {
    event_t *e = &c->ev[c->num_events++];
    e->idx = idx;
    e->gate_idx = move ? idx - LANE_MOVE_GATE : -1;
    e->commit_kind = c->kind_pending[k];
    e->epoch = c->epoch_pending[k];
    e->cfg = c->cfg_pending[k];
  }
}

void mcd_dpi_beat(long long cycle, int tdest, int tdata, int tuser) {
  session_t *s = &tb.sess[tb.cur];
  char msg[256];
  if (tdest < 0 || tdest >= tb.num_channels) {
    snprintf(msg, sizeof(msg), "beat with TDEST %d outside the build", tdest);
    set_fail(msg);
    return;
  }
  chan_t *c = &s->ch[tdest];
  if (c->nbeats == c->cap) {
    c->cap = c->cap ? 2 * c->cap : 4096;
    c->beat_data = (uint32_t *)realloc(c->beat_data, (size_t)c->cap * sizeof(uint32_t));
    c->beat_user = (uint32_t *)realloc(c->beat_user, (size_t)c->cap * sizeof(uint32_t));
    c->beat_cycle = (int64_t *)realloc(c->beat_cycle, (size_t)c->cap * sizeof(int64_t));
  }
  c->beat_data[c->nbeats] = (uint32_t)tdata & 0xFFFFFFu;
  c->beat_user[c->nbeats] = (uint32_t)tuser & 0x7Fu;
  c->beat_cycle[c->nbeats] = cycle;
  c->nbeats++;

  /* llr range, and zero bytes past the label of the epoch's modulation */
  int epoch = tuser & 15, bits = 3;
  for (int k = c->npend - 1; k >= 0; k--) {
    if (c->epoch_pending[k] == epoch) {
      bits = mcd_bits_per_symbol(c->cfg_pending[k].mod);
      break;
    }
  }
  for (int b = 0; b < 3 && !c->format_bad; b++) {
    int8_t llr = (int8_t)(((uint32_t)tdata >> (8 * b)) & 0xFFu);
    if (b < bits ? llr >= -31 && llr <= 31 : llr == 0) continue;
    snprintf(msg, sizeof(msg), "seed %llu test %s channel %d symbol %d: tdata 0x%06x has %d in the byte of label bit %d "
             "(%d label bits)", (unsigned long long)tb.seed, tb.test, tdest, c->nbeats - 1,
             (unsigned)tdata & 0xFFFFFFu, llr, b, bits);
    set_fail(msg);
    c->format_bad = 1;
  }
}

/* EVENT read by the final report, judged once the model has run */
void mcd_dpi_event_read(int ch, long long cycle, int event) {
  chan_t *c = &tb.sess[tb.cur].ch[ch];
  c->reported = 1;
  c->report_event = (uint32_t)event;
  c->report_cycle = cycle;
  memcpy(c->report_clear, c->clear_cycle, sizeof(c->clear_cycle));
}

void mcd_dpi_report(int ch, int status, int errs, int drops, int event, long long rst_idx) {
  char msg[256];
  printf("channel %d: STATUS 0x%08x ERRS 0x%08x DROPS %d EVENT 0x%02x RST_IDX %lld\n", ch, (unsigned)status,
         (unsigned)errs, drops, (unsigned)event, rst_idx);
  chan_t *c = &tb.sess[tb.cur].ch[ch];
  c->rst_idx = rst_idx;
  c->drops = drops;
  c->overflows = (int)((uint32_t)errs >> 16);
  car_report(ch, (uint32_t)errs);

  /* slips: one count per symbol delivered with the slip flag, unless symbols were dropped */
  uint32_t flagged = 0;
  for (int j = 0; j < c->nbeats; j++) flagged += (c->beat_user[j] >> 6) & 1;
  if (flagged > 0xFFFFu) flagged = 0xFFFFu;
  if (drops == 0 && ((uint32_t)errs & 0xFFFFu) != flagged) {
    snprintf(msg, sizeof(msg), "channel %d: ERRS counts %u slips, %u symbols carried the slip flag", ch,
             (unsigned)((uint32_t)errs & 0xFFFFu), (unsigned)flagged);
    set_fail(msg);
  }
  if (drops == 0 && flagged == 0 && (event & MCD_EVENT_SLIP)) {
    snprintf(msg, sizeof(msg), "channel %d: EVENT.SLIP set with no slip flag (EVENT 0x%02x)", ch, (unsigned)event);
    set_fail(msg);
  }

  /* restarts: overflows, drops and the restart point */
  errs = (int)((uint32_t)errs & 0xFFFF0000u);
  if (tb.expect_restart && (!tb.restart_mask || ((tb.restart_mask >> ch) & 1))) {
    if ((drops == 0 && ch != tb.clear_ch) || rst_idx == 0) {
      snprintf(msg, sizeof(msg), "channel %d: no drop and restart after the output stall (DROPS %d, RST_IDX %lld)", ch,
               drops, rst_idx);
      set_fail(msg);
    }
    if ((errs >> 16) != 0) {
      snprintf(msg, sizeof(msg), "channel %d: elastic buffer overflow (ERRS 0x%08x)", ch, (unsigned)errs);
      set_fail(msg);
    }
    if (!(event & MCD_EVENT_DROP)) {
      snprintf(msg, sizeof(msg), "channel %d: EVENT.DROP not set after a drop (EVENT 0x%02x)", ch, (unsigned)event);
      set_fail(msg);
    }
  } else if (errs != 0 || drops != 0 || rst_idx != 0) {
    snprintf(msg, sizeof(msg),
             "channel %d restarted or lost symbols under an admitted load: ERRS 0x%08x DROPS %d RST_IDX %lld", ch,
             (unsigned)errs, drops, rst_idx);
    set_fail(msg);
  }
}

/* a read of SAMPLE_IDX_LO in cycle r: a sample accepted in cycle c reaches the tuners in c + 3, and the
   register counts those delivered before r or up to r */
void mcd_dpi_sample_idx(long long cycle, int value) {
  session_t *s = &tb.sess[tb.cur];
  char msg[192];
  int64_t lo = 0, hi = 0;
  for (int64_t n = 0; n < s->n && s->cycle[n] + 3 <= cycle; n++) {
    hi = n + 1;
    if (s->cycle[n] + 3 < cycle) lo = n + 1;
  }
  uint32_t got = (uint32_t)value;
  if (got >= (uint32_t)lo && got <= (uint32_t)hi) return;
  snprintf(msg, sizeof(msg), "SAMPLE_IDX_LO %u read in cycle %lld, the samples accepted up to 3 cycles before give %lld "
           "to %lld", (unsigned)got, cycle, (long long)lo, (long long)hi);
  set_fail(msg);
}

/* a read of OVR_COUNT in cycle r */
void mcd_dpi_ovr_read(long long cycle, int value) {
  session_t *s = &tb.sess[tb.cur];
  if (s->novr_reads >= MAX_OPS) return;
  s->ovr_read_cycle[s->novr_reads] = cycle;
  s->ovr_read_value[s->novr_reads++] = (uint32_t)value;
}

/* every OVR_COUNT read against one delay k from acceptance to increment: a read in r counts the flags of
   samples whose increment c + k lies before r and after the last clearing write, and an increment in the
   cycle of that write is lost with it */
#define OVR_DELAY_MAX 10

static int check_ovr_reads(const session_t *s) {
  char msg[256];
  if (s->novr_reads == 0) return 1;
  int first_bad = -1, bad_delay = 0;
  for (int k = 1; k <= OVR_DELAY_MAX; k++) {
    int read = 0;
    for (; read < s->novr_reads; read++) {
      int64_t r = s->ovr_read_cycle[read], cleared = -1;
      for (int w = 0; w < s->novr_clears; w++)
        if (s->ovr_clear[w] < r) cleared = s->ovr_clear[w];
      uint32_t count = 0;
      for (int64_t n = 0; n < s->n; n++)
        count += s->ovr_flag[n] && s->cycle[n] + k < r && s->cycle[n] + k > cleared;
      if (count != s->ovr_read_value[read]) break;
    }
    if (read == s->novr_reads) {
      printf("OVR_COUNT: %d reads and %d clearing writes agree with an increment %d cycles after acceptance\n",
             s->novr_reads, s->novr_clears, k);
      return 1;
    }
    if (read > first_bad) {
      first_bad = read;
      bad_delay = k;
    }
  }
  snprintf(msg, sizeof(msg), "OVR_COUNT: no delay from 1 to %d cycles fits every read; with %d cycles read %d in cycle "
           "%lld gives %u", OVR_DELAY_MAX, bad_delay, first_bad, (long long)s->ovr_read_cycle[first_bad],
           (unsigned)s->ovr_read_value[first_bad]);
  set_fail(msg);
  return 0;
}

/* DROPS as read at the port, with the cycle of the access phase */
void mcd_dpi_drops_read(long long cycle, int ch, int value) {
  chan_t *c = &tb.sess[tb.cur].ch[ch];
  if (c->ndrops_reads == c->drops_cap) {
    c->drops_cap = c->drops_cap ? 2 * c->drops_cap : 1024;
    c->drops_cycle = (int64_t *)realloc(c->drops_cycle, (size_t)c->drops_cap * sizeof(int64_t));
    c->drops_value = (uint32_t *)realloc(c->drops_value, (size_t)c->drops_cap * sizeof(uint32_t));
  }
  c->drops_cycle[c->ndrops_reads] = cycle;
  c->drops_value[c->ndrops_reads++] = (uint32_t)value;
}

/* entries of a sorted cycle array before cycle x */
static int64_t count_before(const int64_t *cycles, int64_t n, int64_t x) {
  int64_t lo = 0, hi = n;
  while (lo < hi) {
    int64_t mid = (lo + hi) / 2;
    if (cycles[mid] < x)
      lo = mid + 1;
    else
      hi = mid;
  }
  return lo;
}

/* No DROPS read falls below the read before it without a write between them. The churned channel also
   gains one drop or more per restart mark, less two for the restarts under way at the reads, stays within
   the symbols its samples can make, and reaches 0xFFFF and keeps it over DROPS_PAST restarts. */
static int check_drops_reads(const session_t *s, int ch) {
  const chan_t *c = &s->ch[ch];
  char msg[256];
  int churn = ch == tb.churn_ch;
  if (c->ndrops_reads == 0) return 1;

  int64_t *restarts = (int64_t *)malloc(sizeof(int64_t) * (size_t)(c->nbeats + 1));
  int64_t nrestarts = 0;
  for (int j = 0; j < c->nbeats; j++)
    if ((c->beat_user[j] >> 5) & 1) restarts[nrestarts++] = c->beat_cycle[j];

  int ok = 1, clear = -1, prev = -1, saturations = 0;
  int64_t from = INT64_MIN / 2, sat_cycle = -1;
  for (int k = 0; k < c->ndrops_reads && ok; k++) {
    int64_t r = c->drops_cycle[k];
    uint32_t v = c->drops_value[k];
    int last = clear;
    while (last + 1 < c->ndrops_clears && c->drops_clear[last + 1] < r) last++;

    /* a clearing write ends the run of reads, and the restarts after saturation are counted up to it */
    if (last != clear) {
      int64_t w = c->drops_clear[last];
      if (churn && sat_cycle >= 0) {
        int64_t past = count_before(restarts, nrestarts, w) - count_before(restarts, nrestarts, sat_cycle);
        printf("channel %d: DROPS held 0xFFFF from cycle %lld over %lld restarts up to the write in cycle %lld\n", ch,
               (long long)sat_cycle, (long long)past, (long long)w);
        if (past < DROPS_PAST) {
          snprintf(msg, sizeof(msg), "channel %d: DROPS saturated in cycle %lld, but only %lld restarts followed "
                   "before the write in cycle %lld", ch, (long long)sat_cycle, (long long)past, (long long)w);
          set_fail(msg);
          ok = 0;
        }
      }
      clear = last;
      from = w;
      prev = -1;
      sat_cycle = -1;
    }
    if (prev >= 0 && v < (uint32_t)c->drops_value[prev]) {
      snprintf(msg, sizeof(msg), "channel %d: DROPS read %u in cycle %lld after %u in cycle %lld, with no write "
               "between", ch, (unsigned)v, (long long)r, (unsigned)c->drops_value[prev],
               (long long)c->drops_cycle[prev]);
      set_fail(msg);
      ok = 0;
    }
    if (churn && ok) {
      int64_t delivered = count_before(c->beat_cycle, c->nbeats, r) - count_before(c->beat_cycle, c->nbeats, from + 1);
      int64_t samples = count_before(s->cycle, s->n, r) - count_before(s->cycle, s->n, from - DROPS_LATENCY);
      int64_t made = (int64_t)(samples / tb.churn_ns) + samples / 1000 + 1;
      int64_t upper = made + DROPS_HELD - delivered;
      int64_t lower = 0;
      if (prev >= 0) {
        int64_t between = count_before(restarts, nrestarts, r) -
                          count_before(restarts, nrestarts, c->drops_cycle[prev] + 1);
        lower = (int64_t)c->drops_value[prev] + (between > 2 ? between - 2 : 0);
        if (lower > 0xFFFF) lower = 0xFFFF;
      }
      if ((int64_t)v > upper || (int64_t)v < lower) {
        snprintf(msg, sizeof(msg), "channel %d: DROPS read %u in cycle %lld, expected %lld to %lld (%lld symbols "
                 "delivered since cycle %lld)", ch, (unsigned)v, (long long)r, (long long)lower, (long long)upper,
                 (long long)delivered, (long long)from);
        set_fail(msg);
        ok = 0;
      }
      if (v == 0xFFFFu && sat_cycle < 0) {
        sat_cycle = r;
        saturations++;
        printf("channel %d: DROPS read 0xFFFF in cycle %lld, %u in the read before\n", ch, (long long)r,
               prev >= 0 ? (unsigned)c->drops_value[prev] : 0u);
      }
    }
    prev = k;
  }
  if (ok && churn && sat_cycle >= 0) {
    int64_t past = nrestarts - count_before(restarts, nrestarts, sat_cycle);
    printf("channel %d: DROPS held 0xFFFF from cycle %lld over %lld restarts to the end\n", ch, (long long)sat_cycle,
           (long long)past);
  }
  if (ok && churn && saturations == 0) {
    snprintf(msg, sizeof(msg), "channel %d: DROPS never read 0xFFFF in %d reads", ch, c->ndrops_reads);
    set_fail(msg);
    ok = 0;
  }
  if (churn)
    printf("channel %d: %d DROPS reads and %d clearing writes, %lld restarts\n", ch, c->ndrops_reads,
           c->ndrops_clears, (long long)nrestarts);
  free(restarts);
  return ok;
}

void mcd_dpi_ovr(int value) {
  char msg[128];
  if ((uint32_t)value != tb.sess[tb.cur].ovr) {
    snprintf(msg, sizeof(msg), "OVR_COUNT %u, bench sent %u overrange samples", (unsigned)value,
             tb.sess[tb.cur].ovr);
    set_fail(msg);
  }
  printf("overrange samples: %u\n", tb.sess[tb.cur].ovr);
}

/* EVENT.REFUSED at a read in cycle r: a refusal sets it in t + 1 (busy) or s + 4, and an event in the
   cycle of a clearing write wins over the write */
static int refused_event_at(const chan_t *c, int64_t r, int64_t cleared) {
  for (int k = 0; k < c->nreq && k < MAX_REQUESTS; k++) {
    const request_t *q = &c->req[k];
    if (q->kind != MCD_M_COMMIT_REFUSED) continue;
    int64_t set = q->start < 0 ? q->cycle + 1 : q->start + 4;
    if (set >= cleared && set < r) return 1;
  }
  return 0;
}

/* status and event of a channel after its commits have settled */
void mcd_dpi_adm(int ch, int status, int event) {
  session_t *s = &tb.sess[tb.cur];
  chan_t *c = &s->ch[ch];
  char msg[256];
  uint32_t st = (uint32_t)status;
  uint32_t expect = (uint32_t)c->epoch | ((uint32_t)s->adm.enabled[ch] << 7) | ((uint32_t)c->reason << 8);
  if (s->adm.enabled[ch]) expect |= (uint32_t)s->adm.lane[ch] << 12;
  uint32_t mask = 0xFu | (1u << 6) | (1u << 7) | (7u << 8) | (s->adm.enabled[ch] ? 1u << 12 : 0u);
  if ((st & mask) != expect) {
    snprintf(msg, sizeof(msg), "channel %d: STATUS 0x%08x, expected 0x%08x under mask 0x%08x", ch, st, expect, mask);
    set_fail(msg);
  }
  int refused = refused_event_at(c, INT64_MAX, c->clear_cycle[0]);

  if (((uint32_t)event & 1u) != (uint32_t)refused) {
    snprintf(msg, sizeof(msg), "channel %d: EVENT.REFUSED %u, expected %d", ch, (unsigned)event & 1u, refused);
    set_fail(msg);
  }
}

/* EVENT.REFUSED, IRQ_STATUS or LANEx_LOAD read in cycle r while an outcome becomes visible in s + 5 */
void mcd_dpi_timed_read(long long cycle, int addr, int ch, int value) {
  session_t *s = &tb.sess[tb.cur];
  chan_t *c = &s->ch[ch];
  char msg[256];
  uint32_t a = (uint32_t)addr, got, expect;
  if (a == MCD_LANE0_LOAD || a == MCD_LANE1_LOAD) {
    int lane = a == MCD_LANE1_LOAD;
    got = (uint32_t)value;
    expect = 0;
    for (int k = 0; k < s->nloads; k++)
      if (s->load_from[k] <= cycle) expect = s->load_value[k][lane];
  } else {
    got = ((uint32_t)value >> (a == MCD_IRQ_STATUS ? ch : 0)) & 1u;
    expect = (uint32_t)refused_event_at(c, cycle, c->clear_cycle[0]);
  }
  if (got == expect) return;
  int64_t start = -1, last = 0;
  for (int k = 0; k < c->nreq && k < MAX_REQUESTS; k++) {
    if (c->req[k].cycle >= cycle) continue;
    start = c->req[k].start;
    last = c->req[k].cycle;
  }
  snprintf(msg, sizeof(msg), "seed %llu test %s channel %d: register 0x%03x read in cycle %lld (%s + %lld of the last "
           "request) gives %u, expected %u", (unsigned long long)tb.seed, tb.test, ch, (unsigned)a, cycle,
           start < 0 ? "t" : "s", (long long)(cycle - (start < 0 ? last : start)), (unsigned)got, (unsigned)expect);
  set_fail(msg);
}

void mcd_dpi_load(int lane, int value) {
  char msg[128];
  uint32_t expect = mcd_adm_load(&tb.sess[tb.cur].adm, lane);
  if ((uint32_t)value != expect) {
    snprintf(msg, sizeof(msg), "LANE%d_LOAD %u, expected %u", lane, (unsigned)value, (unsigned)expect);
    set_fail(msg);
  }
}

void mcd_dpi_status(long long cycle, int ch, int value) {
  session_t *s = &tb.sess[tb.cur];
  if (ch < 0 || ch >= tb.num_channels) return;
  chan_t *c = &s->ch[ch];
  if (c->nreads == c->reads_cap) {
    c->reads_cap = c->reads_cap ? 2 * c->reads_cap : 256;
    c->reads = (status_read_t *)realloc(c->reads, (size_t)c->reads_cap * sizeof(status_read_t));
  }
  status_read_t *r = &c->reads[c->nreads++];
  r->cycle = cycle;
  r->samples = s->n;
  r->beats = c->nbeats;
  r->value = (uint32_t)value;
}

void mcd_dpi_mer_read(int ch, int value) { tb.sess[tb.cur].ch[ch].mer_reg = value & 0xFFFF; }

/* reset ends the session: what the block delivered so far must be a prefix of the model */
void mcd_dpi_reset(void) {
  if (tb.cur + 1 >= MAX_SESSIONS) return;
  if (tb.replay) replay_band();
  tb.cur++;
  session_init(&tb.sess[tb.cur]);
  for (int ch = 0; ch < MCD_M_MAX_CH; ch++) tb.sess[tb.cur].ch[ch].expect_symbols = 0;
}

void mcd_dpi_expect_symbols(int ch) { tb.sess[tb.cur].ch[ch].expect_symbols = 1; }

int mcd_dpi_input_limit(void) { return (int)tb.input_limit; }

/* replay every traced stage of the block alone through the model and report its first departure */
static void replay_stages(const chan_t *c) {
  static const char *const in_name[6] = {"gain", "chflt", "tim", "mf", "eq", "mf"};
  static const char *const out_name[6] = {"chflt", "tim", "mf", "eq", "car", "agc"};
  for (int stage = 0; stage < 6; stage++) {
    FILE *fd = fopen("trace_dut.txt", "r");
    if (!fd) return;
    mcd_chain_t *m = mcd_chain_new(MCD_M_KIND_FIXED);
    int nin = 0, nout = 0, cap = 1 << 16, bad = 0;
    int *ohdr = (int *)malloc(sizeof(int) * (size_t)cap);
    double *ore = (double *)malloc(sizeof(double) * (size_t)cap), *oim = (double *)malloc(sizeof(double) * (size_t)cap);
    char name[16];
    int hdr;
    double re, im;
    long long cyc;
    int got = 0;
    while (fscanf(fd, "%15s %d %lf %lf %lld", name, &hdr, &re, &im, &cyc) == 5) {
      if (!strcmp(name, in_name[stage])) {
        if ((hdr & 1) && nin < 1000000) {
          for (int e = 0; e < c->num_events; e++)
            if (c->ev[e].epoch == ((hdr >> 4) & 15))
              mcd_chain_token(m, (hdr >> 1) & 1, 0, 1, &c->ev[e].cfg, c->ev[e].epoch);
        }
        int h;
        double r, i;
        if (mcd_chain_stage(m, stage, hdr, re, im, &h, &r, &i) && nout < cap) {
          ohdr[nout] = h;
          ore[nout] = r;
          oim[nout] = i;
          nout++;
        }
        nin++;
      } else if (!strcmp(name, out_name[stage]) && !bad) {
        if (got < nout && (ohdr[got] != hdr || ore[got] != re || oim[got] != im)) {
          printf("replay %s: item %d differs, model hdr 0x%02x %.0f %.0f, block hdr 0x%02x %.0f %.0f (cycle %lld)\n",
                 out_name[stage], got, ohdr[got], ore[got], oim[got], hdr, re, im, cyc);
          bad = 1;
        }
        got++;
      }
    }
    if (!bad) printf("replay %s: %d items agree\n", out_name[stage], got);
    fclose(fd);
    free(ohdr);
    free(ore);
    free(oim);
    mcd_chain_free(m);
  }
}

/* LOCK needs the carrier lock, and equals it while the symbol's epoch has the sync word off */
static int model_lock_rule(const chan_t *c, const mcd_sym_t *sym, int events) {
  if (sym->lock && !sym->carlock) return 0;
  for (int e = events - 1; e >= 0; e--)
    if (c->ev[e].epoch == sym->epoch) return c->ev[e].cfg.sync_en || sym->lock == sym->carlock;
  return 1;
}

/* STATUS checks. The symbols that left mcd_demap are the model's symbols in order, and for a
   restarted channel the first delivered-plus-DROPS symbols of the uninterrupted run followed by the
   restarted run. Delivered beat k is symbol k before the restart mark and symbol split + k - mark
   from the mark on. Each field is checked as a set of allowed values, bit v standing for value v. */

/* a MODE.OFF point shows from a + 4 as BUSY does, one cycle more is allowed for the fields the
   interface gives no cycle for; the restart decision lies at least 64 cycles before the restart
   point, so the channel is surely gated in the 60 cycles before it */
#define OFF_SETTLE 5
#define WAIT_SURE 60

typedef struct {
  uint32_t epoch;
  unsigned lock, carlock, track, busy, enabled, refuse, gated;
  int lane;
} status_allow_t;

static int left_index(const chan_t *c, int beat) { return beat < c->mark ? beat : c->split + (beat - c->mark); }

static int beat_of(const chan_t *c, int j) {
  if (j == INT_MAX) return -1;
  int k = j < c->mark ? j : j < c->split ? -1 : c->mark + (j - c->split);
  return k < c->nbeats ? k : -1;
}

static int64_t accepted_cycle(const session_t *s, int64_t idx) {
  return idx >= 0 && idx < s->n ? s->cycle[idx] : INT64_MAX / 2;
}

/* the first symbol of the new epoch, or for a hitless commit the H-th symbol after it */
static int completion_symbol(const chan_t *c, const event_t *e) {
  for (int j = 0; j < c->nemit; j++) {
    if (c->emit[j] < e->idx || c->emit_epoch[j] != e->epoch) continue;
    if (e->commit_kind == MCD_M_COMMIT_HITLESS) {
      /* a restart item before the H-th symbol, or the one a merged commit rides on, ends it there */
      int h = j + mcd_chain_gdelay(&e->cfg) / 2 + 2;
      j = c->split >= j && c->split < h ? c->split : h;
    }
    return j < c->nemit ? j : INT_MAX;
  }
  return INT_MAX;
}

static void allow_cleared(status_allow_t *a) {
  a->lock |= 1;
  a->carlock |= 1;
  a->track |= 1;
}

static void allow_flags(status_allow_t *a, unsigned char flags) {
  a->lock |= 1u << ((flags & EMIT_LOCK) != 0);
  a->carlock |= 1u << ((flags & EMIT_CARLOCK) != 0);
  a->track |= 1u << ((flags & EMIT_TRACK) != 0);
}

/* EPOCH, LOCK, CARLOCK and TRACK from the symbols between the last delivered one and the last one
   the model made from the samples accepted; returns that last one */
static int allow_symbols(const session_t *s, const chan_t *c, const status_read_t *r, status_allow_t *a) {
  int lo = r->beats > 0 ? left_index(c, r->beats - 1) : -1;
  if (lo >= c->nemit) lo = c->nemit - 1;
  int hi = lo;
  while (hi + 1 < c->nemit && c->emit[hi + 1] <= r->samples) hi++;
  int64_t after = lo >= 0 ? c->emit[lo] : -1;

  /* off points */
  int64_t from = -1;
  int off = -1;
  for (int e = 0; e < c->num_events; e++) {
    if (c->ev[e].commit_kind != MCD_M_COMMIT_OFF) continue;
    int64_t at = accepted_cycle(s, c->ev[e].idx);
    if (r->cycle >= at + OFF_SETTLE) {
      from = c->ev[e].idx;
      off = e;
    } else if (r->cycle >= at) {
      allow_cleared(a);
      a->epoch |= 1u << c->ev[e].epoch;
    }
  }
  if (lo < 0 || c->emit[lo] < from) {
    allow_cleared(a);
    a->epoch |= 1u << (off >= 0 ? c->ev[off].epoch : 0);
  }

  for (int j = lo < 0 ? 0 : lo; j <= hi; j++) {
    if (c->emit[j] < from) continue;
    allow_flags(a, c->emit_lock[j]);
    a->epoch |= 1u << (c->emit_epoch[j] & 15);
  }

  /* a token or restart item may leave mcd_demap before the model has made its symbol */
  for (int e = 0; e < c->num_events; e++) {
    const event_t *ev = &c->ev[e];
    if (ev->commit_kind == MCD_M_COMMIT_OFF || ev->idx > r->samples || ev->idx < after || ev->idx < from) continue;
    a->epoch |= 1u << ev->epoch;
    if (ev->commit_kind != MCD_M_COMMIT_HITLESS) allow_cleared(a);
  }
  if (c->rst_idx > 0 && c->rst_idx <= r->samples && c->rst_idx >= after) allow_cleared(a);
  return hi;
}

static void allow_busy(const session_t *s, const chan_t *c, const status_read_t *r, int hi, status_allow_t *a) {
  int sure = 0, maybe = 0;
  for (int k = 0; k < c->nreq; k++) {
    const request_t *q = &c->req[k];
    if (r->cycle <= q->cycle || q->start < 0) continue;
    if (q->kind == MCD_M_COMMIT_REFUSED) {
      sure |= r->cycle <= q->start + 4;
      continue;
    }
    if (q->pend >= c->num_events) {
      maybe = 1;
      continue;
    }
    const event_t *e = &c->ev[q->pend];
    if (e->commit_kind == MCD_M_COMMIT_OFF) {
      sure |= r->cycle < accepted_cycle(s, e->idx) + 4;
      continue;
    }
    int j = completion_symbol(c, e);
    int b = beat_of(c, j);
    if (j > hi)
      sure = 1;
    else if (b < 0 || r->cycle <= c->beat_cycle[b])
      maybe = 1;
  }
  a->busy = sure ? 2u : maybe ? 3u : 1u;
}

/* the reason of the latest outcome visible at the read; an outcome not yet due may show early */
static void allow_refuse(const chan_t *c, const status_read_t *r, status_allow_t *a) {
  int64_t when = -1;
  unsigned shown = 1;
  unsigned early = 0;
  for (int k = 0; k < c->nreq; k++) {
    const request_t *q = &c->req[k];
    int64_t at = q->start < 0 ? q->cycle + 2 : q->start + 5;
    unsigned set = 1u << q->reason;
    for (int m = k + 1; m < c->nreq && q->start >= 0; m++) {
      if (c->req[m].start >= 0) continue;
      if (c->req[m].cycle + 2 < at) set = 1u << MCD_M_REFUSE_BUSY;
      if (c->req[m].cycle + 2 == at) set |= 1u << MCD_M_REFUSE_BUSY;
    }
    if (at <= r->cycle && at >= when) {
      when = at;
      shown = set;
    } else if (at > r->cycle && q->cycle < r->cycle) {
      early |= set;
    }
  }
  a->refuse = shown | early;
}

/* ENABLED and LANE change between the request and the completion of a commit */
static void allow_enabled(const session_t *s, const chan_t *c, const status_read_t *r, status_allow_t *a) {
  int on = 0, lane = -1;
  a->enabled = 1;
  a->lane = -1;
  for (int k = 0; k < c->nreq; k++) {
    const request_t *q = &c->req[k];
    if (q->kind == MCD_M_COMMIT_REFUSED || r->cycle <= q->cycle) continue;
    int next_on = q->kind != MCD_M_COMMIT_OFF;
    int next_lane = next_on ? c->cfg_pending[q->pend].lane : -1;
    int64_t done = INT64_MAX;
    if (q->pend < c->num_events) {
      const event_t *e = &c->ev[q->pend];
      if (!next_on) {
        done = accepted_cycle(s, e->idx) + OFF_SETTLE;
      } else {
        int b = beat_of(c, completion_symbol(c, e));
        if (b >= 0) done = c->beat_cycle[b] + 1;
      }
    }
    int settled = r->cycle >= done;
    a->enabled = settled ? 1u << next_on : (1u << on) | (1u << next_on);
    a->lane = settled || lane == next_lane ? next_lane : -1;
    on = next_on;
    lane = next_lane;
  }
}

static void allow_gated(const session_t *s, const chan_t *c, const status_read_t *r, status_allow_t *a) {
  int sure = 0, maybe = 0;
  for (int e = 0; e < c->num_events; e++) {
    const event_t *ev = &c->ev[e];
    int64_t at = accepted_cycle(s, ev->idx);
    if (ev->commit_kind == MCD_M_COMMIT_MOVE) {
      int64_t gate = accepted_cycle(s, ev->gate_idx);
      maybe |= r->cycle >= gate && r->cycle <= at + 4;
      sure |= r->cycle >= gate + 5 && r->cycle <= at;
    }
    /* the interface leaves GATED of a channel switched off open */
    if (ev->commit_kind == MCD_M_COMMIT_OFF && (a->enabled & 1u)) maybe |= r->cycle >= at;
  }
  if (c->rst_idx > 0 && c->mark < c->split) {
    int64_t drop = accepted_cycle(s, c->emit[c->mark]);
    int64_t at = accepted_cycle(s, c->rst_idx);
    maybe |= r->cycle >= drop && r->cycle <= at + 4;
    sure |= r->cycle >= at - WAIT_SURE && r->cycle <= at;
  }
  a->gated = sure ? 2u : maybe ? 3u : 1u;
}

static void format_set(char *buf, size_t size, uint32_t set) {
  size_t used = (size_t)snprintf(buf, size, "{");
  for (int v = 0; v < 16 && used < size; v++)
    if ((set >> v) & 1) used += (size_t)snprintf(buf + used, size - used, used > 1 ? ", %d" : "%d", v);
  if (used < size) snprintf(buf + used, size - used, "}");
}

static int check_status_reads(const session_t *s, const chan_t *c, int ch) {
  char msg[512], set[64];
  if (!c->nreads) return 1;
  int unknown = c->nreq > MAX_REQUESTS;
  for (int k = 0; k < c->nreq && k < MAX_REQUESTS; k++)
    unknown |= c->req[k].kind != MCD_M_COMMIT_REFUSED && c->req[k].pend < 0;
  if (unknown) {
    snprintf(msg, sizeof(msg), "channel %d: more commits than the model records, its STATUS reads are not checked", ch);
    set_fail(msg);
    return 0;
  }
  int exact = 0;
  for (int k = 0; k < c->nreads; k++) {
    const status_read_t *r = &c->reads[k];
    status_allow_t a;
    memset(&a, 0, sizeof(a));
    int hi = allow_symbols(s, c, r, &a);
    allow_busy(s, c, r, hi, &a);
    allow_refuse(c, r, &a);
    allow_enabled(s, c, r, &a);
    allow_gated(s, c, r, &a);

    uint32_t v = r->value;
    const struct {
      const char *name;
      uint32_t value;
      uint32_t allowed;
    } field[] = {
        {"reserved bits [31:14]", v >> 14, 1u},
        {"EPOCH", v & 15u, a.epoch},
        {"LOCK", (v >> 4) & 1u, a.lock},
        {"TRACK", (v >> 5) & 1u, a.track},
        {"BUSY", (v >> 6) & 1u, a.busy},
        {"ENABLED", (v >> 7) & 1u, a.enabled},
        {"REFUSE", (v >> 8) & 7u, a.refuse},
        {"GATED", (v >> 11) & 1u, a.gated},
        {"LANE", (v >> 12) & 1u, a.enabled == 2u && a.lane >= 0 ? 1u << a.lane : 3u},
        {"CARLOCK", (v >> 13) & 1u, a.carlock},
        {"LOCK without CARLOCK", (v >> 4) & ~(v >> 13) & 1u, 1u},
    };
    for (size_t f = 0; f < sizeof(field) / sizeof(field[0]); f++) {
      if (field[f].value < 32 && ((field[f].allowed >> field[f].value) & 1u)) continue;
      format_set(set, sizeof(set), field[f].allowed);
      snprintf(msg, sizeof(msg),
               "seed %llu test %s channel %d: STATUS 0x%08x read in cycle %lld (sample %lld, %d symbols "
               "delivered) has %s %u, the model allows %s",
               (unsigned long long)tb.seed, tb.test, ch, (unsigned)v, (long long)r->cycle, (long long)r->samples,
               r->beats, field[f].name, (unsigned)field[f].value, set);
      set_fail(msg);
      printf("channel %d: %d STATUS reads, read %d is the first mismatch\n", ch, c->nreads, k);
      return 0;
    }
    exact += a.carlock != 3u && a.lock != 3u && (a.epoch & (a.epoch - 1)) == 0;
  }
  printf("channel %d: %d STATUS reads as the model allows, %d of them with one possible EPOCH, LOCK and CARLOCK\n",
         ch, c->nreads, exact);
  return 1;
}

/* DROPS reads against d dropped symbols from the first one not delivered. The symbol made from the
   sample accepted in cycle a counts in cycle a + k, and a read in cycle r after the last write in cycle w
   sees the counts from w + 1 to r - 1, so a count in the cycle of the write is lost. keep tries the rule
   in which the count survives the write. */
static int drops_fit(const session_t *s, const chan_t *c, const int64_t *cleared, int mark, int d, int k, int keep) {
  for (int n = 0; n < c->ndrops_reads; n++) {
    int64_t r = c->drops_cycle[n], w = cleared[n];
    uint32_t count = 0;
    for (int j = mark; j < mark + d; j++) {
      int64_t at = s->cycle[c->emit[j]] + k;
      count += at < r && (at > w || (keep && at == w));
    }
    if (count != c->drops_value[n]) return 0;
  }
  return 1;
}

static int fit_drops_clears(const session_t *s, chan_t *c, int ch, int mark, int made) {
  char msg[256];
  int fits = 0, kept = 0, k_lo = 0, k_hi = 0, d_lo = 0, d_hi = 0, met = INT_MAX;
  int64_t *cleared = (int64_t *)malloc(sizeof(int64_t) * (size_t)(c->ndrops_reads + 1));
  for (int n = 0; n < c->ndrops_reads; n++) {
    cleared[n] = INT64_MIN / 2;
    for (int i = 0; i < c->ndrops_clears; i++)
      if (c->drops_clear[i] < c->drops_cycle[n]) cleared[n] = c->drops_clear[i];
  }
  for (int k = 1; k <= DROPS_FIT_MAX; k++) {
    for (int d = 1; mark + d <= made; d++) {
      kept += drops_fit(s, c, cleared, mark, d, k, 1);
      if (!drops_fit(s, c, cleared, mark, d, k, 0)) continue;
      if (!fits) {
        k_lo = k;
        d_lo = d_hi = d;
      }
      k_hi = k;
      d_lo = d < d_lo ? d : d_lo;
      d_hi = d > d_hi ? d : d_hi;
      fits++;

      /* clearing writes in the cycle of a count */
      int here = 0;
      for (int i = 0; i < c->ndrops_clears; i++)
        for (int j = mark; j < mark + d; j++) here += s->cycle[c->emit[j]] + k == c->drops_clear[i];
      met = here < met ? here : met;
    }
  }
  free(cleared);

  /* a session decides the rule only when every fit has a write in the cycle of a count */
  if (!fits || (met > 0 && kept)) {
    snprintf(msg, sizeof(msg), "channel %d: %d DROPS reads and %d clearing writes: %d fits of the count delay, %d "
             "with the count kept", ch, c->ndrops_reads, c->ndrops_clears, fits, kept);
    set_fail(msg);
    return 0;
  }
  printf("channel %d: %d DROPS reads and %d clearing writes fit a count %d to %d cycles after acceptance with %d to %d "
         "symbols dropped, %d clearing writes in the cycle of a count, %s\n", ch, c->ndrops_reads,
         c->ndrops_clears, k_lo, k_hi, d_lo, d_hi, met, kept ? "the rule that keeps the count fits as well"
         : "no fit with the count kept");
  tb.clear_met += met;
  c->drops = d_hi;
  return 1;
}

/* a channel that dropped and restarted: the symbols before the restart mark are a prefix of the
   uninterrupted run, and the symbols from the mark on equal a run restarted at RST_IDX */
static int check_restart(int si, int ch) {
  session_t *s = &tb.sess[si];
  chan_t *c = &s->ch[ch];
  char msg[512];
  int mark = -1, marks = 0, resume = -1;
  for (int k = 0; k < c->nbeats; k++) {
    if ((c->beat_user[k] >> 5) & 1) {
      if (mark < 0) mark = k;
      resume = k;
      marks++;
    }
  }

  /* a channel taken through many drops is compared before its first restart and after its last one */
  int churn = ch == tb.churn_ch;
  if (!churn) resume = mark;
  const event_t *merged = NULL;
  for (int e = 0; e < c->num_events; e++)
    if (c->ev[e].idx == c->rst_idx) merged = &c->ev[e];
  if (((tb.merge_mask >> ch) & 1) && !merged) {
    snprintf(msg, sizeof(msg), "channel %d: RST_IDX %lld is no commit point, the commit was not merged into the "
             "restart", ch, (long long)c->rst_idx);
    set_fail(msg);
    return 0;
  }

  /* a merged MODE.OFF commit ends the channel at the restart point with no restart item */
  int off = merged && merged->commit_kind == MCD_M_COMMIT_OFF;
  if (churn ? marks < 2 || off : marks != !off) {
    snprintf(msg, sizeof(msg), "channel %d: %d symbols with the restart mark, expected %s", ch, marks,
             churn ? "two or more" : off ? "none" : "one");
    set_fail(msg);
    return 0;
  }
  if (off) mark = resume = c->nbeats;
  int ok = 1;
  c->nemit = 0;
  c->mark = resume;
  c->split = INT_MAX;
  for (int pass = 0; pass < 2 - off && ok; pass++) {
    if (pass) {
      /* every symbol that left mcd_demap before the restart was delivered or counted in DROPS */
      int made = c->nemit;
      if (ch == tb.clear_ch && !fit_drops_clears(s, c, ch, mark, made)) return 0;
      if (!churn)
        printf("channel %d: %d symbols delivered and %d dropped before the restart, the model made %d before RST_IDX\n",
               ch, mark, c->drops, made);
      if (!churn && mark + (c->drops & 0xFFFF) > made) {
        snprintf(msg, sizeof(msg), "channel %d: %d symbols delivered and DROPS %d before the restart, the model made "
                 "only %d", ch, mark, c->drops, made);
        set_fail(msg);
        return 0;
      }
      if (c->drops < 0xFFFF && !churn) c->nemit = mark + c->drops;
      c->split = c->nemit;
    }
    mcd_chain_t *m = mcd_chain_new(MCD_M_KIND_FIXED);
    int next_ev = 0, k = pass ? resume : 0, started = !pass;
    int64_t produced = 0;
    for (int64_t n = 0; n < s->n && ok; n++) {
      while (next_ev < c->num_events && c->ev[next_ev].idx == n) {
        event_t *e = &c->ev[next_ev++];
        mcd_chain_gate(m, 0);
        mcd_chain_token(m, e->commit_kind != MCD_M_COMMIT_HITLESS, 0, 1, &e->cfg, e->epoch);
      }
      if (pass && n == c->rst_idx) mcd_chain_token(m, 1, 1, merged != NULL, merged ? &merged->cfg : NULL, c->epoch);
      int32_t ci, cq;
      mcd_ic_apply(ic_at(s, n), s->si[n], s->sq[n], &ci, &cq);
      mcd_sym_t sym;
      if (!mcd_chain_sample(m, ci, cq, &sym, 1)) continue;
      if (pass && !started) {
        if (!sym.restart) continue;
        started = 1;
      }
      if (pass || n < c->rst_idx) {
        record_emit(c, m, n, &sym);
        if (!model_lock_rule(c, &sym, next_ev)) {
          snprintf(msg, sizeof(msg), "channel %d: the model has LOCK %d and carrier lock %d at sample %lld", ch,
                   sym.lock, sym.carlock, (long long)n);
          set_fail(msg);
          ok = 0;
        }
      }
      produced++;
      int limit = pass ? c->nbeats : mark;
      if (k < limit) {
        if (sym.tdata != c->beat_data[k] || sym.tuser != c->beat_user[k]) {
          snprintf(msg, sizeof(msg),
                   "seed %llu test %s channel %d symbol %d (%s the restart): expected tdata 0x%06x tuser 0x%02x, "
                   "got tdata 0x%06x tuser 0x%02x (cycle %lld)",
                   (unsigned long long)tb.seed, tb.test, ch, k, pass ? "after" : "before", sym.tdata, sym.tuser,
                   c->beat_data[k], c->beat_user[k], (long long)c->beat_cycle[k]);
          set_fail(msg);
          ok = 0;
        }
        k++;
      }
    }
    if (ok && pass && produced != c->nbeats - resume) {
      snprintf(msg, sizeof(msg), "channel %d: %lld symbols expected after the restart, %d received", ch,
               (long long)produced, c->nbeats - resume);
      set_fail(msg);
      ok = 0;
    }
    mcd_chain_free(m);
  }
  if (churn)
    printf("channel %d: %d restarts, %d symbols before the first, %d after the last at sample %lld, %s\n", ch, marks,
           mark, c->nbeats - resume, (long long)c->rst_idx, ok ? "bit-exact" : "mismatch");
  else
    printf("channel %d: restart at sample %lld, %d symbols before it and %d after, %s\n", ch, (long long)c->rst_idx,
           mark, c->nbeats - mark, ok ? "bit-exact" : "mismatch");
  return ok && check_status_reads(s, c, ch);
}

static int check_channel(int si, int ch, int final) {
  session_t *s = &tb.sess[si];
  chan_t *c = &s->ch[ch];
  char msg[512];
  c->mark = c->split = INT_MAX;
  if (c->num_events == 0) {
    if (!check_status_reads(s, c, ch)) return 0;
    if (c->nbeats) {
      snprintf(msg, sizeof(msg), "channel %d: %d symbols from a channel never committed", ch, c->nbeats);
      set_fail(msg);
      return 0;
    }
    return 1;
  }
  if (tb.expect_restart && c->rst_idx > 0) return check_restart(si, ch);
  mcd_chain_t *fixed = mcd_chain_new(MCD_M_KIND_FIXED);
  const char *trace_ch = getenv("MCD_MODEL_TRACE");
  FILE *trace_fd = NULL;
  if (trace_ch && atoi(trace_ch) == ch && final) trace_fd = fopen("trace_model.txt", "w");
  mcd_chain_trace(trace_fd);
  mcd_chain_t *ideal = tb.mer_test ? mcd_chain_new(MCD_M_KIND_DOUBLE) : NULL;
  int next_ev = 0, k = 0, ok = 1, nd = 0, lock_rule_ok = 1;
  int64_t expected = 0;
  c->nemit = 0;
  for (int64_t n = 0; n < s->n; n++) {
    for (int g = next_ev; g < c->num_events; g++) {
      if (c->ev[g].gate_idx != n) continue;
      mcd_chain_gate(fixed, 1);
      if (ideal) mcd_chain_gate(ideal, 1);
    }
    while (next_ev < c->num_events && c->ev[next_ev].idx == n) {
      event_t *e = &c->ev[next_ev++];
      int off = e->commit_kind == MCD_M_COMMIT_OFF;
      int flush = e->commit_kind != MCD_M_COMMIT_HITLESS;
      mcd_chain_gate(fixed, off);
      if (!off) mcd_chain_token(fixed, flush, 0, 1, &e->cfg, e->epoch);
      if (ideal) {
        mcd_chain_gate(ideal, off);
        if (!off) mcd_chain_token(ideal, flush, 0, 1, &e->cfg, e->epoch);
      }
    }
    int32_t ci, cq;
    mcd_ic_apply(ic_at(s, n), s->si[n], s->sq[n], &ci, &cq);
    mcd_sym_t sym;
    if (mcd_chain_sample(fixed, ci, cq, &sym, 1)) {
      record_emit(c, fixed, n, &sym);
      if (lock_rule_ok && !model_lock_rule(c, &sym, next_ev)) {
        snprintf(msg, sizeof(msg), "channel %d symbol %lld: the model has LOCK %d and carrier lock %d", ch,
                 (long long)expected, sym.lock, sym.carlock);
        set_fail(msg);
        lock_rule_ok = ok = 0;
      }
      expected++;
      if (ok && k < c->nbeats) {
        if (sym.tdata != c->beat_data[k] || sym.tuser != c->beat_user[k]) {
          snprintf(msg, sizeof(msg),
                   "seed %llu test %s channel %d symbol %d: expected tdata 0x%06x tuser 0x%02x, got tdata "
                   "0x%06x tuser 0x%02x (cycle %lld)",
                   (unsigned long long)tb.seed, tb.test, ch, k, sym.tdata, sym.tuser, c->beat_data[k],
                   c->beat_user[k], (long long)c->beat_cycle[k]);
          set_fail(msg);
          ok = 0;
        }
        k++;
      }
    }
    if (ideal) {
      mcd_sym_t dsym;
      nd += mcd_chain_sample(ideal, ci, cq, &dsym, 1);
    }
  }
  printf("channel %d: %lld symbols expected, %d received, %s\n", ch, (long long)expected, c->nbeats,
         ok ? "every received symbol bit-exact" : "mismatch");
  ok &= check_status_reads(s, c, ch);
  if (ok && final && expected != c->nbeats) {
    snprintf(msg, sizeof(msg), "seed %llu test %s channel %d: %lld symbols expected after the drain, %d received",
             (unsigned long long)tb.seed, tb.test, ch, (long long)expected, c->nbeats);
    set_fail(msg);
    ok = 0;
  }
  if (ok && !final && c->nbeats > expected) {
    snprintf(msg, sizeof(msg), "channel %d: %d symbols before the reset, model has only %lld", ch, c->nbeats,
             (long long)expected);
    set_fail(msg);
    ok = 0;
  }
  if (ok && final && c->expect_symbols && c->nbeats == 0) {
    snprintf(msg, sizeof(msg), "channel %d produced no symbols", ch);
    set_fail(msg);
    ok = 0;
  }
  if (ok && final && tb.latency_test) ok = measure_latency(s, ch);
  if (ideal) {
    double mer_f = mcd_chain_mer_db(fixed), mer_d = mcd_chain_mer_db(ideal);
    int reg_f = mcd_chain_mer_reg(fixed);
    double mer_dut = c->mer_reg / 256.0;
    printf("mer channel %d: block register %.2f dB, fixed-point model %.2f dB (0x%04x), double model %.2f dB, "
           "es/n0 %.1f dB\n",
           ch, mer_dut, mer_f, reg_f & 0xFFFF, mer_d, tb.esn0);
    printf("mer channel %d: timing integrator %+.0f ppm from nominal, double model %+.0f ppm\n", ch,
           mcd_chain_tim_offset_ppm(fixed), mcd_chain_tim_offset_ppm(ideal));
    if (reg_f < 0 || c->mer_reg != reg_f) {
      snprintf(msg, sizeof(msg), "channel %d: MER register 0x%04x, fixed-point model 0x%04x", ch, c->mer_reg,
               reg_f & 0xFFFF);
      set_fail(msg);
      ok = 0;
    }
    if (fabs(mer_dut - mer_d) > 0.3) {
      snprintf(msg, sizeof(msg), "channel %d: MER %.2f dB, double model %.2f dB, more than 0.3 dB apart", ch,
               mer_dut, mer_d);
      set_fail(msg);
      ok = 0;
    }
    /* a neighbour costs the algorithm itself some MER, so only the distance to the double model counts */
    if (tb.mer_neighbour)
      printf("mer channel %d: the double-precision algorithm loses %.2f dB to the neighbour\n", ch, tb.esn0 - mer_d);
    if (mer_d < tb.esn0 - 1.0 && !tb.mer_neighbour) {
      snprintf(msg, sizeof(msg), "channel %d: double model MER %.2f dB at Es/N0 %.1f dB, the algorithm loses "
               "more than 1 dB", ch, mer_d, tb.esn0);
      set_fail(msg);
      ok = 0;
    }
    mcd_chain_free(ideal);
  }
  mcd_chain_free(fixed);
  mcd_chain_trace(NULL);
  if (trace_fd) {
    fclose(trace_fd);
    replay_stages(c);
  }
  return ok;
}

/* a source that set an event bit between lo and hi: sure after the last clearing write, possible if hi
   reaches it */
static void event_window(unsigned *allow, int64_t lo, int64_t hi, int64_t cleared) {
  if (lo >= cleared)
    *allow |= 4u;
  else if (hi >= cleared)
    *allow |= 8u;
}

static unsigned event_allowed(unsigned window) { return window & 4u ? 2u : window & 8u ? 3u : 1u; }

/* EVENT of the final report against the sources the model saw since each bit was last cleared. LOCK is
   left to the lock checks, and a MODE.OFF commit may or may not set EPOCH. */
static int check_events(const session_t *s, const chan_t *c, int ch) {
  static const char *const name[6] = {"REFUSED", "EPOCH", "DROP", "OVERFLOW", "LOCK", "SLIP"};
  char msg[320];
  if (!c->reported) return 1;
  int64_t r = c->report_cycle;
  unsigned window[6] = {0};
  unsigned allow[6];

  const int64_t *cleared = c->report_clear;
  allow[0] = 1u << refused_event_at(c, r, cleared[0]);

  for (int e = 0; e < c->num_events; e++) {
    const event_t *ev = &c->ev[e];
    int64_t lo = accepted_cycle(s, ev->idx), hi = r;
    if (ev->commit_kind == MCD_M_COMMIT_OFF) {
      if (lo + OFF_SETTLE >= cleared[1]) window[1] |= 8u;
      continue;
    }
    for (int j = 0; j < c->nemit; j++) {
      if (c->emit_epoch[j] != ev->epoch || c->emit[j] < ev->idx) continue;
      int b = beat_of(c, j);
      if (b >= 0) hi = c->beat_cycle[b];
      break;
    }
    event_window(&window[1], lo, hi, cleared[1]);
  }
  if (c->npend > c->num_events) window[1] |= 8u;
  allow[1] = event_allowed(window[1]);

  if (c->drops > 0) {
    if (c->rst_idx > 0 && c->mark < c->nemit)
      event_window(&window[2], accepted_cycle(s, c->emit[c->mark]), accepted_cycle(s, c->rst_idx),
                   cleared[2]);
    else
      window[2] |= 8u;
  }
  allow[2] = event_allowed(window[2]);
  allow[3] = c->overflows ? 3u : 1u;
  allow[4] = 3u;

  if (c->drops > 0 || c->rst_idx > 0) {
    window[5] |= 8u;
  } else {
    for (int k = 0; k < c->nbeats && k < c->nemit; k++)
      if ((c->beat_user[k] >> 6) & 1)
        event_window(&window[5], accepted_cycle(s, c->emit[left_index(c, k)]), c->beat_cycle[k], cleared[5]);
  }
  allow[5] = event_allowed(window[5]);

  for (int b = 0; b < 6; b++) {
    unsigned v = (c->report_event >> b) & 1u;
    if ((allow[b] >> v) & 1u) continue;
    snprintf(msg, sizeof(msg), "seed %llu test %s channel %d: EVENT 0x%02x read in cycle %lld has %s %u, the model "
             "expects %u (last cleared in cycle %lld)", (unsigned long long)tb.seed, tb.test, ch,
             (unsigned)c->report_event, (long long)r, name[b], v, v ^ 1u, (long long)cleared[b]);
    set_fail(msg);
    return 0;
  }
  return 1;
}

/* compare every session, returns 1 on pass, the first failure in msg */
int mcd_dpi_check(const char **msg) {
  int ok = !tb.fail[0];
  for (int si = 0; si <= tb.cur; si++)
    for (int ch = 0; ch < tb.num_channels; ch++) {
      ok &= check_channel(si, ch, si == tb.cur || tb.all_final);
      ok &= check_events(&tb.sess[si], &tb.sess[si].ch[ch], ch);
    }
  ok &= car_figures();
  ok &= gap_figures();
  ok &= race_figures();
  ok &= reacq_figures();
  if (tb.clear_ch >= 0 && tb.clear_met == 0) {
    set_fail("no clearing write of DROPS fell in the cycle of a count");
    ok = 0;
  }
  for (int si = 0; si <= tb.cur; si++) {
    ok &= check_ovr_reads(&tb.sess[si]);
    for (int ch = 0; ch < tb.num_channels; ch++) ok &= check_drops_reads(&tb.sess[si], ch);
  }
  if (tb.replay) ok &= check_untouched();
  static char out[512];
  snprintf(out, sizeof(out), "%s", tb.fail[0] ? tb.fail : "");
  *msg = out;
  return ok && !tb.fail[0];
}

void mcd_dpi_fail(const char *why) { set_fail(why); }


/* a poll has seen STATUS.BUSY clear, so the channel's commits are complete */
void mcd_dpi_not_busy(int ch, int status, int polls) {
  tb.sess[tb.cur].ch[ch].in_flight = 0;
  printf("channel %d: STATUS 0x%08x, BUSY clear after %d polls\n", ch, (unsigned)status, polls);
}

void mcd_dpi_sched_stats(int depth, int occupancy, long long wait_cycles) {
  char msg[256];
  printf("scheduler: at most %d items of one channel between its offer and the lane output, longest wait %lld "
         "cycles (depth %d, lag bound %d cycles)\n",
         occupancy, wait_cycles, depth, 2 * depth);
  /* every test runs an admitted load, so the lag bound holds in every one */
  if (occupancy > depth + 1 || wait_cycles > 2 * depth) {
    snprintf(msg, sizeof(msg), "elastic buffer beyond its bound: %d items held, wait %lld cycles, depth %d", occupancy,
             wait_cycles, depth);
    set_fail(msg);
  }
}

#ifdef __cplusplus
}
#endif

/* sync-word frame tests */

#define FRAME_SHORT 256
#define FRAME_MID 512
#define FRAME_LONG 1024
#define FRAME_MAX 65535
#define FRAME_WORD_END 31
#define FRAME_SETTLE 8
#define FRAME_T_LOW 26
#define FRAME_NOISE_TAIL 1e-3
#define FRAME_HITLESS 0.002
#define FRAME_RANDOM_CHANNELS 7
#define FRAME_RANDOM_POWER -20.0
#define FRAME_RANDOM_T_FIRST 22
#define FRAME_RANDOM_FIRST 16
#define FRAME_RANDOM_GAP 16
#define FRAME_RANDOM_FRAMES 144

typedef struct {
  int used;
  int frame;
  int lock_third;
  int lock_alone;
  int early_words;
  mcd_gen_ch_t layout;
  int num_jumps;
  int64_t jump_sample[MCD_M_MAX_STEPS];
  int jump_sectors[MCD_M_MAX_STEPS];
  int jump_word[MCD_M_MAX_STEPS];
} frame_ch_t;

static frame_ch_t frame_ch[MCD_M_MAX_CH];

/* first input sample of symbol s of a carrier, before the generator's delay */
static int64_t frame_sample(const car_plan_t *p, int64_t s) { return (int64_t)floor(s * MCD_M_FS / car_symrate(p)); }

/* 40 Msym/s at 20 dB, channel 0 at R 2 and 5 samples per symbol, channel 1 at R 4 and 2.5, at -f and +f */
static car_plan_t frame_plan(int ch, int mod, double freq_hz, double cfo) {
  car_plan_t p = car_plan(ch, mod, ch ? freq_hz : -freq_hz, ch ? -cfo : cfo, 20.0);
  p.cic_r = ch ? 4 : 2;
  p.sps = ch ? 2.5 : 5.0;
  return p;
}

/* a carrier with the word every frame symbols. Each phase jump of disturb is a whole number of sectors, and the
   word that turns it back counts it as one slip */
static void frame_signal(car_plan_t *p, const mcd_gen_ch_t *disturb, int frame) {
  int order = 1 << mcd_bits_per_symbol(p->mod);
  p->sync_en = 1;
  car_signal(p, disturb);
  car_ch_t *cc = &car.ch[p->ch];
  frame_ch_t *f = &frame_ch[p->ch];
  memset(f, 0, sizeof(*f));
  f->used = 1;
  f->frame = frame;
  f->layout = *disturb;
  f->layout.frame = frame;
  if (mcd_gen_layout(tb.gen, cc->gen, &f->layout) < 0) set_fail("generator refused the frame layout");
  f->num_jumps = disturb->num_jumps;
  for (int k = 0; k < disturb->num_jumps; k++) {
    f->jump_sample[k] = disturb->jump_idx[k];
    f->jump_sectors[k] = (int)lround(disturb->jump_rad[k] * order / (2.0 * M_PI));
    f->jump_word[k] = 1;
  }
  cc->hold_lock = 1;
  cc->slips = disturb->num_jumps;
  cc->sync_t = p->sync_t ? p->sync_t : (int)MCD_SYNC_T_RESET;
  cc->sync = p->sync ? p->sync : MCD_RST_SYNC;
  cc->carlock_limit = p->mod == MCD_M_MOD_8PSK ? CAR_LOCK_SYMBOLS_8PSK : CAR_LOCK_SYMBOLS;
  cc->lock_limit = 0;
  tb.sess[tb.cur].ch[p->ch].expect_symbols = 1;
}

/* LOCK on the symbol after the third word after the carrier lock, which also bounds it in symbols. With alone set
   that place is required only where the word came alone */
static void frame_lock_words(int ch, int alone) {
  frame_ch[ch].lock_third = 1;
  frame_ch[ch].lock_alone = alone;
  car.ch[ch].lock_limit = car.ch[ch].carlock_limit + 3 * frame_ch[ch].frame + 1;
}

/* carrier phase jump by a number of sectors at symbol s of frame f */
static void frame_jump(const car_plan_t *p, mcd_gen_ch_t *d, int frame, int f, int s, int sectors) {
  int order = 1 << mcd_bits_per_symbol(p->mod);
  d->jump_idx[d->num_jumps] = frame_sample(p, (int64_t)f * frame + s);
  d->jump_rad[d->num_jumps] = sectors * 2.0 * M_PI / order;
  d->num_jumps++;
}

static void frame_omit(mcd_gen_ch_t *d, int frame, int first, int count) {
  d->omit_from[d->num_omits] = (int64_t)first * frame;
  d->omit_to[d->num_omits] = (int64_t)(first + count) * frame;
  d->num_omits++;
}

/* the sent word after each jump that turns it back */
static void frame_turn_words(int ch, const int *word, int n) {
  for (int j = 0; j < n; j++) frame_ch[ch].jump_word[j] = word[j];
  frame_lock_words(ch, 1);
}

static int frame_run_slips(car_plan_t *p, int n, int frames) {
  int chans[MCD_M_MAX_CH];
  for (int k = 0; k < n; k++) chans[k] = k;
  car_bringup(p, n);
  car_run(frame_sample(&p[0], (int64_t)frames * FRAME_SHORT));
  channel_events(chans, n, MCD_EVENT_SLIP);
  return 1;
}

static int build_frame_test(const char *name) {
  if (strncmp(name, "sync_frame_", 11)) return 0;
  memset(&car, 0, sizeof(car));
  memset(frame_ch, 0, sizeof(frame_ch));
  car.active = 1;
  car.pullin_8psk = CAR_PULLIN_8PSK;
  mcd_gen_ch_t d;

  if (!strcmp(name, "sync_frame_planted")) {
    /* BPSK at 40 Msym/s and 20 dB, T = 26, the word every 1,024 symbols and its inverse planted at symbol 300
       or 700 of every frame from frame 8 on, 70 frames */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = frame_plan(k, MCD_M_MOD_BPSK, 80e6, 0.02);
      p[k].sync_t = FRAME_T_LOW;
      memset(&d, 0, sizeof(d));
      d.plant_pos = k ? 700 : 300;
      d.plant_from = 8 * FRAME_LONG;
      d.plant_to = 70 * FRAME_LONG;
      frame_signal(&p[k], &d, FRAME_LONG);
      frame_ch[k].lock_alone = 1;
    }
    car_bringup(p, 2);
    return car_run(frame_sample(&p[0], 70 * FRAME_LONG));
  }

  if (!strcmp(name, "sync_frame_early")) {
    /* 0x0F0F0F0F at T = 32 on BPSK at 40 Msym/s and 20 dB, frame 256, 110 frames. In one frame of 16 the
       four symbols before the word match it under pi four symbols early */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = frame_plan(k, MCD_M_MOD_BPSK, 60e6, 0.03);
      p[k].sync = SYNC_OVERLAP_WORD;
      p[k].sync_t = 32;
      memset(&d, 0, sizeof(d));
      frame_signal(&p[k], &d, FRAME_SHORT);
      frame_ch[k].early_words = 1;
    }
    car_bringup(p, 2);
    return car_run(frame_sample(&p[0], 110 * FRAME_SHORT));
  }

  if (!strcmp(name, "sync_frame_missing")) {
    /* BPSK and QPSK at 40 Msym/s and 20 dB, frame 256, with the word left out of 3, 6 and 4 frames in a row.
       A jump of one sector just before the first word after each gap is turned back by that word while the
       frame lock holds, and by the second one after it has ended. A jump a few frames after the last two
       gaps shows the frame lock regained. */
    static const int word[5] = {1, 2, 1, 2, 1};
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = frame_plan(k, k ? MCD_M_MOD_QPSK : MCD_M_MOD_BPSK, 70e6, 0.02);
      int sign = k ? -1 : 1;
      memset(&d, 0, sizeof(d));
      frame_omit(&d, FRAME_SHORT, 20, 3);
      frame_jump(&p[k], &d, FRAME_SHORT, 22, 156, 1);
      frame_omit(&d, FRAME_SHORT, 28, 6);
      frame_jump(&p[k], &d, FRAME_SHORT, 33, 156, sign);
      frame_jump(&p[k], &d, FRAME_SHORT, 38, 128, 1);
      frame_omit(&d, FRAME_SHORT, 44, 4);
      frame_jump(&p[k], &d, FRAME_SHORT, 47, 156, sign);
      frame_jump(&p[k], &d, FRAME_SHORT, 52, 128, 1);
      frame_signal(&p[k], &d, FRAME_SHORT);
      frame_turn_words(k, word, 5);
    }
    return frame_run_slips(p, 2, 57);
  }

  if (!strcmp(name, "sync_frame_regap")) {
    /* BPSK and QPSK at 40 Msym/s and 20 dB, frame 256. Four missing words end the frame lock, and the search
       then pairs the words of frames 22 and 24 at twice the trusted period. That frame lock turns nothing, so
       a jump of one sector just before word 22 is turned back only by the hit on word 26. A jump before word
       27 is turned back by word 28, which shows the new period held */
    static const int word[2] = {4, 2};
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = frame_plan(k, k ? MCD_M_MOD_QPSK : MCD_M_MOD_BPSK, 90e6, 0.02);
      int sign = k ? -1 : 1;
      memset(&d, 0, sizeof(d));
      frame_omit(&d, FRAME_SHORT, 18, SYNC_MISSES);
      frame_jump(&p[k], &d, FRAME_SHORT, 21, 156, sign);
      frame_omit(&d, FRAME_SHORT, 23, 1);
      frame_jump(&p[k], &d, FRAME_SHORT, 26, 128, 1);
      frame_signal(&p[k], &d, FRAME_SHORT);
      frame_turn_words(k, word, 2);
    }
    return frame_run_slips(p, 2, 31);
  }

  if (!strcmp(name, "sync_frame_jump")) {
    /* a jump of one sector after LOCK and one back eight frames later, each turned back by the next word,
       on QPSK at 40 Msym/s and 8PSK at 40 and 20 Msym/s, 20 dB, frame 256. A hitless step of 0.2% of Rs two
       frames before the first jump must keep the frame lock */
    static const int first[3] = {1, -1, 1};
    car_plan_t p[3];
    for (int k = 0; k < 3; k++) {
      p[k] = car_plan(k, k ? MCD_M_MOD_8PSK : MCD_M_MOD_QPSK, -100e6 + 100e6 * k, k == 1 ? -0.02 : 0.02, 20.0);
      p[k].cic_r = 2 << k;
      p[k].sps = k ? 2.5 : 5.0;
    }
    int64_t step_at = frame_sample(&p[2], 30 * FRAME_SHORT), end = 0;
    for (int k = 0; k < 3; k++) {
      int f = (int)(step_at * car_symrate(&p[k]) / MCD_M_FS) / FRAME_SHORT + 2;
      memset(&d, 0, sizeof(d));
      frame_jump(&p[k], &d, FRAME_SHORT, f, 128, first[k]);
      frame_jump(&p[k], &d, FRAME_SHORT, f + 8, 128, -first[k]);
      frame_signal(&p[k], &d, FRAME_SHORT);
      frame_lock_words(k, 1);
      int64_t last = frame_sample(&p[k], (int64_t)(f + 12) * FRAME_SHORT);
      if (last > end) end = last;
    }
    car_bringup(p, 3);
    op(OP_RUN_TO, 0, (uint32_t)step_at, 0);
    int chans[3] = {0, 1, 2};
    for (int k = 0; k < 3; k++) {
      double hz = p[k].freq_hz + FRAME_HITLESS * car_symrate(&p[k]);
      op(OP_WRITE, MCD_CH_FREQ(k), car_freq_word(hz), 0);
    }
    car_commit(chans, 3);
    car_run(end);
    channel_events(chans, 3, MCD_EVENT_SLIP);
    return 1;
  }

  if (!strcmp(name, "sync_frame_lock")) {
    /* BPSK, QPSK and 8PSK at 20 dB and a random carrier phase, T = 30, frames of 256 and 512: LOCK on the third
       word after the carrier lock, on the phase of the sent labels */
    static const int mod[4] = {MCD_M_MOD_BPSK, MCD_M_MOD_QPSK, MCD_M_MOD_8PSK, MCD_M_MOD_QPSK};
    car_plan_t p[4];
    for (int k = 0; k < 4; k++) {
      p[k] = car_plan(k, mod[k], -120e6 + 80e6 * k, k & 1 ? -0.03 : 0.03, 20.0);
      p[k].cic_r = k == 3 ? 8 : 4;
      p[k].sps = k & 1 ? 2.5 : 5.0;
      p[k].phase0 = 2.0 * M_PI * mcd_rng_uniform(&tb.rng);
      memset(&d, 0, sizeof(d));
      frame_signal(&p[k], &d, k < 2 ? FRAME_SHORT : FRAME_MID);
      frame_lock_words(k, 1);
    }
    car_bringup(p, 4);
    return car_run(frame_sample(&p[0], 10000));
  }
  if (!strcmp(name, "sync_frame_long")) {
    /* BPSK at 40 Msym/s and 20 dB, T = 32, frames of 65,535 symbols, the longest distance that pairs two finds,
       and of 65,536, which must never set LOCK. The first word after the carrier lock falls in frame 1, so LOCK
       comes with the word of frame 3, and the run ends at the LOCK bound plus 100 symbols */
    car_plan_t p[2];
    for (int k = 0; k < 2; k++) {
      p[k] = frame_plan(k, MCD_M_MOD_BPSK, 50e6, 0.02);
      p[k].sync_t = 32;
      memset(&d, 0, sizeof(d));
      frame_signal(&p[k], &d, FRAME_MAX + k);
    }
    frame_lock_words(0, 0);
    car.ch[1].never_lock = 1;
    car.ch[1].lock_limit = 0;
    car_bringup(p, 2);
    return car_run(frame_sample(&p[0], car.ch[0].lock_limit + 100));
  }
  if (!strcmp(name, "sync_frame_random")) {
    /* BPSK on seven channels at 20 Msym/s and 20 dB, T = 22 to 28, frame 256, random data and a random carrier
       phase. The word is left out of four frames in a row eight times, so the frame lock ends and the search
       runs on random data while LOCK is set. The LOCK bound assumes no false find, so no LOCK time is checked */
    car_plan_t p[FRAME_RANDOM_CHANNELS];
    for (int k = 0; k < FRAME_RANDOM_CHANNELS; k++) {
      p[k] = car_plan(k, MCD_M_MOD_BPSK, -150e6 + 50e6 * k, k & 1 ? -0.02 : 0.02, 20.0);
      p[k].cic_r = 8;
      p[k].sps = 2.5;
      p[k].power_db = FRAME_RANDOM_POWER;
      p[k].sync_t = FRAME_RANDOM_T_FIRST + k;
      p[k].phase0 = 2.0 * M_PI * mcd_rng_uniform(&tb.rng);
      memset(&d, 0, sizeof(d));
      for (int g = 0; g < MCD_M_MAX_STEPS; g++)
        frame_omit(&d, FRAME_SHORT, FRAME_RANDOM_FIRST + g * FRAME_RANDOM_GAP, SYNC_MISSES);
      frame_signal(&p[k], &d, FRAME_SHORT);
    }
    car_bringup(p, FRAME_RANDOM_CHANNELS);
    car_run(frame_sample(&p[0], (int64_t)FRAME_RANDOM_FRAMES * FRAME_SHORT));
    for (int k = 0; k < FRAME_RANDOM_CHANNELS; k++) op(OP_CHECK, MCD_CH_EVENT(k), 0, MCD_EVENT_SLIP);
    return 1;
  }
  car.active = 0;
  return 0;
}

/* symbol j of the delivered stream ends a word that was sent */
static int frame_word_end(const frame_ch_t *f, int64_t lag, int j) {
  int64_t sent = j + lag;
  if (sent < FRAME_WORD_END || sent % f->frame != FRAME_WORD_END) return 0;
  for (int k = 0; k < f->layout.num_omits; k++)
    if (sent - FRAME_WORD_END >= f->layout.omit_from[k] && sent - FRAME_WORD_END < f->layout.omit_to[k]) return 0;
  return 1;
}

/* the n-th sent word that ends after symbol j, or -1 */
static int frame_next_word(const frame_ch_t *f, int64_t lag, int j, int n, int limit) {
  for (int k = j + 1; k < limit; k++)
    if (frame_word_end(f, lag, k) && --n == 0) return k;
  return -1;
}

/* decision errors that noise exceeds with a probability below FRAME_NOISE_TAIL */
static int frame_noise_errors(int mod, double esn0, int n) {
  double mean = n * car_ser_theory(mod, esn0), term = exp(-mean), tail = 1.0 - term;
  int k = 0;
  while (tail > FRAME_NOISE_TAIL) {
    k++;
    term *= mean / k;
    tail -= term;
  }
  return k;
}

/* rotation under which a window of labels, newest first, matches the word in most entries */
static int frame_best(const car_ch_t *cc, const int *label, int *count) {
  int order = 1 << mcd_bits_per_symbol(cc->mod), best = 0;
  *count = -1;
  for (int r = 0; r < order; r++) {
    int match = 0;
    for (int e = 0; e < 32; e++)
      match += car_k_of_label[cc->mod][label[e]] == (r + (int)((cc->sync >> e) & 1) * order / 2) % order;
    if (match > *count) {
      *count = match;
      best = r;
    }
  }
  return best;
}

/* the same for the window of sent labels ending at symbol j */
static int frame_sent_best(const car_ch_t *cc, int64_t lag, int j, int *count) {
  int label[32];
  for (int e = 0; e < 32; e++) {
    label[e] = mcd_gen_label(tb.gen, cc->gen, j - e + lag);
    if (label[e] < 0) return -1;
  }
  return frame_best(cc, label, count);
}

/* the third word after the carrier lock at symbol rise, if the decisions from rise to its end reach T only at
   the ends of the three words and no planted copy was sent before it, or else -1. Only then do the rules of
   the mcd_car specification give LOCK a place */
static int frame_alone(int ch, const chan_t *c, const car_ch_t *cc, const frame_ch_t *f, int64_t lag, int rise) {
  int w1 = frame_next_word(f, lag, rise - 1, 1, c->nbeats);
  int w3 = w1 < 0 ? -1 : frame_next_word(f, lag, w1, 2, c->nbeats);
  int planted = f->layout.plant_pos && w3 + lag >= f->layout.plant_from + f->layout.plant_pos;
  if (w3 < 0 || rise < FRAME_WORD_END || planted) {
    printf("channel %d: carrier lock at symbol %d, the third word after it ends at %d, outside the run or past the "
           "first planted copy\n", ch, rise, w3);
    return -1;
  }
  int label[32], count, finds = 0, others = 0;
  for (int j = rise; j <= w3; j++) {
    for (int e = 0; e < 32; e++) label[e] = car_decided(c->beat_data[j - e], cc->mod);
    frame_best(cc, label, &count);
    if (count < cc->sync_t) continue;
    if (frame_word_end(f, lag, j))
      finds++;
    else
      others++;
  }
  printf("channel %d: from the carrier lock at symbol %d to the third word after it at %d the decisions reach T in "
         "%d of the 3 word windows and in %d other windows\n",
         ch, rise, w3, finds, others);
  return finds == 3 && others == 0 ? w3 : -1;
}

/* windows after LOCK in which the sent labels reach T under a wrong rotation, by kind */
static int frame_stimulus(int ch, const chan_t *c, const car_ch_t *cc, const frame_ch_t *f, int lock_at, int64_t lag) {
  char msg[256];
  int ok = 1, planted = 0, sent_planted = 0, early = 0, late = 0, other = 0;
  for (int j = lock_at + FRAME_WORD_END; j < c->nbeats; j++) {
    int64_t sent = j + lag, pos = sent % f->frame;
    int is_plant = f->layout.plant_pos && pos == f->layout.plant_pos + FRAME_WORD_END &&
                   sent - FRAME_WORD_END >= f->layout.plant_from && sent - FRAME_WORD_END < f->layout.plant_to;
    sent_planted += is_plant;
    int count, r = frame_sent_best(cc, lag, j, &count);
    if (r <= 0 || count < cc->sync_t) continue;
    if (is_plant)
      planted++;
    else if (pos < FRAME_WORD_END)
      early++;
    else if (pos < 2 * FRAME_WORD_END + 1)
      late++;
    else
      other++;
  }
  printf("channel %d: after LOCK the sent labels reach T = %d under a wrong rotation in %d planted copies (of %d), "
         "%d windows ending inside a word, %d starting inside one and %d windows of random data\n",
         ch, cc->sync_t, planted, sent_planted, early, late, other);
  if (planted < sent_planted) {
    snprintf(msg, sizeof(msg), "channel %d: %d of %d planted copies sent", ch, planted, sent_planted);
    ok = car_fail(msg);
  }
  if (f->layout.plant_pos && sent_planted == 0) {
    snprintf(msg, sizeof(msg), "channel %d: no planted copy after LOCK", ch);
    ok = car_fail(msg);
  }
  if (f->early_words && early == 0) {
    snprintf(msg, sizeof(msg), "channel %d: no early copy of the word after LOCK, the case is not covered", ch);
    ok = car_fail(msg);
  }
  return ok;
}

/* the decisions after LOCK against the sent labels, which turn at each jump and back after its word, and the
   slip flags on exactly those words */
static int frame_check(int ch, const chan_t *c, const car_ch_t *cc, int lock_at, int64_t lag,
                       const unsigned char *carlock) {
  const frame_ch_t *f = &frame_ch[ch];
  char msg[320];
  int ok = 1, order = 1 << mcd_bits_per_symbol(cc->mod);
  if (!f->used || cc->never_lock) return 1;
  int rise = 0;
  while (rise < c->nbeats && !carlock[rise]) rise++;
  int alone = f->lock_alone ? frame_alone(ch, c, cc, f, lag, rise) : -1;
  if (lock_at < 0 && f->lock_alone && alone < 0 && !f->lock_third) {
    printf("channel %d: no LOCK, and none required, so no decision was delivered with LOCK set\n", ch);
    return 1;
  }
  if (lock_at < 0 && alone >= 0) {
    snprintf(msg, sizeof(msg), "channel %d: no LOCK, expected at symbol %d after three words alone since the carrier "
             "lock", ch, alone + 1);
    return car_fail(msg);
  }
  if (lock_at < 0) {
    snprintf(msg, sizeof(msg), "channel %d: no LOCK, so the decisions cannot be checked", ch);
    return car_fail(msg);
  }

  /* LOCK rise against the words after the carrier lock */
  int w1 = frame_next_word(f, lag, rise - 1, 1, c->nbeats);
  int w2 = w1 < 0 ? -1 : frame_next_word(f, lag, w1, 1, c->nbeats);
  int w3 = w2 < 0 ? -1 : frame_next_word(f, lag, w2, 1, c->nbeats);
  printf("channel %d: carrier lock at symbol %d, words end at %d, %d and %d after it, LOCK at %d\n", ch, rise, w1, w2,
         w3, lock_at);
  if (f->lock_third && !f->lock_alone && (w3 < 0 || lock_at != w3 + 1)) {
    snprintf(msg, sizeof(msg),
             "channel %d: LOCK at symbol %d, expected on the symbol after the third word after the carrier lock at %d "
             "(words end at %d, %d and %d)",
             ch, lock_at, rise, w1, w2, w3);
    ok = car_fail(msg);
  }
  if (f->lock_third && f->lock_alone && alone < 0)
    printf("channel %d: another window reached T before the third word, so LOCK is held only to its bound\n", ch);
  if (alone >= 0 && lock_at != alone + 1) {
    snprintf(msg, sizeof(msg),
             "channel %d: LOCK at symbol %d, expected at %d after three words alone since the carrier lock", ch,
             lock_at, alone + 1);
    ok = car_fail(msg);
  }

  /* each jump and the word that turns it back */
  int at[MCD_M_MAX_STEPS], fix[MCD_M_MAX_STEPS];
  for (int k = 0; k < f->num_jumps; k++) {
    at[k] = car_symbol_of(cc, lag, f->jump_sample[k]);
    fix[k] = frame_next_word(f, lag, at[k] + FRAME_WORD_END + FRAME_SETTLE, f->jump_word[k], c->nbeats);
    printf("channel %d: jump of %d sectors at symbol %d, turned back by word %d after it, ending at %d\n", ch,
           f->jump_sectors[k], at[k], f->jump_word[k], fix[k]);
    if (at[k] <= lock_at || fix[k] < 0) {
      snprintf(msg, sizeof(msg), "channel %d: jump at symbol %d not between LOCK at %d and the word that turns it back",
               ch, at[k], lock_at);
      ok = car_fail(msg);
      fix[k] = at[k];
    }
  }

  /* every decision after LOCK */
  int wrong = 0, checked = 0, first_wrong = -1, first_sent = 0, first_got = 0, first_rot = 0;
  for (int j = lock_at; j < c->nbeats; j++) {
    int rot = 0, near = 0;
    for (int k = 0; k < f->num_jumps; k++) {
      if (j >= at[k] && j <= fix[k]) rot += f->jump_sectors[k];
      near |= abs(j - at[k]) <= FRAME_SETTLE;
    }
    int tx = mcd_gen_label(tb.gen, cc->gen, j + lag);
    if (near || tx < 0) continue;
    rot = (rot % order + order) % order;
    checked++;
    int got = car_decided(c->beat_data[j], cc->mod);
    if (got != car_rotate(cc->mod, tx, rot)) {
      if (first_wrong < 0) {
        first_wrong = j;
        first_sent = tx;
        first_got = got;
        first_rot = rot;
      }
      wrong++;
    }
  }
  int allowed = frame_noise_errors(cc->mod, cc->esn0, checked);
  printf("channel %d: %d decisions from LOCK checked against the sent labels, %d wrong (at most %d), the first at "
         "symbol %d\n",
         ch, checked, wrong, allowed, first_wrong);
  if (wrong > allowed) {
    snprintf(msg, sizeof(msg),
             "channel %d: %d decisions after LOCK at symbol %d off the sent labels (at most %d), the first at symbol %d: "
             "label %d decided, label %d sent under rotation %d",
             ch, wrong, lock_at, allowed, first_wrong, first_got, first_sent, first_rot);
    ok = car_fail(msg);
  }

  /* slip flags on the turning words only */
  int flagged = 0, matched = 0;
  for (int j = 0; j < c->nbeats; j++) {
    if (!CAR_SLIPPED(c, j)) continue;
    flagged++;
    for (int k = 0; k < f->num_jumps; k++) matched += j == fix[k];
    printf("channel %d: slip flag at symbol %d\n", ch, j);
  }
  if (flagged != f->num_jumps || matched != f->num_jumps) {
    snprintf(msg, sizeof(msg), "channel %d: %d symbols with the slip flag, %d of them on the %d words that turn a jump "
             "back", ch, flagged, matched, f->num_jumps);
    ok = car_fail(msg);
  }
  ok &= frame_stimulus(ch, c, cc, f, lock_at, lag);
  return ok;
}

/* commits that meet a restart or a symbol boundary */

#define RACE_ROUNDS 10
#define RACE_CH 1
#define RACE_SLOW_CH 6
#define RACE_HOLD_SYMBOLS 20
#define RACE_HOLD_MARGIN 300
#define RACE_GATED_MARGIN 100

/* The restart decision follows the drain of the full FIFO to half, which takes longer when the slow channel
   has a symbol waiting. The hold therefore starts after its second symbol and ends before its third, and a
   COMMIT written 59 cycles after the release then starts its request 11 cycles before the restart point. */
#define RACE_FILL 4000
#define RACE_FIRST_WAIT 59
#define RACE_EARLY 11
#define RACE_LATE 2
#define RACE_AFTER_SYMBOLS 100
#define RACE_ROUND_SAMPLES 30000
#define FLUSH_COMMITS 80
#define FLUSH_CHANNELS 2
#define FLUSH_COMMIT_SPREAD 400
#define FLUSH_PAUSE 1500
#define FLUSH_TAIL 20000
#define FLUSH_MIN_PHASES 8

typedef struct {
  int cic_r;
  uint32_t sps_q16;
  double freq_mhz;
} race_set_t;

/* R 44 and 11 at 2.3 samples per symbol, R 5 at 2.25 and R 2 at 5.0, each pair 12 MHz apart */
static const race_set_t race_sets[4] = {
    {44, 150733u, 50.0},
    {11, 150733u, 62.0},
    {5, 147456u, -100.0},
    {2, 327680u, -88.0},
};

static struct {
  int rounds;
  int from[RACE_ROUNDS];
  int to[RACE_ROUNDS];
  int aim[RACE_ROUNDS];
  int flush_test;
  int flush_ch[FLUSH_CHANNELS];
} race;

static plan_t race_plan(int ch, const race_set_t *set) {
  plan_t p = {ch, MCD_M_MOD_QPSK, set->cic_r, 0, set->sps_q16, 20, 0, 0, freq_word(set->freq_mhz), -16.0, 300.0};
  return p;
}

/* a channel brought up again after a reset keeps the carrier added for it in the first round */
static void race_bringup(const plan_t *p, int n, uint32_t fill) {
  for (int k = 0; k < n; k++) write_plan(&p[k]);
  bringup_commit(p, n, fill);
}

/* a request from a - 11 to a - 2 is decided before the restart strobe and placed after it */
static void race_round(int round, const plan_t *slow) {
  const race_set_t *from = &race_sets[race.from[round]], *to = &race_sets[race.to[round]];
  plan_t p[2] = {race_plan(RACE_CH, from), *slow};
  plan_t next = race_plan(RACE_CH, to);
  race_bringup(p, 2, RACE_FILL);

  /* hold until gated */
  op(OP_HOLD_OUTPUT, 0, 1, 0);
  op(OP_RUN, 0, (uint32_t)(RACE_HOLD_SYMBOLS * plan_ns(&p[0])) + RACE_HOLD_MARGIN, 0);
  op(OP_CHECK, MCD_CH_STATUS(RACE_CH), MCD_STATUS_GATED, MCD_STATUS_GATED);
  op(OP_WRITE, MCD_CH_FREQ(RACE_CH), next.freq, 0);
  op(OP_WRITE, MCD_CH_DECIM(RACE_CH), MCD_DECIM_VAL(next.cic_r, next.hb, next.sps_q16), 0);
  op(OP_RUN, 0, RACE_GATED_MARGIN, 0);

  /* release and race */
  op(OP_HOLD_OUTPUT, 0, 0, 0);
  op(OP_WAIT, 0, (uint32_t)(RACE_FIRST_WAIT + round), 0);
  op(OP_WRITE, MCD_COMMIT, 1u << RACE_CH, 0);
  op(OP_WAIT, 0, 120, 0);
  op(OP_READ_CMT, RACE_CH, 0, 0);
  op(OP_POLL_BUSY, RACE_CH, POLL_LIMIT, 0);
  op(OP_RUN, 0, (uint32_t)(RACE_AFTER_SYMBOLS * plan_ns(&next)), 0);
  op(OP_DRAIN, 0, 4000, 0);
}

static int build_race_test(const char *name) {
  if (!strcmp(name, "restart_commit_race")) {
    plan_t slow = {RACE_SLOW_CH, MCD_M_MOD_QPSK, 64, 4, 256000u, 20, 0, 0, freq_word(150.0), -16.0, 300.0};
    plan_t wide = race_plan(RACE_CH, &race_sets[0]), fast = race_plan(RACE_CH, &race_sets[2]);
    add_signal(&wide);
    add_signal(&fast);
    add_signal(&slow);
    tb.expect_restart = 1;
    tb.restart_mask = 1u << RACE_CH;
    tb.all_final = 1;
    tb.input_limit = RACE_ROUNDS * RACE_ROUND_SAMPLES;
    race.rounds = RACE_ROUNDS;

    /* 44 to 11, 11 to 44, 5 to 2 and 2 to 5 in turn */
    for (int k = 0; k < RACE_ROUNDS; k++) {
      int pair = (k >> 1) & 1, back = k & 1;
      race.from[k] = 2 * pair + back;
      race.to[k] = 2 * pair + !back;
      race.aim[k] = k - RACE_EARLY;
      if (k) {
        op(OP_RESET, 0, 7, 0);
        session_preamble();
      }
      race_round(k, &slow);
      if (k + 1 < RACE_ROUNDS) {
        op(OP_REPORT, RACE_CH, 0, 0);
        op(OP_REPORT, RACE_SLOW_CH, 0, 0);
      }
    }
    return 1;
  }
  if (!strcmp(name, "flush_commits_random")) {
    /* two QPSK channels at R 5 and 2.25 samples per symbol, the second with frozen taps, each retuned by
       another FREQ 80 times at random cycles */
    plan_t p[FLUSH_CHANNELS] = {
        {1, MCD_M_MOD_QPSK, 5, 0, 147456u, 20, 0, 0, freq_word(60.0), -16.0, 300.0},
        {2, MCD_M_MOD_QPSK, 5, 0, 147456u, 20, 0, 0, freq_word(-90.0), -16.0, 300.0},
    };
    race.flush_test = 1;
    tb.input_limit = 400000;
    op(OP_WRITE, MCD_CH_EQ(p[1].ch), MCD_EQ_VAL(10, 10, 1), 0);
    bringup_ops(p, FLUSH_CHANNELS, 20000);
    for (int j = 0; j < FLUSH_CHANNELS; j++) race.flush_ch[j] = p[j].ch;
    for (int k = 0; k < FLUSH_COMMITS; k++) {
      /* 2% to 8% of the symbol rate on alternate sides of the carrier, so every step flushes */
      for (int j = 0; j < FLUSH_CHANNELS; j++) {
        double step = (0.02 + 0.06 * mcd_rng_uniform(&tb.rng)) * (k & 1 ? -1.0 : 1.0);
        op(OP_WRITE, MCD_CH_FREQ(p[j].ch), p[j].freq + plan_step(&p[j], step), 0);
      }
      for (int j = 0; j < FLUSH_CHANNELS; j++) {
        op(OP_WAIT, 0, mcd_rng_below(&tb.rng, FLUSH_COMMIT_SPREAD), 0);
        op(OP_WRITE, MCD_COMMIT, 1u << p[j].ch, 0);
      }
      op(OP_WAIT, 0, 120, 0);
      for (int j = 0; j < FLUSH_CHANNELS; j++) op(OP_READ_CMT, (uint32_t)p[j].ch, 0, 0);
      for (int j = 0; j < FLUSH_CHANNELS; j++) op(OP_POLL_BUSY, (uint32_t)p[j].ch, POLL_LIMIT, 0);
      op(OP_WAIT, 0, mcd_rng_below(&tb.rng, FLUSH_PAUSE), 0);
    }
    op(OP_RUN, 0, FLUSH_TAIL, 0);
    op(OP_DRAIN, 0, 4000, 0);
    for (int j = 0; j < FLUSH_CHANNELS; j++) op(OP_CHECK_ADM, (uint32_t)p[j].ch, 0, 0);
    return 1;
  }
  return 0;
}

/* every request of restart_commit_race started inside the race window of its own round */
static int race_round_figures(void) {
  char msg[256];
  int ok = 1;
  if (tb.cur + 1 < race.rounds) {
    snprintf(msg, sizeof(msg), "restart_commit_race: %d of %d rounds ran", tb.cur + 1, race.rounds);
    set_fail(msg);
    return 0;
  }
  for (int k = 0; k < race.rounds; k++) {
    const session_t *s = &tb.sess[k];
    const chan_t *c = &s->ch[RACE_CH];
    const race_set_t *from = &race_sets[race.from[k]], *to = &race_sets[race.to[k]];
    if (c->rst_idx <= 0 || c->rst_idx >= s->n || c->nreq < 2 || c->num_events < 2) {
      snprintf(msg, sizeof(msg), "restart_commit_race: round %d has no restart or no commit after it", k);
      set_fail(msg);
      ok = 0;
      continue;
    }
    int64_t a = s->cycle[c->rst_idx], start = c->req[1].start;
    if (c->overflows) {
      /* the report has failed the round, and RST_IDX holds the restart after the overflow */
      printf("round %d: R %d to %d, %d items dropped by the elastic buffer, restart of the race not known\n", k,
             from->cic_r, to->cic_r, c->overflows);
      continue;
    }
    printf("round %d: R %d to %d, request started in a %+lld (aimed at a %+d), commit point %lld samples after the "
           "restart point\n",
           k, from->cic_r, to->cic_r, (long long)(start - a), race.aim[k], (long long)(c->ev[1].idx - c->rst_idx));
    if (start - a < -RACE_EARLY || start - a > -RACE_LATE) {
      snprintf(msg, sizeof(msg), "restart_commit_race: round %d request started in a %+lld, outside a - %d to a - %d",
               k, (long long)(start - a), RACE_EARLY, RACE_LATE);
      set_fail(msg);
      ok = 0;
    }
  }
  return ok;
}

/* every commit of flush_commits_random flushed, and the commit points spread over the symbol period */
static int race_flush_figures(void) {
  const session_t *s = &tb.sess[tb.cur];
  char msg[256];
  int ok = 1;
  for (int j = 0; j < FLUSH_CHANNELS; j++) {
    const chan_t *c = &s->ch[race.flush_ch[j]];
    int flushed = 0, phases = 0, seen[64] = {0};
    for (int e = 1; e < c->num_events; e++) {
      flushed += c->ev[e].commit_kind == MCD_M_COMMIT_FLUSH;
      int last = -1;
      for (int m = 0; m < c->nemit && c->emit[m] < c->ev[e].idx; m++) last = m;
      if (last < 0) continue;
      int64_t phase = c->ev[e].idx - c->emit[last];
      if (phase >= 0 && phase < 64 && !seen[phase]++) phases++;
    }
    printf("channel %d: %d flushing commits of %d, commit points at %d distinct samples after a symbol\n",
           race.flush_ch[j], flushed, FLUSH_COMMITS, phases);
    if (flushed != FLUSH_COMMITS || c->num_events != FLUSH_COMMITS + 1 || phases < FLUSH_MIN_PHASES) {
      snprintf(msg, sizeof(msg), "flush_commits_random: channel %d has %d flushing commits of %d and %d distinct "
               "commit phases (at least %d)", race.flush_ch[j], flushed, FLUSH_COMMITS, phases, FLUSH_MIN_PHASES);
      set_fail(msg);
      ok = 0;
    }
  }
  return ok;
}

static int race_figures(void) {
  if (race.rounds) return race_round_figures();
  if (race.flush_test) return race_flush_figures();
  return 1;
}

/* repeated acquisitions of the same channels */

#define REACQ_CHANNELS 4
#define REACQ_SESSIONS 2
#define REACQ_SESSION_SAMPLES 1050000
#define REACQ_STALL 1000
#define REACQ_STALL_GUARD 3000
#define REACQ_RESTART_SETTLE 3000
#define REACQ_MAX_GAPS 4
#define REACQ_MAX_EVENTS 128
#define REACQ_MAX_CAUSES 64
#define REACQ_LAG_SPAN 80
#define REACQ_FIT 800
#define REACQ_TURN_WINDOW 64
#define REACQ_SER_WINDOW 800
#define REACQ_OFF_EDGE 16
#define REACQ_OFF_DROP 1279

enum { REACQ_COMMIT, REACQ_RESTART, REACQ_GAP };

typedef struct {
  int mod;
  int cic_r;
  double sps;
  int sync_en;
  int sync_t;
  double carrier_hz;
  double esn0;
  double pullin;
  int bound;
  int noise_acq;
  int last_check;
} reacq_set_t;

/* LOCK bound: the carrier lock bound plus the frames of 256 symbols that take the word to LOCK at T.
   noise_acq is the length of an acquisition on noise, last_check the third lock check. */
static const reacq_set_t reacq_sets[REACQ_CHANNELS] = {
    {MCD_M_MOD_BPSK, 4, 2.5, 1, 28, -150e6, 1.25, 0.10, 4000 + 10 * 256, 2304, 4100},
    {MCD_M_MOD_QPSK, 5, 2.25, 1, 22, -60e6, 6.25, 0.10, 4000 + 3 * 256, 2304, 4100},
    {MCD_M_MOD_8PSK, 4, 5.0, 1, 22, 40e6, 12.25, 0.095, 4700 + 3 * 256, 2816, 8196},
    {MCD_M_MOD_8PSK, 8, 2.5, 0, 0, 130e6, 12.25, 0.095, 4700, 2816, 8196},
};

static const char *const reacq_cause_name[3] = {"a flushing retune", "a restart after the output overflow",
                                                 "the return of the carrier"};

typedef struct {
  int64_t sample;
  int kind;
  int ch;
  uint32_t freq;
} reacq_event_t;

static struct {
  int active;
  int ngaps[REACQ_CHANNELS];
  int64_t gap_off[REACQ_CHANNELS][REACQ_MAX_GAPS];
  int64_t gap_on[REACQ_CHANNELS][REACQ_MAX_GAPS];
  int acquisitions[3];
  int judged[3];
  int cut[3];
  int latest[REACQ_CHANNELS];
  int internal[REACQ_CHANNELS];
  double worst_ser[REACQ_CHANNELS];
} reacq;

static double reacq_sps_in(const reacq_set_t *set) { return set->cic_r * set->sps; }

/* a new offset inside the pull-in range, at least 2% of Rs from the last, so that every retune flushes */
static double reacq_offset(const reacq_set_t *set, double last) {
  double off;
  do off = (2.0 * mcd_rng_uniform(&tb.rng) - 1.0) * set->pullin;
  while (fabs(off - last) < 0.02);
  return off;
}

static uint32_t reacq_freq(const reacq_set_t *set, double carrier, double off) {
  return car_freq_word(carrier - off * MCD_M_FS / reacq_sps_in(set));
}

static int reacq_event_order(const void *a, const void *b) {
  const reacq_event_t *x = (const reacq_event_t *)a, *y = (const reacq_event_t *)b;
  return x->sample < y->sample ? -1 : x->sample > y->sample ? 1 : x->ch - y->ch;
}

/* causes of one channel in one session, in samples of the session: retunes, the stall and at most one gap */
static int reacq_schedule(int ch, int64_t stall, int64_t first_gen, double carrier, double *off,
                          reacq_event_t *ev, int n) {
  const reacq_set_t *set = &reacq_sets[ch];
  const double sym = reacq_sps_in(set);
  const int64_t end = REACQ_SESSION_SAMPLES;
  int64_t t = 0;
  int kind = REACQ_COMMIT, stalled = 0, gapped = 0;
  while (n < REACQ_MAX_EVENTS) {
    int64_t base = t + (kind == REACQ_GAP ? (int64_t)(set->noise_acq * sym) : 0);
    int gap = !gapped && reacq.ngaps[ch] < REACQ_MAX_GAPS && mcd_rng_uniform(&tb.rng) < 0.4;
    int64_t next, on = 0, reach;
    if (gap) {
      next = base + (int64_t)(set->bound * (0.25 + mcd_rng_uniform(&tb.rng)) * sym);
      on = next + (int64_t)((1300 + mcd_rng_below(&tb.rng, 1300)) * sym);
      reach = on + (int64_t)((set->noise_acq + set->bound) * sym);
    } else {
      next = base + (int64_t)((set->bound + 200 + mcd_rng_below(&tb.rng, 1200)) * sym);
      reach = next;
    }

    /* the stall cuts the acquisition wherever it has got to */
    if (!stalled && reach >= stall - REACQ_STALL_GUARD) {
      stalled = 1;
      kind = REACQ_RESTART;
      t = stall + REACQ_STALL + REACQ_RESTART_SETTLE;
      continue;
    }
    if (reach + (int64_t)((set->noise_acq + set->bound + 300) * sym) > end) break;
    if (gap) {
      int g = reacq.ngaps[ch]++;
      reacq.gap_off[ch][g] = first_gen + next;
      reacq.gap_on[ch][g] = first_gen + on;
      gapped = 1;
      kind = REACQ_GAP;
      t = on;
      continue;
    }
    *off = reacq_offset(set, *off);
    ev[n].sample = next;
    ev[n].kind = REACQ_COMMIT;
    ev[n].ch = ch;
    ev[n].freq = reacq_freq(set, carrier, *off);
    n++;
    kind = REACQ_COMMIT;
    t = next;
  }
  return n;
}

static int build_reacq_test(const char *name) {
  if (strcmp(name, "reacquire_sync")) return 0;
  memset(&reacq, 0, sizeof(reacq));
  reacq.active = 1;
  tb.expect_restart = 1;
  tb.restart_mask = (1u << REACQ_CHANNELS) - 1;
  tb.all_final = 1;
  tb.input_limit = (int64_t)REACQ_SESSIONS * REACQ_SESSION_SAMPLES;

  car_plan_t p[REACQ_CHANNELS];
  double carrier[REACQ_CHANNELS], off[REACQ_CHANNELS];
  int chans[REACQ_CHANNELS];
  static reacq_event_t ev[REACQ_SESSIONS][REACQ_MAX_EVENTS];
  int nev[REACQ_SESSIONS];
  uint32_t bring[REACQ_SESSIONS][REACQ_CHANNELS];
  for (int k = 0; k < REACQ_CHANNELS; k++) {
    chans[k] = k;
    carrier[k] = (int32_t)car_freq_word(reacq_sets[k].carrier_hz) / 4294967296.0 * MCD_M_FS;
    off[k] = 0.0;
  }

  /* the whole schedule first, because the gaps belong to the carriers */
  for (int si = 0; si < REACQ_SESSIONS; si++) {
    int64_t stall = (int64_t)((0.35 + 0.3 * mcd_rng_uniform(&tb.rng)) * REACQ_SESSION_SAMPLES);
    nev[si] = 0;
    ev[si][nev[si]++] = (reacq_event_t){stall, REACQ_RESTART, -1, 0};
    for (int k = 0; k < REACQ_CHANNELS; k++) {
      off[k] = reacq_offset(&reacq_sets[k], off[k]);
      bring[si][k] = reacq_freq(&reacq_sets[k], carrier[k], off[k]);
      nev[si] = reacq_schedule(k, stall, (int64_t)si * REACQ_SESSION_SAMPLES, carrier[k], &off[k], ev[si], nev[si]);
    }
    qsort(ev[si], (size_t)nev[si], sizeof(reacq_event_t), reacq_event_order);
  }
  for (int k = 0; k < REACQ_CHANNELS; k++) {
    const reacq_set_t *set = &reacq_sets[k];
    p[k] = car_plan(k, set->mod, reacq_sets[k].carrier_hz, 0.0, set->esn0);
    p[k].cic_r = set->cic_r;
    p[k].sps = set->sps;
    p[k].sync_en = set->sync_en;
    p[k].sync_t = set->sync_t;
    p[k].phase0 = 2.0 * M_PI * mcd_rng_uniform(&tb.rng);
    mcd_gen_ch_t d;
    memset(&d, 0, sizeof(d));
    d.num_gates = 2 * reacq.ngaps[k];
    for (int g = 0; g < reacq.ngaps[k]; g++) {
      d.gate_idx[2 * g] = reacq.gap_off[k][g];
      d.gate_idx[2 * g + 1] = reacq.gap_on[k][g];
      printf("channel %d: carrier off from sample %lld to %lld of the band\n", k, (long long)reacq.gap_off[k][g],
             (long long)reacq.gap_on[k][g]);
    }
    car_signal(&p[k], &d);
    tb.sess[tb.cur].ch[k].expect_symbols = 1;
  }

  for (int si = 0; si < REACQ_SESSIONS; si++) {
    if (si) {
      op(OP_RESET, 0, 7, 0);
      session_preamble();
    }
    for (int k = 0; k < REACQ_CHANNELS; k++) car_regs(&p[k], bring[si][k], p[k].rolloff);
    car_commit(chans, REACQ_CHANNELS);
    for (int e = 0; e < nev[si]; e++) {
      op(OP_RUN_TO, 0, (uint32_t)ev[si][e].sample, 0);
      if (ev[si][e].kind == REACQ_RESTART) {
        stall_ops(chans, REACQ_CHANNELS, REACQ_STALL);
        continue;
      }
      op(OP_WRITE, MCD_CH_FREQ(ev[si][e].ch), ev[si][e].freq, 0);
      car_commit(&ev[si][e].ch, 1);
    }
    op(OP_RUN_TO, 0, REACQ_SESSION_SAMPLES, 0);
    op(OP_DRAIN, 0, 4000, 0);
    if (si + 1 < REACQ_SESSIONS)
      for (int k = 0; k < REACQ_CHANNELS; k++) op(OP_REPORT, (uint32_t)k, 0, 0);
  }
  return 1;
}

typedef struct {
  int beat;
  int kind;
  int on;
  int gap;
} reacq_cause_t;

typedef struct {
  int si;
  int ch;
  const session_t *s;
  const chan_t *c;
  const car_ch_t *cc;
  const reacq_set_t *set;
  double limit;
} reacq_ctx_t;

static int64_t reacq_emit(const chan_t *c, int j) {
  int m = left_index(c, j);
  return m >= 0 && m < c->nemit ? c->emit[m] : -1;
}

static int reacq_started(const chan_t *c, int j) {
  int m = left_index(c, j);
  return m >= 0 && m < c->nemit && (c->emit_lock[m] & EMIT_START);
}

/* first delivered symbol made from the session sample n or a later one */
static int reacq_beat_at(const chan_t *c, int64_t n) {
  for (int j = 0; j < c->nbeats; j++)
    if (reacq_emit(c, j) >= n) return j;
  return c->nbeats;
}

/* the symbol sent last before the delivered symbol j was made, less j, bounds the lag from above */
static int64_t reacq_lag_top(const reacq_ctx_t *x, int j) {
  double u = ((double)(reacq_emit(x->c, j) + x->s->gen_first) - x->cc->delay) * (1.0 + x->cc->ppm * 1e-6) /
             x->cc->sps_in;
  return (int64_t)floor(u) - j + 2;
}

/* carrier offset in Rs under the committed set of the delivered symbol j */
static double reacq_offset_at(const reacq_ctx_t *x, int j) {
  int64_t n = reacq_emit(x->c, j);
  const event_t *last = NULL;
  for (int e = 0; e < x->c->num_events; e++)
    if (x->c->ev[e].idx <= n) last = &x->c->ev[e];
  if (!last) return 0.0;
  double carrier = (int32_t)car_freq_word(x->set->carrier_hz) / 4294967296.0 * MCD_M_FS;
  double tuned = (int32_t)last->cfg.freq / 4294967296.0 * MCD_M_FS;
  return (carrier - tuned) * reacq_sps_in(x->set) / MCD_M_FS;
}

static int reacq_fail(const reacq_ctx_t *x, const reacq_cause_t *cause, int from, const char *what) {
  char msg[512];
  snprintf(msg, sizeof(msg), "seed %llu test %s session %d channel %d: %s, in the acquisition started by %s at symbol %d "
           "(offset %+.2f%% of Rs)", (unsigned long long)tb.seed, tb.test, x->si, x->ch, what,
           reacq_cause_name[cause->kind], from, 100.0 * reacq_offset_at(x, from));
  return car_fail(msg);
}

/* decisions of one run of LOCK against the sent symbols: one lag and rotation fitted on its start, rotation zero
   with the word on, the same rotation in every short window and the symbol error rate in every long one */
static int reacq_decisions(const reacq_ctx_t *x, const reacq_cause_t *cause, int from, int a, int b, int64_t *lag) {
  char what[320];
  int64_t top = reacq_lag_top(x, a), l;
  int rot, r, ok = 1;
  double ser;
  if (!car_fit(x->c, x->cc, a, a + REACQ_FIT < b ? a + REACQ_FIT : b, top - REACQ_LAG_SPAN, top, lag, &rot, &ser)) {
    snprintf(what, sizeof(what), "no sent symbols for the decisions with LOCK set from symbol %d", a - from);
    return reacq_fail(x, cause, from, what);
  }
  if (x->set->sync_en && rot != 0) {
    snprintf(what, sizeof(what), "LOCK set on decisions turned by %d of %d sectors from symbol %d of the acquisition",
             rot, 1 << mcd_bits_per_symbol(x->set->mod), a - from);
    ok = reacq_fail(x, cause, from, what);
  }

  for (int w = a; ok && w + REACQ_TURN_WINDOW / 2 <= b; w += REACQ_TURN_WINDOW) {
    int end = w + REACQ_TURN_WINDOW < b ? w + REACQ_TURN_WINDOW : b;
    if (!car_fit(x->c, x->cc, w, end, *lag, *lag, &l, &r, &ser) || r == rot) continue;
    snprintf(what, sizeof(what), "decisions turned by %d sectors with LOCK set from symbol %d of the acquisition "
             "(symbol error rate %.3f there)", (r - rot + 8) % 8, w - from, ser);
    ok = reacq_fail(x, cause, from, what);
  }

  /* a run shorter than one long window is judged on its turns alone, because noise spreads its error rate too far */
  for (int w = a; ok && w + REACQ_SER_WINDOW <= b; w += REACQ_SER_WINDOW) {
    int end = w + 2 * REACQ_SER_WINDOW <= b ? w + REACQ_SER_WINDOW : b, wrong = 0, tested = 0, first = -1;
    for (int j = w; j < end; j++) {
      int tx = mcd_gen_label(tb.gen, x->cc->gen, j + *lag);
      if (tx < 0) continue;
      tested++;
      if (car_decided(x->c->beat_data[j], x->set->mod) == car_rotate(x->set->mod, tx, rot)) continue;
      wrong++;
      if (first < 0) first = j;
    }
    ser = tested ? (double)wrong / tested : 0.0;
    if (ser > reacq.worst_ser[x->ch]) reacq.worst_ser[x->ch] = ser;
    if (ser > x->limit) {
      snprintf(what, sizeof(what), "symbol error rate %.3f over symbols %d to %d with LOCK set, at most %.3f, "
               "first wrong symbol %d", ser, w - from, end - from, x->limit, first - from);
      ok = reacq_fail(x, cause, from, what);
    }
    w = end - REACQ_SER_WINDOW;
  }

  for (int j = a + 1; j < b; j++) {
    if (!CAR_SLIPPED(x->c, j)) continue;
    snprintf(what, sizeof(what), "slip flag at symbol %d of the acquisition, after LOCK", j - from);
    ok = reacq_fail(x, cause, from, what);
    break;
  }
  return ok;
}

/* one acquisition, from its cause to the next one */
static int reacq_judge(const reacq_ctx_t *x, const reacq_cause_t *cause, int end, int next_kind, int64_t *lag) {
  const chan_t *c = x->c;
  char what[320];
  int ok = 1, from = cause->beat, look = from, ref = from;

  /* a carrier that vanished must drop LOCK in time and never set it while it is away */
  if (cause->kind == REACQ_GAP) {
    look = car_next_lock(c, cause->on, 0);
    if (look < 0) look = end;
    int low = car_next_lock(c, from, 0);
    printf("session %d channel %d: carrier off at symbol %d, LOCK %s at %d\n", x->si, x->ch, from,
           CAR_LOCKED(c, from) ? "cleared" : "already clear", low);
    for (int j = from + REACQ_OFF_DROP; j < cause->on && j < end; j++) {
      if (!CAR_LOCKED(c, j)) continue;
      snprintf(what, sizeof(what), "LOCK set at symbol %d after the carrier went off, %d symbols before it returned",
               j - from, cause->on - j);
      ok = reacq_fail(x, cause, from, what);
      break;
    }
  }
  int lock_at = car_next_lock(c, look, 1);
  if (lock_at >= end) lock_at = -1;

  /* after a gap the bound runs from the first acquisition that starts once the carrier is back, unless the one
     under way locks first */
  if (cause->kind == REACQ_GAP) {
    ref = -1;
    for (int j = cause->on; j < end && ref < 0 && (lock_at < 0 || j < lock_at); j++)
      if (reacq_started(c, j)) ref = j;
    if (ref < 0) ref = lock_at >= 0 ? cause->on : cause->on + x->set->last_check;
  }
  int deadline = ref + x->set->bound;
  int timed = lock_at >= 0 && lock_at < deadline;
  int judged = timed || end >= deadline;
  reacq.acquisitions[cause->kind]++;
  reacq.judged[cause->kind] += judged;
  reacq.cut[cause->kind] += !judged;
  int internal = 0;
  for (int j = look + 1; j < end; j++) internal += reacq_started(c, j);
  reacq.internal[x->ch] += internal;

  printf("session %d channel %d: %s at symbol %d", x->si, x->ch, reacq_cause_name[cause->kind], from);
  if (cause->kind == REACQ_GAP) printf(" (carrier off, back at %d)", cause->on);
  printf(", offset %+.2f%% of Rs, acquisition from symbol %d, LOCK at %d (bound %d), %d restarts inside, %d symbols to "
         "the next cause%s\n", 100.0 * reacq_offset_at(x, from), ref, lock_at < 0 ? -1 : lock_at - ref, x->set->bound,
         internal, end - from, judged ? "" : ", cut before the bound");
  if (judged && !timed) {
    snprintf(what, sizeof(what), "missed lock, no LOCK by symbol %d of the acquisition (bound %d from symbol %d)",
             deadline - from, x->set->bound, ref - from);
    ok = reacq_fail(x, cause, from, what);
  }
  if (lock_at < 0) return ok;
  if (lock_at - ref > reacq.latest[x->ch]) reacq.latest[x->ch] = lock_at - ref;

  /* held to the next cause, and right while held */
  int drop = car_next_lock(c, lock_at, 0);
  int b = drop >= 0 && drop < end ? drop : end;
  if (b < end) {
    snprintf(what, sizeof(what), "LOCK dropped at symbol %d of the acquisition, with the carrier steady", b - from);
    ok = reacq_fail(x, cause, from, what);
  }
  if (next_kind == REACQ_GAP && b == end) b = end - REACQ_OFF_EDGE;
  if (b - lock_at >= REACQ_TURN_WINDOW) ok &= reacq_decisions(x, cause, from, lock_at, b, lag);
  return ok;
}

static int reacq_channel(int si, int ch) {
  reacq_ctx_t x = {si, ch, &tb.sess[si], &tb.sess[si].ch[ch], &car.ch[ch], &reacq_sets[ch], 0.0};
  const chan_t *c = x.c;
  reacq_cause_t cause[REACQ_MAX_CAUSES];
  int n = 0, ok = 1;
  x.limit = 2.0 * car_ser_theory(x.set->mod, x.set->esn0) + 0.01;
  if (c->nbeats == 0 || c->nemit == 0) {
    char msg[160];
    snprintf(msg, sizeof(msg), "session %d channel %d: no symbols to judge", si, ch);
    return car_fail(msg);
  }

  /* retunes and the restart from the delivered symbols, gaps from the band */
  for (int j = 0; j < c->nbeats && n < REACQ_MAX_CAUSES; j++) {
    int restart = (c->beat_user[j] >> 5) & 1;
    int commit = j == 0 || (c->beat_user[j] & 15) != (c->beat_user[j - 1] & 15);
    if (!restart && !commit) continue;
    cause[n++] = (reacq_cause_t){j, restart ? REACQ_RESTART : REACQ_COMMIT, 0, 0};
    if (!reacq_started(c, j)) {
      char msg[160];
      snprintf(msg, sizeof(msg), "session %d channel %d: the model starts no acquisition at the cause at symbol %d", si,
               ch, j);
      ok = car_fail(msg);
    }
  }
  for (int g = 0; g < reacq.ngaps[ch] && n < REACQ_MAX_CAUSES; g++) {
    int64_t off = reacq.gap_off[ch][g] - x.s->gen_first, on = reacq.gap_on[ch][g] - x.s->gen_first;
    if (off < 0 || on >= x.s->n) continue;
    cause[n++] = (reacq_cause_t){reacq_beat_at(c, off), REACQ_GAP, reacq_beat_at(c, on), g};
  }
  for (int i = 1; i < n; i++)
    for (int k = i; k > 0 && cause[k].beat < cause[k - 1].beat; k--) {
      reacq_cause_t t = cause[k];
      cause[k] = cause[k - 1];
      cause[k - 1] = t;
    }

  /* a gap maps to symbols by the lag of the run before it */
  int64_t lag = INT64_MIN;
  for (int i = 0; i < n; i++) {
    if (cause[i].kind != REACQ_GAP) lag = INT64_MIN;
    if (cause[i].kind == REACQ_GAP && lag != INT64_MIN) {
      cause[i].beat = car_symbol_of(x.cc, lag, reacq.gap_off[ch][cause[i].gap]);
      cause[i].on = car_symbol_of(x.cc, lag, reacq.gap_on[ch][cause[i].gap]);
    }
    int end = i + 1 < n ? cause[i + 1].beat : c->nbeats;
    ok &= reacq_judge(&x, &cause[i], end, i + 1 < n ? cause[i + 1].kind : -1, &lag);
  }

  if (si == tb.cur && !CAR_LOCKED(c, c->nbeats - 1)) {
    char msg[160];
    snprintf(msg, sizeof(msg), "seed %llu test %s channel %d: no LOCK at the end of the run", (unsigned long long)tb.seed,
             tb.test, ch);
    ok = car_fail(msg);
  }
  return ok;
}

static int reacq_figures(void) {
  if (!reacq.active) return 1;
  int ok = 1;
  for (int si = 0; si <= tb.cur; si++)
    for (int ch = 0; ch < REACQ_CHANNELS; ch++) ok &= reacq_channel(si, ch);
  for (int k = 0; k < 3; k++)
    printf("acquisitions started by %s: %d, %d judged against the LOCK bound, %d cut by the next cause before it\n",
           reacq_cause_name[k], reacq.acquisitions[k], reacq.judged[k], reacq.cut[k]);
  for (int ch = 0; ch < REACQ_CHANNELS; ch++)
    printf("channel %d: latest LOCK at symbol %d against %d, %d restarts inside acquisitions, worst symbol error rate "
           "%.4f with LOCK set (at most %.4f)\n",
           ch, reacq.latest[ch], reacq_sets[ch].bound, reacq.internal[ch], reacq.worst_ser[ch],
           2.0 * car_ser_theory(reacq_sets[ch].mod, reacq_sets[ch].esn0) + 0.01);
  if (tb.cur + 1 < REACQ_SESSIONS) {
    char msg[128];
    snprintf(msg, sizeof(msg), "reacquire_sync: %d of %d sessions ran", tb.cur + 1, REACQ_SESSIONS);
    ok = car_fail(msg);
  }
  return ok;
}
