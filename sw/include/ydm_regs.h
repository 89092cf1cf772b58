#ifndef YDM_REGS_H
#define YDM_REGS_H

#include <stdint.h>

#define YDM_FIELD(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define YDM_FIELD_GET(name, reg) (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)

/* control and status */
#define YDM_CTRL                      0x0000u
#define YDM_CTRL_INIT                 (1u << 0)
#define YDM_CTRL_SWITCH               (1u << 1)
#define YDM_CTRL_DRAIN                (1u << 2)
#define YDM_CTRL_SNAPSHOT             (1u << 3)
#define YDM_CTRL_COUNTER_CLEAR        (1u << 4)
#define YDM_CTRL_SWITCH_POINT_SHIFT   8
#define YDM_CTRL_SWITCH_POINT_MASK    0x00000300u

#define YDM_STATUS                    0x0004u
#define YDM_STATUS_CFG_STATE          (1u << 0)
#define YDM_STATUS_SWITCH_BUSY        (1u << 1)
#define YDM_STATUS_SWITCH_IGNORED     (1u << 2)
#define YDM_STATUS_CUR_POINT_SHIFT    4
#define YDM_STATUS_CUR_POINT_MASK     0x00000030u

#define YDM_IRQ_ENABLE                0x0008u
#define YDM_IRQ_STATUS                0x000Cu
#define YDM_IRQ_SWITCH_DONE           (1u << 0)
#define YDM_IRQ_SWITCH_IGNORED        (1u << 1)
#define YDM_IRQ_ECC_UNCORRECTABLE     (1u << 2)

#define YDM_BUILD                     0x0010u
#define YDM_BUILD_CHANNELS_SHIFT      0
#define YDM_BUILD_CHANNELS_MASK       0x000000FFu
#define YDM_BUILD_PORTS_SHIFT         8
#define YDM_BUILD_PORTS_MASK          0x0000FF00u
#define YDM_BUILD_RDQ_DEPTH_SHIFT     16
#define YDM_BUILD_RDQ_DEPTH_MASK      0x00FF0000u
#define YDM_BUILD_WRQ_DEPTH_SHIFT     24
#define YDM_BUILD_WRQ_DEPTH_MASK      0xFF000000u

#define YDM_CHAN_STATUS(c)            (0x0020u + 0x4u * (uint32_t)(c))
#define YDM_CHAN_STATUS_INIT_DONE     (1u << 0)
#define YDM_CHAN_STATUS_SEQ_BUSY      (1u << 1)
#define YDM_CHAN_STATUS_POWER_SHIFT   2
#define YDM_CHAN_STATUS_POWER_MASK    0x0000000Cu
#define YDM_CHAN_STATUS_POINT_SHIFT   4
#define YDM_CHAN_STATUS_POINT_MASK    0x00000030u
#define YDM_CHAN_STATUS_SWITCH_IGNORED (1u << 6)
#define YDM_CHAN_STATUS_RDQ_EMPTY     (1u << 7)
#define YDM_CHAN_STATUS_WRQ_EMPTY     (1u << 8)
#define YDM_CHAN_STATUS_REF_LIMIT_LOW (1u << 9)

#define YDM_POWER_ACTIVE              0u
#define YDM_POWER_PD                  1u
#define YDM_POWER_SR                  2u

/* timing sets, word w of the set of point p */
#define YDM_NUM_POINTS                4u
#define YDM_TSET(p, w)                (0x0100u + 0x40u * (uint32_t)(p) + 0x4u * (uint32_t)(w))

#define YDM_TSET_T_RCD_WORD           0
#define YDM_TSET_T_RCD_SHIFT          0
#define YDM_TSET_T_RCD_MASK           0x000000FFu
#define YDM_TSET_T_RP_WORD            0
#define YDM_TSET_T_RP_SHIFT           8
#define YDM_TSET_T_RP_MASK            0x0000FF00u
#define YDM_TSET_T_RPAB_WORD          0
#define YDM_TSET_T_RPAB_SHIFT         16
#define YDM_TSET_T_RPAB_MASK          0x00FF0000u
#define YDM_TSET_T_RAS_WORD           0
#define YDM_TSET_T_RAS_SHIFT          24
#define YDM_TSET_T_RAS_MASK           0xFF000000u

