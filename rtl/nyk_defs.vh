// Shared widths, code shape, frame timing and header layout.
`ifndef NYK_DEFS_VH
`define NYK_DEFS_VH

// BUILD
`ifndef NYK_LIFT
`define NYK_LIFT 256
`endif

// DATAPATH WIDTHS
`define NYK_LLR_W 5
`define NYK_POST_W 8
`define NYK_MAG_W 5
`define NYK_LINE_W 16
`define NYK_LLR_BUS_W 80
`define NYK_INFO_W 64
`define NYK_TUSER_W 9
`define NYK_POST_MAX 127
`define NYK_LLR_MAX 15

// CODE SHAPE
`define NYK_BASE_ROWS 12
`define NYK_BASE_COLS 36
`define NYK_INFO_COLS 24
`define NYK_CORE_ROWS 4
`define NYK_CORE_COLS 28
`define NYK_EXT_MAX 8
`define NYK_BANK_WORDS 18
`define NYK_MAX_PAIRS 12
`define NYK_ROW_W 4
`define NYK_COL_W 6
`define NYK_WORD_W 5
`define NYK_PAIR_W 4
`define NYK_EDGE_W 5
`define NYK_SHIFT_W 8

// RATE
`define NYK_RATE_W 4
`define NYK_RATE_MAX 8
`define NYK_RATE_RESET 4'd8

// ITERATIONS
`define NYK_ITER_MAX 8
`define NYK_ITER_W 4

// BUFFERS AND SLOTS
`define NYK_BUFFERS 4
`define NYK_BUF_ID_W 2
`define NYK_SLOTS 3
`define NYK_SLOT_W 2
`define NYK_BUF_RD_LAT 2

// DECODER
`define NYK_WR_LANES 2
`define NYK_CHECK_COUNT_W 14

// FRAME TIMING (cycles, full-size frame period at every LIFT)
`define NYK_TIME_W 16
`define NYK_FRAME_BASE 456
`define NYK_FRAME_STEP 16
`define NYK_LATENCY_BASE 1040
`define NYK_LATENCY_STEP 32
`define NYK_DEADLINE_LEAD 200
`define NYK_CHECK_LEAD 170
`define NYK_CHECK_CYCLES_MAX 64
`define NYK_OUT_PIPE 8

// HEADER
`define NYK_HDR_BITS 128
`define NYK_HDR_BEATS 8
`define NYK_ALIGN_BITS 64
`define NYK_ALIGN_WORD 64'h4333_BB86_82D8_31EA
`define NYK_CW_BITS 32
`define NYK_CW1_LSB 64
`define NYK_CW2_LSB 96
`define NYK_HUNT_THRESHOLD_RESET 5'd6

// CONTROL WORD FIELDS
`define NYK_CW_CURRENT 3:0
`define NYK_CW_NEXT 7:4
`define NYK_CW_COUNTDOWN 9:8
`define NYK_CW_REQUEST 13:10
`define NYK_CW_RESERVED 15:14
`define NYK_CW_PAYLOAD 15:0
`define NYK_CW_CRC 31:16

// CRC-16 AND SCRAMBLER
`define NYK_CRC_POLY 16'h1021
`define NYK_CRC_INIT 16'hFFFF
`define NYK_CRC_XOROUT 16'h5A5A
`define NYK_PN_W 15
`define NYK_PN_SEED 15'h7FFF

// FILL SEQUENCE
`define NYK_FILL_W 23
`define NYK_FILL_SEED 23'h7F_FFFF
`define NYK_FILL_TAP_FAR 22
`define NYK_FILL_TAP_NEAR 17
`define NYK_FILL_BEAT_W 8
`define NYK_FILL_ROW_W 368

// ESTIMATOR
`define NYK_ESTIMATE_W 16
`define NYK_EST_BINS 32
`define NYK_EST_BIN_W 16
`define NYK_EST_BEAT_W 12

// RATE POLICY AND REQUEST
`define NYK_COUNTDOWN_W 2
`define NYK_COUNTDOWN_START 2'd3
`define NYK_REQUEST_REPEATS 3

// RECEIVE SYNCHRONISER
`define NYK_CW_FIELDS_W 14       // control-word bits 13:0, CURRENT to REQUEST
`define NYK_OFFSET_W 4           // lane offset of a header within its beat
`define NYK_HUNT_THRESHOLD_W 5
`define NYK_SYNC_LANES 2         // frames written at once

`endif
