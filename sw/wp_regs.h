/* Waipu-RDC register map */
#ifndef WP_REGS_H
#define WP_REGS_H

#include <stdint.h>

/* Field helpers */
#define WP_FIELD_MASK(name) (((1u << name##_WIDTH) - 1u) << name##_SHIFT)
#define WP_FIELD_PREP(name, value) \
    ((((uint32_t)(value)) << name##_SHIFT) & WP_FIELD_MASK(name))
#define WP_FIELD_GET(name, reg) \
    ((((uint32_t)(reg)) & WP_FIELD_MASK(name)) >> name##_SHIFT)

/* Global registers */
#define WP_REG_ID          0x0000u
#define WP_REG_CTRL        0x0004u
#define WP_REG_CMD         0x0008u
#define WP_REG_STATUS      0x000Cu
#define WP_REG_IRQ_STATUS  0x0010u
#define WP_REG_IRQ_ENABLE  0x0014u

#define WP_ID_VALUE        0x57500100u

#define WP_CTRL_HOLD_EN    (1u << 0)
#define WP_CTRL_FLUSH      (1u << 1)

/* CMD fields and codes */
#define WP_CMD_OP_SHIFT     0
#define WP_CMD_OP_WIDTH     4
#define WP_CMD_TABLE_SHIFT  4
#define WP_CMD_TABLE_WIDTH  2
#define WP_CMD_BANK_SHIFT   6
#define WP_CMD_BANK_WIDTH   1

#define WP_CMD_OP_COMMIT    1u
#define WP_CMD_OP_OPEN      2u
#define WP_CMD_OP_CLOSE     3u
#define WP_CMD_OP_RETRY     4u
#define WP_CMD_OP_RELEASE   5u

#define WP_TABLE_EDGE       0u
#define WP_TABLE_CODEBOOK   1u
#define WP_TABLE_BRANCH     2u

#define WP_CMD(op, table, bank) \
    (WP_FIELD_PREP(WP_CMD_OP, op) | WP_FIELD_PREP(WP_CMD_TABLE, table) | \
     WP_FIELD_PREP(WP_CMD_BANK, bank))

/* STATUS fields */
#define WP_STATUS_ARMED          (1u << 0)
#define WP_STATUS_HELD           (1u << 1)
#define WP_STATUS_BUSY           (1u << 2)
#define WP_STATUS_BANK_OPEN_SHIFT 3
#define WP_STATUS_BANK_OPEN_WIDTH 6
#define WP_STATUS_TBLERR         (1u << 9)
#define WP_STATUS_HELD_SEQ_SHIFT 16
#define WP_STATUS_HELD_SEQ_WIDTH 8

/* Open flag of bank b of table t in STATUS */
#define WP_STATUS_BANK_OPEN(t, b) \
    (1u << (WP_STATUS_BANK_OPEN_SHIFT + 2u * (t) + (b)))

/* Interrupt causes */
#define WP_IRQ_DONE     (1u << 0)
#define WP_IRQ_FAIL     (1u << 1)
#define WP_IRQ_HOLD     (1u << 2)
#define WP_IRQ_OVERRUN  (1u << 3)
#define WP_IRQ_NOSYNC   (1u << 4)
#define WP_IRQ_TBLERR   (1u << 5)
#define WP_IRQ_WFAULT   (1u << 6)
#define WP_IRQ_FLUSH    (1u << 7)
#define WP_IRQ_ALL      0xFFu

/* Zone register sets */
#define WP_ZONE_SHADOW_BASE  0x0100u
#define WP_ZONE_ACTIVE_BASE  0x0200u
#define WP_ZONE_RETRY_BASE   0x0300u

#define WP_Z_FORMAT   0x00u
#define WP_Z_BCODE    0x04u
#define WP_Z_CODED    0x08u
#define WP_Z_TARGET   0x0Cu
#define WP_Z_DDNP(c)  (0x10u + 4u * (c))
#define WP_Z_DET      0x30u
#define WP_Z_ADAPT    0x34u
#define WP_Z_COND     0x40u
#define WP_Z_TIMING   0x44u
#define WP_Z_GAIN     0x48u
#define WP_Z_EQTAP(i) (0x4Cu + 4u * (i))
#define WP_Z_SYNC     0x60u
#define WP_Z_FRAME    0x64u
#define WP_Z_LEAD     0x68u
#define WP_Z_START    0x6Cu

#define WP_REG_SHADOW(offset) (WP_ZONE_SHADOW_BASE + (offset))
#define WP_REG_ACTIVE(offset) (WP_ZONE_ACTIVE_BASE + (offset))
#define WP_REG_RETRY(offset)  (WP_ZONE_RETRY_BASE + (offset))

/* Z_FORMAT */
#define WP_FORMAT_SIZE4K_SHIFT  0
#define WP_FORMAT_SIZE4K_WIDTH  1
#define WP_FORMAT_NB_SHIFT      1
#define WP_FORMAT_NB_WIDTH      7
#define WP_FORMAT_MB_SHIFT      8
#define WP_FORMAT_MB_WIDTH      4
#define WP_FORMAT_PPER_SHIFT    12
#define WP_FORMAT_PPER_WIDTH    7
#define WP_FORMAT_EBANK_SHIFT   19
#define WP_FORMAT_EBANK_WIDTH   1
#define WP_FORMAT_BC_EN_SHIFT   20
#define WP_FORMAT_BC_EN_WIDTH   1
#define WP_FORMAT_BC_BANK_SHIFT 21
#define WP_FORMAT_BC_BANK_WIDTH 1
#define WP_FORMAT_BT_EN_SHIFT   22
#define WP_FORMAT_BT_EN_WIDTH   1
#define WP_FORMAT_BT_BANK_SHIFT 23
#define WP_FORMAT_BT_BANK_WIDTH 1
#define WP_FORMAT_SCR_EN_SHIFT  24
#define WP_FORMAT_SCR_EN_WIDTH  1
#define WP_FORMAT_PRE_EN_SHIFT  25
#define WP_FORMAT_PRE_EN_WIDTH  1

/* Z_BCODE */
#define WP_BCODE_BC_M_SHIFT     0
#define WP_BCODE_BC_M_WIDTH     4
#define WP_BCODE_BC_N_SHIFT     4
#define WP_BCODE_BC_N_WIDTH     4
#define WP_BCODE_BT_LEN_SHIFT   8
#define WP_BCODE_BT_LEN_WIDTH   5
#define WP_BCODE_SCR_SEED_SHIFT 16
#define WP_BCODE_SCR_SEED_WIDTH 16

/* Z_CODED */
#define WP_CODED_SHIFT 0
#define WP_CODED_WIDTH 16

/* Z_TARGET, tap i at 6 * i */
#define WP_TARGET_TAP_WIDTH 6
#define WP_TARGET_TAP_SHIFT(i) (6u * (i))

/* Z_DDNP0..7 */
#define WP_DDNP_PRED_SHIFT   0
#define WP_DDNP_PRED_WIDTH   6
#define WP_DDNP_WEIGHT_SHIFT 6
#define WP_DDNP_WEIGHT_WIDTH 6
#define WP_DDNP_BIAS_SHIFT   12
#define WP_DDNP_BIAS_WIDTH   6

/* Z_DET */
#define WP_DET_PMEM_SHIFT 0
#define WP_DET_PMEM_WIDTH 7
#define WP_DET_SDET_SHIFT 7
#define WP_DET_SDET_WIDTH 4
#define WP_DET_SDEC_SHIFT 11
#define WP_DET_SDEC_WIDTH 4
#define WP_DET_GBUD_SHIFT 15
#define WP_DET_GBUD_WIDTH 3
#define WP_DET_LBUD_SHIFT 18
#define WP_DET_LBUD_WIDTH 4

/* Z_COND */
#define WP_COND_DC_SHIFT_SHIFT    0
#define WP_COND_DC_SHIFT_WIDTH    4
#define WP_COND_MRA_SHIFT         4
#define WP_COND_MRA_WIDTH         6
#define WP_COND_TA_THR_SHIFT      10
#define WP_COND_TA_THR_WIDTH      6
#define WP_COND_TA_EXT_SHIFT      16
#define WP_COND_TA_EXT_WIDTH      8
#define WP_COND_BLC_SHIFT_SHIFT   24
#define WP_COND_BLC_SHIFT_WIDTH   4

/* Z_ADAPT */
#define WP_ADAPT_EQ_GEAR_SHIFT 0
#define WP_ADAPT_EQ_GEAR_WIDTH 2
#define WP_ADAPT_EQ_GLEN_SHIFT 2
#define WP_ADAPT_EQ_GLEN_WIDTH 6

/* Z_TIMING */
#define WP_TIMING_STEP_SHIFT   0
#define WP_TIMING_STEP_WIDTH   16
#define WP_TIMING_KP_ACQ_SHIFT 16
#define WP_TIMING_KP_ACQ_WIDTH 4
#define WP_TIMING_KI_ACQ_SHIFT 20
#define WP_TIMING_KI_ACQ_WIDTH 4
#define WP_TIMING_KP_TRK_SHIFT 24
#define WP_TIMING_KP_TRK_WIDTH 4
#define WP_TIMING_KI_TRK_SHIFT 28
#define WP_TIMING_KI_TRK_WIDTH 4

/* Z_GAIN */
#define WP_GAIN_ACQ_LEN_SHIFT   0
#define WP_GAIN_ACQ_LEN_WIDTH   8
#define WP_GAIN_AGC_TGT_SHIFT   8
#define WP_GAIN_AGC_TGT_WIDTH   7
#define WP_GAIN_AGC_SHIFT_SHIFT 15
#define WP_GAIN_AGC_SHIFT_WIDTH 4
#define WP_GAIN_EQ_MU_SHIFT     19
#define WP_GAIN_EQ_MU_WIDTH     4
#define WP_GAIN_EQ_FREEZE_SHIFT 23
#define WP_GAIN_EQ_FREEZE_WIDTH 1
#define WP_GAIN_MRK_LEN_SHIFT   24
#define WP_GAIN_MRK_LEN_WIDTH   4

/* Z_EQTAP0..2, tap 4 * i + j at 8 * j of Z_EQTAP(i) */
#define WP_EQTAP_TAP_WIDTH 8
#define WP_EQTAP_REG(tap)   ((tap) / 4u)
#define WP_EQTAP_SHIFT(tap) (8u * ((tap) % 4u))

/* Z_SYNC */
#define WP_SYNC_PRI_SHIFT 0
#define WP_SYNC_PRI_WIDTH 16
#define WP_SYNC_BAK_SHIFT 16
#define WP_SYNC_BAK_WIDTH 16

/* Z_FRAME */
#define WP_FRAME_PRE_LEN_SHIFT  0
#define WP_FRAME_PRE_LEN_WIDTH  8
#define WP_FRAME_SYNC_TOL_SHIFT 8
#define WP_FRAME_SYNC_TOL_WIDTH 3
#define WP_FRAME_SYNC_WIN_SHIFT 11
#define WP_FRAME_SYNC_WIN_WIDTH 8
#define WP_FRAME_BAK_OFF_SHIFT  19
#define WP_FRAME_BAK_OFF_WIDTH  8

/* Z_LEAD and Z_START */
#define WP_LEAD_SHIFT  0
#define WP_LEAD_WIDTH  16
#define WP_START_SHIFT 0
#define WP_START_WIDTH 4

/* Channel-quality metrics */
#define WP_REG_MET_EQ_ERR_SUM   0x0400u
#define WP_REG_MET_EQ_ERR_COUNT 0x0404u
#define WP_REG_MET_SYNC_ERR     0x0408u
#define WP_REG_MET_FREQ         0x040Cu
#define WP_REG_MET_AGC_GAIN     0x0410u
#define WP_REG_MET_LOWREL       0x0414u
#define WP_REG_MET_ITER         0x0418u
#define WP_REG_MET_SECTORS      0x041Cu
#define WP_REG_MET_FAILS        0x0420u
#define WP_REG_MET_STALL_LAST   0x0424u
#define WP_REG_MET_STALL_TOTAL  0x0428u
#define WP_REG_MET_PHASE_ERR_SUM   0x042Cu
#define WP_REG_MET_PHASE_ERR_COUNT 0x0430u
#define WP_REG_MET_CUTS         0x0434u
#define WP_REG_MET_OVERRUNS     0x0438u
#define WP_REG_MET_SYNC_MISS    0x043Cu
#define WP_REG_MET_SYNC_BACKUP  0x0440u
#define WP_REG_MET_TA           0x0444u
#define WP_REG_MET_CTRL         0x047Cu

#define WP_MET_CTRL_SNAP        (1u << 0)

#define WP_MET_ITER_GLOBAL_SHIFT 0
#define WP_MET_ITER_GLOBAL_WIDTH 3
#define WP_MET_ITER_LOCAL_SHIFT  8
#define WP_MET_ITER_LOCAL_WIDTH  4
#define WP_MET_ITER_UNSAT_SHIFT  16
#define WP_MET_ITER_UNSAT_WIDTH  12

/* Table windows */
#define WP_TBL_EDGE_BASE      0x1000u
#define WP_TBL_CODEBOOK_BASE  0x1800u
#define WP_TBL_BRANCH_BASE    0x1C00u
#define WP_REG_EDGE_PARAM     0x1D00u

#define WP_TBL_EDGE(i)     (WP_TBL_EDGE_BASE + 4u * (i))
#define WP_TBL_CODEBOOK(i) (WP_TBL_CODEBOOK_BASE + 4u * (i))
#define WP_TBL_BRANCH(p)   (WP_TBL_BRANCH_BASE + 4u * (p))

#define WP_EDGE_ENTRIES      512u
#define WP_CODEBOOK_ENTRIES  256u
#define WP_BRANCH_POSITIONS  20u
#define WP_EDGE_LAYER_EDGES  64u
#define WP_EDGE_LAYERS       8u

/* Edge-list entry */
#define WP_EDGE_SHIFT_SHIFT  0
#define WP_EDGE_SHIFT_WIDTH  9
#define WP_EDGE_COLUMN_SHIFT 16
#define WP_EDGE_COLUMN_WIDTH 7
#define WP_EDGE_LAYER_END    (1u << 31)

/* EDGE_PARAM */
#define WP_EDGE_PARAM_PSHIFT_SHIFT 0
#define WP_EDGE_PARAM_PSHIFT_WIDTH 9
#define WP_EDGE_PARAM_PROW_SHIFT   16
#define WP_EDGE_PARAM_PROW_WIDTH   3

/* Codebook entry: the codeword of data word i goes to WP_TBL_CODEBOOK(i) */
#define WP_CODEBOOK_CW_SHIFT 0
#define WP_CODEBOOK_CW_WIDTH 10

/* Sector status in TUSER, a 40-bit value */
#define WP_TUSER_GET(name, tuser) \
    ((unsigned)((((uint64_t)(tuser)) >> name##_SHIFT) & \
                ((1ull << name##_WIDTH) - 1ull)))
#define WP_TUSER_OUTCOME_SHIFT 0
#define WP_TUSER_OUTCOME_WIDTH 3
#define WP_TUSER_CUT           (1ull << 3)
#define WP_TUSER_BACKUP        (1ull << 4)
#define WP_TUSER_TA            (1ull << 5)
#define WP_TUSER_RETRY         (1ull << 6)
#define WP_TUSER_INVALID       (1ull << 7)
#define WP_TUSER_SEQ_SHIFT     8
#define WP_TUSER_SEQ_WIDTH     8
#define WP_TUSER_GLOBAL_SHIFT  16
#define WP_TUSER_GLOBAL_WIDTH  3
#define WP_TUSER_LOCAL_SHIFT   19
#define WP_TUSER_LOCAL_WIDTH   4
#define WP_TUSER_UNSAT_SHIFT   23
#define WP_TUSER_UNSAT_WIDTH   12

#define WP_OUTCOME_GOOD     0u
#define WP_OUTCOME_NOCONV   1u
#define WP_OUTCOME_NOSYNC   2u
#define WP_OUTCOME_TRUNC    3u
#define WP_OUTCOME_OVERRUN  4u
#define WP_OUTCOME_FLUSHED  5u

/* Write-path registers */
#define WP_REG_WSTATUS      0x0018u
#define WP_REG_WFAULT       0x001Cu

#define WP_WSTATUS_WBUSY          (1u << 0)
#define WP_WSTATUS_WSECTORS_SHIFT 1
#define WP_WSTATUS_WSECTORS_WIDTH 2
#define WP_WSTATUS_DISCARD        (1u << 3)
#define WP_WSTATUS_WDONE_SHIFT    16
#define WP_WSTATUS_WDONE_WIDTH    16

#define WP_WFAULT_EARLY     (1u << 0)
#define WP_WFAULT_UNDERRUN  (1u << 1)
#define WP_WFAULT_DROP      (1u << 2)
#define WP_WFAULT_SHORT     (1u << 3)
#define WP_WFAULT_LONG      (1u << 4)
#define WP_WFAULT_EDGE      (1u << 5)

/* Write-path zone words, at these offsets in every zone set except retry */
#define WP_Z_PCOMP0         0x58u
#define WP_Z_PCOMP1         0x5Cu
#define WP_PCOMP_CODE_WIDTH 3
#define WP_PCOMP_CODES      16u

/* Precompensation code of entry i, 0 to 15, in Z_PCOMP0 or Z_PCOMP1 */
#define WP_PCOMP_SHIFT(i)   (3u * ((i) & 7u))

#endif
