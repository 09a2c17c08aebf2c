#ifndef LRP_REGS_H
#define LRP_REGS_H

/* register offsets from the APB base */
#define LRP_ID                      0x000u
#define LRP_CTRL                    0x004u
#define LRP_STATUS                  0x008u
#define LRP_FRAME_CFG               0x010u
#define LRP_FRAME_GATE              0x014u
#define LRP_DET_TAPS0               0x018u
#define LRP_DET_TAPS1               0x01Cu
#define LRP_DET_CFG                 0x020u
#define LRP_REF_WIN                 0x024u
#define LRP_REF_CFG                 0x028u
#define LRP_PILEUP_CFG              0x02Cu
#define LRP_CAL_CTRL                0x030u
#define LRP_CAL_TARGET              0x034u
#define LRP_CAL_SHOTS               0x038u
#define LRP_TRACK_CFG               0x03Cu
#define LRP_TEMP_CFG                0x040u
#define LRP_TEMP_STATUS             0x044u
#define LRP_CAL_STATUS              0x048u
#define LRP_ZOOM_CFG                0x04Cu
#define LRP_DMA_BASE                0x050u
#define LRP_DMA_SIZE                0x054u
#define LRP_DESC_HEAD               0x058u
#define LRP_DESC_TAIL               0x05Cu
#define LRP_DROP_COUNT              0x060u
#define LRP_DMA_STATUS              0x064u
#define LRP_DMA_ERR_ADDR            0x068u
#define LRP_INT_STATUS              0x070u
#define LRP_INT_ENABLE              0x074u
#define LRP_COINC_CFG               0x078u
#define LRP_CNT_COINC_DROP          0x07Cu
#define LRP_CNT_ACCEPTED            0x080u
#define LRP_CNT_TAG_ERR             0x084u
#define LRP_CNT_CHAN_ERR            0x088u
#define LRP_CNT_TDC_ERR             0x08Cu
#define LRP_CNT_GATED               0x090u
#define LRP_CNT_DISARMED            0x094u
#define LRP_CNT_SATURATED           0x098u
#define LRP_CNT_MARKER_ERR          0x09Cu
#define LRP_CNT_MARKER_DISARMED     0x0A0u
#define LRP_CNT_OVERRUN             0x0A4u
#define LRP_CNT_POINTS              0x0A8u
#define LRP_CNT_REF_MISSING         0x0ACu
#define LRP_CNT_REF_DOUBLE          0x0B0u
#define LRP_CNT_ZOOM_GUARD          0x0B4u
#define LRP_CNT_ZOOM_OUT            0x0B8u
#define LRP_CNT_CLEAR               0x0BCu
#define LRP_HEALTH_CFG              0x0C0u
#define LRP_HEALTH_SAT              0x0C4u
#define LRP_HEALTH_STATUS           0x0C8u
#define LRP_HEALTH_CHAN             0x0CCu
#define LRP_TBL_ADDR                0x0D0u
#define LRP_TBL_DATA                0x0D4u
#define LRP_HEALTH_STUCK            0x0D8u
#define LRP_CAL_FAIL0               0x0E0u
#define LRP_CAL_FAIL1               0x0E4u
#define LRP_CAL_FAIL2               0x0E8u
#define LRP_STUCK_MAP0              0x0F0u
#define LRP_STUCK_MAP1              0x0F4u
#define LRP_CODE_CFG                0x0F8u
#define LRP_CNT_LOCAL_REJECT        0x0FCu
#define LRP_XYZ_CFG                 0x100u
#define LRP_ANGLE_STATUS            0x104u
#define LRP_ECC_CFG                 0x108u
#define LRP_ECC_STATUS              0x10Cu
#define LRP_ECC_COUNT_HIST          0x110u
#define LRP_ECC_COUNT_TABLE         0x114u
#define LRP_ECC_COUNT_COEF          0x118u
#define LRP_ECC_COUNT_DUMP          0x11Cu
#define LRP_ECC_LOG                 0x120u
#define LRP_ECC_INJECT              0x124u

