#ifndef TIC_REGS_H
#define TIC_REGS_H

#include <stdint.h>

#define TIC_BLOCK_ID       0x54494143u
#define TIC_BLOCK_VERSION  0x00010001u

/* register byte offsets */
#define TIC_REG_ID             0x000u
#define TIC_REG_VERSION        0x004u
#define TIC_REG_CONFIG         0x008u
#define TIC_REG_CTRL           0x010u
#define TIC_REG_APPLY          0x014u
#define TIC_REG_WINDOW         0x018u
#define TIC_REG_STEP           0x020u
#define TIC_REG_CONV_OFF       0x024u
#define TIC_REG_CONV_GAIN      0x028u
#define TIC_REG_CONV_SKEW      0x02Cu
#define TIC_REG_CONV_WIN       0x030u
#define TIC_REG_POW_MIN        0x040u
#define TIC_REG_TONE_TH        0x044u
#define TIC_REG_RHO_DC_TH      0x048u
#define TIC_REG_RHO_NYQ_TH     0x04Cu
#define TIC_REG_GATE_MAX       0x050u
#define TIC_REG_MIN_FILL       0x054u
#define TIC_REG_EST_CFG        0x060u
#define TIC_REG_EST_SCHED      0x064u
#define TIC_REG_FG_OFF(c)      (0x100u + 4u * (c))
#define TIC_REG_FG_GAIN(c)     (0x140u + 4u * (c))
#define TIC_REG_FG_SKEW(c)     (0x180u + 4u * (c))
#define TIC_REG_ACT_OFF(c)     (0x200u + 4u * (c))
#define TIC_REG_ACT_GAIN(c)    (0x240u + 4u * (c))
#define TIC_REG_ACT_SKEW(c)    (0x280u + 4u * (c))
#define TIC_REG_EPOCH          0x2C0u
#define TIC_REG_WIN_COUNT      0x2C4u
#define TIC_REG_EST_EPOCH      0x2D0u
#define TIC_REG_EST_USED       0x2D4u
#define TIC_REG_EST_DROP       0x2D8u
#define TIC_REG_EST_HELD       0x2DCu
#define TIC_REG_SNAP(c)        (0x400u + 32u * (c))
#define TIC_SNAP_S1_LO         0x00u
#define TIC_SNAP_S1_HI         0x04u
#define TIC_SNAP_A_LO          0x08u
#define TIC_SNAP_A_HI          0x0Cu
#define TIC_SNAP_S2_LO         0x10u
#define TIC_SNAP_S2_HI         0x14u
#define TIC_SNAP_X_LO          0x18u
#define TIC_SNAP_X_HI          0x1Cu
#define TIC_REG_SNAP_CNT       0x600u
#define TIC_REG_SNAP_INFO      0x604u
#define TIC_REG_SNAP_GATED     0x608u
#define TIC_REG_STATUS         0x700u
#define TIC_REG_STICKY_OVR     0x704u
#define TIC_REG_STICKY_OSAT    0x708u
#define TIC_REG_STICKY_MISC    0x70Cu
#define TIC_REG_IRQ_EN         0x710u
#define TIC_REG_IRQ_STATUS     0x714u

/* CONFIG */
#define TIC_CONFIG_NUM_CH(v)     ((v) & 0x1Fu)
#define TIC_CONFIG_DATA_W(v)     (((v) >> 8) & 0x1Fu)
#define TIC_CONFIG_DIFF_TAPS(v)  (((v) >> 16) & 0x1Fu)
#define TIC_CONFIG_LATENCY(v)    (((v) >> 24) & 0x1Fu)

/* VERSION */
#define TIC_VERSION_MAJOR(v)     (((v) >> 16) & 0xFFFFu)
#define TIC_VERSION_MINOR(v)     ((v) & 0xFFFFu)

/* CTRL */
#define TIC_CTRL_MODE_MASK       0x3u
#define TIC_MODE_BYPASS          0x0u
#define TIC_MODE_FROZEN          0x1u
#define TIC_MODE_TRACKING        0x2u
#define TIC_CTRL_OFF_EN          (1u << 4)
#define TIC_CTRL_GAIN_EN         (1u << 5)
#define TIC_CTRL_SKEW_EN         (1u << 6)

/* APPLY */
#define TIC_APPLY                (1u << 0)

/* WINDOW */
#define TIC_WIN_LOG2_MASK        0x1Fu
#define TIC_WIN_LOG2_MIN         12u
#define TIC_WIN_LOG2_MAX         24u

