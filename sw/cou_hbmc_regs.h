/* =============================================================================
 * cou_hbmc_regs.h : Courante-HBMC register offsets, fields and reset values
 * ============================================================================= */

#ifndef COU_HBMC_REGS_H
#define COU_HBMC_REGS_H

/* Field helpers */
#define COU_FIELD_GET(reg, field)  (((reg) & field##_MASK) >> field##_SHIFT)
#define COU_FIELD_SET(field, val)  (((unsigned int)(val) << field##_SHIFT) & field##_MASK)

/* =============================================================================
 * Identification and control
 * ============================================================================= */
#define COU_ID                          0x000u
#define COU_ID_RESET                    0x434F0100u

#define COU_CTRL                        0x004u
#define COU_CTRL_RESET                  0x00000003u
#define COU_CTRL_ECC_EN_SHIFT           0
#define COU_CTRL_ECC_EN_MASK            0x00000001u
#define COU_CTRL_REFRESH_EN_SHIFT       1
#define COU_CTRL_REFRESH_EN_MASK        0x00000002u
#define COU_CTRL_TRAIN_START_SHIFT      8
#define COU_CTRL_TRAIN_START_MASK       0x00000100u

#define COU_STATUS                      0x008u
#define COU_STATUS_RESET                0x00000000u
#define COU_STATUS_INIT_DONE_SHIFT      0
#define COU_STATUS_INIT_DONE_MASK       0x00000001u
#define COU_STATUS_READY_SHIFT          1
#define COU_STATUS_READY_MASK           0x00000002u
#define COU_STATUS_TRAIN_BUSY_SHIFT     2
#define COU_STATUS_TRAIN_BUSY_MASK      0x00000004u
#define COU_STATUS_TRAIN_ERROR_SHIFT    3
#define COU_STATUS_TRAIN_ERROR_MASK     0x00000008u
#define COU_STATUS_GATE_ERROR_SHIFT     4
#define COU_STATUS_GATE_ERROR_MASK      0x00000010u

/* =============================================================================
 * Interrupts (IRQ_STATUS is write-1-to-clear)
 * ============================================================================= */
#define COU_IRQ_STATUS                  0x00Cu
#define COU_IRQ_STATUS_RESET            0x00000000u
#define COU_IRQ_ENABLE                  0x010u
#define COU_IRQ_ENABLE_RESET            0x00000000u
#define COU_IRQ_ECC_CORRECTED_SHIFT     0
#define COU_IRQ_ECC_CORRECTED_MASK      0x00000001u
#define COU_IRQ_ECC_UNCORRECTED_SHIFT   1
#define COU_IRQ_ECC_UNCORRECTED_MASK    0x00000002u
#define COU_IRQ_TRAIN_ERROR_SHIFT       2
#define COU_IRQ_TRAIN_ERROR_MASK        0x00000004u
#define COU_IRQ_GATE_ERROR_SHIFT        3
#define COU_IRQ_GATE_ERROR_MASK         0x00000008u

/* =============================================================================
 * PHY control (write only, reads 0)
 * ============================================================================= */
#define COU_PHY_CTL                     0x014u
#define COU_PHY_CTL_RESET               0x00000000u
#define COU_PHY_CTL_SEL_SHIFT           0
#define COU_PHY_CTL_SEL_MASK            0x00000007u
#define COU_PHY_CTL_PC_SHIFT            3
#define COU_PHY_CTL_PC_MASK             0x00000008u
#define COU_PHY_CTL_INDEX_SHIFT         4
#define COU_PHY_CTL_INDEX_MASK          0x000007F0u
#define COU_PHY_CTL_VALUE_SHIFT         16
#define COU_PHY_CTL_VALUE_MASK          0x00FF0000u

#define COU_PHY_SEL_GATE                0u
#define COU_PHY_SEL_RD_MAIN             1u
#define COU_PHY_SEL_RD_PROBE            2u
#define COU_PHY_SEL_WR_MAIN             3u
#define COU_PHY_SEL_WR_PROBE            4u
#define COU_PHY_SEL_VREF                5u
#define COU_PHY_SEL_COMMIT              6u

/* =============================================================================
 * Training status and results (read only)
 * ============================================================================= */
#define COU_TRAIN_INFO                  0x018u
#define COU_TRAIN_INFO_RESET            0x00000000u

#define COU_NUM_TRAIN_RESULTS           256
#define COU_TRAIN_RESULT(k)             (0x400u + 4u * (k))

/* =============================================================================
 * Timing table (tCK, except RD_LAT in controller cycles)
 * ============================================================================= */
