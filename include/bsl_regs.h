/* Bislig-LPDDR controller registers */

#ifndef BSL_REGS_H
#define BSL_REGS_H

/* Field access */
#define BSL_FIELD_GET(word, field) (((unsigned)(word) & field##_MASK) >> field##_SHIFT)
#define BSL_FIELD_PREP(field, value) (((unsigned)(value) << field##_SHIFT) & field##_MASK)

/* Identification, read-only */
#define BSL_ID_OFFSET                       0x000u
#define BSL_ID_RESET                        0xB51C0100u
#define BSL_ID_IDENT_SHIFT                  16
#define BSL_ID_IDENT_MASK                   0xFFFF0000u
#define BSL_ID_MAJOR_SHIFT                  8
#define BSL_ID_MAJOR_MASK                   0x0000FF00u
#define BSL_ID_MINOR_SHIFT                  0
#define BSL_ID_MINOR_MASK                   0x000000FFu

/* Build parameters, read-only */
#define BSL_BUILD_OFFSET                    0x004u
#define BSL_BUILD_RESET_SMALL               0x00084211u
#define BSL_BUILD_RESET_LARGE               0x00084422u
#define BSL_BUILD_CHANNELS_SHIFT            0
#define BSL_BUILD_CHANNELS_MASK             0x0000000Fu
#define BSL_BUILD_RANKS_SHIFT               4
#define BSL_BUILD_RANKS_MASK                0x000000F0u
#define BSL_BUILD_PORTS_SHIFT               8
#define BSL_BUILD_PORTS_MASK                0x00000F00u
#define BSL_BUILD_POINTS_SHIFT              12
#define BSL_BUILD_POINTS_MASK               0x0000F000u
#define BSL_BUILD_QUEUE_DEPTH_SHIFT         16
#define BSL_BUILD_QUEUE_DEPTH_MASK          0x00FF0000u

/* Status, read-only */
#define BSL_STATUS_OFFSET                   0x008u
#define BSL_STATUS_POINT_SHIFT              0
#define BSL_STATUS_POINT_MASK               0x00000003u
#define BSL_STATUS_REF_FAULT_SHIFT          4
#define BSL_STATUS_REF_FAULT_MASK           0x00000010u
#define BSL_STATUS_CH0_BANKS_CLOSED_SHIFT   8
#define BSL_STATUS_CH0_BANKS_CLOSED_MASK    0x00000300u
#define BSL_STATUS_CH0_WDB_EMPTY_SHIFT      10
#define BSL_STATUS_CH0_WDB_EMPTY_MASK       0x00000400u
#define BSL_STATUS_CH0_INFLIGHT_EMPTY_SHIFT 11
#define BSL_STATUS_CH0_INFLIGHT_EMPTY_MASK  0x00000800u
#define BSL_STATUS_CH0_AUDIO_QUEUED_SHIFT   12
#define BSL_STATUS_CH0_AUDIO_QUEUED_MASK    0x00001000u
#define BSL_STATUS_CH0_QUEUE_EMPTY_SHIFT    13
#define BSL_STATUS_CH0_QUEUE_EMPTY_MASK     0x00002000u
#define BSL_STATUS_CH0_WDATA_EMPTY_SHIFT    14
#define BSL_STATUS_CH0_WDATA_EMPTY_MASK     0x00004000u
#define BSL_STATUS_CH1_BANKS_CLOSED_SHIFT   16
#define BSL_STATUS_CH1_BANKS_CLOSED_MASK    0x00030000u
#define BSL_STATUS_CH1_WDB_EMPTY_SHIFT      18
#define BSL_STATUS_CH1_WDB_EMPTY_MASK       0x00040000u
#define BSL_STATUS_CH1_INFLIGHT_EMPTY_SHIFT 19
#define BSL_STATUS_CH1_INFLIGHT_EMPTY_MASK  0x00080000u
#define BSL_STATUS_CH1_AUDIO_QUEUED_SHIFT   20
#define BSL_STATUS_CH1_AUDIO_QUEUED_MASK    0x00100000u
#define BSL_STATUS_CH1_QUEUE_EMPTY_SHIFT    21
#define BSL_STATUS_CH1_QUEUE_EMPTY_MASK     0x00200000u
#define BSL_STATUS_CH1_WDATA_EMPTY_SHIFT    22
#define BSL_STATUS_CH1_WDATA_EMPTY_MASK     0x00400000u
#define BSL_STATUS_CH_STRIDE                8

