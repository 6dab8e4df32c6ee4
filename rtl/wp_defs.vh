// Waipu-RDC shared definitions
`ifndef WP_DEFS_VH
`define WP_DEFS_VH

// ADC bus and front-end beats
`define WP_LANES 4
`define WP_ADC_W 6
`define WP_ADC_BUS_W 24
`define WP_SMP_W 8
`define WP_BEAT_W 32
`define WP_NCO_W 24

// Code geometry
`define WP_Z 384
`define WP_NB_MAX 96
`define WP_MB_MAX 8
`define WP_NB_W 7
`define WP_MB_W 4
`define WP_BLK_W 7
`define WP_CW_BITS_MAX 36864
`define WP_BEAT_IDX_W 14
`define WP_BIT_IDX_W 16

// LLRs
`define WP_LLR_W 6
`define WP_LLR_MAX 31
`define WP_APP_W 9
`define WP_CMSG_W 6

// Buffer geometry
`define WP_SLOTS 4
`define WP_SLOT_W 2
`define WP_STORES 6
`define WP_STORE_W 3
`define WP_WORD_LEN 32
`define WP_WORD_IDX_W 11
`define WP_SWORD_W 288
`define WP_LWORD_W 192
`define WP_DWORD_W 480
`define WP_BLK_LLR_W 2304
`define WP_REL_ADDR_W 10

// Detector array
`define WP_ENGINES 8
`define WP_ENG_W 3
`define WP_WIN_LEN 512
`define WP_WARMUP 32
`define WP_PMEM_MIN 16
`define WP_PMEM_MAX 64
`define WP_STATES 16
`define WP_DDNP_STAGES 7
`define WP_END_MASK_STEPS 8
`define WP_CARRY_GROUP_W 3
`define WP_BT_POS 20
`define WP_BT_POS_W 5

// Tables
`define WP_TSEL_W 2
`define WP_TSEL_EDGE 2'd0
`define WP_TSEL_CODEBOOK 2'd1
`define WP_TSEL_BRANCH 2'd2
`define WP_TADDR_W 10
`define WP_EDGE_MAX 512
`define WP_EDGE_IDX_W 9
`define WP_LAYER_EDGE_MAX 64
`define WP_EDGE_W 17
`define WP_EDGE_SHIFT_LSB 0
`define WP_EDGE_SHIFT_W 9
`define WP_EDGE_COL_LSB 9
`define WP_EDGE_COL_W 7
`define WP_EDGE_END_BIT 16
`define WP_CB_ENTRIES 256
`define WP_CB_CW_W 10
`define WP_CB_DATA_W 8
`define WP_INV_ENTRIES 1024

// Edge-list write data on the table bus
`define WP_TEDGE_SHIFT_LSB 0
`define WP_TEDGE_COL_LSB 16
`define WP_TEDGE_END_BIT 31

// Sector outcome codes
`define WP_OUT_W 3
`define WP_OUT_GOOD 3'd0
`define WP_OUT_NOCONV 3'd1
`define WP_OUT_NOSYNC 3'd2
`define WP_OUT_TRUNC 3'd3
`define WP_OUT_OVERRUN 3'd4
`define WP_OUT_FLUSHED 3'd5

// Front-end sector end status
`define WP_FE_ST_W 2
`define WP_FE_ST_OK 2'd0
`define WP_FE_ST_NOSYNC 2'd1
`define WP_FE_ST_TRUNC 2'd2

// TUSER fields
`define WP_TUSER_W 40
`define WP_TU_OUT_LSB 0
`define WP_TU_CUT_BIT 3
`define WP_TU_BACKUP_BIT 4
`define WP_TU_TA_BIT 5
`define WP_TU_RETRY_BIT 6
`define WP_TU_INVALID_BIT 7
`define WP_TU_SEQ_LSB 8
`define WP_TU_SEQ_W 8
`define WP_TU_GLOB_LSB 16
`define WP_TU_GLOB_W 3
`define WP_TU_LOC_LSB 19
`define WP_TU_LOC_W 4
`define WP_TU_UNSAT_LSB 23
`define WP_TU_UNSAT_W 12

// Per-sector binding record, format part
`define WP_B_SIZE4K_BIT 0
`define WP_B_NB_LSB 1
`define WP_B_MB_LSB 8
`define WP_B_PPER_LSB 12
`define WP_B_PPER_W 7
`define WP_B_EBANK_BIT 19
`define WP_B_BC_EN_BIT 20
`define WP_B_BC_M_LSB 21
`define WP_B_BC_N_LSB 25
`define WP_B_BC_MN_W 4
`define WP_B_BC_BANK_BIT 29
`define WP_B_BT_EN_BIT 30
`define WP_B_BT_BANK_BIT 31
`define WP_B_BT_LEN_LSB 32
`define WP_B_SCR_EN_BIT 37
`define WP_B_SCR_SEED_LSB 38
`define WP_B_SCR_SEED_W 16
`define WP_B_PRE_EN_BIT 54
`define WP_B_START_LSB 55
`define WP_B_CODED_LSB 59
`define WP_B_CODED_W 16
`define WP_B_TARGET_LSB 75
`define WP_TAP_W 6
`define WP_TARGET_W 30

// Per-sector binding record, tuning part (replaced by a retry)
`define WP_B_TUNE_LSB 105
`define WP_B_DDNP_LSB 105
`define WP_DDNP_SET_W 18
`define WP_DDNP_W 144
`define WP_B_PMEM_LSB 249
`define WP_B_PMEM_W 7
`define WP_B_GBUD_LSB 256
`define WP_B_GBUD_W 3
`define WP_B_LBUD_LSB 259
`define WP_B_LBUD_W 4
`define WP_B_SDET_LSB 263
`define WP_B_SDEC_LSB 267
`define WP_B_SCALE_W 4
`define WP_TUNE_W 166
`define WP_BIND_W 271