#define LRP_ID_VALUE                0x4C520150u

/* CTRL */
#define LRP_CTRL_ARM_SHIFT          0u
#define LRP_CTRL_ARM_MASK           0x00000001u
#define LRP_CTRL_RING_FLUSH_SHIFT   1u
#define LRP_CTRL_RING_FLUSH_MASK    0x00000002u
#define LRP_CTRL_ERR_CLEAR_SHIFT    2u
#define LRP_CTRL_ERR_CLEAR_MASK     0x00000004u

/* STATUS */
#define LRP_STATUS_RUNNING_SHIFT      0u
#define LRP_STATUS_RUNNING_MASK       0x00000001u
#define LRP_STATUS_SYNCED_SHIFT       1u
#define LRP_STATUS_SYNCED_MASK        0x00000002u
#define LRP_STATUS_INIT_DONE_SHIFT    2u
#define LRP_STATUS_INIT_DONE_MASK     0x00000004u
#define LRP_STATUS_RING_HALTED_SHIFT  3u
#define LRP_STATUS_RING_HALTED_MASK   0x00000008u
#define LRP_STATUS_SHADOW_READY_SHIFT 4u
#define LRP_STATUS_SHADOW_READY_MASK  0x00000010u
#define LRP_STATUS_FACTORY_BUSY_SHIFT 5u
#define LRP_STATUS_FACTORY_BUSY_MASK  0x00000020u
#define LRP_STATUS_DMA_BUSY_SHIFT     6u
#define LRP_STATUS_DMA_BUSY_MASK      0x00000040u
#define LRP_STATUS_CTX_USED_SHIFT     8u
#define LRP_STATUS_CTX_USED_MASK      0x00000F00u
#define LRP_STATUS_BUF_FREE_SHIFT     12u
#define LRP_STATUS_BUF_FREE_MASK      0x00003000u

/* FRAME_CFG (shadowed) */
#define LRP_FRAME_CFG_SHOTS_SHIFT   0u
#define LRP_FRAME_CFG_SHOTS_MASK    0x000001FFu
#define LRP_FRAME_CFG_MODE_SHIFT    12u
#define LRP_FRAME_CFG_MODE_MASK     0x00001000u
#define LRP_FRAME_CFG_PILEUP_SHIFT  13u
#define LRP_FRAME_CFG_PILEUP_MASK   0x00002000u
#define LRP_FRAME_CFG_DUMP_SHIFT    14u
#define LRP_FRAME_CFG_DUMP_MASK     0x00004000u
#define LRP_FRAME_CFG_ECHOES_SHIFT  16u
#define LRP_FRAME_CFG_ECHOES_MASK   0x00070000u
#define LRP_MODE_MULTI_EVENT        0u
#define LRP_MODE_FIRST_PHOTON       1u
#define LRP_PILEUP_NONE             0u
#define LRP_PILEUP_COATES           1u

/* FRAME_GATE (shadowed), time bins */
#define LRP_FRAME_GATE_LO_SHIFT     0u
#define LRP_FRAME_GATE_LO_MASK      0x000007FFu
#define LRP_FRAME_GATE_HI_SHIFT     16u
#define LRP_FRAME_GATE_HI_MASK      0x07FF0000u

/* DET_TAPS0/1 (shadowed): tap k in byte k % 4 */
#define LRP_DET_TAP_SHIFT(k)        (8u * ((k) % 4u))
#define LRP_DET_TAP_MASK(k)         (0xFFu << LRP_DET_TAP_SHIFT(k))

/* DET_CFG (shadowed) */
#define LRP_DET_CFG_K_SHIFT            0u
#define LRP_DET_CFG_K_MASK             0x000000FFu
#define LRP_DET_CFG_PULSE_WIDTH_SHIFT  8u
#define LRP_DET_CFG_PULSE_WIDTH_MASK   0x00000F00u
#define LRP_DET_CFG_WINDOW_SHIFT       12u
#define LRP_DET_CFG_WINDOW_MASK        0x00003000u
#define LRP_DET_CFG_LOCAL_SHIFT        16u
#define LRP_DET_CFG_LOCAL_MASK         0x00010000u

