#ifndef NKS_QRD_REGS_H
#define NKS_QRD_REGS_H

#include <stdint.h>

/* register offsets */
#define NKS_QRD_REG_ID           0x000u
#define NKS_QRD_REG_BUILD        0x004u
#define NKS_QRD_REG_CTRL         0x008u
#define NKS_QRD_REG_STATUS       0x00Cu
#define NKS_QRD_REG_ERR          0x010u
#define NKS_QRD_REG_IRQ_MASK     0x014u
#define NKS_QRD_REG_LLR_FRAC     0x018u
#define NKS_QRD_REG_RANK_COUNT   0x020u
#define NKS_QRD_REG_ZSAT_COUNT   0x024u
#define NKS_QRD_REG_CLAMP_COUNT  0x028u

/* ID: block identifier and version */
#define NKS_QRD_ID_BLOCK_MASK    0xFFFF0000u
#define NKS_QRD_ID_MAJOR_MASK    0x0000FF00u
#define NKS_QRD_ID_MINOR_MASK    0x000000FFu
#define NKS_QRD_ID_BLOCK(v)      (((v) >> 16) & 0xFFFFu)
#define NKS_QRD_ID_MAJOR(v)      (((v) >> 8) & 0xFFu)
#define NKS_QRD_ID_MINOR(v)      ((v) & 0xFFu)
#define NKS_QRD_ID_BLOCK_VALUE   0x4E51u
#define NKS_QRD_VERSION_MAJOR    1u
#define NKS_QRD_VERSION_MINOR    2u
#define NKS_QRD_VERSION(major, minor) \
  ((((uint32_t)(major) & 0xFFu) << 8) | ((uint32_t)(minor) & 0xFFu))
#define NKS_QRD_ID_VALUE \
  (((uint32_t)NKS_QRD_ID_BLOCK_VALUE << 16) | \
   NKS_QRD_VERSION(NKS_QRD_VERSION_MAJOR, NKS_QRD_VERSION_MINOR))

/* BUILD */
#define NKS_QRD_BUILD_LAYERS(v)     ((v) & 0xFu)
#define NKS_QRD_BUILD_ANTENNAS(v)   (((v) >> 4) & 0xFu)
#define NKS_QRD_BUILD_SLOTS(v)      (((v) >> 8) & 0xFu)
#define NKS_QRD_BUILD_CTX_DEPTH(v)  (((v) >> 12) & 0xFFu)
#define NKS_QRD_BUILD_VEC_DEPTH(v)  (((v) >> 20) & 0xFFu)

/* CTRL, the counter clear reads as zero */
#define NKS_QRD_CTRL_ENABLE        (1u << 0)
#define NKS_QRD_CTRL_CLEAR_COUNTS  (1u << 1)

/* STATUS */
#define NKS_QRD_STATUS_FREE_SLOTS(v)    ((v) & 0xFu)
#define NKS_QRD_STATUS_CTX_FREE(v)      (((v) >> 8) & 0x7Fu)
#define NKS_QRD_STATUS_VEC_FREE(v)      (((v) >> 16) & 0x1Fu)
#define NKS_QRD_STATUS_BUSY             (1u << 24)
#define NKS_QRD_STATUS_RESET            0x0010400Cu

/* ERR and IRQ_MASK, write one to clear */
#define NKS_QRD_ERR_HEADER       (1u << 0)
#define NKS_QRD_ERR_FRAMING      (1u << 1)
#define NKS_QRD_ERR_STALE        (1u << 2)
#define NKS_QRD_ERR_UNMATCHED    (1u << 3)
#define NKS_QRD_ERR_ALL          0xFu

/* LLR_FRAC, fraction bits of the detector's LLRs */
#define NKS_QRD_LLR_FRAC_MASK    0xFu
#define NKS_QRD_LLR_FRAC_RESET   2u

/* RANK_COUNT, ZSAT_COUNT and CLAMP_COUNT */
#define NKS_QRD_COUNT_MAX        0xFFFFu

/* channel header beat 0 */
#define NKS_QRD_CHAN_TAG(v)       ((uint64_t)((v) & 0xFFu))
#define NKS_QRD_CHAN_LAYERS(v)    ((uint64_t)((v) & 0x7u) << 8)
#define NKS_QRD_CHAN_K(v)         ((uint64_t)((v) & 0x1Fu) << 12)
#define NKS_QRD_CHAN_PRUNE(v)     ((uint64_t)((v) & 0x3u) << 17)
#define NKS_QRD_CHAN_MOD(l, m)    ((uint64_t)((m) & 0x7u) << (20 + 3 * (l)))
#define NKS_QRD_CHAN_ANTENNAS(v)  ((uint64_t)((v) & 0xFu) << 32)
#define NKS_QRD_CHAN_MMSE         ((uint64_t)1 << 36)
#define NKS_QRD_CHAN_SORT         ((uint64_t)1 << 37)
#define NKS_QRD_CHAN_CLIP(v)      ((uint64_t)((v) & 0xFFu) << 48)

/* channel header beat 1, N0 = code / 16 */
#define NKS_QRD_N0_FRAC_BITS      4
#define NKS_QRD_CHAN_N0(code)     ((uint64_t)(uint32_t)(code))

/* channel matrix, entry h(a, l) of a build with ANTENNAS antennas */
#define NKS_QRD_CHAN_HEADER_BEATS 3
#define NKS_QRD_ENTRY(re, im)     (((uint32_t)(uint16_t)(im) << 16) | (uint32_t)(uint16_t)(re))
#define NKS_QRD_ENTRY_BEAT(a, l, antennas) \
  (NKS_QRD_CHAN_HEADER_BEATS + ((l) * (antennas) + (a)) / 2)
#define NKS_QRD_ENTRY_SHIFT(a)    (32 * ((a) & 1))

/* receive beat, entry y(a) */
#define NKS_QRD_RX_ENTRY_SHIFT(a) (32 * (a))

/* order beat */
#define NKS_QRD_ORDER_TAG(v)        ((v) & 0xFFu)
#define NKS_QRD_ORDER_LAYER(v, p)   (((v) >> (8 + 2 * (p))) & 0x3u)

#endif