/* Interrupt status, write one to clear */
#define BSL_IRQ_STATUS_OFFSET               0x010u
#define BSL_IRQ_STATUS_RESET                0x00000000u
#define BSL_IRQ_STATUS_REF_FAULT_SHIFT      0
#define BSL_IRQ_STATUS_REF_FAULT_MASK       0x00000001u
#define BSL_IRQ_STATUS_DECERR_SHIFT         1
#define BSL_IRQ_STATUS_DECERR_MASK          0x00000002u
#define BSL_IRQ_STATUS_SLVERR_SHIFT         2
#define BSL_IRQ_STATUS_SLVERR_MASK          0x00000004u
#define BSL_IRQ_STATUS_INIT_TIMEOUT_SHIFT   3
#define BSL_IRQ_STATUS_INIT_TIMEOUT_MASK    0x00000008u
#define BSL_IRQ_STATUS_TRAIN_FAIL_SHIFT     4
#define BSL_IRQ_STATUS_TRAIN_FAIL_MASK      0x00000010u
#define BSL_IRQ_STATUS_PHY_SHIFT            5
#define BSL_IRQ_STATUS_PHY_MASK             0x00000020u
#define BSL_IRQ_STATUS_HANDSHAKE_SHIFT      6
#define BSL_IRQ_STATUS_HANDSHAKE_MASK       0x00000040u
#define BSL_IRQ_STATUS_TEMP_RANGE_SHIFT     7
#define BSL_IRQ_STATUS_TEMP_RANGE_MASK      0x00000080u
#define BSL_IRQ_STATUS_TEMP_MISS_SHIFT      8
#define BSL_IRQ_STATUS_TEMP_MISS_MASK       0x00000100u
#define BSL_IRQ_STATUS_WINDOW_SHIFT         9
#define BSL_IRQ_STATUS_WINDOW_MASK          0x00000200u
#define BSL_IRQ_STATUS_REF_MISS_SHIFT       10
#define BSL_IRQ_STATUS_REF_MISS_MASK        0x00000400u
#define BSL_IRQ_STATUS_SWITCH_DONE_SHIFT    16
#define BSL_IRQ_STATUS_SWITCH_DONE_MASK     0x00010000u
#define BSL_IRQ_STATUS_INIT_DONE_SHIFT      17
#define BSL_IRQ_STATUS_INIT_DONE_MASK       0x00020000u

/* Interrupt enable */
#define BSL_IRQ_ENABLE_OFFSET               0x014u
#define BSL_IRQ_ENABLE_RESET                0x00000000u
#define BSL_IRQ_ENABLE_REF_FAULT_SHIFT      0
#define BSL_IRQ_ENABLE_REF_FAULT_MASK       0x00000001u
#define BSL_IRQ_ENABLE_DECERR_SHIFT         1
#define BSL_IRQ_ENABLE_DECERR_MASK          0x00000002u
#define BSL_IRQ_ENABLE_SLVERR_SHIFT         2
#define BSL_IRQ_ENABLE_SLVERR_MASK          0x00000004u
#define BSL_IRQ_ENABLE_INIT_TIMEOUT_SHIFT   3
#define BSL_IRQ_ENABLE_INIT_TIMEOUT_MASK    0x00000008u
#define BSL_IRQ_ENABLE_TRAIN_FAIL_SHIFT     4
#define BSL_IRQ_ENABLE_TRAIN_FAIL_MASK      0x00000010u
#define BSL_IRQ_ENABLE_PHY_SHIFT            5
#define BSL_IRQ_ENABLE_PHY_MASK             0x00000020u
#define BSL_IRQ_ENABLE_HANDSHAKE_SHIFT      6
#define BSL_IRQ_ENABLE_HANDSHAKE_MASK       0x00000040u
#define BSL_IRQ_ENABLE_TEMP_RANGE_SHIFT     7
#define BSL_IRQ_ENABLE_TEMP_RANGE_MASK      0x00000080u
#define BSL_IRQ_ENABLE_TEMP_MISS_SHIFT      8
#define BSL_IRQ_ENABLE_TEMP_MISS_MASK       0x00000100u
#define BSL_IRQ_ENABLE_WINDOW_SHIFT         9
#define BSL_IRQ_ENABLE_WINDOW_MASK          0x00000200u
#define BSL_IRQ_ENABLE_REF_MISS_SHIFT       10
#define BSL_IRQ_ENABLE_REF_MISS_MASK        0x00000400u
#define BSL_IRQ_ENABLE_SWITCH_DONE_SHIFT    16
#define BSL_IRQ_ENABLE_SWITCH_DONE_MASK     0x00010000u
#define BSL_IRQ_ENABLE_INIT_DONE_SHIFT      17
#define BSL_IRQ_ENABLE_INIT_DONE_MASK       0x00020000u

/* Address map, first word */
#define BSL_AMAP0_OFFSET                    0x020u
#define BSL_AMAP0_RESET_SMALL               0x0B060001u
#define BSL_AMAP0_RESET_LARGE               0x0B060031u
#define BSL_AMAP0_DENSITY_SHIFT             0
#define BSL_AMAP0_DENSITY_MASK              0x00000003u
#define BSL_AMAP0_TWO_CHANNELS_SHIFT        4
#define BSL_AMAP0_TWO_CHANNELS_MASK         0x00000010u
#define BSL_AMAP0_TWO_RANKS_SHIFT           5
#define BSL_AMAP0_TWO_RANKS_MASK            0x00000020u
#define BSL_AMAP0_BANK_HASH_SHIFT           8
#define BSL_AMAP0_BANK_HASH_MASK            0x00000100u
#define BSL_AMAP0_COL_LOW_BITS_SHIFT        16
#define BSL_AMAP0_COL_LOW_BITS_MASK         0x00070000u
#define BSL_AMAP0_COL_HIGH_POS_SHIFT        24
#define BSL_AMAP0_COL_HIGH_POS_MASK         0x3F000000u
#define BSL_AMAP0_DENSITY_4GB               0u
#define BSL_AMAP0_DENSITY_8GB               1u
#define BSL_AMAP0_DENSITY_16GB              2u

