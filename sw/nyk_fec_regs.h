#ifndef NYK_FEC_REGS_H
#define NYK_FEC_REGS_H

/* Byte offsets from the block's AXI4-Lite base. Every register is 32 bits. */

#define NYK_ID                      0x000u
#define NYK_CONFIG                  0x004u
#define NYK_SYNC_CONFIG             0x008u
#define NYK_EST_CONFIG              0x00Cu
#define NYK_STATUS                  0x010u
#define NYK_ESTIMATE                0x014u
#define NYK_THRESHOLD(e)            (0x020u + 4u * (unsigned)(e))
#define NYK_THRESHOLD_COUNT         8u
#define NYK_HYSTERESIS              0x040u
#define NYK_TABLE_COMMIT            0x044u
#define NYK_IRQ_STATUS              0x048u
#define NYK_IRQ_ENABLE              0x04Cu
#define NYK_COUNTER_CONTROL         0x050u
#define NYK_SHAPE                   0x054u
#define NYK_SHAPE_OFFSET            0x058u

/* Counters read the last snapshot. */
#define NYK_FRAMES_RECEIVED         0x100u
#define NYK_FRAMES_DELIVERED        0x104u
#define NYK_FRAMES_UNCORRECTABLE    0x108u
#define NYK_FILL_FRAMES_IN          0x10Cu
#define NYK_FRAMES_SENT             0x110u
#define NYK_FILL_FRAMES_SENT        0x114u
#define NYK_CORRECTED_BITS          0x118u
#define NYK_CHECKED_BITS            0x11Cu
#define NYK_ITERATIONS              0x120u
#define NYK_CONTROL_WORDS_FAILED    0x124u
#define NYK_HEADERS_MISSED          0x128u
#define NYK_LOCKS_LOST              0x12Cu
#define NYK_FRAMES_DROPPED          0x130u
#define NYK_FRAMES_STOPPED          0x134u
#define NYK_FRAMING_ERRORS          0x138u
#define NYK_COUNTER_FIRST           NYK_FRAMES_RECEIVED
#define NYK_COUNTER_COUNT           15u
#define NYK_COUNTER_MAX             0xFFFFFFFFu

/* ID */
#define NYK_ID_VALUE                0x4E594B01u

/* CONFIG */
#define NYK_CONFIG_FORCED_SHIFT     0u
#define NYK_CONFIG_FORCED_MASK      0x00000001u
#define NYK_CONFIG_FORCED_RATE_SHIFT 4u
#define NYK_CONFIG_FORCED_RATE_MASK 0x000000F0u
#define NYK_CONFIG_EARLY_STOP_SHIFT 8u
#define NYK_CONFIG_EARLY_STOP_MASK  0x00000100u
#define NYK_CONFIG_RESET            0x00000180u

/* SYNC_CONFIG */
#define NYK_SYNC_CONFIG_HUNT_THRESHOLD_SHIFT 0u
#define NYK_SYNC_CONFIG_HUNT_THRESHOLD_MASK  0x0000001Fu
#define NYK_SYNC_CONFIG_RESET       0x00000006u

/* EST_CONFIG */
#define NYK_EST_CONFIG_LANE_CLASS_SHIFT 0u
#define NYK_EST_CONFIG_LANE_CLASS_MASK  0x0000FFFFu
#define NYK_EST_CONFIG_RESET        0x0000AAAAu

/* STATUS */
#define NYK_STATUS_LOCKED_SHIFT     0u
#define NYK_STATUS_LOCKED_MASK      0x00000001u
#define NYK_STATUS_TX_PENDING_SHIFT 1u
#define NYK_STATUS_TX_PENDING_MASK  0x00000002u
#define NYK_STATUS_RX_RATE_SHIFT    4u
#define NYK_STATUS_RX_RATE_MASK     0x000000F0u
#define NYK_STATUS_TX_RATE_SHIFT    8u
#define NYK_STATUS_TX_RATE_MASK     0x00000F00u
#define NYK_STATUS_TX_NEXT_SHIFT    12u
#define NYK_STATUS_TX_NEXT_MASK     0x0000F000u
#define NYK_STATUS_PEER_REQUEST_SHIFT 16u
#define NYK_STATUS_PEER_REQUEST_MASK  0x000F0000u
#define NYK_STATUS_OUR_REQUEST_SHIFT  20u
#define NYK_STATUS_OUR_REQUEST_MASK   0x00F00000u