/* REF_WIN, REF_CFG, PILEUP_CFG (shadowed) */
#define LRP_REF_WIN_LO_SHIFT        0u
#define LRP_REF_WIN_LO_MASK         0x000003FFu
#define LRP_REF_WIN_HI_SHIFT        16u
#define LRP_REF_WIN_HI_MASK         0x03FF0000u
#define LRP_REF_CFG_MIN_SHIFT       0u
#define LRP_REF_CFG_MIN_MASK        0x000003FFu
#define LRP_PILEUP_CFG_NS_FLOOR_SHIFT 0u
#define LRP_PILEUP_CFG_NS_FLOOR_MASK  0x000001FFu

/* CAL_CTRL (shadowed except FACTORY) */
#define LRP_CAL_CTRL_FACTORY_SHIFT     0u
#define LRP_CAL_CTRL_FACTORY_MASK      0x00000001u
#define LRP_CAL_CTRL_TRACK_SHIFT       1u
#define LRP_CAL_CTRL_TRACK_MASK        0x00000002u
#define LRP_CAL_CTRL_TRACK_SHIFT_SHIFT 4u
#define LRP_CAL_CTRL_TRACK_SHIFT_MASK  0x000000F0u
#define LRP_CAL_CTRL_WALK_SHIFT_SHIFT  8u
#define LRP_CAL_CTRL_WALK_SHIFT_MASK   0x00000700u

/* CAL_TARGET, CAL_SHOTS, TRACK_CFG */
#define LRP_CAL_TARGET_T_SHIFT      0u
#define LRP_CAL_TARGET_T_MASK       0x0000FFFFu
#define LRP_CAL_SHOTS_SHIFT         0u
#define LRP_CAL_SHOTS_MASK          0x000FFFFFu
#define LRP_TRACK_CFG_MARGIN_SHIFT  0u
#define LRP_TRACK_CFG_MARGIN_MASK   0x0000FFFFu

/* TEMP_CFG (shadowed), TEMP_STATUS */
#define LRP_TEMP_CFG_T_BASE_SHIFT   0u
#define LRP_TEMP_CFG_T_BASE_MASK    0x00000FFFu
#define LRP_TEMP_CFG_T_SHIFT_SHIFT  16u
#define LRP_TEMP_CFG_T_SHIFT_MASK   0x000F0000u
#define LRP_TEMP_STATUS_NOW_SHIFT   0u
#define LRP_TEMP_STATUS_NOW_MASK    0x00000FFFu
#define LRP_TEMP_STATUS_POINT_SHIFT 16u
#define LRP_TEMP_STATUS_POINT_MASK  0x0FFF0000u

/* CAL_STATUS */
#define LRP_CAL_STATUS_FACTORY_BUSY_SHIFT 0u
#define LRP_CAL_STATUS_FACTORY_BUSY_MASK  0x00000001u
#define LRP_CAL_STATUS_SHADOW_READY_SHIFT 1u
#define LRP_CAL_STATUS_SHADOW_READY_MASK  0x00000002u
#define LRP_CAL_STATUS_FACTORY_ERR_SHIFT  2u
#define LRP_CAL_STATUS_FACTORY_ERR_MASK   0x00000004u

/* ZOOM_CFG (shadowed except ENABLE) */
#define LRP_ZOOM_CFG_ENABLE_SHIFT        0u
#define LRP_ZOOM_CFG_ENABLE_MASK         0x00000001u
#define LRP_ZOOM_CFG_COARSE_SHOTS_SHIFT  8u
#define LRP_ZOOM_CFG_COARSE_SHOTS_MASK   0x0000FF00u
#define LRP_ZOOM_CFG_MIN_COUNT_SHIFT     16u
#define LRP_ZOOM_CFG_MIN_COUNT_MASK      0x03FF0000u
#define LRP_ZOOM_COARSE_SHOTS_MIN        4u
#define LRP_ZOOM_TIME_BINS               2048u
#define LRP_ZOOM_PAGES                   16u