#define YDM_TSET_T_RC_WORD            1
#define YDM_TSET_T_RC_SHIFT           0
#define YDM_TSET_T_RC_MASK            0x000000FFu
#define YDM_TSET_T_RRD_WORD           1
#define YDM_TSET_T_RRD_SHIFT          8
#define YDM_TSET_T_RRD_MASK           0x0000FF00u
#define YDM_TSET_T_FAW_WORD           1
#define YDM_TSET_T_FAW_SHIFT          16
#define YDM_TSET_T_FAW_MASK           0x00FF0000u
#define YDM_TSET_T_CCD_S_WORD         1
#define YDM_TSET_T_CCD_S_SHIFT        24
#define YDM_TSET_T_CCD_S_MASK         0xFF000000u

#define YDM_TSET_T_CCD_L_WORD         2
#define YDM_TSET_T_CCD_L_SHIFT        0
#define YDM_TSET_T_CCD_L_MASK         0x000000FFu
#define YDM_TSET_T_WTR_S_WORD         2
#define YDM_TSET_T_WTR_S_SHIFT        8
#define YDM_TSET_T_WTR_S_MASK         0x0000FF00u
#define YDM_TSET_T_WTR_L_WORD         2
#define YDM_TSET_T_WTR_L_SHIFT        16
#define YDM_TSET_T_WTR_L_MASK         0x00FF0000u
#define YDM_TSET_T_RTW_WORD           2
#define YDM_TSET_T_RTW_SHIFT          24
#define YDM_TSET_T_RTW_MASK           0xFF000000u

#define YDM_TSET_T_WR_WORD            3
#define YDM_TSET_T_WR_SHIFT           0
#define YDM_TSET_T_WR_MASK            0x000000FFu
#define YDM_TSET_T_RTP_WORD           3
#define YDM_TSET_T_RTP_SHIFT          8
#define YDM_TSET_T_RTP_MASK           0x0000FF00u
#define YDM_TSET_T_PPD_WORD           3
#define YDM_TSET_T_PPD_SHIFT          16
#define YDM_TSET_T_PPD_MASK           0x00FF0000u
#define YDM_TSET_T_RFCPB_WORD         3
#define YDM_TSET_T_RFCPB_SHIFT        24
#define YDM_TSET_T_RFCPB_MASK         0xFF000000u

#define YDM_TSET_T_RFCAB_WORD         4
#define YDM_TSET_T_RFCAB_SHIFT        0
#define YDM_TSET_T_RFCAB_MASK         0x000000FFu
#define YDM_TSET_T_PBR2ACT_WORD       4
#define YDM_TSET_T_PBR2ACT_SHIFT      8
#define YDM_TSET_T_PBR2ACT_MASK       0x0000FF00u
#define YDM_TSET_T_PBR2PBR_WORD       4
#define YDM_TSET_T_PBR2PBR_SHIFT      16
#define YDM_TSET_T_PBR2PBR_MASK       0x00FF0000u
#define YDM_TSET_T_MRW_WORD           4
#define YDM_TSET_T_MRW_SHIFT          24
#define YDM_TSET_T_MRW_MASK           0xFF000000u

#define YDM_TSET_T_MRR_WORD           5
#define YDM_TSET_T_MRR_SHIFT          0
#define YDM_TSET_T_MRR_MASK           0x000000FFu
#define YDM_TSET_T_MRD_WORD           5
#define YDM_TSET_T_MRD_SHIFT          8
#define YDM_TSET_T_MRD_MASK           0x0000FF00u
#define YDM_TSET_T_XP_WORD            5
#define YDM_TSET_T_XP_SHIFT           16
#define YDM_TSET_T_XP_MASK            0x00FF0000u
#define YDM_TSET_T_CKE_WORD           5
#define YDM_TSET_T_CKE_SHIFT          24
#define YDM_TSET_T_CKE_MASK           0xFF000000u

#define YDM_TSET_T_XSR_WORD           6
#define YDM_TSET_T_XSR_SHIFT          0
#define YDM_TSET_T_XSR_MASK           0x000003FFu
#define YDM_TSET_T_SR_WORD            6
#define YDM_TSET_T_SR_SHIFT           16
#define YDM_TSET_T_SR_MASK            0x00FF0000u
#define YDM_TSET_RATIO_WORD           6
#define YDM_TSET_RATIO_SHIFT          24
#define YDM_TSET_RATIO_MASK           0x03000000u
#define YDM_RATIO_16                  0u
#define YDM_RATIO_8                   1u
#define YDM_RATIO_4                   2u

