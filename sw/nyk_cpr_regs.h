#ifndef NYK_CPR_REGS_H
#define NYK_CPR_REGS_H

/* Byte offsets from the carrier-phase recovery's AXI4-Lite base. */

#define NYK_CPR_ID                      0x000u
#define NYK_CPR_CONTROL                 0x004u
#define NYK_CPR_LEVEL                   0x008u
#define NYK_CPR_WINDOW                  0x00Cu
#define NYK_CPR_LOOP_GAIN               0x010u
#define NYK_CPR_HEADER_CONFIG           0x014u
#define NYK_CPR_FREQUENCY               0x018u
#define NYK_CPR_STATUS                  0x01Cu
#define NYK_CPR_PHASE                   0x020u
#define NYK_CPR_IRQ_STATUS              0x024u
#define NYK_CPR_IRQ_ENABLE              0x028u
#define NYK_CPR_COUNTER_CONTROL         0x02Cu

/* Counters read the last snapshot. */
#define NYK_CPR_CANDIDATES              0x100u
#define NYK_CPR_ACQUISITIONS            0x104u
#define NYK_CPR_HEADERS_FOUND           0x108u
#define NYK_CPR_HEADERS_MISSED          0x10Cu
#define NYK_CPR_CONTROL_WORDS_FAILED    0x110u
#define NYK_CPR_SLIPS_X                 0x114u
#define NYK_CPR_SLIPS_Y                 0x118u
#define NYK_CPR_LOCKS_LOST              0x11Cu
#define NYK_CPR_COUNTER_FIRST           NYK_CPR_CANDIDATES
#define NYK_CPR_COUNTER_COUNT           8u
#define NYK_CPR_COUNTER_MAX             0xFFFFFFFFu

/* ID */
#define NYK_CPR_ID_VALUE                0x4E594B10u

/* CONTROL */
#define NYK_CPR_CONTROL_ENABLE_MASK     0x00000001u
#define NYK_CPR_CONTROL_LOOP_MASK       0x00000002u
#define NYK_CPR_CONTROL_HUNT_MASK       0x00000004u
#define NYK_CPR_CONTROL_CORRECT_MASK    0x00000008u
#define NYK_CPR_CONTROL_RESET           0x0000000Fu

/* LEVEL, WINDOW, LOOP_GAIN */
#define NYK_CPR_LEVEL_MASK              0x0000003Fu
#define NYK_CPR_LEVEL_RESET             32u
#define NYK_CPR_WINDOW_MASK             0x0000000Fu
#define NYK_CPR_WINDOW_MAX              8u
#define NYK_CPR_WINDOW_RESET            8u
#define NYK_CPR_LOOP_GAIN_MASK          0x0000000Fu
#define NYK_CPR_LOOP_GAIN_RESET         4u

/* HEADER_CONFIG */
#define NYK_CPR_THRESHOLD_SHIFT         0u
#define NYK_CPR_THRESHOLD_MASK          0x00000007u
#define NYK_CPR_THRESHOLD_MAX           6u
#define NYK_CPR_SLIP_THRESHOLD_SHIFT    8u
#define NYK_CPR_SLIP_THRESHOLD_MASK     0x00000700u
#define NYK_CPR_SLIP_THRESHOLD_MAX      4u
#define NYK_CPR_HEADER_CONFIG_RESET     0x00000406u

/* FREQUENCY, two's complement, one turn per symbol is 2^22 */
#define NYK_CPR_FREQUENCY_MASK          0x003FFFFFu
#define NYK_CPR_FREQUENCY_BITS          22u

/* STATUS */
#define NYK_CPR_STATUS_STATE_SHIFT      0u
#define NYK_CPR_STATUS_STATE_MASK       0x00000003u
#define NYK_CPR_STATE_HUNT              0u
#define NYK_CPR_STATE_PROVISIONAL       1u
#define NYK_CPR_STATE_LOCKED            2u
#define NYK_CPR_STATUS_MISSES_SHIFT     4u
#define NYK_CPR_STATUS_MISSES_MASK      0x00000070u
#define NYK_CPR_STATUS_QUADRANT_X_SHIFT 8u
#define NYK_CPR_STATUS_QUADRANT_X_MASK  0x00000300u
#define NYK_CPR_STATUS_QUADRANT_Y_SHIFT 10u
#define NYK_CPR_STATUS_QUADRANT_Y_MASK  0x00000C00u
#define NYK_CPR_STATUS_RATE_SHIFT       12u
#define NYK_CPR_STATUS_RATE_MASK        0x0000F000u

/* PHASE, 1/64 turn, two's complement */
#define NYK_CPR_PHASE_X_SHIFT           0u
#define NYK_CPR_PHASE_X_MASK            0x0000FFFFu
#define NYK_CPR_PHASE_Y_SHIFT           16u
#define NYK_CPR_PHASE_Y_MASK            0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define NYK_CPR_EVENT_ACQUIRED          0x00000001u
#define NYK_CPR_EVENT_LOCK_LOST         0x00000002u
#define NYK_CPR_EVENT_SLIP              0x00000004u
#define NYK_CPR_EVENT_HEADER_MISSED     0x00000008u
#define NYK_CPR_EVENT_ALL               0x0000000Fu

/* COUNTER_CONTROL */
#define NYK_CPR_COUNTER_SNAPSHOT        0x00000001u
#define NYK_CPR_COUNTER_CLEAR           0x00000002u

#endif
