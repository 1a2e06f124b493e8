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
#define BSL_STATUS_CH_STRIDE                8

/* Interrupt status, write one to clear */
#define BSL_IRQ_STATUS_OFFSET               0x010u
#define BSL_IRQ_STATUS_RESET                0x00000000u
#define BSL_IRQ_STATUS_REF_FAULT_SHIFT      0
#define BSL_IRQ_STATUS_REF_FAULT_MASK       0x00000001u

/* Interrupt enable */
#define BSL_IRQ_ENABLE_OFFSET               0x014u
#define BSL_IRQ_ENABLE_RESET                0x00000000u
#define BSL_IRQ_ENABLE_REF_FAULT_SHIFT      0
#define BSL_IRQ_ENABLE_REF_FAULT_MASK       0x00000001u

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

/* Controller cycles per reference tick, per operating point */
#define BSL_REF_FALLBACK_OFFSET             0x040u
#define BSL_REF_FALLBACK_RESET              0x0103060Du
#define BSL_REF_FALLBACK_POINT0_SHIFT       0
#define BSL_REF_FALLBACK_POINT0_MASK        0x000000FFu
#define BSL_REF_FALLBACK_POINT1_SHIFT       8
#define BSL_REF_FALLBACK_POINT1_MASK        0x0000FF00u
#define BSL_REF_FALLBACK_POINT2_SHIFT       16
#define BSL_REF_FALLBACK_POINT2_MASK        0x00FF0000u
#define BSL_REF_FALLBACK_POINT3_SHIFT       24
#define BSL_REF_FALLBACK_POINT3_MASK        0xFF000000u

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

/* Reserved for registers to come; accesses answer with an error until then */
#define BSL_REFRESH_BASE                    0x200u
#define BSL_POWER_BASE                      0x300u
#define BSL_SWITCH_BASE                     0x380u
#define BSL_PHY_BASE                        0x400u
#define BSL_MRW_TABLE_BASE                  0x600u
#define BSL_TEMP_TABLE_BASE                 0x800u
#define BSL_PORT_COUNTERS_BASE              0x900u

#endif
