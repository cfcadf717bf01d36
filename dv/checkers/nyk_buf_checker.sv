// Ownership, order and port rules of the frame buffers.
`include "nyk_defs.vh"

module nyk_buf_checker #(
    parameter LIFT = `NYK_LIFT
) (
    input logic clk,
    input logic rst,

    // Ports
    input logic                       fill_start,
    input logic                       fill_grant,
    input logic [  `NYK_BUF_ID_W-1:0] fill_buffer,
    input logic                       col_valid,
    input logic [  `NYK_BUF_ID_W-1:0] col_buffer,
    input logic [     `NYK_COL_W-1:0] col_index,
    input logic                       close_valid,
    input logic [  `NYK_BUF_ID_W-1:0] close_buffer,
    input logic [    `NYK_RATE_W-1:0] close_rate,
    input logic [    `NYK_TIME_W-1:0] close_stamp,
    input logic                       abort_valid,
    input logic [  `NYK_BUF_ID_W-1:0] abort_buffer,
    input logic [    `NYK_TIME_W-1:0] time_now,
    input logic [   `NYK_BUFFERS-1:0] decode_deadline,
    input logic                       decode_done,
    input logic [  `NYK_BUF_ID_W-1:0] decode_done_buffer,
    input logic [   `NYK_BUFFERS-1:0] decode_start,
    input logic                       dec_rd_valid,
    input logic [  `NYK_BUF_ID_W-1:0] dec_rd_buffer,
    input logic [                1:0] dec_wr_valid,
    input logic [2*`NYK_BUF_ID_W-1:0] dec_wr_buffer,
    input logic                       check_start,
    input logic [  `NYK_BUF_ID_W-1:0] check_buffer,
    input logic                       chk_rd_valid,
    input logic                       check_done,
    input logic [  `NYK_BUF_ID_W-1:0] check_done_buffer,
    input logic                       release_start,
    input logic [  `NYK_BUF_ID_W-1:0] release_buffer,
    input logic                       out_rd_valid,
    input logic [     `NYK_COL_W-1:0] out_rd_column,

    // Internal state
    input logic [  `NYK_BUFFERS-1:0] free_mask,
    input logic [  `NYK_BUFFERS-1:0] fill_mask,
    input logic [  `NYK_BUFFERS-1:0] decode_mask,
    input logic [  `NYK_BUFFERS-1:0] wait_mask,
    input logic [  `NYK_BUFFERS-1:0] check_mask,
    input logic [  `NYK_BUFFERS-1:0] release_mask,
    input logic [  `NYK_BUFFERS-1:0] check_match,
    input logic [  `NYK_BUFFERS-1:0] free_match,
    input logic [  `NYK_BUFFERS-1:0] free_fire,
    input logic [  `NYK_BUFFERS-1:0] done_hit,
    input logic [  `NYK_BUFFERS-1:0] enter_decode,
    input logic [  `NYK_BUFFERS-1:0] sync_write,
    input logic [`NYK_BUFFERS*2-1:0] lane_write_a,
    input logic [`NYK_BUFFERS*2-1:0] lane_write_b,
    input logic [    `NYK_SLOTS-1:0] slot_busy_reg,
    input logic [`NYK_BUFFERS*`NYK_SLOT_W-1:0] slot_reg
);

  localparam BUFFERS = `NYK_BUFFERS;
  localparam TIME_W = `NYK_TIME_W;

  wire [BUFFERS-1:0] closed_mask = decode_mask | wait_mask | check_mask | release_mask;

  // Properties are disabled on the sampled rst, the value the design sees at
  // the edge. The current value is already low when a one-cycle reset ends, so
  // an attempt would otherwise start on the values from before the reset.

  // STATES
  for (genvar b = 0; b < BUFFERS; b++) begin : g_state
    one_state :
    assert property (@(posedge clk) disable iff ($sampled(rst)) $onehot(
        {free_mask[b], fill_mask[b], decode_mask[b], wait_mask[b], check_mask[b], release_mask[b]}
    ))
    else $error("buffer %0d is not in exactly one state", b);

    decoded_by_check_slot :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        !(check_match[b] && decode_mask[b] && !done_hit[b]))
    else $error("buffer %0d still decoding at its check slot", b);

    released_by_release_time :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        !(free_match[b] && (decode_mask[b] || wait_mask[b] || check_mask[b])))
    else $error("buffer %0d not in RELEASE at its release time", b);
  end

  closed_at_most_three :
  assert property (@(posedge clk) disable iff ($sampled(rst)) $countones(closed_mask) <= `NYK_SLOTS)
  else $error("more than three buffers hold closed frames");

  slot_free_at_close :
  assert property (@(posedge clk) disable iff ($sampled(rst)) |enter_decode |-> !(&slot_busy_reg))
  else $error("frame closed with every decode slot taken");

  // SLOTS HELD BY FRAMES IN DECODE
  logic [`NYK_SLOTS-1:0] slots_held;

  always_comb begin
    slots_held = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (decode_mask[b]) slots_held[slot_reg[b*`NYK_SLOT_W+:`NYK_SLOT_W]] = 1'b1;
    end
  end

  slots_busy_exact :
  assert property (@(posedge clk) disable iff ($sampled(rst)) slot_busy_reg == slots_held)
  else $error("busy slots %b, slots of frames in DECODE %b", slot_busy_reg, slots_held);

  // WRITES ONLY FROM THE OWNER
  col_to_fill :
  assert property (@(posedge clk) disable iff ($sampled(rst)) col_valid |-> fill_mask[col_buffer])
  else $error("column written to buffer %0d, which is not in FILL", col_buffer);

  col_in_range :
  assert property (@(posedge clk) disable iff ($sampled(rst)) col_valid |-> col_index < `NYK_BASE_COLS)
  else $error("column index %0d out of range", col_index);

  close_of_fill :
  assert property (@(posedge clk) disable iff ($sampled(rst)) close_valid |-> fill_mask[close_buffer] && close_rate <= `NYK_RATE_MAX)
  else $error("close of buffer %0d not in FILL or with a bad rate", close_buffer);

  abort_of_fill :
  assert property (@(posedge clk) disable iff ($sampled(rst)) abort_valid |-> fill_mask[abort_buffer])
  else $error("abort of buffer %0d not in FILL", abort_buffer);

  close_or_abort :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      close_valid && abort_valid |-> close_buffer != abort_buffer)
  else $error("close and abort of one buffer in one cycle");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    lane_to_decode :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        dec_wr_valid[lane] |-> decode_mask[dec_wr_buffer[lane*`NYK_BUF_ID_W+:`NYK_BUF_ID_W]])
    else $error("write lane %0d to a buffer not in DECODE", lane);
  end

  lanes_apart :
  assert property (@(posedge clk) disable iff ($sampled(rst))
      &dec_wr_valid |-> dec_wr_buffer[0+:`NYK_BUF_ID_W] != dec_wr_buffer[`NYK_BUF_ID_W+:`NYK_BUF_ID_W])
  else $error("both write lanes on one buffer");

  done_of_decode :
  assert property (@(posedge clk) disable iff ($sampled(rst)) decode_done |-> decode_mask[decode_done_buffer])
  else $error("decode_done for buffer %0d not in DECODE", decode_done_buffer);

  done_of_check :
  assert property (@(posedge clk) disable iff ($sampled(rst)) check_done |-> check_mask[check_done_buffer])
  else $error("check_done for buffer %0d not in CHECK", check_done_buffer);

  // READS ONLY BY THE OWNER
  dec_read_owner :
  assert property (@(posedge clk) disable iff ($sampled(rst)) dec_rd_valid |-> decode_mask[dec_rd_buffer])
  else $error("decoder read of buffer %0d not in DECODE", dec_rd_buffer);

  chk_read_owner :
  assert property (@(posedge clk) disable iff ($sampled(rst)) chk_rd_valid |-> $onehot(check_mask))
  else $error("check read with no single buffer in CHECK");

  out_read_owner :
  assert property (@(posedge clk) disable iff ($sampled(rst)) out_rd_valid |-> $onehot(
      release_mask
  ) && out_rd_column < `NYK_INFO_COLS)
  else $error("output read with no single buffer in RELEASE or past the information columns");

  check_start_state :
  assert property (@(posedge clk) disable iff ($sampled(rst)) check_start |-> check_mask[check_buffer])
  else $error("check_start for a buffer not in CHECK");

  release_start_state :
  assert property (@(posedge clk) disable iff ($sampled(rst)) release_start |-> release_mask[release_buffer])
  else $error("release_start for a buffer not in RELEASE");

  // RELEASE ORDER
  // Every closed frame gets a sequence number and must leave exactly in
  // that order, its stamp ahead of every frame still held.
  logic [31:0] close_count;
  logic [31:0] leave_count;
  logic [31:0] sequence_number[BUFFERS];
  logic [TIME_W-1:0] stamp[BUFFERS];

  always_ff @(posedge clk) begin
    if (rst) begin
      close_count <= 0;
      leave_count <= 0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (enter_decode[b]) begin
          sequence_number[b] <= close_count;
          stamp[b] <= close_stamp;
        end
      end
      if (|enter_decode) close_count <= close_count + 1;
      if (|free_fire) leave_count <= leave_count + 1;
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_order
    logic stamps_ahead;

    always_comb begin
      stamps_ahead = 1'b1;
      for (int x = 0; x < BUFFERS; x++) begin
        if (x != b && closed_mask[x] && $signed(stamp[x] - stamp[b]) <= 0) stamps_ahead = 1'b0;
      end
    end

    leaves_in_order :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        free_fire[b] |-> sequence_number[b] == leave_count && stamps_ahead)
    else $error("buffer %0d left out of stamp order", b);
  end

  // FRAME TIMING
  // Release times are rebuilt here from stamp and rate, apart from the
  // timers of the design.
  localparam logic [TIME_W-1:0] RELEASE_LEAD = 3 * LIFT / 8 - 1 + `NYK_OUT_PIPE;
  localparam logic [TIME_W-1:0] DEADLINE_LEAD = `NYK_DEADLINE_LEAD;
  localparam logic [TIME_W-1:0] CHECK_LEAD = `NYK_CHECK_LEAD;
  localparam logic [TIME_W-1:0] LATENCY_BASE = `NYK_LATENCY_BASE;
  localparam logic [TIME_W-1:0] LATENCY_STEP = `NYK_LATENCY_STEP;
  logic [TIME_W-1:0] release_time[BUFFERS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (enter_decode[b])
        release_time[b] <= close_stamp + LATENCY_BASE + LATENCY_STEP * TIME_W'(close_rate);
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_timing
    deadline_time :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        decode_deadline[b] |-> time_now == release_time[b] - DEADLINE_LEAD)
    else $error("decode_deadline of buffer %0d off its time", b);

    deadline_given :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        decode_mask[b] && time_now == release_time[b] - DEADLINE_LEAD |-> decode_deadline[b])
    else $error("no decode_deadline for buffer %0d", b);

    check_time :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        check_start && check_buffer == b |-> time_now == release_time[b] - CHECK_LEAD)
    else $error("check_start of buffer %0d off its time", b);

    release_time_check :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        release_start && release_buffer == b |-> time_now == release_time[b] - RELEASE_LEAD)
    else $error("release_start of buffer %0d off its time", b);

    free_after_release :
    assert property (@(posedge clk) disable iff ($sampled(rst))
        release_mask[b] && time_now == release_time[b] |=> free_mask[b])
    else $error("buffer %0d not FREE after its release time", b);
  end

  // SPACING OF KEPT FRAMES
  logic [TIME_W-1:0] close_release;
  logic              kept_apart_ok;

  always_comb begin
    close_release = close_stamp + LATENCY_BASE + LATENCY_STEP * TIME_W'(close_rate);
    kept_apart_ok = 1'b1;
    for (int x = 0; x < BUFFERS; x++) begin
      if (closed_mask[x] && $signed(close_release - release_time[x]) < 200) kept_apart_ok = 1'b0;
    end
  end

  kept_apart :
  assert property (@(posedge clk) disable iff ($sampled(rst)) |enter_decode |-> kept_apart_ok)
  else $error("frame kept with its release time less than 200 cycles after a held frame");

  // NOTHING ACCEPTED IN RESET
  quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !fill_grant && !(|sync_write) && !(|lane_write_a) && !(|lane_write_b))
  else $error("transfer accepted in reset");

  free_after_reset :
  assert property (@(posedge clk) rst |=> &free_mask)
  else $error("buffers not FREE after reset");

  no_pulses_after_reset :
  assert property (@(posedge clk) rst |=> !check_start && !release_start && !(|decode_start))
  else $error("pulse right after reset");

  fill_grant_known :
  assert property (@(posedge clk) disable iff ($sampled(rst)) !$isunknown(
      {fill_grant, check_start, release_start}
  ))
  else $error("unknown control output");

  fill_grant_free :
  assert property (@(posedge clk) disable iff ($sampled(rst)) fill_grant |-> fill_start && free_mask[fill_buffer])
  else $error("grant of a buffer that is not FREE");

endmodule
