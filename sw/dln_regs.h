/* Delano-DBF register map */

#ifndef DLN_REGS_H
#define DLN_REGS_H

#include <stdint.h>

/* Register offsets on the APB port */
#define DLN_REG_ID               0x000u
#define DLN_REG_BUILD            0x004u
#define DLN_REG_STATUS           0x008u
#define DLN_REG_LANE_EN          0x00Cu
#define DLN_REG_SYNC_TIME_LO     0x010u
#define DLN_REG_SYNC_TIME_HI     0x014u
#define DLN_REG_LINK_DROP_CYCLES 0x018u
#define DLN_REG_TIME_LO          0x01Cu
#define DLN_REG_TIME_HI          0x020u
#define DLN_REG_COMMIT_TIME_LO   0x024u
#define DLN_REG_COMMIT_TIME_HI   0x028u
#define DLN_REG_COMMIT           0x02Cu
#define DLN_REG_CANCEL           0x030u
#define DLN_REG_COMMIT_STATUS    0x034u
#define DLN_REG_PENDING          0x038u
#define DLN_REG_AXI_OPEN         0x03Cu
#define DLN_REG_EPOCH_USER       0x040u
#define DLN_REG_EPOCH_OTHER      0x044u
#define DLN_REG_MASK_SHADOW      0x048u
#define DLN_REG_MASK_ACTIVE      0x04Cu
#define DLN_REG_IRQ_STATUS       0x050u
#define DLN_REG_IRQ_ENABLE       0x054u
#define DLN_REG_LANE_MARK_PERIOD 0x058u
#define DLN_REG_AUX_CHANGED      0x05Cu
#define DLN_REG_DELTA            0x0A0u
#define DLN_REG_R_FLOOR          0x0A4u
#define DLN_REG_POWER_FRAMES     0x0A8u
#define DLN_REG_POWER_TAG        0x0ACu

/* Register arrays: b is a beam (user beams, then auxiliary beams for COMB_SAT),
   u a user beam and e an element */
#define DLN_REG_ADAPT_CTRL(b)    (0x080u + 4u * (uint32_t)(b))
#define DLN_REG_SOLVER_STATUS(u) (0x0B0u + 4u * (uint32_t)(u))
#define DLN_REG_COMB_SAT(b)      (0x100u + 4u * (uint32_t)(b))
#define DLN_REG_CANC_SAT(u)      (0x140u + 4u * (uint32_t)(u))
#define DLN_REG_OUT_DROP(u)      (0x150u + 4u * (uint32_t)(u))
#define DLN_REG_SKIPS(u)         (0x160u + 4u * (uint32_t)(u))
#define DLN_REG_FAULTS(u)        (0x170u + 4u * (uint32_t)(u))
#define DLN_REG_HELD(u)          (0x180u + 4u * (uint32_t)(u))
#define DLN_REG_POSTS(u)         (0x190u + 4u * (uint32_t)(u))
#define DLN_REG_POWER_MAIN(u)    (0x1A0u + 8u * (uint32_t)(u))
#define DLN_REG_POWER_CANC(u)    (0x1A4u + 8u * (uint32_t)(u))
#define DLN_REG_GAPS(e)          (0x200u + 16u * (uint32_t)(e))
#define DLN_REG_UNDERRUNS(e)     (0x204u + 16u * (uint32_t)(e))
#define DLN_REG_OVERRUNS(e)      (0x208u + 16u * (uint32_t)(e))
#define DLN_REG_LINK_DROPS(e)    (0x20Cu + 16u * (uint32_t)(e))
#define DLN_REG_MISSED_MARKS(e)  (0x400u + 4u * (uint32_t)(e))

#define DLN_ID_VALUE 0x444C4E10u
#define DLN_ID_MAJOR_SHIFT 4u
#define DLN_ID_MAJOR_MASK  0x000000F0u
#define DLN_ID_MINOR_SHIFT 0u
#define DLN_ID_MINOR_MASK  0x0000000Fu

/* BUILD */
#define DLN_BUILD_N_ELEM_SHIFT 0u
#define DLN_BUILD_N_ELEM_MASK  0x000000FFu
#define DLN_BUILD_N_USER_SHIFT 8u
#define DLN_BUILD_N_USER_MASK  0x0000FF00u
#define DLN_BUILD_N_AUX_SHIFT  16u
#define DLN_BUILD_N_AUX_MASK   0x00FF0000u
#define DLN_BUILD_N_SUB_SHIFT  24u
#define DLN_BUILD_N_SUB_MASK   0xFF000000u

/* STATUS */
#define DLN_STATUS_INIT_DONE  0x00000001u
#define DLN_STATUS_ALIGNING   0x00000002u
#define DLN_STATUS_RUNNING    0x00000004u
#define DLN_STATUS_GEN_SHIFT  4u
#define DLN_STATUS_GEN_MASK   0x000000F0u

/* SYNC_TIME_LO keeps the time on a frame boundary */
#define DLN_SYNC_TIME_LO_MASK 0xFFFFFFF0u

/* LINK_DROP_CYCLES */
#define DLN_LINK_DROP_CYCLES_MASK  0x0000FFFFu
#define DLN_LINK_DROP_CYCLES_RESET 64u

/* LANE_MARK_PERIOD: 0 turns the slip check off, other values round down to a power
   of two of at least 64 */
#define DLN_LANE_MARK_PERIOD_MASK  0x0000FFFFu
#define DLN_LANE_MARK_PERIOD_MIN   64u

