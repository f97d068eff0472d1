#ifndef NKS_REGS_H
#define NKS_REGS_H

#include <stdint.h>

/* register offsets */
#define NKS_REG_ID           0x000u
#define NKS_REG_BUILD        0x004u
#define NKS_REG_CTRL         0x008u
#define NKS_REG_STATUS       0x00Cu
#define NKS_REG_ERR          0x010u
#define NKS_REG_IRQ_MASK     0x014u
#define NKS_REG_ALPHA_LO     0x020u
#define NKS_REG_ALPHA_HI     0x024u

/* ID: block identifier and version */
#define NKS_ID_BLOCK_MASK    0xFFFF0000u
#define NKS_ID_MAJOR_MASK    0x0000FF00u
#define NKS_ID_MINOR_MASK    0x000000FFu
#define NKS_ID_BLOCK(v)      (((v) >> 16) & 0xFFFFu)
#define NKS_ID_MAJOR(v)      (((v) >> 8) & 0xFFu)
#define NKS_ID_MINOR(v)      ((v) & 0xFFu)
#define NKS_ID_BLOCK_VALUE   0x4E4Bu
#define NKS_VERSION_MAJOR    1u
#define NKS_VERSION_MINOR    2u
#define NKS_VERSION(major, minor) ((((uint32_t)(major) & 0xFFu) << 8) | ((uint32_t)(minor) & 0xFFu))
#define NKS_ID_VALUE \
  (((uint32_t)NKS_ID_BLOCK_VALUE << 16) | NKS_VERSION(NKS_VERSION_MAJOR, NKS_VERSION_MINOR))

/* BUILD */
#define NKS_BUILD_LAYERS(v)     ((v) & 0xFu)
#define NKS_BUILD_LEVELS(v)     (((v) >> 4) & 0xFu)
#define NKS_BUILD_K_MAX(v)      (((v) >> 8) & 0x1Fu)
#define NKS_BUILD_ENGINES(v)    (((v) >> 16) & 0xFu)
#define NKS_BUILD_SLOTS(v)      (((v) >> 20) & 0xFu)
#define NKS_BUILD_OUT_DEPTH(v)  (((v) >> 24) & 0xFFu)

/* CTRL */
#define NKS_CTRL_ENABLE      (1u << 0)

/* STATUS */
#define NKS_STATUS_FREE_SLOTS(v)    ((v) & 0xFu)
#define NKS_STATUS_FREE_CREDITS(v)  (((v) >> 8) & 0x7Fu)
#define NKS_STATUS_BUSY             (1u << 16)

/* ERR and IRQ_MASK, write one to clear */
#define NKS_ERR_HEADER       (1u << 0)
#define NKS_ERR_FRAMING      (1u << 1)
#define NKS_ERR_STALE        (1u << 2)
#define NKS_ERR_UNMATCHED    (1u << 3)
#define NKS_ERR_ALL          0xFu

/* ALPHA_LO and ALPHA_HI, six fraction bits, byte i - 1 for depth i */
#define NKS_ALPHA_ONE        64u
#define NKS_ALPHA_LO_RESET   0x535A6066u
#define NKS_ALPHA_HI_RESET   0x4040464Du
#define NKS_ALPHA_PACK(a0, a1, a2, a3) \
  ((uint32_t)(a0) | ((uint32_t)(a1) << 8) | ((uint32_t)(a2) << 16) | ((uint32_t)(a3) << 24))

/* context header beat 0 */
#define NKS_HDR_TAG(v)       ((uint64_t)((v) & 0xFFu))
#define NKS_HDR_LAYERS(v)    ((uint64_t)((v) & 0x7u) << 8)
#define NKS_HDR_K(v)         ((uint64_t)((v) & 0x1Fu) << 12)
#define NKS_HDR_PRUNE(v)     ((uint64_t)((v) & 0x3u) << 17)
#define NKS_HDR_MOD(l, m)    ((uint64_t)((m) & 0x7u) << (20 + 3 * (l)))
#define NKS_HDR_NVR(v)       ((uint64_t)((v) & 0xFFFFu) << 32)
#define NKS_HDR_CLIP(v)      ((uint64_t)((v) & 0xFFu) << 48)
#define NKS_HDR_SHIFT(v)     ((uint64_t)((v) & 0x3Fu) << 56)

#define NKS_PRUNE_OFF        0u
#define NKS_PRUNE_DEFAULT    1u
#define NKS_PRUNE_HEADER     2u

/* LLR stream TUSER */
#define NKS_USER_HARD(u)     ((uint32_t)((u) & 0xFFFFFFFFu))
#define NKS_USER_TAG(u)      ((uint8_t)(((u) >> 32) & 0xFFu))
#define NKS_USER_FALLBACK    (1ull << 40)
#define NKS_USER_SATURATED   (1ull << 41)
#define NKS_USER_ERROR       (1ull << 42)

#endif
