#ifndef TIC_EST_REGS_H
#define TIC_EST_REGS_H

#include "tic_regs.h"

// estimator registers; include/tic_regs.h takes precedence once it defines them
#ifndef TIC_REG_EST_CFG
#define TIC_REG_EST_CFG          0x060u
#define TIC_REG_EST_SCHED        0x064u
#define TIC_REG_EST_EPOCH        0x2C8u
#define TIC_REG_EST_USED         0x2CCu
#define TIC_REG_EST_DROP         0x2D0u
#define TIC_REG_EST_HELD         0x2D4u

#define TIC_EST_LOG2(v)          ((uint32_t)(v) & 0xFu)
#define TIC_EST_COLD_LOG2(v)     (((uint32_t)(v) & 0xFu) << 8)
#define TIC_EST_FLOOR_LOG2(v)    (((uint32_t)(v) & 0x1Fu) << 16)
#define TIC_EST_HOLD_LOG2(v)     (((uint32_t)(v) & 0x1Fu) << 24)
#define TIC_EST_CFG_MASK         0x1F1F0F0Fu

#define TIC_EST_KG_COLD(v)       ((uint32_t)(v) & 0x3u)
#define TIC_EST_KS_COLD(v)       (((uint32_t)(v) & 0x3u) << 8)
#define TIC_EST_N_COLD(v)        (((uint32_t)(v) & 0xFu) << 16)
#define TIC_EST_CONV_EPOCHS(v)   (((uint32_t)(v) & 0xFu) << 24)
#define TIC_EST_SCHED_MASK       0x0F0F0303u

#define TIC_SM_EST_SAT           (1u << 5)
#endif

// field readers
#define TIC_EST_CFG_EST_LOG2(r)      ((r) & TIC_EST_LOG2(0xF))
#define TIC_EST_CFG_COLD_LOG2(r)     (((r) & TIC_EST_COLD_LOG2(0xF)) / TIC_EST_COLD_LOG2(1))
#define TIC_EST_CFG_FLOOR_LOG2(r)    (((r) & TIC_EST_FLOOR_LOG2(0x1F)) / TIC_EST_FLOOR_LOG2(1))
#define TIC_EST_CFG_HOLD_LOG2(r)     (((r) & TIC_EST_HOLD_LOG2(0x1F)) / TIC_EST_HOLD_LOG2(1))
#define TIC_EST_SCHED_KG_COLD(r)     ((r) & TIC_EST_KG_COLD(0x3))
#define TIC_EST_SCHED_KS_COLD(r)     (((r) & TIC_EST_KS_COLD(0x3)) / TIC_EST_KS_COLD(1))
#define TIC_EST_SCHED_N_COLD(r)      (((r) & TIC_EST_N_COLD(0xF)) / TIC_EST_N_COLD(1))
#define TIC_EST_SCHED_CONV_EPOCHS(r) (((r) & TIC_EST_CONV_EPOCHS(0xF)) / TIC_EST_CONV_EPOCHS(1))

// reset values until the study fixes them
#define TIC_EST_CFG_RESET \
  (TIC_EST_LOG2(6) | TIC_EST_COLD_LOG2(4) | TIC_EST_FLOOR_LOG2(10) | TIC_EST_HOLD_LOG2(8))
#define TIC_EST_SCHED_RESET \
  (TIC_EST_KG_COLD(1) | TIC_EST_KS_COLD(1) | TIC_EST_N_COLD(4) | TIC_EST_CONV_EPOCHS(3))

#endif