#define YDM_TSET_T_REFI_WORD          7
#define YDM_TSET_T_REFI_SHIFT         0
#define YDM_TSET_T_REFI_MASK          0x0000FFFFu
#define YDM_TSET_RL_WORD              7
#define YDM_TSET_RL_SHIFT             16
#define YDM_TSET_RL_MASK              0x003F0000u
#define YDM_TSET_WL_WORD              7
#define YDM_TSET_WL_SHIFT             24
#define YDM_TSET_WL_MASK              0x3F000000u

/* address map, writable only in the configuration state */
#define YDM_MAP_CHAN                  0x0200u
#define YDM_MAP_CHAN_POS0_SHIFT       0
#define YDM_MAP_CHAN_POS0_MASK        0x0000003Fu
#define YDM_MAP_CHAN_POS1_SHIFT       8
#define YDM_MAP_CHAN_POS1_MASK        0x00003F00u

#define YDM_MAP_BANK                  0x0204u
#define YDM_MAP_BG_POS0_SHIFT         0
#define YDM_MAP_BG_POS0_MASK          0x0000003Fu
#define YDM_MAP_BG_POS1_SHIFT         8
#define YDM_MAP_BG_POS1_MASK          0x00003F00u
#define YDM_MAP_BA_POS0_SHIFT         16
#define YDM_MAP_BA_POS0_MASK          0x003F0000u
#define YDM_MAP_BA_POS1_SHIFT         24
#define YDM_MAP_BA_POS1_MASK          0x3F000000u

#define YDM_MAP_ROWCOL                0x0208u
#define YDM_MAP_COL_POS_SHIFT         0
#define YDM_MAP_COL_POS_MASK          0x0000003Fu
#define YDM_MAP_ROW_POS_SHIFT         8
#define YDM_MAP_ROW_POS_MASK          0x00003F00u

#define YDM_MAP_XOR                   0x020Cu
#define YDM_MAP_XOR_POS_SHIFT(b)      (8u * (uint32_t)(b))
#define YDM_MAP_XOR_POS_MASK(b)       (0x3Fu << YDM_MAP_XOR_POS_SHIFT(b))

#define YDM_MAP_XOR_EN                0x0210u
#define YDM_MAP_XOR_EN_SHIFT          0
#define YDM_MAP_XOR_EN_MASK           0x0000000Fu

#define YDM_MAP_SIZE                  0x0214u
#define YDM_MAP_MEM_SIZE_MB_SHIFT     0
#define YDM_MAP_MEM_SIZE_MB_MASK      0x001FFFFFu

/* ports, writable only in the configuration state */
#define YDM_PORT(n)                   (0x0240u + 0x4u * (uint32_t)(n))
#define YDM_PORT_RB_QUOTA_SHIFT       0
#define YDM_PORT_RB_QUOTA_MASK        0x0000007Fu
#define YDM_PORT_AGE_LIMIT_SHIFT      8
#define YDM_PORT_AGE_LIMIT_MASK       0x0000FF00u
#define YDM_PORT_INTERLEAVE_DIS       (1u << 16)

/* scheduler */
#define YDM_SCHED_WM                  0x0280u
#define YDM_SCHED_WR_HIGH_WM_SHIFT    0
#define YDM_SCHED_WR_HIGH_WM_MASK     0x0000007Fu
#define YDM_SCHED_WR_LOW_WM_SHIFT     8
#define YDM_SCHED_WR_LOW_WM_MASK      0x00007F00u
#define YDM_SCHED_MIN_BATCH_SHIFT     16
#define YDM_SCHED_MIN_BATCH_MASK      0x003F0000u

#define YDM_SCHED_AGE                 0x0284u
#define YDM_SCHED_AGE_CAP_SHIFT       0
#define YDM_SCHED_AGE_CAP_MASK        0x00000FFFu

