// Buffer ownership, write and lock-state rules of nyk_sync.
module nyk_sync_checker (
    input logic        clk,
    input logic        rst,
    input logic        fill_start,
    input logic        fill_grant,
    input logic [ 1:0] fill_buffer,
    input logic        col_valid,
    input logic [ 1:0] col_buffer,
    input logic [ 5:0] col_index,
    input logic        close_valid,
    input logic [ 1:0] close_buffer,
    input logic [ 3:0] close_rate,
    input logic        abort_valid,
    input logic [ 1:0] abort_buffer,
    input logic        rx_locked,
    input logic [ 3:0] rx_rate,
    input logic [ 3:0] peer_request,
    input logic [ 1:0] lock_state,
    input logic [ 1:0] good_count,
    input logic [ 2:0] miss_count,
    input logic [ 3:0] rate_current,
    input logic [ 3:0] rate_next,
    input logic [ 1:0] countdown,
    input logic        search,
    input logic        search_confirmed,
    input logic        tentative,
    input logic [ 3:0] tentative_rate,
    input logic [ 3:0] search_rate,
    input logic [ 3:0] search_expected,
    input logic [ 1:0] decide_valid,
    input logic        start_abort,
    input logic [ 1:0] lane_column,
    input logic        pending_valid,
    input logic [ 1:0] lane_amplitude,
    input logic [ 1:0] lane_sign,
    input logic [ 1:0] standard_wait,
    input logic [ 1:0] lane_active,
    input logic [ 1:0] lane_arm,
    input logic [ 1:0] lane_drop,
    input logic [ 1:0] lane_complete,
    input logic [ 1:0] lane_abort_on_arm,
    input logic [ 1:0] record_valid,
    input logic [ 1:0] record_taken,
    input logic [11:0] search_step,
    input logic [11:0] search_seq
);

  localparam logic [1:0] STATE_HUNT = 2'd0;
  localparam logic [1:0] STATE_CHECK = 2'd1;
  localparam logic [1:0] STATE_LOCKED = 2'd2;
  localparam logic [3:0] RATE_MAX = 4'd8;

  logic [1:0] record_set;
  assign record_set = lane_complete | (lane_drop & lane_active) | lane_abort_on_arm;

  // BUFFERS HELD IN FILL
  logic [3:0] held;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      if (close_valid) held[close_buffer] <= 1'b0;
      if (abort_valid) held[abort_buffer] <= 1'b0;
      if (fill_start && fill_grant) held[fill_buffer] <= 1'b1;
    end
  end

  // LOSING COPIES
  // A dropped lane's buffer must be aborted at least one cycle before the
  // next fill_start, so that the freed buffer can take that frame.
  logic abort_due;

  always_ff @(posedge clk) begin
    if (rst) abort_due <= 1'b0;
    else if ((lane_drop & lane_active) != 2'b00) abort_due <= 1'b1;
    else if (abort_valid) abort_due <= 1'b0;
  end

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.
  default clocking cb @(posedge clk);
  endclocking
  default disable iff ($sampled(rst));

  // OWNERSHIP
  a_grant_free :
  assert property (fill_start && fill_grant |-> !held[fill_buffer]);
  a_write_held :
  assert property (col_valid |-> held[col_buffer]);
  a_close_held :
  assert property (close_valid |-> held[close_buffer]);
  a_abort_held :
  assert property (abort_valid |-> held[abort_buffer]);
  a_close_abort_apart :
  assert property (close_valid && abort_valid |-> close_buffer != abort_buffer);
  a_write_before_close :
  assert property (col_valid && close_valid |-> col_buffer != close_buffer);
  a_abort_before_start :
  assert property (fill_start |-> !abort_due && (lane_drop & lane_active) == 2'b00);
  a_write_before_abort :
  assert property (col_valid && abort_valid |-> col_buffer != abort_buffer);

  // COLUMN WRITES
  a_column_range :
  assert property (col_valid |-> col_index < 6'd36);
  a_close_rate :
  assert property (close_valid |-> close_rate <= RATE_MAX);
  a_pending_alone :
  assert property (pending_valid |-> lane_column == 2'b00);
  a_pending_one_cycle :
  assert property (pending_valid |=> !pending_valid);
  // A waiting column, a sign column and an amplitude column cannot wait, so
  // at most one of them may fall in a cycle, and at most one standard column
  // may have to wait.
  a_write_one_source :
  assert property ($onehot0({pending_valid, lane_sign, lane_column & lane_amplitude}));
  a_wait_one :
  assert property (standard_wait != 2'b11);

  // Every column of a buffer is written once, and all columns of its rate
  // before it closes.
  logic [35:0] written[4];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int b = 0; b < 4; b++) written[b] <= '0;
    end else begin
      if (col_valid) written[col_buffer][col_index] <= 1'b1;
      if (fill_start && fill_grant) written[fill_buffer] <= '0;
    end
  end

  a_column_once :
  assert property (col_valid |-> !written[col_buffer][col_index]);
  a_close_complete :
  assert property (close_valid |-> &(written[close_buffer] | ~((36'd1 << (28 + close_rate)) - 1)));

  // LANES
  a_arm_free :
  assert property (lane_arm[0] |-> !lane_active[0] || lane_drop[0]);
  a_arm_free_1 :
  assert property (lane_arm[1] |-> !lane_active[1] || lane_drop[1]);
  a_record_free :
  assert property (record_set[0] |-> !record_valid[0] || record_taken[0]);
  a_record_free_1 :
  assert property (record_set[1] |-> !record_valid[1] || record_taken[1]);

  // LOCK STATE
  a_state_range :
  assert property (lock_state != 2'd3);
  a_locked_status :
  assert property (rx_locked == (lock_state == STATE_LOCKED));
  a_check_count :
  assert property (lock_state == STATE_CHECK |-> good_count inside {2'd1, 2'd2});
  a_miss_count :
  assert property (miss_count < 3'd5);
  a_miss_locked :
  assert property (miss_count != 3'd0 |-> lock_state == STATE_LOCKED);
  a_start_locked :
  assert property (fill_start && !start_abort |-> rx_locked);
  a_abort_unlocked :
  assert property (fill_start && start_abort |-> !rx_locked);
  a_lock_from_check :
  assert property (rx_locked && !$past(rx_locked) |-> $past(lock_state) == STATE_CHECK);

  // RATE TRACKING AND SEARCH
  a_rate_range :
  assert property (rate_current <= RATE_MAX && rate_next <= RATE_MAX);
  a_status_range :
  assert property (rx_rate <= RATE_MAX && peer_request <= RATE_MAX);
  // The cycle after a one-cycle reset looks back across the reset edge, which
  // sets the rates to their reset values, so it is left out.
  a_hunt_holds_rate :
  assert property (lock_state == STATE_HUNT && $past(
      lock_state
  ) == STATE_HUNT && !$past(
      rst
  ) |-> $stable(
      {rate_current, rate_next, countdown}
  ));
  a_search_holds_rate :
  assert property (search && $past(
      search
  ) && $stable(
      search_seq
  ) |-> $stable(
      {rate_current, rate_next, countdown}
  ));
  a_search_step :
  assert property (search && $past(
      search
  ) && search_seq != $past(
      search_seq
  ) && search_rate != 4'd0 |-> search_seq == $past(
      search_seq
  ) + search_step && search_rate == $past(
      search_rate
  ) + 4'd1 && $stable(
      {rate_current, rate_next, countdown}
  ));
  a_search_locked :
  assert property (search |-> lock_state == STATE_LOCKED);
  a_search_range :
  assert property (search |-> search_rate <= RATE_MAX && search_expected <= RATE_MAX);
  // The copy starts at the expected end, or for a confirmed frame at a shorter
  // length, and is settled by the time the search passes the expected end
  a_tentative_search :
  assert property (tentative |-> search && tentative_rate < search_rate &&
                   (tentative_rate == search_expected ||
                    search_confirmed && tentative_rate < search_expected));
  a_confirmed_expected_first :
  assert property (tentative && search_confirmed && tentative_rate < search_expected |->
                   search_rate <= search_expected);
  a_decide_searched :
  assert property (decide_valid != 2'b00 |-> $past(search) && $onehot(decide_valid));

endmodule

bind nyk_sync nyk_sync_checker u_nyk_sync_checker (
    .clk(clk),
    .rst(rst),
    .fill_start(fill_start),
    .fill_grant(fill_grant),
    .fill_buffer(fill_buffer),
    .col_valid(col_valid),
    .col_buffer(col_buffer),
    .col_index(col_index),
    .close_valid(close_valid),
    .close_buffer(close_buffer),
    .close_rate(close_rate),
    .abort_valid(abort_valid),
    .abort_buffer(abort_buffer),
    .rx_locked(rx_locked),
    .rx_rate(rx_rate),
    .peer_request(peer_request),
    .lock_state(u_tracker.lock_state_reg),
    .good_count(u_tracker.good_count_reg),
    .miss_count(u_tracker.miss_count_reg),
    .rate_current(u_tracker.current_reg),
    .rate_next(u_tracker.next_reg),
    .countdown(u_tracker.countdown_reg),
    .search(u_tracker.search_reg),
    .search_confirmed(u_tracker.search_confirmed_reg),
    .tentative(u_tracker.tentative_reg),
    .tentative_rate(u_tracker.tentative_rate_reg),
    .search_rate(u_tracker.search_rate_reg),
    .search_expected(u_tracker.search_expected_reg),
    .decide_valid(decide_valid),
    .start_abort(u_tracker.start_abort),
    .lane_column(lane_column),
    .pending_valid(pending_valid_reg),
    .lane_amplitude(lane_amplitude),
    .lane_sign(lane_sign),
    .standard_wait(standard_wait),
    .lane_active({g_lane[1].u_lane.active_reg, g_lane[0].u_lane.active_reg}),
    .lane_arm({g_lane[1].u_lane.arm, g_lane[0].u_lane.arm}),
    .lane_drop({g_lane[1].u_lane.drop, g_lane[0].u_lane.drop}),
    .lane_complete({g_lane[1].u_lane.complete, g_lane[0].u_lane.complete}),
    .lane_abort_on_arm({
      g_lane[1].u_lane.arm && g_lane[1].u_lane.arm_abort && fill_grant,
      g_lane[0].u_lane.arm && g_lane[0].u_lane.arm_abort && fill_grant
    }),
    .record_valid(finish_valid),
    .record_taken(finish_taken),
    .search_step(12'(LIFT / 16)),
    .search_seq(u_tracker.search_seq_reg)
);