/* COINC_CFG (shadowed) */
#define LRP_COINC_CFG_ENABLE_SHIFT       0u
#define LRP_COINC_CFG_ENABLE_MASK        0x00000001u
#define LRP_COINC_CFG_ACTION_SHIFT       1u
#define LRP_COINC_CFG_ACTION_MASK        0x00000002u
#define LRP_COINC_ACTION_FLAG            0u
#define LRP_COINC_ACTION_DROP            1u
#define LRP_COINC_CFG_NEED_SHIFT         2u
#define LRP_COINC_CFG_NEED_MASK          0x0000001Cu
#define LRP_COINC_CFG_SPACE_SHIFT        5u
#define LRP_COINC_CFG_SPACE_MASK         0x00000020u
#define LRP_COINC_CFG_PREV_SHIFT         6u
#define LRP_COINC_CFG_PREV_MASK          0x00000040u
#define LRP_COINC_CFG_DIAG_SHIFT         7u
#define LRP_COINC_CFG_DIAG_MASK          0x00000080u
#define LRP_COINC_CFG_WINDOW_SHIFT       8u
#define LRP_COINC_CFG_WINDOW_MASK        0x0003FF00u
#define LRP_COINC_CFG_STRONG_SHIFT       18u
#define LRP_COINC_CFG_STRONG_MASK        0xFFFC0000u
#define LRP_COINC_NEED_MIN               1u
#define LRP_COINC_NEED_MAX               5u

/* CODE_CFG (not shadowed) */
#define LRP_CODE_CFG_ENABLE_SHIFT        0u
#define LRP_CODE_CFG_ENABLE_MASK         0x00000001u
#define LRP_CODE_CFG_SPAN_SHIFT          8u
#define LRP_CODE_CFG_SPAN_MASK           0x00000700u
#define LRP_CODE_CFG_SEED_SHIFT          16u
#define LRP_CODE_CFG_SEED_MASK           0x00FF0000u
#define LRP_CODE_SPAN_MIN                1u
#define LRP_CODE_SPAN_MAX                7u

/* XYZ_CFG (shadowed) */
#define LRP_XYZ_CFG_ENABLE_SHIFT         0u
#define LRP_XYZ_CFG_ENABLE_MASK          0x00000001u

/* ANGLE_STATUS */
#define LRP_ANGLE_STATUS_ACTIVE_VALID_SHIFT 0u
#define LRP_ANGLE_STATUS_ACTIVE_VALID_MASK  0x00000001u
#define LRP_ANGLE_STATUS_SHADOW_READY_SHIFT 1u
#define LRP_ANGLE_STATUS_SHADOW_READY_MASK  0x00000002u
#define LRP_ANGLE_STATUS_SWAPS_SHIFT        8u
#define LRP_ANGLE_STATUS_SWAPS_MASK         0x0000FF00u

/* memory protection classes, the code of each in ECC_STATUS, ECC_LOG and ECC_INJECT */
#define LRP_ECC_CLASS_HIST               0u
#define LRP_ECC_CLASS_TABLE              1u
#define LRP_ECC_CLASS_COEF               2u
#define LRP_ECC_CLASS_DUMP               3u
#define LRP_ECC_CLASSES                  4u
#define LRP_ECC_CODE_BITS_HIST           31u
#define LRP_ECC_CODE_BITS_TABLE          39u
#define LRP_ECC_CODE_BITS_COEF           27u
#define LRP_ECC_CODE_BITS_DUMP           31u