#define YDM_SCHED_PAGE                0x0288u
#define YDM_SCHED_PAGE_POLICY_SHIFT   0
#define YDM_SCHED_PAGE_POLICY_MASK    0x00000003u
#define YDM_PAGE_OPEN                 0u
#define YDM_PAGE_CLOSED               1u
#define YDM_PAGE_ADAPTIVE             2u
#define YDM_SCHED_FAST_ACT_EN         (1u << 4)
#define YDM_SCHED_PAGE_TIMEOUT_SHIFT  8
#define YDM_SCHED_PAGE_TIMEOUT_MASK   0x0000FF00u
#define YDM_SCHED_PAGE_TIMEOUT_MIN_SHIFT 16
#define YDM_SCHED_PAGE_TIMEOUT_MIN_MASK 0x00FF0000u
#define YDM_SCHED_PAGE_TIMEOUT_MAX_SHIFT 24
#define YDM_SCHED_PAGE_TIMEOUT_MAX_MASK 0xFF000000u

/* refresh */
#define YDM_REF_CTRL                  0x02C0u
#define YDM_REF_ENABLE                (1u << 0)
#define YDM_REF_PER_BANK              (1u << 1)
#define YDM_REF_TEMP_ENABLE           (1u << 2)
#define YDM_REF_CAL_ENABLE            (1u << 3)
#define YDM_REF_POSTPONE_LIMIT_SHIFT  8
#define YDM_REF_POSTPONE_LIMIT_MASK   0x00003F00u
#define YDM_REF_PULLIN_LIMIT_SHIFT    16
#define YDM_REF_PULLIN_LIMIT_MASK     0x000F0000u
/* PAYDOWN_THRESHOLD has no effect */
#define YDM_REF_PAYDOWN_THRESHOLD_SHIFT 24
#define YDM_REF_PAYDOWN_THRESHOLD_MASK 0x3F000000u

#define YDM_REF_FALLBACK              0x02C4u
#define YDM_REF_FALLBACK_CYCLES_SHIFT 0
#define YDM_REF_FALLBACK_CYCLES_MASK  0x0000FFFFu

#define YDM_REF_TEMP                  0x02C8u
#define YDM_REF_TEMP_INTERVAL_SHIFT   0
#define YDM_REF_TEMP_INTERVAL_MASK    0x00FFFFFFu

#define YDM_REF_TEMP_MR               0x02CCu
#define YDM_REF_TEMP_MR_ADDR_SHIFT    0
#define YDM_REF_TEMP_MR_ADDR_MASK     0x000000FFu
#define YDM_REF_TEMP_MASK_SHIFT       8
#define YDM_REF_TEMP_MASK_MASK        0x0000FF00u
#define YDM_REF_TEMP_SHIFT_SHIFT      16
#define YDM_REF_TEMP_SHIFT_MASK       0x00070000u

#define YDM_REF_DERATE                0x02D0u
#define YDM_REF_DERATE_SHIFT(i)       (3u * (uint32_t)(i))
#define YDM_REF_DERATE_MASK(i)        (0x7u << YDM_REF_DERATE_SHIFT(i))

#define YDM_REF_CAL                   0x02D4u
#define YDM_REF_CAL_INTERVAL_SHIFT    0
#define YDM_REF_CAL_INTERVAL_MASK     0x00FFFFFFu
#define YDM_REF_CAL_SEQ_ENTRY_SHIFT   24
#define YDM_REF_CAL_SEQ_ENTRY_MASK    0x3F000000u

/* power and phy */
#define YDM_POWER_CTRL                0x0300u
#define YDM_POWER_PD_ENABLE           (1u << 0)
#define YDM_POWER_SR_ENABLE           (1u << 1)

#define YDM_POWER_PD_IDLE             0x0304u
#define YDM_POWER_PD_IDLE_SHIFT       0
#define YDM_POWER_PD_IDLE_MASK        0x0000FFFFu

#define YDM_POWER_SR_IDLE             0x0308u
#define YDM_POWER_SR_IDLE_SHIFT       0
#define YDM_POWER_SR_IDLE_MASK        0x000FFFFFu

#define YDM_PHY_UPD                   0x0310u
#define YDM_PHY_UPD_WINDOW_SHIFT      0
#define YDM_PHY_UPD_WINDOW_MASK       0x00000FFFu

/* PHY_LOCK has no effect, the frequency handshake waits for the acknowledge */
#define YDM_PHY_LOCK                  0x0314u
#define YDM_PHY_LOCK_TIMEOUT_SHIFT    0
#define YDM_PHY_LOCK_TIMEOUT_MASK     0x0000FFFFu

