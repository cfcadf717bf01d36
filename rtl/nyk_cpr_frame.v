// Frame tracker of the carrier-phase recovery: header search, lock and slip decisions.
`include "nyk_defs.vh"

module nyk_cpr_frame (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [     `NYK_CPR_BEAT_W-1:0] rot_data,
    input  wire                            rot_valid,
    input  wire [    `NYK_CPR_LEVEL_W-1:0] level,
    input  wire [`NYK_CPR_THRESHOLD_W-1:0] threshold,
    input  wire [`NYK_CPR_THRESHOLD_W-1:0] slip_threshold,
    input  wire                            hunt_enable,
    input  wire                            correct_enable,
    output wire                            decision_valid,
    output wire [     `NYK_CPR_QUAD_W-1:0] fix_x,
    output wire [     `NYK_CPR_QUAD_W-1:0] fix_y,
    output wire [      `NYK_CPR_AGE_W-1:0] header_age,
    output wire                            header_slot,
    output wire                            mark_header,
    output wire                            mark_slip_x,
    output wire                            mark_slip_y,
    output wire                            acquired_set,
    output wire                            acquired_clear,
    output wire                            event_candidate,
    output wire                            event_acquired,
    output wire                            event_found,
    output wire                            event_missed,
    output wire                            event_word_failed,
    output wire                            event_slip_x,
    output wire                            event_slip_y,
    output wire                            event_lock_lost,
    output wire [    `NYK_CPR_STATE_W-1:0] state,
    output wire [     `NYK_CPR_MISS_W-1:0] misses,
    output wire [         `NYK_RATE_W-1:0] rate
);

  localparam READINGS = `NYK_CPR_WORD_READINGS;
  localparam FIELDS_W = `NYK_CPR_WORD_FIELDS_W;

  wire [2*`NYK_CPR_WORD_SOFT_W-1:0] word_soft;
  wire [4*`NYK_CPR_QUAD_W-1:0] word_turns;
  wire beat_valid;
  wire [1:0] position_ready;
  wire [11:0] distance;
  wire [4*`NYK_CPR_QUAD_W-1:0] turns;
  wire [3:0] fill;
  wire [2*`NYK_CPR_AGE_W-1:0] position_age;
  wire [2*READINGS-1:0] word_valid;
  wire [2*READINGS*FIELDS_W-1:0] word_fields;

  // PATTERN DISTANCES
  nyk_cpr_frame_match u_match (
      .clk           (clk),
      .rst           (rst),
      .rot_data      (rot_data),
      .rot_valid     (rot_valid),
      .level         (level),
      .word_soft     (word_soft),
      .word_turns    (word_turns),
      .beat_valid    (beat_valid),
      .position_ready(position_ready),
      .distance      (distance),
      .turns         (turns),
      .fill          (fill),
      .position_age  (position_age)
  );

  // CONTROL WORDS
  nyk_cpr_frame_word u_word (
      .clk        (clk),
      .word_soft  (word_soft),
      .word_turns (word_turns),
      .word_valid (word_valid),
      .word_fields(word_fields)
  );

  // STATE MACHINE
  nyk_cpr_frame_track u_track (
      .clk              (clk),
      .rst              (rst),
      .beat_valid       (beat_valid),
      .position_ready   (position_ready),
      .distance         (distance),
      .turns            (turns),
      .fill             (fill),
      .position_age     (position_age),
      .word_valid       (word_valid),
      .word_fields      (word_fields),
      .threshold        (threshold),
      .slip_threshold   (slip_threshold),
      .hunt_enable      (hunt_enable),
      .correct_enable   (correct_enable),
      .decision_valid   (decision_valid),
      .fix_x            (fix_x),
      .fix_y            (fix_y),
      .header_age       (header_age),
      .header_slot      (header_slot),
      .mark_header      (mark_header),
      .mark_slip_x      (mark_slip_x),
      .mark_slip_y      (mark_slip_y),
      .acquired_set     (acquired_set),
      .acquired_clear   (acquired_clear),
      .event_candidate  (event_candidate),
      .event_acquired   (event_acquired),
      .event_found      (event_found),
      .event_missed     (event_missed),
      .event_word_failed(event_word_failed),
      .event_slip_x     (event_slip_x),
      .event_slip_y     (event_slip_y),
      .event_lock_lost  (event_lock_lost),
      .state            (state),
      .misses           (misses),
      .rate             (rate)
  );

endmodule