/* ESTIMATE: ES_N0 is signed, in units of 1/256 dB. */
#define NYK_ESTIMATE_ES_N0_SHIFT    0u
#define NYK_ESTIMATE_ES_N0_MASK     0x0000FFFFu
#define NYK_ESTIMATE_VALID_SHIFT    31u
#define NYK_ESTIMATE_VALID_MASK     0x80000000u

/* THRESHOLD[e] and HYSTERESIS, in units of 1/256 dB */
#define NYK_THRESHOLD_VALUE_SHIFT   0u
#define NYK_THRESHOLD_VALUE_MASK    0x0000FFFFu
#define NYK_THRESHOLD0_RESET        0x00000D80u
#define NYK_THRESHOLD1_RESET        0x00000D12u
#define NYK_THRESHOLD2_RESET        0x00000CACu
#define NYK_THRESHOLD3_RESET        0x00000C6Fu
#define NYK_THRESHOLD4_RESET        0x00000C35u
#define NYK_THRESHOLD5_RESET        0x00000C00u
#define NYK_THRESHOLD6_RESET        0x00000BCDu
#define NYK_THRESHOLD7_RESET        0x00000B9Eu
#define NYK_THRESHOLD_RESET(e)                                              \
    ((unsigned)(e) == 0u ? NYK_THRESHOLD0_RESET :                           \
     (unsigned)(e) == 1u ? NYK_THRESHOLD1_RESET :                           \
     (unsigned)(e) == 2u ? NYK_THRESHOLD2_RESET :                           \
     (unsigned)(e) == 3u ? NYK_THRESHOLD3_RESET :                           \
     (unsigned)(e) == 4u ? NYK_THRESHOLD4_RESET :                           \
     (unsigned)(e) == 5u ? NYK_THRESHOLD5_RESET :                           \
     (unsigned)(e) == 6u ? NYK_THRESHOLD6_RESET : NYK_THRESHOLD7_RESET)
#define NYK_HYSTERESIS_VALUE_SHIFT  0u
#define NYK_HYSTERESIS_VALUE_MASK   0x0000FFFFu
#define NYK_HYSTERESIS_RESET        0x00000080u

/* TABLE_COMMIT */
#define NYK_TABLE_COMMIT_COMMIT     0x00000001u

/* SHAPE: PRIOR is a signed LLR added to shaped amplitude bits */
#define NYK_SHAPE_SHAPED_SHIFT      0u
#define NYK_SHAPE_SHAPED_MASK       0x00000001u
#define NYK_SHAPE_PRIOR_SHIFT       8u
#define NYK_SHAPE_PRIOR_MASK        0x00001F00u
#define NYK_SHAPE_RESET             0x00000000u

/* SHAPE_OFFSET: signed, in units of 1/256 dB */
#define NYK_SHAPE_OFFSET_OFFSET_SHIFT 0u
#define NYK_SHAPE_OFFSET_OFFSET_MASK 0x0000FFFFu
#define NYK_SHAPE_OFFSET_RESET      0x00000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define NYK_IRQ_LOCK_LOST           0x00000001u
#define NYK_IRQ_FRAME_DROPPED       0x00000002u
#define NYK_IRQ_UNCORRECTABLE       0x00000004u
#define NYK_IRQ_FRAMING_ERROR       0x00000008u
#define NYK_IRQ_FRAME_STOPPED       0x00000010u
#define NYK_IRQ_RX_RATE_CHANGE      0x00000020u
#define NYK_IRQ_ALL                 0x0000003Fu
#define NYK_IRQ_STATUS_RESET        0x00000000u
#define NYK_IRQ_ENABLE_RESET        0x00000000u

/* COUNTER_CONTROL */
#define NYK_COUNTER_CONTROL_SNAPSHOT 0x00000001u
#define NYK_COUNTER_CONTROL_CLEAR    0x00000002u

/* Rate indices */
#define NYK_RATE_MAX                8u
#define NYK_RATE_RESET              8u

#endif
