// Timing, lock and saturation rules of the estimator.
`include "nyk_defs.vh"

module nyk_est_checker #(
    parameter LIFT = `NYK_LIFT,
    parameter TRACK_W = 19,
    parameter TRACK_COUNT_W = 5
) (
    input logic clk,
    input logic rst,

    input logic                       s_llr_valid,
    input logic                       frame_end,
    input logic                       rx_locked,
    input logic [    `NYK_RATE_W-1:0] our_request,
    input logic [`NYK_ESTIMATE_W-1:0] estimate,
    input logic                       estimate_valid,

    // Internal state
    input logic                                    estimate_update,
    input logic                                    snapshot_valid,
    input logic [             `NYK_EST_BEAT_W-1:0] snapshot_beats,
    input logic [`NYK_EST_BINS*`NYK_EST_BIN_W-1:0] snapshot_bins,
    input logic [             `NYK_EST_BEAT_W-1:0] window_beats,
    input logic                                    result_valid,
    input logic                                    frame_busy,
    input logic [                     TRACK_W-1:0] track,
    input logic [               TRACK_COUNT_W-1:0] track_count
);

  localparam int CLOSE_SPACING_MIN = 128;
  localparam int LATENCY_MAX = 96;
  localparam int SINCE_MAX = 255;
  localparam int BEAT_W = `NYK_EST_BEAT_W;
  localparam int BIN_W = `NYK_EST_BIN_W;
  localparam int BINS = `NYK_EST_BINS;
  localparam int VALUE_W = `NYK_ESTIMATE_W;
  localparam logic [BEAT_W-1:0] BEAT_LIMIT = '1;
  localparam logic [TRACK_COUNT_W-1:0] TRACK_COUNT_MAX = '1;
  localparam logic [`NYK_RATE_W-1:0] RATE_LOWEST = `NYK_RATE_RESET;
  localparam int TRACK_LIMIT = 163840;
  localparam int LANES = `NYK_LINE_W;
  localparam int MIN_COUNT = 4 * LIFT;

  // CYCLES SINCE THE LAST HONOURED PULSE
  int   since_close;
  logic closed_once;
  wire  honoured = frame_end && rx_locked && (!closed_once || since_close >= CLOSE_SPACING_MIN);

  always_ff @(posedge clk) begin
    if (rst) begin
      since_close <= 0;
      closed_once <= 1'b0;
    end else if (honoured) begin
      since_close <= 1;
      closed_once <= 1'b1;
    end else if (since_close < SINCE_MAX) begin
      since_close <= since_close + 1;
    end
  end

  // PREVIOUS CYCLE
  logic                     after_reset;
  logic                     locked_before;
  logic                     update_before;
  logic                     result_before;
  logic                     busy_before;
  logic [      VALUE_W-1:0] estimate_before;
  logic [  `NYK_RATE_W-1:0] request_before;
  logic [       BEAT_W-1:0] beats_before;
  logic [TRACK_COUNT_W-1:0] count_before;

  always_ff @(posedge clk) begin
    after_reset     <= rst;
    locked_before   <= rx_locked;
    update_before   <= estimate_update;
    result_before   <= result_valid;
    busy_before     <= frame_busy;
    estimate_before <= estimate;
    request_before  <= our_request;
    beats_before    <= window_beats;
    count_before    <= track_count;
  end

  wire running = !rst && !after_reset;

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.

  // FRAME END SPACING
  ignored_pulse_seen :
  cover property (@(posedge clk) disable iff ($sampled(rst))
      frame_end && rx_locked && closed_once && since_close < CLOSE_SPACING_MIN);

  // ESTIMATE LATENCY
  update_after_close :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      estimate_update |-> closed_once && since_close <= LATENCY_MAX)
  else $error("estimate_update %0d cycles after the last honoured pulse", since_close);

  frame_done_in_time :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      closed_once && since_close > LATENCY_MAX |-> !frame_busy && !result_valid)
  else $error("frame processing still running %0d cycles after the pulse", since_close);

  update_follows_result :
  assert property (@(posedge clk) running |-> estimate_update == result_before)
  else $error("estimate_update without a frame result");

  snapshot_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(rst)) snapshot_valid |-> !frame_busy)
  else $error("snapshot taken while the previous frame is in process");

  // OUTPUTS AFTER RESET
  outputs_after_reset :
  assert property (@(posedge clk) disable iff ($sampled(rst)) after_reset |->
      !estimate_update && !estimate_valid && estimate == '0 && our_request == RATE_LOWEST)
  else $error("estimator outputs not at their reset values");

  outputs_known :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !$isunknown(
      {estimate_update, estimate_valid, our_request, estimate}
  ))
  else $error("estimator output unknown");

  // OUTPUT CHANGES
  estimate_changes_on_update :
  assert property (@(posedge clk) running && estimate != estimate_before |-> estimate_update)
  else $error("estimate changed without estimate_update");

  valid_rises_on_update :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $rose(estimate_valid) |-> estimate_update)
  else $error("estimate_valid rose without an estimate");

  request_changes_after_update :
  assert property (@(posedge clk)
      running && rx_locked && locked_before && our_request != request_before |-> update_before)
  else $error("our_request changed without an estimate");

  request_legal :
  assert property (@(posedge clk) disable iff ($sampled(rst)) our_request <= RATE_LOWEST)
  else $error("our_request %0d above 8", our_request);

  // LOCK
  unlocked_request :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !rx_locked |-> our_request == RATE_LOWEST)
  else $error("our_request %0d while unlocked", our_request);

  unlocked_invalid :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !rx_locked |-> !estimate_valid)
  else $error("estimate_valid high while unlocked");

  // BEAT COUNTER SATURATION
  beats_count_or_clear :
  assert property (@(posedge clk) running |->
      window_beats == '0 || window_beats == beats_before || window_beats == beats_before + 1'b1)
  else $error("beat counter jumped from %0d to %0d", beats_before, window_beats);

  beats_saturate :
  assert property (@(posedge clk)
      running && beats_before == BEAT_LIMIT |-> window_beats inside {BEAT_LIMIT, '0})
  else $error("beat counter wrapped past %0d", BEAT_LIMIT);

  beats_clear_unlocked :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !rx_locked |-> ##4 window_beats == '0)
  else $error("beat counter not held at zero out of lock");

  // BIN TOTAL
  // Below the beat limit the 32 bins hold exactly 16 counts per beat, so no
  // bin of a window that is used has wrapped.
  function automatic int bin_total(input logic [BINS*BIN_W-1:0] histogram);
    int total = 0;
    for (int index = 0; index < BINS; index++) total += int'(histogram[BIN_W*index+:BIN_W]);
    return total;
  endfunction

  int snapshot_total;
  always_comb snapshot_total = bin_total(snapshot_bins);

  snapshot_complete :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      snapshot_valid && snapshot_beats != BEAT_LIMIT |->
      snapshot_total == LANES * int'(snapshot_beats))
  else $error("snapshot bins add up to %0d for %0d beats", snapshot_total, snapshot_beats);

  // TRACKER
  int track_value;
  always_comb track_value = int'($signed(track));

  track_in_range :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      track_value >= -TRACK_LIMIT && track_value <= TRACK_LIMIT)
  else $error("scale tracker %0d outside its range", track_value);

  track_count_saturates :
  assert property (@(posedge clk) running |-> track_count == count_before ||
      (track_count == count_before + 1'b1 && count_before != TRACK_COUNT_MAX))
  else $error("tracker count went from %0d to %0d", count_before, track_count);

  track_moves_in_frame :
  assert property (@(posedge clk) running && track_count != count_before |-> busy_before)
  else $error("tracker updated outside frame processing");

  // COVER
  small_class_window :
  cover property (@(posedge clk) snapshot_valid && snapshot_beats * LANES < 2 * MIN_COUNT);
  beat_limit_window :
  cover property (@(posedge clk) snapshot_valid && snapshot_beats == BEAT_LIMIT);
  logic updated_in_frame;
  always_ff @(posedge clk) begin
    if (rst || snapshot_valid) updated_in_frame <= 1'b0;
    else if (estimate_update) updated_in_frame <= 1'b1;
  end

  skipped_window :
  cover property (@(posedge clk) $fell(frame_busy) && !updated_in_frame);
  update_unlocked :
  cover property (@(posedge clk) estimate_update && !rx_locked);
  request_raised :
  cover property (@(posedge clk) rx_locked && our_request < $past(our_request));
  request_lowered :
  cover property (@(posedge clk) rx_locked && $past(rx_locked) && our_request > $past(our_request));
  tracker_settled :
  cover property (@(posedge clk) track_count == TRACK_COUNT_MAX);
  beat_in_pulse_cycle :
  cover property (@(posedge clk) honoured && s_llr_valid);

endmodule

bind nyk_est nyk_est_checker #(
    .LIFT(LIFT)
) u_nyk_est_checker (
    .clk            (clk),
    .rst            (rst),
    .s_llr_valid    (s_llr_valid),
    .frame_end      (frame_end),
    .rx_locked      (rx_locked),
    .our_request    (our_request),
    .estimate       (estimate),
    .estimate_valid (estimate_valid),
    .estimate_update(update_reg),
    .snapshot_valid (snapshot_valid),
    .snapshot_beats (snapshot_beats),
    .snapshot_bins  (snapshot_bins),
    .window_beats   (u_hist.beats_reg),
    .result_valid   (result_valid),
    .frame_busy     (u_frame.busy_reg),
    .track          (u_frame.track_reg),
    .track_count    (u_frame.track_count_reg)
);