/* inline ecc, ECC_CTRL, ECC_FILL and ECC_INIT writable only in the configuration state */
#define YDM_ECC_CTRL                  0x0380u
#define YDM_ECC_EN                    (1u << 0)
#define YDM_ECC_COLHI_POS_SHIFT       8
#define YDM_ECC_COLHI_POS_MASK        0x00003F00u

#define YDM_ECC_FILL                  0x0384u
#define YDM_ECC_FILL_LINES_SHIFT      0
#define YDM_ECC_FILL_LINES_MASK       0x0000000Fu

#define YDM_ECC_INIT                  0x0388u
#define YDM_ECC_INIT_ROWS_SHIFT       0
#define YDM_ECC_INIT_ROWS_MASK        0x0007FFFFu

#define YDM_ECC_INJECT                0x038Cu
#define YDM_ECC_INJECT_ARM            (1u << 0)
#define YDM_ECC_INJECT_TWO_BITS       (1u << 1)
#define YDM_ECC_INJECT_CHANNEL_SHIFT  4
#define YDM_ECC_INJECT_CHANNEL_MASK   0x00000030u
#define YDM_ECC_INJECT_BIT_A_SHIFT    8
#define YDM_ECC_INJECT_BIT_A_MASK     0x00000700u
#define YDM_ECC_INJECT_BIT_B_SHIFT    12
#define YDM_ECC_INJECT_BIT_B_MASK     0x00007000u

#define YDM_ECC_LOG_ADDR(c)           (0x03A0u + 0x8u * (uint32_t)(c))
#define YDM_ECC_LOG_COL_SHIFT         0
#define YDM_ECC_LOG_COL_MASK          0x0000003Fu
#define YDM_ECC_LOG_BA_SHIFT          6
#define YDM_ECC_LOG_BA_MASK           0x000000C0u
#define YDM_ECC_LOG_BG_SHIFT          8
#define YDM_ECC_LOG_BG_MASK           0x00000300u
#define YDM_ECC_LOG_ROW_SHIFT         10
#define YDM_ECC_LOG_ROW_MASK          0x0FFFFC00u

#define YDM_ECC_LOG_INFO(c)           (0x03A4u + 0x8u * (uint32_t)(c))
#define YDM_ECC_LOG_VALID             (1u << 0)
#define YDM_ECC_LOG_OVERFLOW          (1u << 1)
#define YDM_ECC_LOG_UNCORRECTABLE     (1u << 2)
#define YDM_ECC_LOG_FILL              (1u << 3)
#define YDM_ECC_LOG_WORD_SHIFT        4
#define YDM_ECC_LOG_WORD_MASK         0x00000070u
#define YDM_ECC_LOG_SYNDROME_SHIFT    8
#define YDM_ECC_LOG_SYNDROME_MASK     0x0000FF00u

/* sequencer entry points and table */
#define YDM_SEQ_ENTRY0                0x0340u
#define YDM_SEQ_ENTRY_INIT_SHIFT      0
#define YDM_SEQ_ENTRY_INIT_MASK       0x0000003Fu
#define YDM_SEQ_ENTRY_SWITCH_SHIFT    8
#define YDM_SEQ_ENTRY_SWITCH_MASK     0x00003F00u
#define YDM_SEQ_ENTRY_PDE_SHIFT       16
#define YDM_SEQ_ENTRY_PDE_MASK        0x003F0000u
#define YDM_SEQ_ENTRY_PDX_SHIFT       24
#define YDM_SEQ_ENTRY_PDX_MASK        0x3F000000u

#define YDM_SEQ_ENTRY1                0x0344u
#define YDM_SEQ_ENTRY_SRE_SHIFT       0
#define YDM_SEQ_ENTRY_SRE_MASK        0x0000003Fu
#define YDM_SEQ_ENTRY_SRX_SHIFT       8
#define YDM_SEQ_ENTRY_SRX_MASK        0x00003F00u

#define YDM_SEQ_DEPTH                 64u
#define YDM_SEQ_TABLE(i)              (0x0400u + 0x4u * (uint32_t)(i))
#define YDM_SEQ_WAIT_SHIFT            0
#define YDM_SEQ_WAIT_MASK             0x000000FFu
#define YDM_SEQ_MR_DATA_SHIFT         8
#define YDM_SEQ_MR_DATA_MASK          0x0000FF00u
#define YDM_SEQ_MR_ADDR_SHIFT         16
#define YDM_SEQ_MR_ADDR_MASK          0x00FF0000u
#define YDM_SEQ_CMD_SHIFT             24
#define YDM_SEQ_CMD_MASK              0x0F000000u
#define YDM_SEQ_OP_SHIFT              28
#define YDM_SEQ_OP_MASK               0xF0000000u

