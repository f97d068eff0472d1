#ifndef NKS_DMRS_REGS_H
#define NKS_DMRS_REGS_H

#include <stdint.h>

/* register offsets */
#define NKS_DMRS_REG_ID           0x000u
#define NKS_DMRS_REG_BUILD        0x004u
#define NKS_DMRS_REG_CTRL         0x008u
#define NKS_DMRS_REG_STATUS       0x00Cu
#define NKS_DMRS_REG_ERR          0x010u
#define NKS_DMRS_REG_IRQ_MASK     0x014u
#define NKS_DMRS_REG_JOB_COUNT    0x020u
#define NKS_DMRS_REG_BLOCK_COUNT  0x024u
#define NKS_DMRS_REG_SAT_COUNT    0x028u

/* ID: block identifier and version */
#define NKS_DMRS_ID_BLOCK_MASK    0xFFFF0000u
#define NKS_DMRS_ID_MAJOR_MASK    0x0000FF00u
#define NKS_DMRS_ID_MINOR_MASK    0x000000FFu
#define NKS_DMRS_ID_BLOCK(v)      (((v) >> 16) & 0xFFFFu)
#define NKS_DMRS_ID_MAJOR(v)      (((v) >> 8) & 0xFFu)
#define NKS_DMRS_ID_MINOR(v)      ((v) & 0xFFu)
#define NKS_DMRS_ID_BLOCK_VALUE   0x4E44u
#define NKS_DMRS_VERSION_MAJOR    1u
#define NKS_DMRS_VERSION_MINOR    2u
#define NKS_DMRS_VERSION(major, minor) \
  ((((uint32_t)(major) & 0xFFu) << 8) | ((uint32_t)(minor) & 0xFFu))
#define NKS_DMRS_ID_VALUE \
  (((uint32_t)NKS_DMRS_ID_BLOCK_VALUE << 16) | \
   NKS_DMRS_VERSION(NKS_DMRS_VERSION_MAJOR, NKS_DMRS_VERSION_MINOR))

/* BUILD */
#define NKS_DMRS_BUILD_LAYERS_MASK        0x0000000Fu
#define NKS_DMRS_BUILD_LAYERS_SHIFT       0
#define NKS_DMRS_BUILD_ANTENNAS_MASK      0x000000F0u
#define NKS_DMRS_BUILD_ANTENNAS_SHIFT     4
#define NKS_DMRS_BUILD_JOB_DEPTH_MASK     0x00000F00u
#define NKS_DMRS_BUILD_JOB_DEPTH_SHIFT    8
#define NKS_DMRS_BUILD_CHAN_CREDITS_MASK  0x0000F000u
#define NKS_DMRS_BUILD_CHAN_CREDITS_SHIFT 12
#define NKS_DMRS_BUILD_REPORTS_MASK       0x000F0000u
#define NKS_DMRS_BUILD_REPORTS_SHIFT      16
#define NKS_DMRS_BUILD_LAYERS(v)          ((v) & 0xFu)
#define NKS_DMRS_BUILD_ANTENNAS(v)        (((v) >> 4) & 0xFu)
#define NKS_DMRS_BUILD_JOB_DEPTH(v)       (((v) >> 8) & 0xFu)
#define NKS_DMRS_BUILD_CHAN_CREDITS(v)    (((v) >> 12) & 0xFu)
#define NKS_DMRS_BUILD_REPORTS(v)         (((v) >> 16) & 0xFu)
#define NKS_DMRS_BUILD_LARGE              0x00086484u
#define NKS_DMRS_BUILD_SMALL              0x00086442u

/* CTRL, the counter clear reads as zero */
#define NKS_DMRS_CTRL_ENABLE        (1u << 0)
#define NKS_DMRS_CTRL_CLEAR_COUNTS  (1u << 1)
#define NKS_DMRS_CTRL_RESET         0x00000001u

/* STATUS */
#define NKS_DMRS_STATUS_QUEUED_MASK       0x00000007u
#define NKS_DMRS_STATUS_QUEUED_SHIFT      0
#define NKS_DMRS_STATUS_CHAN_FREE_MASK    0x00000F00u
#define NKS_DMRS_STATUS_CHAN_FREE_SHIFT   8
#define NKS_DMRS_STATUS_REPORT_FREE_MASK  0x000F0000u
#define NKS_DMRS_STATUS_REPORT_FREE_SHIFT 16
#define NKS_DMRS_STATUS_QUEUED(v)         ((v) & 0x7u)
#define NKS_DMRS_STATUS_CHAN_FREE(v)      (((v) >> 8) & 0xFu)
#define NKS_DMRS_STATUS_REPORT_FREE(v)    (((v) >> 16) & 0xFu)
#define NKS_DMRS_STATUS_BUSY              (1u << 24)
#define NKS_DMRS_STATUS_RESET             0x00080600u

/* ERR and IRQ_MASK, ERR is write one to clear */
#define NKS_DMRS_ERR_HEADER       (1u << 0)
#define NKS_DMRS_ERR_FRAMING      (1u << 1)
#define NKS_DMRS_ERR_ORPHAN       (1u << 2)
#define NKS_DMRS_ERR_TAG          (1u << 3)
#define NKS_DMRS_ERR_ALL          0xFu
#define NKS_DMRS_ERR_RESET        0x00000000u
#define NKS_DMRS_IRQ_MASK_RESET   0x00000000u

/* JOB_COUNT, BLOCK_COUNT and SAT_COUNT saturate */
#define NKS_DMRS_COUNT_MAX        0xFFFFFFFFu
#define NKS_DMRS_COUNT_RESET      0x00000000u

#endif