/* ECC_CFG (not shadowed) */
#define LRP_ECC_CFG_TABLE_SCRUB_SHIFT    0u
#define LRP_ECC_CFG_TABLE_SCRUB_MASK     0x00000001u
#define LRP_ECC_CFG_HIST_SCRUB_SHIFT     1u
#define LRP_ECC_CFG_HIST_SCRUB_MASK      0x00000002u
#define LRP_ECC_CFG_INTERVAL_SHIFT       8u
#define LRP_ECC_CFG_INTERVAL_MASK        0x00000F00u
#define LRP_ECC_CFG_RESET                0x00000603u

/* ECC_STATUS (write 1 to clear): corrected and uncorrectable bit of class q */
#define LRP_ECC_STATUS_CE(q)             (1u << (2u * (q)))
#define LRP_ECC_STATUS_UE(q)             (1u << (2u * (q) + 1u))
#define LRP_ECC_STATUS_ALL               0x000000FFu

/* ECC_COUNT_HIST to ECC_COUNT_DUMP: 16 bits saturating each, a write of any value clears both */
#define LRP_ECC_COUNT(q)                 (LRP_ECC_COUNT_HIST + 4u * (q))
#define LRP_ECC_COUNT_CE_SHIFT           0u
#define LRP_ECC_COUNT_CE_MASK            0x0000FFFFu
#define LRP_ECC_COUNT_UE_SHIFT           16u
#define LRP_ECC_COUNT_UE_MASK            0xFFFF0000u

/* ECC_LOG */
#define LRP_ECC_LOG_WORD_SHIFT           0u
#define LRP_ECC_LOG_WORD_MASK            0x000007FFu
#define LRP_ECC_LOG_INSTANCE_SHIFT       16u
#define LRP_ECC_LOG_INSTANCE_MASK        0x007F0000u
#define LRP_ECC_LOG_CLASS_SHIFT          24u
#define LRP_ECC_LOG_CLASS_MASK           0x03000000u
#define LRP_ECC_LOG_VALID                (1u << 31)

/* ECC_INJECT: ACTED, INSTANCE and WORD are read only */
#define LRP_ECC_INJECT_ARM               (1u << 0)
#define LRP_ECC_INJECT_DOUBLE            (1u << 1)
#define LRP_ECC_INJECT_CLASS_SHIFT       2u
#define LRP_ECC_INJECT_CLASS_MASK        0x0000000Cu
#define LRP_ECC_INJECT_BIT_SHIFT         4u
#define LRP_ECC_INJECT_BIT_MASK          0x000003F0u
#define LRP_ECC_INJECT_ACTED             (1u << 10)
#define LRP_ECC_INJECT_INSTANCE_SHIFT    11u
#define LRP_ECC_INJECT_INSTANCE_MASK     0x0003F800u
#define LRP_ECC_INJECT_WORD_SHIFT        18u
#define LRP_ECC_INJECT_WORD_MASK         0x1FFC0000u

/* point record */
#define LRP_REC_BYTES                    64u
#define LRP_REC_FLAG_REF_LOST            (1u << 0)
#define LRP_REC_FLAG_REF_FAULT           (1u << 1)
#define LRP_REC_FLAG_TEMP_CLAMPED        (1u << 2)
#define LRP_REC_FLAG_DRIFT               (1u << 3)
#define LRP_REC_FLAG_SATURATED           (1u << 4)
#define LRP_REC_FLAG_NO_BG               (1u << 5)
#define LRP_REC_FLAG_ECHO_DROPPED        (1u << 6)
#define LRP_REC_FLAG_TAG_ERR             (1u << 7)
#define LRP_REC_FLAG_MARKER_ERR          (1u << 8)
#define LRP_REC_FLAG_EVENT_ERR           (1u << 9)
#define LRP_REC_FLAG_PILEUP_SAT          (1u << 10)
#define LRP_REC_FLAG_FLOOR_HIT           (1u << 11)
#define LRP_REC_FLAG_FACTORY             (1u << 12)
#define LRP_REC_FLAG_ZOOM_SHORT          (1u << 13)
#define LRP_REC_FLAG_COINC_DROP          (1u << 14)
#define LRP_REC_FLAG_NO_ANGLE            (1u << 15)
#define LRP_REC_TIME_SHIFT               0u
#define LRP_REC_TIME_MASK                0x001FFFFFu
#define LRP_REC_TIME_SUPPORT_SHIFT       28u
#define LRP_REC_TIME_SUPPORT_MASK        0x70000000u
#define LRP_REC_TIME_PASS_SHIFT          31u
#define LRP_REC_TIME_PASS_MASK           0x80000000u
#define LRP_POINT_REC_BYTES              4096u