/* Address map, field positions */
#define BSL_AMAP1_OFFSET                    0x024u
#define BSL_AMAP1_RESET_SMALL               0x0E0E0B0Bu
#define BSL_AMAP1_RESET_LARGE               0x100F0C0Bu
#define BSL_AMAP1_CHAN_POS_SHIFT            0
#define BSL_AMAP1_CHAN_POS_MASK             0x0000003Fu
#define BSL_AMAP1_BANK_POS_SHIFT            8
#define BSL_AMAP1_BANK_POS_MASK             0x00003F00u
#define BSL_AMAP1_RANK_POS_SHIFT            16
#define BSL_AMAP1_RANK_POS_MASK             0x003F0000u
#define BSL_AMAP1_ROW_POS_SHIFT             24
#define BSL_AMAP1_ROW_POS_MASK              0x3F000000u

/* Queue settings */
#define BSL_QUEUE_OFFSET                    0x030u
#define BSL_QUEUE_RESET                     0x00010502u
#define BSL_QUEUE_RT_RESERVED_SHIFT         0
#define BSL_QUEUE_RT_RESERVED_MASK          0x00000007u
#define BSL_QUEUE_WR_HIGH_WM_SHIFT          8
#define BSL_QUEUE_WR_HIGH_WM_MASK           0x00000F00u
#define BSL_QUEUE_WR_LOW_WM_SHIFT           16
#define BSL_QUEUE_WR_LOW_WM_MASK            0x000F0000u

/* Scheduler settings */
#define BSL_SCHED_OFFSET                    0x034u
#define BSL_SCHED_RESET                     0x00008010u
#define BSL_SCHED_PAGE_IDLE_SHIFT           0
#define BSL_SCHED_PAGE_IDLE_MASK            0x000000FFu
#define BSL_SCHED_AGE_LIMIT_SHIFT           8
#define BSL_SCHED_AGE_LIMIT_MASK            0x0000FF00u

/* Arbiter weights and starvation limit */
#define BSL_QOS_OFFSET                      0x038u
#define BSL_QOS_RESET                       0x01001111u
#define BSL_QOS_WEIGHT0_SHIFT               0
#define BSL_QOS_WEIGHT0_MASK                0x0000000Fu
#define BSL_QOS_WEIGHT1_SHIFT               4
#define BSL_QOS_WEIGHT1_MASK                0x000000F0u
#define BSL_QOS_WEIGHT2_SHIFT               8
#define BSL_QOS_WEIGHT2_MASK                0x00000F00u
#define BSL_QOS_WEIGHT3_SHIFT               12
#define BSL_QOS_WEIGHT3_MASK                0x0000F000u
#define BSL_QOS_STARVE_LIMIT_SHIFT          16
#define BSL_QOS_STARVE_LIMIT_MASK           0x03FF0000u

/* Controller cycles per reference tick in sixteenths (4.4), per operating point */
#define BSL_REF_FALLBACK_OFFSET             0x040u
#define BSL_REF_FALLBACK_RESET              0x1A3468D0u
#define BSL_REF_FALLBACK_POINT0_SHIFT       0
#define BSL_REF_FALLBACK_POINT0_MASK        0x000000FFu
#define BSL_REF_FALLBACK_POINT1_SHIFT       8
#define BSL_REF_FALLBACK_POINT1_MASK        0x0000FF00u
#define BSL_REF_FALLBACK_POINT2_SHIFT       16
#define BSL_REF_FALLBACK_POINT2_MASK        0x00FF0000u
#define BSL_REF_FALLBACK_POINT3_SHIFT       24
#define BSL_REF_FALLBACK_POINT3_MASK        0xFF000000u

/* Per-port counter window and snapshot, write-only, reads 0 */
#define BSL_CNT_CTRL_OFFSET                 0x050u
#define BSL_CNT_CTRL_RESET                  0x00000000u
#define BSL_CNT_CTRL_START_SHIFT            0
#define BSL_CNT_CTRL_START_MASK             0x00000001u
#define BSL_CNT_CTRL_STOP_SHIFT             1
#define BSL_CNT_CTRL_STOP_MASK              0x00000002u
#define BSL_CNT_CTRL_SNAPSHOT_SHIFT         2
#define BSL_CNT_CTRL_SNAPSHOT_MASK          0x00000004u

/* Per-port counter state, read-only */
#define BSL_CNT_STATUS_OFFSET               0x054u
#define BSL_CNT_STATUS_RESET                0x00000000u
#define BSL_CNT_STATUS_RUNNING_SHIFT        0
#define BSL_CNT_STATUS_RUNNING_MASK         0x00000001u
#define BSL_CNT_STATUS_SATURATED_SHIFT      8
#define BSL_CNT_STATUS_SATURATED_MASK       0x0000FF00u

/* Timing set commit, write-only, reads 0 */
#define BSL_TIMING_COMMIT_OFFSET            0x080u
#define BSL_TIMING_COMMIT_RESET             0x00000000u
#define BSL_TIMING_COMMIT_POINT_SHIFT       0
#define BSL_TIMING_COMMIT_POINT_MASK        0x0000000Fu

/* Timing sets, one per operating point, each written as a shadow and made live by a commit */
#define BSL_TIMING_SET_BASE                 0x100u
#define BSL_TIMING_SET_STRIDE               0x040u
#define BSL_TIMING_SET_OFFSET(point)        (BSL_TIMING_SET_BASE + BSL_TIMING_SET_STRIDE * (unsigned)(point))