/* CONV_OFF reset value: 16384 scaled by 2^(data_w - 12), saturated */
#define TIC_CONV_OFF_RESET(data_w) \
  ((data_w) >= 14 ? 65535u : 4096u << ((data_w) - 10))

/* STEP */
#define TIC_STEP_KO(v)           ((uint32_t)(v) & 0xFu)
#define TIC_STEP_KG(v)           (((uint32_t)(v) & 0xFu) << 8)
#define TIC_STEP_KS(v)           (((uint32_t)(v) & 0xFu) << 16)
#define TIC_STEP_KL(v)           (((uint32_t)(v) & 0x1Fu) << 24)
#define TIC_STEP_RESET           0x00010108u

/* EST_CFG */
#define TIC_EST_CFG_EST_LOG2(v)      ((uint32_t)(v) & 0xFu)
#define TIC_EST_CFG_EST_COLD_LOG2(v) (((uint32_t)(v) & 0xFu) << 8)
#define TIC_EST_CFG_FLOOR_LOG2(v)    (((uint32_t)(v) & 0x1Fu) << 16)
#define TIC_EST_CFG_HOLD_LOG2(v)     (((uint32_t)(v) & 0x1Fu) << 24)
#define TIC_EST_CFG_RESET            0x06100404u

/* EST_SCHED */
#define TIC_EST_SCHED_KG_COLD(v)     ((uint32_t)(v) & 0x3u)
#define TIC_EST_SCHED_KS_COLD(v)     (((uint32_t)(v) & 0x3u) << 8)
#define TIC_EST_SCHED_N_COLD(v)      (((uint32_t)(v) & 0xFu) << 16)
#define TIC_EST_SCHED_CONV_EPOCHS(v) (((uint32_t)(v) & 0xFu) << 24)
#define TIC_EST_SCHED_RESET          0x03060000u

/* EST_HELD, mode k = 1 .. NUM_CH / 2 */
#define TIC_EST_HELD_MODE(k)     (1u << ((k) - 1))

/* coefficient clamps */
#define TIC_OFF_CLAMP            4096
#define TIC_GAIN_CLAMP           15729
#define TIC_SKEW_CLAMP           1638
#define TIC_OFF_FIELD_MASK       0x3FFFu
#define TIC_GAIN_FIELD_MASK      0xFFFFu
#define TIC_SKEW_FIELD_MASK      0x1FFFu

/* SNAP_INFO */
#define TIC_SNAP_INFO_WIN_LOG2(v) ((v) & 0x1Fu)
#define TIC_SNAP_INFO_SAT        (1u << 8)

/* STATUS */
#define TIC_STATUS_MODE(v)       ((v) & 0x3u)
#define TIC_STATUS_CONVERGED     (1u << 2)
#define TIC_STATUS_APPLY_PENDING (1u << 3)
#define TIC_STATUS_RESULT_PENDING (1u << 4)
#define TIC_STATUS_ELIGIBLE      (1u << 5)
#define TIC_STATUS_VERDICT_SEEN  (1u << 6)
#define TIC_STATUS_BLK_REASONS(v) (((v) >> 8) & 0x7Fu)
#define TIC_STATUS_WIN_REASONS(v) (((v) >> 16) & 0x3Fu)

/* block reasons */
#define TIC_BR_EMPTY             (1u << 0)
#define TIC_BR_OVR               (1u << 1)
#define TIC_BR_SILENCE           (1u << 2)
#define TIC_BR_TONE_DC           (1u << 3)
#define TIC_BR_TONE_ALT          (1u << 4)
#define TIC_BR_RHO_DC            (1u << 5)
#define TIC_BR_RHO_NYQ           (1u << 6)

/* window reasons */
#define TIC_WR_FILL              (1u << 0)
#define TIC_WR_GATE              (1u << 1)
#define TIC_WR_SAT               (1u << 2)
#define TIC_WR_BYPASS            (1u << 3)
#define TIC_WR_NOT_TRACKING      (1u << 4)
#define TIC_WR_APPLY             (1u << 5)

/* STICKY_MISC */
#define TIC_SM_ACC_SAT           (1u << 0)
#define TIC_SM_CLAMP_OFF         (1u << 1)
#define TIC_SM_CLAMP_GAIN        (1u << 2)
#define TIC_SM_CLAMP_SKEW        (1u << 3)
#define TIC_SM_FREEZE            (1u << 4)
#define TIC_SM_EST_SAT           (1u << 5)

/* IRQ_EN, IRQ_STATUS */
#define TIC_IRQ_CONVERGED        (1u << 0)
#define TIC_IRQ_SATURATION       (1u << 1)
#define TIC_IRQ_FREEZE           (1u << 2)

#endif
