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

// CARRIER-PHASE RECOVERY: SYMBOLS
`define NYK_CPR_SLOTS 4
`define NYK_CPR_SYM_W 8          // I or Q at the ports
`define NYK_CPR_SLOT_W 16        // one symbol, I in 7:0, Q in 15:8
`define NYK_CPR_BEAT_W 64
`define NYK_CPR_SYM_MAX 127      // symmetric saturation
`define NYK_CPR_NCO_W 9          // I or Q after the oscillator
`define NYK_CPR_NCO_SLOT_W 18
`define NYK_CPR_NCO_BEAT_W 72
`define NYK_CPR_PAIR_W 36        // two oscillator symbols of one polarization
`define NYK_CPR_USER_W 5
`define NYK_CPR_USER_ACQUIRED 0
`define NYK_CPR_USER_HEADER 1
`define NYK_CPR_USER_HEADER_SLOT 2
`define NYK_CPR_USER_SLIP_X 3
`define NYK_CPR_USER_SLIP_Y 4

// CARRIER-PHASE RECOVERY: OSCILLATOR AND PHASE
`define NYK_CPR_ACC_W 22         // phase accumulator, one turn is 2^22
`define NYK_CPR_FREQ_W 22
`define NYK_CPR_SINE_INDEX_W 10  // top bits of an angle into the sine table
`define NYK_CPR_SINE_W 10        // signed table output, 511 full scale
`define NYK_CPR_SINE_ENTRIES 257
`define NYK_CPR_TEST_PHASES 16
`define NYK_CPR_INDEX_W 4
`define NYK_CPR_ROT_W 9          // fine rotation table, 256 full scale
`define NYK_CPR_PHASE_W 16       // unwrapped phase, 1/64 turn
`define NYK_CPR_QUAD_W 2
`define NYK_CPR_METRIC_W 8       // clipped squared distance of one symbol
`define NYK_CPR_ERROR_MAX 63
`define NYK_CPR_BEAT_METRIC_W 9  // one polarization, one beat
`define NYK_CPR_WINDOW_TAPS 17
`define NYK_CPR_WINDOW_MAX 8
`define NYK_CPR_WINDOW_W 4
`define NYK_CPR_SUM_W 14
`define NYK_CPR_LEVEL_W 6
`define NYK_CPR_GAIN_W 4
`define NYK_CPR_LOOP_INTERVAL 64
`define NYK_CPR_LOOP_COUNT_W 6

// CARRIER-PHASE RECOVERY: PIPELINE (cycles after the beat is on s_sym)
`define NYK_CPR_STAGE_NCO 6        // oscillator output held
`define NYK_CPR_STAGE_LEVEL 8      // LEVEL read by the phase search
`define NYK_CPR_STAGE_WINDOW 20    // WINDOW read for the window centre
`define NYK_CPR_STAGE_ESTIMATE 27  // estimate of the window centre held
`define NYK_CPR_STAGE_PHASE 28     // P and K read for the rotation
`define NYK_CPR_STAGE_LOOP 31      // frequency word after an interval close
`define NYK_CPR_STAGE_ROTATED 32   // rotated symbols held for the tracker
`define NYK_CPR_STAGE_FIX 63       // lookahead fix
`define NYK_CPR_LATENCY 64
`define NYK_CPR_DECISION_DELAY 40  // decision cycle after the header's last beat
`define NYK_CPR_AGE_W 6

// CARRIER-PHASE RECOVERY: TRACKER
`define NYK_CPR_STATE_W 2
`define NYK_CPR_STATE_HUNT 2'd0
`define NYK_CPR_STATE_PROVISIONAL 2'd1
`define NYK_CPR_STATE_LOCKED 2'd2
`define NYK_CPR_PATTERN_BITS 32   // one polarization's half of the alignment word
`define NYK_CPR_DISTANCE_W 6
`define NYK_CPR_THRESHOLD_W 3
`define NYK_CPR_THRESHOLD_MAX 6
`define NYK_CPR_SLIP_THRESHOLD_MAX 4
`define NYK_CPR_MISS_W 3
`define NYK_CPR_MISS_LIMIT 5
`define NYK_CPR_FRAME_BEAT_W 10   // F(e) in valid beats, at most 584
`define NYK_CPR_SOFT_W 10         // soft sum of two copies