/* long record (XYZ_CFG.ENABLE = 1): the point record, then one coordinate slot per echo */
#define LRP_LONG_REC_BYTES               128u
#define LRP_LONG_POINT_REC_BYTES         8192u
#define LRP_LONG_REC_SLOT_BASE           64u
#define LRP_LONG_REC_SLOT_BYTES          16u
#define LRP_LONG_REC_SLOT(i)             (LRP_LONG_REC_SLOT_BASE + LRP_LONG_REC_SLOT_BYTES * (i))
#define LRP_LONG_REC_X                   0u
#define LRP_LONG_REC_Y                   4u
#define LRP_LONG_REC_Z                   8u
#define LRP_LONG_REC_SCAN                12u
#define LRP_LONG_REC_SCAN_ALPHA_SHIFT    0u
#define LRP_LONG_REC_SCAN_ALPHA_MASK     0x0000FFFFu
#define LRP_LONG_REC_SCAN_SWAPS_SHIFT    16u
#define LRP_LONG_REC_SCAN_SWAPS_MASK     0x00FF0000u
#define LRP_LONG_REC_SCAN_NO_ANGLE_SHIFT 24u
#define LRP_LONG_REC_SCAN_NO_ANGLE_MASK  0x01000000u

/* descriptor: type in w2, DONE, code and point number in w3 */
#define LRP_DESC_BYTES              16u
#define LRP_DESC_TYPE_SHIFT         0u
#define LRP_DESC_TYPE_MASK          0x0000000Fu
#define LRP_DESC_TYPE_POINT         1u
#define LRP_DESC_TYPE_TABLE         2u
#define LRP_DESC_TYPE_ANGLE         3u
#define LRP_DESC_DONE_SHIFT         0u
#define LRP_DESC_DONE_MASK          0x00000001u
#define LRP_DESC_CODE_SHIFT         1u
#define LRP_DESC_CODE_MASK          0x0000000Eu
#define LRP_DESC_OK                 0u
#define LRP_DESC_WRONG_TYPE         1u
#define LRP_DESC_SHORT              2u
#define LRP_DESC_MISALIGNED         3u
#define LRP_DESC_CAL_BUSY           4u
#define LRP_DESC_POINT_SHIFT        16u
#define LRP_DESC_POINT_MASK         0xFFFF0000u

/* descriptor ring */
#define LRP_DMA_BASE_SHIFT          4u
#define LRP_DMA_BASE_MASK           0xFFFFFFF0u
#define LRP_DMA_SIZE_SHIFT          0u
#define LRP_DMA_SIZE_MASK           0x0000FFFFu
#define LRP_DESC_HEAD_SHIFT         0u
#define LRP_DESC_HEAD_MASK          0x0000FFFFu
#define LRP_DESC_TAIL_SHIFT         0u
#define LRP_DESC_TAIL_MASK          0x0000FFFFu
#define LRP_DMA_STATUS_HALTED_SHIFT        0u
#define LRP_DMA_STATUS_HALTED_MASK         0x00000001u
#define LRP_DMA_STATUS_BUSY_SHIFT          1u
#define LRP_DMA_STATUS_BUSY_MASK           0x00000002u
#define LRP_DMA_STATUS_FLUSH_REFUSED_SHIFT 2u
#define LRP_DMA_STATUS_FLUSH_REFUSED_MASK  0x00000004u

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define LRP_IRQ_DESC_DONE           (1u << 0)
#define LRP_IRQ_DROP                (1u << 1)
#define LRP_IRQ_AXI_ERR             (1u << 2)
#define LRP_IRQ_DRIFT               (1u << 3)
#define LRP_IRQ_REF_FAULT           (1u << 4)
#define LRP_IRQ_HEALTH              (1u << 5)
#define LRP_IRQ_CAL_DONE            (1u << 6)
#define LRP_IRQ_CAL_ERR             (1u << 7)
#define LRP_IRQ_OVERRUN             (1u << 8)
#define LRP_IRQ_EVENT_ERR           (1u << 9)
#define LRP_IRQ_ECC_CE              (1u << 10)
#define LRP_IRQ_ECC_UE              (1u << 11)
#define LRP_IRQ_ALL                 0x00000FFFu

