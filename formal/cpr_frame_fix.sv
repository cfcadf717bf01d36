// Corrections of the frame tracker only at tested header positions, at nyk_cpr_frame_track.
`include "nyk_defs.vh"

module nyk_cpr_frame_fix_formal (
    input wire                                                       clk,
    input wire                                                       rst,
    input wire                                                       beat_valid,
    input wire [                                                1:0] position_ready,
    input wire [                                               11:0] distance,
    input wire [                              4*`NYK_CPR_QUAD_W-1:0] turns,
    input wire [                                                3:0] fill,
    input wire [                               2*`NYK_CPR_AGE_W-1:0] position_age,
    input wire [                       2*`NYK_CPR_WORD_READINGS-1:0] word_valid,
    input wire [2*`NYK_CPR_WORD_READINGS*`NYK_CPR_WORD_FIELDS_W-1:0] word_fields,
    input wire [                           `NYK_CPR_THRESHOLD_W-1:0] threshold,
    input wire [                           `NYK_CPR_THRESHOLD_W-1:0] slip_threshold,
    input wire                                                       hunt_enable,
    input wire                                                       correct_enable
);

  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam RATE_W = `NYK_RATE_W;
  localparam FIELDS_W = `NYK_CPR_WORD_FIELDS_W;
  localparam READINGS = `NYK_CPR_WORD_READINGS;
  localparam FRAME_BASE = 456;  // F(e) = 456 + 16e valid beats
  localparam FRAME_STEP = 16;
  localparam RATE_MAX = 8;
  localparam MISS_LIMIT = `NYK_CPR_MISS_LIMIT;
  localparam SINCE_W = 12;

  wire                        decision_valid;
  wire [          QUAD_W-1:0] fix_x;
  wire [          QUAD_W-1:0] fix_y;
  wire                        mark_header;
  wire                        event_candidate;
  wire [`NYK_CPR_STATE_W-1:0] state;
  wire [ `NYK_CPR_MISS_W-1:0] misses;
  wire [          RATE_W-1:0] rate;

  nyk_cpr_frame_track dut (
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
      .header_age       (),
      .header_slot      (),
      .mark_header      (mark_header),
      .mark_slip_x      (),
      .mark_slip_y      (),
      .acquired_set     (),
      .acquired_clear   (),
      .event_candidate  (event_candidate),
      .event_acquired   (),
      .event_found      (),
      .event_missed     (),
      .event_word_failed(),
      .event_slip_x     (),
      .event_slip_y     (),
      .event_lock_lost  (),
      .state            (state),
      .misses           (misses),
      .rate             (rate)
  );

  integer reading;

  // RESET FIRST
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // ACCEPTED WORDS
  // The word unit passes a word only with CURRENT and NEXT at 8 or less.
  always @(*) begin
    for (reading = 0; reading < 2 * READINGS; reading = reading + 1) begin
      if (word_valid[reading]) begin
        assume (word_fields[FIELDS_W*reading+:RATE_W] <= RATE_MAX);
        assume (word_fields[FIELDS_W*reading+RATE_W+:RATE_W] <= RATE_MAX);
      end
    end
  end

  // LAST HEADER
  // since counts the valid beats after the last header's decision beat, up
  // to and including the beat of the decision shown now.
  wire header_pulse = decision_valid && mark_header;
  reg [SINCE_W-1:0] since;
  reg header_known;
  reg [`NYK_CPR_STATE_W-1:0] state_before;
  reg beat_before;
  reg hunt_before;
  reg correct_before;

  always @(posedge clk) begin
    if (rst) begin
      since <= {SINCE_W{1'b0}};
      header_known <= 1'b0;
      state_before <= `NYK_CPR_STATE_HUNT;
    end else begin
      if (header_pulse) since <= {{(SINCE_W - 1) {1'b0}}, beat_valid};
      else if (since != {SINCE_W{1'b1}}) since <= since + {{(SINCE_W - 1) {1'b0}}, beat_valid};
      if (header_pulse) header_known <= 1'b1;
      else if (state == `NYK_CPR_STATE_HUNT) header_known <= 1'b0;
      state_before <= state;
    end
    beat_before    <= beat_valid;
    hunt_before    <= hunt_enable;
    correct_before <= correct_enable;
  end

  // SPACINGS
  // m frames span 456m + 16r valid beats, r from 0 to 8m. The last header
  // lies one to five frames back (up to four missed and the one found), and
  // out of HUNT the tracker counts from the expected position of the last
  // missed header, a whole number of missed frames after the last header.
  wire [SINCE_W-1:0] position = {{(SINCE_W - `NYK_CPR_FRAME_BEAT_W) {1'b0}}, dut.position_reg};
  wire [SINCE_W-1:0] missed_beats = since + 1'b1 - position;
  reg header_spacing;
  reg missed_spacing;
  integer frames;
  integer rest;

  always @(*) begin
    header_spacing = 1'b0;
    missed_spacing = 1'b0;
    for (frames = 0; frames <= MISS_LIMIT; frames = frames + 1) begin
      rest = {20'd0, since} - FRAME_BASE * frames;
      if (frames > 0 && rest >= 0 && rest % FRAME_STEP == 0 && rest <= FRAME_STEP * RATE_MAX * frames)
        header_spacing = 1'b1;
      rest = {20'd0, missed_beats} - FRAME_BASE * frames;
      if (frames == dut.misses_reg && rest >= 0 && rest % FRAME_STEP == 0 &&
          rest <= FRAME_STEP * RATE_MAX * frames)
        missed_spacing = 1'b1;
    end
  end

  // CORRECTIONS
  wire fixing = decision_valid && (fix_x != 2'd0 || fix_y != 2'd0);

  always @(*) begin
    if (started && !rst && fixing) begin
      assert (mark_header);
      assert (beat_before);
      if (state_before == `NYK_CPR_STATE_HUNT) begin
        assert (event_candidate && hunt_before);
      end else begin
        assert (state_before == `NYK_CPR_STATE_LOCKED);
        assert (correct_before);
        assert (header_known && header_spacing);
      end
    end
  end

  // INDUCTION STRENGTHENING
  wire [SINCE_W-1:0] frame_current = FRAME_BASE + FRAME_STEP * dut.current_reg;

  always @(*) begin
    if (started && !rst) begin
      assert (dut.state_reg != 2'd3);
      assert (dut.current_reg <= RATE_MAX && dut.next_reg <= RATE_MAX);
      if (dut.pending_valid_reg) begin
        assert (dut.pending_fields_reg[`NYK_CW_CURRENT] <= RATE_MAX);
        assert (dut.pending_fields_reg[`NYK_CW_NEXT] <= RATE_MAX);
      end
      assert (dut.misses_reg < MISS_LIMIT);
      if (dut.state_reg == `NYK_CPR_STATE_HUNT) assert (dut.misses_reg == 0);
      if (dut.state_reg != `NYK_CPR_STATE_HUNT) begin
        assert (header_known || header_pulse);
        assert (position >= 1);
        if (dut.search_reg)
          assert (position <= FRAME_BASE + FRAME_STEP * RATE_MAX);
          else assert (position <= frame_current);
        if (dut.state_reg == `NYK_CPR_STATE_PROVISIONAL)
          assert (dut.misses_reg == 0 && !dut.search_reg);
        if (!header_pulse) assert (missed_spacing);
      end
      if (header_pulse) assert (position == 1);
    end
  end

endmodule
