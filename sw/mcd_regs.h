#ifndef MCD_REGS_H
#define MCD_REGS_H

#include <stdint.h>

/* global registers */
#define MCD_ID               0x000u
#define MCD_BUILD            0x004u
#define MCD_COMMIT           0x008u
#define MCD_IRQ_STATUS       0x00Cu
#define MCD_IRQ_ENABLE       0x010u
#define MCD_IC_COMMIT        0x014u
#define MCD_IC_DC            0x018u
#define MCD_IC_IQ            0x01Cu
#define MCD_GLB_EVENT        0x020u
#define MCD_GLB_ENABLE       0x024u
#define MCD_OVR_COUNT        0x028u
#define MCD_IC_IDX_LO        0x030u
#define MCD_IC_IDX_HI        0x034u
#define MCD_SAMPLE_IDX_LO    0x038u
#define MCD_SAMPLE_IDX_HI    0x03Cu
#define MCD_LANE0_LOAD       0x040u
#define MCD_LANE1_LOAD       0x044u

#define MCD_ID_VALUE         0x4D434401u

/* global fields */
#define MCD_BUILD_CHANNELS(b) ((b) & 0x3Fu)
#define MCD_BUILD_LANES(b)    (((b) >> 8) & 0x3u)
#define MCD_GLB_EVENT_IC      (1u << 0)

/* channel window */
#define MCD_CH(n)            (0x100u + ((uint32_t)(n) << 6))
#define MCD_CH_FREQ(n)       (MCD_CH(n) + 0x00u)
#define MCD_CH_DECIM(n)      (MCD_CH(n) + 0x04u)
#define MCD_CH_MODE(n)       (MCD_CH(n) + 0x08u)
#define MCD_CH_LOOP(n)       (MCD_CH(n) + 0x0Cu)
#define MCD_CH_SYNC(n)       (MCD_CH(n) + 0x10u)
#define MCD_CH_EQ(n)         (MCD_CH(n) + 0x14u)
#define MCD_CH_AGC(n)        (MCD_CH(n) + 0x18u)
#define MCD_CH_STATUS(n)     (MCD_CH(n) + 0x1Cu)
#define MCD_CH_MER(n)        (MCD_CH(n) + 0x20u)
#define MCD_CH_CMT_IDX_LO(n) (MCD_CH(n) + 0x24u)
#define MCD_CH_CMT_IDX_HI(n) (MCD_CH(n) + 0x28u)
#define MCD_CH_RST_IDX_LO(n) (MCD_CH(n) + 0x2Cu)
#define MCD_CH_RST_IDX_HI(n) (MCD_CH(n) + 0x30u)
#define MCD_CH_DROPS(n)      (MCD_CH(n) + 0x34u)
#define MCD_CH_ERRS(n)       (MCD_CH(n) + 0x38u)
#define MCD_CH_EVENT(n)      (MCD_CH(n) + 0x3Cu)

/* field values */
#define MCD_MOD_BPSK 0u
#define MCD_MOD_QPSK 1u
#define MCD_MOD_8PSK 2u

/* sps in Q4.16 */
#define MCD_SPS_Q16(sps) ((uint32_t)((sps) * 65536.0 + 0.5))

#define MCD_DECIM_VAL(cic, hb, sps_q16) \
  (((uint32_t)(cic) & 0x7Fu) | (((uint32_t)(hb) & 0x7u) << 8) | \
   (((uint32_t)(sps_q16) & 0xFFFFFu) << 12))

/* sync_t: matching entries of 32 that find the sync word, checked only with sync_en */
#define MCD_SYNC_T_MIN   17u
#define MCD_SYNC_T_MAX   32u
#define MCD_SYNC_T_RESET 30u
#define MCD_MODE_VAL_T(mod, rolloff, lane, sync_en, sync_t, off) \
  (((uint32_t)(mod) & 0x3u) | (((uint32_t)(rolloff) & 0x3Fu) << 8) | \
   (((uint32_t)(lane) & 0x1u) << 16) | (((uint32_t)(sync_en) & 0x1u) << 17) | \
   (((uint32_t)(sync_t) & 0x3Fu) << 24) | (((uint32_t)(off) & 0x1u) << 31))
