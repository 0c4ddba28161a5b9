#ifndef TMG_REGS_H
#define TMG_REGS_H

#include <stdint.h>

/* register port, byte offsets */
#define TMG_ID                 0x000u
#define TMG_BUILD              0x004u
#define TMG_CTRL               0x008u
#define TMG_STATUS             0x00Cu
#define TMG_TB_LOAD_LO         0x010u
#define TMG_TB_LOAD_HI         0x014u
#define TMG_TB_CTRL            0x018u
#define TMG_TB_NOW_LO          0x01Cu
#define TMG_TB_NOW_HI          0x020u
#define TMG_THREAD_EN          0x024u
#define TMG_LANE_EN            0x028u
#define TMG_BANK_SEL           0x02Cu
#define TMG_BANK_STATUS        0x030u
#define TMG_THREAD_STATE       0x034u
#define TMG_LANE_FAULT         0x040u
#define TMG_RO_FAULT           0x044u
#define TMG_THREAD_FAULT       0x048u
#define TMG_MISC_FAULT         0x04Cu
#define TMG_IRQ_EN             0x050u
#define TMG_RESULT_LEVEL       0x054u
#define TMG_RESULT_DROPS       0x058u
#define TMG_SHARE_SUM          0x05Cu
#define TMG_PD_COMMIT          0x064u
#define TMG_PD_CLIP            0x068u

#define TMG_THREAD_START(t)    (0x100u + 16u * (t))
#define TMG_THREAD_SHARE(t)    (0x104u + 16u * (t))
#define TMG_THREAD_WAKE(t)     (0x108u + 16u * (t))

#define TMG_RO_SHIFT(r)        (0x200u + 256u * (r))
#define TMG_DISC_CI(r, k)      (0x210u + 256u * (r) + 16u * (k))
#define TMG_DISC_CQ(r, k)      (0x214u + 256u * (r) + 16u * (k))
#define TMG_DISC_TH(r, k)      (0x218u + 256u * (r) + 16u * (k))

/* predistorter shadow set of output lane l, tap pair k = 0 to 7 */
#define TMG_PD_TAP(l, k)       (0x400u + 64u * (l) + 4u * (k))
#define TMG_PD_SRC1(l)         (0x420u + 64u * (l))
#define TMG_PD_XT1_LO(l)       (0x424u + 64u * (l))
#define TMG_PD_XT1_HI(l)       (0x428u + 64u * (l))
#define TMG_PD_SRC2(l)         (0x430u + 64u * (l))
#define TMG_PD_XT2_LO(l)       (0x434u + 64u * (l))
#define TMG_PD_XT2_HI(l)       (0x438u + 64u * (l))

#define TMG_ID_VALUE           0x544D4701u

/* BUILD fields */
#define TMG_BUILD_N_OUT(v)     ((v) & 0xFu)
#define TMG_BUILD_N_RO(v)      (((v) >> 4) & 0xFu)
#define TMG_BUILD_N_THR(v)     (((v) >> 8) & 0xFu)
#define TMG_BUILD_IMEM_LOG2(v) (((v) >> 12) & 0xFu)

/* CTRL, STATUS and TB_CTRL bits */
#define TMG_CTRL_RUN           (1u << 0)
#define TMG_CTRL_ABORT         (1u << 1)
#define TMG_STATUS_RUNNING     (1u << 0)
#define TMG_STATUS_SYNC_ARMED  (1u << 1)
#define TMG_TB_LOAD_NOW        (1u << 0)
#define TMG_TB_ARM_SYNC        (1u << 1)
#define TMG_TB_DISARM          (1u << 2)

/* fault registers, write one to clear, MUTED read only */
#define TMG_LANE_LATE(l)       (1u << (l))
#define TMG_LANE_COLLISION(l)  (1u << (8 + (l)))
#define TMG_LANE_MUTED(l)      (1u << (16 + (l)))
#define TMG_RO_LATE(r)         (1u << (r))
#define TMG_RO_COLLISION(r)    (1u << (8 + (r)))
#define TMG_THREAD_ILLEGAL(t)  (1u << (t))
#define TMG_THREAD_OVERFLOW(t) (1u << (8 + (t)))
#define TMG_MISC_SHARE_REFUSED (1u << 0)
#define TMG_MISC_RESULT_OVERFLOW (1u << 1)

/* IRQ_EN groups */
#define TMG_IRQ_LANE           (1u << 0)
#define TMG_IRQ_RO             (1u << 1)
#define TMG_IRQ_THREAD         (1u << 2)
#define TMG_IRQ_MISC           (1u << 3)
#define TMG_IRQ_CLIP           (1u << 4)

/* predistorter fields; coefficients are signed Q2.14, so 1.0 is 0x4000 */
#define TMG_PD_LANE(l)         (1u << (l))
#define TMG_PD_SRC_LANE(v)     ((v) & 0xFu)
#define TMG_PD_SRC_ENABLE      (1u << 8)
#define TMG_PD_PAIR(lo, hi)    (((uint32_t)(uint16_t)(hi) << 16) | (uint16_t)(lo))
#define TMG_PD_ONE             0x4000u

/* thread states in THREAD_STATE */
#define TMG_THREAD_STATE_OF(v, t) (((v) >> (4 * (t))) & 0x7u)
enum tmg_thread_state {
  TMG_THR_IDLE = 0,
  TMG_THR_RUNNING = 1,
  TMG_THR_WAITING = 2,
  TMG_THR_WOKEN = 3,
  TMG_THR_HALTED = 4,
  TMG_THR_FAULTED = 5
};

/* wake sources */
#define TMG_WAKE_RESULT(r, k)  (1u << (8 * (r) + (k)))
#define TMG_WAKE_TRIGGER(i)    (1u << (16 + (i)))
#define TMG_WAKE_TIMER         (1u << 20)

/* memory port, byte addresses */
#define TMG_IMEM_BASE          0x00000000u
#define TMG_WAVE_BASE(l, b)    (0x00100000u + 0x8000u * (l) + 0x4000u * (b))
#define TMG_WEIGHT_BASE(r)     (0x00200000u + 0x8000u * (r))
#define TMG_BUNDLE_BYTES       16u
#define TMG_WEIGHT_ROW_BYTES   32u

/* result record, four 32-bit words as read from the stream */
struct tmg_result {
  uint32_t time_lo;
  uint32_t info;
  int32_t i_value;
  int32_t q_value;
};

#define TMG_RESULT_TIME_HI(w)  ((w) & 0xFFFFu)
#define TMG_RESULT_LANE(w)     (((w) >> 16) & 0xFu)
#define TMG_RESULT_TONE(w)     (((w) >> 20) & 0x7u)
#define TMG_RESULT_STATE(w)    (((w) >> 23) & 0x1u)
#define TMG_RESULT_THREAD(w)   (((w) >> 24) & 0x7u)

#endif