/* Timing word 0, offset from the start of a set */
#define BSL_TIMING0_OFFSET                  0x00u
#define BSL_TIMING0_RESET                   0x361B1717u
#define BSL_TIMING0_RCD_SHIFT               0
#define BSL_TIMING0_RCD_MASK                0x0000003Fu
#define BSL_TIMING0_RPPB_SHIFT              8
#define BSL_TIMING0_RPPB_MASK               0x00003F00u
#define BSL_TIMING0_RPAB_SHIFT              16
#define BSL_TIMING0_RPAB_MASK               0x003F0000u
#define BSL_TIMING0_RAS_SHIFT               24
#define BSL_TIMING0_RAS_MASK                0x7F000000u

/* Timing word 1, offset from the start of a set */
#define BSL_TIMING1_OFFSET                  0x04u
#define BSL_TIMING1_RESET                   0x08340D4Du
#define BSL_TIMING1_RC_SHIFT                0
#define BSL_TIMING1_RC_MASK                 0x0000007Fu
#define BSL_TIMING1_RRD_SHIFT               8
#define BSL_TIMING1_RRD_MASK                0x00001F00u
#define BSL_TIMING1_FAW_SHIFT               16
#define BSL_TIMING1_FAW_MASK                0x007F0000u
#define BSL_TIMING1_CCD_SHIFT               24
#define BSL_TIMING1_CCD_MASK                0x0F000000u

/* Timing word 2, offset from the start of a set */
#define BSL_TIMING2_OFFSET                  0x08u
#define BSL_TIMING2_RESET                   0x222C0A20u
#define BSL_TIMING2_CCDMW_SHIFT             0
#define BSL_TIMING2_CCDMW_MASK              0x0000003Fu
#define BSL_TIMING2_RTP_SHIFT               8
#define BSL_TIMING2_RTP_MASK                0x00001F00u
#define BSL_TIMING2_WR_SHIFT                16
#define BSL_TIMING2_WR_MASK                 0x007F0000u
#define BSL_TIMING2_WTR_SHIFT               24
#define BSL_TIMING2_WTR_MASK                0x3F000000u

/* Timing word 3, offset from the start of a set */
#define BSL_TIMING3_OFFSET                  0x0Cu
#define BSL_TIMING3_RESET                   0x160C0C1Au
#define BSL_TIMING3_RTW_SHIFT               0
#define BSL_TIMING3_RTW_MASK                0x0000003Fu
#define BSL_TIMING3_RD_RD_RANK_SHIFT        8
#define BSL_TIMING3_RD_RD_RANK_MASK         0x00003F00u
#define BSL_TIMING3_WR_WR_RANK_SHIFT        16
#define BSL_TIMING3_WR_WR_RANK_MASK         0x003F0000u
#define BSL_TIMING3_WR_RD_RANK_SHIFT        24
#define BSL_TIMING3_WR_RD_RANK_MASK         0x3F000000u

/* Timing word 4, offset from the start of a set */
#define BSL_TIMING4_OFFSET                  0x10u
#define BSL_TIMING4_RESET                   0x0474B41Au
#define BSL_TIMING4_RD_WR_RANK_SHIFT        0
#define BSL_TIMING4_RD_WR_RANK_MASK         0x0000003Fu
#define BSL_TIMING4_RFCPB_SHIFT             8
#define BSL_TIMING4_RFCPB_MASK              0x0000FF00u
#define BSL_TIMING4_PBR2PBR_SHIFT           16
#define BSL_TIMING4_PBR2PBR_MASK            0x007F0000u
#define BSL_TIMING4_PPD_SHIFT               24
#define BSL_TIMING4_PPD_MASK                0x07000000u

/* Timing word 5, offset from the start of a set */
#define BSL_TIMING5_OFFSET                  0x14u
#define BSL_TIMING5_RESET                   0x01710167u
#define BSL_TIMING5_RFCAB_SHIFT             0
#define BSL_TIMING5_RFCAB_MASK              0x000001FFu
#define BSL_TIMING5_XSR_SHIFT               16
#define BSL_TIMING5_XSR_MASK                0x01FF0000u

/* Timing word 6, offset from the start of a set */
#define BSL_TIMING6_OFFSET                  0x18u
#define BSL_TIMING6_RESET                   0x0D140A0Au
#define BSL_TIMING6_XP_SHIFT                0
#define BSL_TIMING6_XP_MASK                 0x0000001Fu
#define BSL_TIMING6_CKE_SHIFT               8
#define BSL_TIMING6_CKE_MASK                0x00001F00u
#define BSL_TIMING6_SR_SHIFT                16
#define BSL_TIMING6_SR_MASK                 0x001F0000u
#define BSL_TIMING6_MRW_SHIFT               24
#define BSL_TIMING6_MRW_MASK                0x1F000000u

/* Timing word 7, offset from the start of a set */
#define BSL_TIMING7_OFFSET                  0x1Cu
#define BSL_TIMING7_RESET                   0x00270812u
#define BSL_TIMING7_MRD_SHIFT               0
#define BSL_TIMING7_MRD_MASK                0x0000001Fu
#define BSL_TIMING7_MRR_SHIFT               8
#define BSL_TIMING7_MRR_MASK                0x00000F00u
#define BSL_TIMING7_ZQLAT_SHIFT             16
#define BSL_TIMING7_ZQLAT_MASK              0x003F0000u

