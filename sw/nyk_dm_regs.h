#ifndef NYK_DM_REGS_H
#define NYK_DM_REGS_H

/* Byte offsets from the distribution matcher's AXI4-Lite base. */

#define NYK_DM_ID                       0x000u
#define NYK_DM_CONTROL                  0x004u
#define NYK_DM_TX_COMPOSITION           0x008u
#define NYK_DM_RX_COMPOSITION           0x00Cu
#define NYK_DM_STATUS                   0x010u
#define NYK_DM_IRQ_STATUS               0x014u
#define NYK_DM_IRQ_ENABLE               0x018u
#define NYK_DM_COUNTER_CONTROL          0x01Cu

/* Counters read the last snapshot. */
#define NYK_DM_TX_FRAMES                0x100u
#define NYK_DM_TX_BLOCKS                0x104u
#define NYK_DM_TX_UNDERRUNS             0x108u
#define NYK_DM_RX_FRAMES                0x10Cu
#define NYK_DM_RX_BLOCKS                0x110u
#define NYK_DM_RX_WEIGHT_ERRORS         0x114u
#define NYK_DM_RX_FLAGGED               0x118u
#define NYK_DM_RX_FRAMING_ERRORS        0x11Cu
#define NYK_DM_COUNTER_FIRST            NYK_DM_TX_FRAMES
#define NYK_DM_COUNTER_COUNT            8u
#define NYK_DM_COUNTER_MAX              0xFFFFFFFFu

/* ID */
#define NYK_DM_ID_VALUE                 0x4E594B20u

/* CONTROL */
#define NYK_DM_CONTROL_TX_ENABLE_MASK   0x00000001u
#define NYK_DM_CONTROL_RX_ENABLE_MASK   0x00000002u
#define NYK_DM_CONTROL_RESET            0x00000003u

/* TX_COMPOSITION and RX_COMPOSITION: W above N/2 is refused */
#define NYK_DM_W_SHIFT                  0u
#define NYK_DM_W_MASK                   0x0000007Fu
#define NYK_DM_GUARD_SHIFT              8u
#define NYK_DM_GUARD_MASK               0x00000F00u
#define NYK_DM_TX_COMPOSITION_RESET     0x00000000u
#define NYK_DM_RX_COMPOSITION_RESET     0x00000800u

/* STATUS */
#define NYK_DM_STATUS_RX_W_SHIFT        0u
#define NYK_DM_STATUS_RX_W_MASK         0x0000007Fu
#define NYK_DM_STATUS_RX_BUSY_MASK      0x00000100u

/* IRQ_STATUS and IRQ_ENABLE */
#define NYK_DM_IRQ_WEIGHT_ERROR         0x00000001u
#define NYK_DM_IRQ_FLAGGED              0x00000002u
#define NYK_DM_IRQ_UNDERRUN             0x00000004u
#define NYK_DM_IRQ_FRAMING_ERROR        0x00000008u
#define NYK_DM_IRQ_ALL                  0x0000000Fu

/* COUNTER_CONTROL */
#define NYK_DM_COUNTER_SNAPSHOT         0x00000001u
#define NYK_DM_COUNTER_CLEAR            0x00000002u

/* m_data_tuser */
#define NYK_DM_USER_UNCORRECTABLE       0x0001u
#define NYK_DM_USER_WEIGHT_ERROR        0x0002u
#define NYK_DM_USER_CHANGE              0x0004u
#define NYK_DM_USER_BAD                 0x0008u
#define NYK_DM_USER_RATE_SHIFT          4u
#define NYK_DM_USER_RATE_MASK           0x00F0u
#define NYK_DM_USER_VALID_SHIFT         8u
#define NYK_DM_USER_VALID_MASK          0x7F00u

/* Receive latency from the codec's last beat to the packet's last beat */
#define NYK_DM_RX_LATENCY               480u

#endif