#define MCD_MODE_VAL(mod, rolloff, lane, sync_en, off) \
  MCD_MODE_VAL_T(mod, rolloff, lane, sync_en, MCD_SYNC_T_RESET, off)

/* gear: settle tolerance of the carrier gear shift, in 1/256 of the next code's hold-in range */
#define MCD_LOOP_VAL(car_acq, car_trk, tim_acq, tim_trk, gear) \
  (((uint32_t)(car_acq) & 0xFu) | (((uint32_t)(car_trk) & 0xFu) << 4) | \
   (((uint32_t)(tim_acq) & 0xFu) << 8) | (((uint32_t)(tim_trk) & 0xFu) << 12) | \
   (((uint32_t)(gear) & 0xFFu) << 16))

#define MCD_EQ_VAL(cma_mu, lms_mu, freeze) \
  (((uint32_t)(cma_mu) & 0xFu) | (((uint32_t)(lms_mu) & 0xFu) << 4) | \
   (((uint32_t)(freeze) & 0x1u) << 8))

#define MCD_AGC_VAL(target, rate) \
  (((uint32_t)(target) & 0xFFFFu) | (((uint32_t)(rate) & 0xFu) << 16))

#define MCD_IC_DC_VAL(dc_i, dc_q) \
  (((uint32_t)(uint16_t)(dc_i)) | ((uint32_t)(uint16_t)(dc_q) << 16))

#define MCD_IC_IQ_VAL(gain, phase) \
  (((uint32_t)(uint16_t)(gain)) | ((uint32_t)(uint16_t)(phase) << 16))

/* status fields */
#define MCD_STATUS_EPOCH(s)   ((s) & 0xFu)
#define MCD_STATUS_LOCK       (1u << 4)
#define MCD_STATUS_TRACK      (1u << 5)
#define MCD_STATUS_BUSY       (1u << 6)
#define MCD_STATUS_ENABLED    (1u << 7)
#define MCD_STATUS_REFUSE(s)  (((s) >> 8) & 0x7u)
#define MCD_STATUS_GATED      (1u << 11)
#define MCD_STATUS_LANE(s)    (((s) >> 12) & 0x1u)
#define MCD_STATUS_CARLOCK    (1u << 13)

/* counters */
#define MCD_DROPS_COUNT(d)     ((d) & 0xFFFFu)
#define MCD_ERRS_SLIPS(e)      ((e) & 0xFFFFu)
#define MCD_ERRS_OVERFLOWS(e)  (((e) >> 16) & 0xFFFFu)

#define MCD_REFUSE_NONE    0u
#define MCD_REFUSE_LOAD    1u
#define MCD_REFUSE_SPACING 2u
#define MCD_REFUSE_RANGE   3u
#define MCD_REFUSE_BUSY    4u
#define MCD_REFUSE_OVERLAP 5u

/* event bits */
#define MCD_EVENT_REFUSED  (1u << 0)
#define MCD_EVENT_EPOCH    (1u << 1)
#define MCD_EVENT_DROP     (1u << 2)
#define MCD_EVENT_OVERFLOW (1u << 3)
#define MCD_EVENT_LOCK     (1u << 4)
#define MCD_EVENT_SLIP     (1u << 5)

/* reset values */
#define MCD_RST_DECIM 0x40000108u
#define MCD_RST_MODE  0x1E001401u
#define MCD_RST_LOOP  0x00408784u
#define MCD_RST_SYNC  0x1ACFFC1Du
#define MCD_RST_EQ    0x000000AAu
#define MCD_RST_AGC   0x00062000u
#define MCD_RST_IC_IQ 0x00004000u

#endif