/* Timing word 8, offset from the start of a set */
#define BSL_TIMING8_OFFSET                  0x20u
#define BSL_TIMING8_RESET                   0x280C0500u
#define BSL_TIMING8_ZQCAL_SHIFT             0
#define BSL_TIMING8_ZQCAL_MASK              0x000007FFu
#define BSL_TIMING8_WRDATA_SHIFT            16
#define BSL_TIMING8_WRDATA_MASK             0x003F0000u
#define BSL_TIMING8_RDDATA_SHIFT            24
#define BSL_TIMING8_RDDATA_MASK             0x7F000000u

/* Refresh, temperature polling and ZQ calibration */
#define BSL_REF_CTRL_OFFSET                 0x200u
#define BSL_REF_CTRL_RESET                  0x00BF000Fu
#define BSL_REF_CTRL_ENABLE_SHIFT           0
#define BSL_REF_CTRL_ENABLE_MASK            0x00000001u
#define BSL_REF_CTRL_PER_BANK_SHIFT         1
#define BSL_REF_CTRL_PER_BANK_MASK          0x00000002u
#define BSL_REF_CTRL_TEMP_ENABLE_SHIFT      2
#define BSL_REF_CTRL_TEMP_ENABLE_MASK       0x00000004u
#define BSL_REF_CTRL_ZQ_ENABLE_SHIFT        3
#define BSL_REF_CTRL_ZQ_ENABLE_MASK         0x00000008u
#define BSL_REF_CTRL_REFI_UNIT_SHIFT        16
#define BSL_REF_CTRL_REFI_UNIT_MASK         0xFFFF0000u

/* Refresh debt limits and thresholds */
#define BSL_REF_LIMITS_OFFSET               0x204u
#define BSL_REF_LIMITS_RESET                0x0C082020u
#define BSL_REF_LIMITS_POSTPONE_LIMIT_SHIFT 0
#define BSL_REF_LIMITS_POSTPONE_LIMIT_MASK  0x0000007Fu
#define BSL_REF_LIMITS_PULLIN_LIMIT_SHIFT   8
#define BSL_REF_LIMITS_PULLIN_LIMIT_MASK    0x00007F00u
#define BSL_REF_LIMITS_SWITCH_THRESHOLD_SHIFT 16
#define BSL_REF_LIMITS_SWITCH_THRESHOLD_MASK 0x007F0000u
#define BSL_REF_LIMITS_WINDOW_THRESHOLD_SHIFT 24
#define BSL_REF_LIMITS_WINDOW_THRESHOLD_MASK 0x7F000000u

/* Temperature polling interval */
#define BSL_REF_TEMP_INTERVAL_OFFSET        0x208u
#define BSL_REF_TEMP_INTERVAL_RESET         0x00018000u
#define BSL_REF_TEMP_INTERVAL_TICKS_SHIFT   0
#define BSL_REF_TEMP_INTERVAL_TICKS_MASK    0x00FFFFFFu

/* ZQ calibration interval */
#define BSL_REF_ZQ_INTERVAL_OFFSET          0x20Cu
#define BSL_REF_ZQ_INTERVAL_RESET           0x00258000u
#define BSL_REF_ZQ_INTERVAL_TICKS_SHIFT     0
#define BSL_REF_ZQ_INTERVAL_TICKS_MASK      0x0FFFFFFFu

/* Wait before a poll or calibration preempts traffic */
#define BSL_REF_ESCALATE_OFFSET             0x210u
#define BSL_REF_ESCALATE_RESET              0x00000800u
#define BSL_REF_ESCALATE_TICKS_SHIFT        0
#define BSL_REF_ESCALATE_TICKS_MASK         0x0000FFFFu

/* Refresh status per channel and rank, read-only */
#define BSL_REF_STATUS_BASE                 0x280u
#define BSL_REF_STATUS_CH_STRIDE            0x008u
#define BSL_REF_STATUS_RANK_STRIDE          0x004u
#define BSL_REF_STATUS_OFFSET(ch, rank)     (BSL_REF_STATUS_BASE + BSL_REF_STATUS_CH_STRIDE * (unsigned)(ch) + \
                                            BSL_REF_STATUS_RANK_STRIDE * (unsigned)(rank))
#define BSL_REF_STATUS_DEBT_SHIFT           0
#define BSL_REF_STATUS_DEBT_MASK            0x000000FFu
#define BSL_REF_STATUS_SHIFT_SHIFT          8
#define BSL_REF_STATUS_SHIFT_MASK           0x00000700u
#define BSL_REF_STATUS_TEMPERATURE_SHIFT    16
#define BSL_REF_STATUS_TEMPERATURE_MASK     0x00FF0000u

/* Power-state entry */
#define BSL_POWER_CTRL_OFFSET               0x300u
#define BSL_POWER_CTRL_RESET                0x00000000u
#define BSL_POWER_CTRL_PD_ENABLE_SHIFT      0
#define BSL_POWER_CTRL_PD_ENABLE_MASK       0x00000001u
#define BSL_POWER_CTRL_SR_ENABLE_SHIFT      1
#define BSL_POWER_CTRL_SR_ENABLE_MASK       0x00000002u

/* Power-down idle time */
#define BSL_PD_IDLE_OFFSET                  0x304u
#define BSL_PD_IDLE_RESET                   0x00000040u
#define BSL_PD_IDLE_CYCLES_SHIFT            0
#define BSL_PD_IDLE_CYCLES_MASK             0x00000FFFu