#define COU_T_RRDS                      0x040u
#define COU_T_RRDL                      0x044u
#define COU_T_CCDS                      0x048u
#define COU_T_CCDL                      0x04Cu
#define COU_T_RC                        0x050u
#define COU_T_RCDRD                     0x054u
#define COU_T_RCDWR                     0x058u
#define COU_T_RAS                       0x05Cu
#define COU_T_RP                        0x060u
#define COU_T_RTP                       0x064u
#define COU_T_WR                        0x068u
#define COU_T_RFCPB                     0x06Cu
#define COU_T_RREFD                     0x070u
#define COU_T_FAW                       0x074u
#define COU_T_RTW                       0x078u
#define COU_T_WTR                       0x07Cu
#define COU_T_R2RS                      0x080u
#define COU_T_W2WS                      0x084u
#define COU_T_REFIPB                    0x088u
#define COU_RL                          0x08Cu
#define COU_WL                          0x090u
#define COU_RD_LAT                      0x094u
#define COU_TIMING(k)                   (0x040u + 4u * (k))
#define COU_NUM_TIMING                  22

#define COU_TIMING_VALUE_SHIFT          0
#define COU_TIMING_VALUE_MASK           0x000000FFu
#define COU_T_RFCPB_VALUE_MASK          0x0000FFFFu
#define COU_T_REFIPB_VALUE_MASK         0x0000FFFFu
#define COU_RD_LAT_VALUE_MASK           0x0000003Fu

#define COU_T_RRDS_RESET                3u
#define COU_T_RRDL_RESET                4u
#define COU_T_CCDS_RESET                2u
#define COU_T_CCDL_RESET                4u
#define COU_T_RC_RESET                  48u
#define COU_T_RCDRD_RESET               15u
#define COU_T_RCDWR_RESET               11u
#define COU_T_RAS_RESET                 33u
#define COU_T_RP_RESET                  15u
#define COU_T_RTP_RESET                 8u
#define COU_T_WR_RESET                  16u
#define COU_T_RFCPB_RESET               299u
#define COU_T_RREFD_RESET               9u
#define COU_T_FAW_RESET                 16u
#define COU_T_RTW_RESET                 8u
#define COU_T_WTR_RESET                 8u
#define COU_T_R2RS_RESET                69u
#define COU_T_W2WS_RESET                69u
#define COU_T_REFIPB_RESET              4157u
#define COU_RL_RESET                    14u
#define COU_WL_RESET                    10u
#define COU_RD_LAT_RESET                16u

/* =============================================================================
 * Quality of service (r = 0..3 ports, 4 maintenance)
 * ============================================================================= */
#define COU_NUM_REQS                    5
#define COU_MAINT_REQ                   4

#define COU_QOS_WEIGHT(r)               (0x100u + 4u * (r))
#define COU_QOS_WEIGHT_RESET            0x00000001u
#define COU_QOS_WEIGHT_VALUE_SHIFT      0
#define COU_QOS_WEIGHT_VALUE_MASK       0x000000FFu

#define COU_QOS_QUANTUM                 0x114u
#define COU_QOS_QUANTUM_RESET           64u
#define COU_QOS_QUANTUM_VALUE_SHIFT     0
#define COU_QOS_QUANTUM_VALUE_MASK      0x000000FFu

#define COU_QOS_DEFICIT_CAP             0x118u
#define COU_QOS_DEFICIT_CAP_RESET       1024u
#define COU_QOS_DEFICIT_CAP_VALUE_SHIFT 0
#define COU_QOS_DEFICIT_CAP_VALUE_MASK  0x0000FFFFu

#define COU_QOS_AGE_CAP                 0x11Cu
#define COU_QOS_AGE_CAP_RESET           1024u
#define COU_QOS_AGE_CAP_VALUE_SHIFT     0
#define COU_QOS_AGE_CAP_VALUE_MASK      0x00000FFFu

#define COU_QOS_RESERVE(r)              (0x120u + 4u * (r))
#define COU_QOS_RESERVE_PORT_RESET      0x00000408u
#define COU_QOS_RESERVE_MAINT_RESET     0x00000404u
#define COU_QOS_RESERVE_RD_SHIFT        0
#define COU_QOS_RESERVE_RD_MASK         0x0000003Fu
#define COU_QOS_RESERVE_WR_SHIFT        8
#define COU_QOS_RESERVE_WR_MASK         0x00001F00u

/* =============================================================================
 * Partitions (p = 0..3)
 * ============================================================================= */
#define COU_PARTITION(p)                (0x140u + 4u * (p))
#define COU_PARTITION_RESET             0x0000F003u
#define COU_PARTITION_PC_MASK_SHIFT     0
#define COU_PARTITION_PC_MASK_MASK      0x00000003u
#define COU_PARTITION_BANK_LO_SHIFT     8
#define COU_PARTITION_BANK_LO_MASK      0x00000F00u
#define COU_PARTITION_BANK_HI_SHIFT     12
#define COU_PARTITION_BANK_HI_MASK      0x0000F000u