#define YDM_SEQ_INSTR(op, cmd, mr_addr, mr_data, wait)                           \
  (YDM_FIELD(YDM_SEQ_OP, op) | YDM_FIELD(YDM_SEQ_CMD, cmd) |                     \
   YDM_FIELD(YDM_SEQ_MR_ADDR, mr_addr) | YDM_FIELD(YDM_SEQ_MR_DATA, mr_data) |   \
   YDM_FIELD(YDM_SEQ_WAIT, wait))

#define YDM_OP_CMD                    0u
#define YDM_OP_WAIT                   1u
#define YDM_OP_WAIT_T                 2u
#define YDM_OP_BLOCK                  3u
#define YDM_OP_RELEASE                4u
#define YDM_OP_DRAIN                  5u
#define YDM_OP_HOLD                   6u
#define YDM_OP_PREA                   7u
#define YDM_OP_REFAB                  8u
#define YDM_OP_FREQ                   9u
#define YDM_OP_PHYINIT                10u
#define YDM_OP_LOAD                   11u
#define YDM_OP_POWER                  12u
#define YDM_OP_JOIN                   13u
#define YDM_OP_END                    15u

#define YDM_CMD_NOP                   0u
#define YDM_CMD_ACT                   1u
#define YDM_CMD_RD                    2u
#define YDM_CMD_WR                    3u
#define YDM_CMD_PRE                   4u
#define YDM_CMD_PREA                  5u
#define YDM_CMD_REFPB                 6u
#define YDM_CMD_REFAB                 7u
#define YDM_CMD_MRW                   8u
#define YDM_CMD_MRR                   9u
#define YDM_CMD_MPC                   10u
#define YDM_CMD_PDE                   11u
#define YDM_CMD_PDX                   12u
#define YDM_CMD_SRE                   13u
#define YDM_CMD_SRX                   14u

/* counters of channel c, as captured by the last snapshot */
#define YDM_CNT(c, k)                 (0x1000u + 0x100u * (uint32_t)(c) + (uint32_t)(k))
#define YDM_CNT_CYCLES                0x00u
#define YDM_CNT_BUSY                  0x04u
#define YDM_CNT_ROW_HITS              0x08u
#define YDM_CNT_ROW_MISSES            0x0Cu
#define YDM_CNT_TURNAROUNDS           0x10u
#define YDM_CNT_RD_CAS                0x14u
#define YDM_CNT_WR_CAS                0x18u
#define YDM_CNT_ACTS                  0x1Cu
#define YDM_CNT_REFRESHES             0x20u
#define YDM_CNT_UPDATES               0x24u
#define YDM_CNT_RDQ_OCC_ACC           0x28u
#define YDM_CNT_WRQ_OCC_ACC           0x2Cu
#define YDM_CNT_OCC_PEAK              0x30u
#define YDM_CNT_RDQ_OCC_PEAK_SHIFT    0
#define YDM_CNT_RDQ_OCC_PEAK_MASK     0x000000FFu
#define YDM_CNT_WRQ_OCC_PEAK_SHIFT    8
#define YDM_CNT_WRQ_OCC_PEAK_MASK     0x0000FF00u
#define YDM_CNT_REFRESH_DEBT          0x34u
#define YDM_CNT_REFRESH_DEBT_SHIFT    0
#define YDM_CNT_REFRESH_DEBT_MASK     0x000000FFu
#define YDM_CNT_REFRESH_DEBT_PEAK_SHIFT 8
#define YDM_CNT_REFRESH_DEBT_PEAK_MASK 0x0000FF00u

/* ecc counters of channel c, as captured by the last snapshot */
#define YDM_ECC_CNT(c, k)             (0x0800u + 0x20u * (uint32_t)(c) + (uint32_t)(k))
#define YDM_ECC_CNT_CORRECTED         0x00u
#define YDM_ECC_CNT_UNCORRECTABLE     0x04u
#define YDM_ECC_CNT_CHECK_RDS         0x08u
#define YDM_ECC_CNT_CACHE_HITS        0x0Cu
#define YDM_ECC_CNT_CHECK_WRS         0x10u

#endif