/* Self-refresh idle time */
#define BSL_SR_IDLE_OFFSET                  0x308u
#define BSL_SR_IDLE_RESET                   0x0000099Au
#define BSL_SR_IDLE_TICKS_SHIFT             0
#define BSL_SR_IDLE_TICKS_MASK              0x000FFFFFu

/* Power state per channel and rank, read-only */
#define BSL_POWER_STATUS_OFFSET             0x340u
#define BSL_POWER_STATUS_CH0_POWER_DOWN_SHIFT 0
#define BSL_POWER_STATUS_CH0_POWER_DOWN_MASK 0x00000003u
#define BSL_POWER_STATUS_CH0_SELF_REFRESH_SHIFT 4
#define BSL_POWER_STATUS_CH0_SELF_REFRESH_MASK 0x00000030u
#define BSL_POWER_STATUS_CH1_POWER_DOWN_SHIFT 8
#define BSL_POWER_STATUS_CH1_POWER_DOWN_MASK 0x00000300u
#define BSL_POWER_STATUS_CH1_SELF_REFRESH_SHIFT 12
#define BSL_POWER_STATUS_CH1_SELF_REFRESH_MASK 0x00003000u
#define BSL_POWER_STATUS_CH_STRIDE          8

/* Operating-point switch start, write-only, reads 0 */
#define BSL_SWITCH_CTRL_OFFSET              0x380u
#define BSL_SWITCH_CTRL_RESET               0x00000000u
#define BSL_SWITCH_CTRL_TARGET_SHIFT        0
#define BSL_SWITCH_CTRL_TARGET_MASK         0x00000003u
#define BSL_SWITCH_CTRL_START_SHIFT         8
#define BSL_SWITCH_CTRL_START_MASK          0x00000100u

/* Operating-point switch status, read-only */
#define BSL_SWITCH_STATUS_OFFSET            0x384u
#define BSL_SWITCH_STATUS_BUSY_SHIFT        0
#define BSL_SWITCH_STATUS_BUSY_MASK         0x00000001u
#define BSL_SWITCH_STATUS_POINT_SHIFT       4
#define BSL_SWITCH_STATUS_POINT_MASK        0x00000030u
#define BSL_SWITCH_STATUS_TARGET_SHIFT      8
#define BSL_SWITCH_STATUS_TARGET_MASK       0x00000300u
#define BSL_SWITCH_STATUS_STEP_SHIFT        16
#define BSL_SWITCH_STATUS_STEP_MASK         0x000F0000u

/* Switch handshake timeout */
#define BSL_SWITCH_TIMEOUT_OFFSET           0x388u
#define BSL_SWITCH_TIMEOUT_RESET            0x00000400u
#define BSL_SWITCH_TIMEOUT_TICKS_SHIFT      0
#define BSL_SWITCH_TIMEOUT_TICKS_MASK       0x0000FFFFu

/* How a switch into each operating point runs */
#define BSL_POINT_CFG_BASE                  0x390u
#define BSL_POINT_CFG_STRIDE                0x004u
#define BSL_POINT_CFG_OFFSET(point)         (BSL_POINT_CFG_BASE + BSL_POINT_CFG_STRIDE * (unsigned)(point))
#define BSL_POINT_CFG_RESET                 0x00000000u
#define BSL_POINT_CFG_SELF_REFRESH_SHIFT    0
#define BSL_POINT_CFG_SELF_REFRESH_MASK     0x00000001u
#define BSL_POINT_CFG_MRW_COUNT_SHIFT       8
#define BSL_POINT_CFG_MRW_COUNT_MASK        0x00000F00u

/* Initialization start, write-only, reads 0 */
#define BSL_INIT_CTRL_OFFSET                0x400u
#define BSL_INIT_CTRL_RESET                 0x00000000u
#define BSL_INIT_CTRL_START_SHIFT           0
#define BSL_INIT_CTRL_START_MASK            0x00000001u

/* Initialization status, read-only */
#define BSL_INIT_STATUS_OFFSET              0x404u
#define BSL_INIT_STATUS_BUSY_SHIFT          0
#define BSL_INIT_STATUS_BUSY_MASK           0x00000001u
#define BSL_INIT_STATUS_DONE_SHIFT          1
#define BSL_INIT_STATUS_DONE_MASK           0x00000002u
#define BSL_INIT_STATUS_FAILED_SHIFT        2
#define BSL_INIT_STATUS_FAILED_MASK         0x00000004u
#define BSL_INIT_STATUS_STEP_SHIFT          8
#define BSL_INIT_STATUS_STEP_MASK           0x00000F00u
#define BSL_INIT_STATUS_TRAIN_STEP_SHIFT    16
#define BSL_INIT_STATUS_TRAIN_STEP_MASK     0x00070000u

/* Power-up waits */
#define BSL_INIT_TIMES0_OFFSET              0x410u
#define BSL_INIT_TIMES0_RESET               0xC0011334u
#define BSL_INIT_TIMES0_RESET_TICKS_SHIFT   0
#define BSL_INIT_TIMES0_RESET_TICKS_MASK    0x0000FFFFu
#define BSL_INIT_TIMES0_CKE_TICKS_SHIFT     16
#define BSL_INIT_TIMES0_CKE_TICKS_MASK      0xFFFF0000u