/* Targets in COMMIT, CANCEL, PENDING and AXI_OPEN */
#define DLN_TGT_USER(b)      (1u << (uint32_t)(b))
#define DLN_TGT_AUX          0x00000100u
#define DLN_TGT_CAL          0x00000200u
#define DLN_TGT_MASK         0x00000400u
#define DLN_COMMIT_EPOCH_SHIFT 16u
#define DLN_COMMIT_EPOCH_MASK  0x00FF0000u

/* A commit time must be a frame start at least this many samples ahead */
#define DLN_COMMIT_MIN_LEAD 64u
#define DLN_FRAME_LEN       16u

/* COMMIT_STATUS */
#define DLN_CSTAT_COMMIT_SHIFT 0u
#define DLN_CSTAT_COMMIT_MASK  0x0000000Fu
#define DLN_CSTAT_CANCEL_SHIFT 4u
#define DLN_CSTAT_CANCEL_MASK  0x000000F0u
#define DLN_CSTAT_SYNC_SHIFT   8u
#define DLN_CSTAT_SYNC_MASK    0x00000F00u

/* Commit, cancel and sync codes */
#define DLN_CODE_OK          0u
#define DLN_CODE_UNALIGNED   1u
#define DLN_CODE_LATE        2u
#define DLN_CODE_PENDING     3u
#define DLN_CODE_AXI_OPEN    4u
#define DLN_CODE_NO_TARGET   5u
#define DLN_CODE_NO_TIME     6u
#define DLN_CODE_SYNC_CANCEL 7u
#define DLN_CODE_CANCEL_OK   8u
#define DLN_CODE_CANCEL_LATE 9u
#define DLN_CODE_CANCEL_NONE 10u

/* EPOCH_USER and EPOCH_OTHER */
#define DLN_EPOCH_USER_SHIFT(b) (8u * (uint32_t)(b))
#define DLN_EPOCH_AUX_SHIFT     0u
#define DLN_EPOCH_CAL_SHIFT     8u
#define DLN_EPOCH_MASK_SHIFT    16u
#define DLN_EPOCH_FIELD_MASK    0xFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define DLN_IRQ_COMMIT_ERR  0x00000001u
#define DLN_IRQ_CANCEL_ERR  0x00000002u
#define DLN_IRQ_SYNC_CANCEL 0x00000004u
#define DLN_IRQ_ALIGN_FAIL  0x00000008u
#define DLN_IRQ_LINK_DROP   0x00000010u
#define DLN_IRQ_LANE_ERR    0x00000020u
#define DLN_IRQ_COMB_SAT    0x00000040u
#define DLN_IRQ_CANC_SAT    0x00000080u
#define DLN_IRQ_OUT_DROP    0x00000100u
#define DLN_IRQ_AXI_ERR      0x00000200u
#define DLN_IRQ_SOLVER_FAULT 0x00000400u
#define DLN_IRQ_ALL          0x000007FFu

/* ADAPT_CTRL; writing RESET requests an adapt reset of the beam, it reads as zero */
#define DLN_ADAPT_ENABLE       0x00000001u
#define DLN_ADAPT_RESET        0x00000002u
#define DLN_ADAPT_LAMBDA_SHIFT 4u
#define DLN_ADAPT_LAMBDA_MASK  0x000000F0u
#define DLN_ADAPT_INPUT_SHIFT  8u
#define DLN_ADAPT_INPUT_MASK   0x00000F00u
#define DLN_ADAPT_AUX_SEL_SHIFT 16u
#define DLN_ADAPT_AUX_SEL_MASK  0x00FF0000u

/* DELTA and R_FLOOR, in units of 2^-8 of a snapshot LSB */
#define DLN_SOLVER_WORD_MASK 0x03FFFFFFu
#define DLN_DELTA_RESET      0x400u
#define DLN_R_FLOOR_RESET    0x800u

/* SOLVER_STATUS */
#define DLN_SOLVER_STATUS_FAULT   0x00000001u
#define DLN_SOLVER_STATUS_WAITING 0x00000002u

/* POWER_FRAMES holds log2 of the frames in a power measurement */
#define DLN_POWER_FRAMES_MASK  0x0000000Fu
#define DLN_POWER_FRAMES_RESET 10u

/* Weight loader address map on the AXI4 port, 4 KiB per region */
#define DLN_AXI_REGION_SIZE    0x1000u
#define DLN_AXI_USER_BASE(b)   (0x00000u + 0x1000u * (uint32_t)(b))
#define DLN_AXI_AUX_BASE(a)    (0x08000u + 0x1000u * (uint32_t)(a))
#define DLN_AXI_CAL_BASE       0x10000u
#define DLN_AXI_WEIGHT_OFFSET(k, e) ((32u * (uint32_t)(k) + (uint32_t)(e)) * 4u)
#define DLN_AXI_CAL_OFFSET(e)  (4u * (uint32_t)(e))
#define DLN_AXI_BEAT_BYTES     16u
#define DLN_AXI_MAX_BEATS      256u

/* Complex Q2.14 word: real part in bits 15:0, imaginary part in bits 31:16 */
#define DLN_CPX(re, im) (((uint32_t)(uint16_t)(im) << 16) | (uint32_t)(uint16_t)(re))
#define DLN_Q14_ONE     0x4000
#define DLN_CAL_UNITY   0x00004000u

#endif /* DLN_REGS_H */
