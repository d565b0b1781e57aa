#ifndef TIC_EQ_REGS_H
#define TIC_EQ_REGS_H

#include <stdint.h>

#define TIC_EQ_BLOCK_ID       0x54494551u
#define TIC_EQ_BLOCK_VERSION  0x00010000u

/* register byte offsets, p is the order and c the channel */
#define TIC_EQ_REG_ID          0x000u
#define TIC_EQ_REG_VERSION     0x004u
#define TIC_EQ_REG_CONFIG      0x008u
#define TIC_EQ_REG_CTRL        0x010u
#define TIC_EQ_REG_APPLY       0x014u
#define TIC_EQ_REG_FG(p, c)    (0x200u + 0x40u * (p) + 4u * (c))
#define TIC_EQ_REG_ACT(p, c)   (0x400u + 0x40u * (p) + 4u * (c))
#define TIC_EQ_REG_SWAP_COUNT  0x600u
#define TIC_EQ_REG_STATUS      0x700u
#define TIC_EQ_REG_STICKY_OVR  0x704u
#define TIC_EQ_REG_STICKY_OSAT 0x708u
#define TIC_EQ_REG_IRQ_EN      0x710u
#define TIC_EQ_REG_IRQ_STATUS  0x714u

/* CONFIG */
#define TIC_EQ_CONFIG_NUM_CH(v)      ((v) & 0x1Fu)
#define TIC_EQ_CONFIG_IN_W(v)        (((v) >> 8) & 0x1Fu)
#define TIC_EQ_CONFIG_EQ_SHAPES(v)   (((v) >> 13) & 0x7u)
#define TIC_EQ_CONFIG_BASIS_TAPS(v)  (((v) >> 16) & 0x1Fu)
#define TIC_EQ_CONFIG_EQ_LATENCY(v)  (((v) >> 24) & 0x1Fu)

/* VERSION */
#define TIC_EQ_VERSION_MAJOR(v)  (((v) >> 16) & 0xFFFFu)
#define TIC_EQ_VERSION_MINOR(v)  ((v) & 0xFFFFu)

/* CTRL */
#define TIC_EQ_CTRL_MODE_MASK    0x3u
#define TIC_EQ_MODE_BYPASS       0x0u
#define TIC_EQ_MODE_FROZEN       0x1u
#define TIC_EQ_MODE_TRACKING     0x2u

/* APPLY */
#define TIC_EQ_APPLY             (1u << 0)

/* orders: 0 gain, 1 skew, 2 .. eq_shapes + 1 the shapes */
#define TIC_EQ_ORDERS(eq_shapes) ((eq_shapes) + 2)
#define TIC_EQ_ORDER_GAIN        0
#define TIC_EQ_ORDER_SKEW        1
#define TIC_EQ_ORDER_SHAPE(s)    (2 + (s))

/* coefficients, 18 bits signed at 2^-20 */
#define TIC_EQ_COEF_BITS         18
#define TIC_EQ_COEF_FRAC         20
#define TIC_EQ_COEF_FIELD_MASK   0x3FFFFu
#define TIC_EQ_GAIN_CLAMP        65536
#define TIC_EQ_SKEW_CLAMP        32768
#define TIC_EQ_SHAPE_CLAMP       131071
#define TIC_EQ_CLAMP(p) \
  ((p) == 0 ? TIC_EQ_GAIN_CLAMP : (p) == 1 ? TIC_EQ_SKEW_CLAMP : TIC_EQ_SHAPE_CLAMP)

/* SWAP_COUNT */
#define TIC_EQ_SWAP_COUNT_MASK   0xFFFFu

/* STATUS */
#define TIC_EQ_STATUS_MODE(v)       ((v) & 0x3u)
#define TIC_EQ_STATUS_APPLY_PENDING (1u << 3)
#define TIC_EQ_STATUS_DISCARDED(v)  (((v) >> 16) & 0xFFFFu)

/* IRQ_EN, IRQ_STATUS */
#define TIC_EQ_IRQ_SATURATION    (1u << 1)

#endif