/* First command wait and handshake timeout */
#define BSL_INIT_TIMES1_OFFSET              0x414u
#define BSL_INIT_TIMES1_RESET               0x60000032u
#define BSL_INIT_TIMES1_FIRST_CMD_TICKS_SHIFT 0
#define BSL_INIT_TIMES1_FIRST_CMD_TICKS_MASK 0x0000FFFFu
#define BSL_INIT_TIMES1_TIMEOUT_SHIFT       16
#define BSL_INIT_TIMES1_TIMEOUT_MASK        0xFFFF0000u

/* Initialization MRW count and training steps */
#define BSL_INIT_STEPS_OFFSET               0x418u
#define BSL_INIT_STEPS_RESET                0x00000000u
#define BSL_INIT_STEPS_MRW_COUNT_SHIFT      0
#define BSL_INIT_STEPS_MRW_COUNT_MASK       0x0000001Fu
#define BSL_INIT_STEPS_TRAIN_ENABLE_SHIFT   8
#define BSL_INIT_STEPS_TRAIN_ENABLE_MASK    0x0000FF00u

/* PHY and controller update windows */
#define BSL_PHY_UPDATE_OFFSET               0x420u
#define BSL_PHY_UPDATE_RESET                0x00000014u
#define BSL_PHY_UPDATE_UPDATE_MAX_SHIFT     0
#define BSL_PHY_UPDATE_UPDATE_MAX_MASK      0x000000FFu
#define BSL_PHY_UPDATE_CTRLUPD_ENABLE_SHIFT 8
#define BSL_PHY_UPDATE_CTRLUPD_ENABLE_MASK  0x00000100u

/* Controller update interval */
#define BSL_CTRLUPD_INTERVAL_OFFSET         0x424u
#define BSL_CTRLUPD_INTERVAL_RESET          0x0003C000u
#define BSL_CTRLUPD_INTERVAL_TICKS_SHIFT    0
#define BSL_CTRLUPD_INTERVAL_TICKS_MASK     0x00FFFFFFu

/* PHY master windows */
#define BSL_PHY_MASTER_OFFSET               0x428u
#define BSL_PHY_MASTER_RESET                0x099A0060u
#define BSL_PHY_MASTER_MAX_SHIFT            0
#define BSL_PHY_MASTER_MAX_MASK             0x0000FFFFu
#define BSL_PHY_MASTER_DEFER_SHIFT          16
#define BSL_PHY_MASTER_DEFER_MASK           0xFFFF0000u

/* Response time of PHY update and PHY master requests */
#define BSL_WINDOW_RESPONSE_OFFSET          0x42Cu
#define BSL_WINDOW_RESPONSE_RESET           0x00001000u
#define BSL_WINDOW_RESPONSE_CYCLES_SHIFT    0
#define BSL_WINDOW_RESPONSE_CYCLES_MASK     0x0000FFFFu

/* Error sources. Source e has interrupt bit e + 1, except REF_FAULT at bit 0 */
#define BSL_ERR_DECERR                      0
#define BSL_ERR_SLVERR                      1
#define BSL_ERR_INIT_TIMEOUT                2
#define BSL_ERR_TRAIN_FAIL                  3
#define BSL_ERR_PHY                         4
#define BSL_ERR_HANDSHAKE                   5
#define BSL_ERR_TEMP_RANGE                  6
#define BSL_ERR_TEMP_MISS                   7
#define BSL_ERR_WINDOW                      8
#define BSL_ERR_REF_FAULT                   9
#define BSL_ERR_REF_MISS                    10
#define BSL_ERR_COUNT                       11

/* First error of each source, read-only, held until its interrupt status bit is cleared */
#define BSL_ERR_BASE                        0x500u
#define BSL_ERR_STRIDE                      0x008u
#define BSL_ERR_ADDR_OFFSET(source)         (BSL_ERR_BASE + BSL_ERR_STRIDE * (unsigned)(source))
#define BSL_ERR_INFO_OFFSET(source)         (BSL_ERR_BASE + BSL_ERR_STRIDE * (unsigned)(source) + 0x004u)
#define BSL_ERR_ADDR_RESET                  0x00000000u
#define BSL_ERR_ADDR_ADDR_SHIFT             0
#define BSL_ERR_ADDR_ADDR_MASK              0xFFFFFFFFu
#define BSL_ERR_INFO_RESET                  0x00000000u
#define BSL_ERR_INFO_ADDR_HIGH_SHIFT        0
#define BSL_ERR_INFO_ADDR_HIGH_MASK         0x00000001u
#define BSL_ERR_INFO_PORT_SHIFT             8
#define BSL_ERR_INFO_PORT_MASK              0x00000300u
#define BSL_ERR_INFO_INFO_SHIFT             16
#define BSL_ERR_INFO_INFO_MASK              0x00FF0000u

/* MRW table of each operating point, played after a switch into it */
#define BSL_MRW_TABLE_BASE                  0x600u
#define BSL_MRW_TABLE_STRIDE                0x020u
#define BSL_MRW_TABLE_ENTRIES               8
#define BSL_MRW_ENTRY_OFFSET(point, n)      (BSL_MRW_TABLE_BASE + BSL_MRW_TABLE_STRIDE * (unsigned)(point) + 4u * (unsigned)(n))
#define BSL_MRW_ENTRY_RESET                 0x00000000u
#define BSL_MRW_ENTRY_MR_ADDR_SHIFT         0
#define BSL_MRW_ENTRY_MR_ADDR_MASK          0x0000003Fu
#define BSL_MRW_ENTRY_MR_DATA_SHIFT         8
#define BSL_MRW_ENTRY_MR_DATA_MASK          0x0000FF00u
#define BSL_MRW_ENTRY_WAIT_CYCLES_SHIFT     16
#define BSL_MRW_ENTRY_WAIT_CYCLES_MASK      0x00FF0000u