// Front-end settings record
`define WP_F_DC_SHIFT_LSB 0
`define WP_F_MRA_LSB 4
`define WP_F_TA_THR_LSB 10
`define WP_F_TA_EXT_LSB 16
`define WP_F_STEP_LSB 24
`define WP_F_STEP_W 16
`define WP_F_KP_ACQ_LSB 40
`define WP_F_KI_ACQ_LSB 44
`define WP_F_KP_TRK_LSB 48
`define WP_F_KI_TRK_LSB 52
`define WP_F_ACQ_LEN_LSB 56
`define WP_F_AGC_TGT_LSB 64
`define WP_F_AGC_SHIFT_LSB 71
`define WP_F_EQ_MU_LSB 75
`define WP_F_EQ_FREEZE_BIT 79
`define WP_F_EQ_TAPS_LSB 80
`define WP_EQ_TAPS 10
`define WP_EQ_TAP_W 8
`define WP_F_TARGET_LSB 160
`define WP_F_PRE_LEN_LSB 190
`define WP_F_SYNC_PRI_LSB 198
`define WP_F_SYNC_BAK_LSB 214
`define WP_SYNC_W 16
`define WP_F_SYNC_TOL_LSB 230
`define WP_F_SYNC_WIN_LSB 233
`define WP_F_BAK_OFF_LSB 241
`define WP_F_LEAD_LSB 249
`define WP_F_NB_LSB 265
`define WP_F_BLC_SHIFT_LSB 272
`define WP_F_EQ_GEAR_LSB 276
`define WP_F_EQ_GLEN_LSB 278
`define WP_F_MRK_LEN_LSB 284
`define WP_FECFG_W 288
`define WP_BASE_W 11

// Commands from control to the scheduler
`define WP_SCMD_W 1
`define WP_SCMD_RETRY 1'b0
`define WP_SCMD_RELEASE 1'b1

// Interrupt causes
`define WP_IRQ_W 8
`define WP_IRQ_DONE 0
`define WP_IRQ_FAIL 1
`define WP_IRQ_HOLD 2
`define WP_IRQ_OVERRUN 3
`define WP_IRQ_NOSYNC 4
`define WP_IRQ_TBLERR 5
`define WP_IRQ_WFAULT 6
`define WP_IRQ_FLUSH 7

// Metrics read port
`define WP_MET_ADDR_W 5

// Write path
`define WP_WBUFS 2
`define WP_WBUF_W 1
`define WP_WSEQ_W 3
`define WP_WSEQS 8
`define WP_BEATS_4K 512
`define WP_BEATS_512 64
`define WP_BEAT_CNT_W 10
`define WP_PCOMP_W 3
`define WP_PCOMP_CODES 16
`define WP_PCOMP_TABLE_W 48
`define WP_GROUP_W 4
`define WP_GROUP_PCOMP_W 12
`define WP_POST_LEN 16
`define WP_EDGE_PARAM_ADDR 10'h3FF
`define WP_PARAM_PSHIFT_LSB 0
`define WP_PARAM_PROW_LSB 16
`define WP_PROW_W 3

// Write binding record
`define WP_W_SIZE4K_BIT 0
`define WP_W_NB_LSB 1
`define WP_W_MB_LSB 8
`define WP_W_PPER_LSB 12
`define WP_W_EBANK_BIT 19
`define WP_W_BC_EN_BIT 20
`define WP_W_BC_BANK_BIT 21
`define WP_W_BC_M_LSB 22
`define WP_W_BC_N_LSB 26
`define WP_W_SCR_EN_BIT 30
`define WP_W_PRE_EN_BIT 31
`define WP_W_SCR_SEED_LSB 32
`define WP_W_PRE_LEN_LSB 48
`define WP_W_SYNC_PRI_LSB 56
`define WP_W_SYNC_BAK_LSB 72
`define WP_W_BAK_OFF_LSB 88
`define WP_W_PCOMP_LSB 96
`define WP_WBIND_W 144

// Write faults, WFAULT bit numbers
`define WP_WFAULT_W 6
`define WP_WFAULT_EARLY 0
`define WP_WFAULT_UNDERRUN 1
`define WP_WFAULT_DROP 2
`define WP_WFAULT_SHORT 3
`define WP_WFAULT_LONG 4
`define WP_WFAULT_EDGE 5

`endif