// CARRIER-PHASE RECOVERY: REGISTERS
`define NYK_CPR_ID 32'h4E59_4B10
`define NYK_CPR_ADDR_W 12
`define NYK_CPR_REG_ID 12'h000
`define NYK_CPR_REG_CONTROL 12'h004
`define NYK_CPR_REG_LEVEL 12'h008
`define NYK_CPR_REG_WINDOW 12'h00C
`define NYK_CPR_REG_LOOP_GAIN 12'h010
`define NYK_CPR_REG_HEADER_CONFIG 12'h014
`define NYK_CPR_REG_FREQUENCY 12'h018
`define NYK_CPR_REG_STATUS 12'h01C
`define NYK_CPR_REG_PHASE 12'h020
`define NYK_CPR_REG_IRQ_STATUS 12'h024
`define NYK_CPR_REG_IRQ_ENABLE 12'h028
`define NYK_CPR_REG_COUNTER_CONTROL 12'h02C
`define NYK_CPR_REG_COUNTER_BASE 12'h100
`define NYK_CPR_COUNTERS 8
`define NYK_CPR_CONTROL_RESET 4'hF
`define NYK_CPR_LEVEL_RESET 6'd32
`define NYK_CPR_WINDOW_RESET 4'd8
`define NYK_CPR_GAIN_RESET 4'd4
`define NYK_CPR_THRESHOLD_RESET 3'd6
`define NYK_CPR_SLIP_THRESHOLD_RESET 3'd4
`define NYK_CPR_EVENTS 4
`define NYK_CPR_EVENT_ACQUIRED 0
`define NYK_CPR_EVENT_LOCK_LOST 1
`define NYK_CPR_EVENT_SLIP 2
`define NYK_CPR_EVENT_HEADER_MISSED 3

// CARRIER-PHASE RECOVERY: DATAPATH
`define NYK_CPR_SINE_ADDR_W 9     // quarter-wave table address, 0..256
`define NYK_CPR_ANGLE_W 6         // rotation angle a, 1/64 turn

// CARRIER-PHASE RECOVERY: PHASE SEARCH
`define NYK_CPR_TEST_W 10         // u or v after a test rotation
`define NYK_CPR_TEST_PAIR_W 40    // a symbol pair after a test rotation
`define NYK_CPR_STAGE_METRIC 12   // beat metric held

// CARRIER-PHASE RECOVERY: FRAME TRACKER PIPELINE
`define NYK_CPR_HISTORY_BEATS 9       // valid beats spanned by a header in slot 2
`define NYK_CPR_SOFT_VALUE_W 8        // soft value of one bit of a rotated symbol
`define NYK_CPR_WORD_SOFT_W 512       // soft values of both control-word copies
`define NYK_CPR_WORD_READINGS 4       // rotations read: both matched, X only, Y only, neither
`define NYK_CPR_WORD_FIELDS_W 10      // CURRENT, NEXT and COUNTDOWN
`define NYK_CPR_AGE_MAX 63

// SHAPED LINE ORDER OF THE CODEC
`define NYK_SHAPE_PRIOR_W 5      // signed prior on shaped LLRs
`define NYK_SHAPE_INFO_COLS 14   // information columns on the amplitude lanes
`define NYK_SHAPE_HALF_W 8       // bits of each stream in a beat
`define NYK_SHAPE_AMPLITUDE_LANES 16'hAAAA

// DISTRIBUTION MATCHER: BLOCKS AND ARITHMETIC
`define NYK_DM_BLOCKS 28         // matcher blocks of N = LIFT/2 bits per frame
`define NYK_DM_BLOCK_W 5         // block index
`define NYK_DM_RANGE_W 12        // B, range after normalization
`define NYK_DM_RATIO_W 14        // Q, fraction bits of the split ratio
`define NYK_DM_COUNT_W 8         // n, positions left, up to 128
`define NYK_DM_WEIGHT_W 7        // W and w, up to 64
`define NYK_DM_SIZE_W 7          // k(W), up to 123
`define NYK_DM_SHIFT_EXTRA 2     // shift count s is at most k(W) + 2
`define NYK_DM_RAW_COLS 10       // raw client bits after the blocks, 10Z
`define NYK_DM_WAIT_W 2          // cycles a received block may wait for a lane slot, up to 3

// DISTRIBUTION MATCHER: RECEIVE TIMING AND SIDEBAND
`define NYK_DM_RX_LATENCY 480    // codec's last beat to the packet's last beat
`define NYK_DM_VALID_W 7         // valid bits of a client beat, 1..64
`define NYK_DM_USER_W 15
`define NYK_DM_USER_UNCORRECTABLE 0
`define NYK_DM_USER_WEIGHT_ERROR 1
`define NYK_DM_USER_CHANGE 2
`define NYK_DM_USER_BAD 3
`define NYK_DM_USER_RATE 7:4
`define NYK_DM_USER_VALID 14:8

// DISTRIBUTION MATCHER: REGISTERS
`define NYK_DM_ID_VALUE 32'h4E59_4B20
`define NYK_DM_GUARD_W 4
`define NYK_DM_GUARD_RESET 4'd8
`define NYK_DM_EVENTS 4
`define NYK_DM_COUNTERS 8

`endif