/* =============================================================================
 * Column scheduler
 * ============================================================================= */
#define COU_WR_WATERMARK                0x160u
#define COU_WR_WATERMARK_RESET          0x00000818u
#define COU_WR_WATERMARK_HIGH_SHIFT     0
#define COU_WR_WATERMARK_HIGH_MASK      0x0000003Fu
#define COU_WR_WATERMARK_LOW_SHIFT      8
#define COU_WR_WATERMARK_LOW_MASK       0x00003F00u

#define COU_WR_AGE_CAP                  0x164u
#define COU_WR_AGE_CAP_RESET            256u
#define COU_WR_AGE_CAP_VALUE_SHIFT      0
#define COU_WR_AGE_CAP_VALUE_MASK       0x00000FFFu

#define COU_HIT_CAP                     0x168u
#define COU_HIT_CAP_RESET               16u
#define COU_HIT_CAP_VALUE_SHIFT         0
#define COU_HIT_CAP_VALUE_MASK          0x0000003Fu

#define COU_ROW_AGE                     0x16Cu
#define COU_ROW_AGE_RESET               512u
#define COU_ROW_AGE_VALUE_SHIFT         0
#define COU_ROW_AGE_VALUE_MASK          0x00000FFFu

/* =============================================================================
 * Refresh and drift tracking
 * ============================================================================= */
#define COU_REF_CTRL                    0x170u
#define COU_REF_CTRL_RESET              4u
#define COU_REF_CTRL_CAP_SHIFT          0
#define COU_REF_CTRL_CAP_MASK           0x0000000Fu
#define COU_REF_CTRL_CAP_LIMIT          7u

/* Counters below saturate, and any write clears them */
#define COU_REF_POSTPONED               0x174u
#define COU_REF_POSTPONED_RESET         0x00000000u
#define COU_REF_FORCED                  0x178u
#define COU_REF_FORCED_RESET            0x00000000u

#define COU_DRIFT_PERIOD                0x180u
#define COU_DRIFT_PERIOD_RESET          2800u
#define COU_DRIFT_PERIOD_VALUE_SHIFT    0
#define COU_DRIFT_PERIOD_VALUE_MASK     0x00FFFFFFu

#define COU_DRIFT_BUDGET                0x184u
#define COU_DRIFT_BUDGET_RESET          32u
#define COU_DRIFT_BUDGET_VALUE_SHIFT    0
#define COU_DRIFT_BUDGET_VALUE_MASK     0x0000FFFFu

#define COU_DRIFT_UPDATES               0x188u
#define COU_DRIFT_UPDATES_RESET         0x00000000u
#define COU_DRIFT_PROBES                0x18Cu
#define COU_DRIFT_PROBES_RESET          0x00000000u

/* =============================================================================
 * ECC error log and counts
 * ============================================================================= */
#define COU_ECC_LOG_ADDR                0x1C0u
#define COU_ECC_LOG_ADDR_RESET          0x00000000u
#define COU_ECC_LOG_ADDR_VALUE_SHIFT    0
#define COU_ECC_LOG_ADDR_VALUE_MASK     0x3FFFFFFFu

#define COU_ECC_LOG_INFO                0x1C4u
#define COU_ECC_LOG_INFO_RESET          0x00000000u
#define COU_ECC_LOG_INFO_SYNDROME_SHIFT 0
#define COU_ECC_LOG_INFO_SYNDROME_MASK  0x000000FFu
#define COU_ECC_LOG_INFO_UNCORR_SHIFT   8
#define COU_ECC_LOG_INFO_UNCORR_MASK    0x00000100u
#define COU_ECC_LOG_INFO_VALID_SHIFT    31
#define COU_ECC_LOG_INFO_VALID_MASK     0x80000000u

#define COU_ECC_CORR_COUNT              0x1C8u
#define COU_ECC_CORR_COUNT_RESET        0x00000000u
#define COU_ECC_UNCORR_COUNT            0x1CCu
#define COU_ECC_UNCORR_COUNT_RESET      0x00000000u

/* =============================================================================
 * Per-port counters (p = 0..3), saturating, any write clears
 * ============================================================================= */
#define COU_NUM_PORTS                   4
#define COU_PORT_RD_BEATS(p)            (0x200u + 0x20u * (p))
#define COU_PORT_WR_BEATS(p)            (0x204u + 0x20u * (p))
#define COU_PORT_RD_BURSTS(p)           (0x208u + 0x20u * (p))
#define COU_PORT_RD_LAT_SUM(p)          (0x20Cu + 0x20u * (p))
#define COU_PORT_RD_LAT_MAX(p)          (0x210u + 0x20u * (p))
#define COU_PORT_COUNTER_RESET          0x00000000u

#endif /* COU_HBMC_REGS_H */