/* CNT_CLEAR */
#define LRP_CNT_CLEAR_ALL           0x00000001u

/* health */
#define LRP_HEALTH_CFG_RATE_HI_SHIFT  0u
#define LRP_HEALTH_CFG_RATE_HI_MASK   0x0000FFFFu
#define LRP_HEALTH_CFG_RATE_LO_SHIFT  16u
#define LRP_HEALTH_CFG_RATE_LO_MASK   0xFFFF0000u
#define LRP_HEALTH_SAT_THR_SHIFT      0u
#define LRP_HEALTH_SAT_THR_MASK       0x0000FFFFu
#define LRP_HEALTH_STATUS_RATE_HIGH   (1u << 0)
#define LRP_HEALTH_STATUS_RATE_LOW    (1u << 1)
#define LRP_HEALTH_STATUS_SATURATION  (1u << 2)
#define LRP_HEALTH_STATUS_REF_LOSS    (1u << 3)
#define LRP_HEALTH_STATUS_OVERRUN     (1u << 4)
#define LRP_HEALTH_STATUS_STUCK       (1u << 5)
#define LRP_HEALTH_STATUS_ALL         0x0000003Fu
#define LRP_HEALTH_CHAN_RATE_SHIFT    0u
#define LRP_HEALTH_CHAN_RATE_MASK     0x0000007Fu
#define LRP_HEALTH_CHAN_STUCK_SHIFT   8u
#define LRP_HEALTH_CHAN_STUCK_MASK    0x00007F00u
#define LRP_HEALTH_STUCK_POINTS_SHIFT 0u
#define LRP_HEALTH_STUCK_POINTS_MASK  0x0000000Fu
#define LRP_HEALTH_STUCK_MIN_SHIFT    16u
#define LRP_HEALTH_STUCK_MIN_MASK     0x03FF0000u

/* STUCK_MAP0 holds receive channels 31 to 0, STUCK_MAP1 channels 63 to 32 */
#define LRP_STUCK_MAP(c)            (LRP_STUCK_MAP0 + 4u * ((c) / 32u))
#define LRP_STUCK_MAP_BIT(c)        (1u << ((c) % 32u))

/* calibration table read-back */
#define LRP_TBL_ADDR_WORD_SHIFT     0u
#define LRP_TBL_ADDR_WORD_MASK      0x000007FFu
#define LRP_TBL_ADDR_SHADOW_SHIFT   16u
#define LRP_TBL_ADDR_SHADOW_MASK    0x00010000u
#define LRP_TBL_WORDS               1072u
#define LRP_TBL_IMAGE_BYTES         4288u

/* angle image: row c holds the elevation of receive channel c in [15:0] and its azimuth offset in
   [31:16], both signed binary angles of 2^16 per turn */
#define LRP_ANGLE_ROWS              64u
#define LRP_ANGLE_IMAGE_BYTES       256u
#define LRP_ANGLE_ELEVATION_SHIFT   0u
#define LRP_ANGLE_ELEVATION_MASK    0x0000FFFFu
#define LRP_ANGLE_AZIMUTH_SHIFT     16u
#define LRP_ANGLE_AZIMUTH_MASK      0xFFFF0000u

#endif