/* Initialization MRW table */
#define BSL_INIT_MRW_TABLE_BASE             0x700u
#define BSL_INIT_MRW_TABLE_ENTRIES          16
#define BSL_INIT_MRW_ENTRY_OFFSET(n)        (BSL_INIT_MRW_TABLE_BASE + 4u * (unsigned)(n))
#define BSL_INIT_MRW_ENTRY_RESET            0x00000000u
#define BSL_INIT_MRW_ENTRY_MR_ADDR_SHIFT    0
#define BSL_INIT_MRW_ENTRY_MR_ADDR_MASK     0x0000003Fu
#define BSL_INIT_MRW_ENTRY_MR_DATA_SHIFT    8
#define BSL_INIT_MRW_ENTRY_MR_DATA_MASK     0x0000FF00u
#define BSL_INIT_MRW_ENTRY_WAIT_CYCLES_SHIFT 16
#define BSL_INIT_MRW_ENTRY_WAIT_CYCLES_MASK 0x00FF0000u

/* Temperature table, first valid match wins */
#define BSL_TEMP_TABLE_BASE                 0x800u
#define BSL_TEMP_TABLE_ENTRIES              8
#define BSL_TEMP_ENTRY_OFFSET(n)            (BSL_TEMP_TABLE_BASE + 4u * (unsigned)(n))
#define BSL_TEMP_ENTRY_RESET                0x00000000u
#define BSL_TEMP_ENTRY_VALID_SHIFT          0
#define BSL_TEMP_ENTRY_VALID_MASK           0x00000001u
#define BSL_TEMP_ENTRY_OUT_OF_RANGE_SHIFT   1
#define BSL_TEMP_ENTRY_OUT_OF_RANGE_MASK    0x00000002u
#define BSL_TEMP_ENTRY_SHIFT_SHIFT          4
#define BSL_TEMP_ENTRY_SHIFT_MASK           0x00000070u
#define BSL_TEMP_ENTRY_MASK_SHIFT           8
#define BSL_TEMP_ENTRY_MASK_MASK            0x0000FF00u
#define BSL_TEMP_ENTRY_MATCH_SHIFT          16
#define BSL_TEMP_ENTRY_MATCH_MASK           0x00FF0000u

/* Per-port counters as of the last snapshot, read-only, one block per port and direction */
#define BSL_CNT_BASE                        0x900u
#define BSL_CNT_PORT_STRIDE                 0x040u
#define BSL_CNT_WRITE_OFFSET                0x020u
#define BSL_CNT_OFFSET(port, write)         (BSL_CNT_BASE + BSL_CNT_PORT_STRIDE * (unsigned)(port) + \
                                            ((write) ? BSL_CNT_WRITE_OFFSET : 0u))

/* Bursts completed, read-only, offset within a block */
#define BSL_CNT_BURSTS_OFFSET               0x00u
#define BSL_CNT_BURSTS_RESET                0x00000000u
#define BSL_CNT_BURSTS_COUNT_SHIFT          0
#define BSL_CNT_BURSTS_COUNT_MASK           0xFFFFFFFFu

/* Bytes moved, low word, read-only */
#define BSL_CNT_BYTES_LO_OFFSET             0x04u
#define BSL_CNT_BYTES_LO_RESET              0x00000000u
#define BSL_CNT_BYTES_LO_COUNT_SHIFT        0
#define BSL_CNT_BYTES_LO_COUNT_MASK         0xFFFFFFFFu

/* Bytes moved, high word, read-only */
#define BSL_CNT_BYTES_HI_OFFSET             0x08u
#define BSL_CNT_BYTES_HI_RESET              0x00000000u
#define BSL_CNT_BYTES_HI_COUNT_SHIFT        0
#define BSL_CNT_BYTES_HI_COUNT_MASK         0x0000FFFFu

/* Summed latency in controller cycles, low word, read-only */
#define BSL_CNT_LAT_SUM_LO_OFFSET           0x0Cu
#define BSL_CNT_LAT_SUM_LO_RESET            0x00000000u
#define BSL_CNT_LAT_SUM_LO_CYCLES_SHIFT     0
#define BSL_CNT_LAT_SUM_LO_CYCLES_MASK      0xFFFFFFFFu

/* Summed latency, high word, read-only */
#define BSL_CNT_LAT_SUM_HI_OFFSET           0x10u
#define BSL_CNT_LAT_SUM_HI_RESET            0x00000000u
#define BSL_CNT_LAT_SUM_HI_CYCLES_SHIFT     0
#define BSL_CNT_LAT_SUM_HI_CYCLES_MASK      0x0000FFFFu

/* Worst latency in controller cycles, read-only */
#define BSL_CNT_LAT_MAX_OFFSET              0x14u
#define BSL_CNT_LAT_MAX_RESET               0x00000000u
#define BSL_CNT_LAT_MAX_CYCLES_SHIFT        0
#define BSL_CNT_LAT_MAX_CYCLES_MASK         0x0000FFFFu

#endif
