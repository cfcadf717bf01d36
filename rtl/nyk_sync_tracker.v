// Lock state, rate tracking and frame length decisions of the receiver.
`include "nyk_defs.vh"

module nyk_sync_tracker #(
    parameter LIFT  = `NYK_LIFT,
    parameter SEQ_W = 12
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire                                    result_valid,
    input  wire [                       SEQ_W-1:0] result_seq,
    input  wire                                    lock_good,
    input  wire                                    lock_fill,
    input  wire                                    lock_cw_valid,
    input  wire [            `NYK_CW_FIELDS_W-1:0] lock_cw,
    input  wire                                    first_valid,
    input  wire [               `NYK_OFFSET_W-1:0] first_offset,
    input  wire [            `NYK_CW_FIELDS_W-1:0] first_cw,
    input  wire                                    after_valid,
    input  wire [               `NYK_OFFSET_W-1:0] after_offset,
    input  wire [            `NYK_CW_FIELDS_W-1:0] after_cw,
    output wire [               `NYK_OFFSET_W-1:0] lock_offset,
    output wire                                    start_valid,
    output wire                                    start_lane,
    output wire [                       SEQ_W-1:0] start_seq,
    output wire                                    start_fill,
    output wire                                    start_abort,
    output reg  [             `NYK_SYNC_LANES-1:0] decide_valid,
    output reg  [`NYK_SYNC_LANES*`NYK_RATE_W-1:0] decide_rate,
    output reg  [             `NYK_SYNC_LANES-1:0] drop_valid,
    output wire                                    rx_locked,
    output wire [                 `NYK_RATE_W-1:0] rx_rate,
    output wire [                 `NYK_RATE_W-1:0] peer_request,
    output reg                                     ev_cw_failed,
    output reg                                     ev_header_missed,
    output reg                                     ev_lock_lost,
    output reg                                     ev_rx_rate_change
);

  localparam COL_BEATS = LIFT / `NYK_LINE_W;
  localparam COL_SHIFT = (COL_BEATS >= 16) ? 4 : (COL_BEATS >= 8) ? 3 : (COL_BEATS >= 4) ? 2 : 1;
  localparam [SEQ_W-1:0] COL_STEP = {{(SEQ_W - 1) {1'b0}}, 1'b1} << COL_SHIFT;
  localparam [SEQ_W-1:0] HEADER_BEATS = `NYK_HDR_BEATS;
  localparam [SEQ_W-1:0] CORE_COLS = `NYK_CORE_COLS;
  localparam RATE_W = `NYK_RATE_W;
  localparam FIELDS_W = `NYK_CW_FIELDS_W;
  localparam OFFSET_W = `NYK_OFFSET_W;
  localparam COUNT_W = `NYK_COUNTDOWN_W;
  localparam LANES = `NYK_SYNC_LANES;
  localparam HEARD_W = 2;  // words accepted in one cycle, at a search end and a header
  localparam [RATE_W-1:0] RATE_MAX = `NYK_RATE_MAX;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam STATE_W = 2;
  localparam GOOD_W = 2;
  localparam MISS_W = 3;
  localparam [GOOD_W-1:0] GOOD_BEFORE_LOCK = 2;  // third good header locks
  localparam [MISS_W-1:0] MISS_BEFORE_LOSS = 4;  // fifth missed header loses lock

  // LOCK STATES
  localparam [STATE_W-1:0] STATE_HUNT = 2'd0;
  localparam [STATE_W-1:0] STATE_CHECK = 2'd1;
  localparam [STATE_W-1:0] STATE_LOCKED = 2'd2;

  function [SEQ_W-1:0] frame_beats;
    input [RATE_W-1:0] rate;
    begin
      frame_beats = HEADER_BEATS + ((CORE_COLS + {{(SEQ_W - RATE_W) {1'b0}}, rate}) << COL_SHIFT);
    end
  endfunction

  // STATE
  reg [STATE_W-1:0] lock_state_reg;
  reg [GOOD_W-1:0] good_count_reg;
  reg [MISS_W-1:0] miss_count_reg;
  reg [OFFSET_W-1:0] lock_offset_reg;
  reg [SEQ_W-1:0] header_seq_reg;
  reg [RATE_W-1:0] current_reg;
  reg [RATE_W-1:0] next_reg;
  reg [COUNT_W-1:0] countdown_reg;
  reg [HEARD_W-1:0] heard_valid_reg;  // requests of the words accepted last cycle
  reg [RATE_W-1:0] heard_first_reg;
  reg [RATE_W-1:0] heard_second_reg;
  reg [RATE_W-1:0] rx_rate_reg;
  reg lane_reg;  // lane of the newest frame

  // Every frame in LOCKED searches its length. A confirmed frame has its word
  // accepted already and prefers N(expected), an unconfirmed one takes the
  // first length with a good alignment word.
  reg search_reg;
  reg search_confirmed_reg;
  reg [RATE_W-1:0] search_rate_reg;
  reg [SEQ_W-1:0] search_seq_reg;
  reg [RATE_W-1:0] search_expected_reg;
  reg search_cw_valid_reg;
  reg [FIELDS_W-1:0] search_cw_reg;

  // Frame that would begin at the expected end, or for a confirmed frame at
  // the first shorter length with a good alignment word
  reg tentative_reg;
  reg [RATE_W-1:0] tentative_rate_reg;
  reg [SEQ_W-1:0] tentative_seq_reg;
  reg tentative_good_reg;
  reg tentative_fill_reg;
  reg tentative_cw_valid_reg;
  reg [FIELDS_W-1:0] tentative_cw_reg;

  // A miss at the expected end is known only when the length search ends,
  // up to 128 beats later. The first hunt candidate after that header is kept
  // meanwhile, so a loss of lock there resumes the hunt at the right position.
  reg spare_valid_reg;
  reg [SEQ_W-1:0] spare_seq_reg;
  reg [OFFSET_W-1:0] spare_offset_reg;
  reg [FIELDS_W-1:0] spare_cw_reg;

  // NEXT STATE
  reg [STATE_W-1:0] lock_state_next;
  reg [GOOD_W-1:0] good_count_next;
  reg [MISS_W-1:0] miss_count_next;
  reg [OFFSET_W-1:0] lock_offset_next;
  reg [SEQ_W-1:0] header_seq_next;
  reg [RATE_W-1:0] current_next;
  reg [RATE_W-1:0] next_next;
  reg [COUNT_W-1:0] countdown_next;
  reg [HEARD_W-1:0] heard_valid_next;
  reg [RATE_W-1:0] heard_first_next;
  reg [RATE_W-1:0] heard_second_next;
  reg [RATE_W-1:0] rx_rate_next;
  reg lane_next;
  reg search_next;
  reg search_confirmed_next;
  reg [RATE_W-1:0] search_rate_next;
  reg [SEQ_W-1:0] search_seq_next;
  reg [RATE_W-1:0] search_expected_next;
  reg search_cw_valid_next;
  reg [FIELDS_W-1:0] search_cw_next;
  reg tentative_next;
  reg [RATE_W-1:0] tentative_rate_next;
  reg [SEQ_W-1:0] tentative_seq_next;
  reg tentative_good_next;
  reg tentative_fill_next;
  reg tentative_cw_valid_next;
  reg [FIELDS_W-1:0] tentative_cw_next;
  reg spare_valid_next;
  reg [SEQ_W-1:0] spare_seq_next;
  reg [OFFSET_W-1:0] spare_offset_next;
  reg [FIELDS_W-1:0] spare_cw_next;

  reg start_valid_next;
  reg start_lane_next;
  reg [SEQ_W-1:0] start_seq_next;
  reg start_fill_next;
  reg start_abort_next;
  reg [LANES-1:0] decide_valid_next;
  reg [LANES*RATE_W-1:0] decide_rate_next;
  reg [LANES-1:0] drop_valid_next;
  reg cw_failed_next;
  reg header_missed_next;
  reg lock_lost_next;
  reg rate_change_next;

  // header and hunt candidate taken this cycle
  reg header_take;
  reg header_existing;
  reg [SEQ_W-1:0] header_seq;
  reg header_good;
  reg header_fill;
  reg header_cw_valid;
  reg [FIELDS_W-1:0] header_cw;
  reg header_lane;
  reg [RATE_W-1:0] expected;
  reg confirmed;
  reg keep;
  reg lost;
  reg hunt_take;
  reg [SEQ_W-1:0] hunt_seq;
  reg [OFFSET_W-1:0] hunt_offset;
  reg [FIELDS_W-1:0] hunt_cw;
  wire [SEQ_W-1:0] lane_shift = {{(SEQ_W - 1) {1'b0}}, lock_offset_reg != {OFFSET_W{1'b0}}};

  // search position against the expected length
  wire search_here = result_valid && search_reg && (result_seq == search_seq_reg);
  wire search_shorter = search_rate_reg < search_expected_reg;
  wire search_at_expected = search_rate_reg == search_expected_reg;

  // Accepted control word. Its request goes to the repeat filter a cycle later.
  task accept_word;
    input [FIELDS_W-1:0] word;
    begin
      current_next = word[`NYK_CW_CURRENT];
      next_next = word[`NYK_CW_NEXT];
      countdown_next = word[`NYK_CW_COUNTDOWN];
      if (heard_valid_next[0]) begin
        heard_valid_next[1] = 1'b1;
        heard_second_next   = word[`NYK_CW_REQUEST];
      end else begin
        heard_valid_next[0] = 1'b1;
        heard_first_next    = word[`NYK_CW_REQUEST];
      end
    end
  endtask

  // Frame without an accepted word
  task advance_state;
    begin
      if (countdown_next != {COUNT_W{1'b0}}) countdown_next = countdown_next - COUNT_ONE;
      else current_next = next_next;
    end
  endtask

  task set_rx_rate;
    input [RATE_W-1:0] rate;
    begin
      if (rate != rx_rate_next) rate_change_next = 1'b1;
      rx_rate_next = rate;
    end
  endtask

  // End of the length search with the rate found. A confirmed frame's word
  // was accepted at its header and stays so.
  task finish_search;
    input [RATE_W-1:0] rate;
    input lane;
    input word_accepted;
    input word_valid;
    input [FIELDS_W-1:0] word;
    begin
      decide_valid_next[lane] = 1'b1;
      decide_rate_next[lane*RATE_W+:RATE_W] = rate;
      set_rx_rate(rate);
      if (!word_accepted) begin
        if (word_valid && (word[`NYK_CW_CURRENT] == rate)) begin
          accept_word(word);
        end else begin
          cw_failed_next = 1'b1;
          advance_state;
        end
      end
      search_next = 1'b0;
      tentative_next = 1'b0;
    end
  endtask

  always @(*) begin
    lock_state_next = lock_state_reg;
    good_count_next = good_count_reg;
    miss_count_next = miss_count_reg;
    lock_offset_next = lock_offset_reg;
    header_seq_next = header_seq_reg;
    current_next = current_reg;
    next_next = next_reg;
    countdown_next = countdown_reg;
    heard_valid_next = {HEARD_W{1'b0}};
    heard_first_next = {RATE_W{1'b0}};
    heard_second_next = {RATE_W{1'b0}};
    rx_rate_next = rx_rate_reg;
    lane_next = lane_reg;
    search_next = search_reg;
    search_confirmed_next = search_confirmed_reg;
    search_rate_next = search_rate_reg;
    search_seq_next = search_seq_reg;
    search_expected_next = search_expected_reg;
    search_cw_valid_next = search_cw_valid_reg;
    search_cw_next = search_cw_reg;
    tentative_next = tentative_reg;
    tentative_rate_next = tentative_rate_reg;
    tentative_seq_next = tentative_seq_reg;
    tentative_good_next = tentative_good_reg;
    tentative_fill_next = tentative_fill_reg;
    tentative_cw_valid_next = tentative_cw_valid_reg;
    tentative_cw_next = tentative_cw_reg;
    spare_valid_next = spare_valid_reg;
    spare_seq_next = spare_seq_reg;
    spare_offset_next = spare_offset_reg;
    spare_cw_next = spare_cw_reg;

    start_valid_next = 1'b0;
    start_lane_next = ~lane_reg;
    start_seq_next = result_seq + lane_shift;
    start_fill_next = lock_fill;
    start_abort_next = 1'b0;
    decide_valid_next = {LANES{1'b0}};
    decide_rate_next = {(LANES * RATE_W) {1'b0}};
    drop_valid_next = {LANES{1'b0}};
    cw_failed_next = 1'b0;
    header_missed_next = 1'b0;
    lock_lost_next = 1'b0;
    rate_change_next = 1'b0;

    header_take = 1'b0;
    header_existing = 1'b0;
    header_seq = result_seq;
    header_good = lock_good;
    header_fill = lock_fill;
    header_cw_valid = lock_cw_valid;
    header_cw = lock_cw;
    header_lane = ~lane_reg;
    expected = {RATE_W{1'b0}};
    confirmed = 1'b0;
    keep = 1'b0;
    lost = 1'b0;
    hunt_take = 1'b0;
    hunt_seq = result_seq;
    hunt_offset = first_offset;
    hunt_cw = first_cw;

    // RESULT DISPATCH
    if (result_valid && (lock_state_reg == STATE_HUNT)) begin
      hunt_take = first_valid;
    end else if (result_valid && search_reg) begin
      if (tentative_reg && !spare_valid_reg && first_valid) begin
        spare_valid_next = 1'b1;
        spare_seq_next = result_seq;
        spare_offset_next = first_offset;
        spare_cw_next = first_cw;
      end
    end else if (result_valid && (result_seq == header_seq_reg)) begin
      header_take = 1'b1;
    end

    // LENGTH SEARCH
    if (search_here) begin
      if (lock_good && !(search_confirmed_reg && search_shorter)) begin
        // A good word ends the frame here, and the tentative copy loses
        finish_search(search_rate_reg, lane_reg, search_confirmed_reg, search_cw_valid_reg,
                      search_cw_reg);
        if (tentative_reg) drop_valid_next[~lane_reg] = 1'b1;
        header_take = 1'b1;
      end else if ((search_confirmed_reg && search_at_expected && tentative_reg) ||
                   (search_rate_reg == RATE_MAX)) begin
        // The tentative frame follows, or without one the expected length stands
        finish_search(tentative_reg ? tentative_rate_reg : search_expected_reg, lane_reg,
                      search_confirmed_reg, search_cw_valid_reg, search_cw_reg);
        header_take = 1'b1;
        if (tentative_reg) begin
          header_existing = 1'b1;
          header_seq = tentative_seq_reg;
          header_good = tentative_good_reg;
          header_fill = tentative_fill_reg;
          header_cw_valid = tentative_cw_valid_reg;
          header_cw = tentative_cw_reg;
        end
      end else begin
        // Copy from the first shorter good word of a confirmed frame, or from
        // the expected end when nothing has been found by then
        if (lock_good ? !tentative_reg : search_at_expected) begin
          start_valid_next = 1'b1;
          tentative_next = 1'b1;
          tentative_rate_next = search_rate_reg;
          tentative_seq_next = result_seq;
          tentative_good_next = lock_good;
          tentative_fill_next = lock_fill;
          tentative_cw_valid_next = lock_cw_valid;
          tentative_cw_next = lock_cw;
          spare_valid_next = after_valid;
          spare_seq_next = result_seq;
          spare_offset_next = after_offset;
          spare_cw_next = after_cw;
        end
        search_rate_next = search_rate_reg + 1'b1;
        search_seq_next  = search_seq_reg + COL_STEP;
      end
    end

    // HEADER AT AN EXPECTED POSITION
    if (header_take) begin
      expected  = (countdown_next == {COUNT_W{1'b0}}) ? next_next : current_next;
      confirmed = header_cw_valid && (header_cw[`NYK_CW_CURRENT] == expected);

      if (lock_state_reg == STATE_CHECK) begin
        if (!header_good) begin
          lock_state_next = STATE_HUNT;
          good_count_next = {GOOD_W{1'b0}};
          hunt_take = after_valid;
          hunt_offset = after_offset;
          hunt_cw = after_cw;
        end else if (good_count_reg == GOOD_BEFORE_LOCK) begin
          lock_state_next = STATE_LOCKED;
          miss_count_next = {MISS_W{1'b0}};
          keep = 1'b1;
        end else begin
          good_count_next = good_count_reg + 1'b1;
          // Failed words are counted only once locked
          if (confirmed) begin
            accept_word(header_cw);
          end else begin
            advance_state;
          end
          header_seq_next = header_seq + frame_beats(expected);
        end
      end else begin
        if (header_good) begin
          miss_count_next = {MISS_W{1'b0}};
        end else begin
          miss_count_next = miss_count_reg + 1'b1;
          header_missed_next = 1'b1;
        end
        if (!header_good && (miss_count_reg == MISS_BEFORE_LOSS)) lost = 1'b1;
        else keep = 1'b1;
      end

      if (keep) begin
        lane_next = header_lane;
        if (!header_existing) begin
          start_valid_next = 1'b1;
          start_seq_next = header_seq + lane_shift;
          start_fill_next = header_fill;
        end
        if (confirmed) accept_word(header_cw);
        search_next = 1'b1;
        search_confirmed_next = confirmed;
        search_rate_next = {RATE_W{1'b0}};
        search_seq_next = header_seq + frame_beats({RATE_W{1'b0}});
        search_expected_next = expected;
        search_cw_valid_next = header_cw_valid;
        search_cw_next = header_cw;
      end

      if (lost) begin
        lock_lost_next = 1'b1;
        lock_state_next = STATE_HUNT;
        good_count_next = {GOOD_W{1'b0}};
        miss_count_next = {MISS_W{1'b0}};
        search_next = 1'b0;
        tentative_next = 1'b0;
        if (header_existing) begin
          drop_valid_next[header_lane] = 1'b1;
          hunt_take = spare_valid_next;
          hunt_seq = spare_seq_next;
          hunt_offset = spare_offset_next;
          hunt_cw = spare_cw_next;
        end else begin
          start_valid_next = 1'b1;
          start_seq_next = header_seq + lane_shift;
          start_abort_next = 1'b1;
          hunt_take = after_valid;
          hunt_offset = after_offset;
          hunt_cw = after_cw;
        end
      end
    end

    // HUNT CANDIDATE
    if (hunt_take) begin
      lock_state_next  = STATE_CHECK;
      good_count_next  = {{(GOOD_W - 1) {1'b0}}, 1'b1};
      miss_count_next  = {MISS_W{1'b0}};
      lock_offset_next = hunt_offset;
      accept_word(hunt_cw);
      header_seq_next = hunt_seq + frame_beats(hunt_cw[`NYK_CW_CURRENT]);
      search_next = 1'b0;
      tentative_next = 1'b0;
    end

    if (!tentative_next) spare_valid_next = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      lock_state_reg <= STATE_HUNT;
      good_count_reg <= {GOOD_W{1'b0}};
      miss_count_reg <= {MISS_W{1'b0}};
      lock_offset_reg <= {OFFSET_W{1'b0}};
      header_seq_reg <= {SEQ_W{1'b0}};
      current_reg <= `NYK_RATE_RESET;
      next_reg <= `NYK_RATE_RESET;
      countdown_reg <= {COUNT_W{1'b0}};
      heard_valid_reg <= {HEARD_W{1'b0}};
      heard_first_reg <= {RATE_W{1'b0}};
      heard_second_reg <= {RATE_W{1'b0}};
      rx_rate_reg <= `NYK_RATE_RESET;
      lane_reg <= 1'b0;
      search_reg <= 1'b0;
      search_confirmed_reg <= 1'b0;
      search_rate_reg <= {RATE_W{1'b0}};
      search_seq_reg <= {SEQ_W{1'b0}};
      search_expected_reg <= {RATE_W{1'b0}};
      search_cw_valid_reg <= 1'b0;
      search_cw_reg <= {FIELDS_W{1'b0}};
      tentative_reg <= 1'b0;
      tentative_rate_reg <= {RATE_W{1'b0}};
      tentative_seq_reg <= {SEQ_W{1'b0}};
      tentative_good_reg <= 1'b0;
      tentative_fill_reg <= 1'b0;
      tentative_cw_valid_reg <= 1'b0;
      tentative_cw_reg <= {FIELDS_W{1'b0}};
      spare_valid_reg <= 1'b0;
      spare_seq_reg <= {SEQ_W{1'b0}};
      spare_offset_reg <= {OFFSET_W{1'b0}};
      spare_cw_reg <= {FIELDS_W{1'b0}};
      decide_valid <= {LANES{1'b0}};
      decide_rate <= {(LANES * RATE_W) {1'b0}};
      drop_valid <= {LANES{1'b0}};
      ev_cw_failed <= 1'b0;
      ev_header_missed <= 1'b0;
      ev_lock_lost <= 1'b0;
      ev_rx_rate_change <= 1'b0;
    end else begin
      lock_state_reg <= lock_state_next;
      good_count_reg <= good_count_next;
      miss_count_reg <= miss_count_next;
      lock_offset_reg <= lock_offset_next;
      header_seq_reg <= header_seq_next;
      current_reg <= current_next;
      next_reg <= next_next;
      countdown_reg <= countdown_next;
      heard_valid_reg <= heard_valid_next;
      heard_first_reg <= heard_first_next;
      heard_second_reg <= heard_second_next;
      rx_rate_reg <= rx_rate_next;
      lane_reg <= lane_next;
      search_reg <= search_next;
      search_confirmed_reg <= search_confirmed_next;
      search_rate_reg <= search_rate_next;
      search_seq_reg <= search_seq_next;
      search_expected_reg <= search_expected_next;
      search_cw_valid_reg <= search_cw_valid_next;
      search_cw_reg <= search_cw_next;
      tentative_reg <= tentative_next;
      tentative_rate_reg <= tentative_rate_next;
      tentative_seq_reg <= tentative_seq_next;
      tentative_good_reg <= tentative_good_next;
      tentative_fill_reg <= tentative_fill_next;
      tentative_cw_valid_reg <= tentative_cw_valid_next;
      tentative_cw_reg <= tentative_cw_next;
      spare_valid_reg <= spare_valid_next;
      spare_seq_reg <= spare_seq_next;
      spare_offset_reg <= spare_offset_next;
      spare_cw_reg <= spare_cw_next;
      decide_valid <= decide_valid_next;
      decide_rate <= decide_rate_next;
      drop_valid <= drop_valid_next;
      ev_cw_failed <= cw_failed_next;
      ev_header_missed <= header_missed_next;
      ev_lock_lost <= lock_lost_next;
      ev_rx_rate_change <= rate_change_next;
    end
  end

  // PEER REQUEST
  nyk_sync_request u_request (
      .clk           (clk),
      .rst           (rst),
      .first_valid   (heard_valid_reg[0]),
      .first_request (heard_first_reg),
      .second_valid  (heard_valid_reg[1]),
      .second_request(heard_second_reg),
      .peer_request  (peer_request)
  );

  // FRAME START COMMAND
  nyk_sync_start #(
      .SEQ_W(SEQ_W)
  ) u_start (
      .clk          (clk),
      .rst          (rst),
      .command_valid(start_valid_next),
      .command_late (|drop_valid_next),
      .command_lane (start_lane_next),
      .command_seq  (start_seq_next),
      .command_fill (start_fill_next),
      .command_abort(start_abort_next),
      .start_valid  (start_valid),
      .start_lane   (start_lane),
      .start_seq    (start_seq),
      .start_fill   (start_fill),
      .start_abort  (start_abort)
  );

  assign lock_offset = lock_offset_reg;
  assign rx_locked = lock_state_reg == STATE_LOCKED;
  assign rx_rate = rx_rate_reg;

endmodule
