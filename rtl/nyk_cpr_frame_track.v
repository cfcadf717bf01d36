// Hunt, confirmation and lock of the frame tracker, with its rate state and slip decisions.
`include "nyk_defs.vh"

module nyk_cpr_frame_track (
    input  wire                                                       clk,
    input  wire                                                       rst,
    input  wire                                                       beat_valid,
    input  wire [                                                1:0] position_ready,
    input  wire [                                               11:0] distance,
    input  wire [                              4*`NYK_CPR_QUAD_W-1:0] turns,
    input  wire [                                                3:0] fill,
    input  wire [                               2*`NYK_CPR_AGE_W-1:0] position_age,
    input  wire [                       2*`NYK_CPR_WORD_READINGS-1:0] word_valid,
    input  wire [2*`NYK_CPR_WORD_READINGS*`NYK_CPR_WORD_FIELDS_W-1:0] word_fields,
    input  wire [                           `NYK_CPR_THRESHOLD_W-1:0] threshold,
    input  wire [                           `NYK_CPR_THRESHOLD_W-1:0] slip_threshold,
    input  wire                                                       hunt_enable,
    input  wire                                                       correct_enable,
    output reg                                                        decision_valid,
    output reg  [                                `NYK_CPR_QUAD_W-1:0] fix_x,
    output reg  [                                `NYK_CPR_QUAD_W-1:0] fix_y,
    output reg  [                                 `NYK_CPR_AGE_W-1:0] header_age,
    output reg                                                        header_slot,
    output reg                                                        mark_header,
    output reg                                                        mark_slip_x,
    output reg                                                        mark_slip_y,
    output reg                                                        acquired_set,
    output reg                                                        acquired_clear,
    output reg                                                        event_candidate,
    output reg                                                        event_acquired,
    output reg                                                        event_found,
    output reg                                                        event_missed,
    output reg                                                        event_word_failed,
    output reg                                                        event_slip_x,
    output reg                                                        event_slip_y,
    output reg                                                        event_lock_lost,
    output wire [                               `NYK_CPR_STATE_W-1:0] state,
    output wire [                                `NYK_CPR_MISS_W-1:0] misses,
    output wire [                                    `NYK_RATE_W-1:0] rate
);

  localparam STATE_W = `NYK_CPR_STATE_W;
  localparam [STATE_W-1:0] STATE_HUNT = `NYK_CPR_STATE_HUNT;
  localparam [STATE_W-1:0] STATE_PROVISIONAL = `NYK_CPR_STATE_PROVISIONAL;
  localparam [STATE_W-1:0] STATE_LOCKED = `NYK_CPR_STATE_LOCKED;
  localparam QUAD_W = `NYK_CPR_QUAD_W;
  localparam DIST_W = 3;
  localparam AGE_W = `NYK_CPR_AGE_W;
  localparam [AGE_W-1:0] AGE_MAX = `NYK_CPR_AGE_MAX;
  localparam RATE_W = `NYK_RATE_W;
  localparam [RATE_W-1:0] RATE_MAX = `NYK_RATE_MAX;
  localparam COUNT_W = `NYK_COUNTDOWN_W;
  localparam FIELDS_W = `NYK_CPR_WORD_FIELDS_W;
  localparam READINGS = `NYK_CPR_WORD_READINGS;
  localparam MISS_W = `NYK_CPR_MISS_W;
  localparam [MISS_W-1:0] MISS_LIMIT = `NYK_CPR_MISS_LIMIT;
  localparam BEAT_W = `NYK_CPR_FRAME_BEAT_W;
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam STEP_SHIFT = 4;  // F(e) steps by 16 beats
  localparam [BEAT_W-1:0] FRAME_BASE = `NYK_FRAME_BASE;
  localparam [STEP_SHIFT-1:0] FRAME_BASE_LOW = FRAME_BASE[STEP_SHIFT-1:0];
  localparam [BEAT_W-STEP_SHIFT-1:0] FRAME_BASE_HIGH = FRAME_BASE[BEAT_W-1:STEP_SHIFT];
  localparam [BEAT_W-STEP_SHIFT-1:0] FRAME_LAST_HIGH = FRAME_BASE_HIGH + `NYK_RATE_MAX;

  // READINGS OF THE CONTROL WORD
  localparam [1:0] READ_BOTH = 2'd0;
  localparam [1:0] READ_X = 2'd1;
  localparam [1:0] READ_Y = 2'd2;
  localparam [1:0] READ_NONE = 2'd3;
  localparam [2:0] READ_SLOT2 = READINGS;  // first reading of the header in slot 2

  // F(e) in valid beats
  function [BEAT_W-1:0] frame_beats;
    input [RATE_W-1:0] frame_rate;
    begin
      frame_beats = {
        FRAME_BASE_HIGH + {{(BEAT_W - STEP_SHIFT - RATE_W) {1'b0}}, frame_rate}, FRAME_BASE_LOW
      };
    end
  endfunction

  // STATE
  reg [STATE_W-1:0] state_reg;
  reg slot_reg;  // tracked header in slot 2
  reg [BEAT_W-1:0] position_reg;  // valid beats from the last header to the next beat
  reg search_reg;  // last header without an accepted word, its length is searched
  reg pending_valid_reg;  // that header's word, for acceptance at the length found
  reg [FIELDS_W-1:0] pending_fields_reg;
  reg [RATE_W-1:0] current_reg;
  reg [RATE_W-1:0] next_reg;
  reg [COUNT_W-1:0] countdown_reg;
  reg [MISS_W-1:0] misses_reg;
  reg [AGE_W-1:0] miss_age_reg;  // age of the searched position at the expected rate

  reg [STATE_W-1:0] state_next;
  reg slot_next;
  reg [BEAT_W-1:0] position_next;
  reg search_next;
  reg pending_valid_next;
  reg [FIELDS_W-1:0] pending_fields_next;
  reg [RATE_W-1:0] current_next;
  reg [RATE_W-1:0] next_next;
  reg [COUNT_W-1:0] countdown_next;
  reg [MISS_W-1:0] misses_next;
  reg [AGE_W-1:0] miss_age_next;

  // THRESHOLDS
  reg [3:0] matched;  // (offset, polarization)
  reg [3:0] slip_close;
  reg [1:0] agree;
  reg [1:0] candidate;
  integer index;

  always @(*) begin
    for (index = 0; index < 4; index = index + 1) begin
      matched[index] = distance[DIST_W*index+:DIST_W] <= threshold;
      slip_close[index] = distance[DIST_W*index+:DIST_W] <= slip_threshold;
    end
    for (index = 0; index < 2; index = index + 1) begin
      agree[index] = matched[2*index] && matched[2*index+1] && (fill[2*index] == fill[2*index+1]);
    end
    candidate[0] = position_ready[0] && agree[0] && word_valid[{1'b0, READ_BOTH}];
    candidate[1] = position_ready[1] && agree[1] && word_valid[READ_SLOT2+{1'b0, READ_BOTH}];
  end

  // RATE STATE
  wire [RATE_W-1:0] expected = (countdown_reg == {COUNT_W{1'b0}}) ? next_reg : current_reg;
  wire counting = countdown_reg != {COUNT_W{1'b0}};
  wire [RATE_W-1:0] advanced_current = counting ? current_reg : next_reg;
  wire [COUNT_W-1:0] advanced_countdown = counting ? countdown_reg - 1'b1 : {COUNT_W{1'b0}};

  // EXPECTED POSITIONS
  wire known_hit = beat_valid && !search_reg && (position_reg == frame_beats(current_reg));
  wire [BEAT_W-STEP_SHIFT-1:0] position_high = position_reg[BEAT_W-1:STEP_SHIFT];
  wire [RATE_W-1:0] search_rate = position_high[RATE_W-1:0] - FRAME_BASE_HIGH[RATE_W-1:0];
  wire search_hit = beat_valid && search_reg && (position_reg[STEP_SHIFT-1:0] == FRAME_BASE_LOW) &&
      (position_high >= FRAME_BASE_HIGH) && (position_high <= FRAME_LAST_HIGH);
  wire search_last = search_rate == RATE_MAX;

  // A header found by the search settles the searched frame first
  wire pending_taken = pending_valid_reg && (pending_fields_reg[`NYK_CW_CURRENT] == search_rate);
  wire [RATE_W-1:0] settled_current =
      pending_taken ? pending_fields_reg[`NYK_CW_CURRENT] : advanced_current;
  wire [RATE_W-1:0] settled_next = pending_taken ? pending_fields_reg[`NYK_CW_NEXT] : next_reg;
  wire [COUNT_W-1:0] settled_countdown =
      pending_taken ? pending_fields_reg[`NYK_CW_COUNTDOWN] : advanced_countdown;
  wire [RATE_W-1:0] settled_expected =
      (settled_countdown == {COUNT_W{1'b0}}) ? settled_next : settled_current;

  // HUNT CANDIDATE
  // Slot 2 wins, because its header started a half beat earlier.
  wire hunt_slot = candidate[1];
  wire [FIELDS_W-1:0] hunt_word =
      hunt_slot ? word_fields[FIELDS_W*READ_SLOT2+:FIELDS_W] : word_fields[0+:FIELDS_W];
  wire [QUAD_W-1:0] hunt_turns_x = hunt_slot ? turns[2*QUAD_W+:QUAD_W] : turns[0+:QUAD_W];
  wire [QUAD_W-1:0] hunt_turns_y = hunt_slot ? turns[3*QUAD_W+:QUAD_W] : turns[QUAD_W+:QUAD_W];
  wire [AGE_W-1:0] hunt_age = position_age[AGE_W*hunt_slot+:AGE_W];

  // TRACKED POSITION
  wire matched_x = matched[2*slot_reg];
  wire matched_y = matched[2*slot_reg+1];
  wire [QUAD_W-1:0] turns_x = turns[QUAD_W*(2*slot_reg)+:QUAD_W];
  wire [QUAD_W-1:0] turns_y = turns[QUAD_W*(2*slot_reg+1)+:QUAD_W];
  wire slot_agree = agree[slot_reg];
  wire [AGE_W-1:0] slot_age = position_age[AGE_W*slot_reg+:AGE_W];
  wire slip_x = slot_agree && (turns_x != {QUAD_W{1'b0}}) && slip_close[2*slot_reg];
  wire slip_y = slot_agree && (turns_y != {QUAD_W{1'b0}}) && slip_close[2*slot_reg+1];

  // Every reading of the tracked word is checked against both rates it can be
  // expected at, so that the thresholds, read late, only select the result.
  reg [READINGS-1:0] read_valid;
  reg [READINGS*FIELDS_W-1:0] read_fields;
  reg [READINGS-1:0] read_known;  // accepted at a known position
  reg [READINGS-1:0] read_searched;  // accepted at a position found by the search

  always @(*) begin
    for (index = 0; index < READINGS; index = index + 1) begin
      read_valid[index] = slot_reg ? word_valid[READINGS+index] : word_valid[index];
      read_fields[FIELDS_W*index+:FIELDS_W] = slot_reg ?
          word_fields[FIELDS_W*(READINGS+index)+:FIELDS_W] : word_fields[FIELDS_W*index+:FIELDS_W];
      read_known[index] = read_valid[index] && (read_fields[FIELDS_W*index+:RATE_W] == expected);
      read_searched[index] = read_valid[index] &&
          (read_fields[FIELDS_W*index+:RATE_W] == settled_expected);
    end
  end

  // A polarization that did not match is read at rotation 0
  wire [1:0] matched_pair = {matched_x, matched_y};
  reg  [1:0] reading;

  always @(*) begin
    case (matched_pair)
      2'b11:   reading = READ_BOTH;
      2'b10:   reading = READ_X;
      2'b01:   reading = READ_Y;
      default: reading = READ_NONE;
    endcase
  end

  wire word_ok = read_valid[reading];
  wire [FIELDS_W-1:0] word = read_fields[FIELDS_W*reading+:FIELDS_W];

  wire [MISS_W-1:0] misses_more = misses_reg + 1'b1;
  wire [AGE_W-1:0] miss_age_older = (miss_age_reg == AGE_MAX) ? AGE_MAX : miss_age_reg + 1'b1;
  wire [BEAT_W-1:0] miss_back = {{(BEAT_W - STEP_SHIFT - RATE_W) {1'b0}}, RATE_MAX - expected,
                                 {STEP_SHIFT{1'b0}}} + BEAT_ONE;

  // DECISION
  reg decision;
  reg found;
  reg missed;
  reg searched;
  reg read;  // header with a control word
  reg accepted;
  reg corrected_x;
  reg corrected_y;
  reg decided_slot;
  reg [AGE_W-1:0] age;
  reg [QUAD_W-1:0] fix_x_next;
  reg [QUAD_W-1:0] fix_y_next;
  reg mark_header_next;
  reg acquired_set_next;
  reg acquired_clear_next;
  reg candidate_next;
  reg acquired_next;
  reg word_failed_next;
  reg lock_lost_next;

  always @(*) begin
    state_next = state_reg;
    slot_next = slot_reg;
    position_next = position_reg;
    search_next = search_reg;
    pending_valid_next = pending_valid_reg;
    pending_fields_next = pending_fields_reg;
    current_next = current_reg;
    next_next = next_reg;
    countdown_next = countdown_reg;
    misses_next = misses_reg;
    miss_age_next = miss_age_older;

    decision = 1'b0;
    found = 1'b0;
    missed = 1'b0;
    searched = 1'b0;
    read = 1'b0;
    accepted = 1'b0;
    corrected_x = 1'b0;
    corrected_y = 1'b0;
    decided_slot = slot_reg;
    age = slot_age;
    fix_x_next = {QUAD_W{1'b0}};
    fix_y_next = {QUAD_W{1'b0}};
    mark_header_next = 1'b0;
    acquired_set_next = 1'b0;
    acquired_clear_next = 1'b0;
    candidate_next = 1'b0;
    acquired_next = 1'b0;
    word_failed_next = 1'b0;
    lock_lost_next = 1'b0;

    if (beat_valid && (state_reg != STATE_HUNT)) position_next = position_reg + 1'b1;

    case (state_reg)
      STATE_HUNT: begin
        if (beat_valid && hunt_enable && (candidate != 2'b00)) begin
          decision = 1'b1;
          candidate_next = 1'b1;
          mark_header_next = 1'b1;
          state_next = STATE_PROVISIONAL;
          slot_next = hunt_slot;
          decided_slot = hunt_slot;
          age = hunt_age;
          position_next = BEAT_ONE;
          search_next = 1'b0;
          current_next = hunt_word[`NYK_CW_CURRENT];
          next_next = hunt_word[`NYK_CW_NEXT];
          countdown_next = hunt_word[`NYK_CW_COUNTDOWN];
          fix_x_next = {QUAD_W{1'b0}} - hunt_turns_x;
          fix_y_next = {QUAD_W{1'b0}} - hunt_turns_y;
        end
      end
      STATE_PROVISIONAL: begin
        if (known_hit) begin
          decision = 1'b1;
          if (slot_agree && (turns_x == {QUAD_W{1'b0}}) && (turns_y == {QUAD_W{1'b0}})) begin
            state_next = STATE_LOCKED;
            acquired_next = 1'b1;
            acquired_set_next = 1'b1;
            found = 1'b1;
            read = 1'b1;
          end else begin
            state_next = STATE_HUNT;
          end
        end
      end
      default: begin
        if (known_hit) begin
          decision = 1'b1;
          found = matched_x || matched_y;
          missed = !found;
          read = 1'b1;
        end else if (search_hit) begin
          if (slot_agree) begin
            decision = 1'b1;
            found = 1'b1;
            searched = 1'b1;
            read = 1'b1;
            current_next = settled_current;
            next_next = settled_next;
            countdown_next = settled_countdown;
          end else begin
            if (search_rate == expected) miss_age_next = slot_age;
            if (search_last) begin
              decision = 1'b1;
              missed = 1'b1;
              word_failed_next = 1'b1;
              pending_valid_next = 1'b0;
              if (expected != RATE_MAX) age = miss_age_older;
              current_next   = advanced_current;
              countdown_next = advanced_countdown;
            end
          end
        end
      end
    endcase

    if (found) begin
      mark_header_next = 1'b1;
      misses_next = {MISS_W{1'b0}};
      position_next = BEAT_ONE;
      corrected_x = slip_x && correct_enable && (!searched || read_valid[READ_BOTH]);
      corrected_y = slip_y && correct_enable && (!searched || read_valid[READ_BOTH]);
      if (corrected_x) fix_x_next = {QUAD_W{1'b0}} - turns_x;
      if (corrected_y) fix_y_next = {QUAD_W{1'b0}} - turns_y;
    end

    // CONTROL WORD OF THE HEADER
    if (read) begin
      accepted = searched ? read_searched[reading] : read_known[reading];
      if (accepted) begin
        search_next = 1'b0;
        current_next = word[`NYK_CW_CURRENT];
        next_next = word[`NYK_CW_NEXT];
        countdown_next = word[`NYK_CW_COUNTDOWN];
      end else begin
        search_next = 1'b1;
        pending_valid_next = word_ok;
        pending_fields_next = word;
        word_failed_next = 1'b1;
      end
    end

    if (missed) begin
      if (misses_more == MISS_LIMIT) begin
        state_next = STATE_HUNT;
        misses_next = {MISS_W{1'b0}};
        acquired_clear_next = 1'b1;
        lock_lost_next = 1'b1;
      end else begin
        misses_next   = misses_more;
        position_next = search_reg ? miss_back : BEAT_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_HUNT;
      slot_reg <= 1'b0;
      position_reg <= {BEAT_W{1'b0}};
      search_reg <= 1'b0;
      pending_valid_reg <= 1'b0;
      pending_fields_reg <= {FIELDS_W{1'b0}};
      current_reg <= `NYK_RATE_RESET;
      next_reg <= `NYK_RATE_RESET;
      countdown_reg <= {COUNT_W{1'b0}};
      misses_reg <= {MISS_W{1'b0}};
      miss_age_reg <= {AGE_W{1'b0}};
    end else begin
      state_reg <= state_next;
      slot_reg <= slot_next;
      position_reg <= position_next;
      search_reg <= search_next;
      pending_valid_reg <= pending_valid_next;
      pending_fields_reg <= pending_fields_next;
      current_reg <= current_next;
      next_reg <= next_next;
      countdown_reg <= countdown_next;
      misses_reg <= misses_next;
      miss_age_reg <= miss_age_next;
    end
  end

  // DECISION PULSE
  always @(posedge clk) begin
    if (rst) begin
      decision_valid <= 1'b0;
      fix_x <= {QUAD_W{1'b0}};
      fix_y <= {QUAD_W{1'b0}};
      header_age <= {AGE_W{1'b0}};
      header_slot <= 1'b0;
      mark_header <= 1'b0;
      mark_slip_x <= 1'b0;
      mark_slip_y <= 1'b0;
      acquired_set <= 1'b0;
      acquired_clear <= 1'b0;
      event_candidate <= 1'b0;
      event_acquired <= 1'b0;
      event_found <= 1'b0;
      event_missed <= 1'b0;
      event_word_failed <= 1'b0;
      event_slip_x <= 1'b0;
      event_slip_y <= 1'b0;
      event_lock_lost <= 1'b0;
    end else begin
      decision_valid <= decision;
      fix_x <= fix_x_next;
      fix_y <= fix_y_next;
      header_age <= decision ? age : {AGE_W{1'b0}};
      header_slot <= decision && decided_slot;
      mark_header <= mark_header_next;
      mark_slip_x <= corrected_x;
      mark_slip_y <= corrected_y;
      acquired_set <= acquired_set_next;
      acquired_clear <= acquired_clear_next;
      event_candidate <= candidate_next;
      event_acquired <= acquired_next;
      event_found <= found;
      event_missed <= missed;
      event_word_failed <= word_failed_next;
      event_slip_x <= found && slip_x;
      event_slip_y <= found && slip_y;
      event_lock_lost <= lock_lost_next;
    end
  end

  assign state  = state_reg;
  assign misses = misses_reg;
  assign rate   = current_reg;

endmodule
